task automatic test_dr2_empty_draws(cz_env env);
  localparam longint unsigned FenceBound = 2_000;  // cycles from the FLUSH push
  cz_model_flow flow;
  longint unsigned start;
  flow = new(env, "dr2_empty_draws");
  flow.stress();
  env.cfg.watchdog_cycles = 1_000_000;
  flow.start_checker();

  flow.set_surface(64, 64, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  for (int draw = 0; draw < 9; draw++) begin
    flow.draw_begin(8'(20 + draw));
    flow.raster.end_draw(8'(20 + draw));
    flow.send();
  end
  start = env.irq.cycles();
  flow.flush_and_wait(FenceBound);
  $display("dr2_empty_draws: fence after %0d cycles", env.irq.cycles() - start);
  env.check(env.irq.cycles() - start <= FenceBound, "fence after nine empty draws too late");

  // Contexts are free again
  flow.draw_begin(40);
  flow.raster.uniform_tile(40, 0, 1, 1, flow.raster.encode_depth(0.25));
  flow.raster.end_draw(40);
  flow.send();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(dr2_empty_draws)
