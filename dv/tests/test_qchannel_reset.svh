// Reset with qreq_ni held as it is, unlike env.reset, which raises it
task automatic qchannel_hold_reset(cz_env env, cz_model_flow flow, bit low_at_release);
  bit [31:0] status;
  bit slverr;
  env.qchannel.keep_request_in_reset = 1'b1;
  if (!at_clock_edge()) @(env.ctrl.cb);
  env.ctrl.cb.rst_n <= 1'b0;
  env.wait_cycles(3);
  if (low_at_release) env.qchannel.lower_in_reset();
  env.wait_cycles(12);
  env.flush();
  flow.model.reset();
  env.ctrl.cb.rst_n <= 1'b1;
  env.qchannel.keep_request_in_reset = 1'b0;

  // Set up on the release edge, the read completes in cycle 4. qaccept_no is
  // still low then, in Q_STOPPED or before the exit cycle, so STATUS holds
  // its reset value.
  env.apb.read(RegStatus, status, slverr);
  env.check(
      env.qchannel.state == cz_qchannel_model::QStopped ||
                env.qchannel.state == cz_qchannel_model::QExit,
      $sformatf(
      "first access after reset completed in %s, after qaccept_no rose", env.qchannel.state.name()
      ));
  env.check(
      !slverr && status == 32'h0000_000A, $sformatf(
      "first access after reset: STATUS 0x%08h, PSLVERR %0d, expected 0x0000000A", status, slverr));
endtask

// Clear, a few draws, image after DECOMPRESS
task automatic qchannel_reset_frame(cz_env env, cz_model_flow flow, ref int unsigned draw_id);
  flow.set_surface(56, 40, 1, MSAA_2X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h11);
  repeat (3) begin
    draw_id = (draw_id + 1) % 256;
    flow.set_state(qchannel_random_state(flow, FMT_D32F));
    flow.draw_begin(draw_id);
    qchannel_random_draw(flow, 56, 40, 1, MSAA_2X, FMT_D32F, draw_id, 4);
    flow.send();
  end
  flow.wait_model();
endtask

// qreq_ni low at the release: the block stays in Q_STOPPED, with both
// outputs low and no AXI transaction, until qreq_ni rises
task automatic qchannel_expect_fresh_accept(cz_env env, string what);
  bit accepted;
  bit denied;
  bit [31:0] status;
  longint unsigned accepts_before;
  longint unsigned bytes_before;
  accepts_before = env.qchannel.accepts;
  bytes_before   = env.mem.read_bytes_total + env.mem.write_bytes_total;
  env.qchannel.wait_answer(accepted, denied);
  env.check(accepted && env.qchannel.accepts == accepts_before, $sformatf(
            "%s: not in Q_STOPPED from the reset (state %s, %0d accepts since)",
            what,
            env.qchannel.state.name(),
            env.qchannel.accepts - accepts_before
            ));
  env.check(env.qchannel.reset_outputs_high == 0, $sformatf(
            "%s: qaccept_no or qdeny_o high in %0d cycles of the reset",
            what,
            env.qchannel.reset_outputs_high
            ));
  env.read_reg(RegStatus, status);
  env.check(status[3], $sformatf("%s: quiesced after reset, STATUS 0x%08h", what, status));
  env.wait_cycles($urandom_range(1, 30));
  env.check(
      env.qchannel.quiesced() && env.mem.read_bytes_total + env.mem.write_bytes_total ==
                bytes_before && env.mem.quiet(),
      $sformatf("%s: left Q_STOPPED or moved AXI data before qreq_ni rose", what));
  env.qchannel.raise();
  env.qchannel.wait_run();
endtask

task automatic test_qchannel_reset(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit accepted;
  bit denied;
  int unsigned draw_id;
  longint unsigned fresh_before;
  flow = new(env, "qchannel_reset");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 814));
  flow.start_checker();
  image   = new(flow, 1);
  draw_id = 0;

  // Reset while quiesced, qreq_ni kept low through the reset
  qchannel_reset_frame(env, flow, draw_id);
  env.qchannel.accept_check = image;
  env.qchannel.lower();
  env.qchannel.wait_answer(accepted, denied);
  env.check(accepted, "quiesce before the reset not accepted");
  if (accepted) env.qchannel.run_accept_check();
  env.qchannel.accept_check = null;
  fresh_before = env.qchannel.fresh_requests;
  qchannel_hold_reset(env, flow, 1);
  env.check(env.qchannel.fresh_requests == fresh_before + 1, "qreq_ni not low at reset release");
  qchannel_expect_fresh_accept(env, "reset while quiesced");
  qchannel_reset_frame(env, flow, draw_id);
  flow.decompress_and_check(0, 1);

  // Reset while denied with a draw open, qreq_ni kept low
  flow.draw_begin(200);
  env.wait_cycles(30);
  env.qchannel.lower();
  env.qchannel.wait_answer(accepted, denied);
  env.check(denied, "open draw before the reset: request not denied");
  qchannel_hold_reset(env, flow, 1);
  qchannel_expect_fresh_accept(env, "reset while denied");
  qchannel_reset_frame(env, flow, draw_id);
  flow.decompress_and_check(0, 1);

  // Reset from Q_RUN with qreq_ni lowered during the reset
  qchannel_reset_frame(env, flow, draw_id);
  qchannel_hold_reset(env, flow, 1);
  qchannel_expect_fresh_accept(env, "qreq_ni lowered in reset");
  qchannel_reset_frame(env, flow, draw_id);
  flow.decompress_and_check(0, 1);

  // Reset during a drain with slow write-backs; env.reset raises qreq_ni with it
  qchannel_reset_frame(env, flow, draw_id);
  env.cfg.axi_min_latency = 300;
  env.cfg.axi_max_latency = 400;
  env.qchannel.lower();
  env.wait_cycles(40);
  env.check(env.qchannel.state == cz_qchannel_model::QRequest, $sformatf(
            "drain with slow memory answered within 40 cycles (state %s)", env.qchannel.state.name()
            ));
  env.reset(16);
  flow.model.reset();
  env.cfg.axi_min_latency = 2;
  env.cfg.axi_max_latency = 60;
  qchannel_check_reset_exit(env, "reset of a drain");
  env.qchannel.accept_check = image;
  qchannel_reset_frame(env, flow, draw_id);
  qchannel_expect(env, 1, "after the reset of a drain");
  flow.decompress_and_check(0, 1);

  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_reset)
