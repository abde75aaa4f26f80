// Pipelined exact minimum and maximum of a set of ordered values, with their lowest indices.
module cz_ddpcm_minmax
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Count      = 64,
    parameter  int unsigned Width      = 32,
    localparam int unsigned IndexWidth = index_width(Count),
    localparam int unsigned Latency    = bounds_latency(Count)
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

  localparam int unsigned Radix = bounds_radix();

  typedef logic [Width-1:0] value_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Each node takes up to four inputs in index order and compares every pair
  // at once, so a level costs one compare and a one-hot select. A member wins
  // when it is below (above) every member on its left and not above (below)
  // any on its right, which leaves exactly one winner and keeps the lowest
  // index on ties.

  // ===========================================================================
  // LEVELS
  // ===========================================================================
  for (genvar l = 0; l < Latency; l++) begin : g_level
    localparam int unsigned InCount = bounds_count(Count, l);
    localparam int unsigned OutCount = bounds_count(Count, l + 1);

    value_t [ InCount-1:0] low_in;
    value_t [ InCount-1:0] high_in;
    index_t [ InCount-1:0] low_index_in;
    index_t [ InCount-1:0] high_index_in;
    value_t [OutCount-1:0] low_q;
    value_t [OutCount-1:0] high_q;
    index_t [OutCount-1:0] low_index_q;
    index_t [OutCount-1:0] high_index_q;

    if (l == 0) begin : g_first
      assign low_in  = value_i;
      assign high_in = value_i;
      for (genvar i = 0; i < InCount; i++) begin : g_index
        assign low_index_in[i]  = index_t'(i);
        assign high_index_in[i] = index_t'(i);
      end
    end else begin : g_next
      assign low_in        = g_level[l-1].low_q;
      assign high_in       = g_level[l-1].high_q;
      assign low_index_in  = g_level[l-1].low_index_q;
      assign high_index_in = g_level[l-1].high_index_q;
    end

    for (genvar n = 0; n < OutCount; n++) begin : g_node
      localparam int unsigned Base = Radix * n;
      localparam int unsigned Members = (InCount - Base < Radix) ? InCount - Base : Radix;

      // Pair flags [left][right], left < right
      logic [Members-1:0][Members-1:0] right_lower, right_higher;
      logic [Members-1:0] low_win, high_win;
      value_t low, high;
      index_t low_index, high_index;

      always_comb begin
        right_lower  = '0;
        right_higher = '0;
        for (int a = 0; a < Members; a++) begin
          for (int b = a + 1; b < Members; b++) begin
            right_lower[a][b] = low_in[Base+b] < low_in[Base+a];
            // Level 0 feeds both trees the same values, so one compare and
            // an equality serve both
            if (l == 0) begin
              right_higher[a][b] = !right_lower[a][b] && (high_in[Base+b] != high_in[Base+a]);
            end else begin
              right_higher[a][b] = high_in[Base+b] > high_in[Base+a];
            end
          end
        end
      end

      always_comb begin
        for (int i = 0; i < Members; i++) begin
          low_win[i]  = 1'b1;
          high_win[i] = 1'b1;
          for (int j = 0; j < Members; j++) begin
            if (j < i) begin
              low_win[i] &= right_lower[j][i];
              high_win[i] &= right_higher[j][i];
            end else if (j > i) begin
              low_win[i] &= !right_lower[i][j];
              high_win[i] &= !right_higher[i][j];
            end
          end
        end
      end

      always_comb begin
        low        = '0;
        high       = '0;
        low_index  = '0;
        high_index = '0;
        for (int i = 0; i < Members; i++) begin
          low |= {Width{low_win[i]}} & low_in[Base+i];
          high |= {Width{high_win[i]}} & high_in[Base+i];
          low_index |= {IndexWidth{low_win[i]}} & low_index_in[Base+i];
          high_index |= {IndexWidth{high_win[i]}} & high_index_in[Base+i];
        end
      end

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          low_q[n]        <= low;
          high_q[n]       <= high;
          low_index_q[n]  <= low_index;
          high_index_q[n] <= high_index;
        end
      end
    end
  end

  // ===========================================================================
  // OUTPUT
  // ===========================================================================
  assign min_o       = g_level[Latency-1].low_q[0];
  assign max_o       = g_level[Latency-1].high_q[0];
  assign min_index_o = g_level[Latency-1].low_index_q[0];
  assign max_index_o = g_level[Latency-1].high_index_q[0];

  `CZ_ASSERT_INIT(minmax_count, Count >= 2)

endmodule
