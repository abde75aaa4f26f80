class cz_cmd_error_check;
  cz_env env;
  bit [31:0] fence = 32'h5000_0000;
  bit [31:0] errors;  // expected CMD_ERR_COUNT

  function new(cz_env env);
    this.env = env;
  endfunction

  // A FLUSH behind the command shows the decoder has passed it, and the exact
  // count shows the dropped words were not decoded as commands.
  task expect_error(string what, cz_words_t words, cmd_err_e code, bit [7:0] opcode);
    fence++;
    env.push_cmd(words);
    env.cmd_flush(fence);
    env.wait_fence(fence, 20_000);
    errors++;
    env.expect_reg(RegCmdErrInfo, {1'b1, 19'h0, code, opcode}, '1, {what, ": CMD_ERR_INFO"});
    env.expect_reg(RegCmdErrCount, errors, '1, {what, ": CMD_ERR_COUNT"});
    env.expect_reg(RegIrqStatus, 32'h4, 32'h4, {what, ": IRQ_STATUS[2]"});
    env.write_reg(RegIrqStatus, 32'h0000_0005);
    env.expect_reg(RegCmdErrInfo, 0, '1, {what, ": CMD_ERR_INFO after clearing"});
  endtask

  task expect_clean(string what, cz_words_t words);
    fence++;
    env.push_cmd(words);
    env.cmd_flush(fence);
    env.wait_fence(fence, 20_000);
    env.expect_reg(RegCmdErrCount, errors, '1, {what, ": CMD_ERR_COUNT"});
    env.expect_reg(RegIrqStatus, 0, 32'h4, {what, ": IRQ_STATUS[2]"});
    env.write_reg(RegIrqStatus, 32'h0000_0001);
  endtask

  function cz_words_t set_bit(cz_words_t words, int unsigned word, int unsigned bit_index);
    words[word][bit_index] = 1'b1;
    return words;
  endfunction

  function cz_words_t set_field(cz_words_t words, int unsigned word, int unsigned low,
                                int unsigned width, bit [31:0] value);
    for (int i = 0; i < width; i++) words[word][low+i] = value[i];
    return words;
  endfunction
endclass

task automatic test_cmd_errors(cz_env env);
  localparam cz_addr_t DepthBase = 40'h01_0000_0000;
  localparam cz_addr_t StencilBase = 40'h02_0000_0000;
  localparam cz_addr_t MetaBase = 40'h03_0000_0000;
  localparam cz_addr_t QueryAddr = 40'h04_0000_0040;
  cz_cmd_error_check errs = new(env);
  cz_words_t surface;
  cz_words_t state;
  cz_words_t words;
  depth_state_t depth_state;
  bit [31:0] data;
  bit [31:0] space;
  bit slverr;

  surface = env.words_set_surface(DepthBase, StencilBase, MetaBase, 64, 64, 2, MSAA_1X, FMT_D24,
                                  32'hEE00_0000, 8'h00);
  depth_state = '0;
  depth_state.depth_func = CMP_LESS;
  depth_state.depth_write = 1'b1;
  depth_state.bounds_max = 32'hEE00_0000;
  depth_state.clamp_max = 32'hEE00_0000;
  depth_state.front.func = CMP_ALWAYS;
  depth_state.front.read_mask = 8'hFF;
  depth_state.front.write_mask = 8'hFF;
  depth_state.back = depth_state.front;
  state = env.words_set_state(depth_state);

  // NOP AND FLUSH
  errs.expect_error("NOP bit 0", '{32'h0000_0001}, CERR_RESERVED, OP_NOP);
  errs.expect_error("NOP bit 23", '{32'h0080_0000}, CERR_RESERVED, OP_NOP);
  errs.expect_error("FLUSH bit 5", errs.set_bit(env.words_flush(32'hEE00_0000), 0, 5),
                    CERR_RESERVED, OP_FLUSH);
  errs.expect_clean("NOP", env.words_nop());

  // NO SURFACE YET
  errs.expect_error("CLEAR_DEPTH without surface", env.words_clear(1, 1, 32'hEE00_0000, 0),
                    CERR_NO_SURFACE, OP_CLEAR_DEPTH);
  errs.expect_error("DRAW_BEGIN without surface", env.words_draw_begin(8'd3), CERR_NO_SURFACE,
                    OP_DRAW_BEGIN);
  errs.expect_error("DECOMPRESS without surface", env.words_decompress(8'd0), CERR_NO_SURFACE,
                    OP_DECOMPRESS);

  // SET_DEPTH_SURFACE
  errs.expect_error("surface MSAA 3", errs.set_field(surface, 0, 8, 2, 3), CERR_FIELD,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w0 bit 11", errs.set_bit(surface, 0, 11), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w0 bit 23", errs.set_bit(surface, 0, 23), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w1 bit 28", errs.set_bit(surface, 1, 28), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w2 bit 31", errs.set_bit(surface, 2, 31), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w3 bit 29", errs.set_bit(surface, 3, 29), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface width 0", errs.set_field(surface, 4, 0, 13, 0), CERR_FIELD,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface width 4097", errs.set_field(surface, 4, 0, 13, 4097), CERR_FIELD,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface width 8191", errs.set_field(surface, 4, 0, 13, 8191), CERR_FIELD,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface height 0", errs.set_field(surface, 4, 16, 13, 0), CERR_FIELD,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface height 4097", errs.set_field(surface, 4, 16, 13, 4097), CERR_FIELD,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w4 bit 13", errs.set_bit(surface, 4, 13), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w4 bit 31", errs.set_bit(surface, 4, 31), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  errs.expect_error("surface w6 bit 8", errs.set_bit(surface, 6, 8), CERR_RESERVED,
                    OP_SET_DEPTH_SURFACE);
  env.expect_reg(RegStatus, 32'h0000_0000, 32'h0000_0010, "no surface after malformed ones");

  // SET_DEPTH_STATE
  errs.expect_error("state w0 bit 7", errs.set_bit(state, 0, 7), CERR_RESERVED, OP_SET_DEPTH_STATE);
  errs.expect_error("state w0 bit 23", errs.set_bit(state, 0, 23), CERR_RESERVED,
                    OP_SET_DEPTH_STATE);
  errs.expect_error("state w5 bit 12", errs.set_bit(state, 5, 12), CERR_RESERVED,
                    OP_SET_DEPTH_STATE);
  errs.expect_error("state w5 bit 24", errs.set_bit(state, 5, 24), CERR_RESERVED,
                    OP_SET_DEPTH_STATE);
  errs.expect_error("state w6 bit 16", errs.set_bit(state, 6, 16), CERR_RESERVED,
                    OP_SET_DEPTH_STATE);
  errs.expect_error("state w7 bit 15", errs.set_bit(state, 7, 15), CERR_RESERVED,
                    OP_SET_DEPTH_STATE);
  errs.expect_error("state w8 bit 31", errs.set_bit(state, 8, 31), CERR_RESERVED,
                    OP_SET_DEPTH_STATE);
  errs.expect_clean("state", state);

  // QUERIES
  errs.expect_error("QUERY_BEGIN bit 3", errs.set_bit(env.words_query_begin(3'd2), 0, 3),
                    CERR_RESERVED, OP_QUERY_BEGIN);
  errs.expect_error("QUERY_END of an idle slot", env.words_query_end(3'd2, QueryAddr), CERR_FIELD,
                    OP_QUERY_END);
  errs.expect_clean("QUERY_BEGIN", env.words_query_begin(3'd2));
  errs.expect_error("QUERY_BEGIN of an active slot", env.words_query_begin(3'd2), CERR_FIELD,
                    OP_QUERY_BEGIN);
  errs.expect_error("QUERY_END bit 3", errs.set_bit(env.words_query_end(3'd2, QueryAddr), 0, 3),
                    CERR_RESERVED, OP_QUERY_END);
  errs.expect_error("QUERY_END bit 15", errs.set_bit(env.words_query_end(3'd2, QueryAddr), 0, 15),
                    CERR_RESERVED, OP_QUERY_END);
  errs.expect_error("QUERY_END address 4", env.words_query_end(3'd2, QueryAddr + 4), CERR_FIELD,
                    OP_QUERY_END);
  env.mem.write_word64(QueryAddr, 64'hA5A5_A5A5_A5A5_A5A5);
  errs.expect_clean("QUERY_END", env.words_query_end(3'd2, QueryAddr));
  regs_wait_for(env, RegQueryDone, 32'h4, 32'hFF, 5_000, "QUERY_DONE of slot 2");
  env.check(env.mem.read_word64(QueryAddr) == 0, $sformatf(
            "query with no draws wrote 0x%016h", env.mem.read_word64(QueryAddr)));
  env.expect_reg(RegIrqStatus, 32'h8, 32'h8, "IRQ_STATUS[3] after the query");
  env.write_reg(RegIrqStatus, 32'h0000_0008);

  // WITH A SURFACE
  errs.expect_clean("SET_DEPTH_SURFACE", surface);
  env.expect_reg(RegStatus, 32'h0000_0010, 32'h0000_FF10, "surface set, no context");
  errs.expect_error("CLEAR_DEPTH neither plane", env.words_clear(0, 0, 32'hEE00_0000, 0),
                    CERR_FIELD, OP_CLEAR_DEPTH);
  errs.expect_error("CLEAR_DEPTH bit 2", errs.set_bit(env.words_clear(1, 1, 0, 0), 0, 2),
                    CERR_RESERVED, OP_CLEAR_DEPTH);
  errs.expect_error("CLEAR_DEPTH bit 16", errs.set_bit(env.words_clear(1, 1, 0, 0), 0, 16),
                    CERR_RESERVED, OP_CLEAR_DEPTH);
  // Late Z and depth export are accepted, and each draw retires on its end-of-draw beat
  env.cmd_draw_begin(8'd4, 1'b1, 1'b0);
  env.end_draw(8'd4);
  errs.expect_clean("DRAW_BEGIN late Z", env.words_nop());
  env.cmd_draw_begin(8'd5, 1'b0, 1'b1);
  env.end_draw(8'd5);
  errs.expect_clean("DRAW_BEGIN depth export", env.words_nop());
  env.cmd_draw_begin(8'd6, 1'b1, 1'b1);
  env.end_draw(8'd6);
  errs.expect_clean("DRAW_BEGIN late Z and depth export", env.words_nop());
  errs.expect_error("DRAW_BEGIN bit 10", errs.set_bit(env.words_draw_begin(8'd4), 0, 10),
                    CERR_RESERVED, OP_DRAW_BEGIN);
  env.expect_reg(RegStatus, 32'h0000_0000, 32'h0000_FF00, "no context after the draws");
  errs.expect_error("DECOMPRESS layer 2 of 2", env.words_decompress(8'd2), CERR_FIELD,
                    OP_DECOMPRESS);
  errs.expect_error("DECOMPRESS layer 255", env.words_decompress(8'd255), CERR_FIELD,
                    OP_DECOMPRESS);
  errs.expect_error("DECOMPRESS bit 8", errs.set_bit(env.words_decompress(8'd0), 0, 8),
                    CERR_RESERVED, OP_DECOMPRESS);
  errs.expect_error("RESUMMARIZE layer 2 of 2", env.words_resummarize(8'd2), CERR_FIELD,
                    OP_RESUMMARIZE);

  // UNKNOWN OPCODES DROP ONLY THE HEADER
  errs.expect_error("opcode 0x0A", '{32'h0A00_0000}, CERR_OPCODE, 8'h0A);
  errs.expect_error("opcode 0xFF", '{32'hFF12_3456}, CERR_OPCODE, 8'hFF);
  errs.expect_error("opcode 0x80 before a NOP", '{32'h8000_0000, 32'h0000_0000}, CERR_OPCODE,
                    8'h80);

  // The draw stays open, so no FLUSH can follow it here
  env.push_cmd('{32'h0B00_0000, 32'h0400_0001});
  errs.errors++;
  for (int i = 0; i < 100; i++) begin
    env.read_reg(RegStatus, data);
    if (data[15:8] != 0) break;
    env.wait_cycles(10);
  end
  env.check($countones(data[15:8]) == 1, $sformatf(
            "the draw behind opcode 0x0B: STATUS 0x%08h, expected one context", data));
  env.expect_reg(RegCmdErrInfo, {1'b1, 19'h0, CERR_OPCODE, 8'h0B}, '1,
                 "opcode 0x0B before DRAW_BEGIN: CMD_ERR_INFO");
  env.expect_reg(RegCmdErrCount, errs.errors, '1, "opcode 0x0B before DRAW_BEGIN: CMD_ERR_COUNT");
  env.write_reg(RegIrqStatus, 32'h0000_0004);

  // OVERFLOW
  // The open draw holds the FLUSH, so the FIFO fills behind it
  errs.fence++;
  env.cmd_flush(errs.fence);
  env.wait_cycles(20);
  env.read_reg(RegCmdSpace, space);
  for (int i = 0; i < space; i++) begin
    env.apb.write(RegCmdPush, 32'h0000_0000, slverr);
    env.check(!slverr, $sformatf("push %0d of %0d into free space got PSLVERR", i, space));
  end
  env.expect_reg(RegCmdSpace, 0, '1, "CMD_SPACE when full");
  env.expect_reg(RegStatus, 32'h0000_0004, 32'h0000_0006, "STATUS full, not empty");
  env.apb.write(RegCmdPush, 32'h0000_0000, slverr);
  env.check(slverr, "push into a full FIFO completed without PSLVERR");
  env.apb.write(RegCmdPush, 32'h0900_0000, slverr);
  env.check(slverr, "second push into a full FIFO completed without PSLVERR");
  errs.errors += 2;
  env.expect_reg(RegCmdErrInfo, {1'b1, 19'h0, CERR_OVERFLOW, 8'h00}, '1, "overflow CMD_ERR_INFO");
  env.expect_reg(RegCmdErrCount, errs.errors, '1, "overflow CMD_ERR_COUNT");
  env.expect_reg(RegIrqStatus, 32'h4, 32'h4, "overflow IRQ_STATUS[2]");
  env.end_draw(8'd1);
  env.wait_fence(errs.fence, 20_000);
  regs_wait_for(env, RegCmdSpace, CmdFifoDepth, '1, 5_000, "FIFO drains after the draw ends");
  env.expect_reg(RegStatus, 32'h0000_0002, 32'h0000_FF07, "idle, empty, no context");
  env.write_reg(RegIrqStatus, 32'h0000_0005);
  errs.expect_clean("NOP after overflow", env.words_nop());
endtask
`CZ_TEST(cmd_errors)
