// QUARTER candidate of the encoder: second differences and their fit.
module cz_ddpcm_enc_quarter
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Side       = 8,
    parameter  int unsigned Width      = 32,
    localparam int unsigned Count      = Side * Side,
    localparam int unsigned ImageWidth = quarter_bits(Side, Width)
) (
    input  logic                             clk_i,
    input  logic                             enable_i,
    input  logic [     Count-1:0][Width-1:0] sample_i,
    output logic                             fit_o,
    output logic [ImageWidth-1:0]            image_o
);
  `include "cz_assert.svh"

  localparam int unsigned ResidualWidth = quarter_residual_width(Side, Width);
  localparam int unsigned ResidualBase = quarter_residual_base(Width);

  typedef logic [Width-1:0] value_t;

  // ===========================================================================
  // FIRST DIFFERENCES
  // ===========================================================================
  // Along the row in row 0, down the column below it
  value_t [Count-1:0] step_q;

  for (genvar p = 0; p < Count; p++) begin : g_step
    if (p == 0) begin : g_anchor
      always_ff @(posedge clk_i) begin
        if (enable_i) step_q[p] <= sample_i[p];
      end
    end else if (p < Side) begin : g_row
      always_ff @(posedge clk_i) begin
        if (enable_i) step_q[p] <= sample_i[p] - sample_i[p-1];
      end
    end else begin : g_column
      always_ff @(posedge clk_i) begin
        if (enable_i) step_q[p] <= sample_i[p] - sample_i[p-Side];
      end
    end
  end

  // ===========================================================================
  // SECOND DIFFERENCES
  // ===========================================================================
  // Row 0 and row 1 difference along the row, later rows down the column.
  // Positions 0, 1 and Side carry the anchor and the two steps instead.
  value_t [Count-1:0] residual_q;

  for (genvar p = 0; p < Count; p++) begin : g_residual
    if (p == 0 || p == 1 || p == Side) begin : g_keep
      always_ff @(posedge clk_i) begin
        if (enable_i) residual_q[p] <= step_q[p];
      end
    end else if (p < 2 * Side) begin : g_row
      always_ff @(posedge clk_i) begin
        if (enable_i) residual_q[p] <= step_q[p] - step_q[p-1];
      end
    end else begin : g_column
      always_ff @(posedge clk_i) begin
        if (enable_i) residual_q[p] <= step_q[p] - step_q[p-Side];
      end
    end
  end

  // ===========================================================================
  // FIT AND IMAGE
  // ===========================================================================
  logic [Count-1:0] fits;
  logic [ImageWidth-1:0] image;

  always_comb begin
    image = '0;
    image[0+:Width] = residual_q[0];
    image[Width+:Width] = residual_q[1];
    image[2*Width+:Width] = residual_q[Side];
    for (int p = 0; p < Count; p++) begin
      if (p == 0 || p == 1 || p == Side) begin
        fits[p] = 1'b1;
      end else begin
        fits[p] = (&residual_q[p][Width-1:ResidualWidth-1]) ||
            !(|residual_q[p][Width-1:ResidualWidth-1]);
        image[ResidualBase+p*ResidualWidth+:ResidualWidth] = residual_q[p][ResidualWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      fit_o   <= &fits;
      image_o <= image;
    end
  end

  `CZ_ASSERT_INIT(quarter_residual_nonzero, ResidualWidth >= 1)
  `CZ_ASSERT_INIT(quarter_fields_fit, ResidualBase + Count * ResidualWidth <= ImageWidth)

endmodule
