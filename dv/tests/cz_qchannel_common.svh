// A QUARTER or HALF block as stored in memory, decoded by the codec model
function automatic void decode_stored_block(cz_env env, cz_ref_model model, cz_ddpcm_model codec,
                                            int unsigned index, int unsigned sample,
                                            blk_state_e state,
                                            output cz_ddpcm_model::value_t block[]);
  cz_ddpcm_model::image_t image;
  image = '0;
  for (int unsigned k = 0; k < state_chunks(state); k++)
  for (int unsigned w = 0; w < 16; w++)
  image[512*k+32*w+:32] = env.mem.read_word32(model.depth_address(index, sample, 0, 2 * k) + w * 4);
  codec.decode(state, image, block);
endfunction

// At every accept: the model caught up with the drained work, nothing owed,
// no AXI transaction outstanding, and memory equal to the model's surface as
// the block leaves it after a write-back, without DECOMPRESS.
class cz_quiesce_image_check extends cz_quiesce_check;
  cz_model_flow flow;
  int unsigned layers;  // layers checked, from 0
  bit expect_idle = 1'b1;  // nothing offered and no command held while quiesced
  longint unsigned checked;

  function new(cz_model_flow flow, int unsigned layers);
    this.flow   = flow;
    this.layers = layers;
  endfunction

  virtual task at_accept(cz_qchannel_model qchannel);
    cz_env env;
    bit [31:0] status;
    bit [31:0] power;
    env = flow.env;
    env.wait_cycles(2);
    flow.model.run_commands();
    env.check(flow.model.outstanding() == 0, $sformatf(
              "accepted with %0d tiles or results of the model still owed", flow.model.outstanding()
              ));
    env.check(env.mem.quiet(), $sformatf(
              "accepted with %0d reads and %0d writes outstanding on AXI",
              env.mem.outstanding_reads(),
              env.mem.outstanding_writes()
              ));
    env.read_reg(RegStatus, status);
    env.check(status[3], $sformatf("quiesced, STATUS 0x%08h has bit 3 clear", status));
    if (expect_idle)
      env.check(status[0] == 0 && status[15:8] == 0, $sformatf(
                "quiesced, STATUS 0x%08h shows busy or contexts in use", status));
    if (flow.model.surface.valid)
      for (int unsigned layer = 0; layer < layers && layer < flow.model.surface.layers; layer++)
        check_written_back(flow, layer);
    if (expect_idle) begin
      env.wait_cycles(20);
      env.read_reg(RegPwrStatus, power);
      env.check(power[15:0] == 0, $sformatf(
                "quiesced for 20 cycles, PWR_STATUS 0x%04h, expected every enable low", power[15:0]
                ));
    end
    checked++;
  endtask

  // Memory after a write-back: RAW blocks hold the model's samples, QUARTER
  // and HALF blocks decode to them, CLEARED blocks stand for the clear value,
  // and the bounds bracket the tile.
  static function void check_written_back(cz_model_flow flow, int unsigned layer);
    cz_ref_model model;
    meta_entry_t meta;
    depth_t wanted;
    stencil_t wanted_stencil;
    depth_t low;
    depth_t high;
    bit any;
    int unsigned samples;
    int unsigned index;
    int unsigned mismatches_before;
    longint unsigned compared;
    longint key;
    string where;
    cz_ddpcm_model codec;
    cz_ddpcm_model::value_t block[];
    model = flow.model;
    samples = msaa_samples(model.surface.msaa);
    mismatches_before = flow.image_mismatches;
    codec = new();
    compared = 0;
    for (int unsigned tile = 0; tile < model.layer_tiles(); tile++) begin
      index = layer * model.layer_tiles() + tile;
      where = $sformatf(
          "quiesced: layer %0d tile (%0d,%0d)",
          layer,
          tile % model.surface.tiles_x,
          tile / model.surface.tiles_x
      );
      meta = flow.env.mem.read_word64(model.meta_address(index));
      if (meta.spare != 0) flow.image_error($sformatf("%s spare bits %02h", where, meta.spare));
      any = 0;
      for (int unsigned s = 0; s < MaxBlocks; s++) begin
        if (s >= samples) begin
          if (meta.state[s] != BLK_CLEARED)
            flow.image_error(
                $sformatf("%s block %0d state %0d beyond the sample count", where, s, meta.state[s]
                ));
          continue;
        end
        if (meta.state[s] == BLK_QUARTER || meta.state[s] == BLK_HALF)
          decode_stored_block(flow.env, model, codec, index, s, blk_state_e'(meta.state[s]), block);
        for (int unsigned pixel = 0; pixel < BlockSamples; pixel++) begin
          key = cz_ref_model::sample_key(index, s, pixel % 8, pixel / 8);
          if (!model.read_depth(key, wanted)) continue;
          compared++;
          if (!any || model.order(wanted) < low) low = model.order(wanted);
          if (!any || model.order(wanted) > high) high = model.order(wanted);
          any = 1;
          if (meta.state[s] == BLK_CLEARED && wanted != model.surface.depth_clear)
            flow.image_error($sformatf(
                             "%s block %0d CLEARED, pixel (%0d,%0d) expected %08h, clear value %08h",
                             where,
                             s,
                             pixel % 8,
                             pixel / 8,
                             wanted,
                             model.surface.depth_clear
                             ));
          if ((meta.state[s] == BLK_QUARTER || meta.state[s] == BLK_HALF) &&
              block[pixel] != model.order(wanted))
            flow.image_error($sformatf(
                             "%s block %0d pixel (%0d,%0d) decodes to order %08h, expected %08h",
                             where,
                             s,
                             pixel % 8,
                             pixel / 8,
                             block[pixel],
                             model.order(wanted)
                             ));
          if (meta.state[s] == BLK_RAW && flow.env.mem.read_word32(
                  model.depth_address(index, s, pixel % 8, pixel / 8)
              ) != wanted)
            flow.image_error($sformatf(
                             "%s block %0d pixel (%0d,%0d) depth %08h, expected %08h",
                             where,
                             s,
                             pixel % 8,
                             pixel / 8,
                             flow.env.mem.read_word32(
                                 model.depth_address(index, s, pixel % 8, pixel / 8)
                             ),
                             wanted
                             ));
          if (!model.read_stencil(key, wanted_stencil)) continue;
          compared++;
          if (meta.stencil_cleared && wanted_stencil != model.surface.stencil_clear)
            flow.image_error($sformatf(
                             "%s stencil cleared, sample %0d pixel (%0d,%0d) expected %02h",
                             where,
                             s,
                             pixel % 8,
                             pixel / 8,
                             wanted_stencil
                             ));
          if (!meta.stencil_cleared && flow.env.mem.read_byte(
                  model.stencil_address(index, s, pixel % 8, pixel / 8)
              ) != wanted_stencil)
            flow.image_error($sformatf(
                             "%s sample %0d pixel (%0d,%0d) stencil %02h, expected %02h",
                             where,
                             s,
                             pixel % 8,
                             pixel / 8,
                             flow.env.mem.read_byte(
                                 model.stencil_address(index, s, pixel % 8, pixel / 8)
                             ),
                             wanted_stencil
                             ));
        end
      end
      if (any && hiz_lo(meta.zmin, model.surface.fmt) > low)
        flow.image_error(
            $sformatf("%s zmin %06h above the lowest sample (order %08h)", where, meta.zmin, low));
      if (any && hiz_hi(meta.zmax, model.surface.fmt) < high)
        flow.image_error(
            $sformatf("%s zmax %06h below the highest sample (order %08h)", where, meta.zmax, high
            ));
    end
    $display("%s: quiesced, layer %0d memory checked, %0d samples compared, %0d mismatches",
             model.name, layer, compared, flow.image_mismatches - mismatches_before);
    flow.env.check(compared != 0, $sformatf("quiesced: layer %0d has no defined sample", layer));
    flow.env.check(flow.image_mismatches == mismatches_before, $sformatf(
                   "quiesced: layer %0d memory has %0d mismatches",
                   layer,
                   flow.image_mismatches - mismatches_before
                   ));
  endfunction
endclass

// Random triangles of one draw over a small surface
function automatic void qchannel_random_draw(cz_model_flow flow, int unsigned width,
                                             int unsigned height, int unsigned layers, msaa_e msaa,
                                             fmt_e fmt, draw_id_t draw_id, int unsigned triangles);
  cz_scene shapes;
  cz_triangle_t triangle;
  shapes = new(width, height, layers, msaa, fmt);
  shapes.min_side = 4.0;
  shapes.max_side = 48.0;
  shapes.min_depth = 0.0;
  shapes.max_depth = 1.0;
  repeat (triangles) begin
    triangle = shapes.random_triangle($urandom_range(layers - 1));
    triangle.back_facing = $urandom_range(1);
    void'(flow.raster.draw_triangle(triangle, draw_id));
  end
  flow.raster.end_draw(draw_id);
endfunction

// Random state with stencil on every third draw
function automatic depth_state_t qchannel_random_state(cz_model_flow flow, fmt_e fmt);
  depth_state_t state;
  state = cz_ref_model::make_state(fmt, cmp_e'($urandom_range(7)), $urandom_range(3) != 0);
  if ($urandom_range(1) == 0) begin
    state.depth_func  = CMP_LESS;
    state.depth_write = 1;
  end
  if ($urandom_range(2) == 0) begin
    state.stencil_enable = 1;
    state.front = random_face();
    state.back = random_face();
  end
  return state;
endfunction

// One handshake that must end in the given answer
task automatic qchannel_expect(cz_env env, bit want_accept, string what, int unsigned hold = 8);
  bit accepted;
  bit denied;
  env.qchannel.request(accepted, denied, hold);
  env.check(accepted == want_accept && denied == !want_accept, $sformatf(
            "%s: request %s, expected %s",
            what,
            accepted ? "accepted" : (denied ? "denied" : "cut"),
            want_accept ? "accept" : "deny"
            ));
endtask

// Handshake rules held over the whole test
function automatic void qchannel_finish(cz_env env);
  env.qchannel.report();
  env.check(env.qchannel.violations == 0, $sformatf(
            "%0d Q-channel rule violations", env.qchannel.violations));
endfunction

// After a reset with qreq_ni high: qaccept_no and qdeny_o low in every reset
// cycle, then qaccept_no high from the model's exit cycle and the channel in Q_RUN
task automatic qchannel_check_reset_exit(cz_env env, string what);
  int unsigned waited;
  waited = 0;
  while ((env.qchannel.reset_active || env.qchannel.state != cz_qchannel_model::QRun) &&
         waited < cz_qchannel_model::ResetAcceptCycle + 8) begin
    env.wait_cycles(1);
    waited++;
  end
  env.check(env.qchannel.reset_outputs_high == 0, $sformatf(
            "%s: qaccept_no or qdeny_o high in %0d cycles of the reset",
            what,
            env.qchannel.reset_outputs_high
            ));
  env.check(env.qchannel.reset_accept_cycle == cz_qchannel_model::ResetAcceptCycle, $sformatf(
            "%s: qaccept_no high from cycle %0d after the rst_ni rise, expected cycle %0d",
            what,
            env.qchannel.reset_accept_cycle,
            cz_qchannel_model::ResetAcceptCycle
            ));
  env.check(env.qchannel.state == cz_qchannel_model::QRun, $sformatf(
            "%s: channel in %s after the reset, expected Q_RUN", what, env.qchannel.state.name()));
endtask
