task automatic test_dr3_one_plane_clear(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  depth_state_t state;
  flow = new(env, "dr3_one_plane_clear");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 808));
  flow.start_checker();

  // 256 tiles of 512 bytes, twice the tile cache
  flow.set_surface(256, 64, 1, MSAA_2X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h10);
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.2 + real'($urandom_range(600)) / 1000.0));

  // Dirty depth and stencil, part of it evicted
  state = cz_ref_model::make_state(FMT_D24, CMP_LESS);
  state.stencil_enable = 1;
  state.front.pass_op = SOP_REPLACE;
  state.front.ref_value = 8'h5A;
  state.back = state.front;
  flow.set_state(state);
  flow.draw_begin(1);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 32; tile_x++)
      flow.raster.value_tile(1, 0, tile_x, tile_y, values, 60);
  flow.raster.end_draw(1);
  flow.send();

  // Stencil-only clear keeps the depth
  flow.clear(0, 1, 32'h0, 8'h33);
  flow.decompress_and_check(0, 1);

  // Dirty stencil only, then a depth-only clear
  state = cz_ref_model::make_state(FMT_D24, CMP_ALWAYS, 0);
  state.stencil_enable = 1;
  state.front.pass_op = SOP_INCR_WRAP;
  state.back = state.front;
  flow.set_state(state);
  flow.draw_begin(2);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 32; tile_x++)
      flow.raster.value_tile(2, 0, tile_x, tile_y, values, 50);
  flow.raster.end_draw(2);
  flow.send();
  flow.clear(1, 0, flow.raster.encode_depth(0.4), 8'h00);
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(dr3_one_plane_clear)
