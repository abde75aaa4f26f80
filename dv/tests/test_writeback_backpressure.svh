// Sweeps of compressible tiles in random order over more tiles than the cache holds, so nearly
// every new tile evicts a dirty one, with the write channel stalled for long phases
task automatic writeback_storm(cz_model_flow flow, cz_maint_stress maint, int unsigned pass,
                               int unsigned sweeps);
  int unsigned widths[2] = '{256, 1024};
  int unsigned heights[2] = '{64, 16};
  msaa_e modes[2] = '{MSAA_4X, MSAA_1X};
  fmt_e formats[2] = '{FMT_D32F, FMT_D24};
  int unsigned order[$];
  int unsigned tiles;
  int unsigned tiles_x;
  int unsigned tile;
  int unsigned kind;
  depth_state_t state;
  flow.set_surface(widths[pass], heights[pass], 2, modes[pass], formats[pass]);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h11);
  maint.stress.make_noise();
  tiles_x = widths[pass] / 8;
  tiles = 2 * tiles_x * heights[pass] / 8;

  // Long read latency and slow write responses behind the stalls
  flow.env.cfg.axi_min_latency = 150;
  flow.env.cfg.axi_max_latency = 400;
  flow.env.cfg.axi_write_latency_own = 1;
  flow.env.cfg.axi_write_min_latency = 100;
  flow.env.cfg.axi_write_max_latency = 400;
  maint.start_write_stalls(40, 300, 1200, 200, 600);

  for (int unsigned sweep = 0; sweep < sweeps; sweep++) begin
    order.delete();
    for (int unsigned k = 0; k < tiles; k++) order.push_back(k);
    order.shuffle();
    state = cz_ref_model::make_state(formats[pass], sweep == 0 ? CMP_ALWAYS : CMP_LESS);
    if (sweep % 2 == 1) begin
      state.stencil_enable = 1;
      state.front.func = CMP_ALWAYS;
      state.front.pass_op = SOP_INCR_WRAP;
      state.back = state.front;
    end
    flow.set_state(state);
    maint.draw_id = (maint.draw_id + 1) % 256;
    flow.draw_begin(maint.draw_id);
    foreach (order[k]) begin
      tile = order[k];
      // Mostly planes and edges, which compress, some noise and single blocks
      kind = $urandom_range(9);
      kind = (kind < 4) ? 0 : (kind < 7) ? 1 : (kind < 8) ? 2 : (kind < 9) ? 3 : 4;
      if (kind == 4 && modes[pass] == MSAA_1X) kind = 0;
      maint.stress.draw_tile(maint.draw_id, tile / (tiles / 2), tile % tiles_x,
                             (tile % (tiles / 2)) / tiles_x, kind);
    end
    flow.raster.end_draw(maint.draw_id);
    flow.send();
  end
endtask

task automatic test_writeback_backpressure(cz_env env);
  cz_model_flow   flow;
  cz_maint_stress maint;
  flow = new(env, "writeback_backpressure");
  flow.stress();
  env.cfg.watchdog_cycles = 12_000_000;
  void'($urandom(env.cfg.seed + 4242));
  flow.start_checker();
  maint = new(env, flow);

  for (int unsigned pass = 0; pass < 2; pass++) begin
    env.mem.burst_log.delete();
    env.mem.log_bursts = 1;
    writeback_storm(flow, maint, pass, 2);
    flow.flush_and_wait(4_000_000);
    maint.stop_write_stalls();
    env.mem.log_bursts = 0;
    maint.stress.window_report(pass == 0 ? "4x D32F" : "1x D24");
    env.check(maint.stress.jobs > 200, $sformatf(
              "writeback_backpressure: only %0d write-back jobs", maint.stress.jobs));

    // Compressed image, then the exact image after DECOMPRESS at the usual rates
    env.cfg.axi_write_latency_own = 0;
    flow.stress();
    maint.stress.check.clear_counts();
    for (int unsigned layer = 0; layer < 2; layer++) maint.stress.check.check_layer(layer);
    maint.stress.check.report(pass == 0 ? "4x D32F" : "1x D24");
    env.check(
        maint.stress.check.wanted[BLK_QUARTER] != 0 && maint.stress.check.wanted[BLK_HALF] != 0,
        "writeback_backpressure: no QUARTER or no HALF block written back");
    flow.decompress_and_check(0, 2);
  end
  maint.stress.check.finish();
  flow.finish();
endtask
`CZ_TEST(writeback_backpressure)
