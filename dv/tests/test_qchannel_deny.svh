task automatic test_qchannel_deny(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit [31:0] words[$];
  bit [31:0] status;
  bit accepted;
  bit denied;
  bit slverr;
  flow = new(env, "qchannel_deny");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 812));
  flow.start_checker();
  image = new(flow, 1);
  env.qchannel.accept_check = image;

  flow.set_surface(48, 32, 1, MSAA_2X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
  flow.wait_model();

  // A command still in the FIFO: the first words of SET_DEPTH_STATE
  cz_ref_model::encode_state(words, qchannel_random_state(flow, FMT_D24));
  flow.model.add_command(words);
  for (int i = 0; i < 4; i++) begin
    env.apb.write(RegCmdPush, words[i], slverr);
    env.check(!slverr, "CMD_PUSH refused");
  end
  env.wait_cycles(10);
  qchannel_expect(env, 0, "four words of a nine-word command in the FIFO", 30);
  for (int i = 4; i < words.size(); i++) begin
    env.apb.write(RegCmdPush, words[i], slverr);
    env.check(!slverr, "CMD_PUSH refused");
  end

  // An open draw with no tile yet, then with tiles running while denied
  flow.draw_begin(3);
  env.wait_cycles(40);
  qchannel_expect(env, 0, "open draw without tiles", 20);
  env.qchannel.lower();
  env.qchannel.wait_answer(accepted, denied);
  env.check(denied, "open draw: request not denied");
  qchannel_random_draw(flow, 48, 32, 1, MSAA_2X, FMT_D24, 3, 6);
  flow.send();
  flow.wait_model();
  env.read_reg(RegStatus, status);
  env.check(!status[3], $sformatf("denied, STATUS 0x%08h has bit 3 set", status));
  env.check(env.qchannel.state == cz_qchannel_model::QDenied, "qdeny_o dropped while qreq_ni low");
  env.qchannel.raise();
  env.qchannel.wait_run();

  // An open draw alone, then commands queued behind it
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(4);
  qchannel_random_draw(flow, 48, 32, 1, MSAA_2X, FMT_D24, 4, 3);
  flow.raster.tiles.pop_back();  // end-of-draw beat held back
  flow.send();
  flow.wait_model();
  qchannel_expect(env, 0, "open draw with its tiles done and no command queued", 20);
  cz_ref_model::encode_flush(words, 32'hD0D0_0001);
  flow.command(words);
  flow.clear(0, 1, 0, 8'h33);
  qchannel_expect(env, 0, "FLUSH and CLEAR queued behind an open draw", 50);
  flow.raster.end_draw(4);
  flow.send();
  env.wait_fence(32'hD0D0_0001);
  flow.flush_and_wait();

  // Everything retired and the CLEAR done: now the request is accepted
  qchannel_expect(env, 1, "after the draws retired");
  flow.decompress_and_check(0, 1);
  env.check(env.qchannel.denies >= 5, $sformatf("%0d denies", env.qchannel.denies));
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_deny)
