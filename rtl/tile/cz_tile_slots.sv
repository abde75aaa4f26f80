// Tile cache slot table: reservation, pinning, replacement and maintenance walk.
module cz_tile_slots
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    // Fewer slots only for proofs at reduced size
    parameter  int unsigned GroupSlots = 32,
    parameter  int unsigned NumGroups  = MaxSlots / GroupSlots,
    localparam int unsigned Slots      = NumGroups * GroupSlots
) (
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

    output logic  [Slots-1:0] gather_pending_o,
    input  logic              gat_done_valid_i,
    input  slot_t             gat_done_slot_i,

    output logic          evict_valid_o,
    input  logic          evict_ready_i,
    output evict_job_t    evict_o,
    input  logic          evict_empty_i,
    output tile_index_t   lk_tile_o,
    output hist_stamp_t   lk_stamp_o,
    output logic          lk_check_o,
    input  logic          lk_wait_i,
    input  block_mask_t   lk_ovr_blocks_i,
    input  block_states_t lk_ovr_states_i,
    input  logic          lk_ovr_sten_i,
    output logic          drop_o,
    output logic          leave_o,
    output logic          fence_o,
    input  logic          quiet_i,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned RefWidth = 8;
  localparam int unsigned PendWidth = 3;
  localparam int unsigned CountWidth = SlotWidth + 1;
  localparam int unsigned IndexWidth = $clog2(GroupSlots);
  localparam int unsigned GroupWidth = $clog2(NumGroups);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [NumGroups-1:0] group_mask_t;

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
  assign slot_count = (num_slots(msaa) > CountWidth'(Slots)) ? CountWidth'(Slots) : num_slots(msaa);

  // Slot numbers split into a group and an index within it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_t group_of(slot_t slot);
    return slot[IndexWidth+:GroupWidth];
  endfunction

  function automatic index_t index_of(slot_t slot);
    return slot[IndexWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic group_mask_t group_sel(logic enable, slot_t slot);
    return enable ? (group_mask_t'(1) << group_of(slot)) : '0;
  endfunction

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
  group_mask_t g_readable;

  assign rd_slot_ready_o = live_q && g_readable[group_of(rd_slot_i)];

  // ===========================================================================
  // RESERVATION STAGE
  // ===========================================================================
  logic r_valid_d, r_valid_q;
  rsv_req_t r_req_q;
  logic r_phase_d, r_phase_q;
  logic r_compare;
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
  assign lk_stamp_o = r_req_q.stamp;
  assign lk_check_o = r_compare;
  assign leave_o = r_leave;

  // Hit decode
  // Each group registers its own hit and index with its match bits. At most
  // one group hits, so the slot number is an OR over the groups.
  logic hit;
  slot_t hit_slot;
  logic hit_sval;
  group_mask_t g_hit;
  index_t [NumGroups-1:0] g_hit_index;
  group_mask_t g_hit_sval;

  always_comb begin
    hit = |g_hit;
    hit_slot = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (g_hit[g]) hit_slot = hit_slot | {group_t'(g), g_hit_index[g]};
    end
    hit_sval = |g_hit_sval;
  end

  // Reads by slot number
  group_mask_t g_victim_valid;
  tile_index_t [NumGroups-1:0] g_victim_tag;
  block_mask_t [NumGroups-1:0] g_victim_dirty;
  group_mask_t g_victim_sdirty;
  group_mask_t g_walk_valid;
  tile_index_t [NumGroups-1:0] g_walk_tag;
  block_mask_t [NumGroups-1:0] g_walk_dirty;
  group_mask_t g_walk_sdirty;
  group_mask_t g_release_one;
  group_mask_t g_release_queued;
  group_mask_t g_head_zero;
  group_mask_t g_head_one;
  group_mask_t g_head_touched;
  group_mask_t g_head_match;
  group_mask_t g_pinned;
  logic victim_slot_valid;
  tile_index_t victim_tag;
  block_mask_t victim_dirty;
  logic victim_sdirty;

  // Allocation choice
  logic [CountWidth-1:0] fresh_d, fresh_q;
  logic victim_valid_d, victim_valid_q;
  slot_t victim_d, victim_q;
  logic  fresh_avail;
  slot_t alloc_slot;
  logic  alloc_avail;
  logic  alloc_victim;
  logic  alloc_dirty;

  assign fresh_avail = fresh_q < slot_count;
  assign alloc_slot = fresh_avail ? slot_t'(fresh_q) : victim_q;
  assign alloc_avail = fresh_avail || victim_valid_q;
  assign victim_slot_valid = g_victim_valid[group_of(victim_q)];
  assign victim_tag = g_victim_tag[group_of(victim_q)];
  assign victim_dirty = g_victim_dirty[group_of(victim_q)];
  assign victim_sdirty = g_victim_sdirty[group_of(victim_q)];
  assign alloc_victim = !fresh_avail && victim_slot_valid;
  assign alloc_dirty = alloc_victim && ((victim_dirty != '0) || victim_sdirty);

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
    r_compare = 1'b0;

    if (r_valid_q && !r_pass) begin
      if (!r_phase_q) begin
        // Tag compare in the groups, and the write-back history for this tile
        r_compare = 1'b1;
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
    end else begin
      r_valid_q <= r_valid_d;
      r_phase_q <= r_phase_d;
      r_wait_q <= r_wait_d;
      r_ovr_blocks_q <= r_ovr_blocks_d;
      r_ovr_states_q <= r_ovr_states_d;
      r_ovr_sten_q <= r_ovr_sten_d;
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
  logic m_slot_valid;

  assign m_slot = slot_t'(m_slot_q);
  // Maintenance waits until no lookup can be taken, because a walk pushes
  // records that no lookup limit has counted. It is requested only with no
  // lookup between the metadata cache and this stage.
  assign maint_ready_o = live_q && (m_state_q == M_IDLE) && !r_valid_q && quiet_i;
  assign fence_o = maint_valid_i || (m_state_q != M_IDLE);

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
    m_slot_valid = g_walk_valid[group_of(m_slot)];
    m_blocks = (m_slot_valid && m_wb_depth) ? g_walk_dirty[group_of(m_slot)] : '0;
    m_sten = m_slot_valid && m_wb_sten && g_walk_sdirty[group_of(m_slot)];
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
      evict_o.tile   = g_walk_tag[group_of(m_slot)];
      evict_o.blocks = m_blocks;
      evict_o.sten   = m_sten;
      evict_o.victim = 1'b0;
      evict_o.bounds = m_wb_depth;
    end else begin
      evict_o.slot   = victim_q;
      evict_o.tile   = victim_tag;
      evict_o.blocks = victim_dirty;
      evict_o.sten   = victim_sdirty;
      evict_o.victim = 1'b1;
      evict_o.bounds = 1'b1;
    end
  end

  // ===========================================================================
  // WALK
  // ===========================================================================
  logic walk_clear;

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

  assign rel_zero = release_valid_i && g_release_one[group_of(
      release_slot_i
  )] && !((do_hit && hit_slot == release_slot_i) || (do_alloc && alloc_slot == release_slot_i));

  // The head's count after this cycle's release and pin, without reading a
  // next state by index. An allocation never takes a queued slot.
  assign rel_at_head = release_valid_i && (release_slot_i == lru_head);
  assign hit_at_head = do_hit && g_head_match[group_of(lru_head)];
  assign head_free = !hit_at_head && (g_head_zero[group_of(
      lru_head
  )] || (g_head_one[group_of(
      lru_head
  )] && rel_at_head));

  always_comb begin
    lru_pop = 1'b0;
    pop_requeue = 1'b0;
    pop_take = 1'b0;
    lru_push = 1'b0;
    lru_push_slot = release_slot_i;
    if (rel_zero && !g_release_queued[group_of(release_slot_i)]) begin
      lru_push = 1'b1;
    end else if (!victim_valid_q && lru_pop_valid && !drop_o) begin
      lru_pop = 1'b1;
      if (head_free) begin
        if (g_head_touched[group_of(lru_head)]) begin
          pop_requeue = 1'b1;
          lru_push = 1'b1;
          lru_push_slot = lru_head;
        end else begin
          pop_take = 1'b1;
        end
      end
    end
  end

  cz_tile_lru #(
      .Depth(Slots)
  ) u_lru (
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
  // SLOT GROUPS
  // ===========================================================================
  group_mask_t alloc_group;
  group_mask_t release_group;
  group_mask_t wr_group;
  group_mask_t ferr_group;
  group_mask_t done_a_group;
  group_mask_t done_b_group;
  group_mask_t gat_done_group;
  group_mask_t head_group;
  group_mask_t walk_group;
  group_mask_t victim_group;

  always_comb begin
    alloc_group = group_sel(do_alloc, alloc_slot);
    release_group = group_sel(release_valid_i, release_slot_i);
    wr_group = group_sel(wr_valid_i, wr_slot_i);
    ferr_group = group_sel(ferr_valid_i, ferr_slot_i);
    done_a_group = group_sel(done_a_valid_i, done_a_slot_i);
    done_b_group = group_sel(done_b_valid_i, done_b_slot_i);
    gat_done_group = group_sel(gat_done_valid_i, gat_done_slot_i);
    head_group = group_sel(lru_pop, lru_head);
    walk_group = group_sel(walk_clear, m_slot);
    victim_group = group_sel(victim_valid_q, victim_q);
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    cz_tile_slot_group #(
        .GroupSlots(GroupSlots),
        .RefWidth  (RefWidth),
        .PendWidth (PendWidth)
    ) u_group (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .compare_i       (r_compare),
        .compare_tile_i  (r_req_q.tc.tile_index),
        .hit_o           (g_hit[g]),
        .hit_index_o     (g_hit_index[g]),
        .hit_sval_o      (g_hit_sval[g]),
        .pin_i           (do_hit),
        .upgrade_i       (sten_upgrade),
        .alloc_i         (alloc_group[g]),
        .alloc_index_i   (index_of(alloc_slot)),
        .alloc_tile_i    (r_req_q.tc.tile_index),
        .alloc_sten_i    (r_req_q.use_stencil),
        .alloc_parts_i   (alloc_parts),
        .alloc_gather_i  (alloc_victim),
        .release_i       (release_group[g]),
        .release_index_i (index_of(release_slot_i)),
        .enqueue_i       (lru_push && !pop_requeue),
        .write_i         (wr_group[g]),
        .write_index_i   (index_of(wr_slot_i)),
        .write_sten_i    (wr_stencil_i),
        .write_blocks_i  (all_blocks(msaa)),
        .ferr_i          (ferr_group[g]),
        .ferr_index_i    (index_of(ferr_slot_i)),
        .ferr_blocks_i   (ferr_blocks_i),
        .ferr_sten_i     (ferr_sten_i),
        .done_a_i        (done_a_group[g]),
        .done_a_index_i  (index_of(done_a_slot_i)),
        .done_b_i        (done_b_group[g]),
        .done_b_index_i  (index_of(done_b_slot_i)),
        .gat_done_i      (gat_done_group[g]),
        .gat_done_index_i(index_of(gat_done_slot_i)),
        .pop_i           (head_group[g]),
        .requeue_i       (pop_requeue),
        .head_index_i    (index_of(lru_head)),
        .head_zero_o     (g_head_zero[g]),
        .head_one_o      (g_head_one[g]),
        .head_touched_o  (g_head_touched[g]),
        .head_match_o    (g_head_match[g]),
        .walk_clear_i    (walk_group[g]),
        .walk_depth_i    (m_wb_depth),
        .walk_sten_i     (m_wb_sten),
        .walk_index_i    (index_of(m_slot)),
        .walk_valid_o    (g_walk_valid[g]),
        .walk_tag_o      (g_walk_tag[g]),
        .walk_dirty_o    (g_walk_dirty[g]),
        .walk_sdirty_o   (g_walk_sdirty[g]),
        .drop_i          (drop_o),
        .victim_check_i  (victim_group[g]),
        .victim_index_i  (index_of(victim_q)),
        .victim_valid_o  (g_victim_valid[g]),
        .victim_tag_o    (g_victim_tag[g]),
        .victim_dirty_o  (g_victim_dirty[g]),
        .victim_sdirty_o (g_victim_sdirty[g]),
        .release_one_o   (g_release_one[g]),
        .release_queued_o(g_release_queued[g]),
        .rd_index_i      (index_of(rd_slot_i)),
        .readable_o      (g_readable[g]),
        .gather_pending_o(gather_pending_o[g*GroupSlots+:GroupSlots]),
        .pinned_o        (g_pinned[g])
    );
  end

  assign idle_o = !r_valid_q && !o_valid_q && (m_state_q == M_IDLE);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(rsvd_hs, rsvd_valid_o, rsvd_ready_i, rsvd_o)
  `CZ_ASSERT_KNOWN(rsvd_valid_known, rsvd_valid_o)
  `CZ_ASSERT_KNOWN(rsv_ready_known, rsv_ready_o)
  `CZ_ASSERT(hit_unique, $onehot0(g_hit))
  `CZ_ASSERT(maint_unpinned, maint_valid_i && maint_ready_o |-> g_pinned == '0)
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
