// Two-entry request queue whose entries are visible to the hazard compares.
module cz_axi_req_q #(
    parameter  int unsigned Width = 8,
    localparam int unsigned Depth = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        push_valid_i,
    output logic                        push_ready_o,
    input  logic [Width-1:0]            push_data_i,
    output logic                        pop_valid_o,
    input  logic                        pop_ready_i,
    output logic [Width-1:0]            pop_data_o,
    output logic [Depth-1:0]            entry_valid_o,
    output logic [Depth-1:0][Width-1:0] entry_o
);
  `include "cz_assert.svh"

  logic [1:0] count_d, count_q;
  logic [Depth-1:0][Width-1:0] entry_d, entry_q;
  logic push, pop;

  assign push_ready_o = (count_q != 2'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = entry_q[0];
  assign entry_o = entry_q;
  assign entry_valid_o = {count_q == 2'd2, count_q != 2'd0};
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // SHIFT TOWARD HEAD
  always_comb begin
    entry_d = entry_q;
    count_d = count_q + 2'(push) - 2'(pop);
    if (pop) entry_d[0] = entry_q[1];
    if (push) begin
      if (count_q == 2'd0 || (count_q == 2'd1 && pop)) entry_d[0] = push_data_i;
      else entry_d[1] = push_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_d;
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // CHECKS
  `CZ_ASSERT(req_q_count_range, count_q <= 2'(Depth))
  `CZ_ASSERT(req_q_head_known, pop_valid_o |-> !$isunknown(pop_data_o))

endmodule
