// The scene of the traffic target at its full size, 1,920 x 1,920
task automatic test_scene_full(cz_env env);
  cz_scene_run run;
  int unsigned stride;
  run = new("scene_full");
  run.width = 1920;
  run.height = 1920;
  run.stress = 1'b0;
  run.max_outstanding = 20_000;
  run.watchdog_cycles = 400_000_000;
  run.flush_cycles = 200_000_000;
  if (!$value$plusargs("SCENE_TILE_STRIDE=%d", stride)) stride = 1;
  run.image_tile_stride = stride;
  scene_frame(env, run);
endtask
`CZ_TEST(scene_full)
