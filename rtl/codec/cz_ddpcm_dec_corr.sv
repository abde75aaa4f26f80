// QUARTER correction of the decoder: weighted sums of the second differences in two stages.
module cz_ddpcm_dec_corr
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Side          = 8,
    parameter  int unsigned Width         = 32,
    localparam int unsigned Count         = Side * Side,
    localparam int unsigned ResidualWidth = quarter_residual_width(Side, Width),
    localparam int unsigned CorrWidth     = correction_width(Side, Width)
) (
    input logic clk_i,
    input logic enable_i,
    input  logic [Count-1:0][ResidualWidth-1:0] residual_i,  // as stored, positions 0, 1 and Side ignored
    output logic [Count-1:0][CorrWidth-1:0] corr_o  // S0(x) + y T(x) + C(x, y)
);
  `include "cz_assert.svh"

  localparam int unsigned CoordWidth = index_width(Side);
  // A sum of up to Side residuals
  localparam int unsigned PrefixWidth = ResidualWidth + CoordWidth;

  typedef logic [PrefixWidth-1:0] prefix_t;
  typedef logic [CorrWidth-1:0] corr_t;
  typedef logic [CoordWidth-1:0] coord_t;

  function automatic corr_t times(corr_t value, coord_t factor);
    corr_t sum;
    sum = '0;
    for (int b = 0; b < CoordWidth; b++) begin
      sum = sum + ({CorrWidth{factor[b]}} & (value << b));
    end
    return sum;
  endfunction

  // The sums are written as plain operand lists so that synthesis builds one
  // carry-save tree per output instead of a chain of adders.

  // ===========================================================================
  // SIGN EXTENSION
  // ===========================================================================
  // Row 0 from x = 2, row 1 from x = 1, columns from y = 2
  prefix_t [Side-1:0] row0, row1;
  prefix_t [Side-1:0][Side-1:0] column;  // [x][y]

  for (genvar x = 0; x < Side; x++) begin : g_x
    assign row0[x] = (x >= 2) ? prefix_t'(signed'(residual_i[x])) : '0;
    assign row1[x] = (x >= 1) ? prefix_t'(signed'(residual_i[Side+x])) : '0;
    for (genvar y = 0; y < Side; y++) begin : g_y
      assign column[x][y] = (y >= 2) ? prefix_t'(signed'(residual_i[y*Side+x])) : '0;
    end
  end

  // ===========================================================================
  // FIRST SUMS
  // ===========================================================================
  prefix_t [Side-1:0] row0_sum, row1_sum;  // P(x) and T(x)
  prefix_t [Side-1:0][Side-1:0] column_sum;
  prefix_t [Side-1:0] row0_sum_q, row1_sum_q;
  prefix_t [Side-1:0][Side-1:0] column_sum_q;

  always_comb begin
    for (int i = 0; i < Side; i++) begin
      row0_sum[i] = '0;
      row1_sum[i] = '0;
      for (int k = 0; k <= i; k++) begin
        row0_sum[i] = row0_sum[i] + row0[k];
        row1_sum[i] = row1_sum[i] + row1[k];
      end
      for (int x = 0; x < Side; x++) begin
        column_sum[x][i] = '0;
        for (int k = 0; k <= i; k++) column_sum[x][i] = column_sum[x][i] + column[x][k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      row0_sum_q   <= row0_sum;
      row1_sum_q   <= row1_sum;
      column_sum_q <= column_sum;
    end
  end

  // ===========================================================================
  // SECOND SUMS
  // ===========================================================================
  corr_t [Count-1:0] corr;

  always_comb begin
    for (int y = 0; y < Side; y++) begin
      for (int x = 0; x < Side; x++) begin
        corr[y*Side+x] = times(corr_t'(signed'(row1_sum_q[x])), coord_t'(y));
        for (int k = 0; k <= x; k++) begin
          corr[y*Side+x] = corr[y*Side+x] + corr_t'(signed'(row0_sum_q[k]));
        end
        for (int k = 0; k <= y; k++) begin
          corr[y*Side+x] = corr[y*Side+x] + corr_t'(signed'(column_sum_q[x][k]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) corr_o <= corr;
  end

  `CZ_ASSERT_INIT(corr_side_power_of_two, (1 << CoordWidth) == Side)
  `CZ_ASSERT_INIT(corr_prefix_fits, PrefixWidth <= CorrWidth)

endmodule
