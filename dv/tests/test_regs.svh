task automatic regs_expect_reset_values(cz_env env);
  env.expect_reg(RegId, IdValue, '1, "ID");
  // STATUS holds its reset value 0x0000000A only until qaccept_no rises, in
  // cycle 6 after the reset, and no read here completes before that cycle
  env.expect_reg(RegStatus, 32'h0000_0002, '1, "STATUS after the reset exit");
  env.expect_reg(RegCmdSpace, CmdFifoDepth, '1, "CMD_SPACE");
  env.expect_reg(RegIrqStatus, 0, '1, "IRQ_STATUS");
  env.expect_reg(RegIrqEnable, 0, '1, "IRQ_ENABLE");
  env.expect_reg(RegFence, 0, '1, "FENCE");
  env.expect_reg(RegCmdErrInfo, 0, '1, "CMD_ERR_INFO");
  env.expect_reg(RegCmdErrCount, 0, '1, "CMD_ERR_COUNT");
  env.expect_reg(RegAxiErrInfo, 0, '1, "AXI_ERR_INFO");
  env.expect_reg(RegAxiErrAddrLo, 0, '1, "AXI_ERR_ADDR_LO");
  env.expect_reg(RegAxiErrAddrHi, 0, '1, "AXI_ERR_ADDR_HI");
  env.expect_reg(RegAxiErrCount, 0, '1, "AXI_ERR_COUNT");
  env.expect_reg(RegQueryDone, 0, '1, "QUERY_DONE");
  env.expect_reg(RegPwrStatus, 0, '1, "PWR_STATUS");
  for (int i = 0; i < NumPerf; i++)
    env.expect_reg(RegPerfBase + 12'(4 * i), 0, '1, $sformatf("PERF[%0d]", i));
endtask

// Polls a register until the masked value matches
task automatic regs_wait_for(cz_env env, bit [11:0] addr, bit [31:0] expected, bit [31:0] mask,
                             int unsigned max_cycles, string what);
  bit [31:0] data;
  bit slverr;
  int unsigned waited = 0;
  forever begin
    env.apb.read(addr, data, slverr);
    if (!slverr && (data & mask) == (expected & mask)) begin
      env.check(1'b1, what);
      return;
    end
    if (waited >= max_cycles) begin
      env.check(1'b0, $sformatf(
                "%s: register 0x%03h holds 0x%08h after %0d cycles", what, addr, data, waited));
      return;
    end
    env.wait_cycles(4);
    waited += 6;
  end
endtask

task automatic regs_expect_irq(cz_env env, bit level, string what);
  env.wait_cycles(3);
  env.check(env.irq.level == level, $sformatf(
            "%s: irq_o is %0d, expected %0d", what, env.irq.level, level));
endtask

task automatic test_regs(cz_env env);
  localparam cz_addr_t DepthBase = 40'h10_0000_0000;
  localparam cz_addr_t StencilBase = 40'h20_0000_0000;
  localparam cz_addr_t MetaBase = 40'h3A_5A5A_5000;
  bit [31:0] data;
  bit slverr;
  bit [31:0] perf_expected[NumPerf];
  bit [11:0] read_only[$];
  bit [11:0] undefined[$];
  longint unsigned start;
  bit accepted;
  bit denied;

  read_only = '{
      RegId,
      RegStatus,
      RegCmdSpace,
      RegFence,
      RegCmdErrInfo,
      RegCmdErrCount,
      RegAxiErrInfo,
      RegAxiErrAddrLo,
      RegAxiErrAddrHi,
      RegAxiErrCount,
      RegQueryDone,
      RegPwrStatus
  };
  for (int i = 0; i < NumPerf; i++) read_only.push_back(RegPerfBase + 12'(4 * i));
  undefined = '{
      12'h008,
      12'h00C,
      12'h018,
      12'h01C,
      12'h02C,
      12'h038,
      12'h03C,
      12'h054,
      12'h05C,
      12'h064,
      12'h0FC,
      12'h144,
      12'h1F8,
      12'h200,
      12'h424,
      12'h810,
      12'hFFC,
      12'h026,
      12'h011
  };

  // RESET VALUES
  regs_expect_reset_values(env);

  // WRITE-ONLY REGISTERS READ ZERO
  env.expect_reg(RegCmdPush, 0, '1, "CMD_PUSH read");
  env.expect_reg(RegPerfClear, 0, '1, "PERF_CLEAR read");

  // READ-ONLY REGISTERS REFUSE WRITES
  foreach (read_only[i]) begin
    env.apb.write(read_only[i], 32'hFFFF_FFFF, slverr);
    env.check(slverr, $sformatf("write to read-only 0x%03h completed without PSLVERR", read_only[i]
              ));
  end
  regs_expect_reset_values(env);

  // UNDEFINED OFFSETS
  foreach (undefined[i]) begin
    env.apb.read(undefined[i], data, slverr);
    env.check(slverr, $sformatf("read of undefined 0x%03h completed without PSLVERR", undefined[i]
              ));
    env.apb.write(undefined[i], 32'hFFFF_FFFF, slverr);
    env.check(slverr, $sformatf("write to undefined 0x%03h completed without PSLVERR", undefined[i]
              ));
  end
  regs_expect_reset_values(env);

  // IRQ_ENABLE
  env.write_reg(RegIrqEnable, 32'h0000_000F);
  env.expect_reg(RegIrqEnable, 32'h0000_000F, 32'h0000_000F, "IRQ_ENABLE");
  env.write_reg(RegIrqEnable, 32'h0000_0005);
  env.expect_reg(RegIrqEnable, 32'h0000_0005, 32'h0000_000F, "IRQ_ENABLE");
  env.write_reg(RegIrqEnable, 32'h0000_0000);
  env.expect_reg(RegIrqEnable, 32'h0000_0000, 32'h0000_000F, "IRQ_ENABLE");
  regs_expect_irq(env, 1'b0, "all sources idle");

  // COMMAND ERROR BIT
  env.push_cmd('{32'h0000_0100});  // NOP with a reserved bit
  regs_wait_for(env, RegIrqStatus, 32'h4, 32'h4, 500, "IRQ_STATUS[2] after a bad NOP");
  env.expect_reg(RegCmdErrInfo, 32'h8000_0000 | (CERR_RESERVED << 8) | OP_NOP, '1, "CMD_ERR_INFO");
  env.expect_reg(RegCmdErrCount, 1, '1, "CMD_ERR_COUNT");
  regs_expect_irq(env, 1'b0, "command error masked");
  env.write_reg(RegIrqStatus, 32'h0000_0000);
  env.expect_reg(RegIrqStatus, 32'h4, '1, "IRQ_STATUS after writing 0");
  env.write_reg(RegIrqStatus, 32'h0000_000B);
  env.expect_reg(RegIrqStatus, 32'h4, '1, "IRQ_STATUS after clearing other bits");
  env.write_reg(RegIrqEnable, 32'h0000_0004);
  regs_expect_irq(env, 1'b1, "command error enabled");
  env.write_reg(RegIrqEnable, 32'h0000_000B);
  regs_expect_irq(env, 1'b0, "command error disabled again");
  env.write_reg(RegIrqEnable, 32'h0000_0004);
  regs_expect_irq(env, 1'b1, "command error enabled again");
  env.write_reg(RegIrqStatus, 32'h0000_0004);
  env.expect_reg(RegIrqStatus, 0, '1, "IRQ_STATUS after W1C of bit 2");
  env.expect_reg(RegCmdErrInfo, 0, '1, "CMD_ERR_INFO after W1C of bit 2");
  env.expect_reg(RegCmdErrCount, 1, '1, "CMD_ERR_COUNT keeps counting");
  regs_expect_irq(env, 1'b0, "command error cleared");

  // FENCE BIT, FLUSH WITHOUT A SURFACE
  env.cmd_flush(32'hC0FF_EE01);
  env.wait_fence(32'hC0FF_EE01, 5_000);
  env.expect_reg(RegIrqStatus, 32'h1, '1, "IRQ_STATUS after FLUSH");
  regs_expect_irq(env, 1'b0, "fence masked");
  env.write_reg(RegIrqEnable, 32'h0000_0005);
  regs_expect_irq(env, 1'b1, "fence enabled");
  env.push_cmd('{32'h0080_0000});  // NOP with a reserved bit
  regs_wait_for(env, RegIrqStatus, 32'h5, 32'h5, 500, "IRQ_STATUS[2] beside the fence");
  env.write_reg(RegIrqStatus, 32'h0000_0001);
  env.expect_reg(RegIrqStatus, 32'h4, '1, "IRQ_STATUS after W1C of bit 0");
  regs_expect_irq(env, 1'b1, "command error still pending");
  env.write_reg(RegIrqStatus, 32'h0000_0004);
  regs_expect_irq(env, 1'b0, "both sources cleared");
  env.expect_reg(RegFence, 32'hC0FF_EE01, '1, "FENCE after W1C");
  env.expect_reg(RegCmdErrCount, 2, '1, "CMD_ERR_COUNT");

  // AXI ERROR BIT, FAILED METADATA WRITE OF A CLEAR
  env.cmd_set_surface(DepthBase, StencilBase, MetaBase, 64, 64, 1, MSAA_1X, FMT_D24, 0, 0);
  env.mem.fail_next_write(MetaBase, MetaBase + 64);
  env.cmd_clear(1'b1, 1'b1, 32'h00FF_FFFF, 8'h00);
  env.cmd_flush(32'hC0FF_EE02);
  env.wait_fence(32'hC0FF_EE02, 20_000);
  env.check(env.mem.write_errors_injected == 1, $sformatf(
            "%0d write errors injected, expected one on the metadata line at 0x%010h",
            env.mem.write_errors_injected,
            MetaBase
            ));
  env.expect_reg(RegIrqStatus, 32'h3, '1, "IRQ_STATUS after a failed write");
  env.expect_reg(RegAxiErrInfo, 32'h8000_0000 | (AxiRespSlverr << 5) | (1 << 4) | STR_CLEAR, '1,
                 "AXI_ERR_INFO");
  env.expect_reg(RegAxiErrAddrLo, MetaBase[31:0], '1, "AXI_ERR_ADDR_LO");
  env.expect_reg(RegAxiErrAddrHi, {24'h0, MetaBase[39:32]}, '1, "AXI_ERR_ADDR_HI");
  env.expect_reg(RegAxiErrCount, 1, '1, "AXI_ERR_COUNT");
  env.expect_reg(RegStatus, 32'h0000_0012, '1, "STATUS with a surface");
  env.write_reg(RegIrqEnable, 32'h0000_0002);
  regs_expect_irq(env, 1'b1, "AXI error enabled");
  env.write_reg(RegIrqStatus, 32'h0000_0002);
  regs_expect_irq(env, 1'b0, "AXI error cleared");
  env.expect_reg(RegAxiErrInfo, 0, '1, "AXI_ERR_INFO after W1C of bit 1");
  env.expect_reg(RegAxiErrAddrLo, 0, '1, "AXI_ERR_ADDR_LO after W1C of bit 1");
  env.expect_reg(RegAxiErrAddrHi, 0, '1, "AXI_ERR_ADDR_HI after W1C of bit 1");
  env.expect_reg(RegAxiErrCount, 1, '1, "AXI_ERR_COUNT keeps counting");

  // BYTE COUNTERS AGAINST THE MEMORY MODEL
  perf_expected[PERF_RD_BYTES_TILE] = 32'(env.mem.read_bytes[STR_TILE]);
  perf_expected[PERF_WR_BYTES_TILE] = 32'(env.mem.write_bytes[STR_TILE]);
  perf_expected[PERF_RD_BYTES_META] = 32'(env.mem.read_bytes[STR_META]);
  perf_expected[PERF_WR_BYTES_META] = 32'(env.mem.write_bytes[STR_META]);
  perf_expected[PERF_RD_BYTES_CLR]  = 32'(env.mem.read_bytes[STR_CLEAR]);
  perf_expected[PERF_WR_BYTES_CLR]  = 32'(env.mem.write_bytes[STR_CLEAR]);
  perf_expected[PERF_WR_BYTES_QRY]  = 32'(env.mem.write_bytes[STR_QUERY]);
  env.check(perf_expected[PERF_WR_BYTES_CLR] != 0, "the clear wrote nothing through stream CLEAR");
  for (int i = PERF_RD_BYTES_TILE; i <= PERF_WR_BYTES_QRY; i++)
    env.expect_reg(RegPerfBase + 12'(4 * i), perf_expected[i], '1, $sformatf(
                   "PERF[%0d] byte count", i));
  env.write_reg(RegPerfClear, 32'h0000_0001);
  for (int i = 0; i < NumPerf; i++)
    env.expect_reg(RegPerfBase + 12'(4 * i), 0, '1, $sformatf("PERF[%0d] after PERF_CLEAR", i));

  // RESET RESTORES EVERY REGISTER
  env.reset(8);
  regs_expect_reset_values(env);

  // ACCESS IN THE FIRST CYCLE AFTER RESET
  env.reset(8);
  start = env.irq.cycles();
  env.apb.read(RegId, data, slverr);
  env.check(!slverr && data == IdValue, $sformatf(
            "first read after reset: 0x%08h, PSLVERR %0d", data, slverr));
  env.check(env.irq.cycles() - start <= 6, $sformatf(
            "first read after reset took %0d cycles", env.irq.cycles() - start));
  env.reset(8);
  env.apb.write(RegIrqEnable, 32'h0000_000A, slverr);
  env.check(!slverr, "first write after reset got PSLVERR");
  env.expect_reg(RegIrqEnable, 32'h0000_000A, 32'h0000_000F,
                 "IRQ_ENABLE written first after reset");
  env.write_reg(RegIrqEnable, 0);

  // Q-CHANNEL ON AN IDLE BLOCK
  // Nothing is queued or open, so the request drains at once and is accepted.
  env.q_request(accepted, denied);
  env.check(accepted && !denied, $sformatf(
            "Q-channel request on an idle block: accepted %0d, denied %0d", accepted, denied));
  env.expect_reg(RegStatus, 32'h0000_0002, 32'h0000_000F, "STATUS after leaving quiescence");
endtask
`CZ_TEST(regs)
