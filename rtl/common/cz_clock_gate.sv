// Latch-based clock gate.
module cz_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);
  `include "cz_assert.svh"

`ifdef CZ_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latched;

  // Transparent while the clock is low, so the enable cannot glitch the output
  always_latch begin
    if (!clk_i) enable_latched = en_i || test_en_i;
  end

  assign clk_o = clk_i && enable_latched;
`endif

endmodule
