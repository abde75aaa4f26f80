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

  localparam int unsigned IndexWidth = index_width(Count);
  localparam int unsigned QuarterResidualWidth = quarter_residual_width(Side, Width);
  localparam int unsigned QuarterResidualBase = quarter_residual_base(Width);
  localparam int unsigned HalfResidualWidth = half_residual_width(Side, Width);
  localparam int unsigned HalfResidualBase = half_residual_base(Side, Width);
  localparam int unsigned HalfMaskBase = half_mask_base(Width);
  localparam int unsigned CorrWidth = correction_width(Side, Width);
  localparam logic [15:0][31:0] PlusTable = plus_table();
  localparam logic [15:0][31:0] MinusTable = minus_table();

  // Register stages: QUARTER correction from the input port, sum, tree
  // levels. The planes are built in the last two correction stages.
  localparam int unsigned CorrStage = 2 * tree_levels(Side) + 1;
  localparam int unsigned PlaneStage = CorrStage - 2;
  localparam int unsigned SumStage = CorrStage + 1;
  localparam int unsigned Latency = SumStage + tree_levels(Count);

  typedef logic [Width-1:0] value_t;
  typedef logic [Count-1:0][Width-1:0] block_t;

  typedef struct packed {
    block_t block;
    value_t min;
    value_t max;
    logic [UserWidth-1:0] user;
  } result_t;

  // Compressed block as taken
  typedef struct packed {
    blk_state_e state;
    logic [BlockWidth-1:0] data;
  } image_t;

  // Per sample addend with its side
  typedef struct packed {
    logic   side;
    value_t value;
  } lane_t;

  function automatic value_t scaled(value_t value, logic [31:0] plus, logic [31:0] minus);
    value_t sum;
    sum = '0;
    for (int b = Width - 1; b >= 0; b--) begin
      if (plus[b]) sum = sum + (value << b);
      if (minus[b]) sum = sum - (value << b);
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
  // IMAGE
  // ===========================================================================
  // The image waits for the QUARTER correction. Only the compressed image is
  // carried, and the planes and addends are unpacked from it at the end.
  image_t plane_image, lane_image;

  cz_ddpcm_delay #(
      .Width($bits(image_t)),
      .Depth(PlaneStage)
  ) u_image_front (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  ({in_state_i, in_data_i}),
      .data_o  (plane_image)
  );

  cz_ddpcm_delay #(
      .Width($bits(image_t)),
      .Depth(CorrStage - PlaneStage)
  ) u_image_back (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  (plane_image),
      .data_o  (lane_image)
  );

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
    if (plane_image.state == BLK_QUARTER) begin
      plane_a[0]  = plane_image.data[0+:Width];
      plane_dx[0] = plane_image.data[Width+:Width];
      plane_dy[0] = plane_image.data[2*Width+:Width];
    end else if (plane_image.state == BLK_HALF) begin
      for (int s = 0; s < 2; s++) begin
        plane_a[s]  = plane_image.data[(3*s)*Width+:Width];
        plane_dx[s] = plane_image.data[(3*s+1)*Width+:Width];
        plane_dy[s] = plane_image.data[(3*s+2)*Width+:Width];
      end
    end
  end

  value_t [1:0] product_a_q;
  value_t [1:0][Side-1:0] product_column_q, product_row_q;  // x * DX and y * DY
  value_t [1:0][Side-1:0] sum_row, sum_column;  // A + y * DY and x * DX

  always_ff @(posedge clk_i) begin
    if (advance) begin
      product_a_q <= plane_a;
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < Side; i++) begin
          product_column_q[s][i] <= scaled(plane_dx[s], PlusTable[i], MinusTable[i]);
          product_row_q[s][i]    <= scaled(plane_dy[s], PlusTable[i], MinusTable[i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      sum_column <= product_column_q;
      for (int s = 0; s < 2; s++) begin
        for (int y = 0; y < Side; y++) sum_row[s][y] <= product_a_q[s] + product_row_q[s][y];
      end
    end
  end

  // ===========================================================================
  // LANES
  // ===========================================================================
  // HALF residual or RAW word, aligned with the QUARTER correction
  lane_t [Count-1:0] sum_lane;
  logic sum_quarter;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      sum_lane[p].side  = 1'b0;
      sum_lane[p].value = lane_image.data[p*Width+:Width];
      if (lane_image.state == BLK_HALF) begin
        sum_lane[p].side = lane_image.data[HalfMaskBase+p];
        sum_lane[p].value = value_t'(signed'(lane_image.data[HalfResidualBase+p*HalfResidualWidth+:
                                                             HalfResidualWidth]));
      end
    end
  end

  assign sum_quarter = lane_image.state == BLK_QUARTER;

  // ===========================================================================
  // QUARTER CORRECTION
  // ===========================================================================
  logic [Count-1:0][QuarterResidualWidth-1:0] quarter_residual;
  logic [Count-1:0][CorrWidth-1:0] corr;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      quarter_residual[p] = in_data_i[QuarterResidualBase+p*QuarterResidualWidth+:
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
  // The pair stage of the trees holds the samples in their first stage
  logic [IndexWidth-1:0] unused_min_index, unused_max_index;
  block_t pair_sample;

  cz_ddpcm_minmax #(
      .Count(Count),
      .Width(Width)
  ) u_minmax (
      .clk_i      (clk_i),
      .enable_i   (advance),
      .value_i    (sum_q),
      .value_o    (pair_sample),
      .min_o      (result.min),
      .max_o      (result.max),
      .min_index_o(unused_min_index),
      .max_index_o(unused_max_index)
  );

  cz_ddpcm_delay #(
      .Width($bits(block_t)),
      .Depth(tree_levels(Count) - 1)
  ) u_block_delay (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  (pair_sample),
      .data_o  (result.block)
  );

  assign result.user = user;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(dec_in, in_valid_i, in_ready_o, {in_state_i, in_data_i, in_user_i})
  `CZ_ASSERT(dec_never_cleared, in_valid_i |-> in_state_i != BLK_CLEARED)
  `CZ_ASSERT(dec_bounds_ordered, out_valid_o |-> out_min_o <= out_max_o)
  `CZ_ASSERT_INIT(dec_plane_stages, CorrStage >= 2)
  `CZ_ASSERT_INIT(dec_side_table, Side <= 16)

endmodule
