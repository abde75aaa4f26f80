// Shift-and-add multiplier, one multiplier bit per cycle.
module cz_clear_mul #(
    parameter int unsigned AWidth = 10,
    parameter int unsigned BWidth = 10,
    parameter int unsigned PWidth = AWidth + BWidth
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [AWidth-1:0] a_i,
    input  logic [BWidth-1:0] b_i,
    output logic              busy_o,
    output logic [PWidth-1:0] product_o
);
  `include "cz_assert.svh"

  logic busy_d, busy_q;
  logic [PWidth-1:0] a_d, a_q;
  logic [BWidth-1:0] b_d, b_q;
  logic [PWidth-1:0] acc_d, acc_q;

  always_comb begin
    busy_d = busy_q;
    a_d = a_q;
    b_d = b_q;
    acc_d = acc_q;
    if (start_i) begin
      busy_d = 1'b1;
      a_d = PWidth'(a_i);
      b_d = b_i;
      acc_d = '0;
    end else if (busy_q) begin
      if (b_q[0]) acc_d = acc_q + a_q;
      a_d = a_q << 1;
      b_d = b_q >> 1;
      busy_d = (b_q[BWidth-1:1] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      a_q <= '0;
      b_q <= '0;
      acc_q <= '0;
    end else begin
      busy_q <= busy_d;
      a_q <= a_d;
      b_q <= b_d;
      acc_q <= acc_d;
    end
  end

  assign busy_o = busy_q;
  assign product_o = acc_q;

  `CZ_ASSERT(mul_start_idle, start_i |-> !busy_q)

endmodule
