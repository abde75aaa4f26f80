// Tile cache slot table: reservation, pinning, replacement and maintenance walk.
module cz_tile_slots
  import cz_pkg::*;
  import cz_tile_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the mode, format, bases and clear values are used
    /* verilator lint_off UNUSEDSIGNAL */
    input surface_t surface_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      rsv_valid_i,
    output logic      rsv_ready_o,
    input  rsv_req_t  rsv_i,
    output logic      rsvd_valid_o,
    input  logic      rsvd_ready_i,
    output rsv_done_t rsvd_o,

    input  slot_t rd_slot_i,
    output logic  rd_slot_ready_o,

    input logic  wr_valid_i,
    input slot_t wr_slot_i,
    input logic  wr_stencil_i,

    input logic  release_valid_i,
    input slot_t release_slot_i,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  tc_maint_t maint_i,
    output logic      maint_done_o,

    output logic      fill_valid_o,
    input  logic      fill_ready_i,
    output fill_job_t fill_o,
    input  logic      fill_empty_i,

    input logic        done_a_valid_i,
    input slot_t       done_a_slot_i,
    input logic        done_b_valid_i,
    input slot_t       done_b_slot_i,
    input logic        ferr_valid_i,
    input slot_t       ferr_slot_i,
    input block_mask_t ferr_blocks_i,
    input logic        ferr_sten_i,

    output logic  [MaxSlots-1:0] gather_pending_o,
    input  logic                 gat_done_valid_i,
    input  slot_t                gat_done_slot_i,

    output logic          evict_valid_o,
    input  logic          evict_ready_i,
    output evict_job_t    evict_o,
    input  logic          evict_empty_i,
    output tile_index_t   lk_tile_o,
    input  logic          lk_wait_i,
    input  block_mask_t   lk_ovr_blocks_i,
    input  block_states_t lk_ovr_states_i,
    input  logic          lk_ovr_sten_i,
    output logic          drop_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned RefWidth = 8;
  localparam int unsigned PendWidth = 3;
  localparam int unsigned CountWidth = SlotWidth + 1;

  typedef enum logic [2:0] {
    M_IDLE  = 3'd0,
    M_QUIET = 3'd1,
    M_WALK  = 3'd2,
    M_DROP  = 3'd3,
    M_WAIT  = 3'd4
  } maint_state_e;

  msaa_e msaa;
  logic [CountWidth-1:0] slot_count;

  assign msaa = surface_i.msaa;
  assign slot_count = num_slots(msaa);

  // ===========================================================================
  // SLOT STATE
  // ===========================================================================
  logic [MaxSlots-1:0] valid_d, valid_q;
  tile_index_t [MaxSlots-1:0] tag_q;
  logic [MaxSlots-1:0][RefWidth-1:0] ref_d, ref_q;
  block_mask_t [MaxSlots-1:0] dirty_d, dirty_q;
  logic [MaxSlots-1:0] sdirty_d, sdirty_q;
  logic [MaxSlots-1:0] sval_d, sval_q;  // stencil line present
  logic [MaxSlots-1:0][PendWidth-1:0] pend_d, pend_q;  // fill parts outstanding
  logic [MaxSlots-1:0] gpend_d, gpend_q;  // victim gather outstanding
  logic [MaxSlots-1:0] queued_d, queued_q;
  logic [MaxSlots-1:0] touched_d, touched_q;

  // No port takes a transfer until the first cycle out of reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // A slot is readable with no fill part and no gather outstanding. The bit
  // is registered with the counts, so the read port sees one bit per slot.
  logic [MaxSlots-1:0] readable_d, readable_q;

  assign gather_pending_o = gpend_q;
  assign rd_slot_ready_o  = live_q && readable_q[rd_slot_i];

  // ===========================================================================
  // RESERVATION STAGE
  // ===========================================================================
  logic r_valid_d, r_valid_q;
  rsv_req_t r_req_q;
  logic r_phase_d, r_phase_q;
  logic [MaxSlots-1:0] r_match_d, r_match_q;
  logic r_wait_d, r_wait_q;
  block_mask_t r_ovr_blocks_d, r_ovr_blocks_q;
  block_states_t r_ovr_states_d, r_ovr_states_q;
  logic r_ovr_sten_d, r_ovr_sten_q;
  logic r_pass;
  logic r_leave;
  logic r_load;

  logic o_valid_d, o_valid_q;
  rsv_done_t o_data_d, o_data_q;
  logic out_free;

  maint_state_e m_state_d, m_state_q;

  assign r_pass = (r_req_q.answer == HIZ_REJECT) || r_req_q.tc.tile.end_of_draw;
  assign out_free = !o_valid_q || rsvd_ready_i;
  assign rsv_ready_o = live_q && (m_state_q == M_IDLE) && (!r_valid_q || r_leave);
  assign r_load = rsv_valid_i && rsv_ready_o;
  assign lk_tile_o = r_req_q.tc.tile_index;

  // Hit decode
  // The match vector is one-hot, so the slot number is an OR of the
  // matching indices and the slot's bits are read by AND-OR.
  logic  hit;
  slot_t hit_slot;
  logic  hit_sval;

  always_comb begin
    hit = |r_match_q;
    hit_slot = '0;
    for (int unsigned s = 0; s < MaxSlots; s++) begin
      if (r_match_q[s]) hit_slot = hit_slot | slot_t'(s);
    end
    hit_sval = |(r_match_q & sval_q);
  end

  // Allocation choice
  logic [CountWidth-1:0] fresh_d, fresh_q;
  logic victim_valid_d, victim_valid_q;
  slot_t victim_d, victim_q;
  logic  fresh_avail;
  slot_t alloc_slot;
  logic  alloc_avail;
  logic  alloc_victim;
  logic  alloc_dirty;

  assign fresh_avail  = fresh_q < slot_count;
  assign alloc_slot   = fresh_avail ? slot_t'(fresh_q) : victim_q;
  assign alloc_avail  = fresh_avail || victim_valid_q;
  assign alloc_victim = !fresh_avail && valid_q[victim_q];
  assign alloc_dirty  = alloc_victim && ((dirty_q[victim_q] != '0) || sdirty_q[victim_q]);

  // Fill job of the request
  block_states_t req_states;
  block_mask_t job_read;
  block_mask_t job_clear;
  logic job_sten_read;
  logic job_sten_clear;
  logic sten_upgrade;

  always_comb begin
    job_read  = '0;
    job_clear = '0;
    for (int unsigned s = 0; s < MaxBlocks; s++) begin
      req_states[s] = r_ovr_blocks_q[s] ? r_ovr_states_q[s] : r_req_q.entry.state[s];
      if (all_blocks(msaa) [s] && !r_req_q.no_fill[s]) begin
        job_read[s]  = (req_states[s] != BLK_CLEARED);
        job_clear[s] = (req_states[s] == BLK_CLEARED);
      end
    end
    job_sten_clear = r_req_q.use_stencil && r_req_q.entry.stencil_cleared && !r_ovr_sten_q;
    job_sten_read  = r_req_q.use_stencil && !job_sten_clear;
  end

  assign sten_upgrade = r_req_q.use_stencil && !hit_sval;

  // Phase 1 decision
  logic do_hit;
  logic do_alloc;
  logic alloc_job;
  logic [PendWidth-1:0] alloc_parts;

  assign alloc_job = (job_read != '0) || (job_clear != '0) || r_req_q.use_stencil;
  assign alloc_parts = PendWidth'((job_read != '0) ? 1 : 0) + PendWidth'(job_sten_read ? 1 : 0) +
      PendWidth'(((job_clear != '0) || job_sten_clear) ? 1 : 0);

  always_comb begin
    do_hit   = 1'b0;
    do_alloc = 1'b0;
    r_leave  = 1'b0;
    if (r_valid_q) begin
      if (r_pass) begin
        r_leave = out_free;
      end else if (r_phase_q && !r_wait_q) begin
        if (hit) begin
          do_hit  = out_free && (!sten_upgrade || fill_ready_i);
          r_leave = do_hit;
        end else begin
          do_alloc = out_free && alloc_avail && (!alloc_job || fill_ready_i) &&
              (!alloc_victim || evict_ready_i);
          r_leave = do_alloc;
        end
      end
    end
  end

  always_comb begin
    r_valid_d = r_valid_q;
    r_phase_d = r_phase_q;
    r_wait_d = r_wait_q;
    r_ovr_blocks_d = r_ovr_blocks_q;
    r_ovr_states_d = r_ovr_states_q;
    r_ovr_sten_d = r_ovr_sten_q;
    r_match_d = r_match_q;

    if (r_valid_q && !r_pass) begin
      if (!r_phase_q) begin
        // Tag compare, and the write-back history for this tile
        for (int unsigned s = 0; s < MaxSlots; s++) begin
          r_match_d[s] = valid_q[s] && (tag_q[s] == r_req_q.tc.tile_index);
        end
        r_wait_d = lk_wait_i;
        r_ovr_blocks_d = r_ovr_blocks_q | lk_ovr_blocks_i;
        for (int unsigned s = 0; s < MaxBlocks; s++) begin
          if (lk_ovr_blocks_i[s]) r_ovr_states_d[s] = lk_ovr_states_i[s];
        end
        r_ovr_sten_d = r_ovr_sten_q || lk_ovr_sten_i;
        r_phase_d = 1'b1;
      end else if (r_wait_q) begin
        r_phase_d = 1'b0;
      end
    end

    if (r_leave) r_valid_d = 1'b0;
    if (r_load) begin
      r_valid_d = 1'b1;
      r_phase_d = 1'b0;
      r_wait_d = 1'b0;
      r_ovr_blocks_d = '0;
      r_ovr_states_d = '0;
      r_ovr_sten_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_phase_q <= 1'b0;
      r_wait_q <= 1'b0;
      r_ovr_blocks_q <= '0;
      r_ovr_states_q <= '0;
      r_ovr_sten_q <= 1'b0;
      r_match_q <= '0;
    end else begin
      r_valid_q <= r_valid_d;
      r_phase_q <= r_phase_d;
      r_wait_q <= r_wait_d;
      r_ovr_blocks_q <= r_ovr_blocks_d;
      r_ovr_states_q <= r_ovr_states_d;
      r_ovr_sten_q <= r_ovr_sten_d;
      r_match_q <= r_match_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load) r_req_q <= rsv_i;
  end

  // Output register
  always_comb begin
    o_valid_d = o_valid_q && !rsvd_ready_i;
    o_data_d  = o_data_q;
    if (r_leave) begin
      o_valid_d = 1'b1;
      o_data_d.req = r_req_q;
      o_data_d.slot = r_pass ? slot_t'(0) : (do_hit ? hit_slot : alloc_slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_valid_q <= 1'b0;
    end else begin
      o_valid_q <= o_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    o_data_q <= o_data_d;
  end

  assign rsvd_valid_o = o_valid_q;
  assign rsvd_o = o_data_q;

  // Fill job
  always_comb begin
    fill_valid_o = 1'b0;
    fill_o.slot = do_hit ? hit_slot : alloc_slot;
    fill_o.tile = r_req_q.tc.tile_index;
    fill_o.read_blocks = job_read;
    fill_o.states = req_states;
    fill_o.clear_blocks = job_clear;
    fill_o.sten_read = job_sten_read;
    fill_o.sten_clear = job_sten_clear;
    fill_o.err_value = fill_err_value(r_req_q.entry.zmax, surface_i.fmt);
    if (do_hit) begin
      fill_o.read_blocks = '0;
      fill_o.clear_blocks = '0;
      fill_valid_o = sten_upgrade;
    end else if (do_alloc) begin
      fill_valid_o = alloc_job;
    end
  end

  // ===========================================================================
  // MAINTENANCE WALK
  // ===========================================================================
  tc_maint_t m_op_q;
  logic [CountWidth-1:0] m_slot_d, m_slot_q;
  logic m_wb_depth;
  logic m_wb_sten;
  logic m_drop;
  logic m_keep;
  slot_t m_slot;
  block_mask_t m_blocks;
  logic m_sten;
  logic m_push;
  logic m_step;
  logic maint_done_d, maint_done_q;

  assign m_slot = slot_t'(m_slot_q);
  assign maint_ready_o = live_q && (m_state_q == M_IDLE) && !r_valid_q;

  always_comb begin
    m_drop = (m_op_q.op != MAINT_FLUSH);
    m_keep = (m_op_q.op == MAINT_FLUSH);
    if (m_op_q.op == MAINT_INVALIDATE) begin
      m_wb_depth = (m_op_q.plane == PLANE_STENCIL);
      m_wb_sten  = (m_op_q.plane == PLANE_DEPTH);
    end else begin
      m_wb_depth = (m_op_q.plane != PLANE_STENCIL);
      m_wb_sten  = (m_op_q.plane != PLANE_DEPTH);
    end
    m_blocks = (valid_q[m_slot] && m_wb_depth) ? dirty_q[m_slot] : '0;
    m_sten   = valid_q[m_slot] && m_wb_sten && sdirty_q[m_slot];
  end

  always_comb begin
    m_state_d = m_state_q;
    m_slot_d = m_slot_q;
    m_push = 1'b0;
    m_step = 1'b0;
    maint_done_d = 1'b0;
    case (m_state_q)
      M_IDLE: begin
        if (maint_valid_i && maint_ready_o) m_state_d = M_QUIET;
      end
      M_QUIET: begin
        m_slot_d = '0;
        if (fill_empty_i && !o_valid_q && !r_valid_q) m_state_d = M_WALK;
      end
      M_WALK: begin
        m_push = (m_blocks != '0) || m_sten;
        m_step = !m_push || evict_ready_i;
        if (m_step) begin
          m_slot_d = m_slot_q + 1'b1;
          if (m_slot_q == slot_count - 1'b1) m_state_d = m_drop ? M_DROP : M_WAIT;
        end
      end
      M_DROP: begin
        m_state_d = M_WAIT;
      end
      M_WAIT: begin
        if (evict_empty_i) begin
          maint_done_d = 1'b1;
          m_state_d = M_IDLE;
        end
      end
      default: m_state_d = M_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_state_q <= M_IDLE;
      m_slot_q <= '0;
      maint_done_q <= 1'b0;
      m_op_q <= '{op: MAINT_FLUSH, plane: PLANE_BOTH};
    end else begin
      m_state_q <= m_state_d;
      m_slot_q <= m_slot_d;
      maint_done_q <= maint_done_d;
      if (maint_valid_i && maint_ready_o) m_op_q <= maint_i;
    end
  end

  assign maint_done_o = maint_done_q;
  assign drop_o = (m_state_q == M_DROP);

  // Write-back jobs from victims and from the walk
  logic v_push;

  // Clean victims are queued too, for the bounds of their contents
  assign v_push = do_alloc && alloc_victim;

  always_comb begin
    evict_valid_o = v_push || m_push;
    if (m_push) begin
      evict_o.slot   = m_slot;
      evict_o.tile   = tag_q[m_slot];
      evict_o.blocks = m_blocks;
      evict_o.sten   = m_sten;
      evict_o.victim = 1'b0;
      evict_o.bounds = m_wb_depth;
    end else begin
      evict_o.slot   = victim_q;
      evict_o.tile   = tag_q[victim_q];
      evict_o.blocks = dirty_q[victim_q];
      evict_o.sten   = sdirty_q[victim_q];
      evict_o.victim = 1'b1;
      evict_o.bounds = 1'b1;
    end
  end

  // ===========================================================================
  // PORT DECODE
  // ===========================================================================
  // Every port that names a slot is decoded once, and each slot computes its
  // next state from its own registers and these bits. Nothing reads a next
  // state through a slot index.
  logic [MaxSlots-1:0] hit_sel;
  logic [MaxSlots-1:0] alloc_sel;
  logic [MaxSlots-1:0] release_sel;
  logic [MaxSlots-1:0] wr_sel;
  logic [MaxSlots-1:0] ferr_sel;
  logic [MaxSlots-1:0] done_a_sel;
  logic [MaxSlots-1:0] done_b_sel;
  logic [MaxSlots-1:0] gat_done_sel;
  logic [MaxSlots-1:0] head_sel;
  logic [MaxSlots-1:0] walk_sel;
  logic [MaxSlots-1:0] ref_zero;
  logic [MaxSlots-1:0] ref_one;
  logic walk_clear;

  function automatic logic [MaxSlots-1:0] slot_onehot(logic enable, slot_t slot);
    return enable ? (MaxSlots'(1) << slot) : '0;
  endfunction

  always_comb begin
    hit_sel = do_hit ? r_match_q : '0;
    alloc_sel = slot_onehot(do_alloc, alloc_slot);
    release_sel = slot_onehot(release_valid_i, release_slot_i);
    wr_sel = slot_onehot(wr_valid_i, wr_slot_i);
    ferr_sel = slot_onehot(ferr_valid_i, ferr_slot_i);
    done_a_sel = slot_onehot(done_a_valid_i, done_a_slot_i);
    done_b_sel = slot_onehot(done_b_valid_i, done_b_slot_i);
    gat_done_sel = slot_onehot(gat_done_valid_i, gat_done_slot_i);
    walk_sel = slot_onehot(walk_clear, m_slot);
  end

  always_comb begin
    for (int unsigned s = 0; s < MaxSlots; s++) begin
      ref_zero[s] = (ref_q[s] == '0);
      ref_one[s]  = (ref_q[s] == RefWidth'(1));
    end
  end

  assign walk_clear = (m_state_q == M_WALK) && m_push && evict_ready_i && m_keep;

  // ===========================================================================
  // REPLACEMENT ORDER
  // ===========================================================================
  // Unpinned slots queue in the order they were unpinned. A slot pinned again
  // while queued is marked and gets a second pass instead of being evicted.
  logic lru_push;
  slot_t lru_push_slot;
  logic lru_pop_valid;
  slot_t lru_head;
  logic lru_pop;
  logic rel_zero;
  logic rel_at_head;
  logic hit_at_head;
  logic head_free;
  logic pop_requeue;
  logic pop_take;
  logic lru_push_ready;
  logic [SlotWidth+1:0] lru_count;

  assign rel_zero = release_valid_i && ref_one[release_slot_i] &&
      !((do_hit && hit_slot == release_slot_i) || (do_alloc && alloc_slot == release_slot_i));

  // The head's count after this cycle's release and pin, without reading a
  // next state by index. An allocation never takes a queued slot.
  assign rel_at_head = release_valid_i && (release_slot_i == lru_head);
  assign hit_at_head = do_hit && r_match_q[lru_head];
  assign head_free = !hit_at_head && (ref_zero[lru_head] || (ref_one[lru_head] && rel_at_head));

  always_comb begin
    lru_pop = 1'b0;
    pop_requeue = 1'b0;
    pop_take = 1'b0;
    lru_push = 1'b0;
    lru_push_slot = release_slot_i;
    if (rel_zero && !queued_q[release_slot_i]) begin
      lru_push = 1'b1;
    end else if (!victim_valid_q && lru_pop_valid && !drop_o) begin
      lru_pop = 1'b1;
      if (head_free) begin
        if (touched_q[lru_head]) begin
          pop_requeue = 1'b1;
          lru_push = 1'b1;
          lru_push_slot = lru_head;
        end else begin
          pop_take = 1'b1;
        end
      end
    end
  end

  assign head_sel = slot_onehot(lru_pop, lru_head);

  cz_tile_lru u_lru (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (drop_o),
      .push_valid_i(lru_push),
      .push_ready_o(lru_push_ready),
      .push_data_i (lru_push_slot),
      .pop_valid_o (lru_pop_valid),
      .pop_ready_i (lru_pop),
      .pop_data_o  (lru_head),
      .count_o     (lru_count)
  );

  always_comb begin
    fresh_d = fresh_q;
    victim_valid_d = victim_valid_q;
    victim_d = victim_q;
    if (do_alloc) begin
      if (fresh_avail) fresh_d = fresh_q + 1'b1;
      else victim_valid_d = 1'b0;
    end
    if (do_hit && victim_valid_q && hit_slot == victim_q) victim_valid_d = 1'b0;
    if (pop_take) begin
      victim_valid_d = 1'b1;
      victim_d = lru_head;
    end
    if (drop_o) begin
      fresh_d = '0;
      victim_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      victim_valid_q <= 1'b0;
      victim_q <= '0;
    end else begin
      fresh_q <= fresh_d;
      victim_valid_q <= victim_valid_d;
      victim_q <= victim_d;
    end
  end

  // ===========================================================================
  // SLOT STATE UPDATE
  // ===========================================================================
  block_mask_t write_blocks;
  logic [MaxSlots-1:0] upgrade_sel;
  logic [MaxSlots-1:0] requeue_sel;
  logic [MaxSlots-1:0] enqueue_sel;
  logic [MaxSlots-1:0] keep_sel;

  assign write_blocks = all_blocks(msaa);
  assign upgrade_sel = sten_upgrade ? hit_sel : '0;
  assign requeue_sel = pop_requeue ? head_sel : '0;
  assign enqueue_sel = (lru_push && !pop_requeue) ? release_sel : '0;
  assign keep_sel = drop_o ? '0 : '1;

  // Counts and dirty planes
  always_comb begin
    for (int unsigned s = 0; s < MaxSlots; s++) begin
      ref_d[s] = ref_q[s] + RefWidth'(hit_sel[s]) - RefWidth'(release_sel[s]);
      if (alloc_sel[s]) ref_d[s] = RefWidth'(1);

      pend_d[s] = pend_q[s] + PendWidth'(upgrade_sel[s]) - PendWidth'(done_a_sel[s]) -
          PendWidth'(done_b_sel[s]);
      if (alloc_sel[s]) pend_d[s] = pend_d[s] + alloc_parts;

      dirty_d[s] = dirty_q[s];
      if (wr_sel[s]) dirty_d[s] = write_blocks;
      if (ferr_sel[s]) dirty_d[s] = dirty_d[s] | ferr_blocks_i;
      if (alloc_sel[s] || (walk_sel[s] && m_wb_depth)) dirty_d[s] = '0;
    end
  end

  // One-bit marks
  always_comb begin
    sdirty_d = sdirty_q | (wr_stencil_i ? wr_sel : '0) | (ferr_sten_i ? ferr_sel : '0);
    sdirty_d = sdirty_d & ~alloc_sel & ~(m_wb_sten ? walk_sel : '0);
    valid_d = (valid_q | alloc_sel) & keep_sel;
    sval_d = (((sval_q | upgrade_sel) & ~alloc_sel) | (r_req_q.use_stencil ? alloc_sel : '0)) &
        keep_sel;
    gpend_d = (gpend_q & ~gat_done_sel & ~alloc_sel) | (alloc_victim ? alloc_sel : '0);
    touched_d = ((touched_q | (hit_sel & ref_zero & queued_q)) & ~alloc_sel & ~requeue_sel) &
        keep_sel;
    queued_d = (((queued_q & ~head_sel) | requeue_sel) | enqueue_sel) & keep_sel;
  end

  always_comb begin
    for (int unsigned s = 0; s < MaxSlots; s++) begin
      readable_d[s] = (pend_d[s] == '0) && !gpend_d[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ref_q <= '0;
      dirty_q <= '0;
      sdirty_q <= '0;
      sval_q <= '0;
      pend_q <= '0;
      gpend_q <= '0;
      queued_q <= '0;
      touched_q <= '0;
      readable_q <= '1;
    end else begin
      valid_q <= valid_d;
      ref_q <= ref_d;
      dirty_q <= dirty_d;
      sdirty_q <= sdirty_d;
      sval_q <= sval_d;
      pend_q <= pend_d;
      gpend_q <= gpend_d;
      queued_q <= queued_d;
      touched_q <= touched_d;
      readable_q <= readable_d;
    end
  end

  // Tags are qualified by the valid bits
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < MaxSlots; s++) begin
      if (alloc_sel[s]) tag_q[s] <= r_req_q.tc.tile_index;
    end
  end

  assign idle_o = !r_valid_q && !o_valid_q && (m_state_q == M_IDLE);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(rsvd_hs, rsvd_valid_o, rsvd_ready_i, rsvd_o)
  `CZ_ASSERT_KNOWN(rsvd_valid_known, rsvd_valid_o)
  `CZ_ASSERT_KNOWN(rsv_ready_known, rsv_ready_o)
  `CZ_ASSERT(release_pinned, release_valid_i |-> ref_q[release_slot_i] != '0)
  `CZ_ASSERT(release_valid_slot, release_valid_i |-> valid_q[release_slot_i])
  `CZ_ASSERT(write_valid_slot, wr_valid_i |-> valid_q[wr_slot_i] && ref_q[wr_slot_i] != '0)
  `CZ_ASSERT(hit_unique, $onehot0(r_match_q))
  `CZ_ASSERT(victim_unpinned, victim_valid_q |-> ref_q[victim_q] == '0)
  `CZ_ASSERT(victim_settled, victim_valid_q |-> pend_q[victim_q] == '0 && !gpend_q[victim_q])
  `CZ_ASSERT(pend_no_underflow_a, done_a_valid_i |-> pend_q[done_a_slot_i] != '0)
  `CZ_ASSERT(pend_no_underflow_b, done_b_valid_i |-> pend_q[done_b_slot_i] != '0)
  `CZ_ASSERT(maint_unpinned, maint_valid_i && maint_ready_o |-> ref_q == '0)
  `CZ_ASSERT(fill_push_ready, fill_valid_o |-> fill_ready_i)
  `CZ_ASSERT(lru_room, lru_push |-> lru_push_ready)
  `CZ_ASSERT(lru_bounded, lru_count <= (SlotWidth + 2)'(slot_count))
  `CZ_ASSERT(evict_push_single, !(v_push && m_push))
  `CZ_COVER(rsv_wait_evicting, r_valid_q && r_phase_q && r_wait_q)
  `CZ_COVER(rsv_hit, do_hit)
  `CZ_COVER(rsv_dirty_victim, do_alloc && alloc_dirty)
  `CZ_COVER(rsv_second_chance, pop_requeue)
  `CZ_COVER(rsv_stencil_upgrade, do_hit && sten_upgrade)

endmodule
