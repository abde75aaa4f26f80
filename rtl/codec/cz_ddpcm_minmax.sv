// Pipelined exact minimum and maximum of a set of ordered values, with their lowest indices.
module cz_ddpcm_minmax
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Count      = 64,
    parameter  int unsigned Width      = 32,
    localparam int unsigned IndexWidth = index_width(Count),
    localparam int unsigned Latency    = tree_levels(Count)
) (
    input  logic                             clk_i,
    input  logic                             enable_i,
    input  logic [     Count-1:0][Width-1:0] value_i,
    output logic [     Width-1:0]            min_o,
    output logic [     Width-1:0]            max_o,
    output logic [IndexWidth-1:0]            min_index_o,  // lowest index holding the minimum
    output logic [IndexWidth-1:0]            max_index_o   // lowest index holding the maximum
);
  `include "cz_assert.svh"

  localparam int unsigned Pairs = tree_count(Count, 1);

  typedef logic [IndexWidth-1:0] index_t;

  // A node on the left always holds lower indices, so ties keep the left one
  // and the lowest index wins.

  // ===========================================================================
  // PAIR COMPARE
  // ===========================================================================
  // One magnitude compare per pair feeds both trees
  logic   [Pairs-1:0][Width-1:0] pair_low_q;
  logic   [Pairs-1:0][Width-1:0] pair_high_q;
  index_t [Pairs-1:0]            pair_low_index_q;
  index_t [Pairs-1:0]            pair_high_index_q;

  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    if (2 * p + 1 < Count) begin : g_two
      logic right_lower, right_higher;
      assign right_lower  = value_i[2*p+1] < value_i[2*p];
      assign right_higher = !right_lower && (value_i[2*p+1] != value_i[2*p]);

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          pair_low_q[p]        <= right_lower ? value_i[2*p+1] : value_i[2*p];
          pair_low_index_q[p]  <= right_lower ? index_t'(2 * p + 1) : index_t'(2 * p);
          pair_high_q[p]       <= right_higher ? value_i[2*p+1] : value_i[2*p];
          pair_high_index_q[p] <= right_higher ? index_t'(2 * p + 1) : index_t'(2 * p);
        end
      end
    end else begin : g_one
      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          pair_low_q[p]        <= value_i[2*p];
          pair_low_index_q[p]  <= index_t'(2 * p);
          pair_high_q[p]       <= value_i[2*p];
          pair_high_index_q[p] <= index_t'(2 * p);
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

    logic   [ InCount-1:0][Width-1:0] low_in;
    logic   [ InCount-1:0][Width-1:0] high_in;
    index_t [ InCount-1:0]            low_index_in;
    index_t [ InCount-1:0]            high_index_in;
    logic   [OutCount-1:0][Width-1:0] low_q;
    logic   [OutCount-1:0][Width-1:0] high_q;
    index_t [OutCount-1:0]            low_index_q;
    index_t [OutCount-1:0]            high_index_q;

    if (l == 1) begin : g_first
      assign low_in        = pair_low_q;
      assign high_in       = pair_high_q;
      assign low_index_in  = pair_low_index_q;
      assign high_index_in = pair_high_index_q;
    end else begin : g_next
      assign low_in        = g_level[l-1].low_q;
      assign high_in       = g_level[l-1].high_q;
      assign low_index_in  = g_level[l-1].low_index_q;
      assign high_index_in = g_level[l-1].high_index_q;
    end

    for (genvar p = 0; p < OutCount; p++) begin : g_node
      if (2 * p + 1 < InCount) begin : g_two
        logic right_lower, right_higher;
        assign right_lower  = low_in[2*p+1] < low_in[2*p];
        assign right_higher = high_in[2*p+1] > high_in[2*p];

        always_ff @(posedge clk_i) begin
          if (enable_i) begin
            low_q[p]        <= right_lower ? low_in[2*p+1] : low_in[2*p];
            low_index_q[p]  <= right_lower ? low_index_in[2*p+1] : low_index_in[2*p];
            high_q[p]       <= right_higher ? high_in[2*p+1] : high_in[2*p];
            high_index_q[p] <= right_higher ? high_index_in[2*p+1] : high_index_in[2*p];
          end
        end
      end else begin : g_one
        always_ff @(posedge clk_i) begin
          if (enable_i) begin
            low_q[p]        <= low_in[2*p];
            low_index_q[p]  <= low_index_in[2*p];
            high_q[p]       <= high_in[2*p];
            high_index_q[p] <= high_index_in[2*p];
          end
        end
      end
    end
  end

  // ===========================================================================
  // OUTPUT
  // ===========================================================================
  if (Latency == 1) begin : g_out_pair
    assign min_o       = pair_low_q[0];
    assign max_o       = pair_high_q[0];
    assign min_index_o = pair_low_index_q[0];
    assign max_index_o = pair_high_index_q[0];
  end else begin : g_out_tree
    assign min_o       = g_level[Latency-1].low_q[0];
    assign max_o       = g_level[Latency-1].high_q[0];
    assign min_index_o = g_level[Latency-1].low_index_q[0];
    assign max_index_o = g_level[Latency-1].high_index_q[0];
  end

  `CZ_ASSERT_INIT(minmax_count, Count >= 2)

endmodule
