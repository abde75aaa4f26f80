// Register header against the RTL package.
module tb_cz_regs;
  import cz_pkg::*;

  import "DPI-C" function int cz_header_lookup(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned cz_header_meta_field(
    input longint unsigned entry,
    input int field,
    input int block
  );

  int unsigned checks;
  int unsigned errors;

  task automatic expect_value(string name, int unsigned rtl_value);
    int unsigned header_value;
    checks++;
    if (cz_header_lookup(name, header_value) == 0) begin
      errors++;
      $error("%s missing from the header table", name);
    end else if (header_value != rtl_value) begin
      errors++;
      $error("%s: header 0x%0h, package 0x%0h", name, header_value, rtl_value);
    end
  endtask

  initial begin
    meta_entry_t entry;
    logic [31:0] surface_word;

    // REGISTER MAP
    expect_value("RegId", 32'(RegId));
    expect_value("RegStatus", 32'(RegStatus));
    expect_value("RegCmdPush", 32'(RegCmdPush));
    expect_value("RegCmdSpace", 32'(RegCmdSpace));
    expect_value("RegIrqStatus", 32'(RegIrqStatus));
    expect_value("RegIrqEnable", 32'(RegIrqEnable));
    expect_value("RegFence", 32'(RegFence));
    expect_value("RegCmdErrInfo", 32'(RegCmdErrInfo));
    expect_value("RegCmdErrCount", 32'(RegCmdErrCount));
    expect_value("RegAxiErrInfo", 32'(RegAxiErrInfo));
    expect_value("RegAxiErrAddrLo", 32'(RegAxiErrAddrLo));
    expect_value("RegAxiErrAddrHi", 32'(RegAxiErrAddrHi));
    expect_value("RegAxiErrCount", 32'(RegAxiErrCount));
    expect_value("RegQueryDone", 32'(RegQueryDone));
    expect_value("RegPwrStatus", 32'(RegPwrStatus));
    expect_value("RegPerfBase", 32'(RegPerfBase));
    expect_value("RegPerfClear", 32'(RegPerfClear));
    expect_value("IdValue", IdValue);
    expect_value("CmdFifoDepth", CmdFifoDepth);
    expect_value("IrqFence", IrqFence);
    expect_value("IrqAxiErr", IrqAxiErr);
    expect_value("IrqCmdErr", IrqCmdErr);
    expect_value("IrqQuery", IrqQuery);
    expect_value("IrqFenceBit", 1 << IrqFence);
    expect_value("IrqAxiErrBit", 1 << IrqAxiErr);
    expect_value("IrqCmdErrBit", 1 << IrqCmdErr);
    expect_value("IrqQueryBit", 1 << IrqQuery);
    expect_value("PwrBankShift", PwrBankShift);
    expect_value("PwrUnitShift", PwrUnitShift);
    expect_value("PwrBankMask", 32'hFF << PwrBankShift);
    expect_value("PwrUnitMask", ((1 << NumPwrUnits) - 1) << PwrUnitShift);
    expect_value("PWR_CMD", 1 << (PwrUnitShift + 32'(PWR_CMD)));
    expect_value("PWR_META", 1 << (PwrUnitShift + 32'(PWR_META)));
    expect_value("PWR_HIZ", 1 << (PwrUnitShift + 32'(PWR_HIZ)));
    expect_value("PWR_TILE", 1 << (PwrUnitShift + 32'(PWR_TILE)));
    expect_value("PWR_JOIN", 1 << (PwrUnitShift + 32'(PWR_JOIN)));
    expect_value("PWR_DS", 1 << (PwrUnitShift + 32'(PWR_DS)));
    expect_value("PWR_CLEAR", 1 << (PwrUnitShift + 32'(PWR_CLEAR)));
    expect_value("PWR_AXI", 1 << (PwrUnitShift + 32'(PWR_AXI)));

    // ENUMS
    expect_value("CERR_OPCODE", 32'(CERR_OPCODE));
    expect_value("CERR_RESERVED", 32'(CERR_RESERVED));
    expect_value("CERR_FIELD", 32'(CERR_FIELD));
    expect_value("CERR_NO_SURFACE", 32'(CERR_NO_SURFACE));
    expect_value("CERR_UNSUPPORTED", 32'(CERR_UNSUPPORTED));
    expect_value("CERR_OVERFLOW", 32'(CERR_OVERFLOW));
    expect_value("STR_TILE", 32'(STR_TILE));
    expect_value("STR_META", 32'(STR_META));
    expect_value("STR_CLEAR", 32'(STR_CLEAR));
    expect_value("STR_QUERY", 32'(STR_QUERY));
    expect_value("PERF_TILES_IN", 32'(PERF_TILES_IN));
    expect_value("PERF_TILES_REJECT", 32'(PERF_TILES_REJECT));
    expect_value("PERF_TILES_ACCEPT", 32'(PERF_TILES_ACCEPT));
    expect_value("PERF_TILES_FINE", 32'(PERF_TILES_FINE));
    expect_value("PERF_PACKETS", 32'(PERF_PACKETS));
    expect_value("PERF_SAMPLES_TEST", 32'(PERF_SAMPLES_TEST));
    expect_value("PERF_SAMPLES_PASS", 32'(PERF_SAMPLES_PASS));
    expect_value("PERF_QUADS_LATE", 32'(PERF_QUADS_LATE));
    expect_value("PERF_BUSY_CYCLES", 32'(PERF_BUSY_CYCLES));
    expect_value("PERF_STALL_CYCLES", 32'(PERF_STALL_CYCLES));
    expect_value("PERF_RD_BYTES_TILE", 32'(PERF_RD_BYTES_TILE));
    expect_value("PERF_WR_BYTES_TILE", 32'(PERF_WR_BYTES_TILE));
    expect_value("PERF_RD_BYTES_META", 32'(PERF_RD_BYTES_META));
    expect_value("PERF_WR_BYTES_META", 32'(PERF_WR_BYTES_META));
    expect_value("PERF_RD_BYTES_CLR", 32'(PERF_RD_BYTES_CLR));
    expect_value("PERF_WR_BYTES_CLR", 32'(PERF_WR_BYTES_CLR));
    expect_value("PERF_WR_BYTES_QRY", 32'(PERF_WR_BYTES_QRY));
    expect_value("NumPerf", NumPerf);

    // COMMANDS
    expect_value("OP_NOP", 32'(OP_NOP));
    expect_value("OP_SET_DEPTH_SURFACE", 32'(OP_SET_DEPTH_SURFACE));
    expect_value("OP_CLEAR_DEPTH", 32'(OP_CLEAR_DEPTH));
    expect_value("OP_SET_DEPTH_STATE", 32'(OP_SET_DEPTH_STATE));
    expect_value("OP_DRAW_BEGIN", 32'(OP_DRAW_BEGIN));
    expect_value("OP_DECOMPRESS", 32'(OP_DECOMPRESS));
    expect_value("OP_RESUMMARIZE", 32'(OP_RESUMMARIZE));
    expect_value("OP_QUERY_BEGIN", 32'(OP_QUERY_BEGIN));
    expect_value("OP_QUERY_END", 32'(OP_QUERY_END));
    expect_value("OP_FLUSH", 32'(OP_FLUSH));
    expect_value("LenNop", LenNop);
    expect_value("LenSetDepthSurface", LenSetDepthSurface);
    expect_value("LenClearDepth", LenClearDepth);
    expect_value("LenSetDepthState", LenSetDepthState);
    expect_value("LenDrawBegin", LenDrawBegin);
    expect_value("LenDecompress", LenDecompress);
    expect_value("LenResummarize", LenResummarize);
    expect_value("LenQueryBegin", LenQueryBegin);
    expect_value("LenQueryEnd", LenQueryEnd);
    expect_value("LenFlush", LenFlush);
    expect_value("CMP_NEVER", 32'(CMP_NEVER));
    expect_value("CMP_LESS", 32'(CMP_LESS));
    expect_value("CMP_EQUAL", 32'(CMP_EQUAL));
    expect_value("CMP_LEQUAL", 32'(CMP_LEQUAL));
    expect_value("CMP_GREATER", 32'(CMP_GREATER));
    expect_value("CMP_NOTEQUAL", 32'(CMP_NOTEQUAL));
    expect_value("CMP_GEQUAL", 32'(CMP_GEQUAL));
    expect_value("CMP_ALWAYS", 32'(CMP_ALWAYS));
    expect_value("SOP_KEEP", 32'(SOP_KEEP));
    expect_value("SOP_ZERO", 32'(SOP_ZERO));
    expect_value("SOP_REPLACE", 32'(SOP_REPLACE));
    expect_value("SOP_INCR_SAT", 32'(SOP_INCR_SAT));
    expect_value("SOP_DECR_SAT", 32'(SOP_DECR_SAT));
    expect_value("SOP_INVERT", 32'(SOP_INVERT));
    expect_value("SOP_INCR_WRAP", 32'(SOP_INCR_WRAP));
    expect_value("SOP_DECR_WRAP", 32'(SOP_DECR_WRAP));
    expect_value("BLK_CLEARED", 32'(BLK_CLEARED));
    expect_value("BLK_QUARTER", 32'(BLK_QUARTER));
    expect_value("BLK_HALF", 32'(BLK_HALF));
    expect_value("BLK_RAW", 32'(BLK_RAW));

    // FIELD POSITIONS
    surface_word = '0;
    surface_word[3] = 1'b1;
    expect_value("FieldStateDepthWrite", surface_word);
    expect_value("FieldStateBounds", 32'h10);
    expect_value("FieldStateClamp", 32'h20);
    expect_value("FieldStateStencil", 32'h40);
    expect_value("FieldDrawLateZ", 32'h100);
    expect_value("FieldDrawExport", 32'h200);

    // METADATA ENTRY
    for (int trial = 0; trial < 64; trial++) begin
      entry = meta_entry_t'({$urandom, $urandom});
      checks += 4;
      if (cz_header_meta_field(64'(entry), 0, 0) != 32'(entry.zmin)) errors++;
      if (cz_header_meta_field(64'(entry), 1, 0) != 32'(entry.zmax)) errors++;
      for (int block = 0; block < MaxBlocks; block++) begin
        if (cz_header_meta_field(64'(entry), 2, block) != 32'(entry.state[block])) errors++;
      end
      if (cz_header_meta_field(64'(entry), 3, 0) != 32'(entry.stencil_cleared)) errors++;
    end

    $display("register header: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "register header disagrees with the package");
    $display("TEST PASSED");
    $finish;
  end

endmodule
