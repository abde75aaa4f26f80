// One burst as seen by the memory, with the cycles of its address and of its last beat or B
class cz_axi_log_entry;
  bit write;
  cz_addr_t addr;
  int unsigned beats;
  int unsigned id;
  longint unsigned start_cycle;
  longint unsigned end_cycle;
  bit done;
endclass

class cz_axi_burst;
  axi_ax_t ax;
  bit [1:0] resp = AxiRespOkay;
  longint unsigned due;  // first cycle a beat or response may go out
  int unsigned beat;
  bit [AxiDataWidth-1:0] data[$];  // read data taken when the address is accepted
  cz_axi_log_entry log;
endclass

class cz_axi_fault;
  cz_addr_t low;
  cz_addr_t high;
  bit [1:0] resp;
endclass

class cz_axi_mem;
  virtual cz_axi_if vif;
  cz_env_cfg cfg;
  cz_random rng;

  // CONTENTS
  // Bytes are kept in 64-byte lines with a written flag each, because one
  // entry per byte takes about 70 bytes of host memory
  localparam int unsigned LineBytes = 64;
  typedef struct packed {
    bit [LineBytes-1:0]   stored;
    bit [8*LineBytes-1:0] data;
  } mem_line_t;
  mem_line_t lines[cz_addr_t];  // by address divided by LineBytes
  bit [7:0] fill_byte = 8'h00;  // value of a byte never written
  longint unsigned unwritten_reads;  // bytes returned from fill_byte

  // TRAFFIC COUNTERS
  longint unsigned read_bytes[NumAxiIds];
  longint unsigned write_bytes[NumAxiIds];
  longint unsigned read_bytes_total;
  longint unsigned write_bytes_total;
  longint unsigned read_bursts;
  longint unsigned write_bursts;
  longint unsigned read_errors_injected;
  longint unsigned write_errors_injected;
  longint unsigned hazards;

  // CHECK KNOBS
  int unsigned max_burst_beats = 16;
  bit hazard_check = 1'b1;  // read or other-ID write meets an unanswered write
  bit strobe_check = 1'b1;  // strobed byte outside what its stream may write
  bit log_bursts = 1'b0;  // keep every burst in burst_log
  cz_axi_log_entry burst_log[$];

  // WRITE MAP
  // Surfaces and query results named by the commands pushed since the start of
  // the run. A surface stays in the map for the rest of the run, because the
  // block writes the old surface back after a new one is pushed.
  typedef enum int unsigned {
    AreaDepth,
    AreaStencil,
    AreaMeta
  } area_e;
  typedef struct {
    cz_addr_t low;
    cz_addr_t high;
    area_e kind;
  } area_t;
  area_t areas[$];
  bit query_results[cz_addr_t];  // 8 bytes from each address
  longint unsigned stray_write_beats;
  longint unsigned stray_write_beats_by_id[NumAxiIds];  // first ten of each ID are reported

  // READ WINDOW
  // Reads of bytes inside the window must lie in ranges given to allow_read
  bit read_watch = 1'b0;
  cz_addr_t read_watch_low;
  cz_addr_t read_watch_high;
  bit [AxiBeatBytes-1:0] read_allowed[cz_addr_t];  // by address divided by AxiBeatBytes
  longint unsigned stray_read_beats;

  // PROTOCOL STATE
  local cz_axi_burst read_queue[NumAxiIds][$];
  local cz_axi_burst write_queue[$];  // address taken, data not complete
  local cz_axi_burst response_queue[NumAxiIds][$];
  local axi_w_t w_beats[$];  // data ahead of its address
  local cz_axi_fault read_faults[$];
  local cz_axi_fault write_faults[$];
  local int unsigned reads_outstanding;
  local int unsigned writes_outstanding;
  local longint unsigned cycle;
  local bit [31:0] pushed_words[$];  // command being pushed through CMD_PUSH

  local bit ar_ready_q;
  local bit aw_ready_q;
  local bit w_ready_q;
  local bit r_valid_q;
  local axi_r_t r_q;
  local int unsigned r_id_q;
  local bit b_valid_q;
  local axi_b_t b_q;
  local cz_axi_burst b_burst_q;

  // Previous cycle's view of the manager side, for the stability rules
  local bit ar_pending_q;
  local axi_ax_t ar_seen_q;
  local bit aw_pending_q;
  local axi_ax_t aw_seen_q;
  local bit w_pending_q;
  local axi_w_t w_seen_q;

  function new(virtual cz_axi_if vif, cz_env_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng = new(cfg.seed, 32'h0000_0A01);
  endfunction

  // ===========================================================================
  // BACKDOOR
  // ===========================================================================
  function bit [7:0] read_byte(cz_addr_t addr);
    bit [7:0] value;
    if (stored_byte(addr, value)) return value;
    unwritten_reads++;
    return fill_byte;
  endfunction

  // Returns 1 with the byte when it was ever written, without counting a read
  function bit stored_byte(cz_addr_t addr, output bit [7:0] value);
    mem_line_t   line;
    int unsigned offset = int'(addr % LineBytes);
    value = fill_byte;
    if (!lines.exists(addr / LineBytes)) return 0;
    line = lines[addr/LineBytes];
    if (!line.stored[offset]) return 0;
    value = line.data[8*offset+:8];
    return 1;
  endfunction

  function void write_byte(cz_addr_t addr, bit [7:0] value);
    mem_line_t   line;
    int unsigned offset = int'(addr % LineBytes);
    line = lines.exists(addr / LineBytes) ? lines[addr/LineBytes] : '0;
    line.data[8*offset+:8] = value;
    line.stored[offset] = 1'b1;
    lines[addr/LineBytes] = line;
  endfunction

  function bit [31:0] read_word32(cz_addr_t addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function void write_word32(cz_addr_t addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[8*i+:8]);
  endfunction

  function bit [63:0] read_word64(cz_addr_t addr);
    return {read_word32(addr + 4), read_word32(addr)};
  endfunction

  function void write_word64(cz_addr_t addr, bit [63:0] value);
    write_word32(addr, value[31:0]);
    write_word32(addr + 4, value[63:32]);
  endfunction

  function void clear_contents();
    lines.delete();
  endfunction

  // ===========================================================================
  // WRITE MAP
  // ===========================================================================
  // Words are framed as the block frames them, so an unknown opcode is a
  // one-word command and a reset drops a command not yet complete
  function void take_push(bit [31:0] word);
    int unsigned length;
    pushed_words.push_back(word);
    length = cz_model_pkg::cz_ref_model::command_length(pushed_words[0][31:24]);
    if (length != 0 && pushed_words.size() < length) return;
    if (length != 0 && !cz_model_pkg::cz_ref_model::reserved_set(pushed_words))
      map_command(pushed_words);
    pushed_words.delete();
  endfunction

  local function void map_command(bit [31:0] words[$]);
    cz_addr_t result;
    int unsigned width;
    int unsigned height;
    longint unsigned tiles;
    longint unsigned samples;
    case (words[0][31:24])
      OP_SET_DEPTH_SURFACE: begin
        width  = words[4][12:0];
        height = words[4][28:16];
        if (words[0][9:8] == 2'd3 || width == 0 || width > MaxSurfaceDim || height == 0 ||
            height > MaxSurfaceDim)
          return;
        samples = msaa_samples(msaa_e'(words[0][9:8]));
        tiles   = longint'((width + 7) / 8) * longint'((height + 7) / 8) * (words[0][7:0] + 1);
        add_area({words[1][27:0], 12'h000}, tiles * samples * 256, AreaDepth);
        add_area({words[2][27:0], 12'h000}, tiles * samples * 64, AreaStencil);
        add_area({words[3][27:0], 12'h000}, tiles * MetaEntryBytes, AreaMeta);
      end
      OP_QUERY_END: begin
        result = {words[0][23:16], words[1]};
        if (result[2:0] == 0) query_results[result] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function void add_area(cz_addr_t low, longint unsigned bytes, area_e kind);
    area_t area;
    area.low  = low;
    area.high = low + bytes;
    area.kind = kind;
    foreach (areas[i]) if (areas[i] == area) return;
    areas.push_back(area);
  endfunction

  // Streams write what the interface specification assigns them: TILE the
  // depth and stencil surfaces, META the metadata, CLEAR all three and QUERY
  // the query results only
  function bit stream_may_write(int unsigned id, area_e kind);
    case (id)
      STR_TILE:  return kind inside {AreaDepth, AreaStencil};
      STR_META:  return kind == AreaMeta;
      STR_CLEAR: return 1'b1;
      default:   return 1'b0;
    endcase
  endfunction

  function bit writable(int unsigned id, cz_addr_t addr);
    if (id == STR_QUERY) return query_results.exists({addr[AddrWidth-1:3], 3'b000});
    foreach (areas[i])
    if (addr >= areas[i].low && addr < areas[i].high && stream_may_write(id, areas[i].kind))
      return 1'b1;
    return 1'b0;
  endfunction

  // Last line of a metadata surface whose entries end inside it
  local function void cover_meta_line(int unsigned id, cz_addr_t addr);
    int unsigned tail;
    if (id != STR_META && id != STR_CLEAR) return;
    foreach (areas[i]) begin
      if (areas[i].kind != AreaMeta) continue;
      tail = int'((areas[i].high - areas[i].low) % MetaLineBytes);
      if (tail == 0 || addr / MetaLineBytes != areas[i].high / MetaLineBytes) continue;
      cz_cover_pkg::cz_cover::hit($sformatf("meta_last_line_%0d", tail));
    end
  endfunction

  // Where a byte lies, for the report of a stray strobe
  function string place(cz_addr_t addr);
    string names[3] = '{"depth", "stencil", "metadata"};
    if (query_results.exists({addr[AddrWidth-1:3], 3'b000})) return "in a query result";
    foreach (areas[i])
    if (addr >= areas[i].low && addr < areas[i].high)
      return $sformatf("in the %s surface at 0x%010h", names[areas[i].kind], areas[i].low);
    foreach (areas[i])
    if (areas[i].kind == AreaMeta && addr >= areas[i].high &&
        addr / MetaLineBytes == (areas[i].high - 1) / MetaLineBytes)
      return $sformatf(
          "past the end of the metadata surface at 0x%010h in its last line", areas[i].low
      );
    return "in no surface or query result";
  endfunction

  local function void check_strobes(axi_ax_t ax, int unsigned beat, axi_w_t data);
    cz_addr_t addr = ax.addr + beat * AxiBeatBytes;
    int unsigned stray = 0;
    cz_addr_t first;
    if (data.strb != '0) cover_meta_line(ax.id, addr);
    if (!strobe_check) return;
    for (int i = 0; i < AxiBeatBytes; i++) begin
      if (!data.strb[i] || writable(ax.id, addr + i)) continue;
      if (stray == 0) first = addr + i;
      stray++;
    end
    if (stray == 0) return;
    stray_write_beats++;
    stray_write_beats_by_id[ax.id]++;
    if (stray_write_beats_by_id[ax.id] <= 10)
      tb_error($sformatf(
               "AXI write id %0d at 0x%010h len %0d beat %0d (strobes %08h): %0d strobed bytes outside what the stream may write, first at 0x%010h %s",
               ax.id,
               ax.addr,
               ax.len,
               beat,
               data.strb,
               stray,
               first,
               place(
                   first
               )
               ));
  endfunction

  // ===========================================================================
  // READ WINDOW
  // ===========================================================================
  function void watch_reads(cz_addr_t low, cz_addr_t high);
    read_watch = 1'b1;
    read_watch_low = low;
    read_watch_high = high;
    read_allowed.delete();
  endfunction

  function void allow_read(cz_addr_t low, cz_addr_t high);
    for (cz_addr_t addr = low; addr < high; addr++)
    read_allowed[addr/AxiBeatBytes][addr%AxiBeatBytes] = 1'b1;
  endfunction

  function void unwatch_reads();
    read_watch = 1'b0;
    read_allowed.delete();
  endfunction

  local function void check_read_beat(axi_ax_t ax, int unsigned beat);
    cz_addr_t addr = ax.addr + beat * AxiBeatBytes;
    bit [AxiBeatBytes-1:0] watched;
    bit [AxiBeatBytes-1:0] allowed;
    if (!read_watch) return;
    for (int i = 0; i < AxiBeatBytes; i++)
    watched[i] = addr + i >= read_watch_low && addr + i < read_watch_high;
    if (watched == '0) return;
    allowed = read_allowed.exists(addr / AxiBeatBytes) ? read_allowed[addr/AxiBeatBytes] : '0;
    if ((watched & ~allowed) == '0) return;
    stray_read_beats++;
    if (stray_read_beats <= 10)
      tb_error($sformatf(
               "AXI read id %0d at 0x%010h len %0d beat %0d at 0x%010h: bytes %08h are not allowed in the watched range 0x%010h..0x%010h",
               ax.id,
               ax.addr,
               ax.len,
               beat,
               addr,
               watched & ~allowed,
               read_watch_low,
               read_watch_high - 1
               ));
  endfunction

  function void clear_counters();
    for (int id = 0; id < NumAxiIds; id++) begin
      read_bytes[id]  = 0;
      write_bytes[id] = 0;
    end
    read_bytes_total = 0;
    write_bytes_total = 0;
    read_bursts = 0;
    write_bursts = 0;
    unwritten_reads = 0;
  endfunction

  // ===========================================================================
  // FAULT INJECTION
  // ===========================================================================
  // The next read burst whose address lies in [low, high) gets resp on every beat
  function void fail_next_read(cz_addr_t low, cz_addr_t high, bit [1:0] resp = AxiRespSlverr);
    cz_axi_fault fault = new();
    fault.low  = low;
    fault.high = high;
    fault.resp = resp;
    read_faults.push_back(fault);
  endfunction

  // The next write burst in [low, high) is answered with resp and not stored
  function void fail_next_write(cz_addr_t low, cz_addr_t high, bit [1:0] resp = AxiRespSlverr);
    cz_axi_fault fault = new();
    fault.low  = low;
    fault.high = high;
    fault.resp = resp;
    write_faults.push_back(fault);
  endfunction

  local function bit [1:0] take_fault(ref cz_axi_fault faults[$], input cz_addr_t addr);
    foreach (faults[i]) begin
      if (addr >= faults[i].low && addr < faults[i].high) begin
        bit [1:0] resp = faults[i].resp;
        faults.delete(i);
        return resp;
      end
    end
    return AxiRespOkay;
  endfunction

  function int unsigned outstanding_reads();
    return reads_outstanding;
  endfunction

  function int unsigned outstanding_writes();
    return writes_outstanding;
  endfunction

  function bit quiet();
    return reads_outstanding == 0 && writes_outstanding == 0 && w_beats.size() == 0;
  endfunction

  function longint unsigned cycles();
    return cycle;
  endfunction

  local function void log_start(cz_axi_burst burst, bit write);
    if (!log_bursts) return;
    burst.log = new();
    burst.log.write = write;
    burst.log.addr = burst.ax.addr;
    burst.log.beats = burst.ax.len + 1;
    burst.log.id = burst.ax.id;
    burst.log.start_cycle = cycle;
    burst_log.push_back(burst.log);
  endfunction

  local function void log_end(cz_axi_burst burst);
    if (burst.log == null) return;
    burst.log.end_cycle = cycle;
    burst.log.done = 1'b1;
  endfunction

  // ===========================================================================
  // CYCLE LOOP
  // ===========================================================================
  task run();
    drive_idle();
    forever begin
      `CZ_NEXT_EDGE(vif.cb)
      cycle++;
      if (!vif.cb.rst_n) begin
        flush();
        drive_idle();
        continue;
      end

      // Responses first, so an address sent in the cycle of its B is no hazard
      check_stable();
      if (r_valid_q && vif.cb.r_ready) read_beat_done();
      if (b_valid_q && vif.cb.b_ready) begin
        log_end(b_burst_q);
        b_valid_q = 1'b0;
        writes_outstanding--;
      end
      if (ar_ready_q && vif.cb.ar_valid) take_read(vif.cb.ar);
      if (aw_ready_q && vif.cb.aw_valid) take_write(vif.cb.aw);
      if (w_ready_q && vif.cb.w_valid) w_beats.push_back(vif.cb.w);
      match_write_data();

      ar_ready_q = rng.chance(cfg.axi_ready_pct);
      aw_ready_q = rng.chance(write_ready_pct());
      w_ready_q  = rng.chance(write_ready_pct());
      if (!r_valid_q) pick_read_beat();
      if (!b_valid_q) pick_response();
      vif.cb.ar_ready <= ar_ready_q;
      vif.cb.aw_ready <= aw_ready_q;
      vif.cb.w_ready <= w_ready_q;
      vif.cb.r_valid <= r_valid_q;
      vif.cb.r <= r_q;
      vif.cb.b_valid <= b_valid_q;
      vif.cb.b <= b_q;
    end
  endtask

  local function int unsigned write_ready_pct();
    return cfg.axi_write_ready_own ? cfg.axi_write_ready_pct : cfg.axi_ready_pct;
  endfunction

  local task drive_idle();
    ar_ready_q = 1'b0;
    aw_ready_q = 1'b0;
    w_ready_q = 1'b0;
    r_valid_q = 1'b0;
    b_valid_q = 1'b0;
    r_q = '0;
    b_q = '0;
    vif.cb.ar_ready <= 1'b0;
    vif.cb.aw_ready <= 1'b0;
    vif.cb.w_ready <= 1'b0;
    vif.cb.r_valid <= 1'b0;
    vif.cb.r <= '0;
    vif.cb.b_valid <= 1'b0;
    vif.cb.b <= '0;
  endtask

  // Reset drops every burst in flight; stored bytes and counters stay
  function void flush();
    for (int id = 0; id < NumAxiIds; id++) begin
      read_queue[id].delete();
      response_queue[id].delete();
    end
    write_queue.delete();
    w_beats.delete();
    pushed_words.delete();
    reads_outstanding = 0;
    writes_outstanding = 0;
    ar_pending_q = 1'b0;
    aw_pending_q = 1'b0;
    w_pending_q = 1'b0;
  endfunction

  // ===========================================================================
  // MANAGER SIDE RULES
  // ===========================================================================
  local function void check_stable();
    if (ar_pending_q && (!vif.cb.ar_valid || vif.cb.ar != ar_seen_q))
      tb_error("AXI AR valid dropped or payload changed before ARREADY");
    if (aw_pending_q && (!vif.cb.aw_valid || vif.cb.aw != aw_seen_q))
      tb_error("AXI AW valid dropped or payload changed before AWREADY");
    if (w_pending_q && (!vif.cb.w_valid || vif.cb.w != w_seen_q))
      tb_error("AXI W valid dropped or payload changed before WREADY");
    ar_pending_q = vif.cb.ar_valid && !ar_ready_q;
    ar_seen_q = vif.cb.ar;
    aw_pending_q = vif.cb.aw_valid && !aw_ready_q;
    aw_seen_q = vif.cb.aw;
    w_pending_q = vif.cb.w_valid && !w_ready_q;
    w_seen_q = vif.cb.w;
  endfunction

  local function void check_address(string kind, axi_ax_t ax);
    longint unsigned first = ax.addr;
    longint unsigned last = first + (ax.len + 1) * AxiBeatBytes - 1;
    if (ax.size != AxiSize32B)
      tb_error($sformatf(
               "AXI %s at 0x%010h: size %0d, expected %0d", kind, ax.addr, ax.size, AxiSize32B));
    if (ax.burst != AxiBurstIncr)
      tb_error($sformatf("AXI %s at 0x%010h: burst type %0d is not INCR", kind, ax.addr, ax.burst));
    if (ax.addr[4:0] != 0)
      tb_error($sformatf("AXI %s at 0x%010h: not aligned to 32 bytes", kind, ax.addr));
    if (ax.len + 1 > max_burst_beats)
      tb_error(
          $sformatf(
          "AXI %s at 0x%010h: %0d beats, at most %0d", kind, ax.addr, ax.len + 1, max_burst_beats));
    if ((first >> 12) != (last >> 12))
      tb_error($sformatf("AXI %s at 0x%010h len %0d crosses a 4 KiB boundary", kind, ax.addr, ax.len
               ));
  endfunction

  local function bit overlaps(axi_ax_t first, axi_ax_t second);
    longint unsigned first_low = {first.addr[AddrWidth-1:6], 6'b0};
    longint unsigned first_high = first.addr + (first.len + 1) * AxiBeatBytes;
    longint unsigned second_low = {second.addr[AddrWidth-1:6], 6'b0};
    longint unsigned second_high = second.addr + (second.len + 1) * AxiBeatBytes;
    return first_low < second_high && second_low < first_high;
  endfunction

  // Writes count as unanswered from AW until their B is sent
  local function void check_hazard(string kind, axi_ax_t ax, bit other_id_only);
    if (!hazard_check) return;
    foreach (write_queue[i])
    if (overlaps(ax, write_queue[i].ax) && !(other_id_only && write_queue[i].ax.id == ax.id))
      report_hazard(kind, ax, write_queue[i].ax);
    for (int id = 0; id < NumAxiIds; id++)
    foreach (response_queue[id][i])
    if (overlaps(ax, response_queue[id][i].ax) && !(other_id_only && id == ax.id))
      report_hazard(kind, ax, response_queue[id][i].ax);
    if (b_valid_q && overlaps(ax, b_burst_q.ax) && !(other_id_only && b_burst_q.ax.id == ax.id))
      report_hazard(kind, ax, b_burst_q.ax);
  endfunction

  local function void report_hazard(string kind, axi_ax_t ax, axi_ax_t write);
    hazards++;
    tb_error($sformatf(
             "AXI %s id %0d at 0x%010h meets unanswered write id %0d at 0x%010h",
             kind,
             ax.id,
             ax.addr,
             write.id,
             write.addr
             ));
  endfunction

  // ===========================================================================
  // READS
  // ===========================================================================
  local function void take_read(axi_ax_t ax);
    cz_axi_burst burst = new();
    check_address("read", ax);
    check_hazard("read", ax, 1'b0);
    if (reads_outstanding >= AxiMaxReads)
      tb_error($sformatf(
               "AXI read at 0x%010h: more than %0d reads outstanding", ax.addr, AxiMaxReads));
    burst.ax   = ax;
    burst.due  = cycle + rng.range(cfg.axi_min_latency, cfg.axi_max_latency);
    burst.resp = take_fault(read_faults, ax.addr);
    if (burst.resp == AxiRespOkay && rng.chance_per_mille(cfg.slverr_per_mille))
      burst.resp = AxiRespSlverr;
    if (burst.resp != AxiRespOkay) read_errors_injected++;
    if (burst.resp == AxiRespSlverr && ax.id == STR_TILE)
      cz_cover_pkg::cz_cover::hit("tile_fill_slverr");
    for (int beat = 0; beat <= ax.len; beat++) begin
      bit [AxiDataWidth-1:0] data;
      cz_addr_t addr = ax.addr + beat * AxiBeatBytes;
      check_read_beat(ax, beat);
      for (int i = 0; i < AxiBeatBytes; i++)
      data[8*i+:8] = burst.resp == AxiRespOkay ? read_byte(addr + i) : 8'(rng.next());
      burst.data.push_back(data);
    end
    log_start(burst, 1'b0);
    read_queue[ax.id].push_back(burst);
    reads_outstanding++;
    read_bursts++;
  endfunction

  // Any ID whose head burst is due may send, so beats of IDs interleave
  local function void pick_read_beat();
    int unsigned ready_ids[$];
    cz_axi_burst burst;
    if (!rng.chance(cfg.axi_ready_pct)) return;
    for (int id = 0; id < NumAxiIds; id++)
    if (read_queue[id].size() != 0 && read_queue[id][0].due <= cycle) ready_ids.push_back(id);
    if (ready_ids.size() == 0) return;

    r_id_q = ready_ids[rng.range(0, ready_ids.size()-1)];
    burst = read_queue[r_id_q][0];
    r_q.id = burst.ax.id;
    r_q.resp = burst.resp;
    r_q.last = burst.beat == burst.ax.len;
    r_q.data = burst.data[burst.beat];
    r_valid_q = 1'b1;
  endfunction

  local function void read_beat_done();
    cz_axi_burst burst = read_queue[r_id_q][0];
    r_valid_q = 1'b0;
    read_bytes[r_id_q] += AxiBeatBytes;
    read_bytes_total += AxiBeatBytes;
    if (burst.beat == burst.ax.len) begin
      log_end(burst);
      void'(read_queue[r_id_q].pop_front());
      reads_outstanding--;
    end else begin
      burst.beat++;
    end
  endfunction

  // ===========================================================================
  // WRITES
  // ===========================================================================
  local function void take_write(axi_ax_t ax);
    cz_axi_burst burst = new();
    check_address("write", ax);
    check_hazard("write", ax, 1'b1);
    if (writes_outstanding >= AxiMaxWrites)
      tb_error($sformatf(
               "AXI write at 0x%010h: more than %0d writes outstanding", ax.addr, AxiMaxWrites));
    burst.ax   = ax;
    burst.resp = take_fault(write_faults, ax.addr);
    if (burst.resp != AxiRespOkay) write_errors_injected++;
    log_start(burst, 1'b1);
    write_queue.push_back(burst);
    writes_outstanding++;
    write_bursts++;
  endfunction

  local function void match_write_data();
    while (write_queue.size() != 0 && w_beats.size() != 0) begin
      cz_axi_burst burst = write_queue[0];
      axi_w_t beat = w_beats.pop_front();
      cz_addr_t addr = burst.ax.addr + burst.beat * AxiBeatBytes;
      write_bytes[burst.ax.id] += AxiBeatBytes;
      write_bytes_total += AxiBeatBytes;
      check_strobes(burst.ax, burst.beat, beat);
      if (burst.resp == AxiRespOkay)
        for (int i = 0; i < AxiBeatBytes; i++)
        if (beat.strb[i]) write_byte(addr + i, beat.data[8*i+:8]);

      if (beat.last != (burst.beat == burst.ax.len))
        tb_error($sformatf(
                 "AXI write id %0d at 0x%010h len %0d: WLAST %0d on beat %0d",
                 burst.ax.id,
                 burst.ax.addr,
                 burst.ax.len,
                 beat.last,
                 burst.beat
                 ));
      if (beat.last || burst.beat == burst.ax.len) begin
        void'(write_queue.pop_front());
        if (cfg.axi_write_latency_own)
          burst.due = cycle + rng.range(cfg.axi_write_min_latency, cfg.axi_write_max_latency);
        else burst.due = cycle + rng.range(cfg.axi_min_latency, cfg.axi_max_latency);
        response_queue[burst.ax.id].push_back(burst);
      end else begin
        burst.beat++;
      end
    end
  endfunction

  local function void pick_response();
    int unsigned ready_ids[$];
    cz_axi_burst burst;
    int unsigned id;
    if (!rng.chance(cfg.axi_ready_pct)) return;
    for (int i = 0; i < NumAxiIds; i++)
    if (response_queue[i].size() != 0 && response_queue[i][0].due <= cycle) ready_ids.push_back(i);
    if (ready_ids.size() == 0) return;

    id = ready_ids[rng.range(0, ready_ids.size()-1)];
    burst = response_queue[id].pop_front();
    b_burst_q = burst;
    b_q.id = burst.ax.id;
    b_q.resp = burst.resp;
    b_valid_q = 1'b1;
  endfunction
endclass
