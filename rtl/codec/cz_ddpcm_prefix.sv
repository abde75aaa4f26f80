// Pipelined inclusive prefix sum, one add level per stage.
module cz_ddpcm_prefix
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Count   = 8,
    parameter  int unsigned Width   = 32,
    localparam int unsigned Latency = tree_levels(Count)
) (
    input  logic                        clk_i,
    input  logic                        enable_i,
    input  logic [Count-1:0][Width-1:0] value_i,
    output logic [Count-1:0][Width-1:0] sum_o
);
  `include "cz_assert.svh"

  // Kogge-Stone: level l adds the partial sum 2**l places back
  for (genvar l = 0; l < Latency; l++) begin : g_level
    localparam int unsigned Distance = 1 << l;

    logic [Count-1:0][Width-1:0] in, sum_q;

    if (l == 0) begin : g_first
      assign in = value_i;
    end else begin : g_next
      assign in = g_level[l-1].sum_q;
    end

    for (genvar i = 0; i < Count; i++) begin : g_lane
      if (i >= Distance) begin : g_add
        always_ff @(posedge clk_i) begin
          if (enable_i) sum_q[i] <= in[i] + in[i-Distance];
        end
      end else begin : g_pass
        always_ff @(posedge clk_i) begin
          if (enable_i) sum_q[i] <= in[i];
        end
      end
    end
  end

  assign sum_o = g_level[Latency-1].sum_q;

  `CZ_ASSERT_INIT(prefix_count, Count >= 2)

endmodule
