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
  // DIFFERENCES
  // ===========================================================================
  // First differences along the row in row 0, down the column below it.
  // Second differences along the row in rows 0 and 1, down the column below.
  // Positions 0, 1 and Side carry the anchor and the two steps instead. Keep
  // the residuals as differences of differences, without shifts, because the
  // QUARTER encode proof is decided only in that form.
  value_t [Count-1:0] step, residual;

  always_comb begin
    for (int p = 0; p < Count; p++) begin
      if (p == 0) step[p] = sample_i[p];
      else if (p < Side) step[p] = sample_i[p] - sample_i[p-1];
      else step[p] = sample_i[p] - sample_i[p-Side];
    end
    for (int p = 0; p < Count; p++) begin
      if (p == 0 || p == 1 || p == Side) residual[p] = step[p];
      else if (p < 2 * Side) residual[p] = step[p] - step[p-1];
      else residual[p] = step[p] - step[p-Side];
    end
  end

  // ===========================================================================
  // FIT AND IMAGE
  // ===========================================================================
  value_t anchor_q, step_x_q, step_y_q;
  logic [Count-1:0] fit_q;
  logic [Count-1:0][ResidualWidth-1:0] field_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      anchor_q <= residual[0];
      step_x_q <= residual[1];
      step_y_q <= residual[Side];
    end
  end

  for (genvar p = 0; p < Count; p++) begin : g_field
    if (p == 0 || p == 1 || p == Side) begin : g_step
      assign fit_q[p]   = 1'b1;
      assign field_q[p] = '0;
    end else begin : g_residual
      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          fit_q[p] <= (&residual[p][Width-1:ResidualWidth-1]) ||
              !(|residual[p][Width-1:ResidualWidth-1]);
          field_q[p] <= residual[p][ResidualWidth-1:0];
        end
      end
    end
  end

  // The fit is reduced after the register, on the way to the skid buffer
  always_comb begin
    image_o = '0;
    image_o[0+:Width] = anchor_q;
    image_o[Width+:Width] = step_x_q;
    image_o[2*Width+:Width] = step_y_q;
    for (int p = 0; p < Count; p++) begin
      if (p != 0 && p != 1 && p != Side) begin
        image_o[ResidualBase+p*ResidualWidth+:ResidualWidth] = field_q[p];
      end
    end
  end

  assign fit_o = &fit_q;

  `CZ_ASSERT_INIT(quarter_residual_nonzero, ResidualWidth >= 1)
  `CZ_ASSERT_INIT(quarter_fields_fit, ResidualBase + Count * ResidualWidth <= ImageWidth)

endmodule
