task automatic test_clear_inflight(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  int unsigned draw_id;
  flow = new(env, "clear_inflight");
  flow.stress();
  env.cfg.axi_min_latency = 80;
  env.cfg.axi_max_latency = 200;
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 606));
  flow.start_checker();
  draw_id = 0;

  // 512 tiles of 256 bytes, twice the tile cache
  flow.set_surface(256, 128, 1, MSAA_1X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h11);
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // Every tile RAW in memory, the early ones no longer resident
  draw_id++;
  flow.draw_begin(draw_id);
  for (int unsigned tile_y = 0; tile_y < 16; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 32; tile_x++)
      flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 100);
  flow.raster.end_draw(draw_id);
  flow.send();
  flow.flush_and_wait();

  // Partial draws that fill every tile, with a CLEAR pushed right behind them
  for (int round = 0; round < 3; round++) begin
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_y = 0; tile_y < 16; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 32; tile_x++)
    flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 30);
    flow.raster.end_draw(draw_id);
    flow.send();
    if (round == 0) flow.clear(1, 1, flow.raster.encode_depth(0.75), 8'h22);
    if (round == 1) flow.clear(1, 0, flow.raster.encode_depth(0.6), 8'h00);
    if (round == 2) flow.clear(0, 1, 32'h0, 8'h33);
  end
  draw_id++;
  flow.draw_begin(draw_id);
  for (int unsigned tile_y = 0; tile_y < 16; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 32; tile_x++)
      flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 30);
  flow.raster.end_draw(draw_id);
  flow.send();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(clear_inflight)
