// Pipelined exact minimum and maximum of a set of ordered values.
module cz_ddpcm_minmax
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Count   = 64,
    parameter  int unsigned Width   = 32,
    localparam int unsigned Latency = tree_levels(Count)
) (
    input  logic                        clk_i,
    input  logic                        enable_i,
    input  logic [Count-1:0][Width-1:0] value_i,
    output logic [Width-1:0]            min_o,
    output logic [Width-1:0]            max_o
);
  `include "cz_assert.svh"

  localparam int unsigned Pairs = tree_count(Count, 1);

  // ===========================================================================
  // PAIR COMPARE
  // ===========================================================================
  // One compare per pair feeds both trees
  logic [Pairs-1:0][Width-1:0] pair_low_q, pair_high_q;

  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    if (2 * p + 1 < Count) begin : g_two
      logic second_lower;
      assign second_lower = value_i[2*p+1] < value_i[2*p];
      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          pair_low_q[p]  <= second_lower ? value_i[2*p+1] : value_i[2*p];
          pair_high_q[p] <= second_lower ? value_i[2*p] : value_i[2*p+1];
        end
      end
    end else begin : g_one
      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          pair_low_q[p]  <= value_i[2*p];
          pair_high_q[p] <= value_i[2*p];
        end
      end
    end
  end

  // ===========================================================================
  // TREES
  // ===========================================================================
  for (genvar l = 1; l < Latency; l++) begin : g_level
    localparam int unsigned InCount = tree_count(Count, l);
    localparam int unsigned OutCount = tree_count(Count, l + 1);

    logic [InCount-1:0][Width-1:0] low_in, high_in;
    logic [OutCount-1:0][Width-1:0] low_q, high_q;

    if (l == 1) begin : g_first
      assign low_in  = pair_low_q;
      assign high_in = pair_high_q;
    end else begin : g_next
      assign low_in  = g_level[l-1].low_q;
      assign high_in = g_level[l-1].high_q;
    end

    for (genvar p = 0; p < OutCount; p++) begin : g_node
      if (2 * p + 1 < InCount) begin : g_two
        always_ff @(posedge clk_i) begin
          if (enable_i) begin
            low_q[p]  <= (low_in[2*p+1] < low_in[2*p]) ? low_in[2*p+1] : low_in[2*p];
            high_q[p] <= (high_in[2*p+1] > high_in[2*p]) ? high_in[2*p+1] : high_in[2*p];
          end
        end
      end else begin : g_one
        always_ff @(posedge clk_i) begin
          if (enable_i) begin
            low_q[p]  <= low_in[2*p];
            high_q[p] <= high_in[2*p];
          end
        end
      end
    end
  end

  if (Latency == 1) begin : g_out_pair
    assign min_o = pair_low_q[0];
    assign max_o = pair_high_q[0];
  end else begin : g_out_tree
    assign min_o = g_level[Latency-1].low_q[0];
    assign max_o = g_level[Latency-1].high_q[0];
  end

  `CZ_ASSERT_INIT(minmax_count, Count >= 2)

endmodule
