task automatic test_qchannel_accept_dirty(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  msaa_e modes[2] = '{MSAA_4X, MSAA_1X};
  fmt_e formats[2] = '{FMT_D32F, FMT_D24};
  bit [31:0] fence;
  bit [31:0] irq_status;
  bit [31:0] status;
  int unsigned draw_id;
  flow = new(env, "qchannel_accept_dirty");
  flow.stress();
  env.cfg.watchdog_cycles = 3_000_000;
  void'($urandom(env.cfg.seed + 811));
  flow.start_checker();
  image = new(flow, 2);
  env.qchannel.accept_check = image;
  draw_id = 0;

  for (int surface = 0; surface < 2; surface++) begin
    flow.set_surface(72, 40, 2, modes[surface], formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h5A);

    // Quiesce four times with dirty depth, stencil and metadata lines in the caches
    for (int round = 0; round < 4; round++) begin
      repeat (3) begin
        draw_id = (draw_id + 1) % 256;
        flow.set_state(qchannel_random_state(flow, formats[surface]));
        flow.draw_begin(draw_id);
        qchannel_random_draw(flow, 72, 40, 2, modes[surface], formats[surface], draw_id, 4);
        flow.send();
      end
      flow.wait_model();
      env.read_reg(RegFence, fence);
      env.write_reg(RegIrqStatus, 32'hF);
      qchannel_expect(env, 1, $sformatf("surface %0d round %0d, dirty lines", surface, round),
                      $urandom_range(1, 40));

      // The drain writes back without posting a fence
      env.expect_reg(RegFence, fence, '1, "FENCE after the drain");
      env.read_reg(RegIrqStatus, irq_status);
      env.check(!irq_status[0], $sformatf(
                "IRQ_STATUS 0x%08h, the drain set the fence bit", irq_status));
      env.read_reg(RegStatus, status);
      env.check(!status[3], $sformatf("STATUS 0x%08h after exit has bit 3 set", status));
    end

    // Clean caches: a second request in a row
    qchannel_expect(env, 1, $sformatf("surface %0d, clean caches", surface));
    flow.decompress_and_check(0, 2);
  end
  env.check(image.checked == 10, $sformatf("%0d accept checks ran, expected 10", image.checked));
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_accept_dirty)
