// Hierarchical-Z tester: test pipeline, reservation hand-off and commit.
module cz_hiz
  import cz_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input surface_t               surface_i,
    input draw_ctx_t [NumCtx-1:0] ctx_i,

    input  logic       lk_valid_i,
    output logic       lk_ready_o,
    input  tile_meta_t lk_i,

    output logic     rsv_valid_o,
    input  logic     rsv_ready_i,
    output rsv_req_t rsv_o,

    input  logic      rsvd_valid_i,
    output logic      rsvd_ready_o,
    input  rsv_done_t rsvd_i,

    output logic     hiz_valid_o,
    input  logic     hiz_ready_i,
    output hiz_out_t hiz_o,

    output logic      widen_valid_o,
    input  logic      widen_ready_i,
    output meta_upd_t widen_o,

    output logic      job_valid_o,
    input  logic      job_ready_i,
    output tile_job_t job_o,

    output logic tile_commit_valid_o,
    output ctx_t tile_commit_ctx_o,
    output logic eod_valid_o,
    output ctx_t eod_ctx_o,

    output logic [1:0] tile_answer_evt_o,
    output logic       tile_answer_evt_valid_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned FwdEntries = 16;
  localparam int unsigned FwdIdWidth = $clog2(FwdEntries);
  localparam int unsigned ReservedDepth = 32;  // tiles between request and commit
  localparam int unsigned ReservedCountWidth = $clog2(ReservedDepth + 1);

  typedef struct packed {
    logic has_ref;
    logic [FwdIdWidth-1:0] ref_id;
  } ref_t;

  logic test_valid, test_ready;
  logic test_fwd;
  logic [FwdIdWidth-1:0] test_fwd_id;
  logic release_valid;
  logic [FwdIdWidth-1:0] release_id;
  logic ref_push_ready, ref_valid, ref_pop;
  ref_t ref_push, ref_head;
  logic [ReservedCountWidth-1:0] ref_count;
  logic test_idle, commit_idle;

  // ===========================================================================
  // TEST PIPELINE
  // ===========================================================================
  cz_hiz_test #(
      .FwdEntries(FwdEntries)
  ) u_test (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .surface_i      (surface_i),
      .ctx_i          (ctx_i),
      .lk_valid_i     (lk_valid_i),
      .lk_ready_o     (lk_ready_o),
      .lk_i           (lk_i),
      .rsv_valid_o    (test_valid),
      .rsv_ready_i    (test_ready),
      .rsv_o          (rsv_o),
      .rsv_fwd_o      (test_fwd),
      .rsv_fwd_id_o   (test_fwd_id),
      .release_valid_i(release_valid),
      .release_id_i   (release_id),
      .idle_o         (test_idle)
  );

  // ===========================================================================
  // RESERVATION WINDOW
  // ===========================================================================
  // A request leaves only with room to remember its reference, so the valid
  // never drops once raised.
  assign rsv_valid_o = test_valid && ref_push_ready;
  assign test_ready = rsv_ready_i && ref_push_ready;
  assign ref_push.has_ref = test_fwd;
  assign ref_push.ref_id = test_fwd_id;

  cz_fifo #(
      .Width($bits(ref_t)),
      .Depth(ReservedDepth)
  ) u_ref_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rsv_valid_o && rsv_ready_i),
      .push_ready_o(ref_push_ready),
      .push_data_i (ref_push),
      .pop_valid_o (ref_valid),
      .pop_ready_i (ref_pop),
      .pop_data_o  (ref_head),
      .count_o     (ref_count)
  );

  // ===========================================================================
  // COMMIT
  // ===========================================================================
  cz_hiz_commit #(
      .FwdEntries(FwdEntries)
  ) u_commit (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .rsvd_valid_i           (rsvd_valid_i),
      .rsvd_ready_o           (rsvd_ready_o),
      .rsvd_i                 (rsvd_i),
      .ref_valid_i            (ref_valid),
      .ref_pop_o              (ref_pop),
      .ref_has_i              (ref_head.has_ref),
      .ref_id_i               (ref_head.ref_id),
      .hiz_valid_o            (hiz_valid_o),
      .hiz_ready_i            (hiz_ready_i),
      .hiz_o                  (hiz_o),
      .widen_valid_o          (widen_valid_o),
      .widen_ready_i          (widen_ready_i),
      .widen_o                (widen_o),
      .job_valid_o            (job_valid_o),
      .job_ready_i            (job_ready_i),
      .job_o                  (job_o),
      .release_valid_o        (release_valid),
      .release_id_o           (release_id),
      .tile_commit_valid_o    (tile_commit_valid_o),
      .tile_commit_ctx_o      (tile_commit_ctx_o),
      .eod_valid_o            (eod_valid_o),
      .eod_ctx_o              (eod_ctx_o),
      .tile_answer_evt_o      (tile_answer_evt_o),
      .tile_answer_evt_valid_o(tile_answer_evt_valid_o),
      .idle_o                 (commit_idle)
  );

  assign idle_o = test_idle && commit_idle && (ref_count == '0);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(rsv_hs, rsv_valid_o, rsv_ready_i, rsv_o)
  `CZ_ASSERT(rsvd_in_order_window, rsvd_valid_i |-> ref_count != '0)
  `CZ_ASSERT_KNOWN(lk_ready_known, lk_ready_o)
  `CZ_COVER(window_full, test_valid && !ref_push_ready)

endmodule
