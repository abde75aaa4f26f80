// Layers with blocks in every state, as the compression tests leave them
task automatic interleaved_setup(cz_model_flow flow, cz_maint_stress maint, int unsigned pass);
  int unsigned widths[2] = '{128, 96};
  int unsigned heights[2] = '{64, 48};
  msaa_e modes[2] = '{MSAA_2X, MSAA_4X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  flow.set_surface(widths[pass], heights[pass], 3, modes[pass], formats[pass]);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h30);
  maint.stress.make_noise();
  maint.draw_layers(0, 3);
endtask

task automatic test_decompress_interleaved(cz_env env);
  cz_model_flow flow;
  cz_maint_stress maint;
  cz_compress_check check;
  cz_query_check queries;
  int unsigned wrong;
  int unsigned wrong_total;
  int unsigned orders_checked;
  longint unsigned rejects_before;
  flow = new(env, "decompress_interleaved");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 4141));
  flow.start_checker();
  maint = new(env, flow);
  check = maint.stress.check;
  queries = new(env, flow);
  wrong_total = 0;
  orders_checked = 0;

  for (int unsigned pass = 0; pass < 2; pass++) begin
    queries.begin_slot(pass);
    interleaved_setup(flow, maint, pass);
    flow.flush_and_wait(1_000_000);
    check.clear_counts();
    for (int unsigned layer = 0; layer < 3; layer++) check.check_layer(layer);
    check.report(pass == 0 ? "2x D24 drawn" : "4x D32F drawn");
    env.check(
        check.wanted[BLK_QUARTER] != 0 && check.wanted[BLK_HALF] != 0 && check.wanted[BLK_RAW] != 0,
        "decompress_interleaved: the stimulus does not give every compressed state");

    // DECOMPRESS AND RESUMMARIZE ALONE
    // Layer 0 must be the exact image with every block RAW, layer 1 keeps its block states and
    // takes the exact bounds
    flow.decompress(0);
    flow.command(env.words_resummarize(8'd1));
    flow.flush_and_wait(1_000_000);
    flow.check_image(0);
    wrong = maint.stress.bounds_mismatches(1);
    $display(
        "decompress_interleaved: pass %0d, layer 1 summarized, %0d tiles with bounds not exact",
        pass, wrong);
    wrong_total += wrong;
    check.check_layer(1);
    check.check_layer(2);

    // COMMANDS BETWEEN DRAWS
    // A draw in flight ahead of DECOMPRESS and RESUMMARIZE, and draws behind them that miss in
    // the emptied tile cache on every layer, so fills decode QUARTER, HALF and RAW blocks
    for (int unsigned round = 0; round < 3; round++) begin
      env.mem.burst_log.delete();
      env.mem.log_bursts = 1;
      maint.draw_random_tiles(3, 40);
      flow.decompress((round + 2) % 3);
      flow.command(env.words_resummarize(8'((round + 1) % 3)));
      rejects_before = flow.model.tiles_answered[HIZ_REJECT];
      repeat (3) maint.draw_random_tiles(3, 60);
      flow.flush_and_wait(1_000_000);
      env.mem.log_bursts = 0;
      maint.order_report($sformatf("pass %0d round %0d", pass, round));
      orders_checked++;
      $display("decompress_interleaved: pass %0d round %0d, %0d REJECT answers behind the commands",
               pass, round, flow.model.tiles_answered[HIZ_REJECT] - rejects_before);
      for (int unsigned layer = 0; layer < 3; layer++) check.check_layer(layer, 1);
    end
    env.mem.burst_log.delete();

    // Query count and the exact image of every layer
    queries.end_slot(pass);
    queries.check_results(400_000);
    flow.decompress_and_check(0, 3);
  end
  check.finish();
  env.check(orders_checked == 6, "decompress_interleaved: order not checked in every round");
  env.check(
      wrong_total == 0, $sformatf(
      "decompress_interleaved: %0d tiles with bounds other than their exact contents", wrong_total
      ));
  flow.finish();
endtask
`CZ_TEST(decompress_interleaved)
