// Minimum and maximum trees against the values they were given.
module cz_ddpcm_minmax_formal
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Count = 16,
    parameter int unsigned Width = 16
) (
    input logic                        clk_i,
    input logic [Count-1:0][Width-1:0] value_i
);

  localparam int unsigned Latency = bounds_latency(Count);
  localparam int unsigned IndexWidth = index_width(Count);

  logic [Latency-1:0][Count-1:0][Width-1:0] shadow_q;
  logic [Latency:0] filled_q = '0;
  logic [Count-1:0][Width-1:0] value;
  logic [Width-1:0] min, max;
  logic [IndexWidth-1:0] min_index, max_index;

  // Stalls move every stage together, so the trees are checked moving
  cz_ddpcm_minmax #(
      .Count(Count),
      .Width(Width)
  ) u_minmax (
      .clk_i      (clk_i),
      .enable_i   (1'b1),
      .value_i    (value_i),
      .min_o      (min),
      .max_o      (max),
      .min_index_o(min_index),
      .max_index_o(max_index)
  );

  always_ff @(posedge clk_i) begin
    shadow_q[0] <= value_i;
    for (int s = 1; s < Latency; s++) shadow_q[s] <= shadow_q[s-1];
    filled_q <= {filled_q[Latency-1:0], 1'b1};
  end

  assign value = shadow_q[Latency-1];

  // Bounds bracket the values, are attained at their index, and no lower
  // index holds the same value
  logic bracket, first_min, first_max;

  always_comb begin
    bracket   = 1'b1;
    first_min = 1'b1;
    first_max = 1'b1;
    for (int i = 0; i < Count; i++) begin
      bracket &= (value[i] >= min) && (value[i] <= max);
      if (IndexWidth'(i) < min_index) first_min &= value[i] != min;
      if (IndexWidth'(i) < max_index) first_max &= value[i] != max;
    end
  end

  always_ff @(posedge clk_i) begin
    if (filled_q[Latency-1]) begin
      assert (bracket);
      assert (value[min_index] == min);
      assert (value[max_index] == max);
      assert (first_min);
      assert (first_max);
    end
  end

endmodule
