// Work offered while quiesced is held and taken from the first cycle after exit
task automatic test_qchannel_exit_traffic(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit [31:0] words[$];
  bit [31:0] value;
  bit [31:0] fence_before;
  bit accepted;
  bit denied;
  int unsigned draw_id;
  longint unsigned answers_before;
  flow = new(env, "qchannel_exit_traffic");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 815));
  flow.start_checker();
  image   = new(flow, 1);
  draw_id = 0;

  flow.set_surface(64, 64, 1, MSAA_4X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
  for (int round = 0; round < 6; round++) begin
    draw_id = (draw_id + 1) % 256;
    flow.set_state(qchannel_random_state(flow, FMT_D24));
    flow.draw_begin(draw_id);
    qchannel_random_draw(flow, 64, 64, 1, MSAA_4X, FMT_D24, draw_id, 3);
    flow.send();
    flow.wait_model();

    env.qchannel.accept_check = image;
    env.qchannel.lower();
    env.qchannel.wait_answer(accepted, denied);
    env.check(accepted, $sformatf("round %0d: request not accepted", round));
    if (!accepted) break;
    env.qchannel.run_accept_check();

    // A FLUSH, a draw and its tiles pushed while quiesced
    answers_before = flow.answers_taken();
    env.read_reg(RegFence, fence_before);
    flow.fence_value++;
    cz_ref_model::encode_flush(words, flow.fence_value);
    flow.command(words);
    draw_id = (draw_id + 1) % 256;
    flow.set_state(qchannel_random_state(flow, FMT_D24));
    flow.draw_begin(draw_id);
    qchannel_random_draw(flow, 64, 64, 1, MSAA_4X, FMT_D24, draw_id, 3);
    flow.send();
    if (round % 2 == 1) begin
      flow.fence_value++;
      cz_ref_model::encode_flush(words, flow.fence_value);
      flow.command(words);
    end
    env.wait_cycles($urandom_range(5, 60));
    env.check(env.qchannel.quiesced(), $sformatf("round %0d: left quiescence with work held", round
              ));
    env.check(env.ctrl.qactive, $sformatf("round %0d: qactive_o low with work held", round));
    env.read_reg(RegFence, value);
    env.check(value == fence_before, $sformatf("round %0d: FLUSH executed while quiesced", round));
    env.check(flow.answers_taken() == answers_before, $sformatf(
              "round %0d: tile answered while quiesced", round));

    // Exit with the tile already offered, so it can go in the first cycle
    env.qchannel.accept_check = null;
    env.qchannel.raise();
    env.qchannel.wait_run();
    flow.set_state(qchannel_random_state(flow, FMT_D24));
    env.wait_fence(flow.fence_value);
    flow.wait_model();
    env.check(flow.answers_taken() > answers_before, $sformatf(
              "round %0d: no tile answered after exit", round));
  end

  // A request decided afresh right after an exit. The state pushed after the
  // last exit must have executed, or the request is rightly denied.
  flow.wait_model();
  begin
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      env.read_reg(RegStatus, status);
      polls++;
    end while ((!status[1] || status[0]) && polls < 1000);
    env.check(status[1] && !status[0], "block not idle 1000 status reads after the last exit");
  end
  env.qchannel.accept_check = image;
  qchannel_expect(env, 1, "first request", 1);
  qchannel_expect(env, 1, "request right after an exit", 1);
  flow.decompress_and_check(0, 1);
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_exit_traffic)
