typedef class cz_axi_mem;
typedef class cz_qchannel_model;

// Hook for the checks a test wants at every accept, run while the block is quiesced
class cz_quiesce_check;
  virtual task at_accept(cz_qchannel_model qchannel);
  endtask
endclass

class cz_qchannel_model;
  typedef enum {
    QRun,
    QRequest,
    QStopped,
    QExit,
    QDenied,
    QContinue
  } q_state_e;

  virtual cz_ctrl_if ctrl;
  virtual cz_apb_if apb;
  virtual cz_axi_if axi;
  virtual cz_tile_if tile;
  virtual cz_packet_if packet;
  virtual cz_shader_if shader;
  cz_axi_mem mem;
  cz_quiesce_check accept_check;  // null for none
  cz_work_record record;  // commands and draws not yet seen to complete

  // Cycle after the rst_ni rise in which qaccept_no is first high with qreq_ni
  // high, two after the ports open (cycle 1 is the first with rst_ni high)
  localparam int unsigned ResetAcceptCycle = 6;

  // KNOBS
  int unsigned answer_limit = 4;  // cycles from a qreq_ni edge to deny, deny release or exit
  longint unsigned accept_limit = 100_000;  // cycles a request may wait for its answer
  int unsigned edge_phase_pct = 25;  // chance that qreq_ni changes exactly on a rising edge
  int unsigned min_gap = 20;  // random mode: cycles in Q_RUN before a request
  int unsigned max_gap = 600;
  int unsigned min_hold = 1;  // random mode: cycles quiesced or denied before qreq_ni rises
  int unsigned max_hold = 60;
  bit keep_request_in_reset = 1'b0;  // else qreq_ni rises with rst_ni, as the controller resets too

  // OBSERVED STATE
  q_state_e state;
  bit reset_active;
  longint unsigned sample_count;  // falling edges seen
  longint unsigned requests;
  longint unsigned accepts;
  longint unsigned denies;
  longint unsigned requests_cut_by_reset;
  longint unsigned fresh_requests;  // qreq_ni low when rst_ni rose
  longint unsigned cmd_pushes;  // CMD_PUSH words taken without PSLVERR
  longint unsigned violations;
  longint unsigned reset_exits;  // resets left with qreq_ni high, qaccept_no risen
  longint unsigned first_cycle_raises;  // resets left with qreq_ni low, raised in cycle 1
  int unsigned reset_accept_cycle;  // cycle of that rise after the last reset, 0 before it
  int unsigned reset_accept_first;  // the same after the first such reset of the run
  int unsigned reset_outputs_high;  // cycles of the last reset with qaccept_no or qdeny_o high
  int unsigned traffic_busy;  // random mode waits while a test pushes work

  // qreq_ni as driven
  local bit qreq_level;
  local realtime first_edge;  // first rising edge after the last change or reset release
  local bit qreq_at_edge;  // that change fell on a rising edge
  local bit qreq_sampled;  // qreq_ni at the last falling edge, for the controller rules
  local bit reset_exit_pending;  // out of reset with qreq_ni high, qaccept_no not yet high
  local realtime release_time;  // last rise of rst_ni
  local realtime qreq_rise_time;  // last rise of qreq_ni
  local realtime first_cycle_end;  // rising edge that ends cycle 1 after the last reset
  local bit answered;  // the block responded to the last change
  bit drain_decided;  // no deny came within the limit
  local bit tile_after_decision;
  local bit fresh_request;
  local bit axi_since_release;
  local bit write_since_request;  // an AXI write address taken since qreq_ni fell
  local bit request_queued;  // at the request, a command pending and no draw begun
  local bit request_open;  // at the request, a draw open and no command pending
  local longint unsigned pushes_at_request;
  local longint unsigned push_sample;
  local bit accepted_q;
  local bit denied_q;
  local bit active_q;
  local int unsigned cycles_out_of_reset;
  local bit timeout_reported;
  local bit random_on;
  local bit request_pending;  // random mode has chosen to request
  local cz_random rng;
  local realtime period;

  function new(virtual cz_ctrl_if ctrl, virtual cz_apb_if apb, virtual cz_axi_if axi,
               virtual cz_tile_if tile, virtual cz_packet_if packet, virtual cz_shader_if shader,
               cz_axi_mem mem, int unsigned seed);
    this.ctrl = ctrl;
    this.apb = apb;
    this.axi = axi;
    this.tile = tile;
    this.packet = packet;
    this.shader = shader;
    this.mem = mem;
    record = new();
    rng = new(seed, 32'h5143_4E4C);
    period = 2.222;
    qreq_level = 1'b1;
    qreq_sampled = 1'b1;
    state = QRun;
  endfunction

  function void violation(string message);
    violations++;
    tb_error($sformatf("Q-channel: %s", message));
  endfunction

  function bit quiesced();
    return state == QStopped;
  endfunction

  // From the request until the channel is back in Q_RUN
  function bit in_request();
    return request_pending || !qreq_level || state != QRun;
  endfunction

  // ===========================================================================
  // TIMING
  // ===========================================================================
  // Cycle j ends at the j-th rising edge after the first edge that follows the
  // qreq_ni change, so an output first seen in cycle j was changed by the edge
  // ending cycle j - 1. A change exactly on an edge is counted from the next
  // edge, which the synchronizer is sure to see.
  local function int cycles_since_change(realtime now);
    return int'((now + period / 2.0 - first_edge) / period);
  endfunction

  // One more when the edge of the change itself may have captured it
  local function int cycles_since_seen(realtime now);
    return qreq_at_edge ? cycles_since_change(now) + 1 : cycles_since_change(now);
  endfunction

  // ===========================================================================
  // MONITOR
  // ===========================================================================
  // Samples on the falling edge, where every synchronous signal has settled
  // for the coming rising edge.
  task run();
    fork
      monitor();
      watch_rises();
      random_requests();
    join_none
  endtask

  // The falling-edge samples cannot place a change within its cycle, so the
  // rises of rst_ni and qreq_ni are timed here
  local task watch_rises();
    fork
      forever begin
        @(posedge ctrl.rst_n);
        release_time = $realtime;
      end
      forever begin
        @(posedge ctrl.qreq_n);
        qreq_rise_time = $realtime;
      end
    join_none
  endtask

  local task monitor();
    bit accepted;
    bit denied;
    bit active;
    bit offered;
    bit push;
    forever begin
      @(negedge ctrl.clk);
      sample_count++;
      if (ctrl.rst_n !== 1'b1) begin
        if (ctrl.qreq_n !== qreq_level) adopt_drive();
        qreq_sampled = ctrl.qreq_n;
        on_reset();
        continue;
      end
      if (ctrl.qreq_n !== qreq_level) adopt_drive();
      if (!reset_active && ctrl.qreq_n !== qreq_sampled) check_controller(ctrl.qreq_n);
      qreq_sampled = ctrl.qreq_n;
      if (reset_active) on_release();
      else if (fresh_request && qreq_level && raised_in_first_cycle()) note_first_cycle_raise();
      cycles_out_of_reset++;

      if ($isunknown({ctrl.qaccept_n, ctrl.qdeny, ctrl.qactive})) begin
        violation($sformatf(
                  "qaccept_no %b qdeny_o %b qactive_o %b unknown",
                  ctrl.qaccept_n,
                  ctrl.qdeny,
                  ctrl.qactive
                  ));
        continue;
      end
      accepted = !ctrl.qaccept_n;
      denied = ctrl.qdeny;
      active = ctrl.qactive;
      offered = tile.tile_valid || packet.packet_valid || shader.return_valid;
      push = apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == RegCmdPush
          && !apb.pslverr;
      if (push) begin
        cmd_pushes++;
        push_sample = sample_count;
      end
      if (axi.aw_valid && axi.aw_ready) write_since_request = 1'b1;

      check_handshake(accepted, denied);
      check_active(active, offered);
      check_ports(accepted);
      accepted_q = accepted;
      denied_q   = denied;
      active_q   = active;

      if (push) record.push(apb.pwdata);
      if (apb.psel && apb.penable && apb.pready && !apb.pwrite && apb.paddr == RegFence
          && !apb.pslverr)
        record.fence_read(apb.prdata);
      if (tile.tile_valid && tile.tile_ready) record.tile_taken(tile.tile);
    end
  endtask

  // Both outputs low in every reset cycle, as the AMBA Low Power Interface requires
  local function void on_reset();
    if (!reset_active) begin
      reset_outputs_high = 0;
      reset_accept_cycle = 0;
    end
    if (ctrl.qaccept_n !== 1'b0 || ctrl.qdeny !== 1'b0) begin
      reset_outputs_high++;
      if (reset_outputs_high == 1)
        violation(
            $sformatf(
            "in reset qaccept_no is %b and qdeny_o %b, expected 0 and 0", ctrl.qaccept_n, ctrl.qdeny
            ));
    end
    if (!reset_active && in_request() && !reset_exit_pending) requests_cut_by_reset++;
    if (!reset_active && state == QStopped) cz_cover_pkg::cz_cover::hit("q_reset_stopped");
    if (!reset_active && state == QDenied) cz_cover_pkg::cz_cover::hit("q_reset_denied");
    if (!reset_active && state == QRequest) cz_cover_pkg::cz_cover::hit("q_reset_in_drain");
    if (!qreq_level && !keep_request_in_reset) begin
      ctrl.qreq_n  = 1'b1;
      qreq_level   = 1'b1;
      first_edge   = last_edge_time + period;
      qreq_at_edge = 1'b0;
      note_change();
    end
    reset_active = 1'b1;
    reset_exit_pending = 1'b0;
    record.reset();
    request_queued = 1'b0;
    request_open = 1'b0;
    accepted_q = 1'b1;
    denied_q = 1'b0;
    cycles_out_of_reset = 0;
    drain_decided = 1'b0;
    tile_after_decision = 1'b0;
    timeout_reported = 1'b0;
    state = qreq_level ? QExit : QStopped;
  endfunction

  // env.reset and env.q_request drive qreq_ni on a rising edge through the clocking block
  local function void adopt_drive();
    qreq_level   = ctrl.qreq_n;
    first_edge   = last_edge_time + period;
    qreq_at_edge = 1'b1;
    note_change();
  endfunction

  local function void note_change();
    answered = 1'b0;
    timeout_reported = 1'b0;
    if (qreq_level) return;
    requests++;
    write_since_request = 1'b0;
    drain_decided = 1'b0;
    tile_after_decision = 1'b0;
    fresh_request = 1'b0;
    pushes_at_request = cmd_pushes;
    sample_request();
  endfunction

  // Work the testbench knows to be in the block when qreq_ni falls
  local function void sample_request();
    request_queued = 1'b0;
    request_open   = 1'b0;
    if (reset_active || ctrl.rst_n !== 1'b1) return;
    request_queued = record.queued() && !record.draw_begun();
    request_open   = record.draw_open() && !record.queued();
    if (record.command_pending(OP_CLEAR_DEPTH))
      cz_cover_pkg::cz_cover::hit("q_request_during_clear");
    if (record.command_pending(OP_FLUSH)) cz_cover_pkg::cz_cover::hit("q_request_during_flush");
    if (record.command_pending(OP_DECOMPRESS))
      cz_cover_pkg::cz_cover::hit("q_request_during_decompress");
  endfunction

  // The block leaves reset in Q_STOPPED when qreq_ni is low, and in Q_EXIT
  // otherwise, from which qaccept_no rises in cycle ResetAcceptCycle
  local function void on_release();
    reset_active = 1'b0;
    first_cycle_end = last_edge_time + period;
    if (qreq_level && raised_in_first_cycle()) first_cycle_raises++;
    fresh_request = !qreq_level;
    reset_exit_pending = qreq_level;
    axi_since_release = 1'b0;
    answered = 1'b0;
    first_edge = last_edge_time + period;
    qreq_at_edge = 1'b1;
    if (fresh_request) begin
      cz_cover_pkg::cz_cover::hit("q_request_at_release");
      fresh_requests++;
      pushes_at_request = cmd_pushes;
    end
  endfunction

  // A change exactly on the edge that ends cycle 1 belongs to cycle 2, as in
  // the timing rules above
  local function bit raised_in_first_cycle();
    return qreq_rise_time > release_time && qreq_rise_time < first_cycle_end;
  endfunction

  // qreq_ni raised in cycle 1 counts as high through the reset, so the exit
  // is held to cycle ResetAcceptCycle as well
  local function void note_first_cycle_raise();
    fresh_request = 1'b0;
    reset_exit_pending = 1'b1;
    first_cycle_raises++;
  endfunction

  local function void check_handshake(bit accepted, bit denied);
    int cycles;
    int seen;
    cycles = cycles_since_change($realtime);
    seen   = cycles_since_seen($realtime);

    if (accepted && denied) violation("qaccept_no and qdeny_o asserted together");
    if (accepted != accepted_q && denied != denied_q)
      violation("qaccept_no and qdeny_o changed in the same cycle");

    // Each change must answer the current qreq_ni level, after the synchronizer
    if (accepted && !accepted_q) begin
      if (qreq_level) violation("qaccept_no fell while qreq_ni is high");
      else if (denied_q) violation("qaccept_no fell while qdeny_o is high");
      else if (seen < 2)
        violation($sformatf(
                  "qaccept_no fell %0d cycles after qreq_ni, before the synchronizer", seen));
      else if (tile_after_decision)
        violation("a tile was taken after the drain decision of an accepted request");
      if (fresh_request && axi_since_release)
        violation("request pending at reset release accepted after AXI traffic");
      if (write_since_request) cz_cover_pkg::cz_cover::hit("q_accept_after_writeback");
      answered = 1'b1;
      accepts++;
    end
    if (!accepted && accepted_q) begin
      if (!qreq_level) violation("qaccept_no rose while qreq_ni is low");
      else if (reset_exit_pending) note_reset_exit();
      else if (seen < 2)
        violation($sformatf(
                  "qaccept_no rose %0d cycles after qreq_ni, before the synchronizer", seen));
      else if (cycles > answer_limit)
        violation($sformatf(
                  "qaccept_no rose %0d cycles after qreq_ni rose, limit %0d", cycles, answer_limit
                  ));
      answered = 1'b1;
    end
    if (denied && !denied_q) begin
      if (qreq_level) violation("qdeny_o rose while qreq_ni is high");
      else if (accepted_q) violation("qdeny_o rose while qaccept_no is low");
      else if (seen < 2)
        violation($sformatf("qdeny_o rose %0d cycles after qreq_ni, before the synchronizer", seen
                  ));
      else if (cycles > answer_limit && !fresh_request)
        violation($sformatf(
                  "qdeny_o rose %0d cycles after qreq_ni fell, limit %0d", cycles, answer_limit));
      if (fresh_request) violation("request pending at reset release was denied");
      cz_cover_pkg::cz_cover::hit("q_denied");
      if (request_queued && record.queued() && !record.draw_begun())
        cz_cover_pkg::cz_cover::hit("q_deny_queued_command");
      if (request_open && record.draw_open() && !record.queued())
        cz_cover_pkg::cz_cover::hit("q_deny_open_draw");
      answered = 1'b1;
      denies++;
    end
    if (!denied && denied_q) begin
      if (!qreq_level) violation("qdeny_o fell while qreq_ni is low");
      else if (seen < 2)
        violation($sformatf("qdeny_o fell %0d cycles after qreq_ni, before the synchronizer", seen
                  ));
      else if (cycles > answer_limit)
        violation($sformatf(
                  "qdeny_o fell %0d cycles after qreq_ni rose, limit %0d", cycles, answer_limit));
      answered = 1'b1;
    end

    // Answers owed
    if (reset_exit_pending && accepted && cycles_out_of_reset >= ResetAcceptCycle
        && !timeout_reported) begin
      timeout_reported = 1'b1;
      violation($sformatf(
                "qaccept_no still low in cycle %0d after the rst_ni rise with qreq_ni high, expected high from cycle %0d",
                cycles_out_of_reset,
                ResetAcceptCycle
                ));
    end
    if (!answered && !timeout_reported && !reset_exit_pending) begin
      if (qreq_level && (accepted || denied) && cycles > answer_limit) begin
        timeout_reported = 1'b1;
        violation($sformatf(
                  "%s still asserted %0d cycles after qreq_ni rose",
                  accepted ? "qaccept_no" : "qdeny_o",
                  cycles
                  ));
      end
      if (!qreq_level && !accepted && !denied && cycles > accept_limit) begin
        timeout_reported = 1'b1;
        violation($sformatf("request neither accepted nor denied after %0d cycles", cycles));
      end
    end
    if (!qreq_level && !accepted && !denied && cycles > answer_limit) drain_decided = 1'b1;

    // State from the levels
    if (qreq_level) begin
      if (accepted) state = QExit;
      else if (denied) state = QContinue;
      else state = QRun;
    end else begin
      if (accepted) state = QStopped;
      else if (denied) state = QDenied;
      else state = QRequest;
    end
  endfunction

  // The exit from reset takes exactly ResetAcceptCycle cycles, so an early
  // rise is an error as well as a late one
  local function void note_reset_exit();
    reset_exit_pending = 1'b0;
    reset_accept_cycle = cycles_out_of_reset;
    reset_exits++;
    if (reset_accept_cycle != ResetAcceptCycle && !timeout_reported)
      violation($sformatf(
                "qaccept_no rose in cycle %0d after the rst_ni rise with qreq_ni high, expected cycle %0d",
                reset_accept_cycle,
                ResetAcceptCycle
                ));
    if (reset_accept_first == 0) reset_accept_first = reset_accept_cycle;
  endfunction

  // The controller lowers qreq_ni only in Q_RUN and raises it only in Q_STOPPED
  // or Q_DENIED. Changes while rst_ni is low are free.
  local function void check_controller(logic level);
    if (level === 1'b0 && state != QRun)
      violation($sformatf("qreq_ni fell in %s, allowed only in Q_RUN", state.name()));
    if (level === 1'b1 && state != QStopped && state != QDenied)
      violation($sformatf("qreq_ni rose in %s, allowed only in Q_STOPPED or Q_DENIED", state.name()
                ));
    if (level !== 1'b0 && level !== 1'b1) violation("qreq_ni unknown out of reset");
  endfunction

  // qactive_o is combinational from the inputs, and in Q_STOPPED it also
  // follows the command FIFO, which holds exactly the words pushed since the request
  local function void check_active(bit active, bit offered);
    bit expected;
    if (cycles_out_of_reset <= 3) return;
    if (offered && !active)
      violation("qactive_o low while a tile, packet or shader return valid is offered");
    if (state != QStopped || !accepted_q || sample_count - push_sample <= 1) return;
    expected = offered || cmd_pushes != pushes_at_request;
    if (active != expected)
      violation($sformatf(
                "quiesced: qactive_o %b, expected %b (%0d command words held, input valid %b)",
                active,
                expected,
                cmd_pushes - pushes_at_request,
                offered
                ));
  endfunction

  // Ports from the drain decision until exit. Tiles and commands may be taken
  // again in the cycle in which qaccept_no is high.
  local function void check_ports(bit accepted);
    bit axi_valid;
    axi_valid = axi.ar_valid || axi.aw_valid || axi.w_valid;
    if (fresh_request && axi_valid) axi_since_release = 1'b1;
    if (!qreq_level && !denied_q && tile.tile_valid && tile.tile_ready && cycles_since_change(
            $realtime
        ) > answer_limit)
      tile_after_decision = 1'b1;
    if (!accepted_q || !accepted) return;
    if (tile.tile_ready) violation("tile_ready_o high while quiesced");
    if (packet.packet_ready) violation("pkt_ready_o high while quiesced");
    if (tile.hiz_valid) violation("hiz_valid_o high while quiesced");
    if (packet.result_valid) violation("res_valid_o high while quiesced");
    if (shader.request_valid) violation("sh_req_valid_o high while quiesced");
    if (axi_valid) violation("AXI AR, AW or W valid while quiesced");
    if (!mem.quiet()) violation("AXI transaction outstanding while quiesced");
  endfunction

  // ===========================================================================
  // DRIVER
  // ===========================================================================
  // qreq_ni changes at a random point of the cycle, or exactly on a rising edge
  local task drive(bit level);
    realtime delay;
    @(posedge ctrl.clk);
    if (!rng.chance(edge_phase_pct)) begin
      delay = period * real'(rng.range(1, 99)) / 100.0;
      #(delay);
    end
    qreq_at_edge = at_clock_edge();
    ctrl.qreq_n  = level;
    qreq_level   = level;
    first_edge   = last_edge_time + period;
    note_change();
    cz_cover_pkg::cz_cover::hit(qreq_at_edge ? "qreq_change_on_edge" : "qreq_change_mid_cycle");
  endtask

  local task wait_sample();
    longint unsigned now;
    now = sample_count;
    while (sample_count == now) @(negedge ctrl.clk);
  endtask

  // Lowers qreq_ni once the channel is in Q_RUN, which includes reset
  task lower();
    while (state != QRun || !qreq_level) wait_sample();
    drive(1'b0);
  endtask

  // Lowers qreq_ni while rst_ni is low, so the block leaves reset in Q_STOPPED.
  // Needs keep_request_in_reset, or the reset raises it again.
  task lower_in_reset();
    while (!reset_active) wait_sample();
    if (!qreq_level) return;
    drive(1'b0);
  endtask

  // Raises qreq_ni the given percentage of a period after the next rise of
  // rst_ni. Call it while rst_ni is low, with qreq_ni held low in the reset.
  task raise_in_first_cycle(int unsigned percent);
    @(posedge ctrl.rst_n);
    #(period * real'(percent) / 100.0);
    qreq_at_edge = at_clock_edge();
    ctrl.qreq_n  = 1'b1;
    qreq_level   = 1'b1;
    first_edge   = last_edge_time + period;
    note_change();
    cz_cover_pkg::cz_cover::hit(qreq_at_edge ? "qreq_change_on_edge" : "qreq_change_mid_cycle");
  endtask

  // Waits for the answer; both outputs low means a reset cut the request
  task wait_answer(output bit accepted, output bit denied);
    do wait_sample(); while (state == QRequest && !reset_active);
    accepted = state == QStopped;
    denied   = state == QDenied;
  endtask

  // Raises qreq_ni once the block has answered
  task raise();
    while (!(state == QStopped || state == QDenied || reset_active)) wait_sample();
    if (reset_active) return;
    drive(1'b1);
  endtask

  // Also waits out a reset and the exit from it
  task wait_run();
    while (state != QRun || reset_active) wait_sample();
  endtask

  task run_accept_check();
    if (accept_check != null) accept_check.at_accept(this);
  endtask

  // One whole handshake; the accept check runs while quiesced
  task request(output bit accepted, output bit denied, input int unsigned hold = 0);
    lower();
    wait_answer(accepted, denied);
    if (!accepted && !denied) return;
    if (accepted) run_accept_check();
    repeat (hold) wait_sample();
    raise();
    wait_run();
  endtask

  // ===========================================================================
  // RANDOM MODE
  // ===========================================================================
  function void start_random();
    random_on = 1'b1;
  endfunction

  function void stop_random();
    random_on = 1'b0;
  endfunction

  task wait_random_stopped();
    stop_random();
    while (request_pending || in_request()) wait_sample();
  endtask

  local task random_requests();
    bit accepted;
    bit denied;
    forever begin
      while (!random_on || reset_active) wait_sample();
      repeat (rng.range(min_gap, max_gap)) wait_sample();
      if (!random_on) continue;
      while (traffic_busy != 0) wait_sample();
      if (!random_on) continue;
      request_pending = 1'b1;
      request(accepted, denied, rng.range(min_hold, max_hold));
      request_pending = 1'b0;
    end
  endtask

  // A test brackets each push of new work, so random requests and the pushes
  // never overlap and the reference model always matches what the block took
  task traffic_begin();
    while (in_request()) wait_sample();
    traffic_busy++;
  endtask

  function void traffic_end();
    traffic_busy--;
  endfunction

  function void report();
    $display(
        "Q-channel: %0d requests, %0d accepted, %0d denied, %0d cut by reset, %0d pending at reset release, %0d violations",
        requests, accepts, denies, requests_cut_by_reset, fresh_requests, violations);
    $display(
        "Q-channel: %0d resets left with qreq_ni high (%0d raised in cycle 1), qaccept_no high in cycle %0d after the first",
        reset_exits, first_cycle_raises, reset_accept_first);
  endfunction
endclass
