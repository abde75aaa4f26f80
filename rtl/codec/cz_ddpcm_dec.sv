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

  // Register stages: take, correction, sum, tree levels
  localparam int unsigned CorrStage = 1 + 2 * tree_levels(Side) + 1;
  localparam int unsigned SumStage = CorrStage + 1;
  localparam int unsigned Latency = SumStage + tree_levels(Count);

  typedef logic [Width-1:0] value_t;
  typedef logic [Count-1:0][Width-1:0] block_t;
  typedef logic [CoordWidth-1:0] coord_t;

  typedef struct packed {
    block_t block;
    value_t min;
    value_t max;
    logic [UserWidth-1:0] user;
  } result_t;

  // Per sample addend with its side
  typedef struct packed {
    logic   side;
    value_t value;
  } lane_t;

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

  value_t [1:0] product_a_q;
  value_t [1:0][Side-1:0] product_column_q, product_row_q;  // x * DX and y * DY
  value_t [1:0][Side-1:0] base_row_q, base_column_q;  // A + y * DY and x * DX

  always_ff @(posedge clk_i) begin
    if (advance) begin
      product_a_q <= plane_a;
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < Side; i++) begin
          product_column_q[s][i] <= times(plane_dx[s], coord_t'(i));
          product_row_q[s][i]    <= times(plane_dy[s], coord_t'(i));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      base_column_q <= product_column_q;
      for (int s = 0; s < 2; s++) begin
        for (int y = 0; y < Side; y++) base_row_q[s][y] <= product_a_q[s] + product_row_q[s][y];
      end
    end
  end

  value_t [1:0][Side-1:0] sum_row, sum_column;

  cz_ddpcm_delay #(
      .Width(4 * Side * Width),
      .Depth(CorrStage - 3)
  ) u_plane_delay (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  ({base_row_q, base_column_q}),
      .data_o  ({sum_row, sum_column})
  );

  // ===========================================================================
  // LANES
  // ===========================================================================
  // HALF residual or RAW word, aligned with the QUARTER correction
  lane_t [Count-1:0] lane, sum_lane;
  logic take_quarter, sum_quarter;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      lane[p].side  = 1'b0;
      lane[p].value = take_data_q[p*Width+:Width];
      if (take_state_q == BLK_HALF) begin
        lane[p].side = take_data_q[HalfMaskBase+p];
        lane[p].value = value_t'(signed'(take_data_q[HalfResidualBase+p*HalfResidualWidth+:
                                                      HalfResidualWidth]));
      end
    end
  end

  assign take_quarter = take_state_q == BLK_QUARTER;

  cz_ddpcm_delay #(
      .Width(Count * $bits(lane_t) + 1),
      .Depth(CorrStage - 1)
  ) u_lane_delay (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  ({take_quarter, lane}),
      .data_o  ({sum_quarter, sum_lane})
  );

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
  // SUM
  // ===========================================================================
  block_t sum_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int p = 0; p < Count; p++) begin
        sum_q[p] <= sum_row[sum_lane[p].side][p/Side] + sum_column[sum_lane[p].side][p%Side] +
            (sum_quarter ? value_t'(signed'(corr[p])) : sum_lane[p].value);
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
      .value_i    (sum_q),
      .min_o      (result.min),
      .max_o      (result.max),
      .min_index_o(unused_min_index),
      .max_index_o(unused_max_index)
  );

  cz_ddpcm_delay #(
      .Width($bits(block_t)),
      .Depth(tree_levels(Count))
  ) u_block_delay (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  (sum_q),
      .data_o  (result.block)
  );

  assign result.user = user;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(dec_in, in_valid_i, in_ready_o, {in_state_i, in_data_i, in_user_i})
  `CZ_ASSERT(dec_never_cleared, in_valid_i |-> in_state_i != BLK_CLEARED)
  `CZ_ASSERT(dec_bounds_ordered, out_valid_o |-> out_min_o <= out_max_o)
  `CZ_ASSERT_INIT(dec_plane_stages, CorrStage >= 3)

endmodule
