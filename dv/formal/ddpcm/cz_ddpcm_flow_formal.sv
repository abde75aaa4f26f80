// Pipeline flow control with a numbered payload: order, nothing lost or duplicated, bounded wait.
module cz_ddpcm_flow_formal #(
    parameter int unsigned Latency = 3
) (
    input logic clk_i,
    input logic in_valid_i,
    input logic out_ready_i
);

  localparam int unsigned TagWidth = $clog2(Latency + 3) + 1;  // more than the pipeline holds
  localparam int unsigned WaitBound = Latency + 3;  // cycles between outputs while ready

  typedef logic [TagWidth-1:0] tag_t;

  logic rst_ni;
  logic init_q = 1'b1;
  logic in_ready, advance, out_valid;
  tag_t last, out_tag;
  tag_t taken_q, delivered_q;
  logic [4:0] wait_q;
  logic taken, delivered;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ===========================================================================
  // PIPELINE
  // ===========================================================================
  // Payload moves on the enable exactly as the codec datapaths do
  cz_ddpcm_delay #(
      .Width(TagWidth),
      .Depth(Latency)
  ) u_payload (
      .clk_i   (clk_i),
      .enable_i(advance),
      .data_i  (taken_q),
      .data_o  (last)
  );

  cz_ddpcm_flow #(
      .Latency(Latency),
      .Width  (TagWidth)
  ) u_flow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .advance_o  (advance),
      .last_i     (last),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_tag)
  );

  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  assign taken = in_valid_i && in_ready;
  assign delivered = out_valid && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
      delivered_q <= '0;
      wait_q <= '0;
    end else begin
      if (taken) taken_q <= taken_q + 1'b1;
      if (delivered) delivered_q <= delivered_q + 1'b1;
      if (taken_q == delivered_q || delivered || !out_ready_i) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  tag_t held;
  assign held = taken_q - delivered_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (out_valid) assert (held != '0);
      if (out_valid) assert (out_tag == delivered_q);
      assert (held <= tag_t'(Latency + 2));
      assert (wait_q < WaitBound);
    end else begin
      assert (!in_ready);
    end
  end

endmodule
