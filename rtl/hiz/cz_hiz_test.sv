// Hierarchical-Z test pipeline with forwarding of pending widenings.
module cz_hiz_test
  import cz_pkg::*;
#(
    parameter  int unsigned FwdEntries = 16,
    localparam int unsigned FwdIdWidth = $clog2(FwdEntries),
    localparam int unsigned RefWidth   = 7
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    // Only the format and sample count are used
    /* verilator lint_off UNUSEDSIGNAL */
    input surface_t               surface_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input draw_ctx_t [NumCtx-1:0] ctx_i,

    input  logic       lk_valid_i,
    output logic       lk_ready_o,
    input  tile_meta_t lk_i,

    output logic                      rsv_valid_o,
    input  logic                      rsv_ready_i,
    output rsv_req_t                  rsv_o,
    output logic                      rsv_fwd_o,    // tile holds a forwarding reference
    output logic     [FwdIdWidth-1:0] rsv_fwd_id_o,

    input logic                  release_valid_i,  // widening of a tile left toward the cache
    input logic [FwdIdWidth-1:0] release_id_i,

    output logic idle_o
);
  `include "cz_assert.svh"

  typedef logic [FwdIdWidth-1:0] fwd_id_t;
  typedef logic [RefWidth-1:0] ref_count_t;

  // Fields carried by every stage
  typedef struct packed {
    tile_meta_t tm;
    cmp_e func;
    logic depth_write;
    logic bounds_enable;
    logic stencil_enable;
    logic late_z;
    logic depth_export;
    logic clamp_enable;
    logic guard;  // rejected samples would still change stencil
    logic has_ref;
    fwd_id_t ref_id;
  } carry_t;

  typedef struct packed {
    carry_t c;
    depth_t range_min;
    depth_t range_max;
    depth_t clamp_min;
    depth_t clamp_max;
  } order_t;

  typedef struct packed {
    carry_t c;
    depth_t range_min;
    depth_t range_max;
    depth_t clamp_min;
    depth_t clamp_max;
    logic   inverted;
    logic   clamp_inverted;
    logic   min_below;
    logic   min_above;
    logic   max_below;
    logic   max_above;
  } clamp_t;

  typedef struct packed {
    carry_t c;
    depth_t range_min;
    depth_t range_max;
    logic   unusable;
    hiz_t   widen_min;
    hiz_t   widen_max;
  } range_t;

  // Compare flags against one source of bounds
  typedef struct packed {
    logic min_ge_hi;
    logic min_gt_hi;
    logic max_lt_lo;
    logic max_le_lo;
  } flags_t;

  typedef struct packed {
    carry_t c;
    logic   unusable;
    hiz_t   widen_min;
    hiz_t   widen_max;
    flags_t entry_flags;
    flags_t table_flags;
    flags_t prev_flags;
    logic   prev_same;
  } bound_t;

  typedef struct packed {
    rsv_req_t req;
    logic has_ref;
    fwd_id_t ref_id;
  } out_t;

  fmt_e fmt;
  assign fmt = surface_i.fmt;

  logic advance;
  logic in_take;

  logic in_valid_q, order_valid_q, clamp_valid_q, range_valid_q, bound_valid_q;
  logic   out_valid_q;
  carry_t in_q;
  order_t order_q;
  clamp_t clamp_q;
  range_t range_q;
  // The answer stage reads its flags, the prev relation was used one stage earlier
  /* verilator lint_off UNUSEDSIGNAL */
  bound_t bound_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   answer_prev_incl_q;
  out_t   out_q;

  // Forwarding table: merged widenings per tile index
  logic [FwdEntries-1:0] fwd_valid_q, fwd_valid_d;
  tile_index_t [FwdEntries-1:0] fwd_index_q, fwd_index_d;
  hiz_t [FwdEntries-1:0] fwd_min_q, fwd_min_d;
  hiz_t [FwdEntries-1:0] fwd_max_q, fwd_max_d;
  ref_count_t [FwdEntries-1:0] fwd_count_q, fwd_count_d;

  function automatic flags_t compare_bounds(depth_t range_min, depth_t range_max, hiz_t zmin,
                                            hiz_t zmax, fmt_e format);
    flags_t f;
    depth_t lo, hi;
    lo = hiz_lo(zmin, format);
    hi = hiz_hi(zmax, format);
    f.min_ge_hi = range_min >= hi;
    f.min_gt_hi = range_min > hi;
    f.max_lt_lo = range_max < lo;
    f.max_le_lo = range_max <= lo;
    return f;
  endfunction

  // ===========================================================================
  // PIPELINE CONTROL
  // ===========================================================================
  logic answer_merge;  // answer stage tile enters the table
  logic answer_alloc;  // and needs a new entry
  logic answer_block;  // no free entry
  fwd_id_t alloc_id;
  logic alloc_free;
  hiz_ans_e answer;

  assign advance = (!out_valid_q || (rsv_valid_o && rsv_ready_i)) && !answer_block;
  assign lk_ready_o = advance;
  assign in_take = lk_valid_i && lk_ready_o;

  // ===========================================================================
  // ACCEPT: CONTEXT SELECT AND TABLE REFERENCE
  // ===========================================================================
  // Only the fields the test needs are taken from the context
  /* verilator lint_off UNUSEDSIGNAL */
  draw_ctx_t in_ctx;
  stencil_face_t in_face;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FwdEntries-1:0] in_hit;
  logic in_hit_any;
  fwd_id_t in_hit_id;
  carry_t in_d;

  assign in_ctx  = ctx_i[lk_i.tc.ctx];
  assign in_face = lk_i.tc.tile.back_facing ? in_ctx.state.back : in_ctx.state.front;

  always_comb begin
    in_hit_id = '0;
    for (int j = 0; j < FwdEntries; j++) begin
      in_hit[j] = fwd_valid_q[j] && (fwd_index_q[j] == lk_i.tc.tile_index);
      if (in_hit[j]) in_hit_id |= fwd_id_t'(j);
    end
    in_hit_any = |in_hit && !lk_i.tc.tile.end_of_draw;

    in_d.tm = lk_i;
    in_d.func = in_ctx.state.depth_func;
    in_d.depth_write = in_ctx.state.depth_write;
    in_d.bounds_enable = in_ctx.state.bounds_enable;
    in_d.stencil_enable = in_ctx.state.stencil_enable;
    in_d.late_z = in_ctx.late_z;
    in_d.depth_export = in_ctx.depth_export;
    in_d.clamp_enable = in_ctx.state.clamp_enable;
    in_d.guard = in_ctx.state.stencil_enable && (in_face.write_mask != '0) &&
        ((in_face.fail_op != SOP_KEEP) || (in_face.zfail_op != SOP_KEEP));
    in_d.has_ref = in_hit_any;
    in_d.ref_id = in_hit_id;
  end

  // A tile without a reference picks one up when an older tile allocates an
  // entry for its index, so that the entry outlives its read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic picks_up(carry_t c, logic valid, tile_index_t index);
    return valid && !c.has_ref && !c.tm.tc.tile.end_of_draw && (c.tm.tc.tile_index == index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic carry_t snoop(carry_t c, logic valid, logic alloc, fwd_id_t id,
                                   tile_index_t index);
    carry_t r;
    r = c;
    if (alloc && picks_up(c, valid, index)) begin
      r.has_ref = 1'b1;
      r.ref_id  = id;
    end
    return r;
  endfunction

  logic alloc_now;
  tile_index_t alloc_index;
  assign alloc_now   = advance && bound_valid_q && answer_alloc;
  assign alloc_index = bound_q.c.tm.tc.tile_index;

  // ===========================================================================
  // STAGE 1: CANONICAL ORDER
  // ===========================================================================
  order_t order_d;
  always_comb begin
    order_d.c = snoop(in_q, in_valid_q, alloc_now, alloc_id, alloc_index);
    order_d.range_min = depth_order(depth_canon(in_q.tm.tc.tile.zmin, fmt), fmt);
    order_d.range_max = depth_order(depth_canon(in_q.tm.tc.tile.zmax, fmt), fmt);
    order_d.clamp_min = '0;
    order_d.clamp_max = '0;
    for (int k = 0; k < NumCtx; k++) begin
      if (in_q.tm.tc.ctx == ctx_t'(k)) begin
        order_d.clamp_min = depth_order(depth_canon(ctx_i[k].state.clamp_min, fmt), fmt);
        order_d.clamp_max = depth_order(depth_canon(ctx_i[k].state.clamp_max, fmt), fmt);
      end
    end
  end

  // ===========================================================================
  // STAGE 2: CLAMP COMPARE
  // ===========================================================================
  clamp_t clamp_d;
  always_comb begin
    clamp_d.c = snoop(order_q.c, order_valid_q, alloc_now, alloc_id, alloc_index);
    clamp_d.range_min = order_q.range_min;
    clamp_d.range_max = order_q.range_max;
    clamp_d.clamp_min = order_q.clamp_min;
    clamp_d.clamp_max = order_q.clamp_max;
    clamp_d.inverted = order_q.range_min > order_q.range_max;
    clamp_d.clamp_inverted = order_q.clamp_min > order_q.clamp_max;
    clamp_d.min_below = order_q.range_min < order_q.clamp_min;
    clamp_d.min_above = order_q.range_min > order_q.clamp_max;
    clamp_d.max_below = order_q.range_max < order_q.clamp_min;
    clamp_d.max_above = order_q.range_max > order_q.clamp_max;
  end

  // ===========================================================================
  // STAGE 3: CLAMP SELECT AND WIDEN RANGE
  // ===========================================================================
  // An inverted clamp range yields clamp_max, as the datapath does.
  range_t range_d;
  always_comb begin
    range_d.c = snoop(clamp_q.c, clamp_valid_q, alloc_now, alloc_id, alloc_index);
    range_d.range_min = clamp_q.range_min;
    range_d.range_max = clamp_q.range_max;
    if (clamp_q.c.clamp_enable) begin
      if (clamp_q.clamp_inverted || clamp_q.min_above) range_d.range_min = clamp_q.clamp_max;
      else if (clamp_q.min_below) range_d.range_min = clamp_q.clamp_min;
      if (clamp_q.clamp_inverted || clamp_q.max_above) range_d.range_max = clamp_q.clamp_max;
      else if (clamp_q.max_below) range_d.range_max = clamp_q.clamp_min;
    end

    // An inverted range carries no usable bounds and is tested as unusable
    range_d.unusable = clamp_q.c.tm.tc.tile.range_unusable || clamp_q.inverted;

    // An inverted clamp range stores clamp_max alone, and widening from
    // clamp_min would leave the stored samples below zmin.
    if (range_d.unusable || clamp_q.c.depth_export) begin
      if (clamp_q.c.clamp_enable) begin
        range_d.widen_min =
            hiz_of(clamp_q.clamp_inverted ? clamp_q.clamp_max : clamp_q.clamp_min, fmt);
        range_d.widen_max = hiz_of(clamp_q.clamp_max, fmt);
      end else begin
        range_d.widen_min = '0;
        range_d.widen_max = '1;
      end
    end else begin
      range_d.widen_min = hiz_of(range_d.range_min, fmt);
      range_d.widen_max = hiz_of(range_d.range_max, fmt);
    end
  end

  // ===========================================================================
  // STAGE 4: BOUND COMPARE
  // ===========================================================================
  // Three sources: the looked-up entry, the table entry as merged so far, and
  // the tile one stage ahead, whose merge lands on the same edge as this read.
  bound_t bound_d;
  always_comb begin
    bound_d.c = snoop(range_q.c, range_valid_q, alloc_now, alloc_id, alloc_index);
    bound_d.unusable = range_q.unusable;
    bound_d.widen_min = range_q.widen_min;
    bound_d.widen_max = range_q.widen_max;
    bound_d.entry_flags = compare_bounds(range_q.range_min, range_q.range_max,
                                         range_q.c.tm.entry.zmin, range_q.c.tm.entry.zmax, fmt);
    bound_d.table_flags = '1;
    if (range_q.c.has_ref) begin
      bound_d.table_flags = compare_bounds(
        range_q.range_min,
        range_q.range_max,
        fwd_min_q[range_q.c.ref_id],
        fwd_max_q[range_q.c.ref_id],
        fmt
      );
    end
    bound_d.prev_flags = compare_bounds(range_q.range_min, range_q.range_max, bound_q.widen_min,
                                        bound_q.widen_max, fmt);
    bound_d.prev_same = bound_valid_q && !bound_q.c.tm.tc.tile.end_of_draw &&
        (bound_q.c.tm.tc.tile_index == range_q.c.tm.tc.tile_index);
  end

  // ===========================================================================
  // STAGE 5: ANSWER AND TABLE MERGE
  // ===========================================================================
  logic answer_eod;
  logic min_ge_hi, min_gt_hi, max_lt_lo, max_le_lo;
  logic reject, accept;
  logic [MaxBlocks-1:0] no_fill;

  assign answer_eod = bound_q.c.tm.tc.tile.end_of_draw;

  always_comb begin
    min_ge_hi = bound_q.entry_flags.min_ge_hi && bound_q.table_flags.min_ge_hi &&
        (!answer_prev_incl_q || bound_q.prev_flags.min_ge_hi);
    min_gt_hi = bound_q.entry_flags.min_gt_hi && bound_q.table_flags.min_gt_hi &&
        (!answer_prev_incl_q || bound_q.prev_flags.min_gt_hi);
    max_lt_lo = bound_q.entry_flags.max_lt_lo && bound_q.table_flags.max_lt_lo &&
        (!answer_prev_incl_q || bound_q.prev_flags.max_lt_lo);
    max_le_lo = bound_q.entry_flags.max_le_lo && bound_q.table_flags.max_le_lo &&
        (!answer_prev_incl_q || bound_q.prev_flags.max_le_lo);

    // Answer table
    unique case (bound_q.c.func)
      CMP_LESS: begin
        reject = min_ge_hi;
        accept = max_lt_lo;
      end
      CMP_LEQUAL: begin
        reject = min_gt_hi;
        accept = max_le_lo;
      end
      CMP_GREATER: begin
        reject = max_le_lo;
        accept = min_gt_hi;
      end
      CMP_GEQUAL: begin
        reject = max_lt_lo;
        accept = min_ge_hi;
      end
      CMP_EQUAL: begin
        reject = max_lt_lo || min_gt_hi;
        accept = 1'b0;
      end
      CMP_NOTEQUAL: begin
        reject = 1'b0;
        accept = max_lt_lo || min_gt_hi;
      end
      CMP_ALWAYS: begin
        reject = 1'b0;
        accept = 1'b1;
      end
      default: begin
        reject = 1'b1;
        accept = 1'b0;
      end
    endcase

    // Both only with crossed bounds, which bracket nothing reliable
    if (reject && !accept) answer = HIZ_REJECT;
    else if (accept && !reject) answer = HIZ_ACCEPT;
    else answer = HIZ_FINE;

    // Discard only removes samples, so a late-Z draw keeps its REJECT and ACCEPT
    if (bound_q.unusable || bound_q.c.depth_export) answer = HIZ_FINE;
    if (answer == HIZ_REJECT && bound_q.c.guard) answer = HIZ_FINE;

    for (int s = 0; s < MaxBlocks; s++) begin
      no_fill[s] = (answer == HIZ_ACCEPT) && !bound_q.c.late_z && !bound_q.c.depth_export &&
          bound_q.c.depth_write &&
          !bound_q.c.stencil_enable && !bound_q.c.bounds_enable &&
          bound_q.c.tm.tc.tile.full_cover[s] && (s < msaa_samples(surface_i.msaa));
    end
  end

  assign answer_merge = bound_valid_q && !answer_eod && (answer != HIZ_REJECT);
  assign answer_alloc = answer_merge && !bound_q.c.has_ref;

  always_comb begin
    alloc_free = 1'b0;
    alloc_id   = '0;
    for (int j = FwdEntries - 1; j >= 0; j--) begin
      if (!fwd_valid_q[j]) begin
        alloc_free = 1'b1;
        alloc_id   = fwd_id_t'(j);
      end
    end
  end

  assign answer_block = answer_alloc && !alloc_free;

  // ===========================================================================
  // FORWARDING TABLE
  // ===========================================================================
  // A reference is held by every tile from accept until its answer, and by a
  // merged tile until its widening leaves.
  logic in_snoop;
  logic [2:0] snoop_refs;  // stage tiles that pick up the new entry

  always_comb begin
    snoop_refs = '0;
    in_snoop = in_take && !lk_i.tc.tile.end_of_draw && !in_hit_any &&
        (lk_i.tc.tile_index == alloc_index);
    if (alloc_now) begin
      if (in_snoop) snoop_refs++;
      if (picks_up(in_q, in_valid_q, alloc_index)) snoop_refs++;
      if (picks_up(order_q.c, order_valid_q, alloc_index)) snoop_refs++;
      if (picks_up(clamp_q.c, clamp_valid_q, alloc_index)) snoop_refs++;
      if (picks_up(range_q.c, range_valid_q, alloc_index)) snoop_refs++;
    end
  end

  logic [FwdEntries-1:0] fwd_count_nonzero;

  always_comb begin
    fwd_valid_d = fwd_valid_q;
    fwd_index_d = fwd_index_q;
    fwd_min_d   = fwd_min_q;
    fwd_max_d   = fwd_max_q;
    fwd_count_d = fwd_count_q;

    for (int j = 0; j < FwdEntries; j++) begin
      // References
      if (in_take && in_hit_any && in_hit_id == fwd_id_t'(j)) fwd_count_d[j]++;
      if (advance && bound_valid_q && bound_q.c.has_ref && bound_q.c.ref_id == fwd_id_t'(j) &&
          !answer_merge)
        fwd_count_d[j]--;
      if (release_valid_i && release_id_i == fwd_id_t'(j)) fwd_count_d[j]--;

      // Merge
      if (advance && answer_merge && bound_q.c.has_ref && bound_q.c.ref_id == fwd_id_t'(j)) begin
        if (bound_q.widen_min < fwd_min_q[j]) fwd_min_d[j] = bound_q.widen_min;
        if (bound_q.widen_max > fwd_max_q[j]) fwd_max_d[j] = bound_q.widen_max;
      end

      // Allocate
      if (alloc_now && alloc_id == fwd_id_t'(j)) begin
        fwd_index_d[j] = alloc_index;
        fwd_min_d[j]   = bound_q.widen_min;
        fwd_max_d[j]   = bound_q.widen_max;
        fwd_count_d[j] = ref_count_t'(snoop_refs) + 1'b1;
      end

      // An entry also stays while a waiting lookup of its index is presented,
      // because that lookup's entry was read before this widening reached the cache.
      fwd_count_nonzero[j] = (fwd_count_d[j] != '0);
      fwd_valid_d[j] = (fwd_count_d[j] != '0) || (lk_valid_i && !in_take && in_hit[j] &&
                                                   !lk_i.tc.tile.end_of_draw);
    end
  end

  // ===========================================================================
  // STAGE 6: RESERVATION REQUEST
  // ===========================================================================
  out_t out_d;
  always_comb begin
    out_d.req.tc = bound_q.c.tm.tc;
    out_d.req.entry = bound_q.c.tm.entry;
    out_d.req.stamp = bound_q.c.tm.stamp;
    out_d.req.answer = answer_eod ? HIZ_REJECT : answer;
    out_d.req.no_fill = answer_eod ? '0 : no_fill;
    out_d.req.use_stencil = !answer_eod && bound_q.c.stencil_enable;
    out_d.req.widen_min = bound_q.widen_min;
    out_d.req.widen_max = bound_q.widen_max;
    out_d.has_ref = answer_merge;
    out_d.ref_id = answer_alloc ? alloc_id : bound_q.c.ref_id;
  end

  assign rsv_valid_o  = out_valid_q;
  assign rsv_o        = out_q.req;
  assign rsv_fwd_o    = out_q.has_ref;
  assign rsv_fwd_id_o = out_q.ref_id;

  // ===========================================================================
  // REGISTERS
  // ===========================================================================
  logic answer_prev_incl_d;
  assign answer_prev_incl_d = bound_d.prev_same && answer_merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      order_valid_q <= 1'b0;
      clamp_valid_q <= 1'b0;
      range_valid_q <= 1'b0;
      bound_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      answer_prev_incl_q <= 1'b0;
      fwd_valid_q <= '0;
      fwd_count_q <= '0;
    end else begin
      if (advance) begin
        in_valid_q <= in_take;
        order_valid_q <= in_valid_q;
        clamp_valid_q <= order_valid_q;
        range_valid_q <= clamp_valid_q;
        bound_valid_q <= range_valid_q;
        out_valid_q <= bound_valid_q;
        answer_prev_incl_q <= answer_prev_incl_d;
      end else if (rsv_valid_o && rsv_ready_i) begin
        out_valid_q <= 1'b0;
      end
      fwd_valid_q <= fwd_valid_d;
      fwd_count_q <= fwd_count_d;
    end
  end

  // Payload flops carry no reset, because every stage has its own valid.
  always_ff @(posedge clk_i) begin
    if (advance) begin
      in_q <= in_d;
      if (in_take && in_snoop && alloc_now) begin
        in_q.has_ref <= 1'b1;
        in_q.ref_id  <= alloc_id;
      end
      order_q <= order_d;
      clamp_q <= clamp_d;
      range_q <= range_d;
      bound_q <= bound_d;
      out_q   <= out_d;
    end
    fwd_index_q <= fwd_index_d;
    fwd_min_q   <= fwd_min_d;
    fwd_max_q   <= fwd_max_d;
  end

  assign idle_o = !(in_valid_q || order_valid_q || clamp_valid_q || range_valid_q ||
                    bound_valid_q || out_valid_q) && (fwd_valid_q == '0);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(rsv_hs, rsv_valid_o, rsv_ready_i, {rsv_o, rsv_fwd_o, rsv_fwd_id_o})
  `CZ_ASSERT_KNOWN(rsv_valid_known, rsv_valid_o)
  `CZ_ASSERT(rsv_payload_known, rsv_valid_o |-> !$isunknown(rsv_o.answer))
  `CZ_ASSERT(fwd_hit_onehot, $onehot0(in_hit))
  `CZ_ASSERT(fwd_count_no_wrap, release_valid_i |-> fwd_count_q[release_id_i] != '0)
  `CZ_ASSERT(eod_passes_as_reject,
             rsv_valid_o && rsv_o.tc.tile.end_of_draw |-> rsv_o.answer == HIZ_REJECT)
  `CZ_COVER(fwd_prev_used, advance && bound_valid_q && answer_prev_incl_q)
  `CZ_COVER(fwd_table_full, answer_block)
  `CZ_COVER(fwd_snoop, alloc_now && snoop_refs != '0)
  `CZ_COVER(fwd_kept_for_waiting_lookup, |(fwd_valid_d & ~fwd_count_nonzero))

endmodule
