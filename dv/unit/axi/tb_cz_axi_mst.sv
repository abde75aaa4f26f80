// Unit testbench of the AXI manager with a random-latency AXI memory.
module tb_cz_axi_mst;
  import cz_pkg::*;

  localparam int unsigned Seed = 7;
  localparam longint MaxCycles = 600000;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;
  localparam longint unsigned RegionBase = 64'h40_0000_0000;
  localparam int unsigned RandomPages = 8;
  localparam longint unsigned PoisonPage = (RegionBase >> 12) + RandomPages - 1;
  localparam longint unsigned StreamBase = RegionBase + 64'h10_0000;
  localparam int unsigned PhaseRandomCycles = 30000;
  localparam int unsigned PhaseDeepCycles = 8000;
  localparam int unsigned PhaseRateCycles = 6000;
  localparam int unsigned RateWarmup = 1000;
  localparam real MinRate = 0.97;

  typedef enum int {
    GEN_OFF,
    GEN_RANDOM,
    GEN_SPREAD,
    GEN_SEQ
  } gen_e;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NumStreams-1:0] rd_req_valid, rd_req_ready, rd_valid, rd_ready;
  mem_req_t   [NumStreams-1:0] rd_req;
  mem_rdata_t [NumStreams-1:0] rd_data;
  logic [NumStreams-1:0] wr_req_valid, wr_req_ready, wr_valid, wr_ready;
  mem_req_t   [NumStreams-1:0] wr_req;
  mem_wdata_t [NumStreams-1:0] wr_data;
  logic [NumStreams-1:0] wr_rsp_valid, wr_rsp_ready;
  mem_wrsp_t [NumStreams-1:0] wr_rsp;
  logic
      ar_valid, ar_ready, r_valid, r_ready, aw_valid, aw_ready, w_valid, w_ready, b_valid, b_ready;
  axi_ax_t ar, aw;
  axi_r_t r;
  axi_w_t w;
  axi_b_t b;
  logic err_valid;
  axi_err_t err;
  logic [NumStreams-1:0] rd_beat, wr_beat;
  logic idle;

  always #5 clk = ~clk;

  cz_axi_mst u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_o           (rd_data),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_i           (wr_data),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_ready_i (wr_rsp_ready),
      .wr_rsp_o       (wr_rsp),
      .axi_ar_valid_o (ar_valid),
      .axi_ar_ready_i (ar_ready),
      .axi_ar_o       (ar),
      .axi_r_valid_i  (r_valid),
      .axi_r_ready_o  (r_ready),
      .axi_r_i        (r),
      .axi_aw_valid_o (aw_valid),
      .axi_aw_ready_i (aw_ready),
      .axi_aw_o       (aw),
      .axi_w_valid_o  (w_valid),
      .axi_w_ready_i  (w_ready),
      .axi_w_o        (w),
      .axi_b_valid_i  (b_valid),
      .axi_b_ready_o  (b_ready),
      .axi_b_i        (b),
      .axi_err_valid_o(err_valid),
      .axi_err_o      (err),
      .rd_beat_o      (rd_beat),
      .wr_beat_o      (wr_beat),
      .idle_o         (idle)
  );

  // ===========================================================================
  // MODEL STATE
  // ===========================================================================
  class RdBurst;
    int id;
    longint unsigned addr;
    int len;
    longint ready_time;
    int beat;
    logic [AxiDataWidth-1:0] data[$];
    logic [1:0] resp[$];
  endclass

  class WrBurst;
    int id;
    longint unsigned addr;
    int len;
    bit fail;
    longint ready_time;
    int serials[$];  // requests merged into the burst
  endclass

  class StreamReq;
    longint unsigned addr;
    int len;
    longint req_time;
    int beat;
    int serial;
  endclass

  longint cyc = 0;
  bit done = 1'b0;

  // Memory and write history per 32-byte beat
  logic [AxiDataWidth-1:0] mem[longint unsigned];
  int history[longint unsigned][$];
  longint wreq_req_time[int];
  longint wreq_rsp_time[int];
  int wreq_stream[int];
  bit wreq_fail[int];
  int next_serial = 1;

  // Memory channel knobs
  int ready_pct = 100;
  int ar_ready_pct = 100;
  int random_pages = RandomPages;
  int valid_pct = 100;
  int lat_min = 1;
  int lat_max = 1;
  int rd_err_pct = 0;
  int wr_err_pct = 0;

  RdBurst rd_pend[NumStreams][$];
  WrBurst aw_pend[$];
  axi_w_t w_pend[$];
  WrBurst b_pend[NumStreams][$];
  WrBurst wr_out[$];  // AW taken, B not yet given
  int rd_outstanding = 0;
  int wr_outstanding = 0;
  int max_rd_outstanding = 0;
  int max_wr_outstanding = 0;
  bit r_hold = 1'b0;
  int r_id = 0;
  bit b_hold = 1'b0;
  int b_id = 0;
  axi_r_t r_seen[NumStreams][$];
  axi_err_t err_expected[$];

  // Stream side
  gen_e rd_gen[NumStreams];
  gen_e wr_gen[NumStreams];
  int rd_rate[NumStreams];
  int wr_rate[NumStreams];
  int unit_ready_pct = 100;
  longint unsigned rd_seq_addr[NumStreams];
  longint unsigned wr_seq_addr[NumStreams];
  StreamReq rd_active[NumStreams][$];
  StreamReq wr_aw_wait[NumStreams][$];
  StreamReq wr_rsp_wait[NumStreams][$];
  mem_wdata_t wdata_q[NumStreams][$];
  bit rd_req_fired[NumStreams];
  bit wr_req_fired[NumStreams];
  bit wr_fired[NumStreams];

  // Statistics
  longint rd_beats = 0;
  longint wr_beats_total = 0;
  longint rd_bursts = 0;
  longint wr_requests = 0;
  longint aw_bursts = 0;
  longint merged_bursts = 0;
  longint rd_errors = 0;
  longint wr_errors = 0;
  longint errors_seen = 0;
  longint hazard_checks = 0;
  longint fresh_checks = 0;
  bit rate_on = 1'b0;
  longint rate_cycles = 0;
  longint rate_r = 0;
  longint rate_w = 0;

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic logic [AxiDataWidth-1:0] init_data(longint unsigned addr);
    logic [AxiDataWidth-1:0] data;
    data = {8{32'h5A5A_0000 ^ addr[31:0]}};
    data[39:0] = addr[39:0];
    data[95:64] = 32'd0;
    return data;
  endfunction

  function automatic logic [AxiDataWidth-1:0] beat_data(
      longint unsigned addr, int stream, int serial, int beat, logic [AxiStrbWidth-1:0] strb);
    logic [AxiDataWidth-1:0] data;
    data = {8{32'(serial) * 32'h9E37_79B9 + 32'(beat)}};
    data[39:0] = addr[39:0];
    data[47:40] = 8'(stream);
    data[63:48] = 16'(beat);
    data[95:64] = 32'(serial);
    data[255:224] = strb;
    return data;
  endfunction

  function automatic logic [AxiDataWidth-1:0] mem_read(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return init_data(addr);
  endfunction

  function automatic bit lines_overlap(longint unsigned a_addr, int a_len, longint unsigned b_addr,
                                       int b_len);
    longint unsigned a_first = a_addr >> 6;
    longint unsigned a_last = (a_addr + 32 * (a_len + 1) - 1) >> 6;
    longint unsigned b_first = b_addr >> 6;
    longint unsigned b_last = (b_addr + 32 * (b_len + 1) - 1) >> 6;
    return (a_first <= b_last) && (b_first <= a_last);
  endfunction

  function automatic bit in_page(longint unsigned addr, int len);
    return ((addr & 64'hFFF) + 32 * (len + 1)) <= 4096;
  endfunction

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Request inside the random region, often ending at a page end
  function automatic void random_burst(output longint unsigned addr, output int len,
                                       input int pages);
    int page = $urandom_range(pages - 1);
    int first = $urandom_range(127);
    int room = 128 - first;
    len = $urandom_range((room > 16 ? 16 : room) - 1);
    if (chance(10)) first = 128 - (len + 1);
    addr = RegionBase + longint'(page) * 4096 + longint'(first) * 32;
  endfunction

  // ===========================================================================
  // AXI MEMORY
  // ===========================================================================
  task automatic mem_ar();
    ar_ready = chance(ar_ready_pct);
    if (ar_valid && ar_ready) begin
      RdBurst burst = new();
      if (ar.size != AxiSize32B || ar.burst != AxiBurstIncr || ar.cache != 4'b0011 || ar.lock
          || ar.prot != 3'b000 || ar.qos != 4'h0 || ar.len > 8'd15 || ar.addr[4:0] != 5'd0
          || ar.id >= 4'(NumStreams)) begin
        $fatal(1, "bad AR attributes %p", ar);
      end
      if (!in_page(ar.addr, int'(ar.len)))
        $fatal(1, "AR crosses 4 KiB: %h len %0d", ar.addr, ar.len);
      foreach (wr_out[i]) begin
        hazard_checks++;
        if (lines_overlap(ar.addr, int'(ar.len), wr_out[i].addr, wr_out[i].len)) begin
          $fatal(1, "read %h len %0d issued while write %h len %0d is outstanding", ar.addr,
                 ar.len, wr_out[i].addr, wr_out[i].len);
        end
      end
      burst.id = int'(ar.id);
      burst.addr = ar.addr;
      burst.len = int'(ar.len);
      burst.ready_time = cyc + latency();
      burst.beat = 0;
      for (int i = 0; i <= burst.len; i++) begin
        logic [1:0] resp = AxiRespOkay;
        if (chance(rd_err_pct)) resp = chance(50) ? AxiRespSlverr : AxiRespDecerr;
        burst.resp.push_back(resp);
        burst.data.push_back(resp != AxiRespOkay ? {8{32'hDEAD_BEEF}} : mem_read(burst.addr + 32 * i
                             ));
      end
      rd_pend[burst.id].push_back(burst);
      rd_outstanding++;
      rd_bursts++;
      if (rd_outstanding > AxiMaxReads) $fatal(1, "%0d reads outstanding", rd_outstanding);
      if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
    end
  endtask

  task automatic mem_r();
    if (!r_hold) begin
      int ids[$];
      r_valid = 1'b0;
      for (int id = 0; id < NumStreams; id++) begin
        if (rd_pend[id].size() != 0 && rd_pend[id][0].ready_time <= cyc) ids.push_back(id);
      end
      if (ids.size() != 0 && chance(valid_pct)) begin
        RdBurst burst;
        r_id = ids[$urandom_range(ids.size()-1)];
        burst = rd_pend[r_id][0];
        r_valid = 1'b1;
        r.id = 4'(r_id);
        r.data = burst.data[burst.beat];
        r.resp = burst.resp[burst.beat];
        r.last = (burst.beat == burst.len);
      end
    end
    r_hold = r_valid && !r_ready;
    if (r_valid && r_ready) begin
      RdBurst burst = rd_pend[r_id][0];
      r_seen[r_id].push_back(r);
      if (rate_on) rate_r++;
      if (burst.beat == burst.len) begin
        logic [1:0] first_resp = AxiRespOkay;
        foreach (burst.resp[i]) if (first_resp == AxiRespOkay) first_resp = burst.resp[i];
        if (first_resp != AxiRespOkay) begin
          axi_err_t expected;
          expected.stream = axi_stream_e'(4'(r_id));
          expected.is_write = 1'b0;
          expected.resp = first_resp;
          expected.addr = AddrWidth'(burst.addr);
          err_expected.push_back(expected);
          rd_errors++;
        end
        void'(rd_pend[r_id].pop_front());
        rd_outstanding--;
      end else begin
        burst.beat++;
      end
    end
  endtask

  // Coalesced burst must be the next requests of its stream, back to back
  task automatic match_requests(WrBurst burst);
    longint unsigned next = burst.addr;
    int beats = 0;
    while (beats < burst.len + 1) begin
      StreamReq req;
      if (wr_aw_wait[burst.id].size() == 0) begin
        $fatal(1, "AW %h len %0d id %0d has no matching request", burst.addr, burst.len, burst.id);
      end
      req = wr_aw_wait[burst.id].pop_front();
      if (req.addr != next) begin
        $fatal(1, "AW %h id %0d merges request %h, expected %h", burst.addr, burst.id, req.addr,
               next);
      end
      burst.serials.push_back(req.serial);
      beats += req.len + 1;
      next = req.addr + 32 * (req.len + 1);
    end
    if (beats != burst.len + 1) $fatal(1, "AW %h len %0d splits a request", burst.addr, burst.len);
    if (burst.serials.size() > 1) merged_bursts++;
  endtask

  task automatic mem_aw();
    aw_ready = chance(ready_pct);
    if (aw_valid && aw_ready) begin
      WrBurst burst = new();
      if (aw.size != AxiSize32B || aw.burst != AxiBurstIncr || aw.cache != 4'b0011 || aw.lock
          || aw.prot != 3'b000 || aw.qos != 4'h0 || aw.len > 8'd15 || aw.addr[4:0] != 5'd0
          || aw.id >= 4'(NumStreams)) begin
        $fatal(1, "bad AW attributes %p", aw);
      end
      if (!in_page(aw.addr, int'(aw.len)))
        $fatal(1, "AW crosses 4 KiB: %h len %0d", aw.addr, aw.len);
      foreach (wr_out[i]) begin
        hazard_checks++;
        if (wr_out[i].id != int'(aw.id) && lines_overlap(
                aw.addr, int'(aw.len), wr_out[i].addr, wr_out[i].len
            )) begin
          $fatal(1, "write %h id %0d issued while write %h id %0d is outstanding", aw.addr, aw.id,
                 wr_out[i].addr, wr_out[i].id);
        end
      end
      burst.id   = int'(aw.id);
      burst.addr = aw.addr;
      burst.len  = int'(aw.len);
      burst.fail = ((aw.addr >> 12) == PoisonPage) && chance(wr_err_pct);
      match_requests(burst);
      foreach (burst.serials[i]) wreq_fail[burst.serials[i]] = burst.fail;
      aw_pend.push_back(burst);
      wr_out.push_back(burst);
      wr_outstanding++;
      aw_bursts++;
      if (wr_outstanding > AxiMaxWrites) $fatal(1, "%0d writes outstanding", wr_outstanding);
      if (wr_outstanding > max_wr_outstanding) max_wr_outstanding = wr_outstanding;
    end
  endtask

  task automatic mem_w();
    w_ready = chance(ready_pct);
    if (w_valid && w_ready) begin
      w_pend.push_back(w);
      if (rate_on) rate_w++;
    end
    // Apply whole bursts in AW order
    while (aw_pend.size() != 0 && w_pend.size() > aw_pend[0].len) begin
      WrBurst burst = aw_pend.pop_front();
      for (int i = 0; i <= burst.len; i++) begin
        axi_w_t beat = w_pend.pop_front();
        longint unsigned addr = burst.addr + 32 * i;
        int serial = int'(beat.data[95:64]);
        bit known = 1'b0;
        if (beat.last != (i == burst.len))
          $fatal(1, "WLAST wrong on beat %0d of %h", i, burst.addr);
        if (beat.data[39:0] != addr[39:0] || int'(beat.data[47:40]) != burst.id) begin
          $fatal(1, "W beat for %h id %0d carries data of %h stream %0d", addr, burst.id,
                 beat.data[39:0], beat.data[47:40]);
        end
        if (beat.strb != beat.data[255:224]) $fatal(1, "W strobes changed at %h", addr);
        foreach (burst.serials[k]) if (burst.serials[k] == serial) known = 1'b1;
        if (!known) $fatal(1, "W beat at %h from request %0d outside its burst", addr, serial);
        if (!burst.fail) mem[addr] = beat.data;
      end
      burst.ready_time = cyc + latency();
      b_pend[burst.id].push_back(burst);
    end
  endtask

  task automatic mem_b();
    if (!b_hold) begin
      int ids[$];
      b_valid = 1'b0;
      for (int id = 0; id < NumStreams; id++) begin
        if (b_pend[id].size() != 0 && b_pend[id][0].ready_time <= cyc) ids.push_back(id);
      end
      if (ids.size() != 0 && chance(valid_pct)) begin
        b_id = ids[$urandom_range(ids.size()-1)];
        b_valid = 1'b1;
        b.id = 4'(b_id);
        b.resp = b_pend[b_id][0].fail ? (chance(50) ? AxiRespSlverr : AxiRespDecerr) : AxiRespOkay;
      end
    end
    b_hold = b_valid && !b_ready;
    if (b_valid && b_ready) begin
      WrBurst burst = b_pend[b_id].pop_front();
      if (burst.fail) begin
        axi_err_t expected;
        expected.stream = axi_stream_e'(4'(b_id));
        expected.is_write = 1'b1;
        expected.resp = b.resp;
        expected.addr = AddrWidth'(burst.addr);
        err_expected.push_back(expected);
        wr_errors++;
      end
      foreach (wr_out[i]) begin
        if (wr_out[i] == burst) begin
          wr_out.delete(i);
          break;
        end
      end
      wr_outstanding--;
    end
  endtask

  // ===========================================================================
  // STREAM DRIVERS
  // ===========================================================================
  function automatic void next_read(int s, output longint unsigned addr, output int len);
    case (rd_gen[s])
      GEN_SPREAD: begin
        len  = $urandom_range(15);
        addr = StreamBase + 64'h4_0000 * s + 64'h1000 * $urandom_range(255);
      end
      GEN_SEQ: begin
        len  = 15;
        addr = rd_seq_addr[s];
        rd_seq_addr[s] += 512;
      end
      default: random_burst(addr, len, random_pages);
    endcase
  endfunction

  function automatic void next_write(int s, output longint unsigned addr, output int len);
    case (wr_gen[s])
      GEN_SPREAD: begin
        len  = 0;
        addr = StreamBase + 64'h4_0000 * s + 64'h40 * $urandom_range(4095);
      end
      GEN_SEQ: begin
        len  = 0;
        addr = wr_seq_addr[s];
        wr_seq_addr[s] += 32;
      end
      default: begin
        // Often continue the last request to exercise coalescing
        if (chance(50) && wr_seq_addr[s] != 0) begin
          int room;
          addr = wr_seq_addr[s];
          if (((addr >> 12) - (RegionBase >> 12)) >= random_pages) addr = RegionBase;
          room = 128 - int'((addr & 64'hFFF) >> 5);
          len  = $urandom_range((room > 4 ? 4 : room) - 1);
        end else begin
          random_burst(addr, len, random_pages);
        end
        wr_seq_addr[s] = addr + 32 * (len + 1);
      end
    endcase
  endfunction

  task automatic stream_reads(int s);
    if (rd_req_fired[s]) rd_req_valid[s] = 1'b0;
    if (!rd_req_valid[s] && rd_gen[s] != GEN_OFF && chance(rd_rate[s])) begin
      longint unsigned addr;
      int len;
      next_read(s, addr, len);
      rd_req_valid[s] = 1'b1;
      rd_req[s].addr  = AddrWidth'(addr);
      rd_req[s].len   = 8'(len);
    end
    rd_req_fired[s] = rd_req_valid[s] && rd_req_ready[s];
    if (rd_req_fired[s]) begin
      StreamReq req = new();
      req.addr = rd_req[s].addr;
      req.len = int'(rd_req[s].len);
      req.req_time = cyc;
      req.beat = 0;
      rd_active[s].push_back(req);
    end

    // Read data
    rd_ready[s] = chance(unit_ready_pct);
    if (rd_valid[s] && rd_ready[s]) begin
      StreamReq req;
      axi_r_t seen;
      longint unsigned addr;
      if (rd_active[s].size() == 0) $fatal(1, "stream %0d got read data it did not ask for", s);
      if (r_seen[s].size() == 0) $fatal(1, "stream %0d got a beat the memory never sent", s);
      req  = rd_active[s][0];
      seen = r_seen[s].pop_front();
      addr = req.addr + 32 * req.beat;
      if (rd_data[s].data != seen.data || rd_data[s].last != seen.last
          || rd_data[s].err != (seen.resp != AxiRespOkay)) begin
        $fatal(1, "stream %0d read beat differs from the memory's R beat", s);
      end
      if (rd_data[s].last != (req.beat == req.len)) $fatal(1, "stream %0d last flag wrong", s);
      if (!rd_data[s].err) check_fresh(s, req, addr, rd_data[s].data);
      rd_beats++;
      if (req.beat == req.len) void'(rd_active[s].pop_front());
      else req.beat++;
    end
  endtask

  // Data must be no older than any write the stream could have seen finish
  task automatic check_fresh(int s, StreamReq req, longint unsigned addr,
                             logic [AxiDataWidth-1:0] data);
    int serial = int'(data[95:64]);
    if (data[39:0] != addr[39:0])
      $fatal(1, "stream %0d read %h returned data of %h", s, addr, data[39:0]);
    if ((addr >> 12) == PoisonPage) return;
    if (serial != 0 && !wreq_req_time.exists(serial))
      $fatal(1, "read %h returned unknown write", addr);
    if (!history.exists(addr)) return;
    fresh_checks++;
    foreach (history[addr][i]) begin
      int other = history[addr][i];
      bit seen_done = (wreq_rsp_time[other] < req.req_time)
          || (wreq_stream[other] == s && wreq_req_time[other] < req.req_time);
      longint got_done = (serial == 0) ? -1 : wreq_rsp_time[serial];
      if (seen_done && got_done < wreq_req_time[other]) begin
        $fatal(1, "stream %0d read %h at %0d returned write %0d, older than write %0d", s, addr,
               req.req_time, serial, other);
      end
    end
  endtask

  task automatic stream_writes(int s);
    if (wr_req_fired[s]) wr_req_valid[s] = 1'b0;
    if (!wr_req_valid[s] && wr_gen[s] != GEN_OFF && chance(wr_rate[s])) begin
      longint unsigned addr;
      int len;
      next_write(s, addr, len);
      wr_req_valid[s] = 1'b1;
      wr_req[s].addr  = AddrWidth'(addr);
      wr_req[s].len   = 8'(len);
      // Data goes out as soon as it exists, before or after the request is taken
      for (int i = 0; i <= len; i++) begin
        mem_wdata_t beat;
        logic [AxiStrbWidth-1:0] strb = chance(80) ? '1 : AxiStrbWidth'($urandom());
        beat.data = beat_data(addr + 32 * i, s, next_serial, i, strb);
        beat.strb = strb;
        beat.last = (i == len);
        wdata_q[s].push_back(beat);
      end
      wreq_stream[next_serial]   = s;
      wreq_req_time[next_serial] = Never;
      wreq_rsp_time[next_serial] = Never;
      next_serial++;
    end
    wr_req_fired[s] = wr_req_valid[s] && wr_req_ready[s];
    if (wr_req_fired[s]) begin
      StreamReq req = new();
      req.addr = wr_req[s].addr;
      req.len = int'(wr_req[s].len);
      req.req_time = cyc;
      req.serial = int'(wdata_q[s][wdata_q[s].size()-1].data[95:64]);
      wreq_req_time[req.serial] = cyc;
      for (int i = 0; i <= req.len; i++) history[req.addr+32*i].push_back(req.serial);
      wr_aw_wait[s].push_back(req);
      wr_rsp_wait[s].push_back(req);
      wr_requests++;
    end

    // Write data
    if (wr_fired[s]) void'(wdata_q[s].pop_front());
    wr_valid[s] = (wdata_q[s].size() != 0);
    if (wr_valid[s]) wr_data[s] = wdata_q[s][0];
    wr_fired[s] = wr_valid[s] && wr_ready[s];
    if (wr_fired[s]) wr_beats_total++;

    // Responses
    wr_rsp_ready[s] = chance(unit_ready_pct);
    if (wr_rsp_valid[s] && wr_rsp_ready[s]) begin
      StreamReq req;
      if (wr_rsp_wait[s].size() == 0) $fatal(1, "stream %0d got a response it did not ask for", s);
      req = wr_rsp_wait[s].pop_front();
      if (!wreq_fail.exists(req.serial)) $fatal(1, "stream %0d response before its AW", s);
      if (wr_rsp[s].err != wreq_fail[req.serial]) begin
        $fatal(1, "stream %0d response err %0d, expected %0d", s, wr_rsp[s].err,
               wreq_fail[req.serial]);
      end
      wreq_rsp_time[req.serial] = cyc;
    end
  endtask

  // Error pulses against the expected reports
  task automatic check_errors();
    if (err_valid) begin
      bit found = 1'b0;
      foreach (err_expected[i]) begin
        if (err_expected[i] == err) begin
          err_expected.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found) $fatal(1, "unexpected error report %p", err);
      errors_seen++;
    end
  endtask

  task automatic check_beats();
    for (int s = 0; s < NumStreams; s++) begin
      if (rd_beat[s] != (rd_valid[s] && rd_ready[s])) $fatal(1, "rd_beat_o[%0d] wrong", s);
      if (wr_beat[s] != (wr_valid[s] && wr_ready[s])) $fatal(1, "wr_beat_o[%0d] wrong", s);
    end
  endtask

  // ===========================================================================
  // CYCLE LOOP
  // ===========================================================================
  // Every DUT output comes from a register, so inputs are set and transfers
  // decided together at the falling edge.
  always @(negedge clk) begin
    if (rst_n && !done) begin
      cyc++;
      mem_ar();
      mem_r();
      mem_aw();
      mem_w();
      mem_b();
      for (int s = 0; s < NumStreams; s++) begin
        stream_reads(s);
        stream_writes(s);
      end
      check_errors();
      if (rate_on) rate_cycles++;
      if (cyc > MaxCycles) $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  // Beat strobes follow the ready inputs combinationally, so look after they settle
  always @(negedge clk) begin
    #1;
    if (rst_n && !done) check_beats();
  end

  function automatic bit drained();
    bit empty = idle && rd_outstanding == 0 && wr_outstanding == 0 && aw_pend.size() == 0
        && w_pend.size() == 0;
    for (int s = 0; s < NumStreams; s++) begin
      empty &= rd_active[s].size() == 0 && wr_rsp_wait[s].size() == 0 && wdata_q[s].size() == 0
          && wr_aw_wait[s].size() == 0 && !rd_req_valid[s] && !wr_req_valid[s];
    end
    return empty;
  endfunction

  task automatic set_gen(gen_e rd_mode, gen_e wr_mode, int rd_pct, int wr_pct);
    for (int s = 0; s < NumStreams; s++) begin
      rd_gen[s]  = rd_mode;
      wr_gen[s]  = wr_mode;
      rd_rate[s] = rd_pct;
      wr_rate[s] = wr_pct;
    end
  endtask

  task automatic drain(string phase);
    set_gen(GEN_OFF, GEN_OFF, 0, 0);
    while (!drained()) @(negedge clk);
    repeat (4) @(negedge clk);
    if (!drained()) $fatal(1, "%s: not idle after drain", phase);
    $display("%s: done at cycle %0d", phase, cyc);
  endtask

  // ===========================================================================
  // PHASES
  // ===========================================================================
  initial begin
    void'($urandom(Seed));
    rd_req_valid = '0;
    wr_req_valid = '0;
    wr_valid = '0;
    rd_ready = '0;
    wr_rsp_ready = '0;
    rd_req = '0;
    wr_req = '0;
    wr_data = '0;
    ar_ready = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    r_valid = 1'b0;
    b_valid = 1'b0;
    r = '0;
    b = '0;
    for (int s = 0; s < NumStreams; s++) begin
      rd_req_fired[s] = 1'b0;
      wr_req_fired[s] = 1'b0;
      wr_fired[s] = 1'b0;
      wr_seq_addr[s] = 0;
    end
    set_gen(GEN_OFF, GEN_OFF, 0, 0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic on a few pages with backpressure, errors and hazards
    ready_pct = 70;
    ar_ready_pct = 70;
    valid_pct = 75;
    unit_ready_pct = 85;
    lat_min = 1;
    lat_max = 60;
    rd_err_pct = 2;
    wr_err_pct = 40;
    set_gen(GEN_RANDOM, GEN_RANDOM, 40, 40);
    repeat (PhaseRandomCycles) @(negedge clk);
    drain("random");

    // Slow AR on two pages, so that reads wait after the guard has passed them
    ready_pct = 90;
    ar_ready_pct = 15;
    random_pages = 2;
    rd_err_pct = 0;
    wr_err_pct = 0;
    set_gen(GEN_RANDOM, GEN_RANDOM, 50, 30);
    repeat (PhaseRandomCycles / 2) @(negedge clk);
    drain("slow AR");
    random_pages = RandomPages;
    ar_ready_pct = 100;

    // Long latency to reach both outstanding limits
    ready_pct = 100;
    valid_pct = 100;
    unit_ready_pct = 100;
    lat_min = 300;
    lat_max = 400;
    rd_err_pct = 0;
    wr_err_pct = 0;
    set_gen(GEN_SPREAD, GEN_SPREAD, 100, 100);
    repeat (PhaseDeepCycles) @(negedge clk);
    drain("deep");
    if (max_rd_outstanding != AxiMaxReads || max_wr_outstanding != AxiMaxWrites) begin
      $fatal(1, "outstanding limits not reached: %0d reads, %0d writes", max_rd_outstanding,
             max_wr_outstanding);
    end

    // Rate: 16-beat reads on two streams, coalesced single-beat writes
    lat_min = 40;
    lat_max = 40;
    set_gen(GEN_OFF, GEN_OFF, 0, 0);
    for (int s = 0; s < NumStreams; s++) begin
      rd_seq_addr[s] = StreamBase + 64'h10_0000 * (s + 1);
      wr_seq_addr[s] = StreamBase + 64'h10_0000 * (s + 5);
    end
    rd_gen[STR_TILE]   = GEN_SEQ;
    rd_rate[STR_TILE]  = 100;
    rd_gen[STR_META]   = GEN_SEQ;
    rd_rate[STR_META]  = 100;
    wr_gen[STR_CLEAR]  = GEN_SEQ;
    wr_rate[STR_CLEAR] = 100;
    repeat (RateWarmup) @(negedge clk);
    rate_on = 1'b1;
    repeat (PhaseRateCycles) @(negedge clk);
    rate_on = 1'b0;
    drain("rate");

    // Summary
    if (err_expected.size() != 0)
      $fatal(1, "%0d error responses never reported", err_expected.size());
    $display("reads: %0d bursts, %0d beats checked, %0d freshness checks", rd_bursts, rd_beats,
             fresh_checks);
    $display("writes: %0d requests, %0d AW bursts, %0d coalesced, %0d beats", wr_requests,
             aw_bursts, merged_bursts, wr_beats_total);
    $display("errors: %0d read, %0d write, %0d reported; %0d hazard compares", rd_errors,
             wr_errors, errors_seen, hazard_checks);
    $display("max outstanding: %0d reads, %0d writes", max_rd_outstanding, max_wr_outstanding);
    $display("rate: R %0.3f W %0.3f beats per clock over %0d cycles", real'(rate_r) / rate_cycles,
             real'(rate_w) / rate_cycles, rate_cycles);
    if (merged_bursts == 0 || rd_errors == 0 || wr_errors == 0 || fresh_checks == 0) begin
      $fatal(1, "a checked feature was never exercised");
    end
    if (real'(rate_r) / rate_cycles < MinRate || real'(rate_w) / rate_cycles < MinRate) begin
      $fatal(1, "rate below %0.2f beats per clock", MinRate);
    end
    done = 1'b1;
    $display("TEST PASSED");
    $finish;
  end

endmodule
