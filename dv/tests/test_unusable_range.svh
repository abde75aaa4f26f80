task automatic test_unusable_range(cz_env env);
  cz_model_flow flow;
  longint unsigned rejects;
  flow = new(env, "unusable_range");
  flow.stress();
  env.cfg.watchdog_cycles = 1_000_000;
  flow.start_checker();
  flow.set_surface(32, 8, 1, MSAA_1X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(0.5), 0);

  // ALWAYS at 0.9 with a range that claims 0.1
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_ALWAYS));
  flow.draw_begin(1);
  flow.raster.uniform_tile(1, 0, 2, 0, flow.raster.encode_depth(0.9));
  flow.raster.tiles[$].range_unusable = 1;
  flow.raster.tiles[$].zmin = flow.raster.encode_depth(0.1);
  flow.raster.tiles[$].zmax = flow.raster.encode_depth(0.1);
  flow.raster.end_draw(1);
  flow.send();
  flow.wait_model();
  rejects = flow.model.tiles_answered[HIZ_REJECT];

  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  flow.draw_begin(2);
  flow.raster.uniform_tile(2, 0, 2, 0, flow.raster.encode_depth(0.7));
  flow.raster.end_draw(2);
  flow.send();
  flow.wait_model();
  env.check(flow.model.tiles_answered[HIZ_REJECT] == rejects,
            "LESS draw at 0.7 over 0.9 written with an unusable range was rejected");
  env.check(flow.model.lanes_passed == 2 * 64, "both draws pass every sample");
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(unusable_range)
