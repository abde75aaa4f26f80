// Encoder at one size against the codec reference model.
module tb_cz_ddpcm_enc_bench #(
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

  localparam string Unit = "enc";
  localparam int unsigned Samples = Side * Side;
  localparam int unsigned ImageBits = Samples * Width;
  localparam int unsigned UserWidth = 12;
  localparam int unsigned HeldBits = 2 + ImageBits + UserWidth;

  typedef logic [Samples-1:0][Width-1:0] block_t;
  typedef logic [HeldBits-1:0] held_t;

  typedef struct {
    logic [1:0] state;
    logic [ImageBits-1:0] image;
    logic [Width-1:0] minimum;
    logic [Width-1:0] maximum;
    logic [UserWidth-1:0] user;
    value_t block[];
  } expect_t;

  logic rst_n;
  logic in_valid;
  logic in_ready;
  block_t in_block;
  logic [UserWidth-1:0] in_user;
  logic out_valid;
  logic out_ready;
  logic [1:0] out_state;
  logic [ImageBits-1:0] out_data;
  logic [Width-1:0] out_min;
  logic [Width-1:0] out_max;
  logic [UserWidth-1:0] out_user;

  cz_ddpcm_enc #(
      .Side     (Side),
      .Width    (Width),
      .UserWidth(UserWidth)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_block_i (in_block),
      .in_user_i  (in_user),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_state_o(out_state),
      .out_data_o (out_data),
      .out_min_o  (out_min),
      .out_max_o  (out_max),
      .out_user_o (out_user)
  );

  expect_t expected[$];
  value_t pending[];
  int unsigned pair_count[6];

  `include "tb_cz_ddpcm_bench_flow.svh"

  function automatic void clear_inputs();
    in_block = '0;
  endfunction

  // Output fields that must hold while stalled
  function automatic held_t held_output();
    return {out_state, out_data, out_user};
  endfunction

  function automatic void load_block();
    kind_e kind;
    kind = kind_e'($urandom_range(0, KindCount - 1));
    kind_count[kind]++;
    stimulus.make(kind, pending);
    for (int unsigned p = 0; p < Samples; p++) in_block[p] = pending[p][Width-1:0];
    in_user = UserWidth'(next_user);
    next_user++;
  endfunction

  function automatic void take_input();
    expect_t item;
    blk_state_e state;
    image_t image;
    value_t minimum;
    value_t maximum;
    codec.encode(pending, state, image, minimum, maximum);
    if (state == BLK_HALF) pair_count[codec.last_pair]++;
    item.state = state;
    item.image = image[ImageBits-1:0];
    item.minimum = minimum[Width-1:0];
    item.maximum = maximum[Width-1:0];
    item.user = in_user;
    item.block = pending;
    expected.push_back(item);
  endfunction

  function automatic void check_output();
    expect_t item;
    image_t  image;
    value_t  decoded[];
    if (expected.size() == 0) begin
      fail($sformatf("output with user %0h and no block in flight", out_user));
      return;
    end
    item = expected.pop_front();
    checked++;
    if (out_user != item.user)
      fail($sformatf("user %0h, expected %0h (order or loss)", out_user, item.user));
    if (out_state != item.state)
      fail($sformatf("user %0h: state %0d, expected %0d", item.user, out_state, item.state));
    else if (out_data != item.image)
      fail($sformatf(
           "user %0h state %0d: image %0h, expected %0h", item.user, out_state, out_data, item.image
           ));
    if (out_min != item.minimum || out_max != item.maximum)
      fail($sformatf(
           "user %0h: min/max %0h/%0h, expected %0h/%0h",
           item.user,
           out_min,
           out_max,
           item.minimum,
           item.maximum
           ));
    if (out_state inside {2'd1, 2'd2, 2'd3}) begin
      image = '0;
      image[ImageBits-1:0] = out_data;
      codec.decode(blk_state_e'(out_state), image, decoded);
      foreach (decoded[p])
      if (decoded[p] != item.block[p]) begin
        fail($sformatf(
             "user %0h: output decodes to %0h at sample %0d, block holds %0h",
             item.user,
             decoded[p],
             p,
             item.block[p]
             ));
        break;
      end
    end else fail($sformatf("user %0h: state %0d is not a codec format", item.user, out_state));
    state_count[out_state]++;
  endfunction

  initial begin
    start_bench();
    run_traffic();

    $display("enc %0dx%0d: %0d blocks checked, QUARTER %0d, HALF %0d, RAW %0d", Side, Width,
             checked, state_count[1], state_count[2], state_count[3]);
    foreach (kind_count[k])
    $display("enc %0dx%0d: stimulus %s %0d", Side, Width, kind_e'(k), kind_count[k]);
    $display("enc %0dx%0d: HALF corner pairs %0d %0d %0d %0d %0d %0d", Side, Width, pair_count[0],
             pair_count[1], pair_count[2], pair_count[3], pair_count[4], pair_count[5]);
    for (int s = 1; s < 4; s++)
    if (state_count[s] == 0) fail($sformatf("no block came out in state %0d", s));
    foreach (pair_count[pair])
    if (pair_count[pair] == 0) fail($sformatf("no HALF block used corner pair %0d", pair));
    done = 1;
  end

endmodule
