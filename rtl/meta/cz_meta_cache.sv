// Metadata cache: 32 KiB, 4-way, write-back, in-order lookups with atomic updates.
module cz_meta_cache
  import cz_pkg::*;
  import cz_meta_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the metadata base and the tile counts are used
    /* verilator lint_off UNUSEDSIGNAL */
    input surface_t surface_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      lk_valid_i,
    output logic      lk_ready_o,
    input  tile_ctx_t lk_i,

    output logic       lk_valid_o,
    input  logic       lk_ready_i,
    output tile_meta_t lk_o,

    // Stamp and lookup limit of the tile cache state history
    input  hist_stamp_t hist_stamp_i,
    input  hist_stamp_t hist_limit_i,
    output hist_stamp_t hist_lookups_o,

    input  logic      widen_valid_i,
    output logic      widen_ready_o,
    input  meta_upd_t widen_i,

    input  logic      evict_valid_i,
    output logic      evict_ready_o,
    input  meta_upd_t evict_i,

    input  logic      clrupd_valid_i,
    output logic      clrupd_ready_o,
    input  meta_upd_t clrupd_i,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  maint_op_e maint_i,
    output logic      maint_done_o,

    output logic     mem_rd_req_valid_o,
    input  logic     mem_rd_req_ready_i,
    output mem_req_t mem_rd_req_o,

    input  logic       mem_rd_valid_i,
    output logic       mem_rd_ready_o,
    input  mem_rdata_t mem_rd_i,

    output logic     mem_wr_req_valid_o,
    input  logic     mem_wr_req_ready_i,
    output mem_req_t mem_wr_req_o,

    output logic       mem_wr_valid_o,
    input  logic       mem_wr_ready_i,
    output mem_wdata_t mem_wr_o,

    input  logic      mem_wr_rsp_valid_i,
    output logic      mem_wr_rsp_ready_o,
    input  mem_wrsp_t mem_wr_rsp_i,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned NumUpd = 3;
  localparam int unsigned UpdWiden = 0;
  localparam int unsigned UpdEvict = 1;
  localparam int unsigned UpdClear = 2;

  addr_t meta_base;
  assign meta_base = surface_i.meta_base;

  // ===========================================================================
  // UPDATE ARBITER
  // ===========================================================================
  // Round robin over the three update ports; the handshake order is the order
  // in which updates are applied.
  logic [NumUpd-1:0] upd_valid;
  meta_upd_t [NumUpd-1:0] upd_in;
  logic [1:0] rr_q, rr_d;
  logic [NumUpd-1:0] upd_grant;
  logic upd_any;
  meta_upd_t upd_sel;

  assign upd_valid = {clrupd_valid_i, evict_valid_i, widen_valid_i};
  assign upd_in[UpdWiden] = widen_i;
  assign upd_in[UpdEvict] = evict_i;
  assign upd_in[UpdClear] = clrupd_i;

  always_comb begin
    upd_grant = '0;
    upd_sel   = upd_in[0];
    for (int k = NumUpd - 1; k >= 0; k--) begin
      int unsigned port;
      port = 32'(rr_q) + 32'(k);
      if (port >= NumUpd) port = port - NumUpd;
      if (upd_valid[port]) begin
        upd_grant = '0;
        upd_grant[port] = 1'b1;
        upd_sel = upd_in[port];
      end
    end
    upd_any = |upd_valid;
  end

  // ===========================================================================
  // SLOT ACCEPT
  // ===========================================================================
  logic maint_busy;
  logic accept_open;
  logic lk_room;
  logic hist_credit_q;
  logic tag_in_ready;
  meta_slot_t slot;
  logic slot_valid;
  logic upd_take;

  assign accept_open = tag_in_ready && !maint_valid_i && !maint_busy;
  assign lk_ready_o = accept_open && lk_room && hist_credit_q;
  assign widen_ready_o = accept_open && upd_grant[UpdWiden];
  assign evict_ready_o = accept_open && upd_grant[UpdEvict];
  assign clrupd_ready_o = accept_open && upd_grant[UpdClear];
  assign upd_take = accept_open && upd_any;

  assign slot.lk_valid = lk_valid_i && lk_ready_o;
  assign slot.lk = lk_i;
  assign slot.lk_stamp = hist_stamp_i;
  assign slot.upd_valid = upd_take;
  assign slot.upd = upd_sel;
  assign slot_valid = slot.lk_valid || slot.upd_valid;

  always_comb begin
    rr_d = rr_q;
    if (upd_take) begin
      for (int k = 0; k < NumUpd; k++) begin
        if (upd_grant[k]) rr_d = (k == NumUpd - 1) ? 2'd0 : 2'(k + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rr_q <= '0;
    else rr_q <= rr_d;
  end

  // ===========================================================================
  // LOOKUP CREDIT
  // ===========================================================================
  // A lookup is taken only when its result has a place waiting in the result
  // queue. Otherwise lookups that nobody takes would hold the slot queue and
  // stop the updates behind them, and the HiZ commit and the tile cache wait
  // on those updates before they let more lookups drain.
  localparam int unsigned HeldWidth = $clog2(ResultDepth + 1);

  logic [HeldWidth-1:0] lk_held_q, lk_held_d;
  logic lk_take, lk_done;

  assign lk_room = lk_held_q < HeldWidth'(ResultDepth);
  assign lk_take = lk_valid_i && lk_ready_o;
  assign lk_done = lk_valid_o && lk_ready_i;

  always_comb begin
    lk_held_d = lk_held_q;
    if (lk_take && !lk_done) lk_held_d = lk_held_q + 1'b1;
    if (!lk_take && lk_done) lk_held_d = lk_held_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lk_held_q <= '0;
    else lk_held_q <= lk_held_d;
  end

  // ===========================================================================
  // HISTORY CREDIT
  // ===========================================================================
  // Each lookup takes the tile cache's count of write-back updates as its
  // stamp. It is taken only while the count of lookups before it is within the
  // tile cache's limit, so the history still holds every record its
  // reservation can need. The limit is a clock old when it arrives and this
  // check is registered, so two lookups of slack are kept.
  hist_stamp_t lk_count_q;

  assign hist_lookups_o = lk_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_count_q <= '0;
      hist_credit_q <= 1'b0;
    end else begin
      if (lk_take) lk_count_q <= lk_count_q + 1'b1;
      hist_credit_q <= stamp_le(lk_count_q + hist_stamp_t'(2), hist_limit_i);
    end
  end

  // ===========================================================================
  // TAG PIPELINE
  // ===========================================================================
  logic exec_in_valid, exec_in_ready;
  exec_slot_t exec_in;
  logic alloc_valid, alloc_ready;
  miss_id_t alloc_id;
  miss_alloc_t alloc;
  logic install_valid;
  miss_id_t install_id;
  logic install_wrote;
  set_t install_set;
  way_t install_way;
  logic install_dirty;
  logic write_valid;
  set_t write_set;
  way_t write_way;
  logic clean_valid;
  set_t clean_set;
  way_t clean_way;
  logic invalidate;
  logic tag_read;
  set_t tag_read_set;
  tag_t [MetaWays-1:0] tag_read_data;
  logic [MetaSets-1:0][MetaWays-1:0] line_valid, line_dirty;
  logic tag_idle, exec_idle, miss_idle;
  logic [NumPend-1:0] pend_valid;
  meta_upd_t [NumPend-1:0] pend;

  cz_meta_tag u_tag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (slot_valid),
      .in_ready_o     (tag_in_ready),
      .in_i           (slot),
      .out_valid_o    (exec_in_valid),
      .out_ready_i    (exec_in_ready),
      .out_o          (exec_in),
      .alloc_valid_o  (alloc_valid),
      .alloc_ready_i  (alloc_ready),
      .alloc_id_i     (alloc_id),
      .alloc_o        (alloc),
      .install_valid_i(install_valid),
      .install_set_i  (install_set),
      .install_way_i  (install_way),
      .install_dirty_i(install_dirty),
      .write_valid_i  (write_valid),
      .write_set_i    (write_set),
      .write_way_i    (write_way),
      .clean_valid_i  (clean_valid),
      .clean_set_i    (clean_set),
      .clean_way_i    (clean_way),
      .invalidate_i   (invalidate),
      .tag_read_i     (tag_read),
      .tag_read_set_i (tag_read_set),
      .tag_read_o     (tag_read_data),
      .valid_o        (line_valid),
      .dirty_o        (line_dirty),
      .pend_valid_o   (pend_valid),
      .pend_o         (pend),
      .idle_o         (tag_idle)
  );

  // ===========================================================================
  // DATA ARRAY AND EXECUTION
  // ===========================================================================
  miss_id_t query_id;
  logic query_ready, query_err;
  line_data_t query_data;
  line_t query_victim;
  logic exec_wb_valid, maint_wb_valid, wb_credit;
  wb_t exec_wb, maint_wb;
  logic line_read;
  set_t line_read_set;
  way_t line_read_way;
  line_data_t line_read_data;

  cz_meta_exec u_exec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .meta_base_i     (meta_base),
      .in_valid_i      (exec_in_valid),
      .in_ready_o      (exec_in_ready),
      .in_i            (exec_in),
      .pend_valid_i    (pend_valid),
      .pend_i          (pend),
      .lk_valid_o      (lk_valid_o),
      .lk_ready_i      (lk_ready_i),
      .lk_o            (lk_o),
      .query_id_o      (query_id),
      .query_ready_i   (query_ready),
      .query_err_i     (query_err),
      .query_data_i    (query_data),
      .query_victim_i  (query_victim),
      .install_valid_o (install_valid),
      .install_id_o    (install_id),
      .install_wrote_o (install_wrote),
      .install_set_o   (install_set),
      .install_way_o   (install_way),
      .install_dirty_o (install_dirty),
      .dirty_i         (line_dirty),
      .write_valid_o   (write_valid),
      .write_set_o     (write_set),
      .write_way_o     (write_way),
      .wb_valid_o      (exec_wb_valid),
      .wb_o            (exec_wb),
      .wb_credit_i     (wb_credit),
      .line_read_i     (line_read),
      .line_read_set_i (line_read_set),
      .line_read_way_i (line_read_way),
      .line_read_data_o(line_read_data),
      .idle_o          (exec_idle)
  );

  // ===========================================================================
  // MISS QUEUE AND MEMORY STREAM
  // ===========================================================================
  logic wb_valid;
  wb_t  wb;

  // The walk runs only on an idle cache, so the two sources never push together
  assign wb_valid = exec_wb_valid || maint_wb_valid;
  assign wb = exec_wb_valid ? exec_wb : maint_wb;

  cz_meta_miss u_miss (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .meta_base_i       (meta_base),
      .tiles_x_i         (surface_i.tiles_x),
      .tiles_y_i         (surface_i.tiles_y),
      .layers_i          (surface_i.layers),
      .alloc_valid_i     (alloc_valid),
      .alloc_ready_o     (alloc_ready),
      .alloc_id_o        (alloc_id),
      .alloc_i           (alloc),
      .query_id_i        (query_id),
      .query_ready_o     (query_ready),
      .query_err_o       (query_err),
      .query_data_o      (query_data),
      .query_victim_o    (query_victim),
      .install_valid_i   (install_valid),
      .install_id_i      (install_id),
      .install_wrote_i   (install_wrote),
      .wb_valid_i        (wb_valid),
      .wb_i              (wb),
      .wb_credit_o       (wb_credit),
      .mem_rd_req_valid_o(mem_rd_req_valid_o),
      .mem_rd_req_ready_i(mem_rd_req_ready_i),
      .mem_rd_req_o      (mem_rd_req_o),
      .mem_rd_valid_i    (mem_rd_valid_i),
      .mem_rd_ready_o    (mem_rd_ready_o),
      .mem_rd_i          (mem_rd_i),
      .mem_wr_req_valid_o(mem_wr_req_valid_o),
      .mem_wr_req_ready_i(mem_wr_req_ready_i),
      .mem_wr_req_o      (mem_wr_req_o),
      .mem_wr_valid_o    (mem_wr_valid_o),
      .mem_wr_ready_i    (mem_wr_ready_i),
      .mem_wr_o          (mem_wr_o),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_ready_o(mem_wr_rsp_ready_o),
      .mem_wr_rsp_i      (mem_wr_rsp_i),
      .idle_o            (miss_idle)
  );

  // ===========================================================================
  // MAINTENANCE
  // ===========================================================================
  logic cache_idle;
  assign cache_idle = tag_idle && exec_idle && miss_idle;

  cz_meta_maint u_maint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .meta_base_i     (meta_base),
      .maint_valid_i   (maint_valid_i),
      .maint_ready_o   (maint_ready_o),
      .maint_i         (maint_i),
      .maint_done_o    (maint_done_o),
      .busy_o          (maint_busy),
      .cache_idle_i    (cache_idle),
      .miss_idle_i     (miss_idle),
      .valid_i         (line_valid),
      .dirty_i         (line_dirty),
      .tag_read_o      (tag_read),
      .tag_read_set_o  (tag_read_set),
      .tag_read_i      (tag_read_data),
      .line_read_o     (line_read),
      .line_read_set_o (line_read_set),
      .line_read_way_o (line_read_way),
      .line_read_data_i(line_read_data),
      .clean_valid_o   (clean_valid),
      .clean_set_o     (clean_set),
      .clean_way_o     (clean_way),
      .invalidate_o    (invalidate),
      .wb_valid_o      (maint_wb_valid),
      .wb_o            (maint_wb),
      .wb_credit_i     (wb_credit)
  );

  assign idle_o = cache_idle && !maint_busy;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(lk_out_hs, lk_valid_o, lk_ready_i, lk_o)
  `CZ_ASSERT_HANDSHAKE(rd_req_hs, mem_rd_req_valid_o, mem_rd_req_ready_i, mem_rd_req_o)
  `CZ_ASSERT_HANDSHAKE(wr_req_hs, mem_wr_req_valid_o, mem_wr_req_ready_i, mem_wr_req_o)
  `CZ_ASSERT_HANDSHAKE(wr_data_hs, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)
  `CZ_ASSERT(one_grant, $onehot0(upd_grant))
  `CZ_ASSERT(lk_held_bounded, lk_held_q <= HeldWidth'(ResultDepth))
  `CZ_ASSERT(wb_sources_exclusive, !(exec_wb_valid && maint_wb_valid))
  `CZ_ASSERT(rd_req_aligned, mem_rd_req_valid_o |-> mem_rd_req_o.addr[5:0] == '0)
  `CZ_ASSERT(wr_req_aligned, mem_wr_req_valid_o |-> mem_wr_req_o.addr[5:0] == '0)
  `CZ_ASSERT_KNOWN(lk_ready_known, lk_ready_o)
  `CZ_COVER(lookup_and_update, lk_valid_i && lk_ready_o && upd_take)
  `CZ_COVER(history_credit_held, lk_valid_i && accept_open && lk_room && !hist_credit_q)
  `CZ_COVER(maint_while_traffic, maint_valid_i && (lk_valid_i || upd_any))

endmodule
