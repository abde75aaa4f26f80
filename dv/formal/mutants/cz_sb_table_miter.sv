// Scoreboard table beside a copy with a changed reset value, for an induction proof of equivalence.
module cz_sb_table_miter
  import cz_pkg::*;
  import cz_sb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      alloc_i,
    input logic      wr_valid_i,
    input tag_t      wr_tag_i,
    input key_t      wr_key_i,
    input quad_idx_t wr_quad_i,
    input visit_t    wr_visit_i,
    input logic      wr_has_pred_i,
    input tag_t      wr_pred_i,
    input logic      ret_valid_i,
    input tag_t      ret_tag_i,
    input logic      rel_credit_i
);

  typedef struct packed {
    entry_vec_t                 valid;
    key_t [NumEntries-1:0]      key;
    quad_idx_t [NumEntries-1:0] quad;
    entry_vec_t                 tail;
    entry_vec_t                 waiting;
    logic                       alloc_ready;
    tag_t                       alloc_tag;
    logic                       rel_fire;
    tag_t                       rel_tag;
    visit_t                     rel_visit;
  } view_t;

  view_t gold_view, gate_view;
  entry_vec_t gold_returned, gate_returned;

  // Inputs, including reset, are free in every cycle and shared by both copies
  cz_sb_table u_gold (
      .clk_i,
      .rst_ni,
      .ent_valid_o   (gold_view.valid),
      .ent_key_o     (gold_view.key),
      .ent_quad_o    (gold_view.quad),
      .ent_tail_o    (gold_view.tail),
      .ent_returned_o(gold_returned),
      .ent_waiting_o (gold_view.waiting),
      .alloc_ready_o (gold_view.alloc_ready),
      .alloc_i,
      .alloc_tag_o   (gold_view.alloc_tag),
      .wr_valid_i,
      .wr_tag_i,
      .wr_key_i,
      .wr_quad_i,
      .wr_visit_i,
      .wr_has_pred_i,
      .wr_pred_i,
      .ret_valid_i,
      .ret_tag_i,
      .rel_credit_i,
      .rel_fire_o    (gold_view.rel_fire),
      .rel_tag_o     (gold_view.rel_tag),
      .rel_visit_o   (gold_view.rel_visit)
  );

  cz_sb_table_gate u_gate (
      .clk_i,
      .rst_ni,
      .ent_valid_o   (gate_view.valid),
      .ent_key_o     (gate_view.key),
      .ent_quad_o    (gate_view.quad),
      .ent_tail_o    (gate_view.tail),
      .ent_returned_o(gate_returned),
      .ent_waiting_o (gate_view.waiting),
      .alloc_ready_o (gate_view.alloc_ready),
      .alloc_i,
      .alloc_tag_o   (gate_view.alloc_tag),
      .wr_valid_i,
      .wr_tag_i,
      .wr_key_i,
      .wr_quad_i,
      .wr_visit_i,
      .wr_has_pred_i,
      .wr_pred_i,
      .ret_valid_i,
      .ret_tag_i,
      .rel_credit_i,
      .rel_fire_o    (gate_view.rel_fire),
      .rel_tag_o     (gate_view.rel_tag),
      .rel_visit_o   (gate_view.rel_visit)
  );

  // WRITE PAYLOAD
  // The lookup loads the write payload only with a write, so between writes the
  // table sees the payload of the last one. Before the first write after reset
  // no entry is valid and the payload is free.
  logic written_q;
  tag_t last_tag_q;
  logic last_has_pred_q;
  tag_t last_pred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= 1'b0;
    else if (wr_valid_i) written_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      last_tag_q <= wr_tag_i;
      last_has_pred_q <= wr_has_pred_i;
      last_pred_q <= wr_pred_i;
    end
  end

  always_comb begin
    if (written_q && !wr_valid_i) begin
      assume (wr_tag_i == last_tag_q);
      assume (wr_has_pred_i == last_has_pred_q);
      assume (wr_pred_i == last_pred_q);
    end
  end

  // STATE OUTSIDE THE RETURNED FLAGS
  logic same_state;

  assign same_state =
      (u_gold.valid_q == u_gate.valid_q) && (u_gold.tail_q == u_gate.tail_q) &&
      (u_gold.waiting_q == u_gate.waiting_q) && (u_gold.has_succ_q == u_gate.has_succ_q) &&
      (u_gold.key_q == u_gate.key_q) && (u_gold.quad_q == u_gate.quad_q) &&
      (u_gold.succ_q == u_gate.succ_q) && (u_gold.visit_q == u_gate.visit_q) &&
      (u_gold.fresh_q == u_gate.fresh_q) && (u_gold.chain_valid_q == u_gate.chain_valid_q) &&
      (u_gold.chain_q == u_gate.chain_q) && (u_gold.head_valid_q == u_gate.head_valid_q) &&
      (u_gold.head_q == u_gate.head_q) &&
      (u_gold.u_freed.mem_q == u_gate.u_freed.mem_q) &&
      (u_gold.u_freed.rd_ptr_q == u_gate.u_freed.rd_ptr_q) &&
      (u_gold.u_freed.wr_ptr_q == u_gate.u_freed.wr_ptr_q) &&
      (u_gold.u_freed.count_q == u_gate.u_freed.count_q) &&
      (u_gold.u_ready.mem_q == u_gate.u_ready.mem_q) &&
      (u_gold.u_ready.rd_ptr_q == u_gate.u_ready.rd_ptr_q) &&
      (u_gold.u_ready.wr_ptr_q == u_gate.u_ready.wr_ptr_q) &&
      (u_gold.u_ready.count_q == u_gate.u_ready.count_q);

  // LINKED SUCCESSORS
  // The flags of the two copies may differ only on tags that no entry links to,
  // because a link is made in the clock that writes its successor and clears the flag.
  logic same_linked;

  always_comb begin
    same_linked = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (u_gold.has_succ_q[e] &&
          (u_gold.returned_q[u_gold.succ_q[e]] != u_gate.returned_q[u_gold.succ_q[e]]))
        same_linked = 1'b0;
    end
  end

  // Flops without reset power up alike in both copies
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (u_gold.key_q == u_gate.key_q);
      assume (u_gold.quad_q == u_gate.quad_q);
      assume (u_gold.succ_q == u_gate.succ_q);
      assume (u_gold.visit_q == u_gate.visit_q);
      assume (u_gold.u_freed.mem_q == u_gate.u_freed.mem_q);
      assume (u_gold.u_ready.mem_q == u_gate.u_ready.mem_q);
    end
  end

  // CHECKS
  always_comb begin
    assert (gold_view == gate_view);
    assert (same_state);
    assert (same_linked);
    assert (written_q || (u_gold.valid_q == '0));
    assert (!written_q || (u_gold.returned_q[last_tag_q] == u_gate.returned_q[last_tag_q]));
  end

endmodule
