// Table of write bursts that are open, queued or waiting for their response.
module cz_axi_wtab
  import cz_pkg::*;
  import cz_axi_pkg::*;
#(
    parameter  int unsigned MaxWrites    = AxiMaxWrites,
    localparam int unsigned WrSlotWidth  = $clog2(MaxWrites),
    localparam int unsigned WrCountWidth = $clog2(MaxWrites + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocate at burst open
    input  logic                        alloc_i,
    input  wr_entry_t                   alloc_entry_i,
    output logic                        full_o,
    output logic      [WrSlotWidth-1:0] free_slot_o,

    // Grow the open burst
    input logic                    extend_i,
    input logic [ WrSlotWidth-1:0] extend_slot_i,
    input logic [LineIdxWidth-1:0] extend_last_line_i,

    // Release at write response
    input logic                   release_i,
    input logic [WrSlotWidth-1:0] release_slot_i,

    output logic      [MaxWrites-1:0] valid_o,
    output wr_entry_t [MaxWrites-1:0] entry_o,
    output logic                      empty_o
);
  `include "cz_assert.svh"

  logic [MaxWrites-1:0] valid_d, valid_q;
  wr_entry_t [MaxWrites-1:0] entry_d, entry_q;
  logic [WrCountWidth-1:0] count_d, count_q;

  // FIRST FREE SLOT
  always_comb begin
    free_slot_o = '0;
    for (int slot = MaxWrites - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) free_slot_o = WrSlotWidth'(slot);
    end
  end

  assign full_o  = (count_q == WrCountWidth'(MaxWrites));
  assign empty_o = (count_q == '0);
  assign valid_o = valid_q;
  assign entry_o = entry_q;

  // UPDATE
  always_comb begin
    valid_d = valid_q;
    entry_d = entry_q;
    count_d = count_q + WrCountWidth'(alloc_i) - WrCountWidth'(release_i);
    if (release_i) valid_d[release_slot_i] = 1'b0;
    if (alloc_i) begin
      valid_d[free_slot_o] = 1'b1;
      entry_d[free_slot_o] = alloc_entry_i;
    end
    if (extend_i) entry_d[extend_slot_i].range.last_line = extend_last_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      count_q <= '0;
    end else begin
      valid_q <= valid_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // CHECKS
  `CZ_ASSERT(wtab_count_range, count_q <= WrCountWidth'(MaxWrites))
  `CZ_ASSERT(wtab_alloc_not_full, alloc_i |-> !full_o)
  `CZ_ASSERT(wtab_release_valid, release_i |-> valid_q[release_slot_i])
  `CZ_ASSERT(wtab_extend_valid, extend_i |-> valid_q[extend_slot_i])
  `CZ_ASSERT(wtab_count_matches, count_q == WrCountWidth'($countones(valid_q)))

endmodule
