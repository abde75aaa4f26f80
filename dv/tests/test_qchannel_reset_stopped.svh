// Work pushed and offered while the block stays in Q_STOPPED after a reset
// with qreq_ni low. Nothing may execute, reach AXI or be answered until exit.
task automatic qchannel_stopped_work(cz_env env, cz_model_flow flow, ref int unsigned draw_id,
                                     input longint unsigned accepts_before, input string what);
  bit [31:0] words[$];
  bit [31:0] status;
  longint unsigned bytes_before;
  longint unsigned answers_before;
  bytes_before   = env.mem.read_bytes_total + env.mem.write_bytes_total;
  answers_before = flow.answers_taken();

  // Still stopped past the cycle of a reset exit, nothing survives the reset
  // and no surface is set
  env.wait_cycles(cz_qchannel_model::ResetAcceptCycle);
  env.check(env.qchannel.quiesced() && env.qchannel.accepts == accepts_before, $sformatf(
            "%s: channel in %s after the reset with %0d accepts since, expected Q_STOPPED",
            what,
            env.qchannel.state.name(),
            env.qchannel.accepts - accepts_before
            ));
  env.expect_reg(RegCmdSpace, CmdFifoDepth, '1, {what, ": CMD_SPACE in Q_STOPPED after reset"});
  env.expect_reg(RegStatus, 32'h0000_000A, '1, {what, ": STATUS in Q_STOPPED after reset"});

  // A frame's commands and a draw's tiles, with a FLUSH behind them
  flow.set_surface(56, 40, 1, MSAA_2X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h11);
  draw_id = (draw_id + 1) % 256;
  flow.set_state(qchannel_random_state(flow, FMT_D32F));
  flow.draw_begin(draw_id);
  qchannel_random_draw(flow, 56, 40, 1, MSAA_2X, FMT_D32F, draw_id, 4);
  flow.send();
  flow.fence_value++;
  cz_ref_model::encode_flush(words, flow.fence_value);
  flow.command(words);
  env.wait_cycles($urandom_range(40, 300));

  env.check(env.qchannel.quiesced() && env.qchannel.accepts == accepts_before, $sformatf(
            "%s: in %s with qreq_ni low, %0d accepts since the reset, expected Q_STOPPED throughout",
            what,
            env.qchannel.state.name(),
            env.qchannel.accepts - accepts_before
            ));
  env.check(env.driver.tile_vif.tile_valid === 1'b1 && env.ctrl.qactive === 1'b1, $sformatf(
            "%s: tile valid %b, qactive_o %b, expected both high",
            what,
            env.driver.tile_vif.tile_valid,
            env.ctrl.qactive
            ));
  env.check(env.mem.read_bytes_total + env.mem.write_bytes_total == bytes_before && env.mem.quiet(),
            $sformatf("%s: AXI data moved in Q_STOPPED after the reset", what));
  env.check(flow.answers_taken() == answers_before, $sformatf(
            "%s: tile answered in Q_STOPPED after the reset", what));
  env.expect_reg(RegFence, 0, '1, {what, ": FENCE in Q_STOPPED after reset"});
  env.read_reg(RegStatus, status);
  env.check(status[3] && !status[1] && !status[4] && status[15:8] == 0, $sformatf(
            "%s: STATUS 0x%08h with commands held in Q_STOPPED after reset", what, status));

  // Exit within four cycles of qreq_ni, then the held work runs
  env.qchannel.raise();
  env.qchannel.wait_run();
  env.wait_fence(flow.fence_value);
  flow.wait_model();
  env.check(flow.answers_taken() > answers_before, $sformatf(
            "%s: no tile answered after the exit", what));
endtask

task automatic test_qchannel_reset_stopped(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit accepted;
  bit denied;
  int unsigned draw_id;
  longint unsigned accepts_before;
  string what;
  flow = new(env, "qchannel_reset_stopped");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 816));
  flow.start_checker();
  image   = new(flow, 1);
  draw_id = 0;

  for (int round = 0; round < 4; round++) begin
    what = $sformatf("qchannel_reset_stopped round %0d", round);

    // Quiesced with dirty lines written back, memory checked at the accept
    qchannel_reset_frame(env, flow, draw_id);
    env.qchannel.accept_check = image;
    env.qchannel.lower();
    env.qchannel.wait_answer(accepted, denied);
    env.check(accepted, {what, ": request before the reset not accepted"});
    if (!accepted) break;
    env.qchannel.run_accept_check();
    env.qchannel.accept_check = null;

    // A command held while quiesced is lost in the reset
    if (round % 2 == 1) env.cmd_nop();
    accepts_before = env.qchannel.accepts;

    // qreq_ni low through the reset, and in round 2 through a second reset
    // taken in Q_STOPPED
    qchannel_hold_reset(env, flow, 1);
    if (round == 2) begin
      env.wait_cycles($urandom_range(1, 40));
      qchannel_hold_reset(env, flow, 1);
    end
    qchannel_stopped_work(env, flow, draw_id, accepts_before, what);
    flow.decompress_and_check(0, 1);
  end

  // Requests decided afresh after the resets
  env.qchannel.accept_check = image;
  qchannel_reset_frame(env, flow, draw_id);
  qchannel_expect(env, 1, "request after the resets");
  flow.decompress_and_check(0, 1);
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_reset_stopped)
