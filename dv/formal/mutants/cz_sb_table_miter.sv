// Scoreboard table beside a copy with a changed reset value, for an equivalence proof at a small size.
module cz_sb_table_miter
  import cz_pkg::*;
  import cz_sb_pkg::*;
#(
    parameter  int unsigned NumEntries = 4,
    parameter  int unsigned NumVisits  = 2,
    localparam int unsigned TagWidth   = $clog2(NumEntries),
    localparam int unsigned VisitWidth = $clog2(NumVisits)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       alloc_i,
    input logic                       wr_valid_i,
    input logic      [  TagWidth-1:0] wr_tag_i,
    input key_t                       wr_key_i,
    input quad_idx_t                  wr_quad_i,
    input logic      [VisitWidth-1:0] wr_visit_i,
    input logic                       wr_has_pred_i,
    input logic      [  TagWidth-1:0] wr_pred_i,
    input logic                       ret_valid_i,
    input logic      [  TagWidth-1:0] ret_tag_i,
    input logic                       rel_credit_i
);

  // Every output the scoreboard reads. The returned flags are left out, because
  // the scoreboard does not read them (the config checks that).
  typedef struct packed {
    logic [NumEntries-1:0]                   valid;
    logic [NumEntries-1:0][KeyWidth-1:0]     key;
    logic [NumEntries-1:0][QuadIdxWidth-1:0] quad;
    logic [NumEntries-1:0]                   tail;
    logic [NumEntries-1:0]                   waiting;
    logic                                    alloc_ready;
    logic [TagWidth-1:0]                     alloc_tag;
    logic                                    rel_fire;
    logic [TagWidth-1:0]                     rel_tag;
    logic [VisitWidth-1:0]                   rel_visit;
  } view_t;

  view_t gold_view, gate_view;
  logic [NumEntries-1:0] gold_returned, gate_returned;

  // Inputs, including reset, are free in every cycle and shared by both copies
  cz_sb_table #(
      .NumEntries(NumEntries),
      .NumVisits (NumVisits)
  ) u_gold (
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

  cz_sb_table_gate #(
      .NumEntries(NumEntries),
      .NumVisits (NumVisits)
  ) u_gate (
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

  // Both copies start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // CHECKS
  // Flops without reset start free and unlike in the two copies, so each output
  // is compared where the scoreboard reads it: keys and quads of valid entries,
  // the tag when one can be allocated, the release tag and visit on a release.
  view_t gold_read, gate_read;

  function automatic view_t read_view(view_t view);
    view_t seen;
    seen = view;
    for (int e = 0; e < NumEntries; e++) begin
      if (!view.valid[e]) begin
        seen.key[e]  = '0;
        seen.quad[e] = '0;
      end
    end
    if (!view.alloc_ready) seen.alloc_tag = '0;
    if (!view.rel_fire) begin
      seen.rel_tag   = '0;
      seen.rel_visit = '0;
    end
    return seen;
  endfunction

  assign gold_read = read_view(gold_view);
  assign gate_read = read_view(gate_view);

  logic unused_returned;
  assign unused_returned = ^{gold_returned, gate_returned};

  always_comb begin
    if (!init_q) assert (gold_read == gate_read);
  end

endmodule
