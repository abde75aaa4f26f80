// Decoder at one size against the codec reference model.
module tb_cz_ddpcm_dec_bench #(
    parameter int unsigned Side   = 8,
    parameter int unsigned Width  = 32,
    parameter int unsigned Blocks = 2000,
    parameter int unsigned Seed   = 1
) (
    input logic clk,
    output logic done,
    output int unsigned failures,
    output longint unsigned checked
);
  import cz_pkg::*;
  import cz_model_pkg::*;
  import cz_ddpcm_tb_pkg::*;

  localparam string Unit = "dec";
  localparam int unsigned Samples = Side * Side;
  localparam int unsigned ImageBits = Samples * Width;
  localparam int unsigned UserWidth = 12;
  localparam int unsigned HeldBits = ImageBits + 2 * Width + UserWidth;
  localparam int unsigned QuarterSlots[3] = '{0, 1, Side};

  typedef logic [Samples-1:0][Width-1:0] block_t;
  typedef logic [HeldBits-1:0] held_t;

  typedef struct {
    block_t block;
    logic [Width-1:0] minimum;
    logic [Width-1:0] maximum;
    logic [UserWidth-1:0] user;
    logic [1:0] state;
  } expect_t;

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [1:0] in_state;
  logic [ImageBits-1:0] in_data;
  logic [UserWidth-1:0] in_user;
  logic out_valid;
  logic out_ready;
  block_t out_block;
  logic [Width-1:0] out_min;
  logic [Width-1:0] out_max;
  logic [UserWidth-1:0] out_user;

  cz_ddpcm_dec #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(UserWidth)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_state_i (in_state),
      .in_data_i  (in_data),
      .in_user_i  (in_user),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_block_o(out_block),
      .out_min_o  (out_min),
      .out_max_o  (out_max),
      .out_user_o (out_user)
  );

  expect_t expected[$];
  expect_t pending;
  int unsigned source_count[3];

  `include "tb_cz_ddpcm_bench_flow.svh"

  function automatic void clear_inputs();
    in_state = 2'd3;
    in_data  = '0;
  endfunction

  // Output fields that must hold while stalled
  function automatic held_t held_output();
    return {out_block, out_min, out_max, out_user};
  endfunction

  // Bits that no field of the state uses
  function automatic logic [ImageBits-1:0] unused_bits(blk_state_e state);
    logic [ImageBits-1:0] unused;
    unused = '0;
    case (state)
      BLK_QUARTER: begin
        for (int unsigned b = 3 * Width + Samples * codec.quarter_bits; b < ImageBits; b++)
        unused[b] = 1'b1;
        foreach (QuarterSlots[i])
        for (int unsigned b = 0; b < codec.quarter_bits; b++)
        unused[3*Width+QuarterSlots[i]*codec.quarter_bits+b] = 1'b1;
      end
      BLK_HALF:
      for (int unsigned b = 6 * Width + Samples + Samples * codec.half_bits; b < ImageBits; b++)
      unused[b] = 1'b1;
      default: ;
    endcase
    return unused;
  endfunction

  function automatic logic [ImageBits-1:0] random_image();
    logic [ImageBits-1:0] image;
    for (int unsigned b = 0; b < ImageBits; b += 32) image[b+:32] = $urandom;
    return image;
  endfunction

  // Images of encoded blocks and random images of every state, with junk in unused bits
  function automatic void load_block();
    kind_e kind;
    blk_state_e state;
    image_t image;
    value_t minimum;
    value_t maximum;
    value_t block[];
    value_t decoded[];
    logic [ImageBits-1:0] clean;
    int unsigned source;
    source = $urandom_range(0, 3);
    if (source == 3) source = 0;
    source_count[source]++;
    if (source == 0) begin
      kind = kind_e'($urandom_range(0, KindCount - 1));
      kind_count[kind]++;
      stimulus.make(kind, block);
      codec.encode(block, state, image, minimum, maximum);
      clean = image[ImageBits-1:0];
    end else begin
      state = (source == 1) ? blk_state_e'($urandom_range(1, 2)) : BLK_RAW;
      clean = random_image() & ~unused_bits(state);
    end
    image = '0;
    image[ImageBits-1:0] = clean;
    codec.decode(state, image, decoded);
    if (source == 0)
      foreach (block[p])
      if (decoded[p] != block[p])
        fail($sformatf("model decode of encode differs at sample %0d", p));
    in_state = state;
    in_data  = clean;
    if ($urandom_range(0, 3) != 0) in_data |= random_image() & unused_bits(state);
    in_user = UserWidth'(next_user);
    next_user++;
    pending.state = state;
    pending.user = in_user;
    pending.minimum = decoded[0][Width-1:0];
    pending.maximum = decoded[0][Width-1:0];
    for (int unsigned p = 0; p < Samples; p++) begin
      pending.block[p] = decoded[p][Width-1:0];
      if (decoded[p][Width-1:0] < pending.minimum) pending.minimum = decoded[p][Width-1:0];
      if (decoded[p][Width-1:0] > pending.maximum) pending.maximum = decoded[p][Width-1:0];
    end
  endfunction

  function automatic void take_input();
    expected.push_back(pending);
  endfunction

  function automatic void check_output();
    expect_t item;
    if (expected.size() == 0) begin
      fail($sformatf("output with user %0h and no block in flight", out_user));
      return;
    end
    item = expected.pop_front();
    checked++;
    state_count[item.state]++;
    if (out_user != item.user)
      fail($sformatf("user %0h, expected %0h (order or loss)", out_user, item.user));
    for (int unsigned p = 0; p < Samples; p++)
    if (out_block[p] != item.block[p]) begin
      fail($sformatf(
           "user %0h state %0d: sample %0d is %0h, expected %0h",
           item.user,
           item.state,
           p,
           out_block[p],
           item.block[p]
           ));
      break;
    end
    if (out_min != item.minimum || out_max != item.maximum)
      fail($sformatf(
           "user %0h: min/max %0h/%0h, expected %0h/%0h",
           item.user,
           out_min,
           out_max,
           item.minimum,
           item.maximum
           ));
  endfunction

  initial begin
    start_bench();
    run_traffic();

    $display("dec %0dx%0d: %0d blocks checked, QUARTER %0d, HALF %0d, RAW %0d", Side, Width,
             checked, state_count[1], state_count[2], state_count[3]);
    $display("dec %0dx%0d: %0d encoded, %0d random compressed, %0d random RAW images", Side, Width,
             source_count[0], source_count[1], source_count[2]);
    foreach (kind_count[k])
    $display("dec %0dx%0d: stimulus %s %0d", Side, Width, kind_e'(k), kind_count[k]);
    for (int s = 1; s < 4; s++)
    if (state_count[s] == 0) fail($sformatf("no block came out in state %0d", s));
    done = 1;
  end

endmodule
