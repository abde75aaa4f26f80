// Ordering scoreboard between the packet join and the depth-stencil datapath.
module cz_sb
  import cz_pkg::*;
  import cz_sb_pkg::*;
#(
    parameter  int unsigned NumEntries = cz_pkg::NumSbEntries,
    parameter  int unsigned NumVisits  = cz_sb_pkg::NumVisitRecords,
    parameter  int unsigned PassLimit  = cz_sb_pkg::ChainPassLimit,
    localparam int unsigned TagWidth   = $clog2(NumEntries),
    localparam int unsigned VisitWidth = $clog2(NumVisits)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input surface_t               surface_i,
    input draw_ctx_t [NumCtx-1:0] ctx_i,

    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  pkt_req_t in_i,

    output logic    out_valid_o,
    input  logic    out_ready_i,
    output ds_req_t out_o,

    output logic        sh_req_valid_o,
    input  logic        sh_req_ready_i,
    output shader_req_t sh_req_o,

    input  logic        sh_ret_valid_i,
    output logic        sh_ret_ready_o,
    input  shader_ret_t sh_ret_i,

    output logic idle_o
);
  `include "cz_assert.svh"

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [VisitWidth-1:0] visit_t;
  typedef logic [NumEntries-1:0] entry_vec_t;

  localparam int unsigned EarlyDepth = 2;
  localparam int unsigned OutDepth = 2;

  // ===========================================================================
  // RETURN PORT
  // ===========================================================================
  // Ready rises one cycle after reset release from a flag of its own, so the
  // reset net reaches reset pins only.
  logic ret_open_q;
  logic ret_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ret_open_q <= 1'b0;
    else ret_open_q <= 1'b1;
  end

  assign sh_ret_ready_o = ret_open_q;
  assign ret_fire = sh_ret_valid_i && sh_ret_ready_o;

  // ===========================================================================
  // ENTRY TABLE
  // ===========================================================================
  entry_vec_t ent_valid;
  key_t [NumEntries-1:0] ent_key;
  quad_idx_t [NumEntries-1:0] ent_quad;
  entry_vec_t ent_tail;
  entry_vec_t ent_returned;
  entry_vec_t ent_waiting;
  logic alloc_ready;
  logic alloc;
  tag_t alloc_tag;
  logic wr_valid;
  tag_t wr_tag;
  key_t wr_key;
  quad_idx_t wr_quad;
  visit_t wr_visit;
  logic wr_has_pred;
  tag_t wr_pred;
  sb_payload_t wr_payload;
  logic rel_credit;
  logic rel_fire;
  tag_t rel_tag;
  visit_t rel_visit;
  logic rel_tile;
  tag_t ret_tag;

  assign ret_tag = tag_t'(sh_ret_i.sb_tag);

  cz_sb_table #(
      .NumEntries(NumEntries),
      .NumVisits (NumVisits),
      .PassLimit (PassLimit)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ent_valid_o   (ent_valid),
      .ent_key_o     (ent_key),
      .ent_quad_o    (ent_quad),
      .ent_tail_o    (ent_tail),
      .ent_returned_o(ent_returned),
      .ent_waiting_o (ent_waiting),
      .alloc_ready_o (alloc_ready),
      .alloc_i       (alloc),
      .alloc_tag_o   (alloc_tag),
      .wr_valid_i    (wr_valid),
      .wr_tag_i      (wr_tag),
      .wr_key_i      (wr_key),
      .wr_quad_i     (wr_quad),
      .wr_visit_i    (wr_visit),
      .wr_has_pred_i (wr_has_pred),
      .wr_pred_i     (wr_pred),
      .ret_valid_i   (ret_fire),
      .ret_tag_i     (ret_tag),
      .rel_credit_i  (rel_credit),
      .rel_fire_o    (rel_fire),
      .rel_tag_o     (rel_tag),
      .rel_visit_o   (rel_visit)
  );

  // ===========================================================================
  // LOOKUP
  // ===========================================================================
  logic vis_split;
  logic vis_early;
  logic vis_last;
  logic [QuadIdxWidth:0] vis_quads;
  logic vis_split_ok;
  visit_t vis_visit;
  logic vis_pass_release;
  logic early_valid;
  logic early_ready;
  ds_req_t early_req;
  logic lookup_busy;

  cz_sb_lookup #(
      .NumEntries(NumEntries),
      .NumVisits (NumVisits)
  ) u_lookup (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .msaa_i            (surface_i.msaa),
      .fmt_i             (surface_i.fmt),
      .ctx_i             (ctx_i),
      .in_valid_i        (in_valid_i),
      .in_ready_o        (in_ready_o),
      .in_i              (in_i),
      .ent_valid_i       (ent_valid),
      .ent_key_i         (ent_key),
      .ent_quad_i        (ent_quad),
      .ent_tail_i        (ent_tail),
      .rel_fire_i        (rel_fire),
      .rel_tag_i         (rel_tag),
      .alloc_ready_i     (alloc_ready),
      .alloc_o           (alloc),
      .alloc_tag_i       (alloc_tag),
      .wr_valid_o        (wr_valid),
      .wr_tag_o          (wr_tag),
      .wr_key_o          (wr_key),
      .wr_quad_o         (wr_quad),
      .wr_visit_o        (wr_visit),
      .wr_has_pred_o     (wr_has_pred),
      .wr_pred_o         (wr_pred),
      .wr_payload_o      (wr_payload),
      .vis_split_o       (vis_split),
      .vis_early_o       (vis_early),
      .vis_last_o        (vis_last),
      .vis_quads_o       (vis_quads),
      .vis_split_ok_i    (vis_split_ok),
      .vis_visit_i       (vis_visit),
      .vis_pass_release_i(vis_pass_release),
      .early_valid_o     (early_valid),
      .early_ready_i     (early_ready),
      .early_o           (early_req),
      .sh_req_valid_o    (sh_req_valid_o),
      .sh_req_ready_i    (sh_req_ready_i),
      .sh_req_o          (sh_req_o),
      .busy_o            (lookup_busy)
  );

  // ===========================================================================
  // VISIT RECORDS
  // ===========================================================================
  cz_sb_visit #(
      .NumVisits(NumVisits)
  ) u_visit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .split_i       (vis_split),
      .early_i       (vis_early),
      .last_i        (vis_last),
      .quads_i       (vis_quads),
      .split_ok_o    (vis_split_ok),
      .visit_o       (vis_visit),
      .pass_release_o(vis_pass_release),
      .rel_fire_i    (rel_fire),
      .rel_visit_i   (rel_visit),
      .rel_tile_o    (rel_tile)
  );

  // ===========================================================================
  // RELEASE
  // ===========================================================================
  logic rq_valid;
  logic rq_ready;
  ds_req_t rq_req;
  logic release_busy;

  cz_sb_release #(
      .NumEntries(NumEntries)
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .msaa_i      (surface_i.msaa),
      .wr_valid_i  (wr_valid),
      .wr_tag_i    (wr_tag),
      .wr_payload_i(wr_payload),
      .ret_valid_i (ret_fire),
      .ret_i       (sh_ret_i),
      .credit_o    (rel_credit),
      .rel_fire_i  (rel_fire),
      .rel_tag_i   (rel_tag),
      .rel_tile_i  (rel_tile),
      .rq_valid_o  (rq_valid),
      .rq_ready_i  (rq_ready),
      .rq_o        (rq_req),
      .busy_o      (release_busy)
  );

  // ===========================================================================
  // MERGE
  // ===========================================================================
  // An early packet leaves after every quad released before its push.
  seq_t rl_q, ro_q;
  sb_early_t early_push;
  sb_early_t early_head;
  logic early_head_valid;
  logic early_take;
  logic early_due;
  logic out_push_ready;
  logic out_push;
  ds_req_t out_req;
  logic [$clog2(EarlyDepth+1)-1:0] early_count;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  assign early_push = '{req: early_req, rl: rl_q + seq_t'(rel_fire)};

  cz_fifo #(
      .Width($bits(sb_early_t)),
      .Depth(EarlyDepth)
  ) u_early (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(early_valid),
      .push_ready_o(early_ready),
      .push_data_i (early_push),
      .pop_valid_o (early_head_valid),
      .pop_ready_i (early_take),
      .pop_data_o  (early_head),
      .count_o     (early_count)
  );

  assign early_due = early_head_valid && (early_head.rl == ro_q);
  assign early_take = early_due && out_push_ready;
  assign rq_ready = rq_valid && !early_due && out_push_ready;
  assign out_push = early_take || rq_ready;
  assign out_req = early_due ? early_head.req : rq_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rl_q <= '0;
      ro_q <= '0;
    end else begin
      rl_q <= rl_q + seq_t'(rel_fire);
      ro_q <= ro_q + seq_t'(rq_ready);
    end
  end

  cz_fifo #(
      .Width($bits(ds_req_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_req),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  (out_o),
      .count_o     (out_count)
  );

  assign idle_o = !lookup_busy && !release_busy && (ent_valid == '0) && (early_count == '0)
                && (out_count == '0);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(in_hs, in_valid_i, in_ready_o, in_i)
  `CZ_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, out_o)
  `CZ_ASSERT_HANDSHAKE(sh_req_hs, sh_req_valid_o, sh_req_ready_i, sh_req_o)
  `CZ_ASSERT_HANDSHAKE(sh_ret_hs, sh_ret_valid_i, sh_ret_ready_o, sh_ret_i)
  `CZ_ASSERT(ret_ready_stays, sh_ret_ready_o |=> sh_ret_ready_o)
  `CZ_ASSERT(ret_closed_until_open, !ret_open_q |-> !ret_fire)
  `CZ_ASSERT(merge_window, early_head_valid |-> 32'(seq_t'(early_head.rl - ro_q)) <= RelQueueDepth)
  `CZ_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `CZ_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `CZ_ASSERT_KNOWN(sh_req_valid_known, sh_req_valid_o)

`ifndef SYNTHESIS
  // Shadow of every tag's life, kept from the allocation, return and release
  // events only, and a generation count that tells a predecessor from a later
  // use of its tag.
  typedef logic [7:0] gen_t;

  logic [NumEntries-1:0] shadow_live_q;
  logic [NumEntries-1:0] shadow_returned_q;
  logic [NumEntries-1:0] shadow_has_pred_q;
  tag_t [NumEntries-1:0] shadow_pred_q;
  gen_t [NumEntries-1:0] shadow_pred_gen_q;
  gen_t [NumEntries-1:0] shadow_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_live_q <= '0;
      shadow_returned_q <= '0;
      shadow_has_pred_q <= '0;
      shadow_pred_q <= '0;
      shadow_pred_gen_q <= '0;
      shadow_gen_q <= '0;
    end else begin
      if (rel_fire) begin
        shadow_live_q[rel_tag] <= 1'b0;
        shadow_returned_q[rel_tag] <= 1'b0;
      end
      if (ret_fire) shadow_returned_q[ret_tag] <= 1'b1;
      if (wr_valid) begin
        shadow_live_q[wr_tag] <= 1'b1;
        shadow_returned_q[wr_tag] <= 1'b0;
        shadow_gen_q[wr_tag] <= shadow_gen_q[wr_tag] + 1'b1;
        shadow_has_pred_q[wr_tag] <= wr_has_pred;
        shadow_pred_q[wr_tag] <= wr_pred;
        shadow_pred_gen_q[wr_tag] <= shadow_gen_q[wr_pred];
      end
    end
  end

  tag_t rel_pred;
  assign rel_pred = shadow_pred_q[rel_tag];

  `CZ_ASSERT(tag_alloc_once, wr_valid |-> !shadow_live_q[wr_tag])
  `CZ_ASSERT(tag_release_once, rel_fire |-> shadow_live_q[rel_tag])
  `CZ_ASSERT(tag_release_returned, rel_fire |-> shadow_returned_q[rel_tag])
  `CZ_ASSERT(
      release_after_pred,
      rel_fire && shadow_has_pred_q[rel_tag] |-> !(shadow_live_q[rel_pred] && (shadow_gen_q[rel_pred] == shadow_pred_gen_q[rel_tag])))
  tag_t req_tag;
  assign req_tag = tag_t'(sh_req_o.sb_tag);

  `CZ_ASSERT(return_outstanding, ret_fire |-> shadow_live_q[ret_tag] && !shadow_returned_q[ret_tag])
  `CZ_ASSERT(request_outstanding,
             sh_req_valid_o |-> shadow_live_q[req_tag] && !shadow_returned_q[req_tag])
  `CZ_ASSERT(table_matches_shadow, ent_valid == shadow_live_q)
  `CZ_ASSERT(idle_no_tag, idle_o |-> (shadow_live_q == '0))
`endif

  logic unused_inputs;
  assign unused_inputs = ^{ent_returned, ent_waiting, surface_i};

  `CZ_COVER(early_waits_for_release, early_head_valid && !early_due && out_push_ready)
  `CZ_COVER(release_waits_for_early, rq_valid && early_due && out_push_ready)
  `CZ_COVER(scoreboard_full, (ent_valid == '1))

endmodule
