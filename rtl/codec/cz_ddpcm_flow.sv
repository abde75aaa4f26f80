// Valid tracking, stall and output skid buffer of a codec pipeline.
module cz_ddpcm_flow #(
    parameter int unsigned Latency = 4,  // register stages from the input to last_i
    parameter int unsigned Width   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    output logic advance_o,   // every datapath stage loads

    input logic [Width-1:0] last_i,  // last datapath stage

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_o
);
  `include "cz_assert.svh"

  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);

  logic running_q;
  logic [Latency-1:0] valid_q;
  logic skid_ready;
  logic [SkidCountWidth-1:0] skid_count;

  // ===========================================================================
  // STALL
  // ===========================================================================
  // The whole pipeline moves while the skid buffer has a free entry. The
  // decision uses only the registered count, so out_ready_i never reaches
  // in_ready_o or the stage enables in the same cycle.
  assign advance_o  = skid_ready;
  assign in_ready_o = skid_ready && running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      valid_q   <= '0;
    end else begin
      running_q <= 1'b1;
      if (advance_o) valid_q <= {valid_q[Latency-2:0], in_valid_i && in_ready_o};
    end
  end

  // ===========================================================================
  // SKID BUFFER
  // ===========================================================================
  cz_fifo #(
      .Width(Width),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(valid_q[Latency-1]),
      .push_ready_o(skid_ready),
      .push_data_i (last_i),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  (out_o),
      .count_o     (skid_count)
  );

  // ===========================================================================
  // CHECKS
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int unsigned HeldWidth = $clog2(Latency + SkidDepth + 2);

  logic [HeldWidth-1:0] held_q;  // blocks taken and not yet delivered

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else
      held_q <= held_q + HeldWidth'(in_valid_i && in_ready_o) - HeldWidth'(out_valid_o && out_ready_i);
  end

  `CZ_ASSERT(flow_no_output_without_input, out_valid_o |-> held_q != '0)
  `CZ_ASSERT(flow_held_bound, held_q <= HeldWidth'(Latency + SkidDepth))
  `CZ_ASSERT(flow_held_count, held_q == HeldWidth'($countones(valid_q)) + HeldWidth'(skid_count))
  `CZ_ASSERT(flow_no_input_in_reset, !running_q |-> !in_ready_o)
  `CZ_ASSERT_HANDSHAKE(flow_out, out_valid_o, out_ready_i, out_o)
  `CZ_ASSERT_KNOWN(flow_out_valid_known, out_valid_o)
  `CZ_ASSERT_KNOWN(flow_in_ready_known, in_ready_o)
`endif
  `CZ_ASSERT_INIT(flow_latency, Latency >= 2)

endmodule
