// DDPCM block encoder: one block per clock, smallest exact format with the block's bounds.
module cz_ddpcm_enc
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

    input  logic                            in_valid_i,
    output logic                            in_ready_o,
    input  logic [    Count-1:0][Width-1:0] in_block_i,  // ordered samples, raster order
    input  logic [UserWidth-1:0]            in_user_i,

    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output blk_state_e                  out_state_o,
    output logic       [BlockWidth-1:0] out_data_o,   // chunk image
    output logic       [     Width-1:0] out_min_o,
    output logic       [     Width-1:0] out_max_o,
    output logic       [ UserWidth-1:0] out_user_o
);
  `include "cz_assert.svh"

  localparam int unsigned IndexWidth = index_width(Count);
  localparam int unsigned QuarterWidth = quarter_bits(Side, Width);
  localparam int unsigned HalfWidth = half_bits(Side, Width);

  // Register stages: take, then the longer of the bounds trees and HALF
  localparam int unsigned TreeStage = 1 + bounds_latency(Count);
  localparam int unsigned HalfStage = 1 + half_latency();
  localparam int unsigned Latency = (TreeStage > HalfStage) ? TreeStage : HalfStage;
  localparam int unsigned QuarterStage = Latency - quarter_latency();
  localparam int unsigned CornerStage = Latency - half_latency();

  typedef logic [Count-1:0][Width-1:0] block_t;
  typedef logic [Width-1:0] value_t;

  typedef struct packed {
    blk_state_e state;
    logic [BlockWidth-1:0] data;
    value_t min;
    value_t max;
    logic [UserWidth-1:0] user;
  } result_t;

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

  assign out_state_o = out.state;
  assign out_data_o  = out.data;
  assign out_min_o   = out.min;
  assign out_max_o   = out.max;
  assign out_user_o  = out.user;

  // ===========================================================================
  // SAMPLES
  // ===========================================================================
  // The samples travel with the block until the RAW image is formed
  block_t [Latency:1] sample_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      sample_q[1] <= in_block_i;
      for (int s = 2; s <= Latency; s++) sample_q[s] <= sample_q[s-1];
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
  // MINIMUM AND MAXIMUM
  // ===========================================================================
  value_t tree_min, tree_max;
  logic [IndexWidth-1:0] unused_min_index, unused_max_index;
  value_t [1:0] bounds;

  cz_ddpcm_minmax #(
      .Count(Count),
      .Width(Width)
  ) u_minmax (
      .clk_i      (clk_i),
      .enable_i   (advance),
      .value_i    (sample_q[1]),
      .min_o      (tree_min),
      .max_o      (tree_max),
      .min_index_o(unused_min_index),
      .max_index_o(unused_max_index)
  );

  cz_ddpcm_delay #(
      .Width(2 * Width),
      .Depth(Latency - TreeStage)
  ) u_bounds (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  ({tree_max, tree_min}),
      .data_o  (bounds)
  );

  // ===========================================================================
  // QUARTER
  // ===========================================================================
  logic quarter_fit;
  logic [QuarterWidth-1:0] quarter_image;

  cz_ddpcm_enc_quarter #(
      .Side (Side),
      .Width(Width)
  ) u_quarter (
      .clk_i   (clk_i),
      .enable_i(advance),
      .sample_i(sample_q[QuarterStage]),
      .fit_o   (quarter_fit),
      .image_o (quarter_image)
  );

  // ===========================================================================
  // HALF
  // ===========================================================================
  logic half_fit;
  logic [HalfWidth-1:0] half_image;

  cz_ddpcm_enc_half #(
      .Side (Side),
      .Width(Width)
  ) u_half (
      .clk_i       (clk_i),
      .enable_i    (advance),
      .sample_i    (sample_q[CornerStage]),
      .row_sample_i(sample_q[CornerStage+2]),
      .fit_o       (half_fit),
      .image_o     (half_image)
  );

  // ===========================================================================
  // CHOICE
  // ===========================================================================
  // The QUARTER fit reduction and the HALF pair choice run after the last
  // register stage, in the cycle that writes the skid buffer.
  always_comb begin
    result.min  = bounds[0];
    result.max  = bounds[1];
    result.user = user;
    if (quarter_fit) begin
      result.state = BLK_QUARTER;
      result.data  = BlockWidth'(quarter_image);
    end else if (half_fit) begin
      result.state = BLK_HALF;
      result.data  = BlockWidth'(half_image);
    end else begin
      result.state = BLK_RAW;
      result.data  = sample_q[Latency];
    end
  end

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(enc_in, in_valid_i, in_ready_o, {in_block_i, in_user_i})
  `CZ_ASSERT(enc_never_cleared, out_valid_o |-> out_state_o != BLK_CLEARED)
  `CZ_ASSERT(enc_bounds_ordered, out_valid_o |-> out_min_o <= out_max_o)
  `CZ_ASSERT(
      enc_quarter_chunks,
      out_valid_o && out_state_o == BLK_QUARTER |-> out_data_o[BlockWidth-1:QuarterWidth] == '0)
  `CZ_ASSERT(enc_half_chunks,
             out_valid_o && out_state_o == BLK_HALF |-> out_data_o[BlockWidth-1:HalfWidth] == '0)
  `CZ_ASSERT_KNOWN(enc_out_known, out_valid_o ? {out_state_o, out_min_o, out_max_o} : '0)
  `CZ_ASSERT_INIT(enc_chunks_even, BlockWidth % 4 == 0)

endmodule
