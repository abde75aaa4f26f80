// HALF candidates of the encoder: threshold and binade masks, first that fits wins.
module cz_ddpcm_enc_half
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Side       = 8,
    parameter  int unsigned Width      = 32,
    localparam int unsigned Count      = Side * Side,
    localparam int unsigned IndexWidth = index_width(Count),
    localparam int unsigned ImageWidth = half_bits(Side, Width)
) (
    input logic clk_i,
    input logic enable_i,

    // Tree output stage
    input logic [     Count-1:0][Width-1:0] sample_i,
    input logic [     Width-1:0]            min_i,
    input logic [     Width-1:0]            max_i,
    input logic [IndexWidth-1:0]            min_index_i,
    input logic [IndexWidth-1:0]            max_index_i,

    // Delayed samples for the mask and residual stages
    input logic [Count-1:0][Width-1:0] mask_sample_i,
    input logic [Count-1:0][Width-1:0] row_sample_i,

    output logic                  fit_o,
    output logic [ImageWidth-1:0] image_o
);
  `include "cz_assert.svh"

  localparam int unsigned CoordWidth = index_width(Side);
  localparam int unsigned ExponentWidth = exponent_width(Width);
  localparam int unsigned ResidualWidth = half_residual_width(Side, Width);
  localparam int unsigned MaskBase = half_mask_base(Width);
  localparam int unsigned ResidualBase = half_residual_base(Side, Width);
  localparam int unsigned Candidates = 2;  // threshold, then binade

  typedef logic [Width-1:0] value_t;
  typedef logic [CoordWidth-1:0] coord_t;
  typedef logic [IndexWidth-1:0] index_t;

  // ===========================================================================
  // MIDPOINT AND ANCHOR NEIGHBORS
  // ===========================================================================
  // MIN + (MAX - MIN) / 2 equals (MIN + MAX) / 2 taken with the carry
  value_t mid;
  logic   unused_mid_half;
  value_t [Count-1:0] right_of, left_of, below, above;
  index_t [1:0] anchor_index;

  value_t mid_q;
  logic [ExponentWidth:0] max_binade_q;
  value_t [1:0] anchor_q;
  coord_t [1:0] anchor_x_q, anchor_y_q;
  value_t [1:0][3:0] neighbor_q;
  logic   [1:0][3:0] neighbor_valid_q;

  assign {mid, unused_mid_half} = {1'b0, min_i} + {1'b0, max_i};
  assign anchor_index[0] = min_index_i;
  assign anchor_index[1] = max_index_i;

  for (genvar p = 0; p < Count; p++) begin : g_neighbor
    assign right_of[p] = (p % Side != Side - 1) ? sample_i[(p+1)%Count] : '0;
    assign left_of[p]  = (p % Side != 0) ? sample_i[(p+Count-1)%Count] : '0;
    assign below[p]    = (p / Side != Side - 1) ? sample_i[(p+Side)%Count] : '0;
    assign above[p]    = (p / Side != 0) ? sample_i[(p+Count-Side)%Count] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      mid_q <= mid;
      max_binade_q <= max_i[Width-1-:ExponentWidth+1];
      anchor_q[0] <= min_i;
      anchor_q[1] <= max_i;
      for (int s = 0; s < 2; s++) begin
        coord_t x, y;
        x = anchor_index[s][CoordWidth-1:0];
        y = anchor_index[s][IndexWidth-1:CoordWidth];
        anchor_x_q[s] <= x;
        anchor_y_q[s] <= y;
        neighbor_q[s][0] <= right_of[anchor_index[s]];
        neighbor_q[s][1] <= left_of[anchor_index[s]];
        neighbor_q[s][2] <= below[anchor_index[s]];
        neighbor_q[s][3] <= above[anchor_index[s]];
        neighbor_valid_q[s] <= {y != '0, y != coord_t'(Side - 1), x != '0, x != coord_t'(Side - 1)};
      end
    end
  end

  // ===========================================================================
  // CANDIDATES
  // ===========================================================================
  value_t [Candidates-1:0][Count-1:0] residual;
  logic   [Candidates-1:0][Count-1:0] mask;
  value_t [Candidates-1:0][1:0] plane_a, plane_dx, plane_dy;

  for (genvar c = 0; c < Candidates; c++) begin : g_cand
    cz_ddpcm_enc_cand #(
        .Side    (Side),
        .Width   (Width),
        .Exponent(c == 1)
    ) u_cand (
        .clk_i           (clk_i),
        .enable_i        (enable_i),
        .sample_i        (mask_sample_i),
        .mid_i           (mid_q),
        .max_binade_i    (max_binade_q),
        .anchor_i        (anchor_q),
        .anchor_x_i      (anchor_x_q),
        .anchor_y_i      (anchor_y_q),
        .neighbor_i      (neighbor_q),
        .neighbor_valid_i(neighbor_valid_q),
        .row_sample_i    (row_sample_i),
        .residual_o      (residual[c]),
        .mask_o          (mask[c]),
        .plane_a_o       (plane_a[c]),
        .plane_dx_o      (plane_dx[c]),
        .plane_dy_o      (plane_dy[c])
    );
  end

  // ===========================================================================
  // FIT AND CHOICE
  // ===========================================================================
  logic [Candidates-1:0] fits;
  logic [Candidates-1:0][ImageWidth-1:0] image;

  always_comb begin
    for (int c = 0; c < Candidates; c++) begin
      fits[c]  = 1'b1;
      image[c] = '0;
      for (int s = 0; s < 2; s++) begin
        image[c][(3*s)*Width+:Width]   = plane_a[c][s];
        image[c][(3*s+1)*Width+:Width] = plane_dx[c][s];
        image[c][(3*s+2)*Width+:Width] = plane_dy[c][s];
      end
      image[c][MaskBase+:Count] = mask[c];
      for (int p = 0; p < Count; p++) begin
        fits[c] &= (&residual[c][p][Width-1:ResidualWidth-1]) ||
            !(|residual[c][p][Width-1:ResidualWidth-1]);
        image[c][ResidualBase+p*ResidualWidth+:ResidualWidth] = residual[c][p][ResidualWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      fit_o   <= |fits;
      image_o <= fits[0] ? image[0] : image[1];
    end
  end

  `CZ_ASSERT_INIT(half_residual_nonzero, ResidualWidth >= 1)
  `CZ_ASSERT_INIT(half_fields_fit, ResidualBase + Count * ResidualWidth <= ImageWidth)
  `CZ_ASSERT_INIT(half_side_power_of_two, (1 << CoordWidth) == Side)

endmodule
