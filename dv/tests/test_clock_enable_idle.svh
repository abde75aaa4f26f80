// Cycles from the block going idle until each unit's clock enable drops,
// from back-to-back PWR_STATUS reads after bursts of random traffic
task automatic test_clock_enable_idle(cz_env env);
  localparam int unsigned Window = 64;  // idle cycles watched after each burst
  localparam int unsigned Target = 16;
  localparam int unsigned UnitCount = 8;  // PWR_STATUS [15:8]
  localparam int unsigned UnitShift = 8;
  cz_model_flow flow;
  bit [31:0] words[$];
  string names[UnitCount] = '{"cmd", "meta", "hiz", "tile", "join", "ds", "clear", "axi"};
  int worst[UnitCount];
  int worst_bank;
  bit [15:0] seen_on;
  bit [15:0] polls[$];
  realtime poll_time[$];
  realtime busy_time;
  realtime period;
  bit [31:0] value;
  bit slverr;
  bit idle_long;
  int figure;
  int first_clear;
  int unsigned draw_id;
  int unsigned bit_index;
  flow = new(env, "clock_enable_idle");
  flow.stress();
  env.cfg.watchdog_cycles = 3_000_000;
  void'($urandom(env.cfg.seed + 818));
  flow.start_checker();
  period = 2.222;
  foreach (worst[u]) worst[u] = -1;
  worst_bank = -1;
  seen_on = '0;
  draw_id = 0;

  // Last edge at which the block was seen holding work
  busy_time = $realtime;
  fork
    forever begin
      env.wait_cycles(1);
      if (env.ctrl.cb.qactive !== 1'b0 || !env.mem.quiet()) busy_time = $realtime;
    end
  join_none

  flow.set_surface(80, 48, 2, MSAA_4X, FMT_D24);
  for (int burst = 0; burst < 12; burst++) begin
    // Random work ending in a FLUSH, every draw closed
    if (burst % 4 == 0) flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
    repeat ($urandom_range(
        1, 4
    )) begin
      draw_id = (draw_id + 1) % 256;
      flow.set_state(qchannel_random_state(flow, FMT_D24));
      flow.draw_begin(draw_id);
      qchannel_random_draw(flow, 80, 48, 2, MSAA_4X, FMT_D24, draw_id, $urandom_range(1, 4));
      flow.send();
    end
    if (burst % 3 == 2) flow.decompress($urandom_range(1));
    if (burst % 4 == 1) flow.clear(0, 1, 0, 8'($urandom));
    flow.fence_value++;
    cz_ref_model::encode_flush(words, flow.fence_value);
    flow.command(words);

    // Poll until the fence is posted and the block has been idle for the window
    polls.delete();
    poll_time.delete();
    idle_long = 0;
    for (int poll = 0; !idle_long; poll++) begin
      if (poll % 16 == 15) begin
        env.apb.read(RegFence, value, slverr);
        flow.model.run_commands();
        idle_long = !slverr && value == flow.fence_value && flow.model.outstanding() == 0 &&
            $realtime - busy_time > Window * period;
        if (poll > 200_000) begin
          tb_error($sformatf("burst %0d: fence or idle not reached", burst));
          break;
        end
        continue;
      end
      env.apb.read(RegPwrStatus, value, slverr);
      env.check(!slverr, "PWR_STATUS read got PSLVERR");
      polls.push_back(value[15:0]);
      poll_time.push_back($realtime);
      seen_on |= value[15:0];
    end
    flow.wait_model();

    // Figures of this burst: first poll after idle from which the bit stays clear
    for (int b = 0; b < 16; b++) begin
      first_clear = -1;
      for (int p = polls.size() - 1; p >= 0 && poll_time[p] > busy_time; p--) begin
        if (polls[p][b]) break;
        first_clear = p;
      end
      if (first_clear < 0) figure = Window + 1;
      else figure = int'((poll_time[first_clear] - busy_time) / period + 0.5);
      if (b >= UnitShift) begin
        bit_index = b - UnitShift;
        if (figure > worst[bit_index]) worst[bit_index] = figure;
      end else if (figure > worst_bank) begin
        worst_bank = figure;
      end
    end
  end

  foreach (worst[u]) begin
    $display("METRIC clock_enable_off_cycles_%s %0d", names[u], worst[u]);
    env.check(seen_on[UnitShift+u], $sformatf(
              "PWR_STATUS never showed the %s clock enable during traffic", names[u]));
    env.check(worst[u] <= Target, $sformatf(
              "%s clock enable low %0d cycles after the block went idle, limit %0d",
              names[u],
              worst[u],
              Target
              ));
  end
  $display("METRIC chip_enable_off_cycles_banks %0d", worst_bank);
  env.check(seen_on[7:0] != 0, "PWR_STATUS never showed a bank chip enable during traffic");
  env.check(worst_bank <= Target, $sformatf(
            "a bank chip enable stayed high %0d cycles after the block went idle", worst_bank));
  flow.decompress_and_check(0, 2);
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(clock_enable_idle)
