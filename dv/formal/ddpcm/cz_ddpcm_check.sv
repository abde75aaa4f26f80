// Simulation checker: every encoded block decodes to the block that went in, with the same bounds.
module cz_ddpcm_check
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter  int unsigned Side       = 8,
    parameter  int unsigned Width      = 32,
    localparam int unsigned Count      = Side * Side,
    localparam int unsigned BlockWidth = block_bits(Side, Width)
) (
    input logic clk_i,
    input logic rst_ni,

    // Encoder input
    input logic                        in_valid_i,
    input logic                        in_ready_i,
    input logic [Count-1:0][Width-1:0] in_block_i,

    // Encoder output
    input logic                        out_valid_i,
    input logic                        out_ready_i,
    input blk_state_e                  out_state_i,
    input logic       [BlockWidth-1:0] out_data_i,
    input logic       [     Width-1:0] out_min_i,
    input logic       [     Width-1:0] out_max_i
);
  `include "cz_assert.svh"
  `include "dv/formal/ddpcm/cz_ddpcm_spec.svh"

  typedef logic [Count-1:0][Width-1:0] block_t;

  typedef struct packed {
    block_t block;
    logic [Width-1:0] min;
    logic [Width-1:0] max;
    blk_state_e state;
    logic [BlockWidth-1:0] image;
  } carry_t;

`ifndef SYNTHESIS
  block_t taken[$];
  block_t original;
  carry_t carry, back;
  logic   sent;
  logic   unused_ready;
  logic   dec_valid;
  block_t dec_block;
  logic [Width-1:0] dec_min, dec_max;
  logic bounds_exact;
  spec_code_t expected;

  // ===========================================================================
  // BLOCKS IN FLIGHT
  // ===========================================================================
  assign sent = out_valid_i && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken.delete();
    end else begin
      if (in_valid_i && in_ready_i) taken.push_back(in_block_i);
      if (sent) begin
        if (taken.size() == 0) $error("%m: encoded block without an input block");
        else void'(taken.pop_front());
      end
    end
  end

  always_comb original = (taken.size() != 0) ? taken[0] : '0;
  assign carry = '{
          block: original,
          min: out_min_i,
          max: out_max_i,
          state: out_state_i,
          image: out_data_i
      };

  // State and image the format rules give for the original block
  always_comb expected = spec_encode(original);

  // ===========================================================================
  // DECODER
  // ===========================================================================
  // Never stalls, because its output is always taken
  cz_ddpcm_dec #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth($bits(carry_t))
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sent),
      .in_ready_o (unused_ready),
      .in_state_i (out_state_i),
      .in_data_i  (out_data_i),
      .in_user_i  (carry),
      .out_valid_o(dec_valid),
      .out_ready_i(1'b1),
      .out_block_o(dec_block),
      .out_min_o  (dec_min),
      .out_max_o  (dec_max),
      .out_user_o (back)
  );

  // Both bounds bracket the block and are attained
  always_comb begin
    logic min_seen, max_seen;
    min_seen = 1'b0;
    max_seen = 1'b0;
    bounds_exact = (back.min == dec_min) && (back.max == dec_max);
    for (int i = 0; i < Count; i++) begin
      bounds_exact &= (back.block[i] >= back.min) && (back.block[i] <= back.max);
      min_seen |= back.block[i] == back.min;
      max_seen |= back.block[i] == back.max;
    end
    bounds_exact &= min_seen && max_seen;
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  `CZ_ASSERT(check_decoder_keeps_up, sent |-> unused_ready)
  `CZ_ASSERT(check_decode_identity, dec_valid |-> dec_block == back.block)
  `CZ_ASSERT(check_bounds_exact, dec_valid |-> bounds_exact)
  `CZ_ASSERT(check_never_cleared, out_valid_i |-> out_state_i != BLK_CLEARED)
  `CZ_ASSERT(check_encoding_specified,
             sent |-> out_state_i == expected.state && out_data_i == expected.image)
  `CZ_ASSERT(check_decoding_specified, dec_valid |-> dec_block == spec_decode(
                                       back.state, back.image))
`endif

endmodule
