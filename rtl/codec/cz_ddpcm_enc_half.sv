// HALF candidate of the encoder: the first corner pair whose two planes cover every sample.
module cz_ddpcm_enc_half
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Side       = 8,
    parameter  int unsigned Width      = 32,
    localparam int unsigned Count      = Side * Side,
    localparam int unsigned ImageWidth = half_bits(Side, Width)
) (
    input logic                        clk_i,
    input logic                        enable_i,
    input logic [Count-1:0][Width-1:0] sample_i,
    input logic [Count-1:0][Width-1:0] row_sample_i, // two stages later

    output logic                  fit_o,
    output logic [ImageWidth-1:0] image_o
);
  `include "cz_assert.svh"

  localparam int unsigned ResidualWidth = half_residual_width(Side, Width);
  localparam int unsigned MaskBase = half_mask_base(Width);
  localparam int unsigned ResidualBase = half_residual_base(Side, Width);
  localparam int unsigned Corners = 4;
  localparam int unsigned Pairs = 6;
  // Pairs in the order they are tried: (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  localparam logic [Pairs-1:0][1:0] PairFirst = {2'd2, 2'd1, 2'd1, 2'd0, 2'd0, 2'd0};
  localparam logic [Pairs-1:0][1:0] PairSecond = {2'd3, 2'd3, 2'd2, 2'd3, 2'd2, 2'd1};

  typedef logic [Width-1:0] value_t;
  typedef logic [ResidualWidth-1:0] residual_t;

  // ===========================================================================
  // CORNER PLANES
  // ===========================================================================
  logic [Corners-1:0][Count-1:0] fit;
  residual_t [Corners-1:0][Count-1:0] residual;
  value_t [Corners-1:0] plane_a, plane_dx, plane_dy;

  for (genvar c = 0; c < Corners; c++) begin : g_corner
    cz_ddpcm_enc_corner #(
        .Side  (Side),
        .Width (Width),
        .Corner(c)
    ) u_corner (
        .clk_i       (clk_i),
        .enable_i    (enable_i),
        .sample_i    (sample_i),
        .row_sample_i(row_sample_i),
        .fit_o       (fit[c]),
        .residual_o  (residual[c]),
        .plane_a_o   (plane_a[c]),
        .plane_dx_o  (plane_dx[c]),
        .plane_dy_o  (plane_dy[c])
    );
  end

  // ===========================================================================
  // PAIR CHOICE
  // ===========================================================================
  logic [Pairs-1:0] covered, chosen;
  logic [Corners-1:0] first, second;  // one-hot corners of the chosen pair
  logic [Count-1:0] first_fit;
  residual_t [Count-1:0] first_residual, second_residual;

  always_comb begin
    for (int k = 0; k < Pairs; k++) covered[k] = &(fit[PairFirst[k]] | fit[PairSecond[k]]);

    chosen = covered & ~(covered - 1'b1);
    first  = '0;
    second = '0;
    for (int k = 0; k < Pairs; k++) begin
      first[PairFirst[k]] |= chosen[k];
      second[PairSecond[k]] |= chosen[k];
    end

    image_o = '0;
    first_fit = '0;
    first_residual = '0;
    second_residual = '0;
    for (int c = 0; c < Corners; c++) begin
      if (first[c]) begin
        image_o[0+:Width] |= plane_a[c];
        image_o[Width+:Width] |= plane_dx[c];
        image_o[2*Width+:Width] |= plane_dy[c];
        first_fit |= fit[c];
        first_residual |= residual[c];
      end
      if (second[c]) begin
        image_o[3*Width+:Width] |= plane_a[c];
        image_o[4*Width+:Width] |= plane_dx[c];
        image_o[5*Width+:Width] |= plane_dy[c];
        second_residual |= residual[c];
      end
    end

    // A sample that fits the first plane stays on side 0
    for (int p = 0; p < Count; p++) begin
      image_o[MaskBase+p] = !first_fit[p];
      image_o[ResidualBase+p*ResidualWidth+:ResidualWidth] =
          first_fit[p] ? first_residual[p] : second_residual[p];
    end
  end

  assign fit_o = |covered;

  `CZ_ASSERT_INIT(half_residual_nonzero, ResidualWidth >= 1)
  `CZ_ASSERT_INIT(half_fields_fit, ResidualBase + Count * ResidualWidth <= ImageWidth)

endmodule
