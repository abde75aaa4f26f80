// DDPCM block decoder: one block per clock, samples with their exact bounds.
module cz_ddpcm_dec
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Side       = 8,
    parameter  int unsigned Width      = 32,
    parameter  int unsigned UserWidth  = 8,
    localparam int unsigned Count      = Side * Side,
    localparam int unsigned BlockWidth = block_bits(Side, Width)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  blk_state_e                  in_state_i,  // QUARTER, HALF or RAW
    input  logic       [BlockWidth-1:0] in_data_i,   // chunk image, chunks beyond the state ignored
    input  logic       [ UserWidth-1:0] in_user_i,

    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output logic [    Count-1:0][Width-1:0] out_block_o,  // ordered samples, raster order
    output logic [    Width-1:0]            out_min_o,
    output logic [    Width-1:0]            out_max_o,
    output logic [UserWidth-1:0]            out_user_o
);
  `include "cz_assert.svh"

  localparam int unsigned CoordWidth = index_width(Side);
  localparam int unsigned IndexWidth = index_width(Count);
  localparam int unsigned QuarterResidualWidth = quarter_residual_width(Side, Width);
  localparam int unsigned QuarterResidualBase = quarter_residual_base(Width);
  localparam int unsigned HalfResidualWidth = half_residual_width(Side, Width);
  localparam int unsigned HalfResidualBase = half_residual_base(Side, Width);
  localparam int unsigned HalfMaskBase = half_mask_base(Width);
  localparam int unsigned CorrWidth = correction_width(Side, Width);

  // Register stages: take, planes and first sums, partial samples and
  // correction, samples, bounds tree levels
  localparam int unsigned SampleStage = 2 + correction_latency();
  localparam int unsigned Latency = SampleStage + bounds_latency(Count);

  typedef logic [Width-1:0] value_t;
  typedef logic [Count-1:0][Width-1:0] block_t;
  typedef logic [CoordWidth-1:0] coord_t;

  typedef struct packed {
    block_t block;
    value_t min;
    value_t max;
    logic [UserWidth-1:0] user;
  } result_t;

  function automatic value_t times(value_t value, coord_t factor);
    value_t sum;
    sum = '0;
    for (int b = 0; b < CoordWidth; b++) begin
      sum = sum + ({Width{factor[b]}} & (value << b));
    end
    return sum;
  endfunction

  logic advance;
  result_t result, out;

  // ===========================================================================
  // FLOW
  // ===========================================================================
  cz_ddpcm_flow #(
      .Latency(Latency),
      .Width  ($bits(result_t))
  ) u_flow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .advance_o  (advance),
      .last_i     (result),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out)
  );

  assign out_block_o = out.block;
  assign out_min_o   = out.min;
  assign out_max_o   = out.max;
  assign out_user_o  = out.user;

  // ===========================================================================
  // TAKE
  // ===========================================================================
  blk_state_e take_state_q;
  logic [BlockWidth-1:0] take_data_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      take_state_q <= in_state_i;
      take_data_q  <= in_data_i;
    end
  end

  logic [UserWidth-1:0] user;

  cz_ddpcm_delay #(
      .Width(UserWidth),
      .Depth(Latency)
  ) u_user (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  (in_user_i),
      .data_o  (user)
  );

  // ===========================================================================
  // PLANES
  // ===========================================================================
  // QUARTER uses side 0 only, RAW has a zero plane
  value_t [1:0] plane_a, plane_dx, plane_dy;

  always_comb begin
    plane_a  = '0;
    plane_dx = '0;
    plane_dy = '0;
    if (take_state_q == BLK_QUARTER) begin
      plane_a[0]  = take_data_q[0+:Width];
      plane_dx[0] = take_data_q[Width+:Width];
      plane_dy[0] = take_data_q[2*Width+:Width];
    end else if (take_state_q == BLK_HALF) begin
      for (int s = 0; s < 2; s++) begin
        plane_a[s]  = take_data_q[(3*s)*Width+:Width];
        plane_dx[s] = take_data_q[(3*s+1)*Width+:Width];
        plane_dy[s] = take_data_q[(3*s+2)*Width+:Width];
      end
    end
  end

  value_t [1:0][Side-1:0] base_row_q, base_column_q;  // A + y * DY and x * DX

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < Side; i++) begin
          base_row_q[s][i]    <= plane_a[s] + times(plane_dy[s], coord_t'(i));
          base_column_q[s][i] <= times(plane_dx[s], coord_t'(i));
        end
      end
    end
  end

  // The image moves on one stage as it is, and its lanes are picked there
  blk_state_e lane_state_q;
  logic [BlockWidth-1:0] lane_data_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_state_q <= take_state_q;
      lane_data_q  <= take_data_q;
    end
  end

  // ===========================================================================
  // PARTIAL SAMPLES
  // ===========================================================================
  // Plane plus HALF residual or RAW word, zero addend for QUARTER
  logic [Count-1:0] lane_side;
  block_t lane_value, partial_q;
  logic partial_quarter_q;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      lane_side[p]  = 1'b0;
      lane_value[p] = '0;
      if (lane_state_q == BLK_HALF) begin
        lane_side[p] = lane_data_q[HalfMaskBase+p];
        lane_value[p] = value_t'(signed'(lane_data_q[HalfResidualBase+p*HalfResidualWidth+:
                                                     HalfResidualWidth]));
      end else if (lane_state_q == BLK_RAW) begin
        lane_value[p] = lane_data_q[p*Width+:Width];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      partial_quarter_q <= lane_state_q == BLK_QUARTER;
      for (int p = 0; p < Count; p++) begin
        partial_q[p] <= base_row_q[lane_side[p]][p/Side] + base_column_q[lane_side[p]][p%Side] +
            lane_value[p];
      end
    end
  end

  // ===========================================================================
  // QUARTER CORRECTION
  // ===========================================================================
  logic [Count-1:0][QuarterResidualWidth-1:0] quarter_residual;
  logic [Count-1:0][CorrWidth-1:0] corr;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      quarter_residual[p] = take_data_q[QuarterResidualBase+p*QuarterResidualWidth+:
                                        QuarterResidualWidth];
    end
  end

  cz_ddpcm_dec_corr #(
      .Side (Side),
      .Width(Width)
  ) u_corr (
      .clk_i     (clk_i),
      .enable_i  (advance),
      .residual_i(quarter_residual),
      .corr_o    (corr)
  );

  // ===========================================================================
  // SAMPLES
  // ===========================================================================
  block_t sample_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int p = 0; p < Count; p++) begin
        sample_q[p] <= partial_q[p] + (partial_quarter_q ? value_t'(signed'(corr[p])) : '0);
      end
    end
  end

  // ===========================================================================
  // MINIMUM AND MAXIMUM
  // ===========================================================================
  logic [IndexWidth-1:0] unused_min_index, unused_max_index;

  cz_ddpcm_minmax #(
      .Count(Count),
      .Width(Width)
  ) u_minmax (
      .clk_i      (clk_i),
      .enable_i   (advance),
      .value_i    (sample_q),
      .min_o      (result.min),
      .max_o      (result.max),
      .min_index_o(unused_min_index),
      .max_index_o(unused_max_index)
  );

  cz_ddpcm_delay #(
      .Width($bits(block_t)),
      .Depth(bounds_latency(Count))
  ) u_block_delay (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  (sample_q),
      .data_o  (result.block)
  );

  assign result.user = user;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(dec_in, in_valid_i, in_ready_o, {in_state_i, in_data_i, in_user_i})
  `CZ_ASSERT(dec_never_cleared, in_valid_i |-> in_state_i != BLK_CLEARED)
  `CZ_ASSERT(dec_bounds_ordered, out_valid_o |-> out_min_o <= out_max_o)
  `CZ_ASSERT_INIT(dec_partial_aligned, correction_latency() == 2)  // planes, partial samples

endmodule
