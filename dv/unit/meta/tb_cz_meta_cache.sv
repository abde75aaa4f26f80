// Unit testbench of the metadata cache against a reference entry array and memory model.
module tb_cz_meta_cache;
  import cz_pkg::*;

  localparam int unsigned Watchdog = 20000;
  localparam logic [39:0] MetaBase = 40'h12_3450_0000;
  localparam int NumSets = 3;  // sets the test lines fall into
  localparam int NumTags = 7;  // lines per set, more than the ways
  localparam int EndWays = 4;  // other lines of the set that evict a surface's last line

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  surface_t surface;
  int surface_tiles;  // tiles x and y times layers
  logic lk_in_valid, lk_in_ready;
  tile_ctx_t lk_in;
  logic lk_out_valid, lk_out_ready;
  tile_meta_t lk_out;
  hist_stamp_t hist_stamp, hist_limit, hist_lookups;
  logic [2:0] upd_valid, upd_ready;
  meta_upd_t upd[3];
  logic maint_valid, maint_ready, maint_done;
  maint_op_e maint_op;
  logic rd_req_valid, rd_req_ready;
  mem_req_t rd_req;
  logic rd_valid, rd_ready;
  mem_rdata_t rd_data;
  logic wr_req_valid, wr_req_ready;
  mem_req_t wr_req;
  logic wr_valid, wr_ready;
  mem_wdata_t wr_data;
  logic wr_rsp_valid, wr_rsp_ready;
  mem_wrsp_t wr_rsp;
  logic idle;

  cz_meta_cache dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .lk_valid_i        (lk_in_valid),
      .lk_ready_o        (lk_in_ready),
      .lk_i              (lk_in),
      .lk_valid_o        (lk_out_valid),
      .lk_ready_i        (lk_out_ready),
      .lk_o              (lk_out),
      .hist_stamp_i      (hist_stamp),
      .hist_limit_i      (hist_limit),
      .hist_lookups_o    (hist_lookups),
      .widen_valid_i     (upd_valid[0]),
      .widen_ready_o     (upd_ready[0]),
      .widen_i           (upd[0]),
      .evict_valid_i     (upd_valid[1]),
      .evict_ready_o     (upd_ready[1]),
      .evict_i           (upd[1]),
      .clrupd_valid_i    (upd_valid[2]),
      .clrupd_ready_o    (upd_ready[2]),
      .clrupd_i          (upd[2]),
      .maint_valid_i     (maint_valid),
      .maint_ready_o     (maint_ready),
      .maint_i           (maint_op),
      .maint_done_o      (maint_done),
      .mem_rd_req_valid_o(rd_req_valid),
      .mem_rd_req_ready_i(rd_req_ready),
      .mem_rd_req_o      (rd_req),
      .mem_rd_valid_i    (rd_valid),
      .mem_rd_ready_o    (rd_ready),
      .mem_rd_i          (rd_data),
      .mem_wr_req_valid_o(wr_req_valid),
      .mem_wr_req_ready_i(wr_req_ready),
      .mem_wr_req_o      (wr_req),
      .mem_wr_valid_o    (wr_valid),
      .mem_wr_ready_i    (wr_ready),
      .mem_wr_o          (wr_data),
      .mem_wr_rsp_valid_i(wr_rsp_valid),
      .mem_wr_rsp_ready_o(wr_rsp_ready),
      .mem_wr_rsp_i      (wr_rsp),
      .idle_o            (idle)
  );

  // ===========================================================================
  // REFERENCE
  // ===========================================================================
  typedef logic [63:0] entry_bits_t;

  entry_bits_t mem_image[longint];  // by 8-byte word address
  entry_bits_t ref_entry[int];  // by tile index
  logic err_plan[int];  // by line: the first fill after an invalidation fails
  logic first_fill[int];  // memory side
  logic touched[int];  // reference side

  function automatic entry_bits_t error_entry();
    entry_bits_t e;
    e = '0;
    e[23:0] = 24'h000000;
    e[47:24] = 24'hFFFFFF;
    e[55:48] = 8'h00;  // every block cleared
    e[56] = 1'b1;  // stencil cleared
    return e;
  endfunction

  function automatic entry_bits_t apply_update(entry_bits_t e, meta_upd_t u);
    entry_bits_t r;
    r = e;
    case (u.op)
      MUPD_WIDEN: begin
        if (u.zmin < e[23:0]) r[23:0] = u.zmin;
        if (u.zmax > e[47:24]) r[47:24] = u.zmax;
      end
      MUPD_EVICT: begin
        for (int s = 0; s < 4; s++) if (u.block_mask[s]) r[48+2*s+:2] = u.state[s];
        if (u.bounds_valid) begin
          r[23:0]  = u.zmin;
          r[47:24] = u.zmax;
        end
        r[56] = e[56] & u.stencil_cleared;
      end
      MUPD_WRITE: begin
        r[23:0] = u.zmin;
        r[47:24] = u.zmax;
        r[55:48] = u.state;
        r[56] = u.stencil_cleared;
      end
      MUPD_CLR_DEPTH: begin
        r[55:48] = 8'h00;
        r[23:0]  = u.zmin;
        r[47:24] = u.zmax;
      end
      MUPD_CLR_STENC: r[56] = 1'b1;
      default: ;
    endcase
    r[63:57] = '0;
    return r;
  endfunction

  function automatic longint word_addr(int tile);
    return longint'(MetaBase) + longint'(tile) * 8;
  endfunction

  function automatic int line_of_tile(int tile);
    return tile >> 3;
  endfunction

  function automatic entry_bits_t mem_entry(int tile);
    if (!mem_image.exists(word_addr(tile))) begin
      entry_bits_t v;
      v = {$urandom(), $urandom()};
      mem_image[word_addr(tile)] = v;
    end
    return mem_image[word_addr(tile)];
  endfunction

  int test_tiles[$];

  // The first operation on a line after an invalidation is the one that fills it
  function automatic void touch(int tile);
    int l;
    l = line_of_tile(tile);
    if (touched.exists(l) && !touched[l]) begin
      touched[l] = 1'b1;
      if (err_plan[l]) begin
        for (int p = 0; p < 8; p++) begin
          if (((l << 3) | p) < surface_tiles) ref_entry[(l<<3)|p] = error_entry();
        end
      end
    end
  endfunction

  // Reference follows memory after an invalidation, with planned fill errors
  task automatic rebase(int error_pct);
    foreach (test_tiles[k]) begin
      int t, l;
      t = test_tiles[k];
      l = line_of_tile(t);
      if ((t & 7) == 0) begin
        err_plan[l]   = ($urandom_range(0, 99) < error_pct);
        first_fill[l] = 1'b1;
        touched[l]    = 1'b0;
      end
      ref_entry[t] = {7'b0, mem_entry(t) [56:0]};
    end
  endtask

  // ===========================================================================
  // MEMORY MODEL
  // ===========================================================================
  typedef struct {
    longint addr;
    longint due;
    logic err;
    int err_beat;
  } rd_job_t;

  typedef struct {
    longint addr;
    logic [255:0] data[2];
  } wr_job_t;

  rd_job_t rd_q[$];
  longint wr_job_addr_q[$];

  function automatic entry_bits_t mem_entry_at(longint a);
    if (!mem_image.exists(a)) mem_image[a] = {$urandom(), $urandom()};
    return mem_image[a];
  endfunction

  longint wr_addr_q[$];
  logic [255:0] wr_beats_q[$];
  logic [31:0] wr_strb_q[$];
  longint rsp_due_q[$];
  int outstanding_wr[longint];  // by line address
  int rd_beat;
  int rd_ready_pct, wr_ready_pct, rsp_pct, rd_lat_max;
  int fills, fill_errors, writebacks, max_fills_in_flight;
  longint end_line_addr;  // last line of the surface under the surface-end test
  int end_evictions, partial_beats, empty_beats;

  // ===========================================================================
  // STIMULUS STATE
  // ===========================================================================
  typedef struct {
    tile_ctx_t tc;
    hist_stamp_t stamp;
    int seq;
  } exp_t;

  // History limit and lookup count of the clock before, for the credit check
  hist_stamp_t prev_limit, prev_lookups;
  int credit_closed;

  // A lookup may show the entry after any prefix of the updates of its tile
  // accepted between its own accept and its first presentation. Only the last
  // one may be shown with exact bounds, the others show the whole range.
  entry_bits_t cand[int][$];
  logic shown_q;
  int lookup_seq;
  int shown_wide;

  exp_t exp_q[$];
  longint cycle, last_progress;
  int mode;  // 0 random, 1 rate stream, 2 quiet
  int lk_pct, upd_pct, out_ready_pct;
  int lookups_done, updates_done, maint_count[3];
  int rate_lookups, rate_updates;
  int unsigned seed = 4711;
  longint rate_start;
  logic maint_pending;
  int rate_tiles[$];

  task automatic fail(string msg);
    $display("[%0t] MISMATCH: %s", $time, msg);
    $fatal(1, "tb_cz_meta_cache failed");
  endtask

  function automatic int pick_tile();
    if (mode == 1) return rate_tiles[$urandom_range(0, rate_tiles.size()-1)];
    return test_tiles[$urandom_range(0, test_tiles.size()-1)];
  endfunction

  function automatic meta_upd_t random_update(int port);
    meta_upd_t u;
    u = '0;
    u.tile_index = tile_index_t'(pick_tile());
    u.zmin = 24'($urandom());
    u.zmax = 24'($urandom());
    u.bounds_valid = 1'($urandom());
    u.block_mask = 4'($urandom());
    u.state = 8'($urandom());
    u.stencil_cleared = 1'($urandom());
    case (port)
      0: u.op = MUPD_WIDEN;
      1: u.op = ($urandom_range(0, 3) == 0) ? MUPD_WRITE : MUPD_EVICT;
      default: u.op = ($urandom_range(0, 1) != 0) ? MUPD_CLR_DEPTH : MUPD_CLR_STENC;
    endcase
    if (mode == 1) u.op = MUPD_WIDEN;
    return u;
  endfunction

  function automatic tile_ctx_t random_lookup();
    tile_ctx_t t;
    t = '0;
    t.tile.draw_id = 8'($urandom());
    t.tile.end_of_draw = (mode == 0) && ($urandom_range(0, 29) == 0);
    t.tile.layer = 8'($urandom());
    t.tile.tile_x = 9'($urandom());
    t.tile.tile_y = 9'($urandom());
    t.tile.zmin = $urandom();
    t.tile.zmax = $urandom();
    t.ctx = ctx_t'($urandom());
    t.tile_index = tile_index_t'(pick_tile());
    return t;
  endfunction

  // ===========================================================================
  // CLOCKED MODEL
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Lookup result, against the entries before this cycle's update
      if (lk_out_valid && !shown_q) shown_q = 1'b1;
      if (lk_out_valid && lk_out_ready) begin
        exp_t e;
        entry_bits_t got;
        logic ok;
        if (exp_q.size() == 0) fail("unexpected lookup result");
        e   = exp_q.pop_front();
        got = 64'(lk_out.entry);
        if (lk_out.tc !== e.tc) fail("lookup order");
        if (lk_out.stamp !== e.stamp)
          fail($sformatf("lookup stamp got %0d exp %0d", lk_out.stamp, e.stamp));
        ok = (got === cand[e.seq][$]);
        if (!ok && got[23:0] == 24'h0 && got[47:24] == 24'hFFFFFF) begin
          foreach (cand[e.seq][k]) if (got[63:48] === cand[e.seq][k][63:48]) ok = 1'b1;
          if (ok) shown_wide++;
        end
        if (!ok) foreach (cand[e.seq][k]) $display("  candidate %0d: %h", k, cand[e.seq][k]);
        if (!ok)
          fail($sformatf("tile %0d entry got %h exp %h", e.tc.tile_index, got, cand[e.seq][$]));
        cand.delete(e.seq);
        shown_q = 1'b0;
        lookups_done++;
        last_progress <= cycle;
      end

      // Lookup accepted, then the update of the same cycle
      if (lk_in_valid && lk_in_ready) begin
        exp_t e;
        if (!lk_in.tile.end_of_draw) touch(int'(lk_in.tile_index));
        e.tc = lk_in;
        e.stamp = hist_stamp;
        if (hist_lookups !== hist_stamp_t'(lookup_seq)) fail("lookup count");
        if (!stamp_le(prev_lookups + hist_stamp_t'(2), prev_limit))
          fail("lookup taken beyond the history limit");
        e.seq = lookup_seq;
        lookup_seq = lookup_seq + 1;
        cand[e.seq].push_back(lk_in.tile.end_of_draw ? '0 : ref_entry[int'(lk_in.tile_index)]);
        exp_q.push_back(e);
        lk_in_valid <= 1'b0;
        if (mode == 1 && cycle >= rate_start) rate_lookups++;
      end
      if ($countones(upd_valid & upd_ready) > 1) fail("two updates accepted in one cycle");
      for (int p = 0; p < 3; p++) begin
        if (upd_valid[p] && upd_ready[p]) begin
          touch(int'(upd[p].tile_index));
          ref_entry[int'(upd[p].tile_index)] =
              apply_update(ref_entry[int'(upd[p].tile_index)], upd[p]);
          foreach (exp_q[k]) begin
            if (!(k == 0 && shown_q) && !exp_q[k].tc.tile.end_of_draw &&
                exp_q[k].tc.tile_index == upd[p].tile_index)
              cand[exp_q[k].seq].push_back(ref_entry[int'(upd[p].tile_index)]);
          end
          upd_valid[p] <= 1'b0;
          updates_done++;
          if (mode == 1 && cycle >= rate_start) rate_updates++;
          last_progress <= cycle;
        end
      end

      // Maintenance
      if (maint_valid && maint_ready) begin
        maint_valid <= 1'b0;
        maint_count[maint_op]++;
      end
      if (maint_done) begin
        if (rsp_due_q.size() != 0 || wr_addr_q.size() != 0)
          fail("maintenance done with writes outstanding");
        if (maint_op != MAINT_INVALIDATE) begin
          foreach (test_tiles[k]) begin
            int t;
            t = test_tiles[k];
            if ({7'b0, mem_entry(t) [56:0]} !== ref_entry[t])
              fail($sformatf("memory image tile %0d: %h exp %h", t, mem_entry(t), ref_entry[t]));
          end
        end
        if (maint_op != MAINT_FLUSH) rebase(mode == 0 ? 15 : 0);
        maint_pending <= 1'b0;
        last_progress <= cycle;
      end

      // Memory: read requests
      if (rd_req_valid && rd_req_ready) begin
        rd_job_t j;
        int l;
        if (rd_req.len != 8'd1 || rd_req.addr[5:0] != 0) fail("read request shape");
        if (outstanding_wr.exists(longint'(rd_req.addr)))
          fail("fill of a line with a write-back in flight");
        l = int'((longint'(rd_req.addr) - longint'(MetaBase)) >> 6);
        j.addr = longint'(rd_req.addr);
        j.due = cycle + longint'($urandom_range(2, rd_lat_max));
        j.err = 1'b0;
        if (first_fill.exists(l) && first_fill[l]) begin
          j.err = err_plan[l];
          first_fill[l] = 1'b0;
        end
        j.err_beat = $urandom_range(0, 1);
        rd_q.push_back(j);
        fills++;
        if (j.err) fill_errors++;
        if (rd_q.size() > max_fills_in_flight) max_fills_in_flight = rd_q.size();
      end

      // Memory: read data
      if (rd_valid && rd_ready) begin
        rd_beat++;
        if (rd_beat == 2) begin
          void'(rd_q.pop_front());
          rd_beat = 0;
        end
      end
      if (!rd_valid || rd_ready) begin
        rd_valid <= 1'b0;
        if (rd_q.size() > 0 && rd_q[0].due <= cycle && ($urandom_range(0, 99) < 80)) begin
          rd_job_t j;
          j = rd_q[0];
          rd_valid <= 1'b1;
          for (int k = 0; k < 4; k++) begin
            rd_data.data[64*k+:64] <= mem_entry_at(j.addr + 32 * rd_beat + 8 * k);
          end
          rd_data.last <= (rd_beat == 1);
          rd_data.err  <= j.err && (j.err_beat == rd_beat);
        end
      end

      // Memory: write requests and data
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.len != 8'd1 || wr_req.addr[5:0] != 0) fail("write request shape");
        if (longint'(wr_req.addr) == end_line_addr && !maint_pending) end_evictions++;
        wr_addr_q.push_back(longint'(wr_req.addr));
        if (outstanding_wr.exists(longint'(wr_req.addr))) outstanding_wr[longint'(wr_req.addr)]++;
        else outstanding_wr[longint'(wr_req.addr)] = 1;
      end
      if (wr_valid && wr_ready) begin
        if (wr_data.last !== (wr_beats_q.size() % 2 == 1)) fail("write last flag");
        wr_beats_q.push_back(wr_data.data);
        wr_strb_q.push_back(wr_data.strb);
      end
      // Only the bytes of entries inside the surface are strobed
      if (wr_addr_q.size() > 0 && wr_beats_q.size() >= 2) begin
        longint a;
        a = wr_addr_q.pop_front();
        for (int b = 0; b < 2; b++) begin
          logic [255:0] d;
          logic [ 31:0] strb;
          logic [ 31:0] exp_strb;
          d = wr_beats_q.pop_front();
          strb = wr_strb_q.pop_front();
          for (int k = 0; k < 4; k++) begin
            int t;
            t = int'((a - longint'(MetaBase)) >> 3) + 4 * b + k;
            exp_strb[8*k+:8] = (t < surface_tiles) ? 8'hFF : 8'h00;
          end
          if (strb !== exp_strb)
            fail($sformatf("strobes %h of beat %0d at %h, expected %h", strb, b, a, exp_strb));
          if (strb != '1 && strb != '0) partial_beats++;
          if (strb == '0) empty_beats++;
          for (int k = 0; k < 4; k++) begin
            entry_bits_t w;
            w = mem_entry_at(a + 32 * b + 8 * k);
            for (int j = 0; j < 8; j++) if (strb[8*k+j]) w[8*j+:8] = d[64*k+8*j+:8];
            mem_image[a+32*b+8*k] = w;
          end
        end
        rsp_due_q.push_back(cycle + longint'($urandom_range(1, 20)));
        wr_job_addr_q.push_back(a);
        writebacks++;
      end

      // Memory: write responses
      if (wr_rsp_valid && wr_rsp_ready) begin
        longint a;
        void'(rsp_due_q.pop_front());
        a = wr_job_addr_q.pop_front();
        outstanding_wr[a]--;
        if (outstanding_wr[a] == 0) outstanding_wr.delete(a);
      end
      if (!wr_rsp_valid || wr_rsp_ready) begin
        wr_rsp_valid <= 1'b0;
        if (rsp_due_q.size() > 0 && rsp_due_q[0] <= cycle && ($urandom_range(
                0, 99
            ) < rsp_pct)) begin
          wr_rsp_valid <= 1'b1;
          wr_rsp.err   <= ($urandom_range(0, 19) == 0);
        end
      end

      rd_req_ready <= ($urandom_range(0, 99) < rd_ready_pct);
      wr_req_ready <= ($urandom_range(0, 99) < wr_ready_pct);
      wr_ready <= ($urandom_range(0, 99) < wr_ready_pct);
      lk_out_ready <= ($urandom_range(0, 99) < out_ready_pct);

      // History stamp moves on, and the limit closes now and then outside the rate phase
      prev_limit   = hist_limit;
      prev_lookups = hist_lookups;
      if ($urandom_range(0, 3) == 0) hist_stamp <= hist_stamp + 1'b1;
      hist_limit <= hist_lookups + hist_stamp_t'(40);
      if (mode != 1 && $urandom_range(0, 9) == 0) begin
        hist_limit <= hist_lookups + hist_stamp_t'($urandom_range(0, 2));
        credit_closed++;
      end

      // Stimulus
      if (mode != 2) begin
        if ((!lk_in_valid || lk_in_ready) && ($urandom_range(0, 99) < lk_pct)) begin
          lk_in_valid <= 1'b1;
          lk_in <= random_lookup();
        end
        for (int p = 0; p < 3; p++) begin
          if ((!upd_valid[p] || upd_ready[p]) && (mode == 0 || p == 0) && ($urandom_range(
                  0, 99
              ) < upd_pct)) begin
            upd_valid[p] <= 1'b1;
            upd[p] <= random_update(p);
          end
        end
        if (mode == 0 && !maint_pending && $urandom_range(0, 599) == 0) begin
          maint_valid <= 1'b1;
          maint_op <= maint_op_e'($urandom_range(0, 2));
          maint_pending <= 1'b1;
        end
      end

      if (cycle - last_progress > longint'(Watchdog)) fail("watchdog: no progress");
    end
  end


  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  task automatic drain();
    mode = 2;
    wait (!lk_in_valid && upd_valid == '0 && !maint_valid && !maint_pending);
    wait (exp_q.size() == 0);
    repeat (10) @(posedge clk);
    wait (idle);
  endtask

  task automatic maintain(maint_op_e op);
    @(posedge clk);
    maint_valid <= 1'b1;
    maint_op <= op;
    maint_pending <= 1'b1;
    @(posedge clk);
    wait (!maint_pending);
    @(posedge clk);
  endtask

  task automatic send_update(int tile);
    meta_upd_t u;
    u = random_update(1);
    u.op = MUPD_WRITE;
    u.tile_index = tile_index_t'(tile);
    @(posedge clk);
    upd[1] <= u;
    upd_valid[1] <= 1'b1;
    @(posedge clk);
    while (upd_valid[1]) @(posedge clk);
  endtask

  task automatic set_surface(int tiles_x, int tiles_y, int layers);
    surface.tiles_x = 10'(tiles_x);
    surface.tiles_y = 10'(tiles_y);
    surface.layers  = 9'(layers);
    surface_tiles   = tiles_x * tiles_y * layers;
  endtask

  // Surfaces whose metadata ends inside a line. Every entry of the last line
  // is written, four other lines of its set evict it, it is written again
  // and FLUSH writes it back. The bytes past the surface must keep their
  // contents, and every beat must carry exactly the strobes of its entries
  // inside the surface.
  task automatic surface_end_phase();
    int configs[$][3];
    int errors_before;
    configs = '{
        '{1, 4, 1},
        '{24, 192, 1},
        '{25, 185, 1},
        '{21, 113, 2},
        '{25, 187, 1},
        '{21, 110, 2},
        '{21, 75, 3},
        '{25, 190, 1},
        '{21, 81, 3}
    };
    mode = 2;
    rd_ready_pct = 70;
    wr_ready_pct = 60;
    rsp_pct = 70;
    rd_lat_max = 30;
    end_evictions = 0;
    errors_before = fill_errors;
    foreach (configs[c]) begin
      int last, l;
      entry_bits_t kept[int];

      // The surface changes only with the cache flushed and invalidated
      maintain(MAINT_FLUSH_INV);
      set_surface(configs[c][0], configs[c][1], configs[c][2]);
      last = surface_tiles - 1;
      l = line_of_tile(last);
      end_line_addr = longint'(MetaBase) + longint'(l) * 64;
      test_tiles.delete();
      for (int t = l << 3; t <= last; t++) test_tiles.push_back(t);
      for (int w = 1; w <= EndWays && l - 128 * w >= 0; w++) begin
        for (int p = 0; p < 8; p++) test_tiles.push_back(((l - 128 * w) << 3) | p);
      end
      rebase(0);
      err_plan[l] = (c % 2 == 1);
      for (int t = last + 1; t < (l + 1) << 3; t++) kept[t] = mem_entry(t);
      repeat (4) @(posedge clk);

      for (int t = l << 3; t <= last; t++) send_update(t);
      for (int w = 1; w <= EndWays && l - 128 * w >= 0; w++) begin
        send_update(((l - 128 * w) << 3) | $urandom_range(0, 7));
      end
      repeat (2) @(posedge clk);
      wait (idle);
      send_update(last);
      maintain(MAINT_FLUSH);

      foreach (kept[t]) begin
        if (mem_entry(t) !== kept[t])
          fail($sformatf("tile %0d past the surface: %h, was %h", t, mem_entry(t), kept[t]));
      end
      $display("surface of %0d x %0d tiles, %0d layers: %0d entries in its last line",
               configs[c][0], configs[c][1], configs[c][2], last - (l << 3) + 1);
    end
    maintain(MAINT_FLUSH_INV);
    $display(
        "%0d evictions of a last line, %0d failed fills, %0d partly strobed and %0d empty beats",
        end_evictions, fill_errors - errors_before, partial_beats, empty_beats);
    if (end_evictions == 0 || fill_errors == errors_before || partial_beats == 0 ||
        empty_beats == 0)
      fail("stimulus did not reach evictions, fill errors, partial beats or empty beats");
  endtask

  initial begin
    real   rate;
    string phase;
    surface = '0;
    surface.meta_base = MetaBase;
    set_surface(512, 512, 1);
    lk_in_valid = 1'b0;
    lk_in = '0;
    hist_stamp = '0;
    hist_limit = '0;
    prev_limit = '0;
    prev_lookups = '0;
    credit_closed = 0;
    upd_valid = '0;
    upd = '{default: '0};
    maint_valid = 1'b0;
    maint_op = MAINT_FLUSH;
    maint_pending = 1'b0;
    rd_req_ready = 1'b0;
    rd_valid = 1'b0;
    rd_data = '0;
    wr_req_ready = 1'b0;
    wr_ready = 1'b0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    lk_out_ready = 1'b0;
    rd_beat = 0;
    shown_q = 1'b0;
    shown_wide = 0;
    lookup_seq = 0;
    mode = 2;
    last_progress = 0;
    fills = 0;
    fill_errors = 0;
    writebacks = 0;
    max_fills_in_flight = 0;
    lookups_done = 0;
    updates_done = 0;
    maint_count = '{0, 0, 0};
    rate_lookups = 0;
    rate_updates = 0;
    rate_start = 0;
    end_line_addr = -1;
    end_evictions = 0;
    partial_beats = 0;
    empty_beats = 0;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // Lines in few sets, so that they conflict and evict
    for (int s = 0; s < NumSets; s++) begin
      for (int t = 0; t < NumTags; t++) begin
        for (int p = 0; p < 8; p++) test_tiles.push_back((t << 10) | ((s * 37) << 3) | p);
      end
    end
    rebase(15);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    if ($value$plusargs("PHASE=%s", phase)) begin
      if (phase != "surface_end") fail($sformatf("unknown phase %s", phase));
      surface_end_phase();
      $display("TEST PASSED");
      $finish;
    end

    // Random traffic with maintenance in between
    rd_ready_pct = 70;
    wr_ready_pct = 60;
    rsp_pct = 70;
    rd_lat_max = 40;
    lk_pct = 80;
    upd_pct = 40;
    out_ready_pct = 70;
    mode = 0;
    repeat (15000) @(posedge clk);
    out_ready_pct = 25;
    repeat (15000) @(posedge clk);
    drain();
    maintain(MAINT_FLUSH);

    // Stream of one lookup and one widen per clock on resident lines
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < 4; t++) begin
        for (int p = 0; p < 8; p++) rate_tiles.push_back((t << 10) | ((s * 37) << 3) | p);
      end
    end
    maintain(MAINT_FLUSH_INV);
    lk_pct = 100;
    upd_pct = 100;
    out_ready_pct = 100;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    rd_lat_max = 10;
    mode = 1;
    rate_start = cycle + 200;
    repeat (2200) @(posedge clk);
    rate = real'(rate_lookups) / 2000.0;
    $display("rate stream: %0d lookups and %0d widenings in 2000 cycles (%.3f per clock)",
             rate_lookups, rate_updates, rate);
    drain();
    if (rate_lookups < 1900 || rate_updates < 1900) fail("lookup plus widen stream too slow");

    // Final write-back and image check
    maintain(MAINT_FLUSH_INV);
    $display("%0d lookups, %0d updates, maintenance flush %0d invalidate %0d both %0d",
             lookups_done, updates_done, maint_count[0], maint_count[1], maint_count[2]);
    $display("%0d fills (%0d with error, up to %0d in flight), %0d write-backs", fills,
             fill_errors, max_fills_in_flight, writebacks);
    $display("%0d results shown with the whole range for a widening in flight", shown_wide);
    if (fill_errors == 0 || max_fills_in_flight < 2 || maint_count[1] == 0)
      fail("stimulus did not reach errors, overlapping fills or invalidation");

    surface_end_phase();
    $display("TEST PASSED");
    $finish;
  end

endmodule
