// Single-port RAM with a write enable per slice and one cycle of read latency.
module cz_ram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 1024,
    parameter int unsigned SliceWidth = 256,
    localparam int unsigned NumSlices = Width / SliceWidth,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,      // access this cycle
    input  logic                 we_i,      // write when set, read otherwise
    input  logic [NumSlices-1:0] wslice_i,  // slices written
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);
  `include "cz_assert.svh"

  // ===========================================================================
  // ASAP7 MACROS
  // ===========================================================================
  // Slices above the flow's 4,096-bit memory limit become one macro each. A
  // slice that is not written stays disabled in a write cycle, because the
  // macro has no write mask, and its output then holds the last read.
`ifdef CZ_ASAP7_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = Depth * SliceWidth > MaxFlopBits;

  if (UseMacro) begin : g_macro
    if (Depth == 64 && SliceWidth == 256) begin : g_64x256
      for (genvar s = 0; s < NumSlices; s++) begin : g_slice
        fakeram7_64x256 u_ram (
            .clk    (clk_i),
            .ce_in  (ce_i && (!we_i || wslice_i[s])),
            .we_in  (we_i),
            .addr_in(addr_i),
            .wd_in  (wdata_i[s*SliceWidth+:SliceWidth]),
            .rd_out (rdata_o[s*SliceWidth+:SliceWidth])
        );
      end
    end else begin : g_unmapped
      $error("cz_ram_sp: no ASAP7 macro for %0d x %0d slices", Depth, SliceWidth);
    end
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ===========================================================================
  // FLOP MODEL
  // ===========================================================================
  // Each slice is its own macro sharing the row address. The model below keeps
  // the read data until the next read, as the PDK macros do.
  if (!UseMacro) begin : g_flop
    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      logic [SliceWidth-1:0] array_q [Depth];
      logic [SliceWidth-1:0] rdata_q;

      always_ff @(posedge clk_i) begin
        if (ce_i && we_i && wslice_i[s]) array_q[addr_i] <= wdata_i[s*SliceWidth+:SliceWidth];
        if (ce_i && !we_i) rdata_q <= array_q[addr_i];
      end

      assign rdata_o[s*SliceWidth+:SliceWidth] = rdata_q;
    end
  end

  `CZ_ASSERT_CR(ram_sp_addr_range, ce_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_sp_ce_known, !$isunknown(ce_i), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_sp_ctrl_known, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_sp_write_has_slice, ce_i && we_i |-> wslice_i != '0, clk_i, 1'b1)
  `CZ_ASSERT_INIT(ram_sp_slices_even, Width == NumSlices * SliceWidth)

endmodule
