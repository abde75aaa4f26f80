// Random depth and stencil state, then a few random triangles as one draw
task automatic queue_random_draw(cz_model_flow flow, cz_scene shapes, int unsigned draw_id,
                                 int unsigned layers, int unsigned max_triangles = 5);
  depth_state_t state;
  cz_triangle_t triangle;
  state = cz_ref_model::make_state(flow.model.surface.fmt, cmp_e'($urandom_range(7)),
                                   $urandom_range(3) != 0);
  if ($urandom_range(2) == 0) begin
    state.depth_func  = CMP_LESS;
    state.depth_write = 1;
  end
  state.stencil_enable = 1;
  state.front = random_face();
  state.back = random_face();
  flow.set_state(state);
  flow.draw_begin(draw_id);
  repeat ($urandom_range(1, max_triangles)) begin
    triangle = shapes.random_triangle($urandom_range(layers - 1));
    triangle.back_facing = $urandom_range(1);
    void'(flow.raster.draw_triangle(triangle, draw_id));
  end
  flow.raster.end_draw(draw_id);
  flow.send();
endtask

class cz_query_check;
  localparam cz_addr_t ResultBase = 40'h05_0000_0000;

  cz_env env;
  cz_model_flow flow;
  int unsigned results_seen;  // model results already compared
  int unsigned next_result;
  bit [31:0] command_errors;
  bit [NumQuerySlots-1:0] done_slots;

  function new(cz_env env, cz_model_flow flow);
    this.env  = env;
    this.flow = flow;
  endfunction

  // Every result goes to its own place, framed by a pattern that must survive
  function cz_addr_t new_result_address();
    cz_addr_t address;
    address = ResultBase + next_result * 64 + (next_result % 4) * 8;
    next_result++;
    for (int unsigned i = 0; i < 24; i++) env.mem.write_byte(address - 8 + i, 8'hA5);
    return address;
  endfunction

  task begin_slot(int unsigned slot);
    bit [31:0] words[$];
    cz_ref_model::encode_query_begin(words, slot);
    flow.command(words);
    done_slots[slot] = 1'b0;
  endtask

  task end_slot(int unsigned slot);
    bit [31:0] words[$];
    cz_ref_model::encode_query_end(words, slot, new_result_address());
    flow.command(words);
    done_slots[slot] = 1'b1;
  endtask

  // The command goes through the model too, so its state stays in step
  task expect_field_error(string what, bit [31:0] words[$]);
    bit [31:0] count;
    longint unsigned waited;
    flow.command(words);
    command_errors++;
    waited = 0;
    do begin
      env.wait_cycles(8);
      waited += 8;
      env.read_reg(RegCmdErrCount, count);
    end while (count != command_errors && waited < 50_000);
    env.check(count == command_errors, $sformatf(
              "%s: CMD_ERR_COUNT %0d, expected %0d", what, count, command_errors));
    env.expect_reg(RegCmdErrInfo, {1'b1, 19'h0, CERR_FIELD, words[0][31:24]}, '1, {
                   what, ": CMD_ERR_INFO"});
    env.expect_reg(RegIrqStatus, 32'h4, 32'h4, {what, ": IRQ_STATUS[2]"});
    env.write_reg(RegIrqStatus, 32'h4);
    env.expect_reg(RegCmdErrInfo, 0, '1, {what, ": CMD_ERR_INFO after clearing"});
  endtask

  // Waits for QUERY_DONE, then compares every new result with the model
  task check_results(longint unsigned max_cycles = 100_000);
    bit [31:0] done;
    longint unsigned waited;
    cz_addr_t address;
    bit [63:0] value;
    int unsigned changed;
    string around;
    flow.wait_model();
    waited = 0;
    do begin
      env.read_reg(RegQueryDone, done);
      if (done[NumQuerySlots-1:0] == done_slots) break;
      env.wait_cycles(16);
      waited += 16;
    end while (waited < max_cycles);
    env.check(done[NumQuerySlots-1:0] == done_slots, $sformatf(
              "QUERY_DONE %02h, expected %02h", done, done_slots));
    env.check(done[31:NumQuerySlots] == 0, $sformatf("QUERY_DONE %08h has high bits", done));
    env.check(flow.model.query_value.size() == next_result, $sformatf(
              "model finished %0d queries, %0d ended", flow.model.query_value.size(), next_result));

    while (results_seen < flow.model.query_value.size()) begin
      address = flow.model.query_result_address[results_seen];
      value = env.mem.read_word64(address);
      env.check(value == flow.model.query_value[results_seen], $sformatf(
                "query %0d of slot %0d at %010h: %0d passed samples, expected %0d",
                results_seen,
                flow.model.query_result_slot[results_seen],
                address,
                value,
                flow.model.query_value[results_seen]
                ));
      changed = 0;
      around = "";
      for (int unsigned i = 0; i < 24; i++) begin
        if (i >= 8 && i < 16) continue;
        if (env.mem.read_byte(address - 8 + i) != 8'hA5) changed++;
        around = $sformatf("%s %02h", around, env.mem.read_byte(address - 8 + i));
      end
      env.check(changed == 0, $sformatf(
                "query %0d at %010h: %0d bytes next to the result changed, bytes -8..-1 and 8..15:%s",
                results_seen, address, changed, around));
      results_seen++;
    end
  endtask
endclass

task automatic test_queries(cz_env env);
  cz_model_flow flow;
  cz_scene shapes;
  cz_query_check queries;
  bit [31:0] words[$];
  bit [NumQuerySlots-1:0] active;
  int unsigned draw_id;
  int unsigned slot;
  longint unsigned rises;
  flow = new(env, "queries");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 1313));
  flow.start_checker();
  queries = new(env, flow);
  draw_id = 0;

  flow.set_surface(80, 48, 2, MSAA_2X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h40);
  shapes = new(80, 48, 2, MSAA_2X, FMT_D24);
  shapes.min_side = 8.0;
  shapes.max_side = 64.0;
  shapes.min_depth = 0.0;
  shapes.max_depth = 1.0;
  env.write_reg(RegIrqEnable, 32'h8);

  // ERRORS OF THE QUERY COMMANDS
  cz_ref_model::encode_query_end(words, 5, cz_query_check::ResultBase);
  queries.expect_field_error("QUERY_END of an idle slot", words);
  queries.begin_slot(1);
  cz_ref_model::encode_query_begin(words, 1);
  queries.expect_field_error("QUERY_BEGIN of an active slot", words);
  cz_ref_model::encode_query_end(words, 1, cz_query_check::ResultBase + 4);
  queries.expect_field_error("QUERY_END at a 4-byte address", words);
  cz_ref_model::encode_query_end(words, 1, cz_query_check::ResultBase + 2);
  queries.expect_field_error("QUERY_END at a 2-byte address", words);
  queries.end_slot(1);
  queries.check_results();

  // SLOTS AROUND RANDOM DRAWS
  // Slots end and begin again right behind draws whose tiles are still queued,
  // so each QUERY_BEGIN meets a result that is not written yet.
  for (int round = 0; round < 6; round++) begin
    active = NumQuerySlots'($urandom_range(1, (1 << NumQuerySlots) - 1));
    for (slot = 0; slot < NumQuerySlots; slot++) if (active[slot]) queries.begin_slot(slot);
    for (int draw = 0; draw < 5; draw++) begin
      draw_id = (draw_id + 1) % 256;
      queue_random_draw(flow, shapes, draw_id, 2);
      for (slot = 0; slot < NumQuerySlots; slot++) begin
        if ($urandom_range(3) != 0) continue;
        if (active[slot]) begin
          queries.end_slot(slot);
          if ($urandom_range(1) == 0) queries.begin_slot(slot);
          else active[slot] = 1'b0;
        end else begin
          queries.begin_slot(slot);
          active[slot] = 1'b1;
        end
      end

      // An active slot begun again while its draws are in flight
      if (draw == 2 && active != 0) begin
        do slot = $urandom_range(NumQuerySlots - 1); while (!active[slot]);
        cz_ref_model::encode_query_begin(words, slot);
        queries.expect_field_error("QUERY_BEGIN of a slot with draws in flight", words);
      end
    end
    for (slot = 0; slot < NumQuerySlots; slot++) if (active[slot]) queries.end_slot(slot);
    if (round % 2 == 1) flow.flush_and_wait();
    queries.check_results();
  end

  // QUERY_DONE CLEARED BY QUERY_BEGIN AND THE INTERRUPT
  env.expect_reg(RegIrqStatus, 32'h8, 32'h8, "IRQ_STATUS[3] after the queries");
  env.check(env.irq.level, "irq_o low with IRQ_STATUS[3] set and enabled");
  rises = env.irq.rises;
  env.write_reg(RegIrqStatus, 32'h8);
  env.expect_reg(RegIrqStatus, 32'h0, 32'h8, "IRQ_STATUS[3] after clearing");
  queries.begin_slot(6);
  queries.check_results();
  queries.end_slot(6);
  queries.check_results();
  env.check(env.irq.rises > rises, "no interrupt for the last query");
  env.write_reg(RegIrqStatus, 32'h8);
  env.write_reg(RegIrqEnable, 32'h0);
  flow.decompress_and_check(0, 2);
  flow.finish();
endtask
`CZ_TEST(queries)
