// One HALF candidate of the encoder: side steps, anchors and residuals under one side mask.
module cz_ddpcm_enc_cand
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side = 8,
    parameter int unsigned Width = 32,
    parameter bit Exponent = 1'b0,  // mask by binade of the maximum, else by threshold
    localparam int unsigned Count = Side * Side,
    localparam int unsigned CoordWidth = index_width(Side)
) (
    input logic clk_i,
    input logic enable_i,

    // Mask stage
    input logic [Count-1:0][Width-1:0] sample_i,
    input logic [Width-1:0] mid_i,
    input logic [exponent_width(Width):0] max_binade_i,  // top bits of the maximum
    input logic [1:0][Width-1:0] anchor_i,  // side 0 at the minimum, side 1 at the maximum
    input logic [1:0][CoordWidth-1:0] anchor_x_i,
    input logic [1:0][CoordWidth-1:0] anchor_y_i,
    input logic [1:0][3:0][Width-1:0] neighbor_i,  // right, left, down, up
    input logic [1:0][3:0] neighbor_valid_i,

    // Row stage
    input logic [Count-1:0][Width-1:0] row_sample_i,

    // Residual stage
    output logic [Count-1:0][Width-1:0] residual_o,
    output logic [Count-1:0]            mask_o,
    output logic [      1:0][Width-1:0] plane_a_o,
    output logic [      1:0][Width-1:0] plane_dx_o,
    output logic [      1:0][Width-1:0] plane_dy_o
);
  `include "cz_assert.svh"

  localparam int unsigned ExponentWidth = exponent_width(Width);
  localparam int unsigned Right = 0;
  localparam int unsigned Left = 1;
  localparam int unsigned Down = 2;
  localparam int unsigned Up = 3;

  typedef logic [Width-1:0] value_t;
  typedef logic [CoordWidth-1:0] coord_t;

  // Small multiple of a step, one partial product per factor bit
  function automatic value_t times(value_t value, coord_t factor);
    value_t sum;
    sum = '0;
    for (int b = 0; b < CoordWidth; b++) begin
      sum = sum + ({Width{factor[b]}} & (value << b));
    end
    return sum;
  endfunction

  typedef logic [ExponentWidth:0] binade_t;

  function automatic logic member(value_t value, value_t mid, binade_t binade);
    if (Exponent) return value[Width-1-:ExponentWidth+1] == binade;
    return value > mid;
  endfunction

  // ===========================================================================
  // MASK AND STEPS
  // ===========================================================================
  // Each side takes its step from the first neighbor on its own side, right
  // before left and down before up.
  logic [Count-1:0] mask_d, step_mask_q;
  value_t [1:0] dx_d, dy_d;
  value_t [1:0] step_dx_q, step_dy_q, step_anchor_q;
  coord_t [1:0] step_x_q, step_y_q;

  always_comb begin
    for (int p = 0; p < Count; p++) mask_d[p] = member(sample_i[p], mid_i, max_binade_i);
    for (int s = 0; s < 2; s++) begin
      logic [3:0] same_side;
      for (int n = 0; n < 4; n++) begin
        same_side[n] = neighbor_valid_i[s][n] &&
            (member(neighbor_i[s][n], mid_i, max_binade_i) == s[0]);
      end
      dx_d[s] = '0;
      if (same_side[Right]) dx_d[s] = neighbor_i[s][Right] - anchor_i[s];
      else if (same_side[Left]) dx_d[s] = anchor_i[s] - neighbor_i[s][Left];
      dy_d[s] = '0;
      if (same_side[Down]) dy_d[s] = neighbor_i[s][Down] - anchor_i[s];
      else if (same_side[Up]) dy_d[s] = anchor_i[s] - neighbor_i[s][Up];
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      step_mask_q   <= mask_d;
      step_dx_q     <= dx_d;
      step_dy_q     <= dy_d;
      step_anchor_q <= anchor_i;
      step_x_q      <= anchor_x_i;
      step_y_q      <= anchor_y_i;
    end
  end

  // ===========================================================================
  // PRODUCTS
  // ===========================================================================
  logic [Count-1:0] product_mask_q;
  value_t [1:0] product_dx_q, product_dy_q, product_anchor_q;
  value_t [1:0] product_anchor_dx_q, product_anchor_dy_q;
  value_t [1:0][Side-1:0] product_column_q, product_row_q;  // x * DX and y * DY

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      product_mask_q   <= step_mask_q;
      product_dx_q     <= step_dx_q;
      product_dy_q     <= step_dy_q;
      product_anchor_q <= step_anchor_q;
      for (int s = 0; s < 2; s++) begin
        product_anchor_dx_q[s] <= times(step_dx_q[s], step_x_q[s]);
        product_anchor_dy_q[s] <= times(step_dy_q[s], step_y_q[s]);
        for (int i = 0; i < Side; i++) begin
          product_column_q[s][i] <= times(step_dx_q[s], coord_t'(i));
          product_row_q[s][i]    <= times(step_dy_q[s], coord_t'(i));
        end
      end
    end
  end

  // ===========================================================================
  // PLANE ORIGIN
  // ===========================================================================
  logic [Count-1:0] origin_mask_q;
  value_t [1:0] origin_a_q, origin_dx_q, origin_dy_q;
  value_t [1:0][Side-1:0] origin_column_q, origin_row_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      origin_mask_q   <= product_mask_q;
      origin_dx_q     <= product_dx_q;
      origin_dy_q     <= product_dy_q;
      origin_column_q <= product_column_q;
      origin_row_q    <= product_row_q;
      for (int s = 0; s < 2; s++) begin
        origin_a_q[s] <= product_anchor_q[s] - product_anchor_dx_q[s] - product_anchor_dy_q[s];
      end
    end
  end

  // ===========================================================================
  // ROW BASES
  // ===========================================================================
  logic [Count-1:0] row_mask_q;
  value_t [1:0] row_a_q, row_dx_q, row_dy_q;
  value_t [1:0][Side-1:0] row_column_q, row_base_q;  // x * DX and A + y * DY

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      row_mask_q   <= origin_mask_q;
      row_a_q      <= origin_a_q;
      row_dx_q     <= origin_dx_q;
      row_dy_q     <= origin_dy_q;
      row_column_q <= origin_column_q;
      for (int s = 0; s < 2; s++) begin
        for (int y = 0; y < Side; y++) row_base_q[s][y] <= origin_a_q[s] + origin_row_q[s][y];
      end
    end
  end

  // ===========================================================================
  // RESIDUALS
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      mask_o     <= row_mask_q;
      plane_a_o  <= row_a_q;
      plane_dx_o <= row_dx_q;
      plane_dy_o <= row_dy_q;
      for (int p = 0; p < Count; p++) begin
        residual_o[p] <= row_sample_i[p] - row_base_q[row_mask_q[p]][p/Side] -
            row_column_q[row_mask_q[p]][p%Side];
      end
    end
  end

  `CZ_ASSERT_INIT(cand_side_power_of_two, (1 << CoordWidth) == Side)

endmodule
