// Plane of one block corner for the HALF encoder, with the residual and fit of every sample.
module cz_ddpcm_enc_corner
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side = 8,
    parameter int unsigned Width = 32,
    parameter int unsigned Corner = 0,  // bit 0 right column, bit 1 bottom row
    localparam int unsigned Count = Side * Side,
    localparam int unsigned ResidualWidth = half_residual_width(Side, Width)
) (
    input logic                        clk_i,
    input logic                        enable_i,
    input logic [Count-1:0][Width-1:0] sample_i,
    input logic [Count-1:0][Width-1:0] row_sample_i, // four stages later

    output logic [Count-1:0]                    fit_o,
    output logic [Count-1:0][ResidualWidth-1:0] residual_o,
    output logic [Width-1:0]                    plane_a_o,
    output logic [Width-1:0]                    plane_dx_o,
    output logic [Width-1:0]                    plane_dy_o
);
  `include "cz_assert.svh"

  localparam int unsigned CoordWidth = index_width(Side);
  localparam int unsigned CornerX = (Corner % 2 == 1) ? Side - 1 : 0;
  localparam int unsigned CornerY = (Corner / 2 == 1) ? Side - 1 : 0;
  localparam int unsigned Here = CornerY * Side + CornerX;
  // Step neighbours inside the block
  localparam int unsigned AlongX = (CornerX == 0) ? Here + 1 : Here - 1;
  localparam int unsigned AlongY = (CornerY == 0) ? Here + Side : Here - Side;

  typedef logic [Width-1:0] value_t;
  typedef logic [CoordWidth-1:0] coord_t;

  function automatic value_t times(value_t value, coord_t factor);
    value_t sum;
    sum = '0;
    for (int b = 0; b < CoordWidth; b++) begin
      sum = sum + ({Width{factor[b]}} & (value << b));
    end
    return sum;
  endfunction

  // ===========================================================================
  // STEPS
  // ===========================================================================
  value_t step_corner_q, step_dx_q, step_dy_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      step_corner_q <= sample_i[Here];
      step_dx_q <= (CornerX == 0) ? sample_i[AlongX] - sample_i[Here] :
          sample_i[Here] - sample_i[AlongX];
      step_dy_q <= (CornerY == 0) ? sample_i[AlongY] - sample_i[Here] :
          sample_i[Here] - sample_i[AlongY];
    end
  end

  // ===========================================================================
  // PRODUCTS
  // ===========================================================================
  value_t product_corner_q, product_dx_q, product_dy_q;
  value_t product_corner_dx_q, product_corner_dy_q;  // xc * DX and yc * DY
  value_t [Side-1:0] product_column_q, product_row_q;  // x * DX and y * DY

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      product_corner_q    <= step_corner_q;
      product_dx_q        <= step_dx_q;
      product_dy_q        <= step_dy_q;
      product_corner_dx_q <= times(step_dx_q, coord_t'(CornerX));
      product_corner_dy_q <= times(step_dy_q, coord_t'(CornerY));
      for (int i = 0; i < Side; i++) begin
        product_column_q[i] <= times(step_dx_q, coord_t'(i));
        product_row_q[i]    <= times(step_dy_q, coord_t'(i));
      end
    end
  end

  // ===========================================================================
  // PLANE ORIGIN
  // ===========================================================================
  value_t origin_a_q, origin_dx_q, origin_dy_q;
  value_t [Side-1:0] origin_column_q, origin_row_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      origin_a_q      <= product_corner_q - product_corner_dx_q - product_corner_dy_q;
      origin_dx_q     <= product_dx_q;
      origin_dy_q     <= product_dy_q;
      origin_column_q <= product_column_q;
      origin_row_q    <= product_row_q;
    end
  end

  // ===========================================================================
  // ROW BASES
  // ===========================================================================
  value_t row_a_q, row_dx_q, row_dy_q;
  value_t [Side-1:0] row_column_q, row_base_q;  // x * DX and A + y * DY

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      row_a_q      <= origin_a_q;
      row_dx_q     <= origin_dx_q;
      row_dy_q     <= origin_dy_q;
      row_column_q <= origin_column_q;
      for (int y = 0; y < Side; y++) row_base_q[y] <= origin_a_q + origin_row_q[y];
    end
  end

  // ===========================================================================
  // RESIDUALS
  // ===========================================================================
  value_t resid_a_q, resid_dx_q, resid_dy_q;
  value_t [Count-1:0] resid_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      resid_a_q  <= row_a_q;
      resid_dx_q <= row_dx_q;
      resid_dy_q <= row_dy_q;
      for (int p = 0; p < Count; p++) begin
        resid_q[p] <= row_sample_i[p] - row_base_q[p/Side] - row_column_q[p%Side];
      end
    end
  end

  // ===========================================================================
  // FIT
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      plane_a_o  <= resid_a_q;
      plane_dx_o <= resid_dx_q;
      plane_dy_o <= resid_dy_q;
      for (int p = 0; p < Count; p++) begin
        fit_o[p] <= (&resid_q[p][Width-1:ResidualWidth-1]) ||
            !(|resid_q[p][Width-1:ResidualWidth-1]);
        residual_o[p] <= resid_q[p][ResidualWidth-1:0];
      end
    end
  end

  `CZ_ASSERT_INIT(corner_side_power_of_two, (1 << CoordWidth) == Side)
  `CZ_ASSERT_INIT(corner_number, Corner < 4)

endmodule
