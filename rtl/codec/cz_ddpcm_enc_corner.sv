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
    input logic [Count-1:0][Width-1:0] row_sample_i, // two stages later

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
  // ROW BASES
  // ===========================================================================
  // Plane value relative to the corner, z(xc, yc) + (y - yc) DY and (x - xc) DX
  value_t corner_dx, corner_dy;  // xc * DX and yc * DY
  value_t plane_a_q, plane_dx_q, plane_dy_q;
  value_t [Side-1:0] row_base_q, column_q;

  assign corner_dx = times(step_dx_q, coord_t'(CornerX));
  assign corner_dy = times(step_dy_q, coord_t'(CornerY));

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      plane_a_q  <= step_corner_q - corner_dx - corner_dy;
      plane_dx_q <= step_dx_q;
      plane_dy_q <= step_dy_q;
      for (int i = 0; i < Side; i++) begin
        if (CornerY == 0) row_base_q[i] <= step_corner_q + times(step_dy_q, coord_t'(i));
        else row_base_q[i] <= step_corner_q - times(step_dy_q, coord_t'(CornerY - i));
        if (CornerX == 0) column_q[i] <= times(step_dx_q, coord_t'(i));
        else column_q[i] <= '0 - times(step_dx_q, coord_t'(CornerX - i));
      end
    end
  end

  // ===========================================================================
  // RESIDUALS AND FIT
  // ===========================================================================
  value_t [Count-1:0] resid;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      resid[p] = row_sample_i[p] - row_base_q[p/Side] - column_q[p%Side];
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      plane_a_o  <= plane_a_q;
      plane_dx_o <= plane_dx_q;
      plane_dy_o <= plane_dy_q;
      for (int p = 0; p < Count; p++) begin
        fit_o[p] <= (&resid[p][Width-1:ResidualWidth-1]) || !(|resid[p][Width-1:ResidualWidth-1]);
        residual_o[p] <= resid[p][ResidualWidth-1:0];
      end
    end
  end

  `CZ_ASSERT_INIT(corner_side_power_of_two, (1 << CoordWidth) == Side)
  `CZ_ASSERT_INIT(corner_number, Corner < 4)

endmodule
