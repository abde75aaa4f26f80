// Encoder into decoder at a small size, decoded block against the original.
module cz_ddpcm_formal
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side      = 4,
    parameter int unsigned Width     = 16,
    parameter bit          FreeValid = 1'b1,  // encoder input may idle
    parameter bit          FreeReady = 1'b1,  // decoder output may stall
    parameter int unsigned OnlyState = 0      // nonzero: blocks that encode to this state only
) (
    input logic clk_i,

    input logic                            in_valid_i,
    input logic [Side*Side-1:0][Width-1:0] in_block_i,
    input logic                            out_ready_i
);

  localparam int unsigned Count = Side * Side;
  localparam int unsigned BlockWidth = Count * Width;

  // The original block and its state ride along as user bits. The bounds are
  // proved on the tree itself, because a tree compared through both pipelines
  // is far harder for the solver.
  typedef struct packed {
    logic [Count-1:0][Width-1:0] block;
    blk_state_e state;
  } carry_t;

  logic rst_ni;
  logic init_q = 1'b1;

  logic enc_valid_in;
  logic enc_ready;
  logic enc_valid;
  blk_state_e enc_state;
  logic [BlockWidth-1:0] enc_data;
  logic [Width-1:0] unused_enc_min, unused_enc_max;
  logic [Count-1:0][Width-1:0] enc_user;

  logic dec_ready;
  logic dec_out_ready;
  logic dec_valid;
  logic [Count-1:0][Width-1:0] dec_block;
  logic [Width-1:0] unused_dec_min, unused_dec_max;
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
      .in_valid_i (enc_valid_in),
      .in_ready_o (enc_ready),
      .in_block_i (in_block_i),
      .in_user_i  (in_block_i),
      .out_valid_o(enc_valid),
      .out_ready_i(dec_ready),
      .out_state_o(enc_state),
      .out_data_o (enc_data),
      .out_min_o  (unused_enc_min),
      .out_max_o  (unused_enc_max),
      .out_user_o (enc_user)
  );

  assign enc_valid_in = FreeValid ? in_valid_i : 1'b1;
  assign enc_carry = '{block: enc_user, state: enc_state};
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
      .out_min_o  (unused_dec_min),
      .out_max_o  (unused_dec_max),
      .out_user_o (dec_carry)
  );

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (enc_valid) assert (enc_state != BLK_CLEARED);
      if (dec_valid) assert (dec_block == dec_carry.block);
    end
  end

  // Case split by format, the three cases together cover every block
  always_comb begin
    if (OnlyState != 0 && enc_valid) assume (enc_state == blk_state_e'(OnlyState));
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
