// Command FIFO, decoder and register file of the front end, with every other input free.
module cz_cmd_errors_formal
  import cz_pkg::*;
(
    input logic clk_i,

    // APB4 requester
    input logic                    apb_psel_i,
    input logic                    apb_penable_i,
    input logic                    apb_pwrite_i,
    input logic [ApbAddrWidth-1:0] apb_paddr_i,
    input logic [            31:0] apb_pwdata_i,

    // Rest of the front end and the block
    input logic                                            quiesce_i,
    input draw_ctx_t [       NumCtx-1:0]                   ctx_i,
    input logic      [       NumCtx-1:0]                   open_i,
    input logic                                            free_valid_i,
    input ctx_t                                            free_index_i,
    input logic                                            ctx_busy_i,
    input logic      [NumQuerySlots-1:0]                   query_active_i,
    input logic      [NumQuerySlots-1:0]                   query_pending_i,
    input logic                                            clr_cmd_ready_i,
    input logic                                            clr_done_i,
    input logic                                            query_done_valid_i,
    input logic      [NumQuerySlots-1:0]                   query_done_i,
    input logic                                            axi_err_valid_i,
    input axi_err_t                                        axi_err_i,
    input logic                                            busy_i,
    input logic      [       NumCtx-1:0]                   ctx_valid_i,
    input logic      [             15:0]                   pwr_status_i,
    input logic      [      NumPerf-1:0][ApbDataWidth-1:0] perf_i
);
  localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1);

  logic rst_ni;
  logic init_q = 1'b1;
  logic setup_q = 1'b0;

  logic pready, pslverr, irq, perf_clear;
  logic [31:0] prdata;
  logic push_valid, push_ready, pop_valid, pop_ready;
  logic [ApbDataWidth-1:0] push_data, pop_data;
  logic [FifoCountWidth-1:0] fifo_count;
  logic err_valid;
  logic [7:0] err_opcode;
  cmd_err_e err_code;
  logic fence_valid;
  logic [ApbDataWidth-1:0] fence_value;
  surface_t surface;
  logic alloc_valid;
  ctx_t alloc_index;
  draw_ctx_t alloc_ctx;
  logic query_begin_valid, query_end_valid;
  logic [QuerySlotWidth-1:0] query_begin_slot, query_end_slot;
  addr_t query_end_addr;
  logic clr_cmd_valid;
  clr_cmd_t clr_cmd;
  logic decode_busy;
  logic overflow;

  // RESET AND APB PHASES
  // Reset is held for the first cycle. Every access phase follows a setup phase.
  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    setup_q <= apb_psel_i && !apb_penable_i;
  end

  assign rst_ni = !init_q;

  always_comb begin
    if (init_q) assume (!apb_psel_i);
    if (apb_psel_i && apb_penable_i) assume (setup_q);
  end

  cz_cmd_apb u_apb (
      .clk_i,
      .rst_ni,
      .apb_psel_i,
      .apb_penable_i,
      .apb_pwrite_i,
      .apb_paddr_i,
      .apb_pwdata_i,
      .apb_pready_o(pready),
      .apb_prdata_o(prdata),
      .apb_pslverr_o(pslverr),
      .irq_o(irq),
      .push_valid_o(push_valid),
      .push_ready_i(push_ready),
      .push_data_o(push_data),
      .fifo_count_i(fifo_count),
      .cmd_err_valid_i(err_valid),
      .cmd_err_opcode_i(err_opcode),
      .cmd_err_code_i(err_code),
      .fence_valid_i(fence_valid),
      .fence_value_i(fence_value),
      .query_done_valid_i,
      .query_done_i,
      .axi_err_valid_i,
      .axi_err_i,
      .busy_i,
      .surface_valid_i(surface.valid),
      .quiesce_i,
      .ctx_busy_i(ctx_valid_i),
      .pwr_status_i,
      .perf_i,
      .perf_clear_o(perf_clear)
  );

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

  cz_cmd_decode u_decode (
      .clk_i,
      .rst_ni,
      .quiesce_i,
      .pop_valid_i(pop_valid),
      .pop_ready_o(pop_ready),
      .pop_data_i(pop_data),
      .fifo_count_i(fifo_count),
      .surface_o(surface),
      .ctx_i,
      .open_i,
      .free_valid_i,
      .free_index_i,
      .ctx_busy_i,
      .alloc_valid_o(alloc_valid),
      .alloc_index_o(alloc_index),
      .alloc_ctx_o(alloc_ctx),
      .query_active_i,
      .query_pending_i,
      .query_begin_valid_o(query_begin_valid),
      .query_begin_slot_o(query_begin_slot),
      .query_end_valid_o(query_end_valid),
      .query_end_slot_o(query_end_slot),
      .query_end_addr_o(query_end_addr),
      .clr_cmd_valid_o(clr_cmd_valid),
      .clr_cmd_ready_i,
      .clr_cmd_o(clr_cmd),
      .clr_done_i,
      .err_valid_o(err_valid),
      .err_opcode_o(err_opcode),
      .err_code_o(err_code),
      .fence_valid_o(fence_valid),
      .fence_value_o(fence_value),
      .busy_o(decode_busy)
  );

  // CHECKS
  assign overflow = apb_psel_i && apb_penable_i && apb_pwrite_i && (apb_paddr_i == RegCmdPush)
      && !push_ready;

  // The FIFO bound makes the second property inductive.
  always_comb begin
    if (rst_ni) begin
      assert (fifo_count <= FifoCountWidth'(CmdFifoDepth));
      assert (!(overflow && err_valid));
    end
  end

  // A push taken in the clock of a decoder error
  always_comb begin
    if (rst_ni) cover (err_valid && push_valid && push_ready);
  end

endmodule
