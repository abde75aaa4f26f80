// Cangzhou-HiZ depth-stencil back end.
module cz_top
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o,

    // AXI4 manager
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ax_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,
    output logic    axi_aw_valid_o,
    input  logic    axi_aw_ready_i,
    output axi_ax_t axi_aw_o,
    output logic    axi_w_valid_o,
    input  logic    axi_w_ready_i,
    output axi_w_t  axi_w_o,
    input  logic    axi_b_valid_i,
    output logic    axi_b_ready_o,
    input  axi_b_t  axi_b_i,

    // Rasterizer tiles and HiZ answers
    input  logic     tile_valid_i,
    output logic     tile_ready_o,
    input  tile_t    tile_i,
    output logic     hiz_valid_o,
    input  logic     hiz_ready_i,
    output hiz_out_t hiz_o,

    // Sample packets and results
    input  logic    pkt_valid_i,
    output logic    pkt_ready_o,
    input  packet_t pkt_i,
    output logic    res_valid_o,
    input  logic    res_ready_i,
    output result_t res_o,

    // Shader
    output logic        sh_req_valid_o,
    input  logic        sh_req_ready_i,
    output shader_req_t sh_req_o,
    input  logic        sh_ret_valid_i,
    output logic        sh_ret_ready_o,
    input  shader_ret_t sh_ret_i,

    // Q-channel
    input  logic qreq_ni,
    output logic qaccept_no,
    output logic qdeny_o,
    output logic qactive_o
);
  `include "cz_assert.svh"

  // Stream indices as plain integers for the per-stream arrays
  localparam int unsigned StrTile = 32'(STR_TILE);
  localparam int unsigned StrMeta = 32'(STR_META);
  localparam int unsigned StrClear = 32'(STR_CLEAR);
  localparam int unsigned StrQuery = 32'(STR_QUERY);

  // RESET
  logic rst_n;

  cz_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (rst_n)
  );


  // PORT GATING
  // Ports take and offer nothing until the cycle after the synchronized reset
  // has been released. The flag gates both sides of every handshake, so no
  // unit sees a transfer the port did not show.
  logic ports_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) ports_open_q <= 1'b0;
    else ports_open_q <= 1'b1;
  end

  logic
      apb_pready,
      irq,
      tile_ready,
      hiz_valid,
      pkt_ready,
      res_valid,
      sh_req_valid,
      sh_ret_ready,
      axi_ar_valid,
      axi_r_ready,
      axi_aw_valid,
      axi_w_valid,
      axi_b_ready;

  assign apb_pready_o = ports_open_q && apb_pready;
  assign irq_o = ports_open_q && irq;
  assign tile_ready_o = ports_open_q && tile_ready;
  assign hiz_valid_o = ports_open_q && hiz_valid;
  assign pkt_ready_o = ports_open_q && pkt_ready;
  assign res_valid_o = ports_open_q && res_valid;
  assign sh_req_valid_o = ports_open_q && sh_req_valid;
  assign sh_ret_ready_o = ports_open_q && sh_ret_ready;
  assign axi_ar_valid_o = ports_open_q && axi_ar_valid;
  assign axi_r_ready_o = ports_open_q && axi_r_ready;
  assign axi_aw_valid_o = ports_open_q && axi_aw_valid;
  assign axi_w_valid_o = ports_open_q && axi_w_valid;
  assign axi_b_ready_o = ports_open_q && axi_b_ready;

  logic
      apb_psel,
      tile_valid,
      hiz_ready,
      pkt_valid,
      res_ready,
      sh_req_ready,
      sh_ret_valid,
      axi_ar_ready,
      axi_r_valid,
      axi_aw_ready,
      axi_w_ready,
      axi_b_valid;

  assign apb_psel = ports_open_q && apb_psel_i;
  assign tile_valid = ports_open_q && tile_valid_i;
  assign hiz_ready = ports_open_q && hiz_ready_i;
  assign pkt_valid = ports_open_q && pkt_valid_i;
  assign res_ready = ports_open_q && res_ready_i;
  assign sh_req_ready = ports_open_q && sh_req_ready_i;
  assign sh_ret_valid = ports_open_q && sh_ret_valid_i;
  assign axi_ar_ready = ports_open_q && axi_ar_ready_i;
  assign axi_r_valid = ports_open_q && axi_r_valid_i;
  assign axi_aw_ready = ports_open_q && axi_aw_ready_i;
  assign axi_w_ready = ports_open_q && axi_w_ready_i;
  assign axi_b_valid = ports_open_q && axi_b_valid_i;

  // SHARED STATE
  surface_t surface;
  draw_ctx_t [NumCtx-1:0] ctx;

  // TILE PIPE
  logic tile_ctx_valid, tile_ctx_ready;
  tile_ctx_t tile_ctx;
  logic lk_valid, lk_ready;
  tile_meta_t lk;
  logic rsv_valid, rsv_ready;
  rsv_req_t rsv;
  logic rsvd_valid, rsvd_ready;
  rsv_done_t rsvd;
  hist_stamp_t hist_stamp, hist_limit, hist_lookups;
  logic widen_valid, widen_ready;
  meta_upd_t widen;
  logic job_valid, job_ready;
  tile_job_t job;
  logic tile_commit_valid;
  ctx_t tile_commit_ctx;
  logic eod_valid;
  ctx_t eod_ctx;
  logic [1:0] tile_answer_evt;
  logic tile_answer_evt_valid;

  // PACKET PATH
  logic join_valid, join_ready;
  pkt_req_t join_req;
  logic sb_out_valid, sb_out_ready;
  ds_req_t sb_out;

  // DATAPATH
  logic ds_req_valid, ds_req_ready;
  ds_req_t ds_req;
  logic tc_rd_valid, tc_rd_ready;
  tc_addr_t tc_rd_addr;
  logic tc_rd_data_valid;
  tc_word_t tc_rd_data;
  logic tc_wr_valid;
  tc_addr_t tc_wr_addr;
  tc_word_t tc_wr_data;
  logic tc_wr_stencil;
  logic release_valid;
  tile_release_t release_tile;
  logic [NumCtx-1:0][CtxCountWidth-1:0] ctx_count;
  logic [NumCtx-1:0] ctx_count_clear;
  logic [5:0] samples_tested, samples_passed;
  logic quad_late;

  // MAINTENANCE
  logic clr_cmd_valid, clr_cmd_ready, clr_done;
  clr_cmd_t clr_cmd;
  logic tc_maint_valid, tc_maint_ready, tc_maint_done;
  tc_maint_t tc_maint;
  logic mc_maint_valid, mc_maint_ready, mc_maint_done;
  maint_op_e mc_maint;
  logic mc_upd_valid, mc_upd_ready;
  meta_upd_t mc_upd;
  logic evict_valid, evict_ready;
  meta_upd_t evict;

  // MEMORY STREAMS
  logic [NumStreams-1:0] rd_req_valid, rd_req_ready;
  mem_req_t [NumStreams-1:0] rd_req;
  logic [NumStreams-1:0] rd_valid, rd_ready;
  mem_rdata_t [NumStreams-1:0] rd_data;
  logic [NumStreams-1:0] wr_req_valid, wr_req_ready;
  mem_req_t [NumStreams-1:0] wr_req;
  logic [NumStreams-1:0] wr_valid, wr_ready;
  mem_wdata_t [NumStreams-1:0] wr_data;
  logic [NumStreams-1:0] wr_rsp_valid, wr_rsp_ready;
  mem_wrsp_t [NumStreams-1:0] wr_rsp;
  logic axi_err_valid;
  axi_err_t axi_err;
  logic [NumStreams-1:0] rd_beat, wr_beat;

  // SHARED DECODER
  logic dec_req_valid, dec_req_ready;
  blk_state_e dec_req_state;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_req_data;
  cz_tile_pkg::dec_tag_t dec_req_tag;
  logic dec_res_valid, dec_res_ready;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_res_block;
  depth_t dec_res_min, dec_res_max;
  cz_tile_pkg::dec_tag_t dec_res_tag;

  // STATUS
  logic cmd_idle, meta_idle, hiz_idle, tile_idle, join_idle, sb_idle, export_idle, ds_idle;
  logic clear_idle, axi_idle;
  logic block_idle;
  logic cmd_pending, draw_open;
  logic [7:0] bank_ce;
  perf_evt_t perf_evt;

  // POWER
  logic [NumPwrUnits-1:0] unit_clk, unit_clk_en, unit_idle, unit_wake;
  logic quiesce;
  logic pwr_flush_valid, pwr_flush_ready, pwr_flush_done;
  logic dec_clr_valid, dec_clr_ready, dec_clr_done;
  clr_cmd_t dec_clr_cmd;

  // COMMAND FRONT END
  cz_cmd u_cmd (
      .clk_i              (unit_clk[PWR_CMD]),
      .rst_ni             (rst_n),
      .apb_psel_i         (apb_psel),
      .apb_penable_i      (apb_penable_i),
      .apb_pwrite_i       (apb_pwrite_i),
      .apb_paddr_i        (apb_paddr_i),
      .apb_pwdata_i       (apb_pwdata_i),
      .apb_pstrb_i        (apb_pstrb_i),
      .apb_pprot_i        (apb_pprot_i),
      .apb_pready_o       (apb_pready),
      .apb_prdata_o       (apb_prdata_o),
      .apb_pslverr_o      (apb_pslverr_o),
      .irq_o              (irq),
      .tile_valid_i       (tile_valid),
      .tile_ready_o       (tile_ready),
      .tile_i             (tile_i),
      .tile_valid_o       (tile_ctx_valid),
      .tile_ready_i       (tile_ctx_ready),
      .tile_o             (tile_ctx),
      .surface_o          (surface),
      .ctx_o              (ctx),
      .tile_commit_valid_i(tile_commit_valid),
      .tile_commit_ctx_i  (tile_commit_ctx),
      .eod_valid_i        (eod_valid),
      .eod_ctx_i          (eod_ctx),
      .release_valid_i    (release_valid),
      .release_i          (release_tile),
      .ctx_count_i        (ctx_count),
      .ctx_count_clear_o  (ctx_count_clear),
      .clr_cmd_valid_o    (dec_clr_valid),
      .clr_cmd_ready_i    (dec_clr_ready),
      .clr_cmd_o          (dec_clr_cmd),
      .clr_done_i         (dec_clr_done),
      .qry_rd_req_valid_o (rd_req_valid[StrQuery]),
      .qry_rd_req_ready_i (rd_req_ready[StrQuery]),
      .qry_rd_req_o       (rd_req[StrQuery]),
      .qry_rd_valid_i     (rd_valid[StrQuery]),
      .qry_rd_ready_o     (rd_ready[StrQuery]),
      .qry_rd_i           (rd_data[StrQuery]),
      .qry_wr_req_valid_o (wr_req_valid[StrQuery]),
      .qry_wr_req_ready_i (wr_req_ready[StrQuery]),
      .qry_wr_req_o       (wr_req[StrQuery]),
      .qry_wr_valid_o     (wr_valid[StrQuery]),
      .qry_wr_ready_i     (wr_ready[StrQuery]),
      .qry_wr_o           (wr_data[StrQuery]),
      .qry_wr_rsp_valid_i (wr_rsp_valid[StrQuery]),
      .qry_wr_rsp_ready_o (wr_rsp_ready[StrQuery]),
      .qry_wr_rsp_i       (wr_rsp[StrQuery]),
      .axi_err_valid_i    (axi_err_valid),
      .axi_err_i          (axi_err),
      .axi_rd_beat_i      (rd_beat),
      .axi_wr_beat_i      (wr_beat),
      .perf_evt_i         (perf_evt),
      .quiesce_i          (quiesce),
      .cmd_pending_o      (cmd_pending),
      .draw_open_o        (draw_open),
      .pwr_status_i       ({unit_clk_en, bank_ce}),
      .block_idle_i       (block_idle),
      .idle_o             (cmd_idle)
  );

  // METADATA CACHE
  cz_meta_cache u_meta_cache (
      .clk_i             (unit_clk[PWR_META]),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .lk_valid_i        (tile_ctx_valid),
      .lk_ready_o        (tile_ctx_ready),
      .lk_i              (tile_ctx),
      .lk_valid_o        (lk_valid),
      .lk_ready_i        (lk_ready),
      .lk_o              (lk),
      .hist_stamp_i      (hist_stamp),
      .hist_limit_i      (hist_limit),
      .hist_lookups_o    (hist_lookups),
      .widen_valid_i     (widen_valid),
      .widen_ready_o     (widen_ready),
      .widen_i           (widen),
      .evict_valid_i     (evict_valid),
      .evict_ready_o     (evict_ready),
      .evict_i           (evict),
      .clrupd_valid_i    (mc_upd_valid),
      .clrupd_ready_o    (mc_upd_ready),
      .clrupd_i          (mc_upd),
      .maint_valid_i     (mc_maint_valid),
      .maint_ready_o     (mc_maint_ready),
      .maint_i           (mc_maint),
      .maint_done_o      (mc_maint_done),
      .mem_rd_req_valid_o(rd_req_valid[StrMeta]),
      .mem_rd_req_ready_i(rd_req_ready[StrMeta]),
      .mem_rd_req_o      (rd_req[StrMeta]),
      .mem_rd_valid_i    (rd_valid[StrMeta]),
      .mem_rd_ready_o    (rd_ready[StrMeta]),
      .mem_rd_i          (rd_data[StrMeta]),
      .mem_wr_req_valid_o(wr_req_valid[StrMeta]),
      .mem_wr_req_ready_i(wr_req_ready[StrMeta]),
      .mem_wr_req_o      (wr_req[StrMeta]),
      .mem_wr_valid_o    (wr_valid[StrMeta]),
      .mem_wr_ready_i    (wr_ready[StrMeta]),
      .mem_wr_o          (wr_data[StrMeta]),
      .mem_wr_rsp_valid_i(wr_rsp_valid[StrMeta]),
      .mem_wr_rsp_ready_o(wr_rsp_ready[StrMeta]),
      .mem_wr_rsp_i      (wr_rsp[StrMeta]),
      .idle_o            (meta_idle)
  );

  // HIERARCHICAL Z
  cz_hiz u_hiz (
      .clk_i                  (unit_clk[PWR_HIZ]),
      .rst_ni                 (rst_n),
      .surface_i              (surface),
      .ctx_i                  (ctx),
      .lk_valid_i             (lk_valid),
      .lk_ready_o             (lk_ready),
      .lk_i                   (lk),
      .rsv_valid_o            (rsv_valid),
      .rsv_ready_i            (rsv_ready),
      .rsv_o                  (rsv),
      .rsvd_valid_i           (rsvd_valid),
      .rsvd_ready_o           (rsvd_ready),
      .rsvd_i                 (rsvd),
      .hiz_valid_o            (hiz_valid),
      .hiz_ready_i            (hiz_ready),
      .hiz_o                  (hiz_o),
      .widen_valid_o          (widen_valid),
      .widen_ready_i          (widen_ready),
      .widen_o                (widen),
      .job_valid_o            (job_valid),
      .job_ready_i            (job_ready),
      .job_o                  (job),
      .tile_commit_valid_o    (tile_commit_valid),
      .tile_commit_ctx_o      (tile_commit_ctx),
      .eod_valid_o            (eod_valid),
      .eod_ctx_o              (eod_ctx),
      .tile_answer_evt_o      (tile_answer_evt),
      .tile_answer_evt_valid_o(tile_answer_evt_valid),
      .idle_o                 (hiz_idle)
  );

  // TILE CACHE
  cz_tile_cache u_tile_cache (
      .clk_i             (unit_clk[PWR_TILE]),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .rsv_valid_i       (rsv_valid),
      .rsv_ready_o       (rsv_ready),
      .rsv_i             (rsv),
      .rsvd_valid_o      (rsvd_valid),
      .rsvd_ready_i      (rsvd_ready),
      .rsvd_o            (rsvd),
      .hist_stamp_o      (hist_stamp),
      .hist_limit_o      (hist_limit),
      .hist_lookups_i    (hist_lookups),
      .rd_valid_i        (tc_rd_valid),
      .rd_ready_o        (tc_rd_ready),
      .rd_addr_i         (tc_rd_addr),
      .rd_data_valid_o   (tc_rd_data_valid),
      .rd_data_o         (tc_rd_data),
      .wr_valid_i        (tc_wr_valid),
      .wr_addr_i         (tc_wr_addr),
      .wr_data_i         (tc_wr_data),
      .wr_stencil_i      (tc_wr_stencil),
      .release_valid_i   (release_valid),
      .release_slot_i    (release_tile.slot),
      .evict_valid_o     (evict_valid),
      .evict_ready_i     (evict_ready),
      .evict_o           (evict),
      .maint_valid_i     (tc_maint_valid),
      .maint_ready_o     (tc_maint_ready),
      .maint_i           (tc_maint),
      .maint_done_o      (tc_maint_done),
      .mem_rd_req_valid_o(rd_req_valid[StrTile]),
      .mem_rd_req_ready_i(rd_req_ready[StrTile]),
      .mem_rd_req_o      (rd_req[StrTile]),
      .mem_rd_valid_i    (rd_valid[StrTile]),
      .mem_rd_ready_o    (rd_ready[StrTile]),
      .mem_rd_i          (rd_data[StrTile]),
      .mem_wr_req_valid_o(wr_req_valid[StrTile]),
      .mem_wr_req_ready_i(wr_req_ready[StrTile]),
      .mem_wr_req_o      (wr_req[StrTile]),
      .mem_wr_valid_o    (wr_valid[StrTile]),
      .mem_wr_ready_i    (wr_ready[StrTile]),
      .mem_wr_o          (wr_data[StrTile]),
      .mem_wr_rsp_valid_i(wr_rsp_valid[StrTile]),
      .mem_wr_rsp_ready_o(wr_rsp_ready[StrTile]),
      .mem_wr_rsp_i      (wr_rsp[StrTile]),
      .dec_req_valid_i   (dec_req_valid),
      .dec_req_ready_o   (dec_req_ready),
      .dec_req_state_i   (dec_req_state),
      .dec_req_data_i    (dec_req_data),
      .dec_req_tag_i     (dec_req_tag),
      .dec_res_valid_o   (dec_res_valid),
      .dec_res_ready_i   (dec_res_ready),
      .dec_res_block_o   (dec_res_block),
      .dec_res_min_o     (dec_res_min),
      .dec_res_max_o     (dec_res_max),
      .dec_res_tag_o     (dec_res_tag),
      .bank_ce_o         (bank_ce),
      .idle_o            (tile_idle)
  );

  // PACKET JOIN
  cz_pkt_join u_pkt_join (
      .clk_i      (unit_clk[PWR_JOIN]),
      .rst_ni     (rst_n),
      .surface_i  (surface),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i      (job),
      .pkt_valid_i(pkt_valid),
      .pkt_ready_o(pkt_ready),
      .pkt_i      (pkt_i),
      .req_valid_o(join_valid),
      .req_ready_i(join_ready),
      .req_o      (join_req),
      .idle_o     (join_idle)
  );

  // ORDERING SCOREBOARD
  cz_sb u_sb (
      .clk_i         (unit_clk[PWR_JOIN]),
      .rst_ni        (rst_n),
      .surface_i     (surface),
      .ctx_i         (ctx),
      .in_valid_i    (join_valid),
      .in_ready_o    (join_ready),
      .in_i          (join_req),
      .out_valid_o   (sb_out_valid),
      .out_ready_i   (sb_out_ready),
      .out_o         (sb_out),
      .sh_req_valid_o(sh_req_valid),
      .sh_req_ready_i(sh_req_ready),
      .sh_req_o      (sh_req_o),
      .sh_ret_valid_i(sh_ret_valid),
      .sh_ret_ready_o(sh_ret_ready),
      .sh_ret_i      (sh_ret_i),
      .idle_o        (sb_idle)
  );

  // EXPORT CONVERSION
  cz_ds_export u_ds_export (
      .clk_i      (unit_clk[PWR_JOIN]),
      .rst_ni     (rst_n),
      .surface_i  (surface),
      .ctx_i      (ctx),
      .in_valid_i (sb_out_valid),
      .in_ready_o (sb_out_ready),
      .in_i       (sb_out),
      .out_valid_o(ds_req_valid),
      .out_ready_i(ds_req_ready),
      .out_o      (ds_req),
      .idle_o     (export_idle)
  );

  // DEPTH-STENCIL DATAPATH
  cz_ds u_ds (
      .clk_i             (unit_clk[PWR_DS]),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .ctx_i             (ctx),
      .req_valid_i       (ds_req_valid),
      .req_ready_o       (ds_req_ready),
      .req_i             (ds_req),
      .tc_rd_valid_o     (tc_rd_valid),
      .tc_rd_ready_i     (tc_rd_ready),
      .tc_rd_addr_o      (tc_rd_addr),
      .tc_rd_data_valid_i(tc_rd_data_valid),
      .tc_rd_data_i      (tc_rd_data),
      .tc_wr_valid_o     (tc_wr_valid),
      .tc_wr_addr_o      (tc_wr_addr),
      .tc_wr_data_o      (tc_wr_data),
      .tc_wr_stencil_o   (tc_wr_stencil),
      .res_valid_o       (res_valid),
      .res_ready_i       (res_ready),
      .res_o             (res_o),
      .release_valid_o   (release_valid),
      .release_o         (release_tile),
      .ctx_count_o       (ctx_count),
      .ctx_count_clear_i (ctx_count_clear),
      .samples_tested_o  (samples_tested),
      .samples_passed_o  (samples_passed),
      .quad_late_o       (quad_late),
      .idle_o            (ds_idle)
  );

  // CLEAR AND RESOLVE
  cz_clear u_clear (
      .clk_i             (unit_clk[PWR_CLEAR]),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .cmd_valid_i       (clr_cmd_valid),
      .cmd_ready_o       (clr_cmd_ready),
      .cmd_i             (clr_cmd),
      .done_o            (clr_done),
      .tc_maint_valid_o  (tc_maint_valid),
      .tc_maint_ready_i  (tc_maint_ready),
      .tc_maint_o        (tc_maint),
      .tc_maint_done_i   (tc_maint_done),
      .mc_maint_valid_o  (mc_maint_valid),
      .mc_maint_ready_i  (mc_maint_ready),
      .mc_maint_o        (mc_maint),
      .mc_maint_done_i   (mc_maint_done),
      .mc_upd_valid_o    (mc_upd_valid),
      .mc_upd_ready_i    (mc_upd_ready),
      .mc_upd_o          (mc_upd),
      .mem_rd_req_valid_o(rd_req_valid[StrClear]),
      .mem_rd_req_ready_i(rd_req_ready[StrClear]),
      .mem_rd_req_o      (rd_req[StrClear]),
      .mem_rd_valid_i    (rd_valid[StrClear]),
      .mem_rd_ready_o    (rd_ready[StrClear]),
      .mem_rd_i          (rd_data[StrClear]),
      .mem_wr_req_valid_o(wr_req_valid[StrClear]),
      .mem_wr_req_ready_i(wr_req_ready[StrClear]),
      .mem_wr_req_o      (wr_req[StrClear]),
      .mem_wr_valid_o    (wr_valid[StrClear]),
      .mem_wr_ready_i    (wr_ready[StrClear]),
      .mem_wr_o          (wr_data[StrClear]),
      .mem_wr_rsp_valid_i(wr_rsp_valid[StrClear]),
      .mem_wr_rsp_ready_o(wr_rsp_ready[StrClear]),
      .mem_wr_rsp_i      (wr_rsp[StrClear]),
      .dec_req_valid_o   (dec_req_valid),
      .dec_req_ready_i   (dec_req_ready),
      .dec_req_state_o   (dec_req_state),
      .dec_req_data_o    (dec_req_data),
      .dec_req_tag_o     (dec_req_tag),
      .dec_res_valid_i   (dec_res_valid),
      .dec_res_ready_o   (dec_res_ready),
      .dec_res_block_i   (dec_res_block),
      .dec_res_min_i     (dec_res_min),
      .dec_res_max_i     (dec_res_max),
      .dec_res_tag_i     (dec_res_tag),
      .idle_o            (clear_idle)
  );

  // AXI MANAGER
  cz_axi_mst u_axi_mst (
      .clk_i          (unit_clk[PWR_AXI]),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .rd_o           (rd_data),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_i           (wr_data),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_ready_i (wr_rsp_ready),
      .wr_rsp_o       (wr_rsp),
      .axi_ar_valid_o (axi_ar_valid),
      .axi_ar_ready_i (axi_ar_ready),
      .axi_ar_o       (axi_ar_o),
      .axi_r_valid_i  (axi_r_valid),
      .axi_r_ready_o  (axi_r_ready),
      .axi_r_i        (axi_r_i),
      .axi_aw_valid_o (axi_aw_valid),
      .axi_aw_ready_i (axi_aw_ready),
      .axi_aw_o       (axi_aw_o),
      .axi_w_valid_o  (axi_w_valid),
      .axi_w_ready_i  (axi_w_ready),
      .axi_w_o        (axi_w_o),
      .axi_b_valid_i  (axi_b_valid),
      .axi_b_ready_o  (axi_b_ready),
      .axi_b_i        (axi_b_i),
      .axi_err_valid_o(axi_err_valid),
      .axi_err_o      (axi_err),
      .rd_beat_o      (rd_beat),
      .wr_beat_o      (wr_beat),
      .idle_o         (axi_idle)
  );

  // PERFORMANCE EVENTS
  always_comb begin
    perf_evt = '0;
    perf_evt.tile_in = tile_valid && tile_ready && !tile_i.end_of_draw;
    perf_evt.tile_reject = tile_answer_evt_valid && (tile_answer_evt == HIZ_REJECT);
    perf_evt.tile_accept = tile_answer_evt_valid && (tile_answer_evt == HIZ_ACCEPT);
    perf_evt.tile_fine = tile_answer_evt_valid && (tile_answer_evt == HIZ_FINE);
    perf_evt.packet = pkt_valid && pkt_ready;
    perf_evt.samples_tested = samples_tested;
    perf_evt.samples_passed = samples_passed;
    perf_evt.quad_late = quad_late;
    perf_evt.stall = pkt_valid && !pkt_ready;
  end

  // POWER CONTROLLER
  // Every valid or strobe toward a unit wakes it in the same cycle. Strobes
  // into the command front end need no term, because it runs whenever any
  // other unit runs.
  assign unit_idle[PWR_CMD] = cmd_idle;
  assign unit_idle[PWR_META] = meta_idle;
  assign unit_idle[PWR_HIZ] = hiz_idle;
  assign unit_idle[PWR_TILE] = tile_idle;
  assign unit_idle[PWR_JOIN] = join_idle && sb_idle && export_idle;
  assign unit_idle[PWR_DS] = ds_idle;
  assign unit_idle[PWR_CLEAR] = clear_idle;
  assign unit_idle[PWR_AXI] = axi_idle;

  assign unit_wake[PWR_CMD] = tile_valid_i;
  assign unit_wake[PWR_META] = tile_ctx_valid || widen_valid || evict_valid || mc_upd_valid ||
      mc_maint_valid || rd_valid[StrMeta] || wr_rsp_valid[StrMeta];
  assign unit_wake[PWR_HIZ] = lk_valid || rsvd_valid;
  assign unit_wake[PWR_TILE] = rsv_valid || tc_rd_valid || tc_wr_valid || release_valid ||
      tc_maint_valid || rd_valid[StrTile] || wr_rsp_valid[StrTile] || dec_req_valid;
  assign unit_wake[PWR_JOIN] = job_valid || pkt_valid_i || sh_ret_valid_i;
  assign unit_wake[PWR_DS] = ds_req_valid || tc_rd_data_valid || (|ctx_count_clear);
  assign unit_wake[PWR_CLEAR] = clr_cmd_valid || tc_maint_done || mc_maint_done ||
      rd_valid[StrClear] || wr_rsp_valid[StrClear] || dec_res_valid;
  assign unit_wake[PWR_AXI] = (|rd_req_valid) || (|wr_req_valid) || (|wr_valid) ||
      axi_r_valid_i || axi_b_valid_i;

  cz_pwr u_pwr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .qreq_ni      (qreq_ni),
      .qaccept_no   (qaccept_no),
      .qdeny_o      (qdeny_o),
      .qactive_o    (qactive_o),
      .idle_i       (unit_idle),
      .wake_i       (unit_wake),
      .apb_psel_i   (apb_psel_i),
      .ext_valid_i  (tile_valid_i || pkt_valid_i || sh_ret_valid_i),
      .cmd_pending_i(cmd_pending),
      .draw_open_i  (draw_open),
      .quiesce_o    (quiesce),
      .flush_valid_o(pwr_flush_valid),
      .flush_ready_i(pwr_flush_ready),
      .flush_done_i (pwr_flush_done),
      .unit_clk_o   (unit_clk),
      .clk_en_o     (unit_clk_en),
      .block_idle_o (block_idle)
  );

  // Drain flush
  // The decoder is idle and takes no command while quiesced, so the clear
  // engine's port and its done strobe belong to the drain for that time.
  assign clr_cmd_valid = dec_clr_valid || pwr_flush_valid;
  always_comb begin
    clr_cmd = dec_clr_cmd;
    if (pwr_flush_valid) begin
      clr_cmd = '0;
      clr_cmd.op = CLR_OP_FLUSH;
    end
  end
  assign dec_clr_ready = clr_cmd_ready && !pwr_flush_valid;
  assign pwr_flush_ready = clr_cmd_ready;
  assign dec_clr_done = clr_done && !quiesce;
  assign pwr_flush_done = clr_done && quiesce;

  // CHECKS
  `CZ_ASSERT_KNOWN(top_sh_req_valid_known, sh_req_valid_o)
  `CZ_ASSERT_KNOWN(top_sh_ret_ready_known, sh_ret_ready_o)
  `CZ_ASSERT_KNOWN(top_irq_known, irq)
  `CZ_ASSERT(top_flush_alone, !(dec_clr_valid && pwr_flush_valid))

  // No handshake on either side of a port before it opens
  `CZ_ASSERT(top_closed_apb, !ports_open_q |-> !apb_pready_o && !(apb_psel && apb_penable_i))
  `CZ_ASSERT(top_closed_tile,
             !ports_open_q |-> !(tile_valid_i && tile_ready_o) && !(tile_valid && tile_ready))
  `CZ_ASSERT(top_closed_hiz,
             !ports_open_q |-> !(hiz_valid_o && hiz_ready_i) && !(hiz_valid && hiz_ready))
  `CZ_ASSERT(top_closed_packet,
             !ports_open_q |-> !(pkt_valid_i && pkt_ready_o) && !(pkt_valid && pkt_ready))
  `CZ_ASSERT(top_closed_result,
             !ports_open_q |-> !(res_valid_o && res_ready_i) && !(res_valid && res_ready))
  `CZ_ASSERT(
      top_closed_shader,
      !ports_open_q |-> !(sh_req_valid_o && sh_req_ready_i) && !(sh_req_valid && sh_req_ready) && !(sh_ret_valid_i && sh_ret_ready_o) && !(sh_ret_valid && sh_ret_ready))
  `CZ_ASSERT(
      top_closed_axi_read,
      !ports_open_q |-> !(axi_ar_valid_o && axi_ar_ready_i) && !(axi_ar_valid && axi_ar_ready) && !(axi_r_valid_i && axi_r_ready_o) && !(axi_r_valid && axi_r_ready))
  `CZ_ASSERT(
      top_closed_axi_write,
      !ports_open_q |-> !(axi_aw_valid_o && axi_aw_ready_i) && !(axi_aw_valid && axi_aw_ready) && !(axi_w_valid_o && axi_w_ready_i) && !(axi_w_valid && axi_w_ready) && !(axi_b_valid_i && axi_b_ready_o) && !(axi_b_valid && axi_b_ready))
  `CZ_ASSERT(top_closed_irq, !ports_open_q |-> !irq_o && !qactive_o)
  `CZ_ASSERT(top_quiesced_no_tile, quiesce |-> !tile_ready)
  `CZ_ASSERT(top_quiesced_axi_quiet, !qaccept_no |-> !axi_ar_valid && !axi_aw_valid && !axi_w_valid)
  `CZ_ASSERT(top_gated_no_answer, !unit_clk_en[PWR_HIZ] |-> !hiz_valid)
  `CZ_ASSERT(top_gated_no_result, !unit_clk_en[PWR_DS] |-> !res_valid)
  `CZ_ASSERT(top_decode_clocked, dec_req_valid || dec_res_valid |-> unit_clk_en[PWR_TILE])
  `CZ_ASSERT(top_gated_no_read, !unit_clk_en[PWR_AXI] |-> !axi_ar_valid && !axi_aw_valid)

endmodule
