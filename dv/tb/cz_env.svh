class cz_tile_packets;
  tile_t   tile;
  packet_t packets[$];
endclass

class cz_env;
  cz_env_cfg cfg;
  cz_apb_driver apb;
  cz_axi_mem mem;
  cz_irq_monitor irq;
  cz_tile_driver driver;
  cz_result_monitor monitor;
  cz_shader_model shader_model;
  cz_packet_registry registry;  // every packet sent, for the shader's checks

  // STREAMS
  mailbox #(tile_t) tiles;  // sent in order
  mailbox #(packet_t) packets;  // sent in order
  mailbox #(hiz_out_t) hiz_answers;  // in arrival order
  mailbox #(result_t) results;  // in arrival order

  mailbox #(cz_shader_return) shader_returns;  // in return order

  // With auto_packets set, on_hiz releases the packets given to add_tile
  bit auto_packets = 1'b1;
  longint unsigned checks_passed;

  virtual cz_ctrl_if ctrl;
  virtual cz_shader_if shader;
  local cz_tile_packets pending[$];
  local semaphore command_lock;

  cz_qchannel_model qchannel;  // SoC power controller on the Q-channel

  function new(virtual cz_ctrl_if ctrl, virtual cz_apb_if apb_vif, virtual cz_axi_if axi_vif,
               virtual cz_tile_if tile_vif, virtual cz_packet_if packet_vif,
               virtual cz_shader_if shader_vif, int unsigned seed);
    this.ctrl = ctrl;
    shader = shader_vif;
    cfg = new();
    cfg.seed = seed;
    apb = new(apb_vif);
    mem = new(axi_vif, cfg);
    irq = new(ctrl);
    driver = new(tile_vif, packet_vif, cfg);
    monitor = new(tile_vif, packet_vif, cfg);
    tiles = driver.tiles;
    packets = driver.packets;
    results = monitor.results;
    registry = new();
    shader_model = new(shader_vif, cfg, registry);
    shader_returns = shader_model.returns;
    hiz_answers = new();
    command_lock = new(1);
    qchannel = new(ctrl, apb_vif, axi_vif, tile_vif, packet_vif, shader_vif, mem, seed);
  endfunction

  task start();
    ctrl.cb.rst_n  <= 1'b0;
    ctrl.cb.qreq_n <= 1'b1;
    apb.idle();
    fork
      qchannel.run();
      mem.run();
      irq.run();
      driver.run();
      monitor.run();
      route_answers();
      shader_model.run();
      watch_commands();
    join_none
  endtask

  // Every word CMD_PUSH takes goes to the memory's write map, also when a test
  // pushes through the APB driver directly. Sampled on the falling edge, where
  // the access phase has settled.
  local task watch_commands();
    virtual cz_apb_if bus;
    bus = apb.vif;
    forever begin
      @(negedge ctrl.clk);
      if (ctrl.rst_n !== 1'b1) continue;
      if (bus.psel && bus.penable && bus.pready && bus.pwrite && bus.paddr == RegCmdPush &&
          !bus.pslverr)
        mem.take_push(bus.pwdata);
    end
  endtask

  // ===========================================================================
  // RESET
  // ===========================================================================
  // Callable at any time: inputs, pending packet lists and collected outputs
  // are dropped, and every component leaves its channel idle while rst_ni is low.
  task reset(int unsigned cycles = 16);
    if (cycles < 2) cycles = 2;
    if (!at_clock_edge()) @(ctrl.cb);
    ctrl.cb.rst_n  <= 1'b0;
    ctrl.cb.qreq_n <= 1'b1;
    repeat (cycles) `CZ_NEXT_EDGE(ctrl.cb)
    flush();
    ctrl.cb.rst_n <= 1'b1;
  endtask

  task reset_mid_traffic(int unsigned cycles = 16);
    reset(cycles);
  endtask

  function void flush();
    hiz_out_t answer;
    result_t  result;
    driver.flush();
    monitor.flush();
    shader_model.flush();
    registry.clear();
    while (hiz_answers.try_get(
        answer
    )) begin
    end
    pending.delete();
  endfunction

  task wait_cycles(longint unsigned cycles);
    repeat (cycles) `CZ_NEXT_EDGE(ctrl.cb)
  endtask

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  function void check(bit condition, string message);
    if (condition) checks_passed++;
    else tb_error(message);
  endfunction

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb.read(addr, data, slverr);
    check(!slverr, $sformatf("read of 0x%03h got PSLVERR", addr));
  endtask

  task write_reg(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    apb.write(addr, data, slverr);
    check(!slverr, $sformatf("write of 0x%08h to 0x%03h got PSLVERR", data, addr));
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    read_reg(addr, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s register 0x%03h: read 0x%08h, expected 0x%08h under mask 0x%08h",
          what,
          addr,
          data,
          expected,
          mask
          ));
  endtask

  // ===========================================================================
  // COMMANDS
  // ===========================================================================
  // Whole commands go in one piece even with several callers
  task push_cmd(cz_words_t words);
    int unsigned credit = 0;
    bit [31:0] space;
    bit slverr;
    command_lock.get();
    registry.take_command(words);
    foreach (words[i]) begin
      while (credit == 0) begin
        apb.read(RegCmdSpace, space, slverr);
        if (slverr || space > CmdFifoDepth)
          tb_error($sformatf("CMD_SPACE read 0x%08h, PSLVERR %0d", space, slverr));
        credit = slverr ? 0 : space;
        if (credit == 0) wait_cycles(4);
      end
      apb.write(RegCmdPush, words[i], slverr);
      if (slverr)
        tb_error($sformatf("CMD_PUSH of 0x%08h refused with %0d words of space", words[i], credit));
      credit--;
    end
    command_lock.put();
  endtask

  function cz_words_t words_nop();
    return '{{OP_NOP, 24'h0}};
  endfunction

  function cz_words_t words_set_surface(cz_addr_t depth_base, cz_addr_t stencil_base,
                                        cz_addr_t meta_base, int unsigned width,
                                        int unsigned height, int unsigned layers, msaa_e msaa,
                                        fmt_e fmt, bit [31:0] depth_clear, bit [7:0] stencil_clear);
    cz_words_t words;
    bit [7:0] last_layer = 8'(layers - 1);
    words.push_back({OP_SET_DEPTH_SURFACE, 13'h0, fmt, msaa, last_layer});
    words.push_back({4'h0, depth_base[39:12]});
    words.push_back({4'h0, stencil_base[39:12]});
    words.push_back({4'h0, meta_base[39:12]});
    words.push_back({3'h0, 13'(height), 3'h0, 13'(width)});
    words.push_back(depth_clear);
    words.push_back({24'h0, stencil_clear});
    return words;
  endfunction

  function cz_words_t words_clear(bit clear_depth, bit clear_stencil, bit [31:0] depth_value,
                                  bit [7:0] stencil_value);
    cz_words_t words;
    words.push_back({OP_CLEAR_DEPTH, 8'h0, stencil_value, 6'h0, clear_stencil, clear_depth});
    words.push_back(depth_value);
    return words;
  endfunction

  function bit [31:0] face_word0(stencil_face_t face);
    return {8'h0, face.ref_value, 4'h0, face.pass_op, face.zfail_op, face.fail_op, face.func};
  endfunction

  function bit [31:0] face_word1(stencil_face_t face);
    return {16'h0, face.write_mask, face.read_mask};
  endfunction

  function cz_words_t words_set_state(depth_state_t state);
    cz_words_t words;
    words.push_back({
                    OP_SET_DEPTH_STATE,
                    17'h0,
                    state.stencil_enable,
                    state.clamp_enable,
                    state.bounds_enable,
                    state.depth_write,
                    state.depth_func
                    });
    words.push_back(state.bounds_min);
    words.push_back(state.bounds_max);
    words.push_back(state.clamp_min);
    words.push_back(state.clamp_max);
    words.push_back(face_word0(state.front));
    words.push_back(face_word1(state.front));
    words.push_back(face_word0(state.back));
    words.push_back(face_word1(state.back));
    return words;
  endfunction

  function cz_words_t words_draw_begin(bit [7:0] draw_id, bit late_z = 1'b0,
                                       bit depth_export = 1'b0);
    return '{{OP_DRAW_BEGIN, 14'h0, depth_export, late_z, draw_id}};
  endfunction

  function cz_words_t words_decompress(bit [7:0] layer);
    return '{{OP_DECOMPRESS, 16'h0, layer}};
  endfunction

  function cz_words_t words_resummarize(bit [7:0] layer);
    return '{{OP_RESUMMARIZE, 16'h0, layer}};
  endfunction

  function cz_words_t words_query_begin(bit [2:0] slot);
    return '{{OP_QUERY_BEGIN, 21'h0, slot}};
  endfunction

  function cz_words_t words_query_end(bit [2:0] slot, cz_addr_t result_addr);
    return '{{OP_QUERY_END, result_addr[39:32], 13'h0, slot}, result_addr[31:0]};
  endfunction

  function cz_words_t words_flush(bit [31:0] fence);
    return '{{OP_FLUSH, 24'h0}, fence};
  endfunction

  task cmd_nop();
    push_cmd(words_nop());
  endtask

  task cmd_set_surface(cz_addr_t depth_base, cz_addr_t stencil_base, cz_addr_t meta_base,
                       int unsigned width, int unsigned height, int unsigned layers, msaa_e msaa,
                       fmt_e fmt, bit [31:0] depth_clear, bit [7:0] stencil_clear);
    push_cmd(words_set_surface(
             depth_base,
             stencil_base,
             meta_base,
             width,
             height,
             layers,
             msaa,
             fmt,
             depth_clear,
             stencil_clear
             ));
  endtask

  task cmd_clear(bit clear_depth, bit clear_stencil, bit [31:0] depth_value,
                 bit [7:0] stencil_value);
    push_cmd(words_clear(clear_depth, clear_stencil, depth_value, stencil_value));
  endtask

  task cmd_set_state(depth_state_t state);
    push_cmd(words_set_state(state));
  endtask

  task cmd_draw_begin(bit [7:0] draw_id, bit late_z = 1'b0, bit depth_export = 1'b0);
    push_cmd(words_draw_begin(draw_id, late_z, depth_export));
  endtask

  task cmd_decompress(bit [7:0] layer);
    push_cmd(words_decompress(layer));
  endtask

  task cmd_resummarize(bit [7:0] layer);
    push_cmd(words_resummarize(layer));
  endtask

  task cmd_query_begin(bit [2:0] slot);
    push_cmd(words_query_begin(slot));
  endtask

  task cmd_query_end(bit [2:0] slot, cz_addr_t result_addr);
    push_cmd(words_query_end(slot, result_addr));
  endtask

  task cmd_flush(bit [31:0] fence);
    push_cmd(words_flush(fence));
  endtask

  // Polls FENCE, so every FLUSH should carry a value FENCE does not hold yet
  task wait_fence(bit [31:0] fence, longint unsigned max_cycles = 100_000);
    bit [31:0] value;
    bit slverr;
    longint unsigned start = irq.cycles();
    forever begin
      apb.read(RegFence, value, slverr);
      if (!slverr && value == fence) return;
      if (irq.cycles() - start > max_cycles) begin
        tb_error(
            $sformatf(
            "fence 0x%08h not reached in %0d cycles, FENCE holds 0x%08h", fence, max_cycles, value
            ));
        return;
      end
      wait_cycles(8);
    end
  endtask

  // ===========================================================================
  // TILES AND PACKETS
  // ===========================================================================
  // The packets go out once the tile's answer is back and not REJECT
  function void add_tile(tile_t tile, packet_t tile_packets[$] = '{});
    cz_tile_packets entry;
    void'(tiles.try_put(tile));
    if (tile.end_of_draw) return;
    entry = new();
    entry.tile = tile;
    entry.packets = tile_packets;
    pending.push_back(entry);
    foreach (tile_packets[i]) registry.add(tile, tile_packets[i]);
  endfunction

  function void end_draw(bit [7:0] draw_id);
    tile_t tile = '0;
    tile.end_of_draw = 1'b1;
    tile.draw_id = draw_id;
    void'(tiles.try_put(tile));
  endfunction

  function int unsigned tiles_awaiting_answer();
    return pending.size();
  endfunction

  function void on_hiz(hiz_out_t answer);
    cz_tile_packets entry;
    if (!auto_packets) return;
    if (pending.size() == 0) begin
      tb_error($sformatf(
               "HiZ answer %s for draw %0d tile (%0d,%0d) layer %0d with no tile waiting",
               answer.answer.name(),
               answer.draw_id,
               answer.tile_x,
               answer.tile_y,
               answer.layer
               ));
      return;
    end
    entry = pending.pop_front();
    if (answer.draw_id != entry.tile.draw_id || answer.layer != entry.tile.layer ||
        answer.tile_x != entry.tile.tile_x || answer.tile_y != entry.tile.tile_y)
      tb_error($sformatf(
               "HiZ answer for draw %0d tile (%0d,%0d) layer %0d, expected draw %0d tile (%0d,%0d) layer %0d",
               answer.draw_id,
               answer.tile_x,
               answer.tile_y,
               answer.layer,
               entry.tile.draw_id,
               entry.tile.tile_x,
               entry.tile.tile_y,
               entry.tile.layer
               ));
    if (answer.answer == HIZ_REJECT) return;
    foreach (entry.packets[i]) void'(packets.try_put(entry.packets[i]));
  endfunction

  local task route_answers();
    hiz_out_t answer;
    forever begin
      monitor.answers.get(answer);
      on_hiz(answer);
      void'(hiz_answers.try_put(answer));
    end
  endtask

  task wait_results(longint unsigned count, longint unsigned max_cycles = 100_000);
    longint unsigned waited = 0;
    while (results.num() < count) begin
      if (waited >= max_cycles) begin
        tb_error($sformatf(
                 "%0d results after %0d cycles, expected %0d", results.num(), max_cycles, count));
        return;
      end
      `CZ_NEXT_EDGE(ctrl.cb)
      waited++;
    end
  endtask

  // ===========================================================================
  // Q-CHANNEL
  // ===========================================================================
  task q_request(output bit accepted, output bit denied,
                 input longint unsigned max_cycles = 10_000);
    longint unsigned waited = 0;
    qchannel.wait_run();
    if (!at_clock_edge()) @(ctrl.cb);
    ctrl.cb.qreq_n <= 1'b0;
    do begin
      `CZ_NEXT_EDGE(ctrl.cb)
      waited++;
    end while (ctrl.cb.qaccept_n && !ctrl.cb.qdeny && waited < max_cycles);
    accepted = !ctrl.cb.qaccept_n;
    denied   = ctrl.cb.qdeny;
    if (!accepted && !denied)
      tb_error($sformatf("Q-channel request neither accepted nor denied in %0d cycles", waited));

    ctrl.cb.qreq_n <= 1'b1;
    waited = 0;
    do begin
      `CZ_NEXT_EDGE(ctrl.cb)
      waited++;
    end while ((!ctrl.cb.qaccept_n || ctrl.cb.qdeny) && waited < max_cycles);
    if (!ctrl.cb.qaccept_n || ctrl.cb.qdeny)
      tb_error($sformatf("Q-channel did not return to run in %0d cycles", waited));
  endtask
endclass
