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
    input logic [Count-1:0][Width-1:0] row_sample_i, // three stages later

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

  function automatic value_t scaled(value_t value, logic [31:0] plus, logic [31:0] minus);
    value_t sum;
    sum = '0;
    for (int b = Width - 1; b >= 0; b--) begin
      if (plus[b]) sum = sum + (value << b);
      if (minus[b]) sum = sum - (value << b);
    end
    return sum;
  endfunction

  function automatic int unsigned distance(int unsigned from, int unsigned to);
    return (from > to) ? from - to : to - from;
  endfunction

  // The plane is built from the corner with steps pointing into the block,
  // so every multiple has a factor of 0 to Side - 1:
  //   z(x, y) = z(xc, yc) + |y - yc| DYin + |x - xc| DXin
  // which equals A + x DX + y DY modulo 2**Width.

  // ===========================================================================
  // STEPS
  // ===========================================================================
  value_t step_corner_q, step_in_x_q, step_in_y_q, step_dx_q, step_dy_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      step_corner_q <= sample_i[Here];
      step_in_x_q <= sample_i[AlongX] - sample_i[Here];
      step_in_y_q <= sample_i[AlongY] - sample_i[Here];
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
  value_t [Side-1:0] product_column_q, product_row_q;  // |x - xc| DXin and |y - yc| DYin

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      product_corner_q <= step_corner_q;
      product_dx_q     <= step_dx_q;
      product_dy_q     <= step_dy_q;
      for (int i = 0; i < Side; i++) begin
        product_column_q[i] <= scaled(
            step_in_x_q, plus_digits(distance(i, CornerX)), minus_digits(distance(i, CornerX))
        );
        product_row_q[i] <= scaled(
            step_in_y_q, plus_digits(distance(i, CornerY)), minus_digits(distance(i, CornerY))
        );
      end
    end
  end

  // ===========================================================================
  // ROW BASES
  // ===========================================================================
  value_t row_dx_q, row_dy_q;
  value_t [Side-1:0] row_column_q, row_base_q;  // |x - xc| DXin and z(xc, yc) + |y - yc| DYin

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      row_dx_q     <= product_dx_q;
      row_dy_q     <= product_dy_q;
      row_column_q <= product_column_q;
      for (int y = 0; y < Side; y++) row_base_q[y] <= product_corner_q + product_row_q[y];
    end
  end

  // ===========================================================================
  // RESIDUALS AND FIT
  // ===========================================================================
  // The fit is an all-equal test of the top bits behind the subtract. Only
  // the fit bit and the low bits are registered.
  value_t [Count-1:0] residual;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      residual[p] = row_sample_i[p] - row_base_q[p/Side] - row_column_q[p%Side];
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      plane_a_o  <= row_base_q[0] + row_column_q[0];
      plane_dx_o <= row_dx_q;
      plane_dy_o <= row_dy_q;
      for (int p = 0; p < Count; p++) begin
        fit_o[p] <= (&residual[p][Width-1:ResidualWidth-1]) ||
            !(|residual[p][Width-1:ResidualWidth-1]);
        residual_o[p] <= residual[p][ResidualWidth-1:0];
      end
    end
  end

  `CZ_ASSERT_INIT(corner_side_power_of_two, (1 << CoordWidth) == Side)
  `CZ_ASSERT_INIT(corner_number, Corner < 4)

endmodule
