// Tiles of one surface at one depth, except the skipped tile
task automatic cover_other_tiles(cz_model_flow flow, draw_id_t draw_id, int unsigned skip_x,
                                 int unsigned skip_y, depth_t value);
  for (int unsigned tile_y = 0; tile_y < (flow.raster.height + 7) / 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < (flow.raster.width + 7) / 8; tile_x++)
      if (tile_x != skip_x || tile_y != skip_y)
        flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, value);
endtask

task automatic test_cleared_partial_evict(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  int unsigned draw_id;
  flow = new(env, "cleared_partial_evict");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 505));
  flow.start_checker();
  draw_id = 0;

  for (int mode = 0; mode < 3; mode += 2) begin
    // 1x: 512 tiles of 256 bytes, 4x: 128 tiles of 1 KiB, each twice the tile cache
    if (mode == 0) flow.set_surface(256, 128, 1, MSAA_1X, FMT_D24);
    else flow.set_surface(128, 64, 1, MSAA_4X, FMT_D32F);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
    flow.set_state(cz_ref_model::make_state(flow.raster.fmt, CMP_LESS));
    values.delete();
    repeat (16)
    values.push_back(flow.raster.encode_depth(0.2 + real'($urandom_range(600)) / 1000.0));

    // Partly drawn cleared tile
    draw_id++;
    flow.draw_begin(draw_id);
    flow.raster.value_tile(draw_id, 0, 3, 2, values, 40);
    flow.raster.end_draw(draw_id);
    flow.send();

    // Evict it
    draw_id++;
    flow.draw_begin(draw_id);
    cover_other_tiles(flow, draw_id, 3, 2, flow.raster.encode_depth(0.5));
    flow.raster.end_draw(draw_id);
    flow.send();

    // Read it back through the fine test
    draw_id++;
    flow.draw_begin(draw_id);
    flow.raster.value_tile(draw_id, 0, 3, 2, values, 100);
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.decompress_and_check(0, 1);
  end
  flow.finish();
endtask
`CZ_TEST(cleared_partial_evict)
