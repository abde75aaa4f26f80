// Synchronous FIFO with valid/ready on both sides, in flops or in a register file.
module cz_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o
);
  `include "cz_assert.svh"

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  // Same rule as the macro mapping of cz_ram_1r1w
  localparam int unsigned MinRamBits = 1024;
  localparam int unsigned MinRamDepth = 16;
  localparam bit UseRam = (Depth * Width >= MinRamBits) && (Depth >= MinRamDepth);

  logic [CountWidth-1:0] count_d, count_q;
  logic push, pop;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready_o = (count_q != CountWidth'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // ===========================================================================
  // COUNT
  // ===========================================================================
  always_comb begin
    count_d = count_q;
    if (flush_i) count_d = '0;
    else count_d = count_q + CountWidth'(push) - CountWidth'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_d;
  end

  // ===========================================================================
  // FLOP STORAGE
  // ===========================================================================
  if (!UseRam) begin : g_flop
    logic [Depth-1:0][Width-1:0] mem_q;
    logic [PtrWidth-1:0] rd_ptr_d, rd_ptr_q;
    logic [PtrWidth-1:0] wr_ptr_d, wr_ptr_q;

    // Pointers
    always_comb begin
      rd_ptr_d = rd_ptr_q;
      wr_ptr_d = wr_ptr_q;
      if (flush_i) begin
        rd_ptr_d = '0;
        wr_ptr_d = '0;
      end else begin
        if (push) wr_ptr_d = next_ptr(wr_ptr_q);
        if (pop) rd_ptr_d = next_ptr(rd_ptr_q);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
        wr_ptr_q <= '0;
      end else begin
        rd_ptr_q <= rd_ptr_d;
        wr_ptr_q <= wr_ptr_d;
      end
    end

    // Data flops carry no reset, because a slot is read only after a push.
    always_ff @(posedge clk_i) begin
      if (push && !flush_i) mem_q[wr_ptr_q] <= push_data_i;
    end

    assign pop_data_o = mem_q[rd_ptr_q];
  end

  // ===========================================================================
  // RAM STORAGE
  // ===========================================================================
  // The oldest words sit in a head queue of flops, and pop_data_o always comes
  // from there. A push goes straight to the head queue while the RAM is empty
  // and the head has room, so a word pushed into an empty FIFO is visible in
  // the next cycle as in the flop FIFO. Otherwise it is written to the RAM,
  // which refills the head one word per cycle. A refill is issued while the
  // head and the read in flight hold fewer than HeadDepth words, which keeps
  // at least two words in the head while the RAM holds any, so pops at full
  // rate never see an empty head.
  if (UseRam) begin : g_ram
    localparam int unsigned HeadDepth = 4;  // power of two, pointers wrap
    localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);

    typedef logic [$clog2(HeadDepth)-1:0] head_ptr_t;

    // Route
    logic [PtrWidth-1:0] ram_wr_ptr_q, ram_rd_ptr_q;
    logic [CountWidth-1:0] ram_count_q;
    logic [HeadCountWidth-1:0] head_count_q;
    logic read_pending_q;
    logic ram_empty;
    logic head_room;
    logic direct;
    logic ram_write;
    logic ram_read;
    logic [Width-1:0] ram_rdata;

    assign ram_empty = (ram_count_q == '0);
    assign head_room = (32'(head_count_q) + 32'(read_pending_q)) < HeadDepth;
    assign direct = push && ram_empty && head_room && !flush_i;
    assign ram_write = push && !direct && !flush_i;
    assign ram_read = !ram_empty && head_room && !flush_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_wr_ptr_q <= '0;
        ram_rd_ptr_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
      end else if (flush_i) begin
        ram_wr_ptr_q <= '0;
        ram_rd_ptr_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write) ram_wr_ptr_q <= next_ptr(ram_wr_ptr_q);
        if (ram_read) ram_rd_ptr_q <= next_ptr(ram_rd_ptr_q);
        ram_count_q <= ram_count_q + CountWidth'(ram_write) - CountWidth'(ram_read);
        read_pending_q <= ram_read;
      end
    end

    // Words
    cz_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_read),
        .raddr_i(ram_rd_ptr_q),
        .rdata_o(ram_rdata),
        .we_i   (ram_write),
        .waddr_i(ram_wr_ptr_q),
        .wdata_i(push_data_i)
    );

    // Head queue
    // A word landing from the RAM is older than a direct push of the same
    // cycle, so it takes the first free entry.
    logic [HeadDepth-1:0][Width-1:0] head_q;
    head_ptr_t head_rd_q, head_wr_q;
    head_ptr_t head_wr_next;
    logic first_push;
    logic second_push;
    logic [Width-1:0] first_data;

    assign first_push   = read_pending_q || direct;
    assign second_push  = read_pending_q && direct;
    assign first_data   = read_pending_q ? ram_rdata : push_data_i;
    assign head_wr_next = head_wr_q + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_rd_q <= '0;
        head_wr_q <= '0;
        head_count_q <= '0;
      end else if (flush_i) begin
        head_rd_q <= '0;
        head_wr_q <= '0;
        head_count_q <= '0;
      end else begin
        if (pop) head_rd_q <= head_rd_q + 1'b1;
        head_wr_q <= head_wr_q + head_ptr_t'(first_push) + head_ptr_t'(second_push);
        head_count_q <= head_count_q + HeadCountWidth'(first_push)
                      + HeadCountWidth'(second_push) - HeadCountWidth'(pop);
      end
    end

    // Data flops carry no reset, because an entry is read only after a push.
    always_ff @(posedge clk_i) begin
      if (first_push && !flush_i) head_q[head_wr_q] <= first_data;
      if (second_push && !flush_i) head_q[head_wr_next] <= push_data_i;
    end

    assign pop_data_o = head_q[head_rd_q];

    // Checks
    `CZ_ASSERT(fifo_ram_split,
               32'(count_q) == 32'(ram_count_q) + 32'(read_pending_q) + 32'(head_count_q))
    `CZ_ASSERT(fifo_head_filled, (count_q != '0) |-> (head_count_q != '0))
    `CZ_ASSERT(fifo_head_range, 32'(head_count_q) <= HeadDepth)
    `CZ_ASSERT(fifo_ram_behind_head,
               !ram_empty |-> 32'(head_count_q) + 32'(read_pending_q) >= HeadDepth - 1)
    `CZ_COVER(fifo_through_ram, read_pending_q)
    `CZ_COVER(fifo_two_head_pushes, second_push)
  end

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(fifo_count_range, count_q <= CountWidth'(Depth))
  `CZ_ASSERT(fifo_no_overflow, push_valid_i && (count_q == CountWidth'(Depth)) |-> !push_ready_o)
  `CZ_ASSERT(fifo_pop_known, pop_valid_o |-> !$isunknown(pop_data_o))
  `CZ_ASSERT_INIT(fifo_depth_nonzero, Depth > 0)

endmodule
