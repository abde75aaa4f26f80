// Counts address handshakes per ID, to see which work has reached the port
class cz_axi_count;
  virtual cz_axi_if vif;
  longint unsigned reads[NumAxiIds];
  longint unsigned writes[NumAxiIds];

  function new(cz_env env);
    vif = env.mem.vif;
  endfunction

  task run();
    fork
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n && vif.ar_valid && vif.ar_ready) reads[vif.ar.id]++;
        if (vif.rst_n && vif.aw_valid && vif.aw_ready) writes[vif.aw.id]++;
      end
    join_none
  endtask

  function longint unsigned total(bit [NumAxiIds-1:0] ids);
    longint unsigned sum;
    sum = 0;
    for (int id = 0; id < NumAxiIds; id++) if (ids[id]) sum += reads[id] + writes[id];
    return sum;
  endfunction
endclass

// Reset with work in flight, then registers at their reset values, STATUS as
// after the reset exit, and a checked frame
task automatic reset_and_check(cz_env env, cz_model_flow flow, string what);
  bit [31:0] value;
  longint unsigned start;
  start = env.irq.cycles();
  env.reset($urandom_range(2, 12));

  // First access starts on the edge where rst_ni rises
  env.read_reg(RegId, value);
  env.check(value == IdValue, $sformatf("%s: ID after reset reads %08h", what, value));
  env.check(env.irq.cycles() - start < 64, $sformatf(
            "%s: first APB read after reset took until cycle %0d", what, env.irq.cycles() - start));
  // This read completes in cycle 6, the first with qaccept_no high, so STATUS
  // has left its reset value 0x0000000A
  env.expect_reg(RegStatus, 32'h0000_0002, '1, {what, ": STATUS after the reset exit"});
  env.expect_reg(RegCmdSpace, CmdFifoDepth, '1, {what, ": CMD_SPACE after reset"});
  env.expect_reg(RegIrqStatus, 0, '1, {what, ": IRQ_STATUS after reset"});
  env.expect_reg(RegFence, 0, '1, {what, ": FENCE after reset"});
  env.expect_reg(RegCmdErrInfo, 0, '1, {what, ": CMD_ERR_INFO after reset"});
  env.expect_reg(RegCmdErrCount, 0, '1, {what, ": CMD_ERR_COUNT after reset"});
  env.expect_reg(RegAxiErrCount, 0, '1, {what, ": AXI_ERR_COUNT after reset"});
  env.expect_reg(RegQueryDone, 0, '1, {what, ": QUERY_DONE after reset"});
  env.check(env.mem.quiet(), {what, ": AXI memory holds bursts after reset"});
  qchannel_check_reset_exit(env, what);
  flow.model.reset();
  flow.model.name = {"resets after ", what};
endtask

// A normal frame: surface, clear, a few draws over every tile, image
task automatic checked_frame(cz_model_flow flow, int unsigned first_draw, depth_t values[$]);
  flow.set_surface(128, 64, 1, MSAA_4X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h5A);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LEQUAL));
  for (int draw = 0; draw < 2; draw++) begin
    flow.draw_begin(first_draw + draw);
    for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
        flow.raster.value_tile(first_draw + draw, 0, tile_x, tile_y, values, 60);
    flow.raster.end_draw(first_draw + draw);
    flow.send();
  end
  flow.decompress_and_check(0, 1);
endtask

// Waits until the given IDs have moved at least count more bursts
task automatic wait_traffic(cz_env env, cz_axi_count traffic, bit [NumAxiIds-1:0] ids,
                            int unsigned count, string what);
  longint unsigned base;
  longint unsigned waited;
  base = traffic.total(ids);
  waited = 0;
  while (traffic.total(ids) < base + count && waited < 200_000) begin
    env.wait_cycles(1);
    waited++;
  end
  env.check(traffic.total(ids) >= base + count, $sformatf(
            "%s: no traffic to cut in %0d cycles", what, waited));
endtask

task automatic test_resets(cz_env env);
  cz_model_flow flow;
  cz_axi_count traffic;
  depth_state_t state;
  depth_t values[$];
  bit [31:0] status;
  bit [31:0] space;
  bit slverr;
  int unsigned pushed;
  flow = new(env, "resets");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 1616));
  flow.start_checker();
  traffic = new(env);
  traffic.run();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));
  checked_frame(flow, 1, values);

  // DRAW WITH FILLS OUTSTANDING
  // Every tile is RAW in memory after the frame, and long latency keeps fills open
  env.cfg.axi_min_latency = 80;
  env.cfg.axi_max_latency = 200;
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_ALWAYS));
  flow.draw_begin(10);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
      flow.raster.value_tile(10, 0, tile_x, tile_y, values, 40);
  flow.raster.end_draw(10);
  flow.send();
  wait_traffic(env, traffic, 1 << STR_TILE, 8, "draw");
  env.check(env.mem.outstanding_reads() != 0, "draw: no fill outstanding at the reset");
  reset_and_check(env, flow, "draw");
  flow.stress();
  checked_frame(flow, 20, values);

  // CLEAR
  // Dirty stencil over every tile, then a depth-only clear that writes it back
  state = cz_ref_model::make_state(FMT_D24, CMP_ALWAYS);
  state.stencil_enable = 1;
  state.front.pass_op = SOP_REPLACE;
  state.front.ref_value = 8'h77;
  state.back = state.front;
  flow.set_state(state);
  flow.draw_begin(30);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
      flow.raster.value_tile(30, 0, tile_x, tile_y, values, 100);
  flow.raster.end_draw(30);
  flow.send();
  flow.wait_model();
  flow.clear(1, 0, flow.raster.encode_depth(0.5), 0);
  wait_traffic(env, traffic, (1 << STR_TILE) | (1 << STR_CLEAR) | (1 << STR_META), 4, "clear");
  env.wait_cycles($urandom_range(0, 20));
  reset_and_check(env, flow, "clear");
  checked_frame(flow, 40, values);

  // DECOMPRESS
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(50);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y += 2)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
      flow.raster.value_tile(50, 0, tile_x, tile_y, values, 50);
  flow.raster.end_draw(50);
  flow.send();
  flow.clear(1, 1, flow.raster.encode_depth(0.75), 8'h12);
  flow.wait_model();
  flow.decompress(0);
  wait_traffic(env, traffic, 1 << STR_CLEAR, 4, "decompress");
  reset_and_check(env, flow, "decompress");
  checked_frame(flow, 60, values);

  // FLUSH
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_ALWAYS));
  flow.draw_begin(70);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
      flow.raster.value_tile(70, 0, tile_x, tile_y, values, 100);
  flow.raster.end_draw(70);
  flow.send();
  flow.wait_model();
  flow.fence_value++;
  env.cmd_flush(flow.fence_value);
  wait_traffic(env, traffic, (1 << STR_TILE) | (1 << STR_META), 2, "flush");
  reset_and_check(env, flow, "flush");
  checked_frame(flow, 80, values);

  // FULL COMMAND FIFO
  // A FLUSH behind a draw with no end-of-draw beat holds the FIFO
  env.cmd_draw_begin(90);
  env.cmd_flush(flow.fence_value + 1);
  pushed = 0;
  forever begin
    env.apb.read(RegCmdSpace, space, slverr);
    if (slverr || space == 0 || pushed > 2 * CmdFifoDepth) break;
    env.cmd_nop();
    pushed++;
  end
  env.read_reg(RegStatus, status);
  env.check(space == 0 && status[2] && !status[1], $sformatf(
            "FIFO not full after %0d NOPs: CMD_SPACE %0d STATUS %08h", pushed, space, status));
  reset_and_check(env, flow, "full FIFO");
  checked_frame(flow, 100, values);
  flow.finish();
endtask
`CZ_TEST(resets)
