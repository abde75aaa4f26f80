// Lowest set bit of a vector, found by a balanced tree of pairwise picks.
module cz_sb_pick #(
    parameter  int unsigned Width      = 256,
    localparam int unsigned IndexWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] bits_i,
    output logic                  any_o,
    output logic [IndexWidth-1:0] index_o
);
  `include "cz_assert.svh"

  // Level l holds Width >> l nodes, each the lowest set bit of 2^l inputs.
  for (genvar l = 0; l <= IndexWidth; l++) begin : g_level
    localparam int unsigned Nodes = Width >> l;
    logic [Nodes-1:0] any;
    logic [Nodes-1:0][IndexWidth-1:0] index;

    if (l == 0) begin : g_leaf
      assign any   = bits_i;
      assign index = '0;
    end else begin : g_node
      for (genvar n = 0; n < Nodes; n++) begin : g_pair
        assign any[n] = g_level[l-1].any[2*n] || g_level[l-1].any[2*n+1];
        assign index[n] = g_level[l-1].any[2*n] ? g_level[l-1].index[2*n]
                        : (g_level[l-1].index[2*n+1] | IndexWidth'(1 << (l - 1)));
      end
    end
  end

  assign any_o   = g_level[IndexWidth].any[0];
  assign index_o = g_level[IndexWidth].index[0];

  `CZ_ASSERT_INIT(pick_width_power_of_two, Width == (1 << IndexWidth))

endmodule
