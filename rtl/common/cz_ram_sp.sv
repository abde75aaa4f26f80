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

  // Each slice is its own macro sharing the row address. The model below keeps
  // the read data until the next read, as the PDK macros do.
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    logic [SliceWidth-1:0] array_q [Depth];
    logic [SliceWidth-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i && wslice_i[s]) array_q[addr_i] <= wdata_i[s*SliceWidth+:SliceWidth];
      if (ce_i && !we_i) rdata_q <= array_q[addr_i];
    end

    assign rdata_o[s*SliceWidth+:SliceWidth] = rdata_q;
  end

  `CZ_ASSERT_CR(ram_sp_addr_range, ce_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_sp_ce_known, !$isunknown(ce_i), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_sp_ctrl_known, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `CZ_ASSERT_INIT(ram_sp_slices_even, Width == NumSlices * SliceWidth)

endmodule
