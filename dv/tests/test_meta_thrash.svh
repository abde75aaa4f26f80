task automatic test_meta_thrash(cz_env env);
  cz_model_flow flow;
  cz_maint_stress maint;
  int unsigned widths[2] = '{256, 512};
  int unsigned heights[2] = '{256, 128};
  int unsigned layer_counts[2] = '{12, 6};
  int unsigned position_counts[2] = '{32, 24};
  int unsigned round_counts[2] = '{3, 4};
  int unsigned random_counts[2] = '{300, 300};
  msaa_e modes[2] = '{MSAA_1X, MSAA_2X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  int unsigned positions[$];
  int unsigned layers[$];
  int unsigned layer_tiles;
  int unsigned tiles_x;
  int unsigned position;
  int unsigned visits;
  int unsigned wrong;
  int unsigned meta_refills;
  depth_state_t state;
  flow = new(env, "meta_thrash");
  flow.stress();
  env.cfg.watchdog_cycles = 12_000_000;
  void'($urandom(env.cfg.seed + 4545));
  flow.start_checker();
  maint = new(env, flow);
  meta_refills = 0;

  for (int unsigned pass = 0; pass < 2; pass++) begin
    flow.set_surface(widths[pass], heights[pass], layer_counts[pass], modes[pass], formats[pass]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h08);
    maint.stress.make_noise();
    tiles_x = widths[pass] / 8;
    layer_tiles = tiles_x * heights[pass] / 8;

    // A layer is 1,024 tiles, 128 lines of eight entries, so one tile position falls into the
    // same set in every layer. Each used set sees one line per layer, more than its four ways.
    positions.delete();
    repeat (position_counts[pass]) positions.push_back($urandom_range(layer_tiles - 1));

    env.cfg.axi_min_latency = 2;
    env.cfg.axi_max_latency = 120;
    env.cfg.axi_write_latency_own = 1;
    env.cfg.axi_write_min_latency = 50;
    env.cfg.axi_write_max_latency = 300;
    maint.start_write_stalls(40, 100, 800, 40, 300);
    env.mem.burst_log.delete();
    env.mem.log_bursts = 1;
    visits = 0;

    // Rounds over the layers in a new order each time, so every visit finds its line evicted
    for (int unsigned round = 0; round < round_counts[pass]; round++) begin
      state = cz_ref_model::make_state(formats[pass], (round % 2 == 0) ? CMP_LESS : CMP_GREATER);
      if (round == 2) begin
        state.stencil_enable = 1;
        state.front.func = CMP_ALWAYS;
        state.front.zfail_op = SOP_INCR_SAT;
        state.front.pass_op = SOP_INCR_SAT;
        state.back = state.front;
      end
      flow.set_state(state);
      maint.draw_id = (maint.draw_id + 1) % 256;
      flow.draw_begin(maint.draw_id);
      layers.delete();
      for (int unsigned layer = 0; layer < layer_counts[pass]; layer++) layers.push_back(layer);
      layers.shuffle();
      positions.shuffle();
      foreach (layers[l])
      foreach (positions[p]) begin
        position = positions[p];
        maint.stress.draw_tile(maint.draw_id, layers[l], position % tiles_x, position / tiles_x,
                               $urandom_range(modes[pass] == MSAA_1X ? 3 : 4));
        visits++;
      end
      flow.raster.end_draw(maint.draw_id);
      flow.send();
    end

    // Random tiles over the whole surface, far more entries than the cache holds
    maint.draw_random_tiles(layer_counts[pass], random_counts[pass]);
    visits += random_counts[pass];
    flow.flush_and_wait(4_000_000);
    maint.stop_write_stalls();
    env.mem.log_bursts = 0;
    maint.stress.window_report(pass == 0 ? "1x D24" : "2x D32F");
    $display("meta_thrash: pass %0d, %0d tile visits", pass, visits);
    meta_refills += maint.stress.meta_refills;

    // Compressed image of every layer, bounds after RESUMMARIZE, exact image after DECOMPRESS
    env.cfg.axi_write_latency_own = 0;
    flow.stress();
    maint.stress.check.clear_counts();
    for (int unsigned layer = 0; layer < layer_counts[pass]; layer++)
    maint.stress.check.check_layer(layer);
    maint.stress.check.report(pass == 0 ? "1x D24" : "2x D32F");
    flow.command(env.words_resummarize(8'(layer_counts[pass] - 1)));
    flow.flush_and_wait(1_000_000);
    wrong = maint.stress.bounds_mismatches(layer_counts[pass] - 1);
    env.check(wrong == 0, $sformatf(
              "meta_thrash: %0d tiles with bounds other than their exact contents after RESUMMARIZE",
              wrong
              ));
    flow.decompress_and_check(0, 2);
  end
  env.check(meta_refills != 0, "meta_thrash: no metadata line was filled twice");
  maint.stress.check.finish();
  flow.finish();
endtask
`CZ_TEST(meta_thrash)
