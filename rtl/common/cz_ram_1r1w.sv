// Register file with one read and one write port and one cycle of read latency.
module cz_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);
  `include "cz_assert.svh"

  // ===========================================================================
  // ASAP7 MACROS
  // ===========================================================================
  // Arrays above the flow's 4,096-bit memory limit become a register-file
  // macro with both clocks on clk_i and every write-mask bit set.
`ifdef CZ_ASAP7_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = Depth * Width > MaxFlopBits;

  if (UseMacro) begin : g_macro
    if (Depth == 128 && Width == 64) begin : g_128x64
      fakeregfile_128x64 u_ram (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({Width{1'b1}})
      );
    end else begin : g_unmapped
      $error("cz_ram_1r1w: no ASAP7 macro for %0d x %0d", Depth, Width);
    end
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ===========================================================================
  // FLOP MODEL
  // ===========================================================================
  if (!UseMacro) begin : g_flop
    logic [Width-1:0] array_q [Depth];
    logic [Width-1:0] rdata_q;

    // A read of the address written in the same cycle returns the old data.
    always_ff @(posedge clk_i) begin
      if (we_i) array_q[waddr_i] <= wdata_i;
      if (re_i) rdata_q <= array_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

  `CZ_ASSERT_CR(ram_1r1w_ctrl_known, !$isunknown({re_i, we_i}), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_1r1w_raddr_known, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_1r1w_waddr_known, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)

endmodule
