// QUARTER correction of the decoder: weighted sums of the second differences over prefix trees.
module cz_ddpcm_dec_corr
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Side          = 8,
    parameter  int unsigned Width         = 32,
    localparam int unsigned Count         = Side * Side,
    localparam int unsigned ResidualWidth = quarter_residual_width(Side, Width),
    localparam int unsigned CorrWidth     = correction_width(Side, Width),
    localparam int unsigned Levels        = tree_levels(Side),
    localparam int unsigned Latency       = 2 * Levels + 1
) (
    input logic clk_i,
    input logic enable_i,
    input  logic [Count-1:0][ResidualWidth-1:0] residual_i,  // as stored, positions 0, 1 and Side ignored
    output logic [Count-1:0][CorrWidth-1:0] corr_o  // S0(x) + y T(x) + C(x, y)
);
  `include "cz_assert.svh"

  localparam int unsigned CoordWidth = index_width(Side);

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

  // ===========================================================================
  // SIGN EXTENSION
  // ===========================================================================
  // Row 0 from x = 2, row 1 from x = 1, columns from y = 2
  corr_t [Side-1:0] row0, row1;
  corr_t [Side-1:0][Side-1:0] column;  // [x][y]

  for (genvar x = 0; x < Side; x++) begin : g_x
    assign row0[x] = (x >= 2) ? corr_t'(signed'(residual_i[x])) : '0;
    assign row1[x] = (x >= 1) ? corr_t'(signed'(residual_i[Side+x])) : '0;
    for (genvar y = 0; y < Side; y++) begin : g_y
      assign column[x][y] = (y >= 2) ? corr_t'(signed'(residual_i[y*Side+x])) : '0;
    end
  end

  // ===========================================================================
  // FIRST PREFIX
  // ===========================================================================
  corr_t [Side-1:0] row0_sum, row1_sum;  // P(x) and T(x)
  corr_t [Side-1:0][Side-1:0] column_sum;

  cz_ddpcm_prefix #(
      .Count(Side),
      .Width(CorrWidth)
  ) u_row0_first (
      .clk_i   (clk_i),
      .enable_i(enable_i),
      .value_i (row0),
      .sum_o   (row0_sum)
  );

  cz_ddpcm_prefix #(
      .Count(Side),
      .Width(CorrWidth)
  ) u_row1 (
      .clk_i   (clk_i),
      .enable_i(enable_i),
      .value_i (row1),
      .sum_o   (row1_sum)
  );

  for (genvar x = 0; x < Side; x++) begin : g_column_first
    cz_ddpcm_prefix #(
        .Count(Side),
        .Width(CorrWidth)
    ) u_prefix (
        .clk_i   (clk_i),
        .enable_i(enable_i),
        .value_i (column[x]),
        .sum_o   (column_sum[x])
    );
  end

  // ===========================================================================
  // SECOND PREFIX
  // ===========================================================================
  corr_t [Side-1:0] row0_double;  // S0(x)
  corr_t [Side-1:0][Side-1:0] column_double;  // C(x, y)
  corr_t [Side-1:0][Side-1:0] row1_scaled_q, row1_scaled;  // y T(x)

  cz_ddpcm_prefix #(
      .Count(Side),
      .Width(CorrWidth)
  ) u_row0_second (
      .clk_i   (clk_i),
      .enable_i(enable_i),
      .value_i (row0_sum),
      .sum_o   (row0_double)
  );

  for (genvar x = 0; x < Side; x++) begin : g_column_second
    cz_ddpcm_prefix #(
        .Count(Side),
        .Width(CorrWidth)
    ) u_prefix (
        .clk_i   (clk_i),
        .enable_i(enable_i),
        .value_i (column_sum[x]),
        .sum_o   (column_double[x])
    );
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      for (int x = 0; x < Side; x++) begin
        for (int y = 0; y < Side; y++) row1_scaled_q[x][y] <= times(row1_sum[x], coord_t'(y));
      end
    end
  end

  cz_ddpcm_delay #(
      .Width(Count * CorrWidth),
      .Depth(Levels - 1)
  ) u_row1_delay (
      .clk_i   (clk_i),
      .enable_i(enable_i),
      .data_i  (row1_scaled_q),
      .data_o  (row1_scaled)
  );

  // ===========================================================================
  // SUM
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      for (int y = 0; y < Side; y++) begin
        for (int x = 0; x < Side; x++) begin
          corr_o[y*Side+x] <= row0_double[x] + row1_scaled[x][y] + column_double[x][y];
        end
      end
    end
  end

  `CZ_ASSERT_INIT(corr_latency, Latency == 2 * tree_levels(Side) + 1)
  `CZ_ASSERT_INIT(corr_side_power_of_two, (1 << CoordWidth) == Side)

endmodule
