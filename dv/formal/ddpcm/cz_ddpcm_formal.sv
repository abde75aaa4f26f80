// Encoder into decoder at a small size, decoded block against the original.
module cz_ddpcm_formal
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side      = 4,
    parameter int unsigned Width     = 8,
    parameter bit          FreeReady = 1'b1  // decoder output may stall
) (
    input logic clk_i,

    input logic                            in_valid_i,
    input logic [Side*Side-1:0][Width-1:0] in_block_i,
    input logic                            out_ready_i
);

  localparam int unsigned Count = Side * Side;
  localparam int unsigned BlockWidth = Count * Width;

  // Original block and the encoder's bounds ride along as user bits
  typedef struct packed {
    logic [Count-1:0][Width-1:0] block;
    logic [Width-1:0] min;
    logic [Width-1:0] max;
    blk_state_e state;
  } carry_t;

  logic rst_ni;
  logic init_q = 1'b1;

  logic enc_ready;
  logic enc_valid;
  blk_state_e enc_state;
  logic [BlockWidth-1:0] enc_data;
  logic [Width-1:0] enc_min, enc_max;
  logic [Count-1:0][Width-1:0] enc_user;

  logic dec_ready;
  logic dec_out_ready;
  logic dec_valid;
  logic [Count-1:0][Width-1:0] dec_block;
  logic [Width-1:0] dec_min, dec_max;
  carry_t enc_carry, dec_carry;

  // ===========================================================================
  // RESET
  // ===========================================================================
  // Reset is held for the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ===========================================================================
  // ENCODER AND DECODER
  // ===========================================================================
  cz_ddpcm_enc #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(BlockWidth)
  ) u_enc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (enc_ready),
      .in_block_i (in_block_i),
      .in_user_i  (in_block_i),
      .out_valid_o(enc_valid),
      .out_ready_i(dec_ready),
      .out_state_o(enc_state),
      .out_data_o (enc_data),
      .out_min_o  (enc_min),
      .out_max_o  (enc_max),
      .out_user_o (enc_user)
  );

  assign enc_carry = '{block: enc_user, min: enc_min, max: enc_max, state: enc_state};
  assign dec_out_ready = FreeReady ? out_ready_i : 1'b1;

  cz_ddpcm_dec #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth($bits(carry_t))
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enc_valid),
      .in_ready_o (dec_ready),
      .in_state_i (enc_state),
      .in_data_i  (enc_data),
      .in_user_i  (enc_carry),
      .out_valid_o(dec_valid),
      .out_ready_i(dec_out_ready),
      .out_block_o(dec_block),
      .out_min_o  (dec_min),
      .out_max_o  (dec_max),
      .out_user_o (dec_carry)
  );

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  logic min_attained, max_attained, bounds_bracket;

  always_comb begin
    min_attained   = 1'b0;
    max_attained   = 1'b0;
    bounds_bracket = 1'b1;
    for (int i = 0; i < Count; i++) begin
      min_attained |= dec_carry.block[i] == dec_carry.min;
      max_attained |= dec_carry.block[i] == dec_carry.max;
      bounds_bracket &= (dec_carry.block[i] >= dec_carry.min) &&
          (dec_carry.block[i] <= dec_carry.max);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (enc_valid) assert (enc_state != BLK_CLEARED);
      if (dec_valid) assert (dec_block == dec_carry.block);
      if (dec_valid) assert (dec_min == dec_carry.min);
      if (dec_valid) assert (dec_max == dec_carry.max);
      if (dec_valid) assert (min_attained);
      if (dec_valid) assert (max_attained);
      if (dec_valid) assert (bounds_bracket);
    end
  end

  // Every format reaches the decoder output
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (dec_valid && dec_carry.state == BLK_QUARTER);
      cover (dec_valid && dec_carry.state == BLK_HALF);
      cover (dec_valid && dec_carry.state == BLK_RAW);
    end
  end

endmodule
