task automatic test_dr5_clamp_direction(cz_env env);
  cz_model_flow flow;
  depth_state_t state;
  flow = new(env, "dr5_clamp_direction");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  flow.start_checker();
  flow.set_surface(64, 8, 1, MSAA_1X, FMT_D32F);

  // Clamped LESS write above the clamp range, then GREATER just above the clamp
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  state = cz_ref_model::make_state(FMT_D32F, CMP_LESS);
  state.clamp_enable = 1;
  state.clamp_min = flow.raster.encode_depth(0.2);
  state.clamp_max = flow.raster.encode_depth(0.6);
  flow.set_state(state);
  flow.draw_begin(1);
  for (int unsigned tile_x = 0; tile_x < 4; tile_x++)
    flow.raster.uniform_tile(1, 0, tile_x, 0, flow.raster.encode_depth(0.9));
  flow.raster.end_draw(1);
  flow.send();
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_GREATER));
  flow.draw_begin(2);
  for (int unsigned tile_x = 0; tile_x < 4; tile_x++)
    flow.raster.uniform_tile(2, 0, tile_x, 0, flow.raster.encode_depth(0.7));
  flow.raster.end_draw(2);
  flow.send();
  flow.decompress_and_check(0, 1);

  // Clamped GREATER write below the clamp range, then LESS just below the clamp
  flow.clear(1, 1, flow.raster.encode_depth(0.0), 0);
  state = cz_ref_model::make_state(FMT_D32F, CMP_GREATER);
  state.clamp_enable = 1;
  state.clamp_min = flow.raster.encode_depth(0.4);
  state.clamp_max = flow.raster.encode_depth(0.8);
  flow.set_state(state);
  flow.draw_begin(3);
  for (int unsigned tile_x = 4; tile_x < 8; tile_x++)
    flow.raster.uniform_tile(3, 0, tile_x, 0, flow.raster.encode_depth(0.1));
  flow.raster.end_draw(3);
  flow.send();
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  flow.draw_begin(4);
  for (int unsigned tile_x = 4; tile_x < 8; tile_x++)
    flow.raster.uniform_tile(4, 0, tile_x, 0, flow.raster.encode_depth(0.3));
  flow.raster.end_draw(4);
  flow.send();
  flow.decompress_and_check(0, 1);
  env.check(flow.model.lanes_passed == 4 * 4 * 64, "every draw passes every sample");
  flow.finish();
endtask
`CZ_TEST(dr5_clamp_direction)
