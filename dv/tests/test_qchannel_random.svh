// Requests at random times, asynchronous to the clock, during random traffic
task automatic test_qchannel_random(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  bit [31:0] words[$];
  msaa_e modes[2] = '{MSAA_2X, MSAA_4X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  int unsigned widths[2] = '{96, 72};
  int unsigned heights[2] = '{40, 56};
  int unsigned draw_id;
  int unsigned pick;
  flow = new(env, "qchannel_random");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 817));
  flow.start_checker();
  image = new(flow, 2);
  env.qchannel.accept_check = image;
  env.qchannel.min_gap = 10;
  env.qchannel.max_gap = 900;
  env.qchannel.max_hold = 80;
  draw_id = 0;

  for (int surface = 0; surface < 2; surface++) begin
    env.qchannel.traffic_begin();
    flow.set_surface(widths[surface], heights[surface], 2, modes[surface], formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h80);
    env.qchannel.traffic_end();
    env.qchannel.start_random();
    for (int step = 0; step < 40; step++) begin
      pick = $urandom_range(19);
      env.qchannel.traffic_begin();
      if (pick < 13) begin
        draw_id = (draw_id + 1) % 256;
        flow.set_state(qchannel_random_state(flow, formats[surface]));
        flow.draw_begin(draw_id);
        qchannel_random_draw(flow, widths[surface], heights[surface], 2, modes[surface],
                             formats[surface], draw_id, $urandom_range(0, 5));
        flow.send();
      end else if (pick < 15) begin
        flow.clear($urandom_range(1), 1, flow.raster.encode_depth(0.25 * $urandom_range(1, 4)),
                   8'($urandom));
      end else if (pick < 17) begin
        flow.fence_value++;
        cz_ref_model::encode_flush(words, flow.fence_value);
        flow.command(words);
      end else if (pick < 18) begin
        flow.decompress($urandom_range(1));
      end
      env.qchannel.traffic_end();

      // Gaps of every length, idle ones included
      case ($urandom_range(
          3
      ))
        0: ;
        1: env.wait_cycles($urandom_range(1, 60));
        2: env.wait_cycles($urandom_range(100, 1500));
        default: flow.wait_model();
      endcase
    end
    flow.wait_model();
    env.qchannel.wait_random_stopped();
    flow.decompress_and_check(0, 2);
  end
  $display("qchannel_random: %0d accepts checked", image.checked);
  env.check(env.qchannel.accepts > 0 && env.qchannel.denies > 0, $sformatf(
            "%0d accepts and %0d denies, expected both", env.qchannel.accepts, env.qchannel.denies
            ));
  env.check(image.checked == env.qchannel.accepts, "an accept went unchecked");
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_random)
