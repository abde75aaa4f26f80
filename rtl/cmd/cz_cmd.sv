// Command front end.
module cz_cmd
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [            31:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [            31:0] apb_prdata_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o,

    // Tiles
    input  logic      tile_valid_i,
    output logic      tile_ready_o,
    input  tile_t     tile_i,
    output logic      tile_valid_o,
    input  logic      tile_ready_i,
    output tile_ctx_t tile_o,

    // State for every unit
    output surface_t               surface_o,
    output draw_ctx_t [NumCtx-1:0] ctx_o,

    // Commit and release events
    input logic          tile_commit_valid_i,
    input ctx_t          tile_commit_ctx_i,
    input logic          eod_valid_i,
    input ctx_t          eod_ctx_i,
    input logic          release_valid_i,
    input tile_release_t release_i,

    // Passed-sample counts
    input  logic [NumCtx-1:0][CtxCountWidth-1:0] ctx_count_i,
    output logic [NumCtx-1:0]                    ctx_count_clear_o,

    // Clear and resolve engine
    output logic     clr_cmd_valid_o,
    input  logic     clr_cmd_ready_i,
    output clr_cmd_t clr_cmd_o,
    input  logic     clr_done_i,

    // Memory stream QUERY
    output logic       qry_rd_req_valid_o,
    input  logic       qry_rd_req_ready_i,
    output mem_req_t   qry_rd_req_o,
    input  logic       qry_rd_valid_i,
    output logic       qry_rd_ready_o,
    input  mem_rdata_t qry_rd_i,
    output logic       qry_wr_req_valid_o,
    input  logic       qry_wr_req_ready_i,
    output mem_req_t   qry_wr_req_o,
    output logic       qry_wr_valid_o,
    input  logic       qry_wr_ready_i,
    output mem_wdata_t qry_wr_o,
    input  logic       qry_wr_rsp_valid_i,
    output logic       qry_wr_rsp_ready_o,
    input  mem_wrsp_t  qry_wr_rsp_i,

    // AXI errors and traffic
    input logic                       axi_err_valid_i,
    input axi_err_t                   axi_err_i,
    input logic      [NumStreams-1:0] axi_rd_beat_i,
    input logic      [NumStreams-1:0] axi_wr_beat_i,
    input perf_evt_t                  perf_evt_i,

    // Power and Q-channel
    input  logic        quiesce_i,
    output logic        cmd_pending_o,
    output logic        draw_open_o,
    input  logic [15:0] pwr_status_i,
    input  logic        block_idle_i,   // every unit idle, this one included
    output logic        idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);

  logic push_valid;
  logic push_ready;
  logic [ApbDataWidth-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [ApbDataWidth-1:0] pop_data;
  logic [FifoCountWidth-1:0] fifo_count;

  logic err_valid;
  logic [7:0] err_opcode;
  cmd_err_e err_code;
  logic fence_valid;
  logic [ApbDataWidth-1:0] fence_value;
  logic decode_busy;

  logic alloc_valid;
  ctx_t alloc_index;
  draw_ctx_t alloc_ctx;
  logic close_valid;
  ctx_t close_index;
  logic [NumCtx-1:0] open;
  logic free_valid;
  ctx_t free_index;
  logic ctx_busy;
  logic retire_valid;
  logic [NumQuerySlots-1:0] retire_mask;
  logic [CtxCountWidth-1:0] retire_count;
  logic tile_idle;

  logic query_begin_valid;
  logic [QuerySlotWidth-1:0] query_begin_slot;
  logic query_end_valid;
  logic [QuerySlotWidth-1:0] query_end_slot;
  addr_t query_end_addr;
  logic [NumQuerySlots-1:0] query_active;
  logic [NumQuerySlots-1:0] query_pending;
  logic [NumQuerySlots-1:0] query_done;
  logic query_done_valid;
  logic query_idle;

  logic [NumPerf-1:0][ApbDataWidth-1:0] perf_count;
  logic perf_clear;
  logic busy_d, busy_q;

  // REGISTERS
  cz_cmd_apb u_apb (
      .clk_i,
      .rst_ni,
      .apb_psel_i,
      .apb_penable_i,
      .apb_pwrite_i,
      .apb_paddr_i,
      .apb_pwdata_i,
      .apb_pready_o,
      .apb_prdata_o,
      .apb_pslverr_o,
      .irq_o,
      .push_valid_o(push_valid),
      .push_ready_i(push_ready),
      .push_data_o(push_data),
      .fifo_count_i(fifo_count),
      .cmd_err_valid_i(err_valid),
      .cmd_err_opcode_i(err_opcode),
      .cmd_err_code_i(err_code),
      .fence_valid_i(fence_valid),
      .fence_value_i(fence_value),
      .query_done_valid_i(query_done_valid),
      .query_done_i(query_done),
      .axi_err_valid_i,
      .axi_err_i,
      .busy_i(busy_q),
      .surface_valid_i(surface_o.valid),
      .quiesce_i,
      .ctx_busy_i(ctx_valid_bits(ctx_o)),
      .pwr_status_i,
      .perf_i(perf_count),
      .perf_clear_o(perf_clear)
  );

  // COMMAND FIFO
  cz_fifo #(
      .Width(ApbDataWidth),
      .Depth(CmdFifoDepth)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .flush_i(1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i(push_data),
      .pop_valid_o(pop_valid),
      .pop_ready_i(pop_ready),
      .pop_data_o(pop_data),
      .count_o(fifo_count)
  );

  // DECODER
  cz_cmd_decode u_decode (
      .clk_i,
      .rst_ni,
      .quiesce_i,
      .pop_valid_i(pop_valid),
      .pop_ready_o(pop_ready),
      .pop_data_i(pop_data),
      .fifo_count_i(fifo_count),
      .surface_o,
      .ctx_i(ctx_o),
      .open_i(open),
      .free_valid_i(free_valid),
      .free_index_i(free_index),
      .ctx_busy_i(ctx_busy),
      .alloc_valid_o(alloc_valid),
      .alloc_index_o(alloc_index),
      .alloc_ctx_o(alloc_ctx),
      .query_active_i(query_active),
      .query_pending_i(query_pending),
      .query_begin_valid_o(query_begin_valid),
      .query_begin_slot_o(query_begin_slot),
      .query_end_valid_o(query_end_valid),
      .query_end_slot_o(query_end_slot),
      .query_end_addr_o(query_end_addr),
      .clr_cmd_valid_o,
      .clr_cmd_ready_i,
      .clr_cmd_o,
      .clr_done_i,
      .err_valid_o(err_valid),
      .err_opcode_o(err_opcode),
      .err_code_o(err_code),
      .fence_valid_o(fence_valid),
      .fence_value_o(fence_value),
      .busy_o(decode_busy)
  );

  // CONTEXTS
  cz_cmd_ctx u_ctx (
      .clk_i,
      .rst_ni,
      .alloc_valid_i(alloc_valid),
      .alloc_index_i(alloc_index),
      .alloc_ctx_i(alloc_ctx),
      .close_valid_i(close_valid),
      .close_index_i(close_index),
      .tile_commit_valid_i,
      .tile_commit_ctx_i,
      .eod_valid_i,
      .eod_ctx_i,
      .release_valid_i,
      .release_i,
      .ctx_count_i,
      .ctx_count_clear_o,
      .ctx_o,
      .open_o(open),
      .free_valid_o(free_valid),
      .free_index_o(free_index),
      .busy_o(ctx_busy),
      .retire_valid_o(retire_valid),
      .retire_mask_o(retire_mask),
      .retire_count_o(retire_count)
  );

  // TILE MAP
  cz_cmd_tile u_tile (
      .clk_i,
      .rst_ni,
      .tiles_x_i(surface_o.tiles_x),
      .tiles_y_i(surface_o.tiles_y),
      .ctx_i(ctx_o),
      .open_i(open),
      .quiesce_i,
      .tile_valid_i,
      .tile_ready_o,
      .tile_i,
      .close_valid_o(close_valid),
      .close_index_o(close_index),
      .tile_valid_o,
      .tile_ready_i,
      .tile_o,
      .idle_o(tile_idle)
  );

  // QUERIES
  cz_cmd_query u_query (
      .clk_i,
      .rst_ni,
      .begin_valid_i(query_begin_valid),
      .begin_slot_i(query_begin_slot),
      .end_valid_i(query_end_valid),
      .end_slot_i(query_end_slot),
      .end_addr_i(query_end_addr),
      .active_o(query_active),
      .pending_o(query_pending),
      .ctx_i(ctx_o),
      .retire_valid_i(retire_valid),
      .retire_mask_i(retire_mask),
      .retire_count_i(retire_count),
      .qry_rd_req_valid_o,
      .qry_rd_req_ready_i,
      .qry_rd_req_o,
      .qry_rd_valid_i,
      .qry_rd_ready_o,
      .qry_rd_i,
      .qry_wr_req_valid_o,
      .qry_wr_req_ready_i,
      .qry_wr_req_o,
      .qry_wr_valid_o,
      .qry_wr_ready_i,
      .qry_wr_o,
      .qry_wr_rsp_valid_i,
      .qry_wr_rsp_ready_o,
      .qry_wr_rsp_i,
      .done_o(query_done),
      .done_valid_o(query_done_valid),
      .idle_o(query_idle)
  );

  // PERFORMANCE COUNTERS
  cz_cmd_perf u_perf (
      .clk_i,
      .rst_ni,
      .perf_evt_i,
      .busy_i (busy_q),
      .axi_rd_beat_i,
      .axi_wr_beat_i,
      .clear_i(perf_clear),
      .count_o(perf_count)
  );

  // STATUS
  function automatic logic [NumCtx-1:0] ctx_valid_bits(draw_ctx_t [NumCtx-1:0] ctx);
    logic [NumCtx-1:0] bits;
    for (int c = 0; c < NumCtx; c++) bits[c] = ctx[c].valid;
    return bits;
  endfunction

  assign cmd_pending_o = pop_valid || decode_busy;
  assign draw_open_o = |open;
  // Words held in the FIFO while quiesced are not work, so the unit can be
  // gated with them. The decoder is never busy then.
  assign idle_o = !decode_busy && (!pop_valid || quiesce_i) && !ctx_busy && tile_idle && query_idle;

  // The idle AND spans the whole block, so it is registered before the
  // register read mux and the busy counter.
  assign busy_d = !block_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else busy_q <= busy_d;
  end

  // PSTRB and PPROT are not decoded, because every write writes the whole register.
  logic unused_apb;
  assign unused_apb = ^{apb_pstrb_i, apb_pprot_i};

  // CHECKS
  `CZ_ASSERT_KNOWN(cmd_idle_known, idle_o)
  `CZ_ASSERT_KNOWN(cmd_block_idle_known, block_idle_i)
  `CZ_ASSERT(cmd_block_idle_own, block_idle_i |-> idle_o)
  `CZ_ASSERT(cmd_idle_no_output,
             idle_o |-> !tile_valid_o && !clr_cmd_valid_o && !qry_wr_req_valid_o)
  `CZ_ASSERT(cmd_open_when_drawing, draw_open_o |-> ctx_busy)
  `CZ_COVER(cmd_cover_quiesce_tile, quiesce_i && tile_valid_i)

endmodule
