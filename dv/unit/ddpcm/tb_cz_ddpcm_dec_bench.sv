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

  localparam int unsigned Samples = Side * Side;
  localparam int unsigned ImageBits = Samples * Width;
  localparam int unsigned UserWidth = 12;
  localparam int unsigned Watchdog = 5000;
  localparam int unsigned FillCycles = 96;
  localparam int unsigned WindowCycles = 256;
  localparam int unsigned QuarterSlots[3] = '{0, 1, Side};

  typedef logic [Samples-1:0][Width-1:0] block_t;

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

  cz_ddpcm_model codec;
  cz_ddpcm_stimulus stimulus;
  expect_t expected[$];
  expect_t pending;
  int unsigned source_count[3];
  int unsigned kind_count[KindCount];
  int unsigned state_count[4];
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned next_user;
  int unsigned idle_cycles;
  longint unsigned cycle;
  logic in_ready_taken;

  function automatic void fail(string message);
    failures++;
    if (failures <= 10) $display("ERROR dec %0dx%0d: %s", Side, Width, message);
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

  // One clock: drive after the falling edge, then judge the handshakes the rising edge takes
  task automatic step(input int unsigned remaining);
    logic held_valid;
    block_t held_block;
    logic [Width-1:0] held_min;
    logic [Width-1:0] held_max;
    logic [UserWidth-1:0] held_user;
    held_valid = out_valid && !out_ready;
    held_block = out_block;
    held_min   = out_min;
    held_max   = out_max;
    held_user  = out_user;
    @(negedge clk);
    cycle++;
    if (held_valid && (!out_valid || out_block != held_block || out_min != held_min
                       || out_max != held_max || out_user != held_user))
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
    in_state = 2'd3;
    in_data = '0;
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
    $display("METRIC dec_%0dx%0d_blocks_per_clock %0.3f", Side, Width,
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
