// Unit testbench of the hierarchical-Z tester against its own answer model.
module tb_cz_hiz;
  import cz_pkg::*;

  localparam int unsigned Watchdog = 20000;
  localparam int unsigned IndexPool = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  surface_t surface;
  draw_ctx_t [NumCtx-1:0] ctx;

  logic lk_valid, lk_ready;
  tile_meta_t lk;
  logic rsv_valid, rsv_ready;
  rsv_req_t rsv;
  logic rsvd_valid, rsvd_ready;
  rsv_done_t rsvd;
  logic hiz_valid, hiz_ready;
  hiz_out_t hiz;
  logic widen_valid, widen_ready, widen_ready_rand;
  meta_upd_t widen;
  logic job_valid, job_ready;
  tile_job_t job;
  logic tile_commit_valid, eod_valid;
  ctx_t tile_commit_ctx, eod_ctx;
  logic [1:0] answer_evt;
  logic answer_evt_valid;
  logic idle;

  cz_hiz dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .surface_i              (surface),
      .ctx_i                  (ctx),
      .lk_valid_i             (lk_valid),
      .lk_ready_o             (lk_ready),
      .lk_i                   (lk),
      .rsv_valid_o            (rsv_valid),
      .rsv_ready_i            (rsv_ready),
      .rsv_o                  (rsv),
      .rsvd_valid_i           (rsvd_valid),
      .rsvd_ready_o           (rsvd_ready),
      .rsvd_i                 (rsvd),
      .hiz_valid_o            (hiz_valid),
      .hiz_ready_i            (hiz_ready),
      .hiz_o                  (hiz),
      .widen_valid_o          (widen_valid),
      .widen_ready_i          (widen_ready),
      .widen_o                (widen),
      .job_valid_o            (job_valid),
      .job_ready_i            (job_ready),
      .job_o                  (job),
      .tile_commit_valid_o    (tile_commit_valid),
      .tile_commit_ctx_o      (tile_commit_ctx),
      .eod_valid_o            (eod_valid),
      .eod_ctx_o              (eod_ctx),
      .tile_answer_evt_o      (answer_evt),
      .tile_answer_evt_valid_o(answer_evt_valid),
      .idle_o                 (idle)
  );

  // The cache model reads an entry when it first presents the lookup, and a
  // widening it takes while the lookup waits is not in that entry.
  assign widen_ready = widen_ready_rand;

  // ===========================================================================
  // REFERENCE MODEL
  // ===========================================================================
  function automatic logic [31:0] ref_canon(logic [31:0] v, logic is_float);
    if (!is_float) return {8'h0, v[23:0]};
    if (v == 32'h8000_0000) return 32'h0;
    if (v[30:23] == 8'hFF && v[22:0] != 0) return 32'h0;
    return v;
  endfunction

  function automatic logic [31:0] ref_order(logic [31:0] v, logic is_float);
    if (!is_float) return {8'h0, v[23:0]};
    if (v[31]) return ~v;
    return {1'b1, v[30:0]};
  endfunction

  function automatic logic [23:0] ref_hiz(logic [31:0] order, logic is_float);
    return is_float ? order[31:8] : order[23:0];
  endfunction

  function automatic logic [31:0] ref_lo(logic [23:0] b, logic is_float);
    return is_float ? {b, 8'h00} : {8'h0, b};
  endfunction

  function automatic logic [31:0] ref_hi(logic [23:0] b, logic is_float);
    return is_float ? {b, 8'hFF} : {8'h0, b};
  endfunction

  function automatic logic [31:0] ref_clamp(logic [31:0] v, logic [31:0] lo, logic [31:0] hi);
    logic [31:0] r;
    r = (v < lo) ? lo : v;
    r = (r > hi) ? hi : r;
    return r;
  endfunction

  typedef struct {
    int seq;
    tile_ctx_t tc;
    meta_entry_t snap;
    int snap_ord;
    hist_stamp_t stamp;
    int tie;  // row of the tie table, or -1
    hiz_ans_e tie_answer;
  } tile_rec_t;

  typedef struct {
    hiz_ans_e answer;
    logic [23:0] wmin;
    logic [23:0] wmax;
    logic [3:0] no_fill;
    logic use_stencil;
  } expect_t;

  typedef struct {
    int seq;
    logic [23:0] wmin;
    logic [23:0] wmax;
  } pending_t;

  tile_rec_t sent_q[$];
  pending_t history[int][$];  // merged tiles per index
  int widen_ord[int];
  int widen_count;
  meta_entry_t meta_ref[int];
  int inverted_clamp_widen;  // wide widening under an inverted clamp range

  function automatic expect_t ref_expect(tile_rec_t t);
    expect_t e;
    draw_ctx_t c;
    stencil_face_t face;
    logic fl;
    logic [31:0] rmin, rmax, cmin, cmax, lo, hi;
    logic [23:0] bmin, bmax;
    logic unusable, rej, acc, guard;
    c = ctx[t.tc.ctx];
    fl = (surface.fmt == FMT_D32F);
    rmin = ref_order(ref_canon(t.tc.tile.zmin, fl), fl);
    rmax = ref_order(ref_canon(t.tc.tile.zmax, fl), fl);
    cmin = ref_order(ref_canon(c.state.clamp_min, fl), fl);
    cmax = ref_order(ref_canon(c.state.clamp_max, fl), fl);
    unusable = t.tc.tile.range_unusable || (rmin > rmax);
    if (c.state.clamp_enable) begin
      rmin = ref_clamp(rmin, cmin, cmax);
      rmax = ref_clamp(rmax, cmin, cmax);
    end

    // Bracket: entry at lookup plus widenings it did not see
    bmin = t.snap.zmin;
    bmax = t.snap.zmax;
    if (history.exists(int'(t.tc.tile_index))) begin
      foreach (history[int'(t.tc.tile_index)][k]) begin
        pending_t p;
        p = history[int'(t.tc.tile_index)][k];
        if (p.seq < t.seq && !(widen_ord.exists(p.seq) && widen_ord[p.seq] < t.snap_ord)) begin
          if (p.wmin < bmin) bmin = p.wmin;
          if (p.wmax > bmax) bmax = p.wmax;
        end
      end
    end
    lo = ref_lo(bmin, fl);
    hi = ref_hi(bmax, fl);

    case (c.state.depth_func)
      CMP_LESS: begin
        rej = rmin >= hi;
        acc = rmax < lo;
      end
      CMP_LEQUAL: begin
        rej = rmin > hi;
        acc = rmax <= lo;
      end
      CMP_GREATER: begin
        rej = rmax <= lo;
        acc = rmin > hi;
      end
      CMP_GEQUAL: begin
        rej = rmax < lo;
        acc = rmin >= hi;
      end
      CMP_EQUAL: begin
        rej = (rmax < lo) || (rmin > hi);
        acc = 0;
      end
      CMP_NOTEQUAL: begin
        rej = 0;
        acc = (rmax < lo) || (rmin > hi);
      end
      CMP_ALWAYS: begin
        rej = 0;
        acc = 1;
      end
      default: begin
        rej = 1;
        acc = 0;
      end
    endcase
    if (rej && !acc) e.answer = HIZ_REJECT;
    else if (acc && !rej) e.answer = HIZ_ACCEPT;
    else e.answer = HIZ_FINE;
    if (unusable || c.depth_export) e.answer = HIZ_FINE;
    face = t.tc.tile.back_facing ? c.state.back : c.state.front;
    guard = c.state.stencil_enable && face.write_mask != 0 &&
        (face.fail_op != SOP_KEEP || face.zfail_op != SOP_KEEP);
    if (e.answer == HIZ_REJECT && guard) e.answer = HIZ_FINE;

    if (unusable || c.depth_export) begin
      // The clamp range is what the clamp can store
      if (c.state.clamp_enable) begin
        if (cmin > cmax) inverted_clamp_widen++;
        e.wmin = ref_hiz(ref_clamp(cmin, cmin, cmax), fl);
        e.wmax = ref_hiz(ref_clamp(cmax, cmin, cmax), fl);
      end else begin
        e.wmin = 24'h000000;
        e.wmax = 24'hFFFFFF;
      end
    end else begin
      e.wmin = ref_hiz(rmin, fl);
      e.wmax = ref_hiz(rmax, fl);
    end

    for (int s = 0; s < 4; s++) begin
      e.no_fill[s] = e.answer == HIZ_ACCEPT && !c.late_z && !c.depth_export && c.state.depth_write &&
          !c.state.stencil_enable && !c.state.bounds_enable && t.tc.tile.full_cover[s] &&
          s < (1 << surface.msaa);
    end
    e.use_stencil = c.state.stencil_enable;
    return e;
  endfunction

  // ===========================================================================
  // STIMULUS
  // ===========================================================================
  int phase_reject_only;  // 0 random, 1 all reject, 2 all accept, 3 reject and pass mixed, 4 boundary
  int phase_index_span;
  int seq_next;
  int rsv_ready_pct, rsvd_lat_max, out_ready_pct;
  int issue_pct;

  function automatic logic [31:0] pick_depth(logic fl);
    logic [31:0] base;
    int sel;
    sel = $urandom_range(0, 9);
    if (!fl) begin
      case (sel)
        0: base = 32'h0;
        1: base = 32'hFF_FFFF;
        2, 3: base = 32'h80_0000 + $urandom_range(0, 64) - 32;
        4: base = 32'h10_0000 + $urandom_range(0, 16);
        default: base = $urandom() & 32'hFF_FFFF;
      endcase
      return base | ($urandom() & 32'hFF00_0000);
    end
    case (sel)
      0: base = 32'h0000_0000;
      1: base = 32'h8000_0000;
      2: base = 32'h3F80_0000 + $urandom_range(0, 600) - 300;
      3: base = 32'h3F00_0000 + $urandom_range(0, 600) - 300;
      4: base = 32'hBF80_0000 + $urandom_range(0, 600) - 300;
      5: base = ($urandom_range(0, 1) != 0) ? 32'h7F80_0000 : 32'hFF80_0000;
      6: base = 32'h7FC0_0000 | $urandom_range(0, 3);
      7: base = 32'h3F40_0000 + $urandom_range(0, 3000);
      default: base = $urandom();
    endcase
    return base;
  endfunction

  logic [31:0] cluster[4];

  function automatic logic [31:0] from_order(logic [31:0] o, logic fl);
    if (!fl) return {8'($urandom()), o[23:0]};
    return o[31] ? {1'b0, o[30:0]} : ~o;
  endfunction

  function automatic logic [31:0] cluster_order(logic fl);
    logic [31:0] o;
    int shift;
    shift = $urandom_range(0, 14);
    o = cluster[$urandom_range(0, 3)] + ($urandom() & ((32'd1 << shift) - 1)) -
        (32'd1 << shift) / 2;
    if (!fl) return {8'h0, o[23:0]};
    if (o < 32'h007F_FFFF) return 32'h007F_FFFF;
    if (o > 32'hFF80_0000) return 32'hFF80_0000;
    return o;
  endfunction

  function automatic void pick_range(logic fl, output logic [31:0] lo, output logic [31:0] hi);
    logic [31:0] a, b;
    if ($urandom_range(0, 6) == 0) begin
      a = pick_depth(fl);
      b = pick_depth(fl);
    end else begin
      logic [31:0] oa, ob;
      oa = cluster_order(fl);
      ob = oa + ($urandom() & ((32'd1 << $urandom_range(0, 12)) - 1));
      if (!fl) ob = {8'h0, (ob[23:0] < oa[23:0]) ? 24'hFF_FFFF : ob[23:0]};
      else if (ob > 32'hFF80_0000 || ob < oa) ob = 32'hFF80_0000;
      a = from_order(oa, fl);
      b = from_order(ob, fl);
    end
    if ($urandom_range(0, 19) != 0 && !order_le(a, b, fl)) begin
      lo = b;
      hi = a;
    end else begin
      lo = a;
      hi = b;
    end
  endfunction

  function automatic logic order_le(logic [31:0] a, logic [31:0] b, logic fl);
    return ref_order(ref_canon(a, fl), fl) <= ref_order(ref_canon(b, fl), fl);
  endfunction

  function automatic stencil_face_t random_face();
    stencil_face_t f;
    f.func = cmp_e'($urandom_range(0, 7));
    f.fail_op = ($urandom_range(0, 2) == 0) ? stencil_op_e'($urandom_range(1, 7)) : SOP_KEEP;
    f.zfail_op = ($urandom_range(0, 2) == 0) ? stencil_op_e'($urandom_range(1, 7)) : SOP_KEEP;
    f.pass_op = stencil_op_e'($urandom_range(0, 7));
    f.ref_value = 8'($urandom());
    f.read_mask = 8'($urandom());
    f.write_mask = ($urandom_range(0, 2) == 0) ? 8'h00 : 8'($urandom());
    return f;
  endfunction

  task automatic randomize_contexts(logic fl);
    for (int k = 0; k < NumCtx; k++) begin
      draw_ctx_t c;
      logic [31:0] a, b;
      c = '0;
      c.valid = 1'b1;
      c.draw_id = 8'($urandom());
      c.late_z = ($urandom_range(0, 4) == 0);
      c.depth_export = ($urandom_range(0, 9) == 0);
      c.state.depth_func = cmp_e'($urandom_range(0, 7));
      c.state.depth_write = ($urandom_range(0, 3) != 0);
      c.state.bounds_enable = ($urandom_range(0, 4) == 0);
      c.state.clamp_enable = ($urandom_range(0, 2) == 0);
      c.state.stencil_enable = ($urandom_range(0, 2) == 0);
      pick_range(fl, a, b);
      if ($urandom_range(0, 3) == 0) begin
        a = pick_depth(fl);
        b = pick_depth(fl);
      end
      c.state.clamp_min = a;
      c.state.clamp_max = b;
      c.state.bounds_min = pick_depth(fl);
      c.state.bounds_max = pick_depth(fl);
      c.state.front = random_face();
      c.state.back = random_face();
      if (phase_reject_only == 1 || phase_reject_only == 3) begin
        c.late_z = 0;
        c.depth_export = 0;
        c.state.depth_func = CMP_LESS;
        c.state.clamp_enable = 0;
        c.state.stencil_enable = 0;
      end else if (phase_reject_only == 2) begin
        c.late_z = (k % 2 == 1);
        c.depth_export = 0;
        c.state.depth_func = CMP_ALWAYS;
      end else if (phase_reject_only == 4) begin
        // Context k tests with function k, so each answer comes from the table
        c.late_z = 0;
        c.depth_export = 0;
        c.state.depth_func = cmp_e'(k);
        c.state.depth_write = 1;
        c.state.bounds_enable = 0;
        c.state.clamp_enable = 0;
        c.state.stencil_enable = 0;
      end
      ctx[k] = c;
    end
  endtask

  function automatic meta_entry_t random_entry(logic fl);
    meta_entry_t e;
    logic [31:0] a, b;
    pick_range(fl, a, b);
    a = ref_order(ref_canon(a, fl), fl);
    b = ref_order(ref_canon(b, fl), fl);
    e = '0;
    e.state = 8'($urandom());
    e.stencil_cleared = 1'($urandom());
    e.zmin = ref_hiz(a < b ? a : b, fl);
    e.zmax = ref_hiz(a < b ? b : a, fl);
    return e;
  endfunction

  function automatic tile_ctx_t random_tile();
    tile_ctx_t t;
    logic fl;
    logic [31:0] a, b;
    fl = (surface.fmt == FMT_D32F);
    t = '0;
    t.ctx = ctx_t'($urandom_range(0, NumCtx - 1));
    t.tile.draw_id = ctx[t.ctx].draw_id;
    t.tile.end_of_draw = (phase_reject_only == 0) && ($urandom_range(0, 19) == 0);
    t.tile.layer = 8'($urandom());
    t.tile.tile_x = 9'($urandom());
    t.tile.tile_y = 9'($urandom());
    t.tile.back_facing = 1'($urandom());
    t.tile.range_unusable = (phase_reject_only == 0) && ($urandom_range(0, 19) == 0);
    t.tile.full_cover = 4'($urandom());
    t.tile_index = tile_index_t'($urandom_range(0, phase_index_span - 1));
    if (phase_reject_only != 0) t.tile_index = tile_index_t'(seq_next % phase_index_span);
    pick_range(fl, a, b);
    t.tile.zmin = a;
    t.tile.zmax = b;
    if (phase_reject_only == 1 || (phase_reject_only == 3 && $urandom_range(0, 1) == 0)) begin
      t.tile.zmin = fl ? 32'h3F00_0000 : 32'h80_0000;
      t.tile.zmax = fl ? 32'h3F80_0000 : 32'hF0_0000;
    end else if (phase_reject_only == 3) begin
      t.tile.zmin = fl ? 32'h3C23_D70A : 32'h10;
      t.tile.zmax = fl ? 32'h3CA3_D70A : 32'h20;
    end
    if (t.tile.end_of_draw) begin
      t.tile.layer = '0;
      t.tile.tile_x = '0;
      t.tile.tile_y = '0;
      t.tile.zmin = '0;
      t.tile.zmax = '0;
      t.tile.full_cover = '0;
      t.tile.back_facing = 1'b0;
      t.tile_index = '0;
    end
    return t;
  endfunction

  // ===========================================================================
  // BOUNDARY CASES
  // ===========================================================================
  // Tile ranges that touch the entry's bounds, each on an index of its own,
  // so that no widening of another tile moves the bounds
  typedef struct {
    tile_ctx_t   tc;
    meta_entry_t entry;
    int          tie;
    hiz_ans_e    tie_answer;
  } bound_case_t;

  localparam int unsigned BoundIndexBase = 4096;

  bound_case_t bound_q[$];
  int bound_index;
  int bound_ties[2][3];  // format, then rmin == hi, rmax == lo, equal ranges
  int bound_zeros;  // D32F ends given as -0.0

  function automatic logic order_in_range(logic [32:0] o, logic fl);
    if (!fl) return o <= 33'h0FF_FFFF;
    return o >= 33'h007F_FFFF && o <= 33'h0FF80_0000;
  endfunction

  // Value of a canonical order, with -0.0 for the order of +0.0 when asked
  function automatic logic [31:0] bound_value(logic [31:0] o, logic fl, logic neg_zero);
    if (!fl) return {8'($urandom()), o[23:0]};
    if (o == 32'h8000_0000 && neg_zero) return 32'h8000_0000;
    return o[31] ? {1'b0, o[30:0]} : ~o;
  endfunction

  // Tile of context f on an index of its own, with an entry of bmin..bmax
  function automatic bound_case_t bound_tile(int f, logic fl, logic [23:0] bmin, logic [23:0] bmax,
                                             logic [32:0] rmin, logic [32:0] rmax, logic neg_zero);
    bound_case_t b;
    b.tc = '0;
    b.tc.ctx = ctx_t'(f);
    b.tc.tile.draw_id = ctx[f].draw_id;
    b.tc.tile.layer = 8'($urandom());
    b.tc.tile.tile_x = 9'($urandom());
    b.tc.tile.tile_y = 9'($urandom());
    b.tc.tile.back_facing = 1'($urandom());
    b.tc.tile.full_cover = 4'($urandom());
    b.tc.tile.zmin = bound_value(rmin[31:0], fl, neg_zero);
    b.tc.tile.zmax = bound_value(rmax[31:0], fl, neg_zero);
    b.tc.tile_index = tile_index_t'(BoundIndexBase + bound_index);
    bound_index++;
    b.entry = '0;
    b.entry.state = 8'($urandom());
    b.entry.stencil_cleared = 1'($urandom());
    b.entry.zmin = bmin;
    b.entry.zmax = bmax;
    b.tie = -1;
    b.tie_answer = HIZ_FINE;
    return b;
  endfunction

  function automatic void add_bound_case(logic fl, logic [23:0] bmin, logic [23:0] bmax,
                                         logic [32:0] rmin, logic [32:0] rmax, logic neg_zero);
    bound_case_t b;
    logic [31:0] lo, hi, cmin, cmax;
    if (!order_in_range(rmin, fl) || !order_in_range(rmax, fl) || rmin > rmax) return;
    for (int f = 0; f < NumCtx; f++) begin
      b = bound_tile(f, fl, bmin, bmax, rmin, rmax, neg_zero);
      bound_q.push_back(b);

      // Ties as the model sees them, after canonicalization
      cmin = ref_order(ref_canon(b.tc.tile.zmin, fl), fl);
      cmax = ref_order(ref_canon(b.tc.tile.zmax, fl), fl);
      lo   = ref_lo(bmin, fl);
      hi   = ref_hi(bmax, fl);
      if (cmin == hi) bound_ties[fl][0]++;
      if (cmax == lo) bound_ties[fl][1]++;
      if (cmin == lo && cmax == hi) bound_ties[fl][2]++;
      if (fl && (b.tc.tile.zmin == 32'h8000_0000 || b.tc.tile.zmax == 32'h8000_0000)) bound_zeros++;
    end
  endfunction

  // For each entry: the tile range starting at hi, ending at lo, equal to the
  // bounds and a point at either end, each also one order off on both sides
  function automatic void make_bound_cases(logic fl);
    logic [23:0] bmins[$], bmaxs[$];
    bound_q.delete();
    if (fl) begin
      bmins = '{24'hBE8000, 24'hBF4000, 24'h7FFFF0, 24'h800000, 24'h007FFF, 24'hFF7FF0};
      bmaxs = '{24'hBF4000, 24'hBF4000, 24'h7FFFFF, 24'h800010, 24'h0080FF, 24'hFF8000};
    end else begin
      bmins = '{24'h400000, 24'h123456, 24'h000000, 24'hFFFFF0, 24'h000000};
      bmaxs = '{24'hC00000, 24'h123456, 24'h000010, 24'hFFFFFF, 24'hFFFFFF};
    end
    foreach (bmins[i]) begin
      logic [32:0] lo, hi;
      lo = {1'b0, ref_lo(bmins[i], fl)};
      hi = {1'b0, ref_hi(bmaxs[i], fl)};
      for (int d = -1; d <= 1; d++) begin
        logic [32:0] o;
        o = 33'(longint'(hi) + d);
        add_bound_case(fl, bmins[i], bmaxs[i], o, o + 3, 1'b0);
        add_bound_case(fl, bmins[i], bmaxs[i], o, o, 1'b0);
        o = 33'(longint'(lo) + d);
        add_bound_case(fl, bmins[i], bmaxs[i], o - 3, o, 1'b0);
        add_bound_case(fl, bmins[i], bmaxs[i], o, o, 1'b0);
        add_bound_case(fl, bmins[i], bmaxs[i], 33'(longint'(lo) - d), 33'(longint'(hi) + d), 1'b0);
      end
    end
    // Signed zeros: -0.0 and +0.0 at the ends of a range against bounds that
    // end just below or start exactly at +0.0
    if (fl) begin
      logic [32:0] zero;
      zero = 33'h0_8000_0000;
      for (int neg = 0; neg < 2; neg++) begin
        add_bound_case(fl, 24'h7FFFF0, 24'h7FFFFF, zero, zero + 5, 1'(neg));
        add_bound_case(fl, 24'h7FFFF0, 24'h7FFFFF, zero, zero, 1'(neg));
        add_bound_case(fl, 24'h800000, 24'h800010, zero - 5, zero, 1'(neg));
        add_bound_case(fl, 24'h800000, 24'h800010, zero, zero, 1'(neg));
        add_bound_case(fl, 24'h800000, 24'h800000, zero, zero, 1'(neg));
        add_bound_case(fl, 24'h7FFFFF, 24'h800000, zero, zero, 1'(neg));
      end
    end
  endfunction

  // ===========================================================================
  // TIE CASES
  // ===========================================================================
  // Ranges with an end at a bound or one order beside it. Each row gives the
  // answer of every function as the specification's answer table states it,
  // written out apart from ref_expect so that the two are checked against each
  // other, in the order NEVER, LESS, EQUAL, LEQUAL, GREATER, NOTEQUAL, GEQUAL,
  // ALWAYS (R, A or F).
  typedef enum int {
    TIE_LO,
    TIE_MID,
    TIE_HI
  } tie_anchor_e;

  typedef struct {
    logic single;  // for an entry of one D24 value, where lo equals hi
    string name;
    tie_anchor_e min_at;
    int min_offset;
    tie_anchor_e max_at;
    int max_offset;
    string answers;
  } tie_row_t;

  typedef struct {
    logic fl;
    logic single;
    logic [23:0] bmin;
    logic [23:0] bmax;
  } tie_entry_t;

  // Rows are queues walked from one call site. Verilator inlines every call
  // and unrolls loops over fixed arrays, so a call per row or a fixed array
  // multiplies the generated code by the phases run_phase is inlined into.
  tie_row_t tie_table[$] = '{
      '{1'b0, "rmin one below hi", TIE_HI, -1, TIE_HI, 3, "RFFFFFFA"},
      '{1'b0, "rmin at hi", TIE_HI, 0, TIE_HI, 3, "RRFFFFAA"},
      '{1'b0, "rmin one above hi", TIE_HI, 1, TIE_HI, 4, "RRRRAAAA"},
      '{1'b0, "rmax one below lo", TIE_LO, -4, TIE_LO, -1, "RARARARA"},
      '{1'b0, "rmax at lo", TIE_LO, -3, TIE_LO, 0, "RFFARFFA"},
      '{1'b0, "rmax one above lo", TIE_LO, -2, TIE_LO, 1, "RFFFFFFA"},
      '{1'b0, "rmin one below lo", TIE_LO, -1, TIE_MID, 0, "RFFFFFFA"},
      '{1'b0, "rmin at lo", TIE_LO, 0, TIE_MID, 0, "RFFFFFFA"},
      '{1'b0, "rmin one above lo", TIE_LO, 1, TIE_MID, 0, "RFFFFFFA"},
      '{1'b0, "rmax one below hi", TIE_MID, 0, TIE_HI, -1, "RFFFFFFA"},
      '{1'b0, "rmax at hi", TIE_MID, 0, TIE_HI, 0, "RFFFFFFA"},
      '{1'b0, "rmax one above hi", TIE_MID, 0, TIE_HI, 1, "RFFFFFFA"},
      '{1'b0, "range equal to the bounds", TIE_LO, 0, TIE_HI, 0, "RFFFFFFA"},
      '{1'b0, "point one below lo", TIE_LO, -1, TIE_LO, -1, "RARARARA"},
      '{1'b0, "point at lo", TIE_LO, 0, TIE_LO, 0, "RFFARFFA"},
      '{1'b0, "point one above lo", TIE_LO, 1, TIE_LO, 1, "RFFFFFFA"},
      '{1'b0, "point one below hi", TIE_HI, -1, TIE_HI, -1, "RFFFFFFA"},
      '{1'b0, "point at hi", TIE_HI, 0, TIE_HI, 0, "RRFFFFAA"},
      '{1'b0, "point one above hi", TIE_HI, 1, TIE_HI, 1, "RRRRAAAA"},
      '{1'b1, "point one below the value", TIE_LO, -1, TIE_LO, -1, "RARARARA"},
      '{1'b1, "point at the value", TIE_LO, 0, TIE_LO, 0, "RRFARFAA"},
      '{1'b1, "point one above the value", TIE_LO, 1, TIE_LO, 1, "RRRRAAAA"},
      '{1'b1, "rmin at the value", TIE_LO, 0, TIE_LO, 3, "RRFFFFAA"},
      '{1'b1, "rmax at the value", TIE_LO, -3, TIE_LO, 0, "RFFARFFA"},
      '{1'b1, "rmin one below the value", TIE_LO, -1, TIE_LO, 3, "RFFFFFFA"},
      '{1'b1, "rmax one above the value", TIE_LO, -3, TIE_LO, 1, "RFFFFFFA"}
  };

  // Wide bounds at least eight orders apart. In D32F one block value already
  // spans 256 orders, so its single-value entry takes the wide rows.
  tie_entry_t tie_entries[$] = '{
      '{1'b0, 1'b0, 24'h400000, 24'hC00000},
      '{1'b0, 1'b1, 24'h123456, 24'h123456},
      '{1'b1, 1'b0, 24'hBE8000, 24'hBF4000},  // 0.25 to 0.75
      '{1'b1, 1'b0, 24'h3F0000, 24'h3F8000},  // about -8.0 to -4.0
      '{1'b1, 1'b0, 24'hBF4000, 24'hBF4000}
  };

  string tie_names[$];
  int tie_rows[2];  // rows per format
  int tie_checked[2][NumCtx];  // format, then function

  function automatic hiz_ans_e tie_letter(byte letter);
    case (letter)
      "R": return HIZ_REJECT;
      "A": return HIZ_ACCEPT;
      "F": return HIZ_FINE;
      default: $fatal(1, "tie table: answer letter %c", letter);
    endcase
    return HIZ_FINE;
  endfunction

  function automatic logic [32:0] tie_order(tie_anchor_e at, int offset, logic [32:0] lo,
                                            logic [32:0] hi);
    logic [32:0] base;
    case (at)
      TIE_LO:  base = lo;
      TIE_HI:  base = hi;
      default: base = lo + (hi - lo) / 2;
    endcase
    return 33'(longint'(base) + offset);
  endfunction

  function automatic void make_tie_cases(logic fl);
    foreach (tie_entries[n]) begin
      tie_entry_t entry;
      logic [32:0] lo, hi;
      entry = tie_entries[n];
      lo = {1'b0, ref_lo(entry.bmin, fl)};
      hi = {1'b0, ref_hi(entry.bmax, fl)};
      if (entry.fl == fl) begin
        if (entry.single ? lo != hi : hi < lo + 8)
          $fatal(1, "tie table: entry %h..%h does not fit its rows", entry.bmin, entry.bmax);
        foreach (tie_table[r]) begin
          tie_row_t row;
          logic [32:0] rmin, rmax;
          row = tie_table[r];
          if (row.single == entry.single) begin
            rmin = tie_order(row.min_at, row.min_offset, lo, hi);
            rmax = tie_order(row.max_at, row.max_offset, lo, hi);
            if (!order_in_range(rmin, fl) || !order_in_range(rmax, fl) || rmin > rmax)
              $fatal(1, "tie table: %s has no valid range", row.name);
            if (row.answers.len() != NumCtx)
              $fatal(1, "tie table: %s needs %0d answers", row.name, NumCtx);
            for (int f = 0; f < NumCtx; f++) begin
              bound_case_t b;
              b = bound_tile(f, fl, entry.bmin, entry.bmax, rmin, rmax, 1'b0);
              b.tie = tie_names.size();
              b.tie_answer = tie_letter(row.answers[f]);
              bound_q.push_back(b);
            end
            tie_names.push_back(
                $sformatf(
                "%s %s (entry %h..%h)", fl ? "D32F" : "D24", row.name, entry.bmin, entry.bmax));
            tie_rows[fl]++;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // RESERVATION MODEL AND CHECKERS
  // ===========================================================================
  typedef struct {
    rsv_req_t req;
    int seq;
    longint due;
  } resv_t;

  typedef struct {
    int seq;
    hiz_ans_e answer;
    tile_ctx_t tc;
  } hiz_exp_t;

  typedef struct {
    int seq;
    meta_upd_t upd;
  } widen_exp_t;

  typedef struct {
    logic is_eod;
    ctx_t ctx;
  } evt_exp_t;

  resv_t resv_q[$];
  hiz_exp_t hiz_exp_q[$];
  widen_exp_t widen_exp_q[$];
  tile_job_t job_exp_q[$];
  evt_exp_t evt_exp_q[$];
  int answer_evt_exp_q[$];

  longint cycle;
  longint last_progress;
  int tiles_to_send;
  int checked_tiles, checked_widen, checked_jobs, checked_evts;
  int count_answer[3];
  longint first_answer_cycle, last_answer_cycle;
  int phase_answers;
  int tightened;
  int late_answer[3];  // draws with late Z and no depth export
  int late_accept_full;  // late-Z ACCEPT that would skip the fill without late Z
  int export_tiles;
  int kept_for_waiting;

  // An index with nothing in flight may be tightened, as an eviction does
  function automatic logic index_busy(int index);
    if (lk_valid && int'(lk.tc.tile_index) == index) return 1'b1;
    foreach (sent_q[k]) if (int'(sent_q[k].tc.tile_index) == index) return 1'b1;
    foreach (resv_q[k]) if (int'(resv_q[k].req.tc.tile_index) == index) return 1'b1;
    foreach (widen_exp_q[k]) if (int'(widen_exp_q[k].upd.tile_index) == index) return 1'b1;
    return 1'b0;
  endfunction

  task automatic fail(string msg);
    $display("[%0t] MISMATCH: %s", $time, msg);
    $fatal(1, "tb_cz_hiz failed");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Widening taken by the cache model
      if (widen_valid && widen_ready) begin
        widen_exp_t  w;
        meta_entry_t m;
        if (widen_exp_q.size() == 0) fail("unexpected widening");
        w = widen_exp_q.pop_front();
        if (widen !== w.upd) fail($sformatf("widen seq %0d got %h exp %h", w.seq, widen, w.upd));
        widen_ord[w.seq] = widen_count;
        widen_count++;
        m = meta_ref[int'(widen.tile_index)];
        if (widen.zmin < m.zmin) m.zmin = widen.zmin;
        if (widen.zmax > m.zmax) m.zmax = widen.zmax;
        meta_ref[int'(widen.tile_index)] = m;
        checked_widen++;
        last_progress <= cycle;
      end

      // Reservation request
      if (rsv_valid && rsv_ready) begin
        tile_rec_t t;
        expect_t e;
        resv_t r;
        if (sent_q.size() == 0) fail("reservation without a tile");
        t = sent_q.pop_front();
        if (rsv.tc !== t.tc) fail($sformatf("tile order: seq %0d", t.seq));
        if (rsv.entry !== t.snap) fail($sformatf("entry not passed: seq %0d", t.seq));
        if (rsv.stamp !== t.stamp) fail($sformatf("stamp not passed: seq %0d", t.seq));
        if (t.tc.tile.end_of_draw) begin
          if (rsv.answer !== HIZ_REJECT || rsv.no_fill !== '0 || rsv.use_stencil !== 1'b0)
            fail($sformatf("eod fields: seq %0d", t.seq));
        end else begin
          e = ref_expect(t);
          if (t.tie >= 0) begin
            int format;
            format = (surface.fmt == FMT_D32F) ? 1 : 0;
            if (rsv.answer !== t.tie_answer || e.answer != t.tie_answer)
              fail($sformatf(
                   "tie %s under %s: got %s, model %s, table %s",
                   tie_names[t.tie],
                   ctx[t.tc.ctx].state.depth_func.name(),
                   rsv.answer.name(),
                   e.answer.name(),
                   t.tie_answer.name()
                   ));
            tie_checked[format][ctx[t.tc.ctx].state.depth_func]++;
          end
          if (rsv.answer !== e.answer)
            fail($sformatf(
                 "answer seq %0d idx %0d func %0d: got %0d exp %0d (range %h..%h entry %h..%h)",
                 t.seq,
                 t.tc.tile_index,
                 ctx[t.tc.ctx].state.depth_func,
                 rsv.answer,
                 e.answer,
                 t.tc.tile.zmin,
                 t.tc.tile.zmax,
                 t.snap.zmin,
                 t.snap.zmax
                 ));
          if (rsv.no_fill !== e.no_fill) fail($sformatf("no_fill seq %0d", t.seq));
          if (rsv.use_stencil !== e.use_stencil) fail($sformatf("use_stencil seq %0d", t.seq));
          if (e.answer != HIZ_REJECT) begin
            if (rsv.widen_min !== e.wmin || rsv.widen_max !== e.wmax)
              fail($sformatf(
                   "widen range seq %0d got %h..%h exp %h..%h",
                   t.seq,
                   rsv.widen_min,
                   rsv.widen_max,
                   e.wmin,
                   e.wmax
                   ));
            history[int'(t.tc.tile_index)].push_back('{t.seq, e.wmin, e.wmax});
          end
          count_answer[e.answer]++;
          if (ctx[t.tc.ctx].depth_export) export_tiles++;
          else if (ctx[t.tc.ctx].late_z) begin
            late_answer[e.answer]++;
            if (e.answer == HIZ_ACCEPT && ctx[t.tc.ctx].state.depth_write &&
                !ctx[t.tc.ctx].state.stencil_enable && !ctx[t.tc.ctx].state.bounds_enable &&
                t.tc.tile.full_cover[0])
              late_accept_full++;
          end
        end
        r.req = rsv;
        r.seq = t.seq;
        r.due = cycle + longint'($urandom_range(0, rsvd_lat_max));
        resv_q.push_back(r);
      end

      // Reservation done
      if (rsvd_valid && rsvd_ready) begin
        resv_t r;
        r = resv_q.pop_front();
        if (r.req.tc.tile.end_of_draw) begin
          evt_exp_q.push_back('{1'b1, r.req.tc.ctx});
        end else begin
          hiz_exp_q.push_back('{r.seq, r.req.answer, r.req.tc});
          answer_evt_exp_q.push_back(int'(r.req.answer));
          if (r.req.answer != HIZ_REJECT) begin
            widen_exp_t w;
            tile_job_t  j;
            w.seq = r.seq;
            w.upd = '0;
            w.upd.op = MUPD_WIDEN;
            w.upd.tile_index = r.req.tc.tile_index;
            w.upd.zmin = r.req.widen_min;
            w.upd.zmax = r.req.widen_max;
            widen_exp_q.push_back(w);
            j.slot = rsvd.slot;
            j.ctx = r.req.tc.ctx;
            j.answer = r.req.answer;
            j.back_facing = r.req.tc.tile.back_facing;
            j.use_stencil = r.req.use_stencil;
            j.layer = r.req.tc.tile.layer;
            j.tile_x = r.req.tc.tile.tile_x;
            j.tile_y = r.req.tc.tile.tile_y;
            job_exp_q.push_back(j);
            evt_exp_q.push_back('{1'b0, r.req.tc.ctx});
          end
        end
      end

      // Answer port
      if (hiz_valid && hiz_ready) begin
        hiz_exp_t h;
        if (hiz_exp_q.size() == 0) fail("unexpected answer");
        h = hiz_exp_q.pop_front();
        if (hiz.answer !== h.answer || hiz.draw_id !== h.tc.tile.draw_id ||
            hiz.layer !== h.tc.tile.layer || hiz.tile_x !== h.tc.tile.tile_x ||
            hiz.tile_y !== h.tc.tile.tile_y)
          fail($sformatf("answer port seq %0d", h.seq));
        checked_tiles++;
        phase_answers++;
        if (phase_answers == 1) first_answer_cycle = cycle;
        last_answer_cycle = cycle;
        last_progress <= cycle;
      end

      // Tile jobs
      if (job_valid && job_ready) begin
        tile_job_t j;
        if (job_exp_q.size() == 0) fail("unexpected job");
        j = job_exp_q.pop_front();
        if (job !== j) fail($sformatf("job got %p exp %p", job, j));
        checked_jobs++;
      end

      // Events
      if (tile_commit_valid && eod_valid) fail("two events in one cycle");
      if (tile_commit_valid || eod_valid) begin
        evt_exp_t v;
        if (evt_exp_q.size() == 0) fail("unexpected event");
        v = evt_exp_q.pop_front();
        if (v.is_eod != eod_valid) fail("event kind out of order");
        if (eod_valid && eod_ctx !== v.ctx) fail("eod context");
        if (tile_commit_valid && tile_commit_ctx !== v.ctx) fail("commit context");
        checked_evts++;
      end
      if (answer_evt_valid) begin
        int a;
        if (answer_evt_exp_q.size() == 0) fail("unexpected answer event");
        a = answer_evt_exp_q.pop_front();
        if (int'(answer_evt) != a) fail("answer event value");
      end

      if (|(dut.u_test.fwd_valid_d & ~dut.u_test.fwd_count_nonzero)) kept_for_waiting++;

      // Tightening
      if (phase_reject_only == 0 && $urandom_range(0, 7) == 0) begin
        int index;
        index = $urandom_range(0, phase_index_span - 1);
        if (!index_busy(index)) begin
          meta_ref[index] = random_entry(surface.fmt == FMT_D32F);
          history.delete(index);
          tightened++;
        end
      end

      // Lookup source
      if (lk_valid && lk_ready) begin
        lk_valid <= 1'b0;
        last_progress <= cycle;
      end
      if ((!lk_valid || lk_ready) && tiles_to_send > 0 && (phase_reject_only != 0 || $urandom_range(
              0, 99
          ) < issue_pct)) begin
        tile_rec_t t;
        t.seq = seq_next;
        if (phase_reject_only == 4) begin
          bound_case_t b;
          b = bound_q.pop_front();
          t.tc = b.tc;
          t.tie = b.tie;
          t.tie_answer = b.tie_answer;
          meta_ref[int'(t.tc.tile_index)] = b.entry;
        end else begin
          t.tc = random_tile();
          t.tie = -1;
          t.tie_answer = HIZ_FINE;
        end
        if (!meta_ref.exists(int'(t.tc.tile_index)))
          meta_ref[int'(t.tc.tile_index)] = random_entry(surface.fmt == FMT_D32F);
        t.snap = t.tc.tile.end_of_draw ? '0 : meta_ref[int'(t.tc.tile_index)];
        t.snap_ord = widen_count;
        seq_next++;
        tiles_to_send--;
        lk_valid <= 1'b1;
        t.stamp = hist_stamp_t'(t.seq * 37);
        lk.tc <= t.tc;
        lk.entry <= t.snap;
        lk.stamp <= t.stamp;
        sent_q.push_back(t);
      end

      // Reservation done source
      if (rsvd_valid && rsvd_ready) rsvd_valid <= 1'b0;
      if ((!rsvd_valid || rsvd_ready) && resv_q.size() > 0 && resv_q[0].due <= cycle) begin
        rsvd_valid <= 1'b1;
        rsvd.req   <= resv_q[0].req;
        rsvd.slot  <= slot_t'($urandom());
      end

      rsv_ready <= ($urandom_range(0, 99) < rsv_ready_pct);
      hiz_ready <= ($urandom_range(0, 99) < out_ready_pct);
      widen_ready_rand <= ($urandom_range(0, 99) < out_ready_pct);
      job_ready <= ($urandom_range(0, 99) < out_ready_pct);

      if (cycle - last_progress > longint'(Watchdog)) fail("watchdog: no progress");
    end
  end

  // ===========================================================================
  // PHASES
  // ===========================================================================
  task automatic run_phase(string name, fmt_e fmt, msaa_e msaa, int mode, int tiles, int span,
                           int ready_pct, int lat_max, output real rate);
    surface.fmt = fmt;
    surface.msaa = msaa;
    phase_reject_only = mode;
    phase_index_span = span;
    rsv_ready_pct = ready_pct;
    out_ready_pct = ready_pct;
    rsvd_lat_max = lat_max;
    issue_pct = (span == 2) ? 15 : 90;
    for (int k = 0; k < 4; k++) begin
      cluster[k] = (fmt == FMT_D32F) ? 32'h4000_0000 + ($urandom() & 32'h7FFF_FFFF) :
          ($urandom() & 32'hFF_FFFF);
    end
    randomize_contexts(fmt == FMT_D32F);
    meta_ref.delete();
    history.delete();
    if (mode == 4) begin
      make_bound_cases(fmt == FMT_D32F);
      make_tie_cases(fmt == FMT_D32F);
      tiles = bound_q.size();
    end
    if (mode == 1 || mode == 3) begin
      for (int i = 0; i < span; i++) begin
        meta_entry_t e;
        e = '0;
        e.zmin = ref_hiz(ref_order(fmt == FMT_D32F ? 32'h3E00_0000 : 32'h100, fmt == FMT_D32F),
                         fmt == FMT_D32F);
        e.zmax = ref_hiz(ref_order(fmt == FMT_D32F ? 32'h3E80_0000 : 32'h200, fmt == FMT_D32F),
                         fmt == FMT_D32F);
        meta_ref[i] = e;
      end
    end
    phase_answers = 0;
    count_answer  = '{0, 0, 0};
    tiles_to_send = tiles;
    wait (tiles_to_send == 0 && !lk_valid);
    wait (sent_q.size() == 0 && resv_q.size() == 0 && hiz_exp_q.size() == 0 &&
          widen_exp_q.size() == 0 && job_exp_q.size() == 0 && evt_exp_q.size() == 0);
    repeat (4) @(posedge clk);
    if (!idle) fail($sformatf("%s: not idle after drain", name));
    rate = (phase_answers > 1) ?
        real'(phase_answers - 1) / real'(last_answer_cycle - first_answer_cycle) : 0.0;
    $display("%s: %0d answers (reject %0d accept %0d fine %0d), %.3f answers per clock", name,
             phase_answers, count_answer[0], count_answer[1], count_answer[2], rate);
  endtask

  initial begin
    real rate;
    surface = '0;
    surface.valid = 1'b1;
    ctx = '0;
    lk_valid = 1'b0;
    lk = '0;
    rsv_ready = 1'b0;
    rsvd_valid = 1'b0;
    rsvd = '0;
    hiz_ready = 1'b0;
    widen_ready_rand = 1'b0;
    job_ready = 1'b0;
    seq_next = 0;
    widen_count = 0;
    tiles_to_send = 0;
    tightened = 0;
    late_answer = '{0, 0, 0};
    late_accept_full = 0;
    export_tiles = 0;
    inverted_clamp_widen = 0;
    kept_for_waiting = 0;
    bound_index = 0;
    bound_ties = '{'{0, 0, 0}, '{0, 0, 0}};
    bound_zeros = 0;
    tie_rows = '{0, 0};
    tie_checked = '{default: 0};
    last_progress = 0;
    phase_reject_only = 0;
    phase_index_span = IndexPool;
    rsv_ready_pct = 50;
    out_ready_pct = 50;
    rsvd_lat_max = 10;
    void'($urandom(32'd20261));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    run_phase("random D24 4x", FMT_D24, MSAA_4X, 0, 3000, IndexPool, 70, 12, rate);
    run_phase("random D32F 1x", FMT_D32F, MSAA_1X, 0, 3000, IndexPool, 70, 12, rate);
    run_phase("random D32F 2x one index", FMT_D32F, MSAA_2X, 0, 1500, 1, 60, 30, rate);
    run_phase("random D24 2x backpressure", FMT_D24, MSAA_2X, 0, 1500, 3, 30, 40, rate);
    run_phase("sparse D32F 4x two indices", FMT_D32F, MSAA_4X, 0, 30000, 2, 35, 20, rate);
    run_phase("reject stream D24", FMT_D24, MSAA_4X, 1, 500, 64, 100, 0, rate);
    if (rate < 1.0) fail("reject stream below one tile per clock");
    run_phase("reject stream D32F one index", FMT_D32F, MSAA_4X, 1, 500, 1, 100, 0, rate);
    if (rate < 1.0) fail("reject stream on one index below one tile per clock");
    run_phase("accept stream D32F", FMT_D32F, MSAA_4X, 2, 500, 64, 100, 0, rate);
    if (rate < 1.0) fail("accept stream below one tile per clock");
    run_phase("mixed stream D24 1x one index", FMT_D24, MSAA_1X, 3, 500, 1, 100, 0, rate);
    if (rate < 1.0) fail("mixed stream on one index below one tile per clock");
    run_phase("mixed stream D32F 4x", FMT_D32F, MSAA_4X, 3, 500, 4, 100, 0, rate);
    if (rate < 1.0) fail("mixed stream below one tile per clock");
    run_phase("boundary D24 2x", FMT_D24, MSAA_2X, 4, 0, 1, 70, 12, rate);
    run_phase("boundary D32F 4x", FMT_D32F, MSAA_4X, 4, 0, 1, 70, 12, rate);
    $display("boundary ties D24: rmin == hi %0d, rmax == lo %0d, equal %0d", bound_ties[0][0],
             bound_ties[0][1], bound_ties[0][2]);
    $display("boundary ties D32F: rmin == hi %0d, rmax == lo %0d, equal %0d, -0.0 ends %0d",
             bound_ties[1][0], bound_ties[1][1], bound_ties[1][2], bound_zeros);
    for (int f = 0; f < 2; f++) begin
      for (int k = 0; k < 3; k++) if (bound_ties[f][k] == 0) fail("boundary tie not reached");
    end
    if (bound_zeros == 0) fail("boundary phase gave no -0.0");
    for (int f = 0; f < 2; f++) begin
      for (int k = 0; k < NumCtx; k++) begin
        cmp_e func;
        func = cmp_e'(k);
        if (tie_rows[f] == 0 || tie_checked[f][k] != tie_rows[f])
          fail($sformatf("tie cases under %s not all checked", func.name()));
      end
      $display("tie cases %0s: %0d rows, each checked under all %0d functions", f ? "D32F" : "D24",
               tie_rows[f], NumCtx);
    end

    $display("checked %0d answers, %0d widenings, %0d jobs, %0d events, %0d tightenings",
             checked_tiles, checked_widen, checked_jobs, checked_evts, tightened);
    $display("late Z: reject %0d accept %0d fine %0d, %0d full-cover accepts; export tiles %0d",
             late_answer[0], late_answer[1], late_answer[2], late_accept_full, export_tiles);
    $display("%0d wide widenings under an inverted clamp range", inverted_clamp_widen);
    if (late_answer[HIZ_REJECT] == 0 || late_answer[HIZ_ACCEPT] == 0 || late_accept_full == 0 ||
        export_tiles == 0 || inverted_clamp_widen == 0)
      fail("late-Z scenario not reached");
    $display("%0d cycles kept an entry for a waiting lookup", kept_for_waiting);
    $display("TEST PASSED");
    $finish;
  end

endmodule
