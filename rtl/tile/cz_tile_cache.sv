// Tile cache: reserved and pinned tile slots in eight depth and stencil banks.
module cz_tile_cache
  import cz_pkg::*;
  import cz_tile_pkg::*;
(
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

    // Lookup stamp and limit toward the metadata cache
    output hist_stamp_t hist_stamp_o,
    output hist_stamp_t hist_limit_o,
    input  hist_stamp_t hist_lookups_i,

    input  logic     rd_valid_i,
    output logic     rd_ready_o,
    input  tc_addr_t rd_addr_i,
    output logic     rd_data_valid_o,
    output tc_word_t rd_data_o,

    input logic     wr_valid_i,
    input tc_addr_t wr_addr_i,
    input tc_word_t wr_data_i,
    input logic     wr_stencil_i,

    input logic  release_valid_i,
    input slot_t release_slot_i,

    output logic      evict_valid_o,
    input  logic      evict_ready_i,
    output meta_upd_t evict_o,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  tc_maint_t maint_i,
    output logic      maint_done_o,

    output logic       mem_rd_req_valid_o,
    input  logic       mem_rd_req_ready_i,
    output mem_req_t   mem_rd_req_o,
    input  logic       mem_rd_valid_i,
    output logic       mem_rd_ready_o,
    input  mem_rdata_t mem_rd_i,
    output logic       mem_wr_req_valid_o,
    input  logic       mem_wr_req_ready_i,
    output mem_req_t   mem_wr_req_o,
    output logic       mem_wr_valid_o,
    input  logic       mem_wr_ready_i,
    output mem_wdata_t mem_wr_o,
    input  logic       mem_wr_rsp_valid_i,
    output logic       mem_wr_rsp_ready_o,
    input  mem_wrsp_t  mem_wr_rsp_i,

    // Decoder requests and results of the clear engine
    input  logic                                          dec_req_valid_i,
    output logic                                          dec_req_ready_o,
    input  blk_state_e                                    dec_req_state_i,
    input  logic       [BlockSamples-1:0][DepthWidth-1:0] dec_req_data_i,
    input  dec_tag_t                                      dec_req_tag_i,
    output logic                                          dec_res_valid_o,
    input  logic                                          dec_res_ready_i,
    output logic       [BlockSamples-1:0][DepthWidth-1:0] dec_res_block_o,
    output depth_t                                        dec_res_min_o,
    output depth_t                                        dec_res_max_o,
    output dec_tag_t                                      dec_res_tag_o,

    output logic [7:0] bank_ce_o,
    output logic       idle_o
);
  `include "cz_assert.svh"

  // ===========================================================================
  // INTERNAL CONNECTIONS
  // ===========================================================================
  logic rd_slot_ready;
  logic rd_space;
  logic rd_accept;

  logic fill_valid;
  logic fill_ready;
  fill_job_t fill_job;
  logic fill_empty;
  logic done_a_valid;
  slot_t done_a_slot;
  logic done_b_valid;
  slot_t done_b_slot;
  logic ferr_valid;
  slot_t ferr_slot;
  block_mask_t ferr_blocks;
  logic ferr_sten;
  logic [MaxSlots-1:0] gather_pending;

  logic ev_valid;
  logic ev_ready;
  evict_job_t ev_job;
  logic ev_empty;
  logic drop;
  tile_index_t lk_tile;
  hist_stamp_t lk_stamp;
  logic lk_check;
  logic lk_wait;
  block_mask_t lk_ovr_blocks;
  block_states_t lk_ovr_states;
  logic lk_ovr_sten;
  logic rsv_leave;
  logic maint_fence;
  logic lookups_quiet;
  logic hist_push;
  logic [HistIdxWidth-1:0] hist_index;
  logic hist_set;
  logic [HistIdxWidth-1:0] hist_set_index;
  block_states_t hist_set_states;
  logic hist_retire;
  logic gat_done_valid;
  slot_t gat_done_slot;

  bank_mask_t gat_req;
  row_t gat_row;
  bank_mask_t gat_grant;
  bank_mask_t gat_rvalid;
  logic [NumBanks-1:0][BankWidth-1:0] gat_depth;
  logic [NumBanks-1:0][StencilBankWidth-1:0] gat_sten;

  bank_mask_t fdw_req;
  row_t fdw_row;
  slice_mask_t fdw_slices;
  logic fdw_sten_we;
  logic [NumBanks-1:0][BankWidth-1:0] fdw_depth;
  logic [NumBanks-1:0][StencilBankWidth-1:0] fdw_sten;
  bank_mask_t fdw_grant;

  bank_mask_t cdw_req;
  row_t cdw_row;
  slice_mask_t cdw_slices;
  logic cdw_sten_we;
  depth_t cdw_value;
  stencil_t cdw_sten_value;
  bank_mask_t cdw_grant;

  logic slots_idle;
  logic banks_idle;
  logic hist_idle;

  msaa_e msaa_q;
  logic bank_traffic;  // bank access offered, taken or in flight

  // Reads wait for the slot's fills and for room in the bank's write buffer
  assign rd_ready_o = rd_slot_ready && rd_space;
  assign rd_accept  = rd_valid_i && rd_ready_o;

  // ===========================================================================
  // SLOT TABLE
  // ===========================================================================
  cz_tile_slots u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .surface_i       (surface_i),
      .rsv_valid_i     (rsv_valid_i),
      .rsv_ready_o     (rsv_ready_o),
      .rsv_i           (rsv_i),
      .rsvd_valid_o    (rsvd_valid_o),
      .rsvd_ready_i    (rsvd_ready_i),
      .rsvd_o          (rsvd_o),
      .rd_slot_i       (rd_addr_i.slot),
      .rd_slot_ready_o (rd_slot_ready),
      .wr_valid_i      (wr_valid_i),
      .wr_slot_i       (wr_addr_i.slot),
      .wr_stencil_i    (wr_stencil_i),
      .release_valid_i (release_valid_i),
      .release_slot_i  (release_slot_i),
      .maint_valid_i   (maint_valid_i),
      .maint_ready_o   (maint_ready_o),
      .maint_i         (maint_i),
      .maint_done_o    (maint_done_o),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready),
      .fill_o          (fill_job),
      .fill_empty_i    (fill_empty),
      .done_a_valid_i  (done_a_valid),
      .done_a_slot_i   (done_a_slot),
      .done_b_valid_i  (done_b_valid),
      .done_b_slot_i   (done_b_slot),
      .ferr_valid_i    (ferr_valid),
      .ferr_slot_i     (ferr_slot),
      .ferr_blocks_i   (ferr_blocks),
      .ferr_sten_i     (ferr_sten),
      .gather_pending_o(gather_pending),
      .gat_done_valid_i(gat_done_valid),
      .gat_done_slot_i (gat_done_slot),
      .evict_valid_o   (ev_valid),
      .evict_ready_i   (ev_ready),
      .evict_o         (ev_job),
      .evict_empty_i   (ev_empty),
      .lk_tile_o       (lk_tile),
      .lk_stamp_o      (lk_stamp),
      .lk_check_o      (lk_check),
      .lk_wait_i       (lk_wait),
      .lk_ovr_blocks_i (lk_ovr_blocks),
      .lk_ovr_states_i (lk_ovr_states),
      .lk_ovr_sten_i   (lk_ovr_sten),
      .drop_o          (drop),
      .leave_o         (rsv_leave),
      .fence_o         (maint_fence),
      .quiet_i         (lookups_quiet),
      .idle_o          (slots_idle)
  );

  // ===========================================================================
  // FILL ENGINE
  // ===========================================================================
  cz_tile_fill u_fill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .surface_i         (surface_i),
      .job_valid_i       (fill_valid),
      .job_ready_o       (fill_ready),
      .job_i             (fill_job),
      .empty_o           (fill_empty),
      .gather_pending_i  (gather_pending),
      .mem_rd_req_valid_o(mem_rd_req_valid_o),
      .mem_rd_req_ready_i(mem_rd_req_ready_i),
      .mem_rd_req_o      (mem_rd_req_o),
      .mem_rd_valid_i    (mem_rd_valid_i),
      .mem_rd_ready_o    (mem_rd_ready_o),
      .mem_rd_i          (mem_rd_i),
      .fdw_req_o         (fdw_req),
      .fdw_row_o         (fdw_row),
      .fdw_slices_o      (fdw_slices),
      .fdw_sten_we_o     (fdw_sten_we),
      .fdw_depth_o       (fdw_depth),
      .fdw_sten_o        (fdw_sten),
      .fdw_grant_i       (fdw_grant),
      .cdw_req_o         (cdw_req),
      .cdw_row_o         (cdw_row),
      .cdw_slices_o      (cdw_slices),
      .cdw_sten_we_o     (cdw_sten_we),
      .cdw_value_o       (cdw_value),
      .cdw_sten_value_o  (cdw_sten_value),
      .cdw_grant_i       (cdw_grant),
      .done_a_valid_o    (done_a_valid),
      .done_a_slot_o     (done_a_slot),
      .done_b_valid_o    (done_b_valid),
      .done_b_slot_o     (done_b_slot),
      .ferr_valid_o      (ferr_valid),
      .ferr_slot_o       (ferr_slot),
      .ferr_blocks_o     (ferr_blocks),
      .ferr_sten_o       (ferr_sten),
      .dec_req_valid_i   (dec_req_valid_i),
      .dec_req_ready_o   (dec_req_ready_o),
      .dec_req_state_i   (dec_req_state_i),
      .dec_req_data_i    (dec_req_data_i),
      .dec_req_tag_i     (dec_req_tag_i),
      .dec_res_valid_o   (dec_res_valid_o),
      .dec_res_ready_i   (dec_res_ready_i),
      .dec_res_block_o   (dec_res_block_o),
      .dec_res_min_o     (dec_res_min_o),
      .dec_res_max_o     (dec_res_max_o),
      .dec_res_tag_o     (dec_res_tag_o)
  );

  // ===========================================================================
  // WRITE-BACK ENGINE
  // ===========================================================================
  cz_tile_evict u_evict (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .surface_i         (surface_i),
      .job_valid_i       (ev_valid),
      .job_ready_o       (ev_ready),
      .job_i             (ev_job),
      .empty_o           (ev_empty),
      .lk_tile_i         (lk_tile),
      .lk_wait_o         (lk_wait),
      .hist_push_o       (hist_push),
      .hist_index_i      (hist_index),
      .hist_set_o        (hist_set),
      .hist_set_index_o  (hist_set_index),
      .hist_set_states_o (hist_set_states),
      .hist_retire_o     (hist_retire),
      .gat_req_o         (gat_req),
      .gat_row_o         (gat_row),
      .gat_grant_i       (gat_grant),
      .gat_rvalid_i      (gat_rvalid),
      .gat_depth_i       (gat_depth),
      .gat_sten_i        (gat_sten),
      .gat_done_valid_o  (gat_done_valid),
      .gat_done_slot_o   (gat_done_slot),
      .mem_wr_req_valid_o(mem_wr_req_valid_o),
      .mem_wr_req_ready_i(mem_wr_req_ready_i),
      .mem_wr_req_o      (mem_wr_req_o),
      .mem_wr_valid_o    (mem_wr_valid_o),
      .mem_wr_ready_i    (mem_wr_ready_i),
      .mem_wr_o          (mem_wr_o),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_ready_o(mem_wr_rsp_ready_o),
      .mem_wr_rsp_i      (mem_wr_rsp_i),
      .evict_valid_o     (evict_valid_o),
      .evict_ready_i     (evict_ready_i),
      .evict_o           (evict_o)
  );

  // ===========================================================================
  // STATE HISTORY
  // ===========================================================================
  cz_tile_hist u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (hist_push),
      .push_tile_i    (ev_job.tile),
      .push_blocks_i  (ev_job.blocks),
      .push_sten_i    (ev_job.sten),
      .push_index_o   (hist_index),
      .set_i          (hist_set),
      .set_index_i    (hist_set_index),
      .set_states_i   (hist_set_states),
      .retire_i       (hist_retire),
      .drop_i         (drop),
      .lk_check_i     (lk_check),
      .lk_tile_i      (lk_tile),
      .lk_stamp_i     (lk_stamp),
      .lk_ovr_blocks_o(lk_ovr_blocks),
      .lk_ovr_states_o(lk_ovr_states),
      .lk_ovr_sten_o  (lk_ovr_sten),
      .leave_i        (rsv_leave),
      .fence_i        (maint_fence),
      .lookups_i      (hist_lookups_i),
      .stamp_o        (hist_stamp_o),
      .limit_o        (hist_limit_o),
      .quiet_o        (lookups_quiet),
      .idle_o         (hist_idle)
  );

  // ===========================================================================
  // BANKS
  // ===========================================================================
  // The bank routing takes the quasi-static MSAA mode from a register to keep
  // surface_i off the timing path to rd_ready_o, since the surface changes only
  // once the cache is flushed and invalidated with no bank traffic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msaa_q <= MSAA_1X;
    end else begin
      msaa_q <= surface_i.msaa;
    end
  end

  cz_tile_banks u_banks (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .msaa_i          (msaa_q),
      .rd_accept_i     (rd_accept),
      .rd_addr_i       (rd_addr_i),
      .rd_space_o      (rd_space),
      .rd_data_valid_o (rd_data_valid_o),
      .rd_data_o       (rd_data_o),
      .wr_valid_i      (wr_valid_i),
      .wr_addr_i       (wr_addr_i),
      .wr_data_i       (wr_data_i),
      .wr_stencil_i    (wr_stencil_i),
      .gat_req_i       (gat_req),
      .gat_row_i       (gat_row),
      .gat_grant_o     (gat_grant),
      .gat_rvalid_o    (gat_rvalid),
      .gat_depth_o     (gat_depth),
      .gat_sten_o      (gat_sten),
      .fdw_req_i       (fdw_req),
      .fdw_row_i       (fdw_row),
      .fdw_slices_i    (fdw_slices),
      .fdw_sten_we_i   (fdw_sten_we),
      .fdw_depth_i     (fdw_depth),
      .fdw_sten_i      (fdw_sten),
      .fdw_grant_o     (fdw_grant),
      .cdw_req_i       (cdw_req),
      .cdw_row_i       (cdw_row),
      .cdw_slices_i    (cdw_slices),
      .cdw_sten_we_i   (cdw_sten_we),
      .cdw_value_i     (cdw_value),
      .cdw_sten_value_i(cdw_sten_value),
      .cdw_grant_o     (cdw_grant),
      .bank_ce_o       (bank_ce_o),
      .idle_o          (banks_idle)
  );

  assign idle_o = slots_idle && fill_empty && ev_empty && banks_idle && hist_idle;

  assign bank_traffic = rd_valid_i || wr_valid_i || (gat_req != '0) || (fdw_req != '0) ||
      (cdw_req != '0) || !banks_idle;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_KNOWN(rd_ready_known, rd_ready_o)
  `CZ_ASSERT_KNOWN(idle_known, idle_o)
  `CZ_ASSERT_KNOWN(maint_done_known, maint_done_o)
  `CZ_ASSERT(read_latency, rd_accept |-> ##TcReadLatency rd_data_valid_o)
  `CZ_ASSERT(msaa_settled, bank_traffic |-> (msaa_q == surface_i.msaa))
  `CZ_COVER(read_stalled_by_fill, rd_valid_i && !rd_slot_ready)
  `CZ_COVER(read_stalled_by_buffer, rd_valid_i && rd_slot_ready && !rd_space)

endmodule
