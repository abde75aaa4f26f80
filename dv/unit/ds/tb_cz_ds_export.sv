// Unit testbench of the export conversion against a double-precision reference.
module tb_cz_ds_export;
  import cz_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned SweepReqs = (1 << 23) / PktSamples;  // one exponent, every mantissa
  localparam int unsigned NumReqs = 20_000;

  logic clk;
  logic rst_n;
  surface_t surface;
  draw_ctx_t [NumCtx-1:0] ctx;
  logic in_valid;
  logic in_ready;
  ds_req_t in_req;
  logic out_valid;
  logic out_ready;
  ds_req_t out_req;
  logic idle;

  cz_ds_export dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .surface_i  (surface),
      .ctx_i      (ctx),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_req),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_req),
      .idle_o     (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STATE
  ds_req_t exp_reqs[$];
  longint cycle;
  int sent;
  int received;
  int in_pct;
  int out_pct;
  bit in_taken;
  int sweep_exponent;  // lanes sweep this exponent when not negative
  int unsigned sweep_next;
  bit measuring;
  longint measure_cycles;
  longint measure_reqs;
  longint lanes_converted;
  longint lanes_tie;
  longint lanes_saturated;
  longint lanes_zeroed;
  longint reqs_passed;

  function automatic void fail(string message);
    $fatal(1, "tb_cz_ds_export [%0d]: %s", cycle, message);
  endfunction

  // REFERENCE
  // A float32 times 16777215 needs at most 48 significant bits, so the
  // product and its fraction are exact in double precision.
  function automatic logic [31:0] ref_d24(logic [31:0] bits);
    int exponent;
    real value;
    real scaled;
    real whole;
    real fraction;
    longint result;
    exponent = int'(bits[30:23]);
    if (exponent == 255 && bits[22:0] != 0) return 32'h0;
    if (bits[31]) return 32'h0;
    if (exponent == 255) return 32'h00FF_FFFF;
    if (exponent == 0) value = real'(bits[22:0]) * (2.0 ** -149);
    else value = real'({1'b1, bits[22:0]}) * (2.0 ** (exponent - 150));
    if (value >= 1.0) return 32'h00FF_FFFF;
    scaled = value * 16777215.0;
    whole = $floor(scaled);
    fraction = scaled - whole;
    result = longint'(whole);
    if (fraction > 0.5 || (fraction == 0.5 && result[0])) result++;
    if (fraction == 0.5) lanes_tie++;
    return 32'(result);
  endfunction

  // A float close to step / 16777215: the step normalized to 24 bits, give or
  // take a few units in the last place
  function automatic logic [31:0] near_step(int unsigned step);
    int unsigned mantissa;
    int shift;
    shift = 0;
    mantissa = step;
    while (mantissa < 32'h80_0000) begin
      mantissa = mantissa << 1;
      shift++;
    end
    mantissa = mantissa + 32'($urandom_range(0, 4)) - 32'd2;
    if (mantissa < 32'h80_0000) mantissa = 32'h80_0000;
    if (mantissa > 32'hFF_FFFF) mantissa = 32'hFF_FFFF;
    return {1'b0, 8'(126 - shift), mantissa[22:0]};
  endfunction

  // Values where a float32 multiply and the exact product round apart, the
  // tie and its neighbours, and the smallest values that round to 0 and 1
  localparam logic [31:0] Directed[8] = '{
      32'h3E80_0002,
      32'h3E80_0006,
      32'h3D80_0003,
      32'h3F00_0000,
      32'h3F00_0001,
      32'h3EFF_FFFF,
      32'h3300_0000,
      32'h3300_0001
  };

  function automatic logic [31:0] random_float();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 4) return 32'h0000_0000;
    if (pick < 7) return 32'h8000_0000;
    if (pick < 10) return {$urandom_range(0, 1) == 1, 8'hFF, 23'($urandom_range(1, 32'h7F_FFFF))};
    if (pick < 12) return {$urandom_range(0, 1) == 1, 8'hFF, 23'h0};
    if (pick < 15) return 32'h3F80_0000;  // 1.0
    if (pick < 17) return 32'h3F00_0000;  // 0.5
    if (pick < 20) return 32'h3F7F_FFFF;  // just below 1.0
    if (pick < 23) return {1'b0, 8'h00, 23'($urandom)};
    if (pick < 28) return {1'b1, 31'($urandom)};
    if (pick < 33) return {1'b0, 8'($urandom_range(127, 254)), 23'($urandom)};
    if (pick < 40) return {1'b0, 8'($urandom_range(95, 104)), 23'($urandom)};
    if (pick < 47) begin
      // Near an integer step of the D24 grid
      return near_step($urandom_range(1, 32'hFF_FFFF));
    end
    if (pick < 50) return Directed[$urandom_range(0, $size(Directed)-1)];
    return {1'b0, 8'($urandom_range(103, 126)), 23'($urandom)};
  endfunction

  function automatic ds_req_t random_req();
    ds_req_t r;
    r = '0;
    r.is_quad = ($urandom_range(0, 3) != 0);
    r.quad_index = 3'($urandom);
    r.slot = 8'($urandom);
    r.pkt_slot = 3'($urandom);
    r.ctx = ctx_t'($urandom);
    r.force_pass = 1'($urandom);
    r.back_facing = 1'($urandom);
    r.use_stencil = 1'($urandom);
    r.coverage = $urandom;
    for (int i = 0; i < PktSamples; i++) r.depth[i] = random_float();
    r.tag = 16'($urandom);
    r.release_tile = ($urandom_range(0, 7) == 0);
    r.bubble = ($urandom_range(0, 19) == 0);
    if (sweep_exponent >= 0) begin
      r.is_quad = 1'b1;
      r.ctx = '0;
      r.bubble = 1'b0;
      for (int i = 0; i < PktSamples; i++) begin
        r.depth[i] = {1'b0, 8'(sweep_exponent), 23'(sweep_next)};
        sweep_next++;
      end
    end
    return r;
  endfunction

  function automatic ds_req_t expected(ds_req_t r);
    ds_req_t e;
    e = r;
    if (r.is_quad && !r.bubble && ctx[r.ctx].depth_export && surface.fmt == FMT_D24) begin
      for (int i = 0; i < PktSamples; i++) begin
        e.depth[i] = ref_d24(r.depth[i]);
        lanes_converted++;
        if (e.depth[i] == 32'h00FF_FFFF) lanes_saturated++;
        if (e.depth[i] == 32'h0) lanes_zeroed++;
      end
    end else begin
      reqs_passed++;
    end
    return e;
  endfunction

  task automatic drive_inputs();
    if (in_taken || !in_valid) begin
      in_valid = 1'b0;
      if ($urandom_range(0, 99) < in_pct) begin
        in_req   = random_req();
        in_valid = 1'b1;
      end
    end
    in_taken  = 1'b0;
    out_ready = ($urandom_range(0, 99) < out_pct);
  endtask

  task automatic sample_outputs();
    ds_req_t exp;
    if (in_valid && in_ready) begin
      exp_reqs.push_back(expected(in_req));
      sent++;
      in_taken = 1'b1;
      if (measuring) measure_reqs++;
    end
    if (measuring) measure_cycles++;

    if (out_valid && out_ready) begin
      if (exp_reqs.size() == 0) fail("unexpected request");
      exp = exp_reqs.pop_front();
      if (out_req !== exp) begin
        for (int i = 0; i < PktSamples; i++) begin
          if (out_req.depth[i] !== exp.depth[i])
            fail($sformatf(
                 "tag %h lane %0d depth %h, expected %h", exp.tag, i, out_req.depth[i], exp.depth[i]
                 ));
        end
        fail($sformatf("tag %h: fields other than depth differ", exp.tag));
      end
      received++;
    end
    if (cycle > WatchdogCycles) fail("watchdog");
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    #1;
    drive_inputs();
    #3;
    sample_outputs();
  endtask

  task automatic run_phase(string name, fmt_e fmt, int reqs, int in_percent, int out_percent);
    surface.fmt = fmt;
    for (int c = 0; c < NumCtx; c++) begin
      ctx[c] = '0;
      ctx[c].valid = 1'b1;
      ctx[c].depth_export = (c % 2 == 0);
      ctx[c].late_z = (c % 4 < 2);
    end
    in_pct = in_percent;
    out_pct = out_percent;
    sent = 0;
    received = 0;
    while (sent < reqs) begin
      step();
      if (sent + int'(in_valid && !in_taken) >= reqs) in_pct = 0;
    end
    while (exp_reqs.size() != 0 || in_valid) step();
    repeat (3) step();
    if (!idle) fail($sformatf("%s: not idle after the last request", name));
    $display("%s: %0d requests", name, received);
  endtask

  localparam int SweepExponents[2] = '{126, 102};

  initial begin
    real rate;
    rst_n = 1'b0;
    surface = '0;
    surface.valid = 1'b1;
    surface.msaa = MSAA_4X;
    ctx = '0;
    in_valid = 1'b0;
    in_req = '0;
    out_ready = 1'b0;
    lanes_converted = 0;
    lanes_tie = 0;
    lanes_saturated = 0;
    lanes_zeroed = 0;
    reqs_passed = 0;
    sweep_exponent = -1;
    void'($urandom(32'd4511));

    // The reference against values worked out by hand
    if (ref_d24(
            32'h3E80_0002
        ) != 32'd4194305 || ref_d24(
            32'h3F00_0000
        ) != 32'd8388608 || ref_d24(
            32'h3300_0000
        ) != 32'd0 || ref_d24(
            32'h3300_0001
        ) != 32'd1)
      fail("reference conversion");
    lanes_tie = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    run_phase("D24 random flow", FMT_D24, NumReqs / 2, 70, 60);
    run_phase("D32F random flow", FMT_D32F, NumReqs / 4, 70, 60);
    run_phase("D24 stalls", FMT_D24, NumReqs / 4, 100, 20);

    // Every float of [0.5, 1), where ties lie, and of the exponent where the
    // result changes between 0 and 1
    foreach (SweepExponents[k]) begin
      sweep_exponent = SweepExponents[k];
      sweep_next = 0;
      run_phase($sformatf("D24 sweep of exponent %0d", sweep_exponent), FMT_D24, SweepReqs, 100,
                100);
      if (sweep_next != (1 << 23)) fail("sweep incomplete");
    end
    sweep_exponent = -1;

    // Full rate
    surface.fmt = FMT_D24;
    in_pct = 100;
    out_pct = 100;
    sent = 0;
    measuring = 1'b1;
    repeat (1_000) step();
    measuring = 1'b0;
    in_pct = 0;
    while (exp_reqs.size() != 0 || in_valid) step();
    rate = real'(measure_reqs) / real'(measure_cycles);
    $display("request rate: %.3f per clock over %0d cycles", rate, measure_cycles);
    if (measure_reqs != measure_cycles) fail("request rate below one per clock");

    $display("lanes converted %0d (ties %0d, saturated %0d, zero %0d), requests passed %0d",
             lanes_converted, lanes_tie, lanes_saturated, lanes_zeroed, reqs_passed);
    if (lanes_tie == 0 || lanes_saturated == 0 || lanes_zeroed == 0 || reqs_passed == 0)
      fail("scenario not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
