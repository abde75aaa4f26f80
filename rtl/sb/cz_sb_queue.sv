// Tag-sized FIFO kept in a register file, with a short queue in flops at its head.
module cz_sb_queue
  import cz_sb_pkg::*;
#(
    parameter  int unsigned Depth      = cz_pkg::NumSbEntries,
    parameter  int unsigned Width      = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o
);
  `include "cz_assert.svh"

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned HeadDepth = 4;  // power of two, pointers wrap
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [$clog2(HeadDepth)-1:0] head_ptr_t;

  // ===========================================================================
  // ROUTE
  // ===========================================================================
  addr_t wr_ptr_q, rd_ptr_q;
  logic [CountWidth-1:0] ram_count_q;
  logic read_pending_q;
  logic [HeadCountWidth-1:0] head_count_q;
  logic ram_empty;
  logic direct;
  logic ram_write;
  logic ram_read;
  logic pop;
  logic [Width-1:0] ram_rdata;

  // A word skips the RAM when the RAM holds nothing and the head queue has
  // room for it next to a word landing from the RAM. The head queue then
  // takes two words in one cycle, which keeps every pop in the cycle of a
  // plain queue.
  assign ram_empty = (ram_count_q == '0);
  assign direct = push_valid_i && ram_empty
                && ((32'(head_count_q) + 32'(read_pending_q)) < HeadDepth);
  assign ram_write = push_valid_i && !direct;
  assign push_ready_o = (ram_count_q != CountWidth'(Depth));

  // A read is issued only when the head queue has room for it, counting the
  // read already in flight.
  assign ram_read = !ram_empty && ((32'(head_count_q) + 32'(read_pending_q)) < HeadDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  // ===========================================================================
  // STORAGE
  // ===========================================================================
  cz_sb_ram #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i)
  );

  // ===========================================================================
  // HEAD QUEUE
  // ===========================================================================
  // The landing RAM word is older than a direct word of the same cycle.
  logic [HeadDepth-1:0][Width-1:0] head_q;
  head_ptr_t head_rd_q, head_wr_q;
  head_ptr_t head_wr_next;
  logic first_push;
  logic second_push;
  logic [Width-1:0] first_data;

  assign first_push = read_pending_q || direct;
  assign second_push = read_pending_q && direct;
  assign first_data = read_pending_q ? ram_rdata : push_data_i;
  assign head_wr_next = head_wr_q + 1'b1;

  assign pop_valid_o = (head_count_q != '0);
  assign pop_data_o = head_q[head_rd_q];
  assign pop = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_rd_q <= '0;
      head_wr_q <= '0;
      head_count_q <= '0;
    end else begin
      if (pop) head_rd_q <= head_rd_q + 1'b1;
      head_wr_q <= head_wr_q + head_ptr_t'(first_push) + head_ptr_t'(second_push);
      head_count_q <= head_count_q + HeadCountWidth'(first_push) + HeadCountWidth'(second_push)
                    - HeadCountWidth'(pop);
    end
  end

  // Data flops carry no reset, because a word is read only after its push.
  always_ff @(posedge clk_i) begin
    if (first_push) head_q[head_wr_q] <= first_data;
    if (second_push) head_q[head_wr_next] <= push_data_i;
  end

  assign count_o = ram_count_q + CountWidth'(read_pending_q) + CountWidth'(head_count_q);

  // CHECKS
  `CZ_ASSERT(queue_no_overflow, push_valid_i |-> push_ready_o)
  `CZ_ASSERT(queue_head_room,
             32'(head_count_q) + 32'(first_push) + 32'(second_push) <= HeadDepth + 32'(pop))
  `CZ_ASSERT(queue_head_range, 32'(head_count_q) <= HeadDepth)
  `CZ_ASSERT(queue_ram_behind_head, !ram_empty |-> (head_count_q != '0) || read_pending_q)
  `CZ_COVER(queue_through_ram, read_pending_q)
  `CZ_COVER(queue_two_pushes, second_push)

endmodule
