// STATUS while quiesced: commands held in the FIFO do not make the block busy,
// and a tile valid offered at the port does
task automatic status_expect(cz_env env, bit [31:0] expected, string what);
  bit [31:0] status;
  env.read_reg(RegStatus, status);
  env.check(status == expected, $sformatf(
            "%s: STATUS 0x%08h, expected 0x%08h", what, status, expected));
endtask

// Polls STATUS until the block is idle with no context in use
task automatic status_wait_idle(cz_env env, bit [31:0] expected, string what);
  bit [31:0] status;
  int unsigned polls;
  polls = 0;
  do begin
    env.read_reg(RegStatus, status);
    polls++;
  end while (status != expected && polls < 500);
  env.check(status == expected, $sformatf(
            "%s: STATUS 0x%08h after %0d reads, expected 0x%08h", what, status, polls, expected));
endtask

task automatic test_status_idle_quiesced(cz_env env);
  localparam bit [31:0] StatusIdle = 32'h0000_0012;  // FIFO empty, surface set
  localparam bit [31:0] StatusStopped = 32'h0000_001A;  // and stopped
  localparam bit [31:0] StatusStoppedHeld = 32'h0000_0018;  // stopped, FIFO holds words
  localparam bit [31:0] StatusStoppedOffered = 32'h0000_0019;  // and busy, a tile offered
  cz_model_flow flow;
  depth_t values[$];
  bit accepted;
  bit denied;
  flow = new(env, "status_idle_quiesced");
  flow.stress();
  env.cfg.watchdog_cycles = 400_000;
  void'($urandom(env.cfg.seed + 817));
  flow.start_checker();
  repeat (8) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // Surface set and cleared, FLUSH done, block idle
  flow.set_surface(64, 32, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
  flow.flush_and_wait();
  status_wait_idle(env, StatusIdle, "idle after FLUSH");

  // Quiesced with nothing held
  env.qchannel.lower();
  env.qchannel.wait_answer(accepted, denied);
  env.check(accepted, "request on the idle block not accepted");
  status_expect(env, StatusStopped, "quiesced");

  // Three NOPs held in the FIFO
  repeat (3) flow.command(env.words_nop());
  env.wait_cycles(30);
  status_expect(env, StatusStoppedHeld, "quiesced with three NOPs held");
  env.expect_reg(RegCmdSpace, CmdFifoDepth - 3, '1, "CMD_SPACE with three NOPs held");

  // A draw's commands held as well, still no input valid
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(1);
  env.wait_cycles(30);
  status_expect(env, StatusStoppedHeld, "quiesced with a draw's commands held");

  // The draw's first tile offered at the tile port
  flow.full_speed();
  flow.raster.value_tile(1, 0, 2, 1, values, 100);
  flow.raster.end_draw(1);
  flow.send();
  env.wait_cycles(30);
  env.check(env.driver.tile_vif.tile_valid === 1'b1 && env.qchannel.quiesced(),
            "tile not offered while quiesced");
  status_expect(env, StatusStoppedOffered, "quiesced with a tile offered");

  // After exit the held commands execute and the block goes idle again
  env.qchannel.raise();
  env.qchannel.wait_run();
  flow.wait_model();
  status_wait_idle(env, StatusIdle, "after exit");
  env.expect_reg(RegCmdSpace, CmdFifoDepth, '1, "CMD_SPACE after exit");

  flow.stress();
  flow.decompress_and_check(0, 1);
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(status_idle_quiesced)
