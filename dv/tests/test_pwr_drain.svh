// Memory image after a drain: every defined sample and every metadata entry
// as stored, without DECOMPRESS. Compressed blocks are decoded by the codec
// model.
task automatic pwr_check_drained_image(cz_env env, cz_model_flow flow);
  cz_ref_model model;
  meta_entry_t meta;
  depth_t wanted;
  stencil_t wanted_stencil;
  longint key;
  int unsigned errors;
  int unsigned compared;
  cz_ddpcm_model codec;
  cz_ddpcm_model::value_t block[];
  model = flow.model;
  codec = new();
  model.run_commands();
  errors   = 0;
  compared = 0;
  for (int unsigned index = 0; index < model.layer_tiles(); index++) begin
    meta = env.mem.read_word64(model.meta_address(index));
    for (int unsigned s = 0; s < msaa_samples(model.surface.msaa); s++) begin
      if (meta.state[s] == BLK_QUARTER || meta.state[s] == BLK_HALF)
        decode_stored_block(env, model, codec, index, s, blk_state_e'(meta.state[s]), block);
      for (int unsigned pixel = 0; pixel < BlockSamples; pixel++) begin
        key = cz_ref_model::sample_key(index, s, pixel % 8, pixel / 8);
        if (model.read_depth(key, wanted)) begin
          compared++;
          if (meta.state[s] == BLK_CLEARED) begin
            if (wanted != model.surface.depth_clear) errors++;
          end else if (meta.state[s] == BLK_RAW) begin
            if (env.mem.read_word32(model.depth_address(index, s, pixel % 8, pixel / 8)) != wanted)
              errors++;
          end else if (block[pixel] != depth_order(wanted, model.surface.fmt)) begin
            errors++;
          end
        end
        if (model.read_stencil(key, wanted_stencil)) begin
          compared++;
          if (meta.stencil_cleared) begin
            if (wanted_stencil != model.surface.stencil_clear) errors++;
          end else if (env.mem.read_byte(
                  model.stencil_address(index, s, pixel % 8, pixel / 8)
              ) != wanted_stencil) begin
            errors++;
          end
        end
      end
    end
  end
  env.check(errors == 0, $sformatf(
            "drained image: %0d of %0d samples differ from the model", errors, compared));
  $display("pwr_drain: drained image compared %0d samples, %0d mismatches", compared, errors);
endtask

// Waits for the Q-channel to answer a request, up to max_cycles
task automatic pwr_wait_answer(cz_env env, output bit accepted, output bit denied,
                               output longint unsigned waited, input longint unsigned max_cycles);
  waited = 0;
  do begin
    `CZ_NEXT_EDGE(env.ctrl.cb)
    waited++;
  end while (env.ctrl.cb.qaccept_n && !env.ctrl.cb.qdeny && waited < max_cycles);
  accepted = !env.ctrl.cb.qaccept_n;
  denied   = env.ctrl.cb.qdeny;
endtask

task automatic pwr_release(cz_env env);
  longint unsigned waited = 0;
  env.ctrl.cb.qreq_n <= 1'b1;
  do begin
    `CZ_NEXT_EDGE(env.ctrl.cb)
    waited++;
  end while ((!env.ctrl.cb.qaccept_n || env.ctrl.cb.qdeny) && waited < 16);
  env.check(env.ctrl.cb.qaccept_n && !env.ctrl.cb.qdeny, $sformatf(
            "Q-channel back in Q_RUN %0d cycles after the release", waited));
endtask

// Quiescence request with a draw in flight: denied while the draw is open,
// then accepted with dirty lines, and the block resumes afterwards.
task automatic test_pwr_drain(cz_env env);
  cz_model_flow flow;
  cz_triangle_t triangle;
  bit accepted, denied;
  longint unsigned waited;
  bit [31:0] data;
  int unsigned denies;
  flow = new(env, "pwr_drain");
  flow.stress();
  env.cfg.watchdog_cycles = 400_000;
  flow.start_checker();

  flow.set_surface(64, 48, 1, MSAA_4X, FMT_D24);
  flow.clear(1, 1, 32'h00FF_FFFF, 8'h00);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(1);

  // DENIED WHILE THE DRAW IS OPEN
  // No tile has been sent yet, so the end-of-draw beat cannot have been taken.
  regs_wait_for(env, RegStatus, 32'h0000_0100, 32'h0000_0100, 10_000, "draw 1 has a context");
  env.ctrl.cb.qreq_n <= 1'b0;
  pwr_wait_answer(env, accepted, denied, waited, 100);
  env.check(denied && !accepted && waited <= 4, $sformatf(
            "request with a draw open: accepted %0d, denied %0d after %0d cycles",
            accepted,
            denied,
            waited
            ));
  pwr_release(env);

  triangle.x = '{3.2, 60.7, 20.1};
  triangle.y = '{2.5, 17.0, 45.3};
  triangle.z = '{0.2, 0.5, 0.8};
  triangle.layer = 0;
  triangle.back_facing = 0;
  void'(flow.raster.draw_triangle(triangle, 1));
  flow.raster.end_draw(1);
  flow.send();

  // RETRY UNTIL ACCEPTED
  denies = 0;
  do begin
    env.wait_cycles(40);
    env.ctrl.cb.qreq_n <= 1'b0;
    pwr_wait_answer(env, accepted, denied, waited, 200_000);
    if (denied) begin
      denies++;
      pwr_release(env);
    end
  end while (denied && denies < 400);
  env.check(accepted, $sformatf("request accepted after %0d denies", denies));
  $display("pwr_drain: accepted after %0d denies, drain of %0d cycles", denies, waited);

  // QUIESCED
  env.check(env.mem.quiet(), "no AXI transaction outstanding at the accept");
  env.check(!env.ctrl.cb.qactive, "qactive low while quiesced and empty");
  env.expect_reg(RegStatus, 32'h0000_000A, 32'h0000_FF0F, "STATUS while quiesced");
  env.wait_cycles(20);
  env.expect_reg(RegPwrStatus, 32'h0000_0000, 32'h0000_FFFF, "PWR_STATUS while quiesced");
  pwr_check_drained_image(env, flow);

  // A command pushed while quiesced waits for the exit
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LEQUAL));
  env.wait_cycles(4);
  env.check(env.ctrl.cb.qactive, "qactive high with a command held");
  env.read_reg(RegStatus, data);
  env.check(data[1] == 1'b0 && data[3] == 1'b1, $sformatf(
            "STATUS with a command held while quiesced: %08h", data));
  env.check(env.ctrl.cb.qaccept_n == 1'b0, "still quiesced with a command held");
  pwr_release(env);

  // RESUME
  flow.draw_begin(2);
  triangle.z = '{0.1, 0.3, 0.6};
  void'(flow.raster.draw_triangle(triangle, 2));
  flow.raster.end_draw(2);
  flow.send();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(pwr_drain)
