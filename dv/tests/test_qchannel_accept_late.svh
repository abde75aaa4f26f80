// A request arriving with dirty lines and late-Z quads held by the shader:
// the drain must wait for the returns and then accept
task automatic test_qchannel_accept_late(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit accepted;
  bit denied;
  int unsigned draw_id;
  flow = new(env, "qchannel_accept_late");
  flow.stress();
  env.cfg.watchdog_cycles = 3_000_000;
  void'($urandom(env.cfg.seed + 819));
  flow.start_checker();
  image = new(flow, 2);
  env.qchannel.accept_check = image;
  draw_id = 0;

  flow.set_surface(64, 48, 2, MSAA_2X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
  for (int round = 0; round < 4; round++) begin
    // Early draws leave dirty lines, then a late draw whose quads the shader keeps
    draw_id = (draw_id + 1) % 256;
    flow.set_state(qchannel_random_state(flow, FMT_D24));
    flow.draw_begin(draw_id);
    qchannel_random_draw(flow, 64, 48, 2, MSAA_2X, FMT_D24, draw_id, 3);
    flow.send();
    flow.wait_model();
    shader_knobs(env, 1, 40, 20, 20);
    env.cfg.shader_hold_returns = 1;
    draw_id = (draw_id + 1) % 256;
    flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
    flow.draw_begin(draw_id, 1, round % 2);
    qchannel_random_draw(flow, 64, 48, 2, MSAA_2X, FMT_D24, draw_id, 3);
    flow.send();
    wait_held(env, 1, 50_000);
    env.wait_cycles(400);
    env.check(env.tiles.num() == 0, "tiles of the late draw not all taken");

    // The draw is closed, so the request drains and must wait for the shader
    env.qchannel.lower();
    env.wait_cycles(500);
    env.check(env.qchannel.state == cz_qchannel_model::QRequest, $sformatf(
              "round %0d: shader holds %0d quads, channel in %s, expected a drain that waits",
              round,
              env.shader_model.held_count(),
              env.qchannel.state.name()
              ));
    env.cfg.shader_hold_returns = 0;
    env.qchannel.wait_answer(accepted, denied);
    env.check(accepted, $sformatf("round %0d: request %s", round, denied ? "denied" : "cut"));
    if (accepted) env.qchannel.run_accept_check();
    if (accepted)
      env.check(env.shader_model.held_count() == 0, $sformatf(
                "round %0d: accepted while the shader holds %0d quads",
                round,
                env.shader_model.held_count()
                ));
    env.wait_cycles($urandom_range(1, 20));
    env.qchannel.raise();
    env.qchannel.wait_run();
    late_settle(env, flow, $sformatf("round %0d", round));
  end
  flow.decompress_and_check(0, 2);
  env.check(image.checked == 4, $sformatf("%0d accept checks ran, expected 4", image.checked));
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_accept_late)
