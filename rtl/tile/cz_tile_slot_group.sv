// Tile cache slot state of one group of slots, with its tag match and indexed reads.
module cz_tile_slot_group
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter  int unsigned GroupSlots = 32,
    parameter  int unsigned RefWidth   = 8,
    parameter  int unsigned PendWidth  = 3,
    localparam int unsigned IndexWidth = $clog2(GroupSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         compare_i,
    input  tile_index_t                  compare_tile_i,
    output logic                         hit_o,
    output logic        [IndexWidth-1:0] hit_index_o,
    output logic                         hit_sval_o,

    input logic pin_i,
    input logic upgrade_i,

    input logic                         alloc_i,
    input logic        [IndexWidth-1:0] alloc_index_i,
    input tile_index_t                  alloc_tile_i,
    input logic                         alloc_sten_i,
    input logic        [ PendWidth-1:0] alloc_parts_i,
    input logic                         alloc_gather_i,

    input logic                  release_i,
    input logic [IndexWidth-1:0] release_index_i,
    input logic                  enqueue_i,

    input logic                         write_i,
    input logic        [IndexWidth-1:0] write_index_i,
    input logic                         write_sten_i,
    input block_mask_t                  write_blocks_i,

    input logic                         ferr_i,
    input logic        [IndexWidth-1:0] ferr_index_i,
    input block_mask_t                  ferr_blocks_i,
    input logic                         ferr_sten_i,

    input logic                  done_a_i,
    input logic [IndexWidth-1:0] done_a_index_i,
    input logic                  done_b_i,
    input logic [IndexWidth-1:0] done_b_index_i,
    input logic                  gat_done_i,
    input logic [IndexWidth-1:0] gat_done_index_i,

    input  logic                  pop_i,
    input  logic                  requeue_i,
    input  logic [IndexWidth-1:0] head_index_i,
    output logic                  head_zero_o,
    output logic                  head_one_o,
    output logic                  head_touched_o,
    output logic                  head_match_o,

    input  logic                         walk_clear_i,
    input  logic                         walk_depth_i,
    input  logic                         walk_sten_i,
    input  logic        [IndexWidth-1:0] walk_index_i,
    output logic                         walk_valid_o,
    output tile_index_t                  walk_tag_o,
    output block_mask_t                  walk_dirty_o,
    output logic                         walk_sdirty_o,

    input  logic                         drop_i,
    input  logic                         victim_check_i,
    input  logic        [IndexWidth-1:0] victim_index_i,
    output logic                         victim_valid_o,
    output tile_index_t                  victim_tag_o,
    output block_mask_t                  victim_dirty_o,
    output logic                         victim_sdirty_o,
    output logic                         release_one_o,
    output logic                         release_queued_o,

    input  logic [IndexWidth-1:0] rd_index_i,
    output logic                  readable_o,
    output logic [GroupSlots-1:0] gather_pending_o,
    output logic                  pinned_o
);
  `include "cz_assert.svh"

  // ===========================================================================
  // SLOT STATE
  // ===========================================================================
  logic [GroupSlots-1:0] valid_d, valid_q;
  tile_index_t [GroupSlots-1:0] tag_q;
  logic [GroupSlots-1:0][RefWidth-1:0] ref_d, ref_q;
  block_mask_t [GroupSlots-1:0] dirty_d, dirty_q;
  logic [GroupSlots-1:0] sdirty_d, sdirty_q;
  logic [GroupSlots-1:0] sval_d, sval_q;  // stencil line present
  logic [GroupSlots-1:0][PendWidth-1:0] pend_d, pend_q;  // fill parts outstanding
  logic [GroupSlots-1:0] gpend_d, gpend_q;  // victim gather outstanding
  logic [GroupSlots-1:0] queued_d, queued_q;
  logic [GroupSlots-1:0] touched_d, touched_q;
  logic [GroupSlots-1:0] readable_d, readable_q;
  logic [GroupSlots-1:0] ref_zero;
  logic [GroupSlots-1:0] ref_one;

  // ===========================================================================
  // TAG MATCH
  // ===========================================================================
  logic [GroupSlots-1:0] match_d, match_q;
  logic hit_d, hit_q;
  logic [IndexWidth-1:0] hit_index_d, hit_index_q;

  always_comb begin
    match_d = match_q;
    hit_d = hit_q;
    hit_index_d = hit_index_q;
    if (compare_i) begin
      hit_index_d = '0;
      for (int unsigned s = 0; s < GroupSlots; s++) begin
        match_d[s] = valid_q[s] && (tag_q[s] == compare_tile_i);
        if (match_d[s]) hit_index_d = hit_index_d | IndexWidth'(s);
      end
      hit_d = |match_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      hit_q <= 1'b0;
      hit_index_q <= '0;
    end else begin
      match_q <= match_d;
      hit_q <= hit_d;
      hit_index_q <= hit_index_d;
    end
  end

  assign hit_o = hit_q;
  assign hit_index_o = hit_index_q;
  assign hit_sval_o = |(match_q & sval_q);

  // ===========================================================================
  // PORT DECODE
  // ===========================================================================
  function automatic logic [GroupSlots-1:0] onehot(logic enable, logic [IndexWidth-1:0] index);
    return enable ? (GroupSlots'(1) << index) : '0;
  endfunction

  logic [GroupSlots-1:0] hit_sel;
  logic [GroupSlots-1:0] alloc_sel;
  logic [GroupSlots-1:0] release_sel;
  logic [GroupSlots-1:0] wr_sel;
  logic [GroupSlots-1:0] ferr_sel;
  logic [GroupSlots-1:0] done_a_sel;
  logic [GroupSlots-1:0] done_b_sel;
  logic [GroupSlots-1:0] gat_done_sel;
  logic [GroupSlots-1:0] head_sel;
  logic [GroupSlots-1:0] walk_sel;
  logic [GroupSlots-1:0] upgrade_sel;
  logic [GroupSlots-1:0] requeue_sel;
  logic [GroupSlots-1:0] enqueue_sel;
  logic [GroupSlots-1:0] keep_sel;

  always_comb begin
    hit_sel = pin_i ? match_q : '0;
    alloc_sel = onehot(alloc_i, alloc_index_i);
    release_sel = onehot(release_i, release_index_i);
    wr_sel = onehot(write_i, write_index_i);
    ferr_sel = onehot(ferr_i, ferr_index_i);
    done_a_sel = onehot(done_a_i, done_a_index_i);
    done_b_sel = onehot(done_b_i, done_b_index_i);
    gat_done_sel = onehot(gat_done_i, gat_done_index_i);
    head_sel = onehot(pop_i, head_index_i);
    walk_sel = onehot(walk_clear_i, walk_index_i);
    upgrade_sel = upgrade_i ? hit_sel : '0;
    requeue_sel = requeue_i ? head_sel : '0;
    enqueue_sel = enqueue_i ? release_sel : '0;
    keep_sel = drop_i ? '0 : '1;
  end

  // ===========================================================================
  // SLOT STATE UPDATE
  // ===========================================================================
  always_comb begin
    for (int unsigned s = 0; s < GroupSlots; s++) begin
      ref_zero[s] = (ref_q[s] == '0);
      ref_one[s]  = (ref_q[s] == RefWidth'(1));
    end
  end

  // Counts and dirty planes
  always_comb begin
    for (int unsigned s = 0; s < GroupSlots; s++) begin
      ref_d[s] = ref_q[s] + RefWidth'(hit_sel[s]) - RefWidth'(release_sel[s]);
      if (alloc_sel[s]) ref_d[s] = RefWidth'(1);

      pend_d[s] = pend_q[s] + PendWidth'(upgrade_sel[s]) - PendWidth'(done_a_sel[s]) -
          PendWidth'(done_b_sel[s]);
      if (alloc_sel[s]) pend_d[s] = pend_d[s] + alloc_parts_i;

      dirty_d[s] = dirty_q[s];
      if (wr_sel[s]) dirty_d[s] = write_blocks_i;
      if (ferr_sel[s]) dirty_d[s] = dirty_d[s] | ferr_blocks_i;
      if (alloc_sel[s] || (walk_sel[s] && walk_depth_i)) dirty_d[s] = '0;
    end
  end

  // One-bit marks
  always_comb begin
    sdirty_d = sdirty_q | (write_sten_i ? wr_sel : '0) | (ferr_sten_i ? ferr_sel : '0);
    sdirty_d = sdirty_d & ~alloc_sel & ~(walk_sten_i ? walk_sel : '0);
    valid_d = (valid_q | alloc_sel) & keep_sel;
    sval_d = (((sval_q | upgrade_sel) & ~alloc_sel) | (alloc_sten_i ? alloc_sel : '0)) & keep_sel;
    gpend_d = (gpend_q & ~gat_done_sel & ~alloc_sel) | (alloc_gather_i ? alloc_sel : '0);
    touched_d = ((touched_q | (hit_sel & ref_zero & queued_q)) & ~alloc_sel & ~requeue_sel) &
        keep_sel;
    queued_d = (((queued_q & ~head_sel) | requeue_sel) | enqueue_sel) & keep_sel;
  end

  always_comb begin
    for (int unsigned s = 0; s < GroupSlots; s++) begin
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
    for (int unsigned s = 0; s < GroupSlots; s++) begin
      if (alloc_sel[s]) tag_q[s] <= alloc_tile_i;
    end
  end

  // ===========================================================================
  // INDEXED READS
  // ===========================================================================
  assign head_zero_o = ref_zero[head_index_i];
  assign head_one_o = ref_one[head_index_i];
  assign head_touched_o = touched_q[head_index_i];
  assign head_match_o = match_q[head_index_i];

  assign walk_valid_o = valid_q[walk_index_i];
  assign walk_tag_o = tag_q[walk_index_i];
  assign walk_dirty_o = dirty_q[walk_index_i];
  assign walk_sdirty_o = sdirty_q[walk_index_i];

  assign victim_valid_o = valid_q[victim_index_i];
  assign victim_tag_o = tag_q[victim_index_i];
  assign victim_dirty_o = dirty_q[victim_index_i];
  assign victim_sdirty_o = sdirty_q[victim_index_i];

  assign release_one_o = ref_one[release_index_i];
  assign release_queued_o = queued_q[release_index_i];

  assign readable_o = readable_q[rd_index_i];
  assign gather_pending_o = gpend_q;
  assign pinned_o = !(&ref_zero);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(group_hit_unique, $onehot0(match_q))
  `CZ_ASSERT(group_release_pinned, release_i |-> !ref_zero[release_index_i])
  `CZ_ASSERT(group_release_valid, release_i |-> valid_q[release_index_i])
  `CZ_ASSERT(group_write_valid, write_i |-> valid_q[write_index_i] && !ref_zero[write_index_i])
  `CZ_ASSERT(group_pend_no_underflow_a, done_a_i |-> pend_q[done_a_index_i] != '0)
  `CZ_ASSERT(group_pend_no_underflow_b, done_b_i |-> pend_q[done_b_index_i] != '0)
  `CZ_ASSERT(group_victim_unpinned, victim_check_i |-> ref_zero[victim_index_i])
  `CZ_ASSERT(group_victim_settled,
             victim_check_i |-> pend_q[victim_index_i] == '0 && !gpend_q[victim_index_i])

endmodule
