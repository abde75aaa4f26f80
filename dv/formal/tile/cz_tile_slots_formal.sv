// Slot table ownership at reduced size: one tile per slot, tags replaced only by eviction, no pinned victim, pins and fill parts counted once.
module cz_tile_slots_formal
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned GroupSlots = 2,
    parameter int unsigned NumGroups  = 2,
    parameter int unsigned HeldLimit  = 6   // reservations the datapath holds at most
) (
    input logic clk_i,

    input logic     rsv_valid_i,
    input rsv_req_t rsv_i,
    input logic     rsvd_ready_i,
    input surface_t surface_i,

    input slot_t rd_slot_i,

    input logic  wr_valid_i,
    input slot_t wr_slot_i,
    input logic  wr_stencil_i,

    input logic  release_valid_i,
    input slot_t release_slot_i,

    input logic      maint_valid_i,
    input tc_maint_t maint_i,

    input logic fill_ready_i,
    input logic fill_empty_i,

    input logic        done_a_valid_i,
    input slot_t       done_a_slot_i,
    input logic        done_b_valid_i,
    input slot_t       done_b_slot_i,
    input logic        ferr_valid_i,
    input slot_t       ferr_slot_i,
    input block_mask_t ferr_blocks_i,
    input logic        ferr_sten_i,

    input logic  gat_done_valid_i,
    input slot_t gat_done_slot_i,

    input logic          evict_ready_i,
    input logic          evict_empty_i,
    input logic          lk_wait_i,
    input block_mask_t   lk_ovr_blocks_i,
    input block_states_t lk_ovr_states_i,
    input logic          lk_ovr_sten_i
);

  localparam int unsigned Slots = GroupSlots * NumGroups;
  localparam int unsigned CountWidth = 8;

  typedef logic [CountWidth-1:0] count_t;

  logic rst_ni;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ===========================================================================
  // SLOT TABLE
  // ===========================================================================
  logic rsv_ready;
  logic rsvd_valid;
  rsv_done_t rsvd;
  logic rd_slot_ready;
  logic maint_ready;
  logic maint_done;
  logic fill_valid;
  fill_job_t fill;
  logic [Slots-1:0] gather_pending;
  logic evict_valid;
  evict_job_t evict;
  tile_index_t lk_tile;
  logic drop;
  logic idle;

  cz_tile_slots #(
      .GroupSlots(GroupSlots),
      .NumGroups (NumGroups)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .surface_i       (surface_i),
      .rsv_valid_i     (rsv_valid_i),
      .rsv_ready_o     (rsv_ready),
      .rsv_i           (rsv_i),
      .rsvd_valid_o    (rsvd_valid),
      .rsvd_ready_i    (rsvd_ready_i),
      .rsvd_o          (rsvd),
      .rd_slot_i       (rd_slot_i),
      .rd_slot_ready_o (rd_slot_ready),
      .wr_valid_i      (wr_valid_i),
      .wr_slot_i       (wr_slot_i),
      .wr_stencil_i    (wr_stencil_i),
      .release_valid_i (release_valid_i),
      .release_slot_i  (release_slot_i),
      .maint_valid_i   (maint_valid_i),
      .maint_ready_o   (maint_ready),
      .maint_i         (maint_i),
      .maint_done_o    (maint_done),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready_i),
      .fill_o          (fill),
      .fill_empty_i    (fill_empty_i),
      .done_a_valid_i  (done_a_valid_i),
      .done_a_slot_i   (done_a_slot_i),
      .done_b_valid_i  (done_b_valid_i),
      .done_b_slot_i   (done_b_slot_i),
      .ferr_valid_i    (ferr_valid_i),
      .ferr_slot_i     (ferr_slot_i),
      .ferr_blocks_i   (ferr_blocks_i),
      .ferr_sten_i     (ferr_sten_i),
      .gather_pending_o(gather_pending),
      .gat_done_valid_i(gat_done_valid_i),
      .gat_done_slot_i (gat_done_slot_i),
      .evict_valid_o   (evict_valid),
      .evict_ready_i   (evict_ready_i),
      .evict_o         (evict),
      .evict_empty_i   (evict_empty_i),
      .lk_tile_o       (lk_tile),
      .lk_wait_i       (lk_wait_i),
      .lk_ovr_blocks_i (lk_ovr_blocks_i),
      .lk_ovr_states_i (lk_ovr_states_i),
      .lk_ovr_sten_i   (lk_ovr_sten_i),
      .drop_o          (drop),
      .idle_o          (idle)
  );

  // Slot state, read through the hierarchy
  logic [Slots-1:0] valid;
  tile_index_t [Slots-1:0] tag;
  logic [Slots-1:0][7:0] refs;
  logic [Slots-1:0][2:0] pend;
  logic [Slots-1:0] gpend;
  logic [Slots-1:0] queued;
  logic [Slots-1:0] sval;
  logic [Slots-1:0] match;
  logic [NumGroups-1:0] group_hit;
  logic [NumGroups-1:0][$clog2(GroupSlots)-1:0] group_index;

  for (genvar g = 0; g < NumGroups; g++) begin : g_view
    for (genvar i = 0; i < GroupSlots; i++) begin : g_slot
      assign valid[g*GroupSlots+i] = dut.g_group[g].u_group.valid_q[i];
      assign tag[g*GroupSlots+i] = dut.g_group[g].u_group.tag_q[i];
      assign refs[g*GroupSlots+i] = dut.g_group[g].u_group.ref_q[i];
      assign pend[g*GroupSlots+i] = dut.g_group[g].u_group.pend_q[i];
      assign gpend[g*GroupSlots+i] = dut.g_group[g].u_group.gpend_q[i];
      assign queued[g*GroupSlots+i] = dut.g_group[g].u_group.queued_q[i];
      assign sval[g*GroupSlots+i] = dut.g_group[g].u_group.sval_q[i];
      assign match[g*GroupSlots+i] = dut.g_group[g].u_group.match_q[i];
    end
    assign group_hit[g]   = dut.g_group[g].u_group.hit_q;
    assign group_index[g] = dut.g_group[g].u_group.hit_index_q;
  end

  // Slot numbers as the groups decode them
  localparam int unsigned NumberWidth = $clog2(Slots);

  function automatic logic [NumberWidth-1:0] number(slot_t slot);
    return slot[NumberWidth-1:0];
  endfunction

  // ===========================================================================
  // ENVIRONMENT
  // ===========================================================================
  // The datapath holds the reservations it was given and releases each once;
  // the fill engine reports each part it was given once.
  count_t [Slots-1:0] held_q;
  count_t [Slots-1:0] parts_q;
  count_t held_total;
  count_t parts_total;
  logic delivered;
  logic out_pins;
  count_t [Slots-1:0] fill_parts;

  assign out_pins  = rsvd_valid && (rsvd.req.answer != HIZ_REJECT) && !rsvd.req.tc.tile.end_of_draw;
  assign delivered = out_pins && rsvd_ready_i;

  always_comb begin
    held_total  = '0;
    parts_total = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      held_total = held_total + held_q[s];
      parts_total = parts_total + parts_q[s];
      fill_parts[s] = '0;
      if (fill_valid && fill.slot == slot_t'(s)) begin
        fill_parts[s] = count_t'(fill.read_blocks != '0) + count_t'(fill.sten_read) +
            count_t'((fill.clear_blocks != '0) || fill.sten_clear);
      end
    end
  end

  surface_t surface_q;

  always_ff @(posedge clk_i) surface_q <= surface_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q  <= '0;
      parts_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        held_q[s] <= held_q[s] + count_t'(delivered && rsvd.slot == slot_t'(s)) -
            count_t'(release_valid_i && release_slot_i == slot_t'(s));
        parts_q[s] <= parts_q[s] + fill_parts[s] -
            count_t'(done_a_valid_i && done_a_slot_i == slot_t'(s)) -
            count_t'(done_b_valid_i && done_b_slot_i == slot_t'(s));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // A tile's packets read its slot, and reads wait for the fills and the
      // gather, so a release comes only once both are done
      assume (!release_valid_i || (release_slot_i < Slots && held_q[release_slot_i] != '0 &&
                                   pend[release_slot_i] == '0 && !gpend[release_slot_i]));
      assume (!evict_empty_i || gather_pending == '0);
      assume (surface_i == surface_q);
      assume (!wr_valid_i || (wr_slot_i < Slots && held_q[wr_slot_i] != '0));
      assume (!(rsvd_valid && rsvd_ready_i) || held_total < HeldLimit);
      assume (!maint_valid_i || (held_total == '0 && !rsvd_valid && !rsv_valid_i));
      assume (!fill_empty_i || parts_total == '0);
      assume (!done_a_valid_i || (done_a_slot_i < Slots && parts_q[done_a_slot_i] != '0));
      assume (!done_b_valid_i || (done_b_slot_i < Slots && parts_q[done_b_slot_i] != '0));
      assume (!(done_a_valid_i && done_b_valid_i && done_a_slot_i == done_b_slot_i) ||
              parts_q[done_a_slot_i] > count_t'(1));
      assume (!ferr_valid_i || ferr_slot_i < Slots);
      assume (!gat_done_valid_i || (gat_done_slot_i < Slots && gather_pending[gat_done_slot_i]));
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  logic [Slots-1:0] valid_q;
  tile_index_t [Slots-1:0] tag_q;
  logic alloc_q;
  slot_t alloc_slot_q;
  logic evicted_q;
  evict_job_t evict_q;
  logic drop_q;
  logic live_q;

  always_ff @(posedge clk_i) begin
    live_q <= rst_ni;
    valid_q <= valid;
    tag_q <= tag;
    alloc_q <= dut.do_alloc;
    alloc_slot_q <= dut.alloc_slot;
    evicted_q <= evict_valid && evict_ready_i && evict.victim;
    evict_q <= evict;
    drop_q <= drop;
  end

  // Replacement queue entries, read through the hierarchy
  localparam int unsigned LruDepth = Slots;
  localparam int unsigned LruPtrWidth = $clog2(LruDepth);

  logic lru_head_valid;
  slot_t lru_head;
  logic [LruPtrWidth:0] lru_count;
  logic [LruPtrWidth-1:0] lru_rd_ptr;
  slot_t [LruDepth-1:0] lru_entry;

  assign lru_head_valid = dut.u_lru.head_valid_q;
  assign lru_head = dut.u_lru.pop_data_o;
  assign lru_count = dut.u_lru.ram_count_q;
  assign lru_rd_ptr = dut.u_lru.rd_ptr_q;
  for (genvar i = 0; i < LruDepth; i++) begin : g_lru
    assign lru_entry[i] = dut.u_lru.u_ram.g_flop.array_q[i];
  end

  logic [LruDepth-1:0] lru_live;

  always_comb begin
    for (int unsigned i = 0; i < LruDepth; i++)
    lru_live[i] = LruPtrWidth'(i - lru_rd_ptr) < lru_count;
  end

  logic stage_decides;
  assign stage_decides = dut.r_valid_q && dut.r_phase_q && !dut.r_pass;

  always_comb begin
    if (rst_ni) begin
      // -----------------------------------------------------------------------
      // Properties
      // -----------------------------------------------------------------------
      // One tile per slot
      for (int unsigned s = 0; s < Slots; s++) begin
        for (int unsigned t = s + 1; t < Slots; t++) begin
          assert (!(valid[s] && valid[t] && tag[s] == tag[t]));
        end
      end

      // A valid tag leaves only by a reallocation, which queues its
      // write-back with that tag, or by a drop of every line
      if (live_q) begin
        for (int unsigned s = 0; s < Slots; s++) begin
          if (valid_q[s] && (!valid[s] || tag[s] != tag_q[s])) begin
            assert (drop_q || (alloc_q && number(alloc_slot_q) == s && evicted_q &&
                               number(evict_q.slot) == s && evict_q.tile == tag_q[s]));
          end
        end
      end

      // An allocation takes a slot that nobody holds and no fill or gather uses
      if (dut.do_alloc) begin
        assert (refs[number(dut.alloc_slot)] == '0);
        assert (held_q[number(dut.alloc_slot)] == '0);
        assert (pend[number(dut.alloc_slot)] == '0);
        assert (!gpend[number(dut.alloc_slot)]);
      end

      // Pins are the reservations held plus the one in the output register,
      // and outstanding fill parts are those pushed and not yet reported, so
      // every pin and part is released exactly once
      for (int unsigned s = 0; s < Slots; s++) begin
        assert (refs[s] == held_q[s] + 8'(out_pins && number(rsvd.slot) == s));
        assert (count_t'(pend[s]) == parts_q[s]);
      end

      // -----------------------------------------------------------------------
      // Invariants that make the properties inductive
      // -----------------------------------------------------------------------
      assert (!out_pins || rsvd.slot < Slots);
      assert (held_total <= HeldLimit);
      assert (!lru_head_valid -> lru_count == '0);
      assert (LruPtrWidth'(lru_rd_ptr + lru_count) == dut.u_lru.wr_ptr_q && lru_count <= LruDepth);
      assert (!dut.r_valid_q || dut.m_state_q == 3'd0);
      assert (dut.m_state_q == 3'd0 || (!dut.o_valid_q && held_total == '0 && refs == '0));
      assert (dut.fresh_q <= Slots);
      for (int unsigned s = 0; s < Slots; s++) begin
        if (s >= dut.fresh_q) assert (!valid[s] && !queued[s]);
        if (!valid[s]) assert (refs[s] == '0 && !queued[s]);
        assert (held_q[s] <= HeldLimit && pend[s] <= (sval[s] ? 3'd3 : 3'd2));
        if (refs[s] == '0) assert (pend[s] == '0 && !gpend[s]);
        if (stage_decides) begin
          assert (match[s] == (valid[s] && tag[s] == dut.r_req_q.tc.tile_index));
        end
      end
      if (stage_decides) begin
        for (int unsigned g = 0; g < NumGroups; g++) begin
          assert (group_hit[g] == (match[g*GroupSlots+:GroupSlots] != '0));
          for (int unsigned i = 0; i < GroupSlots; i++) begin
            if (match[g*GroupSlots+i]) assert (group_index[g] == i);
          end
        end
      end
      if (dut.victim_valid_q) begin
        assert (dut.victim_q < dut.fresh_q && refs[number(dut.victim_q)] == '0 &&
                !queued[number(dut.victim_q)]);
      end
      // Every queued entry is a distinct marked slot
      if (lru_head_valid) assert (lru_head < dut.fresh_q && queued[number(lru_head)]);
      for (int unsigned i = 0; i < LruDepth; i++) begin
        if (lru_live[i]) begin
          assert (lru_entry[i] < dut.fresh_q && queued[number(lru_entry[i])]);
          assert (!lru_head_valid || lru_entry[i] != lru_head);
          for (int unsigned j = i + 1; j < LruDepth; j++) begin
            if (lru_live[j]) assert (lru_entry[i] != lru_entry[j]);
          end
        end
      end
    end
  end

endmodule
