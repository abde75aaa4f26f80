// HiZ commit: answer, widening, tile job and draw events after reservation.
module cz_hiz_commit
  import cz_pkg::*;
#(
    parameter  int unsigned FwdEntries = 16,
    localparam int unsigned FwdIdWidth = $clog2(FwdEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      rsvd_valid_i,
    output logic      rsvd_ready_o,
    input  rsv_done_t rsvd_i,

    input  logic                  ref_valid_i,  // forwarding reference of the head tile
    output logic                  ref_pop_o,
    input  logic                  ref_has_i,
    input  logic [FwdIdWidth-1:0] ref_id_i,

    output logic     hiz_valid_o,
    input  logic     hiz_ready_i,
    output hiz_out_t hiz_o,

    output logic      widen_valid_o,
    input  logic      widen_ready_i,
    output meta_upd_t widen_o,

    output logic      job_valid_o,
    input  logic      job_ready_i,
    output tile_job_t job_o,

    output logic                  release_valid_o,  // forwarding reference dropped
    output logic [FwdIdWidth-1:0] release_id_o,

    output logic tile_commit_valid_o,
    output ctx_t tile_commit_ctx_o,
    output logic eod_valid_o,
    output ctx_t eod_ctx_o,
    output logic [1:0] tile_answer_evt_o,
    output logic tile_answer_evt_valid_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned OutDepth = 2;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    meta_upd_t upd;
    logic has_ref;
    logic [FwdIdWidth-1:0] ref_id;
  } widen_entry_t;

  logic head_eod;
  logic head_tile;
  logic need_answer;
  logic need_commit;
  logic commit;
  logic hiz_push_ready, widen_push_ready, job_push_ready;
  hiz_out_t hiz_d;
  widen_entry_t widen_d, widen_head;
  tile_job_t job_d;
  logic [CountWidth-1:0] hiz_count, widen_count, job_count;

  // ===========================================================================
  // COMMIT DECISION
  // ===========================================================================
  assign head_eod = rsvd_i.req.tc.tile.end_of_draw;
  assign head_tile = !head_eod;
  assign need_answer = head_tile;
  assign need_commit = head_tile && (rsvd_i.req.answer != HIZ_REJECT);

  assign rsvd_ready_o = ref_valid_i && (!need_answer || hiz_push_ready) &&
      (!need_commit || (widen_push_ready && job_push_ready));
  assign commit = rsvd_valid_i && rsvd_ready_o;
  assign ref_pop_o = commit;

  // ===========================================================================
  // OUTPUT PAYLOADS
  // ===========================================================================
  always_comb begin
    hiz_d.answer = rsvd_i.req.answer;
    hiz_d.draw_id = rsvd_i.req.tc.tile.draw_id;
    hiz_d.layer = rsvd_i.req.tc.tile.layer;
    hiz_d.tile_x = rsvd_i.req.tc.tile.tile_x;
    hiz_d.tile_y = rsvd_i.req.tc.tile.tile_y;

    widen_d = '0;
    widen_d.upd.op = MUPD_WIDEN;
    widen_d.upd.tile_index = rsvd_i.req.tc.tile_index;
    widen_d.upd.zmin = rsvd_i.req.widen_min;
    widen_d.upd.zmax = rsvd_i.req.widen_max;
    widen_d.has_ref = ref_has_i;
    widen_d.ref_id = ref_id_i;

    job_d.slot = rsvd_i.slot;
    job_d.ctx = rsvd_i.req.tc.ctx;
    job_d.answer = rsvd_i.req.answer;
    job_d.back_facing = rsvd_i.req.tc.tile.back_facing;
    job_d.use_stencil = rsvd_i.req.use_stencil;
    job_d.layer = rsvd_i.req.tc.tile.layer;
    job_d.tile_x = rsvd_i.req.tc.tile.tile_x;
    job_d.tile_y = rsvd_i.req.tc.tile.tile_y;
  end

  // ===========================================================================
  // OUTPUT QUEUES
  // ===========================================================================
  cz_fifo #(
      .Width($bits(hiz_out_t)),
      .Depth(OutDepth)
  ) u_hiz_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(commit && need_answer),
      .push_ready_o(hiz_push_ready),
      .push_data_i (hiz_d),
      .pop_valid_o (hiz_valid_o),
      .pop_ready_i (hiz_ready_i),
      .pop_data_o  (hiz_o),
      .count_o     (hiz_count)
  );

  cz_fifo #(
      .Width($bits(widen_entry_t)),
      .Depth(OutDepth)
  ) u_widen_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(commit && need_commit),
      .push_ready_o(widen_push_ready),
      .push_data_i (widen_d),
      .pop_valid_o (widen_valid_o),
      .pop_ready_i (widen_ready_i),
      .pop_data_o  (widen_head),
      .count_o     (widen_count)
  );

  cz_fifo #(
      .Width($bits(tile_job_t)),
      .Depth(OutDepth)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(commit && need_commit),
      .push_ready_o(job_push_ready),
      .push_data_i (job_d),
      .pop_valid_o (job_valid_o),
      .pop_ready_i (job_ready_i),
      .pop_data_o  (job_o),
      .count_o     (job_count)
  );

  assign widen_o = widen_head.upd;

  // The forwarding entry lives until the cache has taken the widening, so a
  // lookup accepted after this point sees it in the entry itself.
  assign release_valid_o = widen_valid_o && widen_ready_i && widen_head.has_ref;
  assign release_id_o = widen_head.ref_id;

  // ===========================================================================
  // EVENTS
  // ===========================================================================
  logic tile_commit_d, eod_d, answer_evt_d;

  assign tile_commit_d = commit && need_commit;
  assign eod_d = commit && head_eod;
  assign answer_evt_d = commit && need_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_commit_valid_o <= 1'b0;
      tile_commit_ctx_o <= '0;
      eod_valid_o <= 1'b0;
      eod_ctx_o <= '0;
      tile_answer_evt_valid_o <= 1'b0;
      tile_answer_evt_o <= '0;
    end else begin
      tile_commit_valid_o <= tile_commit_d;
      eod_valid_o <= eod_d;
      tile_answer_evt_valid_o <= answer_evt_d;
      if (tile_commit_d || eod_d) begin
        tile_commit_ctx_o <= rsvd_i.req.tc.ctx;
        eod_ctx_o <= rsvd_i.req.tc.ctx;
      end
      if (answer_evt_d) tile_answer_evt_o <= rsvd_i.req.answer;
    end
  end

  assign idle_o = (hiz_count == '0) && (widen_count == '0) && (job_count == '0) &&
      !tile_commit_valid_o && !eod_valid_o;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(hiz_hs, hiz_valid_o, hiz_ready_i, hiz_o)
  `CZ_ASSERT_HANDSHAKE(widen_hs, widen_valid_o, widen_ready_i, widen_o)
  `CZ_ASSERT_HANDSHAKE(job_hs, job_valid_o, job_ready_i, job_o)
  `CZ_ASSERT(rsvd_matches_request, rsvd_valid_i |-> ref_valid_i)
  `CZ_ASSERT(ref_only_for_commit, commit && ref_has_i |-> need_commit)
  `CZ_ASSERT(eod_not_slotted, commit && head_eod |-> rsvd_i.req.answer == HIZ_REJECT)
  `CZ_ASSERT_KNOWN(commit_known, commit)
  `CZ_COVER(commit_all_three, commit && need_commit)
  `CZ_COVER(commit_blocked, rsvd_valid_i && !rsvd_ready_o)

endmodule
