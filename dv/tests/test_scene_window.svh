// A 512 x 512 window at the centre of the full-size scene of the traffic target
task automatic test_scene_window(cz_env env);
  cz_scene_run run;
  run = new("scene_window");
  run.width = 512;
  run.height = 512;
  run.scene_width = 1920;
  run.scene_height = 1920;
  run.window_x = 704;
  run.window_y = 704;
  run.stress = 1'b0;
  run.check_queries = 1'b1;
  run.max_outstanding = 20_000;
  run.watchdog_cycles = 100_000_000;
  run.flush_cycles = 50_000_000;
  scene_frame(env, run);
endtask
`CZ_TEST(scene_window)
