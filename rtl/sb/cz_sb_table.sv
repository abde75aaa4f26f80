// Scoreboard entry state, free list, ready queue and release pick.
module cz_sb_table
  import cz_pkg::*;
  import cz_sb_pkg::*;
#(
    parameter  int unsigned NumEntries = cz_pkg::NumSbEntries,
    parameter  int unsigned NumVisits  = cz_sb_pkg::NumVisitRecords,
    parameter  int unsigned PassLimit  = cz_sb_pkg::ChainPassLimit,
    localparam int unsigned TagWidth   = $clog2(NumEntries),
    localparam int unsigned VisitWidth = $clog2(NumVisits)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry views for the lookup
    output logic      [NumEntries-1:0] ent_valid_o,
    output key_t      [NumEntries-1:0] ent_key_o,
    output quad_idx_t [NumEntries-1:0] ent_quad_o,
    output logic      [NumEntries-1:0] ent_tail_o,
    output logic      [NumEntries-1:0] ent_returned_o,
    output logic      [NumEntries-1:0] ent_waiting_o,

    // Tag allocation in stage S
    output logic                alloc_ready_o,
    input  logic                alloc_i,
    output logic [TagWidth-1:0] alloc_tag_o,

    // Entry write in stage W
    input logic                       wr_valid_i,
    input logic      [  TagWidth-1:0] wr_tag_i,
    input key_t                       wr_key_i,
    input quad_idx_t                  wr_quad_i,
    input logic      [VisitWidth-1:0] wr_visit_i,
    input logic                       wr_has_pred_i,
    input logic      [  TagWidth-1:0] wr_pred_i,

    // Shader return
    input logic                ret_valid_i,
    input logic [TagWidth-1:0] ret_tag_i,

    // Release in stage P
    input  logic                  rel_credit_i,
    output logic                  rel_fire_o,
    output logic [  TagWidth-1:0] rel_tag_o,
    output logic [VisitWidth-1:0] rel_visit_o
);
  `include "cz_assert.svh"

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [VisitWidth-1:0] visit_t;
  typedef logic [NumEntries-1:0] entry_vec_t;

  localparam int unsigned FreshWidth = TagWidth + 1;
  localparam int unsigned QueueCountWidth = $clog2(NumEntries + 1);
  localparam int unsigned PassWidth = $clog2(PassLimit + 1);

  // ===========================================================================
  // ENTRY STATE
  // ===========================================================================
  entry_vec_t valid_d, valid_q;
  entry_vec_t tail_d, tail_q;
  entry_vec_t returned_d, returned_q;
  entry_vec_t waiting_d, waiting_q;
  entry_vec_t has_succ_d, has_succ_q;
  key_t [NumEntries-1:0] key_q;
  quad_idx_t [NumEntries-1:0] quad_q;
  tag_t [NumEntries-1:0] succ_q;
  visit_t [NumEntries-1:0] visit_q;

  assign ent_valid_o = valid_q;
  assign ent_key_o = key_q;
  assign ent_quad_o = quad_q;
  assign ent_tail_o = tail_q;
  assign ent_returned_o = returned_q;
  assign ent_waiting_o = waiting_q;

  // ===========================================================================
  // FREE LIST
  // ===========================================================================
  // Tags not used since reset come from a counter, so only pointers are reset.
  logic [FreshWidth-1:0] fresh_q;
  logic fresh_left;
  logic freed_valid;
  tag_t freed_head;
  logic freed_push_ready;
  logic [QueueCountWidth-1:0] freed_count;

  assign fresh_left  = !fresh_q[TagWidth];
  assign alloc_tag_o = fresh_left ? fresh_q[TagWidth-1:0] : freed_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= '0;
    else if (alloc_i && fresh_left) fresh_q <= fresh_q + 1'b1;
  end

  cz_sb_queue #(
      .Depth(NumEntries),
      .Width(TagWidth)
  ) u_freed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rel_fire_o),
      .push_ready_o(freed_push_ready),
      .push_data_i (rel_tag_o),
      .pop_valid_o (freed_valid),
      .pop_ready_i (alloc_i && !fresh_left),
      .pop_data_o  (freed_head),
      .count_o     (freed_count)
  );

  // ===========================================================================
  // RELEASE PICK
  // ===========================================================================
  // Both candidates come from registers that carry the visit with the tag, so
  // the pick feeds the table and the visit records without a RAM-sized mux.
  typedef struct packed {
    tag_t   tag;
    visit_t visit;
  } ready_t;

  logic chain_valid_d, chain_valid_q;
  ready_t chain_d, chain_q;
  logic head_valid_q;
  ready_t head_q;
  logic head_pop;
  logic queue_valid;
  logic queue_pop;
  logic ready_push;
  logic ready_push_ready;
  ready_t queue_head;
  logic [QueueCountWidth-1:0] ready_count;
  logic cand_valid;
  ready_t cand;
  logic rel_has_succ;
  tag_t rel_succ;

  assign cand_valid = chain_valid_q || head_valid_q;
  assign cand = chain_valid_q ? chain_q : head_q;
  assign rel_fire_o = cand_valid && rel_credit_i;
  assign rel_tag_o = cand.tag;
  assign rel_visit_o = cand.visit;
  assign rel_has_succ = has_succ_q[cand.tag];
  assign rel_succ = succ_q[cand.tag];

  // A returned successor goes next through the chain register. One returning
  // in this very cycle is taken here too, which keeps the release pick out of
  // the ready-queue push.
  always_comb begin
    chain_valid_d = chain_valid_q;
    chain_d = chain_q;
    if (rel_fire_o) begin
      chain_valid_d = rel_has_succ && (returned_q[rel_succ] || (ret_valid_i && (ret_tag_i == rel_succ)));
      chain_d = '{tag: rel_succ, visit: visit_q[rel_succ]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= 1'b0;
      chain_q <= '0;
    end else begin
      chain_valid_q <= chain_valid_d;
      chain_q <= chain_d;
    end
  end

  // READY QUEUE
  ready_t ret_entry;

  assign ret_entry  = '{tag: ret_tag_i, visit: visit_q[ret_tag_i]};
  assign ready_push = ret_valid_i && !waiting_q[ret_tag_i];
  assign head_pop   = rel_fire_o && !chain_valid_q;
  assign queue_pop  = queue_valid && (!head_valid_q || head_pop);

  cz_sb_queue #(
      .Depth(NumEntries),
      .Width($bits(ready_t))
  ) u_ready (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ready_push),
      .push_ready_o(ready_push_ready),
      .push_data_i (ret_entry),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (ready_count)
  );

  // The queue head is registered before the pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
    end else if (queue_pop) begin
      head_valid_q <= 1'b1;
      head_q <= queue_head;
    end else if (head_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // ALLOCATION HOLD
  // ===========================================================================
  // A chain whose successors keep returning would pass the ready-queue head
  // forever. After PassLimit passes in a row the allocation holds, so the chain
  // can only drain the entries already linked, and then the head is released.
  logic [PassWidth-1:0] pass_q;
  logic alloc_hold;

  assign alloc_hold = (pass_q == PassWidth'(PassLimit));
  assign alloc_ready_o = (fresh_left || freed_valid) && !alloc_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pass_q <= '0;
    else if (!head_valid_q || head_pop) pass_q <= '0;
    else if (rel_fire_o && !alloc_hold) pass_q <= pass_q + 1'b1;
  end

  // ===========================================================================
  // ENTRY UPDATE
  // ===========================================================================
  logic pred_live;

  // A predecessor released in this cycle leaves the new entry unlinked.
  assign pred_live = wr_has_pred_i && valid_q[wr_pred_i] && !(rel_fire_o && (rel_tag_o == wr_pred_i));

  always_comb begin
    valid_d = valid_q;
    tail_d = tail_q;
    returned_d = returned_q;
    waiting_d = waiting_q;
    has_succ_d = has_succ_q;

    // release
    if (rel_fire_o) begin
      valid_d[rel_tag_o] = 1'b0;
      tail_d[rel_tag_o]  = 1'b0;
      if (rel_has_succ) waiting_d[rel_succ] = 1'b0;
    end

    // return
    if (ret_valid_i) returned_d[ret_tag_i] = 1'b1;

    // allocation
    if (wr_valid_i) begin
      valid_d[wr_tag_i] = 1'b1;
      tail_d[wr_tag_i] = 1'b1;
      returned_d[wr_tag_i] = 1'b0;
      waiting_d[wr_tag_i] = pred_live;
      has_succ_d[wr_tag_i] = 1'b0;
      if (wr_has_pred_i) tail_d[wr_pred_i] = 1'b0;
      if (pred_live) has_succ_d[wr_pred_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tail_q <= '0;
      returned_q <= '0;
      waiting_q <= '0;
      has_succ_q <= '0;
    end else begin
      valid_q <= valid_d;
      tail_q <= tail_d;
      returned_q <= returned_d;
      waiting_q <= waiting_d;
      has_succ_q <= has_succ_d;
    end
  end

  // Keys, links and visits are read only under valid or has_succ.
  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      key_q[wr_tag_i]   <= wr_key_i;
      quad_q[wr_tag_i]  <= wr_quad_i;
      visit_q[wr_tag_i] <= wr_visit_i;
      if (pred_live) succ_q[wr_pred_i] <= wr_tag_i;
    end
  end

  logic unused_counts;
  assign unused_counts = ^{freed_count, ready_count};

  // CHECKS
`ifndef SYNTHESIS
  // Releases of other entries while one entry waits in the head register. The
  // allocation holds after PassLimit of them, and then only the other valid
  // entries can pass.
  int unsigned head_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_passed_q <= 0;
    else if (!head_valid_q || head_pop) head_passed_q <= 0;
    else if (rel_fire_o) head_passed_q <= head_passed_q + 1;
  end

  `CZ_ASSERT(head_pass_bound, head_passed_q <= PassLimit + NumEntries - 1)
`endif
  `CZ_ASSERT(freed_no_overflow, rel_fire_o |-> freed_push_ready)
  `CZ_ASSERT(ready_no_overflow, ready_push |-> ready_push_ready)
  `CZ_ASSERT(alloc_has_tag, alloc_i |-> alloc_ready_o)
  `CZ_ASSERT(alloc_tag_free, alloc_i |-> !valid_q[alloc_tag_o])
  `CZ_ASSERT(write_tag_free, wr_valid_i |-> !valid_q[wr_tag_i])
  `CZ_ASSERT(pred_not_self, wr_valid_i && wr_has_pred_i |-> (wr_pred_i != wr_tag_i))
  `CZ_ASSERT(release_ready,
             rel_fire_o |-> valid_q[rel_tag_o] && returned_q[rel_tag_o] && !waiting_q[rel_tag_o])
  `CZ_ASSERT(return_outstanding, ret_valid_i |-> valid_q[ret_tag_i] && !returned_q[ret_tag_i])
  `CZ_ASSERT(succ_is_valid, rel_fire_o && rel_has_succ |-> valid_q[rel_succ] && waiting_q[rel_succ])
  `CZ_ASSERT(chain_is_ready, chain_valid_q |-> valid_q[chain_q.tag] && returned_q[chain_q.tag])
  `CZ_ASSERT(
      head_is_ready,
      head_valid_q |-> valid_q[head_q.tag] && returned_q[head_q.tag] && !waiting_q[head_q.tag])
  `CZ_ASSERT(candidate_visit, cand_valid |-> (cand.visit == visit_q[cand.tag]))
  `CZ_ASSERT(link_only_on_write, !wr_valid_i |=> $stable(succ_q))
  `CZ_COVER(release_chained, rel_fire_o && chain_valid_q)
  `CZ_COVER(return_meets_release,
            ret_valid_i && rel_fire_o && rel_has_succ && (rel_succ == ret_tag_i))
  `CZ_COVER(link_meets_release,
            wr_valid_i && wr_has_pred_i && rel_fire_o && (rel_tag_o == wr_pred_i))
  `CZ_COVER(tags_exhausted, !fresh_left && !freed_valid)
  `CZ_COVER(chain_holds_allocation, alloc_hold)

endmodule
