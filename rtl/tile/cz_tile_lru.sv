// Replacement order of the tile slots, a FIFO of slot numbers in a register file.
module cz_tile_lru
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned Depth = MaxSlots
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic  push_valid_i,
    output logic  push_ready_o,
    input  slot_t push_data_i,

    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output slot_t pop_data_o,

    output logic [SlotWidth+1:0] count_o
);
  `include "cz_assert.svh"

  localparam int unsigned RamDepth = Depth;
  localparam int unsigned RamCountWidth = $clog2(RamDepth) + 1;

  typedef logic [$clog2(RamDepth)-1:0] ptr_t;

  // ===========================================================================
  // HEAD
  // ===========================================================================
  // The head is the register file's output, which holds between reads, or
  // a register loaded directly by a push into an empty queue. The queue
  // holds the head plus up to 256 entries in the file, so a requeue of the
  // head pushes and pops in one clock even when every slot is queued.
  logic head_valid_d, head_valid_q;
  logic head_ram_d, head_ram_q;  // head is the read data
  slot_t head_d, head_q;
  slot_t ram_rdata;

  logic [RamCountWidth-1:0] ram_count_d, ram_count_q;
  ptr_t wr_ptr_d, wr_ptr_q;
  ptr_t rd_ptr_d, rd_ptr_q;

  logic pop;
  logic push;
  logic ram_empty;
  logic ram_full;
  logic need_head;
  logic ram_read;
  logic ram_write;
  logic bypass;

  assign ram_empty = (ram_count_q == '0);
  assign ram_full = (ram_count_q == RamCountWidth'(RamDepth));
  assign pop_valid_o = head_valid_q;
  assign pop_data_o = head_ram_q ? ram_rdata : head_q;
  assign pop = head_valid_q && pop_ready_i;
  assign push_ready_o = !(ram_full && head_valid_q && !pop_ready_i);
  assign push = push_valid_i && push_ready_o;
  assign count_o = (SlotWidth + 2)'(ram_count_q) + (SlotWidth + 2)'(head_valid_q);

  // Next head comes from the file, else from the push
  assign need_head = !head_valid_q || pop;
  assign ram_read = need_head && !ram_empty;
  assign bypass = need_head && ram_empty && push;
  assign ram_write = push && !bypass;

  always_comb begin
    head_valid_d = head_valid_q;
    head_ram_d = head_ram_q;
    head_d = head_q;
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    ram_count_d = ram_count_q;

    if (need_head) begin
      head_valid_d = ram_read || bypass;
      head_ram_d = ram_read;
    end
    if (bypass) head_d = push_data_i;

    if (ram_write) wr_ptr_d = wr_ptr_q + 1'b1;
    if (ram_read) rd_ptr_d = rd_ptr_q + 1'b1;
    ram_count_d = ram_count_q + RamCountWidth'(ram_write) - RamCountWidth'(ram_read);

    if (flush_i) begin
      head_valid_d = 1'b0;
      head_ram_d = 1'b0;
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      ram_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_ram_q <= 1'b0;
      head_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
    end else begin
      head_valid_q <= head_valid_d;
      head_ram_q <= head_ram_d;
      head_q <= head_d;
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      ram_count_q <= ram_count_d;
    end
  end

  // ===========================================================================
  // STORAGE
  // ===========================================================================
  // A full file is written and read at the same address when the head is
  // requeued, and the read returns the old entry as required.
  cz_ram_1r1w #(
      .Depth(RamDepth),
      .Width(SlotWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read && !flush_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_write && !flush_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i)
  );

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(lru_count_range, ram_count_q <= RamCountWidth'(RamDepth))
  `CZ_ASSERT(lru_head_known, head_valid_q |-> !$isunknown(pop_data_o))
  `CZ_ASSERT(lru_file_behind_head, !head_valid_q |-> ram_empty)

endmodule
