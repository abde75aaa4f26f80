// Requests at growing delays behind CLEAR, FLUSH and DECOMPRESS with slow memory
task automatic test_qchannel_during_ops(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit [31:0] words[$];
  string names[3] = '{"CLEAR", "FLUSH", "DECOMPRESS"};
  longint unsigned accepts_before;
  longint unsigned denies_before;
  bit accepted;
  bit denied;
  int unsigned draw_id;
  int unsigned delay;
  flow = new(env, "qchannel_during_ops");
  flow.stress();
  env.cfg.axi_min_latency = 40;
  env.cfg.axi_max_latency = 160;
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 813));
  flow.start_checker();
  image = new(flow, 2);
  env.qchannel.accept_check = image;
  draw_id = 0;

  flow.set_surface(64, 48, 2, MSAA_4X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
  for (int op = 0; op < 3; op++) begin
    accepts_before = env.qchannel.accepts;
    denies_before = env.qchannel.denies;
    delay = 0;
    for (int round = 0; round < 6; round++) begin
      repeat (2) begin
        draw_id = (draw_id + 1) % 256;
        flow.set_state(qchannel_random_state(flow, FMT_D24));
        flow.draw_begin(draw_id);
        qchannel_random_draw(flow, 64, 48, 2, MSAA_4X, FMT_D24, draw_id, 4);
        flow.send();
      end
      flow.wait_model();
      case (op)
        0:
        flow.clear(round % 3 != 1, round % 3 != 0, flow.raster.encode_depth(0.5 + 0.05 * round),
                   8'(round));
        1: begin
          flow.fence_value++;
          cz_ref_model::encode_flush(words, flow.fence_value);
          flow.command(words);
        end
        default: flow.decompress(round % 2);
      endcase
      if (round == 5) flow.flush_and_wait();
      else env.wait_cycles(delay);
      env.qchannel.request(accepted, denied, $urandom_range(1, 30));
      $display("%s round %0d: request %s, %s", names[op], round,
               round == 5 ? "after a completed FLUSH" : $sformatf
               ("%0d cycles after the push", delay),
               accepted ? "accepted" : (denied ? "denied" : "cut"));
      env.check(accepted || denied, $sformatf("%s: request not answered", names[op]));
      delay = delay * 3 + 1 + $urandom_range(20);
      flow.wait_model();
      if (op == 1) env.wait_fence(flow.fence_value);
    end
    env.check(env.qchannel.denies > denies_before, $sformatf(
              "no request during %s was denied", names[op]));
    env.check(env.qchannel.accepts > accepts_before, $sformatf(
              "no request after %s was accepted", names[op]));
  end
  flow.decompress_and_check(0, 2);
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_during_ops)
