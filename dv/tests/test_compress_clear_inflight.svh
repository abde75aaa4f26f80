task automatic test_compress_clear_inflight(cz_env env);
  cz_model_flow flow;
  cz_compress_check check;
  depth_t values[$];
  int unsigned draw_id;
  flow = new(env, "compress_clear_inflight");
  flow.stress();
  env.cfg.axi_min_latency = 80;
  env.cfg.axi_max_latency = 200;
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 2323));
  flow.start_checker();
  check   = new(env, flow);
  draw_id = 0;

  // 128 tiles of 1 KiB, twice the tile cache
  flow.set_surface(128, 64, 1, MSAA_4X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h11);
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  for (int round = 0; round < 3; round++) begin
    // Every tile compressed in memory, the early ones no longer resident
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
    check.plane_tile(draw_id, 0, tile_x, tile_y, 0.7 - 0.2 * round - 0.001 * tile_x,
                     0.0005 * (round + 1), -0.0003);
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.flush_and_wait();
    check.check_layer(0);

    // Partial draws that fill every tile, with a CLEAR pushed right behind them
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
    flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 30);
    flow.raster.end_draw(draw_id);
    flow.send();
    case (round)
      0: flow.clear(1, 1, flow.raster.encode_depth(0.95), 8'h22);
      1: flow.clear(1, 0, flow.raster.encode_depth(0.9), 8'h00);
      default: flow.clear(0, 1, 32'h0, 8'h33);
    endcase
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x += 3)
    check.edge_tile(draw_id, 0, tile_x, tile_y, 0.05, 0.001, 0.001, 2.0, 5.0);
    flow.raster.end_draw(draw_id);
    flow.send();
  end
  flow.flush_and_wait();
  check.check_layer(0);
  check.report("end");
  flow.decompress_and_check(0, 1);
  check.finish();
  flow.finish();
endtask
`CZ_TEST(compress_clear_inflight)
