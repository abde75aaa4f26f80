// Traffic of the encoder and decoder benches. The including bench declares
// Unit, Side, Width, Seed, Blocks, the ports of its codec, the expected queue
// and held_t, and defines clear_inputs, load_block, take_input, check_output
// and held_output.

localparam int unsigned Watchdog = 5000;
localparam int unsigned FillCycles = 96;
localparam int unsigned WindowCycles = 256;

cz_ddpcm_model codec;
cz_ddpcm_stimulus stimulus;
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
  if (failures <= 10) $display("ERROR %s %0dx%0d: %s", Unit, Side, Width, message);
endfunction

// One clock: drive after the falling edge, then judge the handshakes the rising edge takes
task automatic step(input int unsigned remaining);
  logic  held_valid;
  held_t held;
  held_valid = out_valid && !out_ready;
  held = held_output();
  @(negedge clk);
  cycle++;
  if (held_valid && (!out_valid || held_output() != held)) fail("output changed while stalled");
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

// RESET
task automatic start_bench();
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
  clear_inputs();
  in_user   = '0;
  out_ready = 0;
  repeat (4) @(negedge clk);
  if (out_valid) fail("output valid in reset");
  if (in_ready) fail("input ready in reset");
  rst_n = 1;
endtask

task automatic run_traffic();
  int unsigned sent;
  longint unsigned window_start;
  longint unsigned window_outputs;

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
  $display("METRIC %s_%0dx%0d_blocks_per_clock %0.3f", Unit, Side, Width,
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
endtask
