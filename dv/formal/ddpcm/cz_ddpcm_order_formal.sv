// Encoder into decoder at a small size, blocks leave in order, none lost or duplicated, none late.
module cz_ddpcm_order_formal
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side  = 4,
    parameter int unsigned Width = 16
) (
    input logic clk_i,

    input logic                            in_valid_i,
    input logic [Side*Side-1:0][Width-1:0] in_block_i,
    input logic                            out_ready_i
);

  localparam int unsigned Count = Side * Side;
  localparam int unsigned BlockWidth = Count * Width;
  localparam int unsigned TagWidth = 6;  // more than the blocks both pipelines hold
  localparam int unsigned WaitBound = 32;  // cycles from take to output without a stall

  typedef logic [TagWidth-1:0] tag_t;

  logic rst_ni;
  logic init_q = 1'b1;

  logic enc_ready, enc_valid;
  blk_state_e enc_state;  // checked by the decode proof
  logic [BlockWidth-1:0] enc_data;
  logic [Width-1:0] enc_min, enc_max;
  tag_t enc_tag;

  logic dec_ready, dec_valid;
  logic [Count-1:0][Width-1:0] unused_block;
  logic [Width-1:0] unused_min, unused_max;
  tag_t dec_tag;

  tag_t taken_q, delivered_q;
  logic [5:0] wait_q;
  logic taken, delivered;

  // ===========================================================================
  // RESET
  // ===========================================================================
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ===========================================================================
  // ENCODER AND DECODER
  // ===========================================================================
  // Every block carries its sequence number
  cz_ddpcm_enc #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(TagWidth)
  ) u_enc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (enc_ready),
      .in_block_i (in_block_i),
      .in_user_i  (taken_q),
      .out_valid_o(enc_valid),
      .out_ready_i(dec_ready),
      .out_state_o(enc_state),
      .out_data_o (enc_data),
      .out_min_o  (enc_min),
      .out_max_o  (enc_max),
      .out_user_o (enc_tag)
  );

  cz_ddpcm_dec #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(TagWidth)
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enc_valid),
      .in_ready_o (dec_ready),
      .in_state_i (enc_state),
      .in_data_i  (enc_data),
      .in_user_i  (enc_tag),
      .out_valid_o(dec_valid),
      .out_ready_i(out_ready_i),
      .out_block_o(unused_block),
      .out_min_o  (unused_min),
      .out_max_o  (unused_max),
      .out_user_o (dec_tag)
  );

  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  assign taken = in_valid_i && enc_ready;
  assign delivered = dec_valid && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
      delivered_q <= '0;
      wait_q <= '0;
    end else begin
      if (taken) taken_q <= taken_q + 1'b1;
      if (delivered) delivered_q <= delivered_q + 1'b1;
      // Cycles a block has waited while the output was always ready
      if (taken_q == delivered_q || delivered || !out_ready_i) wait_q <= '0;
      else wait_q <= wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (dec_valid) assert (taken_q != delivered_q);
      if (dec_valid) assert (dec_tag == delivered_q);
      assert (wait_q < WaitBound);
    end
  end

endmodule
