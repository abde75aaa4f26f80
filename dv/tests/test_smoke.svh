task automatic test_smoke(cz_env env);
  cz_model_flow flow;
  cz_triangle_t triangle;
  flow = new(env, "smoke");
  flow.stress();
  env.cfg.watchdog_cycles = 200_000;
  flow.start_checker();

  flow.set_surface(64, 48, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, 32'h00FF_FFFF, 8'h00);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(1);
  triangle.x = '{3.2, 60.7, 20.1};
  triangle.y = '{2.5, 17.0, 45.3};
  triangle.z = '{0.2, 0.5, 0.8};
  triangle.layer = 0;
  triangle.back_facing = 0;
  void'(flow.raster.draw_triangle(triangle, 1));
  flow.raster.end_draw(1);
  flow.send();

  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(smoke)
