task automatic test_backpressure(cz_env env);
  cz_model_flow flow;
  cz_scene shapes;
  int unsigned draw_id;
  bit slow;
  bit varying;
  flow = new(env, "backpressure");
  env.cfg.watchdog_cycles = 12_000_000;
  void'($urandom(env.cfg.seed + 1515));
  flow.start_checker();
  draw_id = 0;

  flow.set_surface(96, 40, 2, MSAA_4X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h80);
  shapes = new(96, 40, 2, MSAA_4X, FMT_D32F);
  shapes.min_side = 6.0;
  shapes.max_side = 64.0;
  shapes.min_depth = 0.0;
  shapes.max_depth = 1.0;

  // Ready between 5 and 20 percent, changed every few hundred cycles
  fork
    forever begin
      env.wait_cycles($urandom_range(100, 800));
      if (!varying) continue;
      env.cfg.hiz_ready_pct = $urandom_range(5, 20);
      env.cfg.result_ready_pct = $urandom_range(5, 20);
      env.cfg.axi_ready_pct = $urandom_range(5, 20);
    end
  join_none

  // PHASES
  // Slow and free phases alternate so the block also drains a deep backlog at
  // full speed.
  for (int phase = 0; phase < 4; phase++) begin
    slow = (phase % 2 == 0);
    varying = slow;
    if (slow) begin
      env.cfg.hiz_ready_pct = 5;
      env.cfg.result_ready_pct = 5;
      env.cfg.axi_ready_pct = 5;
      env.cfg.axi_min_latency = 100;
      env.cfg.axi_max_latency = 400;
      env.cfg.input_valid_pct = 100;
    end else begin
      flow.full_speed();
      env.cfg.axi_min_latency = 1;
      env.cfg.axi_max_latency = 1;
    end
    for (int draw = 0; draw < 10; draw++) begin
      draw_id = (draw_id + 1) % 256;
      queue_random_draw(flow, shapes, draw_id, 2, 4);
      if (phase == 2 && draw == 5) flow.clear(0, 1, 0, 8'h33);
    end
    flow.decompress_and_check(0, 2);
    $display("backpressure: phase %0d done at cycle %0d", phase, env.irq.cycles());
  end
  varying = 0;
  flow.finish();
endtask
`CZ_TEST(backpressure)
