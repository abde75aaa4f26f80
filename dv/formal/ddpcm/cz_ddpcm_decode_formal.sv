// One image through the decoder, its samples against the decode formulas of its state.
module cz_ddpcm_decode_formal
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side      = 4,
    parameter int unsigned Width     = 36,
    parameter int unsigned Bound     = 14,   // cycles from take to the decoded block
    parameter int unsigned OnlyState = 0,    // nonzero: images of this state only
    parameter bit          PinReady  = 1'b0
) (
    input logic clk_i,

    input blk_state_e                       state_i,       // the image under test
    input logic       [Side*Side*Width-1:0] image_i,
    input blk_state_e                       idle_state_i,  // input while no image is offered
    input logic       [Side*Side*Width-1:0] idle_image_i
);
  `include "cz_ddpcm_spec.svh"

  localparam int unsigned Parts = Side * Side;  // samples checked one per cycle
  localparam int unsigned AgeWidth = $clog2(Bound + Parts + 3);

  logic rst_ni;
  logic init_q = 1'b1;

  logic in_valid, in_ready, take;
  blk_state_e in_state, state_q;
  spec_image_t in_image, image_q;
  logic taken_q, decoded_q;
  logic [AgeWidth-1:0] age_q;

  logic out_valid;
  spec_block_t out_block;
  spec_value_t unused_min, unused_max;
  logic unused_user;

  // ===========================================================================
  // RESET AND STIMULUS
  // ===========================================================================
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // One image, offered from the first cycle after reset until it is taken
  assign in_valid = rst_ni && !taken_q;
  assign take = in_valid && in_ready;
  assign in_state = in_valid ? state_i : idle_state_i;
  assign in_image = in_valid ? image_i : idle_image_i;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      taken_q   <= 1'b0;
      decoded_q <= 1'b0;
      age_q     <= '0;
    end else begin
      if (take) taken_q <= 1'b1;
      if (out_valid) decoded_q <= 1'b1;
      if (taken_q && age_q <= AgeWidth'(Bound + Parts + 1)) age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      state_q <= state_i;
      image_q <= image_i;
    end
  end

  // The decoder is never given CLEARED
  always_comb begin
    assume (state_i != BLK_CLEARED);
    assume (idle_state_i != BLK_CLEARED);
    if (OnlyState != 0) assume (state_i == blk_state_e'(OnlyState));
  end

  // The decoder is ready from the second cycle after reset, because its
  // output is always taken
  logic running_q;

  always_ff @(posedge clk_i) running_q <= rst_ni;

  always_comb begin
    if (PinReady) assume (in_ready == running_q);
  end

  // ===========================================================================
  // DECODER
  // ===========================================================================
  cz_ddpcm_dec #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(1)
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_state_i (in_state),
      .in_data_i  (in_image),
      .in_user_i  (1'b0),
      .out_valid_o(out_valid),
      .out_ready_i(1'b1),
      .out_block_o(out_block),
      .out_min_o  (unused_min),
      .out_max_o  (unused_max),
      .out_user_o (unused_user)
  );

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  // The decoded block is held and checked one sample per cycle, so every
  // check is small and the samples already proved are facts for the next.
  spec_block_t held_block_q, expected;
  logic [$clog2(Parts+1)-1:0] part_q;
  logic part_ok;

  assign expected = spec_decode(state_q, image_q);

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      part_q <= '0;
    end else begin
      if (out_valid) held_block_q <= out_block;
      if (decoded_q && part_q < Parts) part_q <= part_q + 1'b1;
    end
  end

  always_comb begin
    part_ok = 1'b0;
    for (int p = 0; p < SpecCount; p++) begin
      if (part_q == p) part_ok = held_block_q[p] == expected[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (out_valid) assert (taken_q && !decoded_q);
      if (decoded_q && part_q < Parts) assert (part_ok);
      assert (age_q <= AgeWidth'(Bound) || decoded_q);
      assert (age_q <= AgeWidth'(Bound + Parts + 1) || part_q == Parts);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) cover (out_valid);
  end

endmodule
