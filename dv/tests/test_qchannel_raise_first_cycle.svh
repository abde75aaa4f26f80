// Reset with qreq_ni low, raised percent of a period after the edge on which
// rst_ni rises, and STATUS read before and after the exit
task automatic qchannel_first_cycle_reset(cz_env env, cz_model_flow flow, int unsigned percent,
                                          string what);
  bit [31:0] status;
  bit slverr;
  longint unsigned raises_before;
  longint unsigned exits_before;
  longint unsigned violations_before;
  raises_before = env.qchannel.first_cycle_raises;
  exits_before = env.qchannel.reset_exits;
  violations_before = env.qchannel.violations;

  // qreq_ni low through the reset, the raise armed for the release
  env.qchannel.keep_request_in_reset = 1'b1;
  if (!at_clock_edge()) @(env.ctrl.cb);
  env.ctrl.cb.rst_n <= 1'b0;
  env.wait_cycles(3);
  env.qchannel.lower_in_reset();
  fork
    env.qchannel.raise_in_first_cycle(percent);
  join_none
  env.wait_cycles($urandom_range(4, 12));
  env.flush();
  flow.model.reset();
  env.ctrl.cb.rst_n <= 1'b1;
  env.qchannel.keep_request_in_reset = 1'b0;

  // Set up on the release edge, so the read completes in cycle 4, before
  // qaccept_no may rise
  env.apb.read(RegStatus, status, slverr);
  env.check(!slverr && env.qchannel.reset_exits == exits_before, $sformatf(
            "%s: STATUS read in the exit from reset got PSLVERR %0d, or came after qaccept_no rose",
            what,
            slverr
            ));
  env.check(status == 32'h0000_000A, $sformatf(
            "%s: STATUS 0x%08h before qaccept_no rose, expected 0x0000000A", what, status));

  // Exit in the model's reset cycle, judged as for qreq_ni high through the reset
  qchannel_check_reset_exit(env, what);
  env.check(env.qchannel.first_cycle_raises == raises_before + 1, $sformatf(
            "%s: the model did not take the rise as one in cycle 1", what));
  env.check(env.qchannel.reset_exits == exits_before + 1, $sformatf(
            "%s: no exit from reset seen (channel in %s)", what, env.qchannel.state.name()));
  env.check(env.qchannel.violations == violations_before, $sformatf(
            "%s: %0d Q-channel rule violations in the reset and exit",
            what,
            env.qchannel.violations - violations_before
            ));

  // Out of Q_STOPPED with an empty FIFO, no surface and nothing running
  env.read_reg(RegStatus, status);
  env.check(!status[3], $sformatf("%s: STATUS 0x%08h after the exit has bit 3 set", what, status));
  env.check(status == 32'h0000_0002, $sformatf(
            "%s: STATUS 0x%08h after the exit, expected 0x00000002", what, status));
endtask

task automatic test_qchannel_raise_first_cycle(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit accepted;
  bit denied;
  int unsigned draw_id;
  int unsigned percent;
  string what;
  flow = new(env, "qchannel_raise_first_cycle");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 818));
  flow.start_checker();
  image   = new(flow, 1);
  draw_id = 0;

  for (int round = 0; round < 6; round++) begin
    // Rounds 0 and 1 raise before and after the falling edge of cycle 1
    case (round)
      0: percent = $urandom_range(1, 49);
      1: percent = $urandom_range(51, 99);
      default: percent = $urandom_range(1, 99);
    endcase
    what = $sformatf("qchannel_raise_first_cycle round %0d, qreq_ni raised %0d%% into cycle 1",
                     round, percent);

    // Odd rounds reset in Q_STOPPED, even rounds from Q_RUN
    qchannel_reset_frame(env, flow, draw_id);
    if (round % 2 == 1) begin
      env.qchannel.accept_check = image;
      env.qchannel.lower();
      env.qchannel.wait_answer(accepted, denied);
      env.check(accepted, {what, ": request before the reset not accepted"});
      if (!accepted) break;
      env.qchannel.run_accept_check();
      env.qchannel.accept_check = null;
    end

    qchannel_first_cycle_reset(env, flow, percent, what);
    qchannel_reset_frame(env, flow, draw_id);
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
`CZ_TEST(qchannel_raise_first_cycle)
