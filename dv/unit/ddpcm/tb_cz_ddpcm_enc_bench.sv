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

  localparam int unsigned Samples = Side * Side;
  localparam int unsigned ImageBits = Samples * Width;
  localparam int unsigned UserWidth = 12;
  localparam int unsigned Watchdog = 5000;
  localparam int unsigned FillCycles = 96;
  localparam int unsigned WindowCycles = 256;

  typedef logic [Samples-1:0][Width-1:0] block_t;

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

  cz_ddpcm_model codec;
  cz_ddpcm_stimulus stimulus;
  expect_t expected[$];
  value_t pending[];
  int unsigned kind_count[KindCount];
  int unsigned state_count[4];
  int unsigned pair_count[6];
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned next_user;
  int unsigned idle_cycles;
  longint unsigned cycle;
  logic in_ready_taken;

  function automatic void fail(string message);
    failures++;
    if (failures <= 10) $display("ERROR enc %0dx%0d: %s", Side, Width, message);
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

  // One clock: drive after the falling edge, then judge the handshakes the rising edge takes
  task automatic step(input int unsigned remaining);
    logic held_valid;
    logic [1:0] held_state;
    logic [ImageBits-1:0] held_data;
    logic [UserWidth-1:0] held_user;
    held_valid = out_valid && !out_ready;
    held_state = out_state;
    held_data  = out_data;
    held_user  = out_user;
    @(negedge clk);
    cycle++;
    if (held_valid && (!out_valid || out_state != held_state || out_data != held_data
                       || out_user != held_user))
      fail("output changed while stalled");
    if (!in_valid || in_ready_taken) begin
      in_valid = 0;
      if (remaining > 0 && $urandom_range(1, 100) <= valid_pct) begin
        load_block();
        in_valid = 1;
      end
    end
    out_ready = $urandom_range(1, 100) <= ready_pct;
    #1;
    in_ready_taken = in_valid && in_ready && rst_n;
    if (out_valid && out_ready && rst_n) begin
      check_output();
      idle_cycles = 0;
    end else idle_cycles++;
    if (in_ready_taken) take_input();
    if (idle_cycles > Watchdog && expected.size() != 0) begin
      fail($sformatf("no output for %0d cycles with %0d blocks in flight", Watchdog, expected.size()
           ));
      expected.delete();
    end
  endtask

  initial begin
    int unsigned sent;
    longint unsigned window_start;
    longint unsigned window_outputs;
    done = 0;
    failures = 0;
    checked = 0;
    cycle = 0;
    next_user = 0;
    idle_cycles = 0;
    in_ready_taken = 0;
    void'($urandom(Seed));
    codec = new(Side, Width);
    stimulus = new(codec);
    rst_n = 0;
    in_valid = 0;
    in_block = '0;
    in_user = '0;
    out_ready = 0;
    repeat (4) @(negedge clk);
    if (out_valid) fail("output valid in reset");
    if (in_ready) fail("input ready in reset");
    rst_n = 1;

    // RANDOM TRAFFIC WITH BACKPRESSURE
    valid_pct = 70;
    ready_pct = 60;
    sent = 0;
    while (sent < Blocks / 2) begin
      step(1);
      if (in_ready_taken) sent++;
    end

    // FULL RATE
    valid_pct = 100;
    ready_pct = 100;
    repeat (FillCycles) begin
      step(1);
      if (in_ready_taken) sent++;
    end
    window_start = checked;
    repeat (WindowCycles) begin
      step(1);
      if (in_ready_taken) sent++;
    end
    window_outputs = checked - window_start;
    $display("METRIC enc_%0dx%0d_blocks_per_clock %0.3f", Side, Width,
             real'(window_outputs) / real'(WindowCycles));
    if (window_outputs != WindowCycles)
      fail($sformatf("%0d blocks in %0d cycles at full rate", window_outputs, WindowCycles));

    // RESET IN MID-TRAFFIC, INPUT IN THE FIRST CYCLE AFTER
    valid_pct = 90;
    ready_pct = 50;
    repeat (20) step(1);
    @(negedge clk);
    rst_n = 0;
    in_valid = 0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (out_valid) fail("output valid in reset");
      if (in_ready) fail("input ready in reset");
    end
    expected.delete();
    @(negedge clk);
    rst_n = 1;
    load_block();
    in_valid  = 1;
    out_ready = 1;
    #1;
    in_ready_taken = in_valid && in_ready;
    if (in_ready_taken) begin
      take_input();
      sent++;
    end

    // RANDOM TRAFFIC AGAIN, THEN DRAIN
    valid_pct = 60;
    ready_pct = 75;
    while (sent < Blocks) begin
      step(1);
      if (in_ready_taken) sent++;
    end
    ready_pct = 100;
    while (expected.size() != 0 && idle_cycles <= Watchdog) step(0);
    repeat (8) step(0);
    if (expected.size() != 0) fail($sformatf("%0d blocks never came out", expected.size()));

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
