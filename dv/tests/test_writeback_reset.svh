task automatic test_writeback_reset(cz_env env);
  cz_model_flow flow;
  cz_maint_stress maint;
  cz_axi_count traffic;
  depth_t values[$];
  flow = new(env, "writeback_reset");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 4444));
  flow.start_checker();
  maint   = new(env, flow);
  traffic = new(env);
  traffic.run();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // RESET IN THE WRITE-BACK STORM
  // Write-backs wait on the stalled write channel while fills wait on long read latency
  writeback_storm(flow, maint, 0, 1);
  wait_traffic(env, traffic, 1 << STR_TILE, 200, "write-back storm");
  for (int unsigned waited = 0; waited < 400_000; waited++) begin
    if (traffic.writes[STR_TILE] >= 40 && env.mem.outstanding_writes() != 0) break;
    env.wait_cycles(1);
  end
  env.check(traffic.writes[STR_TILE] >= 40 && env.mem.outstanding_writes() != 0,
            "write-back storm: no write-back outstanding after 40 tile writes");
  env.check(flow.model.outstanding() != 0,
            "write-back storm: every tile answered before the reset");
  $display(
      "writeback_reset: reset with %0d reads and %0d writes outstanding, %0d tile writes so far",
      env.mem.outstanding_reads(), env.mem.outstanding_writes(), traffic.writes[STR_TILE]);
  reset_and_check(env, flow, "write-back storm");
  maint.stop_write_stalls();
  env.cfg.axi_write_latency_own = 0;
  flow.stress();
  checked_frame(flow, 30, values);

  // A full storm after the reset, checked to the end
  env.mem.log_bursts = 1;
  writeback_storm(flow, maint, 1, 1);
  flow.flush_and_wait(4_000_000);
  maint.stop_write_stalls();
  env.mem.log_bursts = 0;
  maint.stress.window_report("after reset");
  env.cfg.axi_write_latency_own = 0;
  flow.stress();
  for (int unsigned layer = 0; layer < 2; layer++) maint.stress.check.check_layer(layer);
  flow.decompress_and_check(0, 2);
  maint.stress.check.finish();
  flow.finish();
endtask
`CZ_TEST(writeback_reset)
