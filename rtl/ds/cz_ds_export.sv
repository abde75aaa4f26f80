// Conversion of exported float32 depths to D24 ahead of the datapath.
module cz_ds_export
  import cz_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input surface_t               surface_i,
    input draw_ctx_t [NumCtx-1:0] ctx_i,

    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  ds_req_t in_i,

    output logic    out_valid_o,
    input  logic    out_ready_i,
    output ds_req_t out_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned D24Width = 24;
  localparam int unsigned ShiftWidth = 5;
  localparam logic [ShiftWidth-1:0] ShiftZero = ShiftWidth'(D24Width + 1);  // result is 0
  localparam logic [7:0] ExpHalf = 8'd126;  // biased exponent of [0.5, 1)
  localparam logic [7:0] ExpMax = 8'hFF;
  localparam int unsigned SplitWidth = 1 + ShiftWidth + D24Width;
  localparam int unsigned RoundWidth = 1 + D24Width;

  // A converting request carries its lane intermediates in the depth field,
  // so each stage holds one request word.
  typedef struct packed {
    logic round_half;  // mantissa zero, used when shift is 0
    logic [ShiftWidth-1:0] shift;
    logic [D24Width-1:0] high;  // mantissa with hidden bit, minus one
  } split_lane_t;

  typedef struct packed {
    logic round_up;
    logic [D24Width-1:0] quotient;
  } round_lane_t;

  // value x 16777215 = M x (2^24 - 1) / 2^s with M the 24-bit mantissa and
  // s = 150 - exponent >= 24. The product is {M - 1, 2^24 - M}, and its low half
  // is nonzero, so the result is (M - 1) >> (s - 24) rounded up by the next
  // lower bit. Only s = 24 can tie, at exactly 0.5.
  function automatic split_lane_t split(depth_t value);
    split_lane_t lane;
    logic sign;
    logic [7:0] exponent;
    logic [22:0] mantissa;
    logic [7:0] distance;
    sign = value[31];
    exponent = value[30:23];
    mantissa = value[22:0];
    distance = ExpHalf - exponent;
    lane = '0;
    lane.round_half = (mantissa == '0);
    lane.high = {1'b1, mantissa} - 1'b1;
    lane.shift = (distance > 8'(D24Width)) ? ShiftZero : ShiftWidth'(distance);

    // Saturation and zero, NaN and -0 included
    if (sign || (exponent == '0) || ((exponent == ExpMax) && (mantissa != '0))) begin
      lane.shift = ShiftZero;
    end else if (exponent > ExpHalf) begin
      lane.high = '1;
      lane.shift = '0;
      lane.round_half = 1'b0;
    end
    return lane;
  endfunction

  function automatic round_lane_t shift_round(split_lane_t lane);
    round_lane_t r;
    r = '0;
    if (lane.shift == '0) begin
      r.quotient = lane.high;
      r.round_up = lane.round_half;
    end else if (lane.shift <= ShiftWidth'(D24Width)) begin
      r.quotient = lane.high >> lane.shift;
      r.round_up = lane.high[lane.shift-1'b1];
    end
    return r;
  endfunction

  function automatic depth_t round(round_lane_t lane);
    return {8'h00, lane.quotient + D24Width'(lane.round_up)};
  endfunction

  typedef struct packed {
    ds_req_t req;
    logic convert;
  } stage_t;

  // HANDSHAKE
  logic split_valid_q, round_valid_q, out_valid_q;
  logic split_ready, round_ready, out_ready;

  assign out_ready   = !out_valid_q || out_ready_i;
  assign round_ready = !round_valid_q || out_ready;
  assign split_ready = !split_valid_q || round_ready;
  assign in_ready_o  = split_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      if (split_ready) split_valid_q <= in_valid_i;
      if (round_ready) round_valid_q <= split_valid_q;
      if (out_ready) out_valid_q <= round_valid_q;
    end
  end

  // STAGE 1: CLASSIFY AND SPLIT
  stage_t split_d, split_q;

  always_comb begin
    split_d.req = in_i;
    split_d.convert = in_i.is_quad && !in_i.bubble && ctx_i[in_i.ctx].depth_export &&
        (surface_i.fmt == FMT_D24);
    if (split_d.convert) begin
      for (int i = 0; i < PktSamples; i++) split_d.req.depth[i] = DepthWidth'(split(in_i.depth[i]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_ready && in_valid_i) split_q <= split_d;
  end

  // STAGE 2: SHIFT AND ROUND BIT
  stage_t round_d, round_q;

  always_comb begin
    round_d = split_q;
    if (split_q.convert) begin
      for (int i = 0; i < PktSamples; i++) begin
        round_d.req.depth[i] = DepthWidth'(shift_round(split_q.req.depth[i][SplitWidth-1:0]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_ready && split_valid_q) round_q <= round_d;
  end

  // STAGE 3: ROUND
  stage_t out_d, out_q;

  always_comb begin
    out_d = round_q;
    if (round_q.convert) begin
      for (int i = 0; i < PktSamples; i++)
      out_d.req.depth[i] = round(round_q.req.depth[i][RoundWidth-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_ready && round_valid_q) out_q <= out_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q.req;
  assign idle_o = !split_valid_q && !round_valid_q && !out_valid_q;

  // Only the format of the surface is used
  logic unused_inputs;
  assign unused_inputs = ^{surface_i, out_q.convert};

  // CHECKS
  `CZ_ASSERT_HANDSHAKE(in_hs, in_valid_i, in_ready_o, in_i)
  `CZ_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, out_o)
  `CZ_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `CZ_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `CZ_ASSERT(export_ctx_valid, in_valid_i && in_i.is_quad |-> ctx_i[in_i.ctx].valid)
  `CZ_COVER(export_converts, out_valid_o && out_ready_i && out_q.convert)
  `CZ_COVER(export_stall_full, in_valid_i && !in_ready_o)

endmodule
