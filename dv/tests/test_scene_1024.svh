// A 1,024 x 1,024 frame with the triangle sides of the full scene, which is
// not the scene of the traffic target
task automatic test_scene_1024(cz_env env);
  cz_scene_run run;
  int unsigned stride;
  run = new("scene_1024");
  run.width = 1024;
  run.height = 1024;
  run.min_side = 64.0;
  run.max_side = 1024.0;
  run.stress = 1'b0;
  run.max_outstanding = 20_000;
  run.watchdog_cycles = 200_000_000;
  run.flush_cycles = 100_000_000;
  if (!$value$plusargs("SCENE_TILE_STRIDE=%d", stride)) stride = 1;
  run.image_tile_stride = stride;
  scene_frame(env, run);
endtask
`CZ_TEST(scene_1024)
