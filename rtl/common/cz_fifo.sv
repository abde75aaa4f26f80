// Synchronous FIFO in flops with valid/ready on both sides.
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

  logic [Depth-1:0][Width-1:0] mem_q;
  logic [PtrWidth-1:0] rd_ptr_d, rd_ptr_q;
  logic [PtrWidth-1:0] wr_ptr_d, wr_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic push, pop;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready_o = (count_q != CountWidth'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // POINTERS
  always_comb begin
    rd_ptr_d = rd_ptr_q;
    wr_ptr_d = wr_ptr_q;
    count_d  = count_q;
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (push) wr_ptr_d = next_ptr(wr_ptr_q);
      if (pop) rd_ptr_d = next_ptr(rd_ptr_q);
      count_d = count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
    end
  end

  // STORAGE
  // Data flops carry no reset, because a slot is read only after a push.
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) mem_q[wr_ptr_q] <= push_data_i;
  end

  // CHECKS
  `CZ_ASSERT(fifo_count_range, count_q <= CountWidth'(Depth))
  `CZ_ASSERT(fifo_no_overflow, push_valid_i && (count_q == CountWidth'(Depth)) |-> !push_ready_o)
  `CZ_ASSERT(fifo_pop_known, pop_valid_o |-> !$isunknown(pop_data_o))
  `CZ_ASSERT_INIT(fifo_depth_nonzero, Depth > 0)

endmodule
