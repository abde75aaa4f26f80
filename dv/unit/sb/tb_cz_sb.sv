// Unit testbench of the ordering scoreboard against the result order rules.
module tb_cz_sb;
  import cz_pkg::*;

  localparam int unsigned NumTags = 256;
  localparam int unsigned NumTiles = 12;
  localparam longint PhaseLimit = 400_000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic clk;
  logic rst_n;
  surface_t surface;
  draw_ctx_t [NumCtx-1:0] ctx;
  logic in_valid;
  logic in_ready;
  pkt_req_t in_pkt;
  logic out_valid;
  logic out_ready;
  ds_req_t out_req;
  logic sh_req_valid;
  logic sh_req_ready;
  shader_req_t sh_req;
  logic sh_ret_valid;
  logic sh_ret_ready;
  shader_ret_t sh_ret;
  logic idle;

  cz_sb dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .surface_i     (surface),
      .ctx_i         (ctx),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_i          (in_pkt),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready),
      .out_o         (out_req),
      .sh_req_valid_o(sh_req_valid),
      .sh_req_ready_i(sh_req_ready),
      .sh_req_o      (sh_req),
      .sh_ret_valid_i(sh_ret_valid),
      .sh_ret_ready_o(sh_ret_ready),
      .sh_ret_i      (sh_ret),
      .idle_o        (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // KNOBS
  // ===========================================================================
  int in_pct;  // chance of offering a packet in a cycle
  int out_pct;  // out_ready
  int req_pct;  // sh_req_ready
  int lat_min;  // shader latency after the request, in cycles
  int lat_max;
  bit shader_hold;  // shader keeps every quad
  int late_pct;  // visits of late-Z or depth-export contexts
  int discard_pct;  // late-Z returns that drop every sample
  int zero_pct;  // packets without coverage
  int full_pct;  // packets with every lane covered
  int hot_tiles;  // tiles the visits are drawn from
  bit gen_enable;
  bit return_oldest;  // return the oldest held quad once
  bit return_in_order;  // ready quads come back in request order
  bit pattern;  // alternate late and converted visits on one tile
  bit out_bursts;  // out_ready in runs of one to eight cycles
  int out_run;
  bit out_state;
  int visit_budget;

  // ===========================================================================
  // STATE
  // ===========================================================================
  typedef struct packed {
    logic [7:0] sb_tag;
    int qk;  // packet index * 8 + quad
    longint ready;
  } pool_t;

  longint cycle;
  int next_idx;
  int visits_made;
  int visits_closed;
  int send_q[$];  // packet indices not yet offered
  int cur_in;  // packet on the input port

  // per packet, by index
  pkt_req_t pk[int];
  int pk_visit[int];
  bit pk_late[int];
  bit pk_lz[int];
  bit pk_exp[int];
  bit [7:0] pk_covq[int];
  bit [7:0] pk_reqq[int];
  bit [7:0] pk_outq[int];
  bit pk_early[int];
  bit pk_done[int];
  longint pk_accept[int];
  int tag_idx[int];

  // per quad, by packet index * 8 + quad
  logic [QuadSamples-1:0] rq_cov[int];  // request
  logic [QuadSamples-1:0] rv_cov[int];  // return
  quad_depth_t rv_depth[int];
  bit rv_done[int];
  longint qk_depart[int];

  int lat_fixed[int];  // shader latency of chosen quads
  int gap_before[int];  // idle input cycles before chosen packets
  int gap_left;
  bit discard_all[int];  // chosen quads come back without coverage

  // per visit
  int vis_first[int];
  int vis_last[int];
  int vis_released[int];

  int last_pos[int];  // last packet index per quad position
  int key_split[int][$];  // split packets per {slot, pkt_slot}
  int last_early;

  pool_t pool[$];
  bit sh_busy[NumTags];
  bit presenting;
  pool_t present;
  int max_pool;

  int incomplete;
  longint stat_packets;
  longint stat_quads;
  longint stat_converted;
  longint stat_discarded;
  longint stat_deferred;
  longint stat_early_release;
  longint stat_pos_waits;

  bit measuring;
  longint meas_first;
  longint meas_last;
  longint meas_count;
  bit meas_quads;  // count quads, else early packets

  // tiles
  logic [7:0] tile_slot[NumTiles];
  logic [7:0] tile_layer[NumTiles];
  logic [8:0] tile_tx[NumTiles];
  logic [8:0] tile_ty[NumTiles];

  function automatic void fail(string message);
    $display("TEST FAILED");
    $fatal(1, "tb_cz_sb [%0d]: %s", cycle, message);
  endfunction

  // ===========================================================================
  // SPECIFICATION HELPERS
  // ===========================================================================
  function automatic int samples();
    return 1 << surface.msaa;
  endfunction

  function automatic int pkt_slots();
    return 2 * samples();
  endfunction

  function automatic int quads_per_pkt();
    return 8 / samples();
  endfunction

  // Quad q holds lanes 4mq .. 4mq+4m-1
  function automatic bit [7:0] covered_quads(smask_t coverage);
    bit [7:0] quads;
    int m;
    m = samples();
    quads = '0;
    for (int lane = 0; lane < PktSamples; lane++) begin
      if (coverage[lane]) quads[lane/(4*m)] = 1'b1;
    end
    return quads;
  endfunction

  function automatic depth_t canon(depth_t value);
    if (surface.fmt == FMT_D24) return {8'h00, value[23:0]};
    if (value == 32'h8000_0000) return '0;
    if (value[30:23] == 8'hFF && value[22:0] != '0) return '0;
    return value;
  endfunction

  // Top-left pixel of quad q of packet slot p, from the slot table and quad numbering
  function automatic void quad_origin(int p, int q, output int x, output int y);
    int width, height, ox, oy, found;
    found = 0;
    case (surface.msaa)
      MSAA_1X: begin
        width = 8;
        height = 4;
        ox = 0;
        oy = 4 * p;
      end
      MSAA_2X: begin
        width = 8;
        height = 2;
        ox = 0;
        oy = 2 * p;
      end
      default: begin
        width = 4;
        height = 2;
        ox = 4 * (p % 2);
        oy = 2 * (p / 2);
      end
    endcase
    x = 0;
    y = 0;
    for (int py = 0; py < height; py++) begin
      for (int px = 0; px < width; px++) begin
        int number;
        number = (surface.msaa == MSAA_1X) ? 4 * (py / 2) + px / 2 : px / 2;
        if (number == q && found == 0) begin
          x = ox + px;
          y = oy + py;
          found = 1;
        end
      end
    end
    if (found == 0) fail($sformatf("quad %0d does not exist in slot %0d", q, p));
  endfunction

  function automatic int pos_key(logic [7:0] slot, logic [2:0] pkt_slot, int q);
    return int'(slot) * 64 + int'(pkt_slot) * 8 + q;
  endfunction

  // ===========================================================================
  // STIMULUS
  // ===========================================================================
  function automatic depth_t random_depth();
    case ($urandom_range(
        0, 19
    ))
      0: return 32'h8000_0000;
      1: return 32'h7FC0_0001;
      2: return 32'hFF80_0000;
      3: return 32'h7F80_0000;
      default: return $urandom();
    endcase
  endfunction

  function automatic smask_t random_coverage();
    int roll;
    smask_t cov;
    int m;
    m = samples();
    roll = $urandom_range(0, 99);
    if (roll < zero_pct) return '0;
    if (roll < zero_pct + full_pct) return '1;
    cov = '0;
    for (int q = 0; q < quads_per_pkt(); q++) begin
      if ($urandom_range(0, 2) != 0) begin
        for (int j = 0; j < 4 * m; j++) cov[4*m*q+j] = ($urandom_range(0, 2) != 0);
      end
    end
    return cov;
  endfunction

  function automatic void gen_visit();
    int tile;
    int count;
    int order [8];
    int c;
    bit late;
    logic fp, bf, us;
    tile  = $urandom_range(0, hot_tiles - 1);
    count = $urandom_range(1, pkt_slots());
    for (int i = 0; i < 8; i++) order[i] = i;
    for (int i = pkt_slots() - 1; i > 0; i--) begin
      int j, t;
      j = $urandom_range(0, i);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    late = ($urandom_range(0, 99) < late_pct);
    if (pattern) begin
      // a late quad on slot 0, then an early visit converted on slot 0 whose
      // other packets stay early
      late  = (visits_made % 2 == 0);
      count = late ? 1 : pkt_slots();
      for (int i = 0; i < 8; i++) order[i] = i;
    end
    c = late ? $urandom_range(4, 7) : $urandom_range(0, 3);
    fp = ($urandom_range(0, 3) == 0);
    bf = $urandom_range(0, 1);
    us = $urandom_range(0, 1);
    vis_first[visits_made] = next_idx;
    vis_last[visits_made] = next_idx + count - 1;
    vis_released[visits_made] = 0;
    for (int k = 0; k < count; k++) begin
      pkt_req_t p;
      int idx;
      idx = next_idx++;
      if (idx >= 60_000) fail("packet tags would repeat");
      p = '0;
      p.req.is_quad = 1'b0;
      p.req.slot = tile_slot[tile];
      p.req.pkt_slot = 3'(order[k]);
      p.req.ctx = ctx_t'(c);
      p.req.force_pass = fp;
      p.req.back_facing = bf;
      p.req.use_stencil = us;
      p.req.coverage = random_coverage();
      if (pattern) begin
        // quad 0 for the late packet, quad 1 for the converted one
        smask_t quad0;
        quad0 = smask_t'((64'd1 << (4 * samples())) - 1);
        if (late) p.req.coverage = quad0;
        else if (k == 0) p.req.coverage = quad0 << (4 * samples());
        else p.req.coverage = '1;
      end
      for (int lane = 0; lane < PktSamples; lane++) p.req.depth[lane] = random_depth();
      p.req.tag = 16'(idx);
      p.req.release_tile = (k == count - 1);
      p.req.bubble = 1'b0;
      p.layer = tile_layer[tile];
      p.tile_x = tile_tx[tile];
      p.tile_y = tile_ty[tile];
      pk[idx] = p;
      pk_visit[idx] = visits_made;
      pk_lz[idx] = ctx[c].late_z;
      pk_exp[idx] = ctx[c].depth_export;
      pk_late[idx] = ctx[c].late_z || ctx[c].depth_export;
      pk_covq[idx] = covered_quads(p.req.coverage);
      pk_reqq[idx] = '0;
      pk_outq[idx] = '0;
      pk_early[idx] = 1'b0;
      pk_done[idx] = 1'b0;
      tag_idx[idx] = idx;
      send_q.push_back(idx);
    end
    visits_made++;
  endfunction

  // One packet of tile 0 in a directed case. A visit opens with the first
  // packet after a last one.
  bit case_open;

  function automatic int case_packet(int c, int pkt_slot, smask_t coverage, bit last, int tile = 0);
    pkt_req_t p;
    int idx;
    idx = next_idx++;
    if (!case_open) begin
      vis_first[visits_made] = idx;
      vis_released[visits_made] = 0;
      case_open = 1'b1;
    end
    p = '0;
    p.req.slot = tile_slot[tile];
    p.req.pkt_slot = 3'(pkt_slot);
    p.req.ctx = ctx_t'(c);
    p.req.coverage = coverage;
    for (int lane = 0; lane < PktSamples; lane++) p.req.depth[lane] = random_depth();
    p.req.tag = 16'(idx);
    p.req.release_tile = last;
    p.layer = tile_layer[tile];
    p.tile_x = tile_tx[tile];
    p.tile_y = tile_ty[tile];
    pk[idx] = p;
    pk_visit[idx] = visits_made;
    pk_lz[idx] = ctx[c].late_z;
    pk_exp[idx] = ctx[c].depth_export;
    pk_late[idx] = ctx[c].late_z || ctx[c].depth_export;
    pk_covq[idx] = covered_quads(coverage);
    pk_reqq[idx] = '0;
    pk_outq[idx] = '0;
    pk_early[idx] = 1'b0;
    pk_done[idx] = 1'b0;
    tag_idx[idx] = idx;
    send_q.push_back(idx);
    if (last) begin
      vis_last[visits_made] = idx;
      visits_made++;
      case_open = 1'b0;
    end
    return idx;
  endfunction

  // Lanes of quad q at the current mode
  function automatic smask_t quad_lanes(int q);
    smask_t lanes;
    lanes = '0;
    for (int j = 0; j < 4 * samples(); j++) lanes[4*samples()*q+j] = 1'b1;
    return lanes;
  endfunction

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  function automatic void complete(int idx);
    if (pk_done[idx]) fail($sformatf("packet %0d completes twice", idx));
    pk_done[idx] = 1'b1;
    incomplete--;
  endfunction

  function automatic void order_at(int idx, int q);
    int key;
    key = pos_key(pk[idx].req.slot, pk[idx].req.pkt_slot, q);
    if (last_pos.exists(key) && last_pos[key] > idx) begin
      fail($sformatf(
           "packet %0d quad %0d leaves after packet %0d on its position", idx, q, last_pos[key]));
    end
    last_pos[key] = idx;
  endfunction

  // An early packet is converted only while a quad of its packet slot is outstanding.
  function automatic void check_conversion(int idx);
    int key;
    bit found;
    key   = int'({pk[idx].req.slot, pk[idx].req.pkt_slot});
    found = 1'b0;
    if (key_split.exists(key)) begin
      foreach (key_split[key][n]) begin
        int other;
        other = key_split[key][n];
        if (other < idx) begin
          for (int q = 0; q < 8; q++) begin
            int qk;
            qk = other * 8 + q;
            if (pk_covq[other][q] && (!qk_depart.exists(
                    qk
                ) || qk_depart[qk] > pk_accept[idx])) begin
              found = 1'b1;
            end
          end
        end
      end
    end
    if (!found) fail($sformatf("packet %0d converted without an outstanding quad", idx));
    stat_converted++;
  endfunction

  function automatic void note_split(int idx);
    int key;
    key = int'({pk[idx].req.slot, pk[idx].req.pkt_slot});
    if (!key_split.exists(key)) key_split[key] = {};
    // drop packets whose quads all left before this packet arrived
    for (int n = key_split[key].size() - 1; n >= 0; n--) begin
      int other;
      bit live;
      other = key_split[key][n];
      live  = 1'b0;
      for (int q = 0; q < 8; q++) begin
        int qk;
        qk = other * 8 + q;
        if (pk_covq[other][q] && (!qk_depart.exists(qk) || qk_depart[qk] > pk_accept[idx])) begin
          live = 1'b1;
        end
      end
      if (!live) key_split[key].delete(n);
    end
    key_split[key].push_back(idx);
  endfunction

  function automatic void check_request(shader_req_t r);
    int idx, q, m, x, y, qk;
    logic [QuadSamples-1:0] cov;
    if (!tag_idx.exists(int'(r.pkt_tag))) fail("request for an unknown packet");
    idx = tag_idx[int'(r.pkt_tag)];
    q   = int'(r.quad_index);
    m   = samples();
    if (!pk_accept.exists(idx)) fail("request for a packet not accepted");
    if (q >= quads_per_pkt() || !pk_covq[idx][q]) fail("request for an uncovered quad");
    if (pk_reqq[idx][q]) fail("quad requested twice");
    if (sh_busy[r.sb_tag]) fail($sformatf("sb_tag %0d already held by the shader", r.sb_tag));
    if (pk_reqq[idx] == '0) begin
      if (!pk_late[idx]) check_conversion(idx);
      note_split(idx);
    end
    pk_reqq[idx][q] = 1'b1;
    if (r.draw_id != ctx[pk[idx].req.ctx].draw_id) fail("request draw_id");
    if (r.layer != pk[idx].layer) fail("request layer");
    quad_origin(int'(pk[idx].req.pkt_slot), q, x, y);
    if (int'(r.quad_x) != (int'(pk[idx].tile_x) * 8 + x) / 2) fail("request quad_x");
    if (int'(r.quad_y) != (int'(pk[idx].tile_y) * 8 + y) / 2) fail("request quad_y");
    cov = '0;
    for (int j = 0; j < QuadSamples; j++) begin
      depth_t want;
      want = '0;
      if (j < 4 * m) begin
        cov[j] = pk[idx].req.coverage[4*m*q+j];
        want   = canon(pk[idx].req.depth[4*m*q+j]);
      end
      if (r.depth[j] != want) fail($sformatf("request depth element %0d", j));
    end
    if (r.coverage != cov) fail("request coverage");
    qk = idx * 8 + q;
    rq_cov[qk] = cov;
    rv_done[qk] = 1'b0;
    sh_busy[r.sb_tag] = 1'b1;
  endfunction

  // Shader: discards only for late Z, float depths only for depth export
  function automatic shader_ret_t make_return(pool_t entry, shader_req_t r);
    shader_ret_t ret;
    int idx;
    idx = entry.qk / 8;
    ret.sb_tag = entry.sb_tag;
    ret.coverage = r.coverage;
    ret.depth = r.depth;
    if (discard_all.exists(entry.qk)) begin
      ret.coverage = '0;
    end else if (pk_lz[idx]) begin
      if ($urandom_range(0, 99) < discard_pct) ret.coverage = 16'($urandom()) & ~r.coverage;
      else ret.coverage = 16'($urandom()) | ($urandom_range(0, 1) ? r.coverage : '0);
    end
    if (pk_exp[idx]) begin
      for (int j = 0; j < QuadSamples; j++) ret.depth[j] = $urandom();
    end
    return ret;
  endfunction

  shader_req_t req_of[int];  // request per quad, for the return

  function automatic void check_out(ds_req_t o);
    int idx;
    // a bubble only releases the oldest finished visit of its slot and context
    if (o.bubble) begin
      if (o.release_tile) begin
        int found;
        found = -1;
        for (int v = 0; v < visits_made && found < 0; v++) begin
          if (vis_released[v] == 0 && pk[vis_first[v]].req.slot == o.slot
              && pk[vis_first[v]].req.ctx == o.ctx) begin
            found = v;
          end
        end
        if (found < 0) fail("bubble release without a visit");
        for (int i = vis_first[found]; i <= vis_last[found]; i++) begin
          if (!pk_accept.exists(i) || !pk_done[i])
            fail("bubble release before the visit is tested");
        end
        vis_released[found] = 1;
        visits_closed++;
        stat_deferred++;
      end
      return;
    end
    if (!tag_idx.exists(int'(o.tag))) fail("output for an unknown packet");
    idx = tag_idx[int'(o.tag)];
    if (!pk_accept.exists(idx)) fail("output for a packet not accepted");
    if (pk_done[idx]) fail($sformatf("output for completed packet %0d", idx));
    if (o.slot != pk[idx].req.slot || o.pkt_slot != pk[idx].req.pkt_slot
        || o.ctx != pk[idx].req.ctx || o.force_pass != pk[idx].req.force_pass
        || o.back_facing != pk[idx].req.back_facing || o.use_stencil != pk[idx].req.use_stencil) begin
      fail($sformatf("output fields of packet %0d", idx));
    end
    if (!o.is_quad) begin
      // early: whole packet, packet order, only late packets without coverage
      if (pk_outq[idx] != '0) fail("early output of a split packet");
      if (pk_late[idx] && pk_covq[idx] != '0) fail($sformatf("late packet %0d tested early", idx));
      if (o.coverage != pk[idx].req.coverage || o.depth != pk[idx].req.depth) begin
        fail($sformatf("early packet %0d payload", idx));
      end
      if (idx <= last_early) fail($sformatf("early packet %0d after %0d", idx, last_early));
      last_early = idx;
      for (int q = 0; q < 8; q++) if (pk_covq[idx][q]) order_at(idx, q);
      pk_early[idx] = 1'b1;
      complete(idx);
    end else begin
      int q, qk, m;
      q  = int'(o.quad_index);
      qk = idx * 8 + q;
      m  = samples();
      if (q >= quads_per_pkt() || !pk_covq[idx][q]) fail("output of an uncovered quad");
      if (pk_outq[idx][q]) fail($sformatf("packet %0d quad %0d leaves twice", idx, q));
      if (!rv_done.exists(qk) || !rv_done[qk]) fail("quad leaves before its return");
      for (int lane = 0; lane < PktSamples; lane++) begin
        if (lane / (4 * m) == q) begin
          int j;
          j = lane - 4 * m * q;
          if (o.coverage[lane] != (rv_cov[qk][j] && rq_cov[qk][j])) begin
            fail($sformatf("quad coverage lane %0d", lane));
          end
          if (o.depth[lane] != rv_depth[qk][j]) fail($sformatf("quad depth lane %0d", lane));
        end else if (o.coverage[lane]) begin
          fail($sformatf("quad covers lane %0d outside its quad", lane));
        end
      end
      if ((rv_cov[qk] & rq_cov[qk]) == '0) stat_discarded++;
      order_at(idx, q);
      pk_outq[idx][q] = 1'b1;
      qk_depart[qk]   = cycle;
      stat_quads++;
      if (pk_outq[idx] == pk_covq[idx]) complete(idx);
    end

    // tile release once, after every packet and quad of the visit
    if (o.release_tile) begin
      int v;
      v = pk_visit[idx];
      if (vis_released[v] != 0) fail($sformatf("visit %0d released twice", v));
      for (int i = vis_first[v]; i <= vis_last[v]; i++) begin
        if (!pk_accept.exists(i) || !pk_done[i]) begin
          fail($sformatf("visit %0d released before packet %0d is tested", v, i));
        end
      end
      vis_released[v] = 1;
      visits_closed++;
      if (!pk[vis_last[v]].req.release_tile || o.is_quad || idx != vis_last[v]) stat_deferred++;
      else stat_early_release++;
    end
  endfunction

  // ===========================================================================
  // CYCLE PROCESS
  // ===========================================================================
  function automatic void clear_state();
    send_q.delete();
    pk.delete();
    pk_visit.delete();
    pk_late.delete();
    pk_lz.delete();
    pk_exp.delete();
    pk_covq.delete();
    pk_reqq.delete();
    pk_outq.delete();
    pk_early.delete();
    pk_done.delete();
    pk_accept.delete();
    tag_idx.delete();
    rq_cov.delete();
    rv_cov.delete();
    rv_depth.delete();
    rv_done.delete();
    qk_depart.delete();
    req_of.delete();
    vis_first.delete();
    vis_last.delete();
    vis_released.delete();
    last_pos.delete();
    key_split.delete();
    lat_fixed.delete();
    gap_before.delete();
    gap_left = 0;
    discard_all.delete();
    pool.delete();
    for (int t = 0; t < NumTags; t++) sh_busy[t] = 1'b0;
    presenting = 1'b0;
    case_open = 1'b0;
    last_early = -1;
    incomplete = 0;
    next_idx = 0;
    visits_made = 0;
    visits_closed = 0;
    cur_in = -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
      in_valid <= 1'b0;
      out_ready <= 1'b0;
      sh_req_ready <= 1'b0;
      sh_ret_valid <= 1'b0;
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;

      // input handshake
      if (in_valid && in_ready) begin
        pk_accept[cur_in] = cycle;
        incomplete++;
        stat_packets++;
        cur_in = -1;
        if (send_q.size() > 0 && gap_before.exists(send_q[0])) gap_left = gap_before[send_q[0]];
      end

      // shader request
      if (sh_req_valid && sh_req_ready) begin
        pool_t entry;
        int lat;
        check_request(sh_req);
        entry.sb_tag = sh_req.sb_tag;
        entry.qk = tag_idx[int'(sh_req.pkt_tag)] * 8 + int'(sh_req.quad_index);
        if (lat_fixed.exists(entry.qk)) lat = lat_fixed[entry.qk];
        else lat = $urandom_range(lat_min, lat_max);
        entry.ready = cycle + longint'(lat);
        req_of[entry.qk] = sh_req;
        pool.push_back(entry);
        if (pool.size() > max_pool) max_pool = pool.size();
      end

      // shader return
      if (sh_ret_valid && sh_ret_ready) begin
        rv_cov[present.qk] = sh_ret.coverage;
        rv_depth[present.qk] = sh_ret.depth;
        rv_done[present.qk] = 1'b1;
        sh_busy[present.sb_tag] = 1'b0;
        presenting = 1'b0;
      end

      // output
      if (out_valid && out_ready) begin
        check_out(out_req);
        if (measuring && (meas_quads == out_req.is_quad)) begin
          if (meas_count == 0) meas_first = cycle;
          meas_last = cycle;
          meas_count++;
        end
      end

      if (idle && (incomplete > 0 || pool.size() > 0 || presenting)) begin
        if (!(incomplete == 1 && in_valid && in_ready && pool.size() == 0 && !presenting)) begin
          fail("idle with work outstanding");
        end
      end

      // next input
      if (cur_in < 0) begin
        if (send_q.size() == 0 && gen_enable && visits_made < visit_budget) gen_visit();
        if (gap_left > 0) begin
          gap_left--;
          in_valid <= 1'b0;
        end else if (send_q.size() > 0 && $urandom_range(0, 99) < in_pct) begin
          cur_in = send_q.pop_front();
          in_pkt   <= pk[cur_in];
          in_valid <= 1'b1;
        end else begin
          in_valid <= 1'b0;
        end
      end

      // one return of the oldest quad while the others are held
      if (!presenting && return_oldest && pool.size() > 0) begin
        int chosen;
        chosen = 0;
        foreach (pool[n]) if (pool[n].qk < pool[chosen].qk) chosen = n;
        present = pool[chosen];
        presenting = 1'b1;
        pool.delete(chosen);
        return_oldest = 1'b0;
        sh_ret <= make_return(present, req_of[present.qk]);
      end

      // next return, any ready quad in any order
      if (!presenting && !shader_hold && pool.size() > 0) begin
        int ready_count;
        int pick;
        ready_count = 0;
        foreach (pool[n]) if (pool[n].ready <= cycle) ready_count++;
        if (ready_count > 0) begin
          int chosen;
          chosen = -1;
          pick   = $urandom_range(0, ready_count - 1);
          foreach (pool[n]) begin
            if (pool[n].ready <= cycle) begin
              if (return_in_order ? (chosen < 0) : (pick == 0)) chosen = n;
              pick--;
            end
          end
          present = pool[chosen];
          presenting = 1'b1;
          pool.delete(chosen);
        end
        if (presenting) sh_ret <= make_return(present, req_of[present.qk]);
      end
      sh_ret_valid <= presenting;

      if (out_bursts) begin
        if (out_run == 0) begin
          out_state = ($urandom_range(0, 99) < out_pct);
          out_run   = $urandom_range(1, 8);
        end
        out_run--;
        out_ready <= out_state;
      end else begin
        out_ready <= ($urandom_range(0, 99) < out_pct);
      end
      sh_req_ready <= ($urandom_range(0, 99) < req_pct);
    end
  end

  // ===========================================================================
  // PHASES
  // ===========================================================================
  function automatic void set_contexts();
    for (int c = 0; c < NumCtx; c++) begin
      ctx[c] = '0;
      ctx[c].valid = 1'b1;
      ctx[c].draw_id = draw_id_t'(8'h30 + c * 7);
    end
    ctx[4].late_z = 1'b1;
    ctx[5].late_z = 1'b1;
    ctx[6].depth_export = 1'b1;
    ctx[7].late_z = 1'b1;
    ctx[7].depth_export = 1'b1;
  endfunction

  function automatic void default_knobs();
    in_pct = 80;
    out_pct = 80;
    req_pct = 80;
    lat_min = 0;
    lat_max = 60;
    shader_hold = 1'b0;
    late_pct = 50;
    discard_pct = 15;
    zero_pct = 8;
    full_pct = 20;
    hot_tiles = 3;
    pattern = 1'b0;
    out_bursts = 1'b0;
    return_in_order = 1'b0;
  endfunction

  function automatic void full_rate_knobs();
    default_knobs();
    in_pct  = 100;
    out_pct = 100;
    req_pct = 100;
  endfunction

  task automatic start_full_rate(msaa_e msaa);
    full_rate_knobs();
    @(negedge clk);
    surface.msaa = msaa;
  endtask

  // Random visits from the next falling edge on
  task automatic start_traffic(msaa_e msaa, int visits);
    @(negedge clk);
    surface.msaa = msaa;
    visit_budget = visits_made + visits;
    gen_enable   = 1'b1;
  endtask

  // Wait until the stalled shader holds every tag
  task automatic wait_tags_held(int settle);
    longint start;
    visit_budget = visits_made;
    start = cycle;
    while (pool.size() < NumTags && cycle - start < 5000) @(posedge clk);
    repeat (settle) @(posedge clk);
    if (pool.size() != NumTags) fail("shader does not hold every tag");
  endtask

  task automatic wait_drained(string name);
    longint start;
    start = cycle;
    while (!(send_q.size() == 0 && cur_in < 0 && incomplete == 0 && pool.size() == 0
             && !presenting && visits_made >= visit_budget)) begin
      @(posedge clk);
      if (cycle - start > PhaseLimit) begin
        fail($sformatf(
             "%s: no progress, %0d packets and %0d quads outstanding", name, incomplete, pool.size()
             ));
      end
    end
    repeat (4) @(posedge clk);
    if (!idle) fail($sformatf("%s: not idle after the drain", name));
    for (int v = 0; v < visits_made; v++) begin
      if (vis_released[v] != 1)
        fail($sformatf("%s: visit %0d released %0d times", name, v, vis_released[v]));
    end
  endtask

  task automatic run_phase(string name, msaa_e msaa, fmt_e fmt, int visits);
    longint quads_before;
    quads_before = stat_quads;
    start_traffic(msaa, visits);
    surface.fmt = fmt;
    wait_drained(name);
    gen_enable = 1'b0;
    $display("tb_cz_sb: %s done, %0d visits, %0d quads, cycle %0d", name, visits,
             stat_quads - quads_before, cycle);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Rate over a stream, from the first to the last counted output
  task automatic measure(string name, msaa_e msaa, bit quads, int visits, output real rate);
    full_rate_knobs();
    lat_min = 0;
    lat_max = 0;
    zero_pct = 0;
    full_pct = 100;
    hot_tiles = NumTiles;
    late_pct = quads ? 100 : 0;
    meas_quads = quads;
    meas_count = 0;
    measuring = 1'b1;
    run_phase(name, msaa, FMT_D32F, visits);
    measuring = 1'b0;
    rate = real'(meas_count - 1) / real'(meas_last - meas_first);
  endtask

  // Model counterexamples, with the deciding return swept over the cycles
  // around the collision
  task automatic run_cases(msaa_e msaa);
    int a, b, c, d;
    start_full_rate(msaa);
    surface.fmt = FMT_D32F;
    for (int sweep = 0; sweep <= 12; sweep++) begin
      // link-release: W links behind a tail that P releases in the same
      // cycle. Late packets on another slot hold S, so the link meets the
      // release.
      for (int pad = 0; pad <= 3; pad++) begin
        a = case_packet(4, 0, quad_lanes(0) | quad_lanes(1), 1'b1);
        for (int k = 0; k < pad; k++) begin
          d = case_packet(5, pkt_slots() - 1, '1, 1'b1);
          for (int q = 0; q < 8; q++) lat_fixed[d*8+q] = 20;
        end
        b = case_packet(0, 0, quad_lanes(0), 1'b0);
        c = case_packet(0, 1, '0, 1'b1);
        lat_fixed[a*8+0] = sweep;
        discard_all[a*8+0] = 1'b1;
        lat_fixed[a*8+1] = 20;
        lat_fixed[b*8+0] = 20;
        visit_budget = visits_made;
        wait_drained($sformatf("case_link_release_%0d_%0d", pad, sweep));
      end

      // s-bypass: an early packet right behind a late one on its quad
      a = case_packet(4, 0, '0, 1'b1);
      b = case_packet(4, 0, quad_lanes(1), 1'b1);
      c = case_packet(0, 0, quad_lanes(1), 1'b1);
      lat_fixed[b*8+1] = sweep;
      visit_budget = visits_made;
      wait_drained($sformatf("case_s_bypass_%0d", sweep));

      // w-bypass: two quads back to back on one position, the younger back first
      a = case_packet(0, 0, '0, 1'b1);
      b = case_packet(4, 0, quad_lanes(1), 1'b1);
      c = case_packet(0, 0, quad_lanes(1), 1'b1);
      lat_fixed[b*8+1] = 20;
      lat_fixed[c*8+1] = sweep;
      visit_budget = visits_made;
      wait_drained($sformatf("case_w_bypass_%0d", sweep));

      // merge-rl: the early last packet leaves R as P releases the visit's
      // quad. The gap before it moves its R cycle.
      for (int gap = 0; gap <= 8; gap++) begin
        a = case_packet(4, 0, quad_lanes(1), 1'b1);
        b = case_packet(0, 0, quad_lanes(0), 1'b0);
        c = case_packet(0, 1, quad_lanes(0), 1'b1);
        lat_fixed[a*8+1] = 30;
        lat_fixed[b*8+0] = sweep;
        gap_before[c] = gap;
        visit_budget = visits_made;
        wait_drained($sformatf("case_merge_rl_%0d_%0d", gap, sweep));
      end

      // return-release: a return in the cycle its predecessor is released
      a = case_packet(0, 0, quad_lanes(0), 1'b1);
      b = case_packet(4, 0, quad_lanes(1), 1'b1);
      c = case_packet(0, 0, quad_lanes(1), 1'b1);
      lat_fixed[b*8+1] = 4;
      lat_fixed[c*8+1] = sweep;
      visit_budget = visits_made;
      wait_drained($sformatf("case_return_release_%0d", sweep));

      // visit-release: last packet in R as the visit's last quad is released
      for (int gap = 0; gap <= 8; gap++) begin
        a = case_packet(4, 0, quad_lanes(1), 1'b1);
        b = case_packet(0, 0, quad_lanes(1), 1'b0);
        d = case_packet(0, 1, '0, 1'b1);
        lat_fixed[a*8+1] = 4;
        lat_fixed[b*8+1] = sweep;
        gap_before[d] = gap;
        visit_budget = visits_made;
        wait_drained($sformatf("case_visit_release_%0d_%0d", gap, sweep));
      end
    end
    $display("tb_cz_sb: model cases done at %0dx, cycle %0d", samples(), cycle);
  endtask

  // Early packets on free slots pass late packets whose quads the shader holds,
  // and wait for a return only when every tag is in use
  task automatic run_early_held();
    int plain[$];
    int last_late;
    longint start;
    start_full_rate(MSAA_4X);

    // early not held
    shader_hold = 1'b1;
    for (int k = 0; k < 20; k++) begin
      void'(case_packet(4, 0, random_coverage() | quad_lanes(0), 1'b1));
    end
    for (int k = 0; k < 20; k++) begin
      plain.push_back(case_packet(k % 4, 1 + k % 7, random_coverage(), 1'b1, 1 + k % 3));
    end
    visit_budget = visits_made;
    start = cycle;
    while (cycle - start < 2000) @(posedge clk);
    foreach (plain[n]) begin
      if (!pk_done[plain[n]]) fail($sformatf("early packet %0d held by late quads", plain[n]));
    end
    shader_hold = 1'b0;
    wait_drained("early_not_held");

    // every tag in use
    shader_hold = 1'b1;
    for (int k = 0; k < NumTags / 2; k++) begin
      void'(case_packet(4, k % 8, quad_lanes(0) | quad_lanes(1), 1'b1, k % NumTiles));
    end
    last_late = case_packet(5, 0, quad_lanes(0), 1'b1, 0);
    void'(case_packet(5, 1, quad_lanes(1), 1'b1, 0));
    plain.delete();
    plain.push_back(case_packet(0, 3, '1, 1'b1, 1));
    wait_tags_held(300);
    // Waiting here is allowed, passing would be better, so only report it.
    if (pk_done[plain[0]]) $display("tb_cz_sb: with every tag in use the early packet passed");
    else $display("tb_cz_sb: with every tag in use the early packet waits for a return");
    return_oldest = 1'b1;
    start = cycle;
    while (!(pk_done[plain[0]] && pk_reqq[last_late] != '0) && cycle - start < 200) begin
      @(posedge clk);
    end
    if (!pk_done[plain[0]]) fail("early packet still held after a tag came free");
    if (pk_reqq[last_late] == '0) fail("late packet not split after a tag came free");
    shader_hold = 1'b0;
    wait_drained("early_behind_full_tags");
    $display("tb_cz_sb: early packets beside held late quads done, cycle %0d", cycle);
  endtask

  // The only free tag comes from the release of a position's tail while the
  // next quad on that position waits in S for a tag
  task automatic run_freed_tag();
    int tail;
    start_full_rate(MSAA_4X);
    shader_hold = 1'b1;
    tail = case_packet(4, 0, quad_lanes(1), 1'b1, 0);
    for (int k = 0; k < NumTags / 2 - 1; k++) begin
      void'(case_packet(4, k % 8, '1, 1'b1, 1 + k % (NumTiles - 1)));
    end
    void'(case_packet(4, 1, quad_lanes(0), 1'b1, 0));
    for (int k = 0; k < 3; k++) void'(case_packet(5, 0, quad_lanes(1), 1'b1, 0));
    wait_tags_held(100);
    return_oldest = 1'b1;
    repeat (50) @(posedge clk);
    if (rv_done.exists(tail * 8 + 1) && !pk_done[tail]) fail("position tail not released");
    shader_hold = 1'b0;
    wait_drained("freed_tag");
    $display("tb_cz_sb: freed tag behind a released tail done, cycle %0d", cycle);
  endtask

  // A quad waits at the ready-queue head while a stream of late quads on one
  // other position, each back from the shader at once and in order, chains
  // release after release. The waiting quad must leave before the stream does.
  task automatic run_chain_passes();
    int waiting;
    int stream_last;
    full_rate_knobs();
    return_in_order = 1'b1;
    @(negedge clk);
    surface.msaa = MSAA_4X;
    lat_fixed[case_packet(4, 0, quad_lanes(0), 1'b1, 1)*8] = 0;
    waiting = case_packet(4, 1, quad_lanes(0), 1'b1, 1);
    lat_fixed[waiting*8] = 0;
    for (int k = 0; k < 1500; k++) begin
      stream_last = case_packet(4, 0, quad_lanes(0), 1'b1, 1);
      lat_fixed[stream_last*8] = 0;
    end
    visit_budget = visits_made;
    wait_drained("chain_passes");
    if (qk_depart[waiting*8] > qk_depart[stream_last*8])
      fail("quad at the ready-queue head left after the whole chained stream");
    $display(
        "tb_cz_sb: chained stream passed the waiting quad, which left %0d cycles before its end",
        qk_depart[stream_last*8] - qk_depart[waiting*8]);
  endtask

  // One late quad per visit with the shader stalled, so every visit record is
  // in use, and more visits wait behind them for a record
  task automatic run_visit_records();
    bit held_visit[int];
    start_full_rate(MSAA_2X);
    shader_hold = 1'b1;
    for (int k = 0; k < NumTags + 8; k++) begin
      smask_t lanes, cov;
      lanes = quad_lanes($urandom_range(0, quads_per_pkt() - 1));
      do cov = lanes & random_coverage(); while (cov == '0);
      void'(case_packet(4 + k % 2, $urandom_range(0, pkt_slots() - 1), cov, 1'b1, k % NumTiles));
    end
    wait_tags_held(300);
    foreach (pool[n]) held_visit[pk_visit[pool[n].qk/8]] = 1'b1;
    if (held_visit.num() != NumTags)
      fail($sformatf("held quads belong to %0d visits, not %0d", held_visit.num(), NumTags));
    shader_hold = 1'b0;
    wait_drained("visit_records");
    $display("tb_cz_sb: every visit record in use, cycle %0d", cycle);
  endtask

  initial begin
    real late_rate_4x, late_rate_1x, early_rate_4x, early_rate_1x;
    int hold_cycles;

    for (int t = 0; t < NumTiles; t++) begin
      tile_slot[t] = 8'(17 * t + 5);
      tile_layer[t] = 8'($urandom());
      tile_tx[t] = 9'($urandom());
      tile_ty[t] = 9'($urandom());
    end
    cycle = 0;
    out_run = 0;
    out_state = 1'b1;
    stat_packets = 0;
    stat_quads = 0;
    stat_converted = 0;
    stat_discarded = 0;
    stat_deferred = 0;
    stat_early_release = 0;
    max_pool = 0;
    measuring = 1'b0;
    gen_enable = 1'b0;
    return_oldest = 1'b0;
    visit_budget = 0;
    surface = '0;
    surface.valid = 1'b1;
    set_contexts();
    default_knobs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // counterexamples of the pipeline model
    case_open = 1'b0;
    run_cases(MSAA_4X);
    run_cases(MSAA_1X);
    run_early_held();
    run_freed_tag();
    run_chain_passes();
    if ($test$plusargs("cases_only")) begin
      $display("TEST PASSED");
      $finish;
    end

    // random mixes in every mode
    run_phase("mix_4x_d32f", MSAA_4X, FMT_D32F, 1500);
    run_phase("mix_2x_d24", MSAA_2X, FMT_D24, 1200);
    run_phase("mix_1x_d32f", MSAA_1X, FMT_D32F, 1200);

    // one hot tile, slow shader, heavy backpressure
    default_knobs();
    hot_tiles = 1;
    lat_max   = 200;
    out_pct   = 30;
    req_pct   = 40;
    run_phase("hot_tile_4x", MSAA_4X, FMT_D32F, 600);

    // short visits on one tile, so early last packets meet the release of
    // their visit's last quad
    default_knobs();
    hot_tiles = 1;
    late_pct = 40;
    lat_max = 4;
    out_pct = 50;
    in_pct = 90;
    full_pct = 30;
    run_phase("short_visits_1x", MSAA_1X, FMT_D24, 3000);
    hot_tiles = 2;
    run_phase("short_visits_2x", MSAA_2X, FMT_D32F, 2000);
    default_knobs();
    pattern = 1'b1;
    hot_tiles = 1;
    lat_max = 8;
    out_pct = 95;
    req_pct = 95;
    in_pct = 100;
    run_phase("converted_then_early_4x", MSAA_4X, FMT_D32F, 2000);
    out_bursts = 1'b1;
    out_pct = 50;
    lat_max = 20;
    run_phase("converted_then_early_2x", MSAA_2X, FMT_D24, 2000);

    // mostly early traffic between rare late quads
    default_knobs();
    late_pct = 10;
    in_pct   = 100;
    out_pct  = 95;
    run_phase("sparse_late_2x", MSAA_2X, FMT_D24, 1500);

    // full scoreboard with the shader stalled
    default_knobs();
    late_pct = 100;
    in_pct = 100;
    zero_pct = 0;
    hot_tiles = NumTiles;
    shader_hold = 1'b1;
    max_pool = 0;
    start_traffic(MSAA_4X, 400);
    hold_cycles = 0;
    while (max_pool < NumTags && hold_cycles < 20_000) begin
      @(posedge clk);
      hold_cycles++;
    end
    repeat (300) @(posedge clk);
    if (max_pool != NumTags)
      fail($sformatf("scoreboard held %0d quads, not %0d", max_pool, NumTags));
    if (in_ready && in_valid) fail("input still taken with every tag in use");
    $display("tb_cz_sb: scoreboard full with %0d quads at the shader", max_pool);
    shader_hold = 1'b0;
    wait_drained("full_scoreboard");
    gen_enable = 1'b0;

    // reset in mid-traffic, then traffic from the first cycle after it
    default_knobs();
    start_traffic(MSAA_1X, 2000);
    repeat ($urandom_range(300, 900)) @(posedge clk);
    if (pool.size() == 0 && incomplete == 0) fail("reset phase had no traffic in flight");
    $display("tb_cz_sb: reset with %0d packets and %0d quads outstanding", incomplete, pool.size());
    gen_enable = 1'b0;
    apply_reset();
    surface.msaa = MSAA_4X;
    run_phase("after_reset_4x", MSAA_4X, FMT_D32F, 800);

    // rates
    measure("rate_late_4x", MSAA_4X, 1'b1, 600, late_rate_4x);
    measure("rate_late_1x", MSAA_1X, 1'b1, 300, late_rate_1x);
    measure("rate_early_4x", MSAA_4X, 1'b0, 600, early_rate_4x);
    measure("rate_early_1x", MSAA_1X, 1'b0, 600, early_rate_1x);

    // every visit record in use
    run_visit_records();

    $display("tb_cz_sb: %0d packets, %0d quads, %0d converted packets, %0d discarded quads",
             stat_packets, stat_quads, stat_converted, stat_discarded);
    $display("tb_cz_sb: %0d visits released on the last early packet, %0d deferred",
             stat_early_release, stat_deferred);
    $display("METRIC late_quads_per_clock_4x %0.3f", late_rate_4x);
    $display("METRIC late_quads_per_clock_1x %0.3f", late_rate_1x);
    $display("METRIC late_quads_per_clock %0.3f",
             (late_rate_4x < late_rate_1x) ? late_rate_4x : late_rate_1x);
    $display("METRIC early_packets_per_clock %0.3f",
             (early_rate_4x < early_rate_1x) ? early_rate_4x : early_rate_1x);
    if (stat_converted == 0 || stat_discarded == 0 || stat_deferred == 0) begin
      fail("random traffic missed conversion, discard or deferred release");
    end
    if (late_rate_4x < 1.0 || late_rate_1x < 1.0) fail("late quads below one per clock");
    if (early_rate_4x < 1.0 || early_rate_1x < 1.0) fail("early packets below one per clock");
    $display("TEST PASSED");
    $finish;
  end

endmodule
