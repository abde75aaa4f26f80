// One block through the encoder and a decoder, the QUARTER stages against the format rules by assume-guarantee.
module cz_ddpcm_quarter_formal
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side  = 4,
    parameter int unsigned Width = 32,
    // 0 encoder fields, 1 bridge, 2 choice, 3 format fields, 4 format,
    // 5 decoder, 6 decoder rules, 7 identity
    parameter int unsigned Lemma = 0
) (
    input logic clk_i,

    input logic [Side*Side-1:0][Width-1:0] idle_block_i  // samples while no block is offered
);
  `include "cz_ddpcm_spec.svh"

  localparam int unsigned KQ = quarter_residual_width(Side, Width);
  localparam int unsigned CorrWidth = correction_width(Side, Width);
  localparam int unsigned PrefixWidth = KQ + index_width(Side);
  localparam int unsigned TreeStage = 1 + bounds_latency(SpecCount);
  localparam int unsigned HalfStage = 1 + half_latency();
  localparam int unsigned EncLatency = (TreeStage > HalfStage) ? TreeStage : HalfStage;

  // Cycles from the start: reset, a cycle without ready, the take, then the
  // encoder stages and the push into the skid buffer
  localparam int unsigned TakeCycle = 2;
  localparam int unsigned PushCycle = TakeCycle + EncLatency;
  // One sample of every field per cycle, then the plane, then all at once
  localparam int unsigned Parts = SpecCount + 2;
  localparam int unsigned LastCycle = PushCycle + Parts;
  localparam int unsigned CycleWidth = 6;  // past the last cycle of every task

  typedef logic [KQ-1:0] quarter_field_t;
  typedef logic [PrefixWidth-1:0] prefix_t;
  typedef logic [CorrWidth-1:0] corr_t;

  logic rst_ni;
  logic init_q = 1'b1;
  logic [CycleWidth-1:0] cycle_q = '0;

  logic in_valid, in_ready, take;
  spec_block_t in_block, block_q;
  logic taken_q;

  logic out_valid;
  blk_state_e out_state;
  spec_image_t out_data;
  spec_value_t unused_min, unused_max;
  logic unused_user;

  // ===========================================================================
  // RESET AND STIMULUS
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  assign rst_ni = !init_q;

  // The block under test is a register per sample without reset that holds
  // its value, so it starts at any value and is one solver variable per
  // sample in every step. It is offered from the first cycle after reset
  // until it is taken.
  for (genvar p = 0; p < SpecCount; p++) begin : g_block
    spec_value_t sample_q;

    always_ff @(posedge clk_i) sample_q <= sample_q;

    assign block_q[p] = sample_q;
  end

  assign in_valid = rst_ni && !taken_q;
  assign take = in_valid && in_ready;
  assign in_block = in_valid ? block_q : idle_block_i;

  always_ff @(posedge clk_i) begin
    if (init_q) taken_q <= 1'b0;
    else if (take) taken_q <= 1'b1;
  end

  // The encoder is ready from the second cycle after reset, because its
  // output is always taken
  logic running_q;

  always_ff @(posedge clk_i) running_q <= rst_ni;

  always_comb assume (in_ready == running_q);

  // ===========================================================================
  // ENCODER
  // ===========================================================================
  cz_ddpcm_enc #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(1)
  ) u_enc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_block_i (in_block),
      .in_user_i  (1'b0),
      .out_valid_o(out_valid),
      .out_ready_i(1'b1),
      .out_state_o(out_state),
      .out_data_o (out_data),
      .out_min_o  (unused_min),
      .out_max_o  (unused_max),
      .out_user_o (unused_user)
  );

  // ===========================================================================
  // QUARTER FIELDS
  // ===========================================================================
  // The QUARTER registers are read in the cycle their block enters the skid
  // buffer and held. The bridge and choice tasks cut them out of the
  // encoder, so there they are free values, and the guarantee that the task
  // before proves is assumed instead.
  logic push, captured_q;
  logic [SpecCount-1:0] fit_q;
  quarter_field_t [SpecCount-1:0] field_q;
  spec_plane_t plane_q;
  logic [$clog2(Parts+1)-1:0] part_q;

  assign push = u_enc.u_flow.valid_q[EncLatency-1];

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      captured_q <= 1'b0;
      part_q <= '0;
    end else begin
      if (push) captured_q <= 1'b1;
      if (captured_q && part_q < Parts) part_q <= part_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      fit_q <= u_enc.u_quarter.fit_q;
      field_q <= u_enc.u_quarter.field_q;
      plane_q <= '{
          a: u_enc.u_quarter.anchor_q,
          dx: u_enc.u_quarter.step_x_q,
          dy: u_enc.u_quarter.step_y_q
      };
    end
  end

  // Residual at sample p as differences of differences, in the order of the
  // QUARTER module
  function automatic spec_value_t staged_step(int p);
    if (p == 0) return block_q[p];
    if (p < Side) return block_q[p] - block_q[p-1];
    return block_q[p] - block_q[p-Side];
  endfunction

  function automatic spec_value_t staged_residual(int p);
    if (p < 2 * Side) return staged_step(p) - staged_step(p - 1);
    return staged_step(p) - staged_step(p - Side);
  endfunction

  function automatic spec_plane_t staged_plane();
    return '{a: staged_step(0), dx: staged_step(1), dy: staged_step(Side)};
  endfunction

  function automatic bit field_staged_ok(int p);
    spec_value_t r;
    if (!spec_quarter_slot(p)) return fit_q[p];
    r = staged_residual(p);
    return fit_q[p] == spec_fits_quarter(r) && field_q[p] == r[KQ-1:0];
  endfunction

  function automatic bit field_ok(int p);
    spec_value_t r;
    if (!spec_quarter_slot(p)) return fit_q[p];
    r = spec_quarter_residual(block_q, p % Side, p / Side);
    return fit_q[p] == spec_fits_quarter(r) && field_q[p] == r[KQ-1:0];
  endfunction

  logic fields_staged_ok, fields_ok;

  always_comb begin
    fields_staged_ok = 1'b1;
    fields_ok = 1'b1;
    for (int p = 0; p < SpecCount; p++) begin
      if (part_q == p || part_q == Parts - 1) begin
        fields_staged_ok &= field_staged_ok(p);
        fields_ok &= field_ok(p);
      end
    end
    if (part_q == SpecCount || part_q == Parts - 1) begin
      fields_staged_ok &= plane_q == staged_plane();
      fields_ok &= plane_q == spec_quarter_plane(block_q);
    end
  end

  // ===========================================================================
  // CHOICE AND FORMAT
  // ===========================================================================
  blk_state_e held_state_q;
  spec_image_t held_image_q, expected;
  logic choice_ok;

  assign expected = spec_quarter_image(block_q);

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      held_state_q <= out_state;
      held_image_q <= out_data;
    end
  end

  assign choice_ok = held_state_q == BLK_QUARTER && held_image_q == expected;

  // The rules' QUARTER decode of the rules' image, written out as the plane
  // and the widened residuals of the image into the closed form. Every word
  // is a wire of its own, so that the format task can cut each one and
  // assume it equal to a term of the block, which the solver substitutes.
  spec_value_t format_anchor, format_step_x, format_step_y;
  logic [SpecCount-1:0][Width-1:0] format_wide;
  spec_block_t format_decoded;
  logic [SpecCount-1:0] format_ok;
  logic format_fields_ok;

  assign format_anchor = expected[0+:Width];
  assign format_step_x = expected[Width+:Width];
  assign format_step_y = expected[2*Width+:Width];

  for (genvar p = 0; p < SpecCount; p++) begin : g_format
    spec_value_t wide;

    if (spec_quarter_slot(p)) begin : g_slot
      assign wide = spec_widen_quarter(expected[3*Width+p*SpecQuarterWidth+:SpecQuarterWidth]);
    end else begin : g_step
      assign wide = '0;
    end

    assign format_wide[p] = wide;
  end

  assign format_decoded = spec_closed_form(
      '{a: format_anchor, dx: format_step_x, dy: format_step_y}, format_wide
  );

  always_comb begin
    format_fields_ok = format_anchor == spec_quarter_plane(block_q).a && format_step_x ==
        spec_quarter_plane(block_q).dx && format_step_y == spec_quarter_plane(block_q).dy;
    for (int p = 0; p < SpecCount; p++) begin
      format_ok[p] = format_decoded[p] == block_q[p];
      if (spec_quarter_slot(p)) begin
        format_fields_ok &= format_wide[p] == spec_quarter_residual(block_q, p % Side, p / Side);
      end
    end
  end

  // ===========================================================================
  // DECODER
  // ===========================================================================
  // The encoded block goes on into a decoder, whose output is always taken
  localparam int unsigned DecLatency = 2 + correction_latency() + bounds_latency(SpecCount);
  localparam int unsigned DecodedCycle = PushCycle + 1 + DecLatency + 1;
  localparam int unsigned EndCycle = DecodedCycle + SpecCount;
  localparam int unsigned DecBasesCycle = PushCycle + 1 + 2;
  localparam int unsigned DecPartialCycle = DecBasesCycle + 1;
  localparam int unsigned DecSampleCycle = DecPartialCycle + 1;

  logic dec_ready, dec_valid;
  spec_block_t dec_block, held_block_q;
  spec_value_t unused_dec_min, unused_dec_max;
  logic unused_dec_user;
  logic [$clog2(SpecCount+1)-1:0] sample_q;  // one sample per cycle

  cz_ddpcm_dec #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(1)
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (dec_ready),
      .in_state_i (out_state),
      .in_data_i  (out_data),
      .in_user_i  (1'b0),
      .out_valid_o(dec_valid),
      .out_ready_i(1'b1),
      .out_block_o(dec_block),
      .out_min_o  (unused_dec_min),
      .out_max_o  (unused_dec_max),
      .out_user_o (unused_dec_user)
  );

  blk_state_e  taken_state_q;
  spec_image_t taken_image_q;

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      taken_state_q <= out_state;
      taken_image_q <= out_data;
    end
  end

  // Decoded QUARTER samples in the decoder's order (row base and column term,
  // then the correction from prefix sums of the sign-extended fields at the
  // decoder's narrow widths) with products as repeated sums. The decoder task
  // proves the registers against this staged form, and the rules task proves
  // the rules' decode from it, one sample per cycle.
  function automatic spec_value_t taken_value(int index);
    return taken_image_q[index*Width+:Width];
  endfunction

  function automatic quarter_field_t taken_field(int p);
    return taken_image_q[3*Width+p*KQ+:KQ];
  endfunction

  function automatic spec_value_t staged_base_row(int y);
    return taken_value(0) + spec_times(taken_value(2), y);
  endfunction

  function automatic spec_value_t staged_base_column(int x);
    return spec_times(taken_value(1), x);
  endfunction

  // Row 0 from x = 2, row 1 from x = 1, columns from y = 2
  function automatic prefix_t staged_term(int x, int y);
    if ((y == 0 && x < 2) || (y == 1 && x < 1)) return '0;
    return prefix_t'(signed'(taken_field(y * Side + x)));
  endfunction

  function automatic prefix_t staged_row_sum(int y, int x);
    prefix_t sum;
    sum = '0;
    for (int k = 0; k <= x; k++) sum += staged_term(k, y);
    return sum;
  endfunction

  function automatic prefix_t staged_column_sum(int x, int y);
    prefix_t sum;
    sum = '0;
    for (int k = 2; k <= y; k++) sum += staged_term(x, k);
    return sum;
  endfunction

  function automatic corr_t corr_times(corr_t value, int factor);
    corr_t sum;
    sum = '0;
    for (int k = 0; k < Side; k++) begin
      if (k < factor) sum += value;
    end
    return sum;
  endfunction

  function automatic corr_t staged_corr(int p);
    corr_t sum;
    sum = corr_times(corr_t'(signed'(staged_row_sum(1, p % Side))), p / Side);
    for (int k = 0; k <= p % Side; k++) sum += corr_t'(signed'(staged_row_sum(0, k)));
    for (int k = 0; k <= p / Side; k++) sum += corr_t'(signed'(staged_column_sum(p % Side, k)));
    return sum;
  endfunction

  function automatic spec_value_t staged_partial(int p);
    return staged_base_row(p / Side) + staged_base_column(p % Side);
  endfunction

  function automatic spec_value_t staged_decoded(int p);
    return staged_partial(p) + spec_value_t'(signed'(staged_corr(p)));
  endfunction

  logic dec_bases_ok, dec_partial_ok, dec_sample_ok, decoded_staged_ok, decoded_ok;
  logic identity_ok;
  spec_block_t rules_decoded;

  assign rules_decoded = spec_decode(BLK_QUARTER, taken_image_q);

  always_comb begin
    dec_bases_ok = 1'b1;
    dec_partial_ok = u_dec.partial_quarter_q;
    dec_sample_ok = 1'b1;
    decoded_staged_ok = 1'b1;
    decoded_ok = 1'b1;
    identity_ok = 1'b1;
    for (int i = 0; i < Side; i++) begin
      dec_bases_ok &= u_dec.base_row_q[0][i] == staged_base_row(i);
      dec_bases_ok &= u_dec.base_column_q[0][i] == staged_base_column(i);
      dec_bases_ok &= u_dec.u_corr.row0_sum_q[i] == staged_row_sum(0, i);
      dec_bases_ok &= u_dec.u_corr.row1_sum_q[i] == staged_row_sum(1, i);
      for (int x = 0; x < Side; x++) begin
        dec_bases_ok &= u_dec.u_corr.column_sum_q[x][i] == staged_column_sum(x, i);
      end
    end
    for (int p = 0; p < SpecCount; p++) begin
      dec_partial_ok &= u_dec.partial_q[p] == staged_partial(p);
      dec_partial_ok &= u_dec.u_corr.corr_o[p] == staged_corr(p);
      dec_sample_ok &= u_dec.sample_q[p] == staged_decoded(p);
      decoded_staged_ok &= held_block_q[p] == staged_decoded(p);
      if (sample_q == p) decoded_ok &= held_block_q[p] == rules_decoded[p];
      identity_ok &= held_block_q[p] == block_q[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) sample_q <= '0;
    else if (cycle_q > CycleWidth'(DecodedCycle) && sample_q < SpecCount)
      sample_q <= sample_q + 1'b1;
    if (dec_valid) held_block_q <= dec_block;
  end

  // Decoded samples are checked one per cycle
  logic checking;

  assign checking = cycle_q > CycleWidth'(DecodedCycle) && cycle_q <= CycleWidth'(EndCycle);

  // The decoder tasks assume a QUARTER image in every cycle after it is taken
  logic taken_quarter_q;

  always_ff @(posedge clk_i) begin
    if (init_q) taken_quarter_q <= 1'b1;
    else if (cycle_q > CycleWidth'(PushCycle + 1) && taken_state_q != BLK_QUARTER)
      taken_quarter_q <= 1'b0;
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  // The format lemma holds in every cycle, reset included, because it reads
  // only the block and the rules. Its checks carry no condition, so the
  // solver meets the assumed equalities at the top level and substitutes them.
  always_comb begin
    if (Lemma == 3) begin
      assume (spec_quarter_fits(block_q));
      assert (format_fields_ok);
    end
    if (Lemma == 4) begin
      assume (format_fields_ok);
      assert (&format_ok);
    end
  end

  // Checked in the cycle they name, so the last step of a task is checked
  always_comb begin
    if (rst_ni) begin
      assert (take == (cycle_q == CycleWidth'(TakeCycle)));
      assert (push == (cycle_q == CycleWidth'(PushCycle)));
      assert (out_valid == (cycle_q == CycleWidth'(PushCycle + 1)));
      assert (cycle_q != CycleWidth'(LastCycle) || (captured_q && part_q == Parts - 1));
      if (out_valid) assert (dec_ready);
      assert (dec_valid == (cycle_q == CycleWidth'(DecodedCycle)));

      // Encoder fields against the staged form, then against the rules
      if (Lemma == 0 && captured_q && part_q < Parts) assert (fields_staged_ok);
      if (Lemma == 1 && captured_q && part_q < Parts) begin
        assume (fields_staged_ok);
        assert (fields_ok);
      end

      // The choice reads every field at once, for blocks that the rules
      // encode as QUARTER
      if (Lemma == 2 && cycle_q == CycleWidth'(LastCycle)) begin
        assume (fields_ok);
        assume (spec_quarter_fits(block_q));
        assert (choice_ok);
      end

      // Decoder on a QUARTER image against the staged form, with the stage
      // registers on the way. The encoder's output is cut, so the image is
      // free.
      if ((Lemma == 5 || Lemma == 6) && cycle_q > CycleWidth'(PushCycle + 1)) begin
        assume (taken_state_q == BLK_QUARTER);
      end
      if (Lemma == 5) begin
        if (cycle_q == CycleWidth'(DecBasesCycle)) assert (dec_bases_ok);
        if (cycle_q == CycleWidth'(DecPartialCycle)) assert (dec_partial_ok);
        if (cycle_q == CycleWidth'(DecSampleCycle)) assert (dec_sample_ok);
        if (cycle_q == CycleWidth'(DecodedCycle + 1)) assert (decoded_staged_ok);
      end

      // The staged form against the rules, with the decoder's output cut,
      // one sample per cycle
      if (Lemma == 6 && checking) begin
        if (cycle_q == CycleWidth'(DecodedCycle + 1)) assume (decoded_staged_ok);
        assert (decoded_ok);
        assert (cycle_q != CycleWidth'(EndCycle) || sample_q == SpecCount - 1);
      end

      // Decode of encode for QUARTER blocks. The encoder's output, the
      // decoded block and the rules' image are cut, and each guarantee is
      // assumed in the cycle where its task checks it.
      if (Lemma == 7) begin
        assume (spec_quarter_fits(block_q));
        if (cycle_q == CycleWidth'(LastCycle)) begin
          assume (choice_ok);
          assume (&format_ok);
        end
        if (checking && taken_quarter_q && taken_state_q == BLK_QUARTER) assume (decoded_ok);
        if (cycle_q == CycleWidth'(EndCycle + 1)) assert (identity_ok);
      end
    end
  end

endmodule
