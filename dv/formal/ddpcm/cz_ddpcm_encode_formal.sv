// One block through the encoder, its state and image against the format rules.
module cz_ddpcm_encode_formal
  import cz_pkg::*;
  import cz_ddpcm_pkg::*;
#(
    parameter int unsigned Side      = 4,
    parameter int unsigned Width     = 36,
    parameter int unsigned Bound     = 12,   // cycles from take to the encoded block
    parameter int unsigned OnlyState = 0,    // nonzero: blocks of this state only
    parameter bit          PinReady  = 1'b0
) (
    input logic clk_i,

    input logic [Side*Side-1:0][Width-1:0] block_i,      // the block under test
    input logic [Side*Side-1:0][Width-1:0] idle_block_i  // samples while no block is offered
);
  `include "cz_ddpcm_spec.svh"

  localparam int unsigned Parts = Side * Side + 4;  // fields checked one per cycle
  localparam int unsigned AgeWidth = $clog2(Bound + Parts + 3);

  logic rst_ni;
  logic init_q = 1'b1;

  logic in_valid, in_ready, take;
  spec_block_t in_block, block_q;
  logic taken_q, encoded_q;
  logic [AgeWidth-1:0] age_q;

  logic out_valid;
  blk_state_e out_state;
  spec_image_t out_data;
  spec_value_t unused_min, unused_max;
  logic unused_user;
  spec_code_t expected;

  // ===========================================================================
  // RESET AND STIMULUS
  // ===========================================================================
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // One block, offered from the first cycle after reset until it is taken
  assign in_valid = rst_ni && !taken_q;
  assign take = in_valid && in_ready;
  assign in_block = in_valid ? block_i : idle_block_i;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      taken_q   <= 1'b0;
      encoded_q <= 1'b0;
      age_q     <= '0;
    end else begin
      if (take) taken_q <= 1'b1;
      if (out_valid) encoded_q <= 1'b1;
      if (taken_q && age_q <= AgeWidth'(Bound + Parts + 1)) age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) block_q <= block_i;
  end

  // Case split by format
  always_comb begin
    if (OnlyState != 0 && take) assume (spec_encode(block_i).state == blk_state_e'(OnlyState));
  end

  // The encoder is ready from the second cycle after reset, because its
  // output is always taken
  logic running_q;

  always_ff @(posedge clk_i) running_q <= rst_ni;

  always_comb begin
    if (PinReady) assume (in_ready == running_q);
  end

  // ===========================================================================
  // ENCODER
  // ===========================================================================
  cz_ddpcm_enc #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(1)
  ) u_enc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_block_i (in_block),
      .in_user_i  (1'b0),
      .out_valid_o(out_valid),
      .out_ready_i(1'b1),
      .out_state_o(out_state),
      .out_data_o (out_data),
      .out_min_o  (unused_min),
      .out_max_o  (unused_max),
      .out_user_o (unused_user)
  );

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  assign expected = spec_encode(block_q);

  // The encoded block is held and checked one field per cycle, so every
  // check is small and the fields already proved are facts for the next.
  // The parts cover every image bit of every state.
  localparam int unsigned QuarterEnd = 3 * Width + SpecCount * SpecQuarterWidth;
  localparam int unsigned HalfEnd = SpecHalfBase + SpecCount * SpecHalfWidth;

  blk_state_e held_state_q;
  spec_image_t held_image_q;
  logic [$clog2(Parts+1)-1:0] part_q;
  logic part_ok;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      part_q <= '0;
    end else begin
      if (out_valid) begin
        held_state_q <= out_state;
        held_image_q <= out_data;
      end
      if (encoded_q && part_q < Parts) part_q <= part_q + 1'b1;
    end
  end

  always_comb begin
    part_ok = 1'b1;
    if (part_q == 0) begin
      part_ok = held_state_q == expected.state;
    end else if (part_q == 1) begin
      part_ok = held_image_q[3*Width-1:0] == expected.image[3*Width-1:0];
    end else if (part_q == 2) begin
      if (expected.state == BLK_HALF) begin
        part_ok = held_image_q[6*Width-1:3*Width] == expected.image[6*Width-1:3*Width];
      end else begin
        part_ok = held_image_q[6*Width-1:QuarterEnd] == expected.image[6*Width-1:QuarterEnd];
      end
    end else if (part_q < SpecCount + 3) begin
      for (int p = 0; p < SpecCount; p++) begin
        if (part_q == p + 3) begin
          part_ok = held_image_q[3*Width+p*SpecQuarterWidth+:SpecQuarterWidth] ==
              expected.image[3*Width+p*SpecQuarterWidth+:SpecQuarterWidth] &&
              held_image_q[SpecMaskBase+p] == expected.image[SpecMaskBase+p] &&
              held_image_q[SpecHalfBase+p*SpecHalfWidth+:SpecHalfWidth] ==
              expected.image[SpecHalfBase+p*SpecHalfWidth+:SpecHalfWidth];
        end
      end
    end else begin
      part_ok = held_image_q[SpecBlockWidth-1:HalfEnd] == expected.image[SpecBlockWidth-1:HalfEnd];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (out_valid) assert (taken_q && !encoded_q);
      if (encoded_q && part_q < Parts) assert (part_ok);
      assert (age_q <= AgeWidth'(Bound) || encoded_q);
      assert (age_q <= AgeWidth'(Bound + Parts + 1) || part_q == Parts);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) cover (out_valid);
  end

endmodule
