// One block through the encoder and a decoder, the HALF stages against the format rules by assume-guarantee.
module cz_ddpcm_enc_half_formal
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side  = 4,
    parameter int unsigned Width = 36,
    // 0 to 3 corner, 4 QUARTER fits, 5 bridge, 6 choice, 7 decoder,
    // 8 decoder bridge, 9 decoder rules, 10 identity
    parameter int unsigned Lemma = 0,
    parameter int unsigned Pair  = 0    // choice and identity: the first covering pair
) (
    input logic clk_i,

    input logic [Side*Side-1:0][Width-1:0] idle_block_i  // samples while no block is offered
);
  `include "cz_ddpcm_spec.svh"

  localparam int unsigned Corners = 4;
  localparam int unsigned KH = half_residual_width(Side, Width);
  localparam int unsigned TreeStage = 1 + bounds_latency(SpecCount);
  localparam int unsigned HalfStage = 1 + half_latency();
  localparam int unsigned EncLatency = (TreeStage > HalfStage) ? TreeStage : HalfStage;

  // Cycles from the start: reset, a cycle without ready, the take, then the
  // corner stages and the push into the skid buffer
  localparam int unsigned TakeCycle = 2;
  localparam int unsigned StepsCycle = TakeCycle + EncLatency - half_latency() + 1;
  localparam int unsigned BasesCycle = StepsCycle + 1;
  localparam int unsigned PushCycle = TakeCycle + EncLatency;
  // One sample of every candidate per cycle, then the planes, then every
  // candidate at once
  localparam int unsigned Parts = SpecCount + 2;
  localparam int unsigned LastCycle = PushCycle + Parts;  // the sby depth is one more
  localparam int unsigned CycleWidth = 6;  // past the last cycle of every task

  typedef logic [KH-1:0] half_field_t;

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

  // The block under test is a register without reset that holds its value,
  // so it starts at any value and is one solver variable per sample in every
  // step. It is offered from the first cycle after reset until it is taken.
  always_ff @(posedge clk_i) block_q <= block_q;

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
  // CANDIDATES
  // ===========================================================================
  // The candidates are read in the cycle their block enters the skid buffer
  // and held. The bridge and choice tasks cut the corner planes and the
  // QUARTER fits out of the encoder, so there they are free values, and the
  // guarantee that the other tasks prove is assumed instead.
  logic push, captured_q;
  logic [Corners-1:0][SpecCount-1:0] fit_q;
  half_field_t [Corners-1:0][SpecCount-1:0] residual_q;
  spec_plane_t [Corners-1:0] plane_q;
  logic [SpecCount-1:0] quarter_fit_q;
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
      fit_q <= u_enc.u_half.fit;
      residual_q <= u_enc.u_half.residual;
      quarter_fit_q <= u_enc.u_quarter.fit_q;
      for (int c = 0; c < Corners; c++) begin
        plane_q[c] <= '{
            a: u_enc.u_half.plane_a[c],
            dx: u_enc.u_half.plane_dx[c],
            dy: u_enc.u_half.plane_dy[c]
        };
      end
    end
  end

  // Plane of corner c and its residuals, formed in the order of the corner
  // module (row base, then column term) but with products as repeated sums.
  // The corner tasks prove the registers against this staged form, where the
  // solver meets the same sums, and the bridge task proves the staged form
  // against the rules, where yices normalizes the sums.
  function automatic int corner_x(int c);
    return (c % 2 == 1) ? Side - 1 : 0;
  endfunction

  function automatic int corner_y(int c);
    return (c / 2 == 1) ? Side - 1 : 0;
  endfunction

  function automatic spec_value_t staged_corner(int c);
    return block_q[corner_y(c)*Side+corner_x(c)];
  endfunction

  function automatic spec_plane_t staged_plane(int c);
    spec_plane_t plane;
    int here;
    here = corner_y(c) * Side + corner_x(c);
    plane.dx = (corner_x(c) == 0) ? block_q[here+1] - block_q[here] :
        block_q[here] - block_q[here-1];
    plane.dy = (corner_y(c) == 0) ? block_q[here+Side] - block_q[here] :
        block_q[here] - block_q[here-Side];
    plane.a = block_q[here] - spec_times(plane.dx, corner_x(c));
    plane.a = plane.a - spec_times(plane.dy, corner_y(c));
    return plane;
  endfunction

  function automatic spec_value_t staged_row_base(int c, int y);
    spec_value_t corner;
    corner = block_q[corner_y(c)*Side+corner_x(c)];
    if (corner_y(c) == 0) return corner + spec_times(staged_plane(c).dy, y);
    return corner - spec_times(staged_plane(c).dy, corner_y(c) - y);
  endfunction

  function automatic spec_value_t staged_column(int c, int x);
    if (corner_x(c) == 0) return spec_times(staged_plane(c).dx, x);
    return '0 - spec_times(staged_plane(c).dx, corner_x(c) - x);
  endfunction

  // Corner c at sample p in the staged form, and as the rules give it
  function automatic bit corner_staged_ok(int c, int p);
    spec_value_t r;
    r = block_q[p] - staged_row_base(c, p / Side) - staged_column(c, p % Side);
    return fit_q[c][p] == spec_fits_half(r) && residual_q[c][p] == r[KH-1:0];
  endfunction

  function automatic bit corner_ok(int c, int p);
    spec_value_t r;
    r = block_q[p] - spec_plane_at(spec_corner_plane(block_q, c), p % Side, p / Side);
    return fit_q[c][p] == spec_fits_half(r) && residual_q[c][p] == r[KH-1:0];
  endfunction

  // QUARTER residual at sample p as differences of differences, the order of
  // the QUARTER module
  function automatic spec_value_t staged_step(int p);
    if (p == 0) return block_q[p];
    if (p < Side) return block_q[p] - block_q[p-1];
    return block_q[p] - block_q[p-Side];
  endfunction

  function automatic bit quarter_staged_ok(int p);
    spec_value_t r;
    if (!spec_quarter_slot(p)) return quarter_fit_q[p];
    if (p < 2 * Side) r = staged_step(p) - staged_step(p - 1);
    else r = staged_step(p) - staged_step(p - Side);
    return quarter_fit_q[p] == spec_fits_quarter(r);
  endfunction

  function automatic bit quarter_ok(int p);
    spec_value_t r;
    if (!spec_quarter_slot(p)) return quarter_fit_q[p];
    r = spec_quarter_residual(block_q, p % Side, p / Side);
    return quarter_fit_q[p] == spec_fits_quarter(r);
  endfunction

  // Corner registers in the two cycles before the push: the steps, then the
  // plane, row bases and column terms
  logic [Corners-1:0] steps_ok, bases_ok;

  for (genvar c = 0; c < Corners; c++) begin : g_stage
    always_comb begin
      steps_ok[c] = u_enc.u_half.g_corner[c].u_corner.step_corner_q == staged_corner(c);
      steps_ok[c] &= u_enc.u_half.g_corner[c].u_corner.step_dx_q == staged_plane(c).dx;
      steps_ok[c] &= u_enc.u_half.g_corner[c].u_corner.step_dy_q == staged_plane(c).dy;
      bases_ok[c] = u_enc.u_half.g_corner[c].u_corner.plane_a_q == staged_plane(c).a &&
          u_enc.u_half.g_corner[c].u_corner.plane_dx_q == staged_plane(c).dx &&
          u_enc.u_half.g_corner[c].u_corner.plane_dy_q == staged_plane(c).dy;
      for (int i = 0; i < Side; i++) begin
        bases_ok[c] &= u_enc.u_half.g_corner[c].u_corner.row_base_q[i] == staged_row_base(c, i) &&
            u_enc.u_half.g_corner[c].u_corner.column_q[i] == staged_column(c, i);
      end
    end
  end

  logic [Corners:0] staged_ok, candidate_ok;  // corners, then QUARTER

  always_comb begin
    staged_ok = '1;
    candidate_ok = '1;
    for (int p = 0; p < SpecCount; p++) begin
      if (part_q == p || part_q == Parts - 1) begin
        for (int c = 0; c < Corners; c++) begin
          staged_ok[c] &= corner_staged_ok(c, p);
          candidate_ok[c] &= corner_ok(c, p);
        end
        staged_ok[Corners] &= quarter_staged_ok(p);
        candidate_ok[Corners] &= quarter_ok(p);
      end
    end
    if (part_q == SpecCount || part_q == Parts - 1) begin
      for (int c = 0; c < Corners; c++) begin
        staged_ok[c] &= plane_q[c] == staged_plane(c);
        candidate_ok[c] &= plane_q[c] == spec_corner_plane(block_q, c);
      end
    end
  end

  // ===========================================================================
  // CHOICE
  // ===========================================================================
  blk_state_e held_state_q;
  spec_image_t held_image_q, expected;
  logic choice_ok;

  assign expected = spec_half_image(block_q, Pair);

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      held_state_q <= out_state;
      held_image_q <= out_data;
    end
  end

  assign choice_ok = held_state_q == BLK_HALF && held_image_q == expected;

  // ===========================================================================
  // DECODER
  // ===========================================================================
  // The encoded block goes on into a decoder, whose output is always taken
  localparam int unsigned DecLatency = 2 + correction_latency() + bounds_latency(SpecCount);
  localparam int unsigned DecodedCycle = PushCycle + 1 + DecLatency + 1;
  localparam int unsigned EndCycle = DecodedCycle + SpecCount;

  logic dec_ready, dec_valid;
  spec_block_t dec_block, held_block_q;
  spec_value_t unused_dec_min, unused_dec_max;
  logic unused_dec_user;
  logic [$clog2(SpecCount+1)-1:0] sample_q;  // one sample per cycle, then all at once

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

  // Decoded HALF samples in two staged forms. The first is the decoder's
  // sum (row base, column term, residual) with products as repeated sums,
  // formed for both sides and picked by the sample's side. The second picks
  // between the two sides' plane values in the rules' order. The decoder
  // task proves the registers against the first, the bridge proves the
  // second from the first with yices, which normalizes the sums under the
  // same pick, and the rules task proves the rules' form from the second,
  // where only the pick moves into the plane.
  blk_state_e  taken_state_q;
  spec_image_t taken_image_q;

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      taken_state_q <= out_state;
      taken_image_q <= out_data;
    end
  end

  function automatic spec_plane_t taken_plane(int s);
    spec_plane_t plane;
    plane.a  = taken_image_q[3*s*Width+:Width];
    plane.dx = taken_image_q[(3*s+1)*Width+:Width];
    plane.dy = taken_image_q[(3*s+2)*Width+:Width];
    return plane;
  endfunction

  function automatic spec_value_t staged_base_row(int s, int y);
    return taken_plane(s).a + spec_times(taken_plane(s).dy, y);
  endfunction

  function automatic spec_value_t staged_base_column(int s, int x);
    return spec_times(taken_plane(s).dx, x);
  endfunction

  // The side is picked outside the sums in both forms
  function automatic spec_value_t staged_decoded(int p);
    spec_value_t residual, side0, side1;
    residual = spec_widen_half(taken_image_q[SpecHalfBase+p*KH+:KH]);
    side0 = staged_base_row(0, p / Side) + staged_base_column(0, p % Side) + residual;
    side1 = staged_base_row(1, p / Side) + staged_base_column(1, p % Side) + residual;
    return taken_image_q[SpecMaskBase+p] ? side1 : side0;
  endfunction

  function automatic spec_value_t sided_decoded(int p);
    spec_value_t residual, side0, side1;
    residual = spec_widen_half(taken_image_q[SpecHalfBase+p*KH+:KH]);
    side0 = spec_plane_at(taken_plane(0), p % Side, p / Side) + residual;
    side1 = spec_plane_at(taken_plane(1), p % Side, p / Side) + residual;
    return taken_image_q[SpecMaskBase+p] ? side1 : side0;
  endfunction

  localparam int unsigned DecBasesCycle = PushCycle + 1 + 2;
  localparam int unsigned DecPartialCycle = DecBasesCycle + 1;
  localparam int unsigned DecSampleCycle = DecPartialCycle + 1;

  logic dec_bases_ok, dec_partial_ok, dec_sample_ok, decoded_staged_ok, sided_ok, decoded_ok;
  logic identity_ok;
  spec_block_t rules_decoded, format_decoded;
  logic [SpecCount-1:0] covered, format_ok;

  // The rules' decode of the rules' image reads the image through the
  // expected wire, so the join can cut that wire once for the choice and
  // the format lemma together
  assign rules_decoded  = spec_decode(BLK_HALF, taken_image_q);
  assign format_decoded = spec_decode(BLK_HALF, expected);

  // The format lemma as format_half_<Pair> proves it in step p: every sample
  // up to p covered by the pair, then sample p decodes back
  always_comb begin
    logic covered_so_far;
    covered_so_far = 1'b1;
    for (int p = 0; p < SpecCount; p++) begin
      covered[p] = spec_pair_covers_sample(block_q, Pair, p);
      covered_so_far &= covered[p];
      format_ok[p] = !covered_so_far || format_decoded[p] == block_q[p];
    end
  end

  always_comb begin
    dec_bases_ok = 1'b1;
    dec_partial_ok = 1'b1;
    dec_sample_ok = 1'b1;
    decoded_staged_ok = 1'b1;
    sided_ok = 1'b1;
    decoded_ok = 1'b1;
    identity_ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < Side; i++) begin
        dec_bases_ok &= u_dec.base_row_q[s][i] == staged_base_row(s, i) &&
            u_dec.base_column_q[s][i] == staged_base_column(s, i);
      end
    end
    for (int p = 0; p < SpecCount; p++) begin
      dec_partial_ok &= u_dec.partial_q[p] == staged_decoded(p);
      dec_sample_ok &= u_dec.sample_q[p] == staged_decoded(p);
      decoded_staged_ok &= held_block_q[p] == staged_decoded(p);
      if (sample_q == p || sample_q == SpecCount) begin
        sided_ok &= held_block_q[p] == sided_decoded(p);
        decoded_ok &= held_block_q[p] == rules_decoded[p];
      end
      identity_ok &= held_block_q[p] == block_q[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) sample_q <= '0;
    else if (cycle_q > CycleWidth'(DecodedCycle) && sample_q < SpecCount)
      sample_q <= sample_q + 1'b1;
    if (dec_valid) held_block_q <= dec_block;
  end

  // The decoder tasks assume a HALF image in every cycle after it is taken
  logic taken_half_q;

  always_ff @(posedge clk_i) begin
    if (init_q) taken_half_q <= 1'b1;
    else if (cycle_q > CycleWidth'(PushCycle + 1) && taken_state_q != BLK_HALF)
      taken_half_q <= 1'b0;
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  // Checked in the cycle they name, so the last step of a task is checked
  always_comb begin
    if (rst_ni) begin
      assert (take == (cycle_q == CycleWidth'(TakeCycle)));
      assert (push == (cycle_q == CycleWidth'(PushCycle)));
      assert (out_valid == (cycle_q == CycleWidth'(PushCycle + 1)));
      assert (cycle_q != CycleWidth'(LastCycle) || (captured_q && part_q == Parts - 1));
      if (out_valid) assert (dec_ready);
      assert (dec_valid == (cycle_q == CycleWidth'(DecodedCycle)));

      // Corners against the staged form, with the stage registers on the way
      if (Lemma < Corners) begin
        if (cycle_q == CycleWidth'(StepsCycle)) assert (steps_ok[Lemma]);
        if (cycle_q == CycleWidth'(BasesCycle)) assert (bases_ok[Lemma]);
        if (captured_q && part_q < Parts) assert (staged_ok[Lemma]);
      end

      if (Lemma == Corners && captured_q && part_q < Parts) assert (staged_ok[Corners]);

      // The staged forms against the rules
      if (Lemma == Corners + 1 && captured_q && part_q < Parts) begin
        assume (&staged_ok);
        assert (&candidate_ok);
      end

      // The choice reads every candidate at once, for HALF blocks whose
      // first covering pair is Pair
      if (Lemma == Corners + 2 && captured_q && part_q == Parts - 1) begin
        assume (&candidate_ok);
        assume (!spec_quarter_fits(block_q));
        assume (spec_half_pair(block_q) == Pair);
        assert (choice_ok);
      end

      // Decoder on a HALF image against the staged form, with the stage
      // registers on the way. The encoder's output is cut, so the image is
      // free. Assuming the state proves the same as checking under it, and
      // lets the solver fold the decoder's state decode.
      if ((Lemma == Corners + 3 || Lemma == Corners + 4 || Lemma == Corners + 5) &&
          cycle_q > CycleWidth'(PushCycle + 1)) begin
        assume (taken_state_q == BLK_HALF);
      end
      if (Lemma == Corners + 3) begin
        if (cycle_q == CycleWidth'(DecBasesCycle)) assert (dec_bases_ok);
        if (cycle_q == CycleWidth'(DecPartialCycle)) assert (dec_partial_ok);
        if (cycle_q == CycleWidth'(DecSampleCycle)) assert (dec_sample_ok);
        if (cycle_q == CycleWidth'(DecodedCycle + 1)) assert (decoded_staged_ok);
      end

      // The two staged decode forms, then the second against the rules, with
      // the decoder's output cut, one sample per cycle and then all at once
      if ((Lemma == Corners + 4 || Lemma == Corners + 5) && cycle_q > CycleWidth'(DecodedCycle) &&
          cycle_q <= CycleWidth'(EndCycle + 1)) begin
        if (Lemma == Corners + 4) begin
          if (cycle_q == CycleWidth'(DecodedCycle + 1)) assume (decoded_staged_ok);
          assert (sided_ok);
        end else begin
          assume (sided_ok);
          assert (decoded_ok);
        end
        assert (cycle_q != CycleWidth'(EndCycle + 1) || sample_q == SpecCount);
      end

      // Decode of encode for HALF blocks whose first covering pair is Pair.
      // The encoder's output, the decoded block and the rules' image are cut,
      // and each guarantee is assumed in the cycle where its task checks it.
      if (Lemma == Corners + 6) begin
        assume (!spec_quarter_fits(block_q));
        assume (spec_half_pair(block_q) == Pair);
        if (cycle_q == CycleWidth'(LastCycle)) begin
          assume (choice_ok);  // half_pair_<Pair>
          assume (&format_ok);  // format_half_<Pair>
        end
        if (cycle_q == CycleWidth'(EndCycle + 1)) begin
          if (taken_half_q && taken_state_q == BLK_HALF) assume (decoded_ok);  // decode_half_rules
          assert (identity_ok);
        end
      end
    end
  end

endmodule
