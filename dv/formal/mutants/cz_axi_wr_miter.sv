// AXI write side beside a copy with a changed reset value, for an induction proof of equivalence.
module cz_axi_wr_miter
  import cz_pkg::*;
  import cz_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [    NumStreams-1:0] wr_req_valid_i,
    input mem_req_t   [    NumStreams-1:0] wr_req_i,
    input logic       [    NumStreams-1:0] wr_valid_i,
    input mem_wdata_t [    NumStreams-1:0] wr_i,
    input logic       [    NumStreams-1:0] wr_rsp_ready_i,
    input logic                            aw_ready_i,
    input logic                            w_ready_i,
    input logic                            b_valid_i,
    input axi_b_t                          b_i,
    input logic       [ ReqQueueDepth-1:0] arq_valid_i,
    input ar_burst_t  [ ReqQueueDepth-1:0] arq_i,
    input logic                            err_ready_i
);

  typedef struct packed {
    logic [NumStreams-1:0] wr_req_ready;
    logic [NumStreams-1:0] wr_ready;
    logic [NumStreams-1:0] wr_rsp_valid;
    mem_wrsp_t [NumStreams-1:0] wr_rsp;
    logic aw_valid;
    axi_ax_t aw;
    logic w_valid;
    axi_w_t w;
    logic b_ready;
    logic [AxiMaxWrites-1:0] wtab_valid;
    wr_entry_t [AxiMaxWrites-1:0] wtab;
    logic [NumStreams-1:0][ReqQueueDepth-1:0] wq_valid;
    burst_req_t [NumStreams-1:0][ReqQueueDepth-1:0] wq;
    logic err_valid;
    axi_err_t err;
    logic [NumStreams-1:0] wr_beat;
    logic idle;
  } view_t;

  view_t gold, gate;

  // Inputs, reset included, are free in every cycle and shared by both copies
  cz_axi_wr u_gold (
      .clk_i,
      .rst_ni,
      .wr_req_valid_i,
      .wr_req_ready_o(gold.wr_req_ready),
      .wr_req_i,
      .wr_valid_i,
      .wr_ready_o    (gold.wr_ready),
      .wr_i,
      .wr_rsp_valid_o(gold.wr_rsp_valid),
      .wr_rsp_ready_i,
      .wr_rsp_o      (gold.wr_rsp),
      .aw_valid_o    (gold.aw_valid),
      .aw_ready_i,
      .aw_o          (gold.aw),
      .w_valid_o     (gold.w_valid),
      .w_ready_i,
      .w_o           (gold.w),
      .b_valid_i,
      .b_ready_o     (gold.b_ready),
      .b_i,
      .arq_valid_i,
      .arq_i,
      .wtab_valid_o  (gold.wtab_valid),
      .wtab_o        (gold.wtab),
      .wq_valid_o    (gold.wq_valid),
      .wq_o          (gold.wq),
      .err_valid_o   (gold.err_valid),
      .err_ready_i,
      .err_o         (gold.err),
      .wr_beat_o     (gold.wr_beat),
      .idle_o        (gold.idle)
  );

  cz_axi_wr_gate u_gate (
      .clk_i,
      .rst_ni,
      .wr_req_valid_i,
      .wr_req_ready_o(gate.wr_req_ready),
      .wr_req_i,
      .wr_valid_i,
      .wr_ready_o    (gate.wr_ready),
      .wr_i,
      .wr_rsp_valid_o(gate.wr_rsp_valid),
      .wr_rsp_ready_i,
      .wr_rsp_o      (gate.wr_rsp),
      .aw_valid_o    (gate.aw_valid),
      .aw_ready_i,
      .aw_o          (gate.aw),
      .w_valid_o     (gate.w_valid),
      .w_ready_i,
      .w_o           (gate.w),
      .b_valid_i,
      .b_ready_o     (gate.b_ready),
      .b_i,
      .arq_valid_i,
      .arq_i,
      .wtab_valid_o  (gate.wtab_valid),
      .wtab_o        (gate.wtab),
      .wq_valid_o    (gate.wq_valid),
      .wq_o          (gate.wq),
      .err_valid_o   (gate.err_valid),
      .err_ready_i,
      .err_o         (gate.err),
      .wr_beat_o     (gate.wr_beat),
      .idle_o        (gate.idle)
  );

  // ===========================================================================
  // STATE OF BOTH COPIES
  // ===========================================================================
  // Every flop of the write side except the open burst's stream, which must
  // match only while a burst is open. Storage without reset starts with the
  // same contents in both copies, and the first cycle is in reset.
  `define CZ_FIFO_STATE(inst) \
      {inst.count_q, inst.g_flop.rd_ptr_q, inst.g_flop.wr_ptr_q, inst.g_flop.mem_q}

  function automatic logic same_state();
    logic same;
    same = (u_gold.open_valid_q == u_gate.open_valid_q)
        && (u_gold.open_slot_q == u_gate.open_slot_q)
        && (u_gold.open_range_q == u_gate.open_range_q)
        && (u_gold.open_len_q == u_gate.open_len_q)
        && (u_gold.open_count_q == u_gate.open_count_q)
        && (u_gold.open_next_q == u_gate.open_next_q)
        && (u_gold.last_grant_q == u_gate.last_grant_q)
        && (u_gold.w_beat_q == u_gate.w_beat_q)
        && (u_gold.pend_q == u_gate.pend_q)
        && (u_gold.pend_err_q == u_gate.pend_err_q)
        && (u_gold.err_valid_q == u_gate.err_valid_q)
        && (u_gold.err_q == u_gate.err_q)
        && (u_gold.u_wtab.valid_q == u_gate.u_wtab.valid_q)
        && (u_gold.u_wtab.count_q == u_gate.u_wtab.count_q)
        && (u_gold.u_wtab.entry_q == u_gate.u_wtab.entry_q)
        && (`CZ_FIFO_STATE(u_gold.u_aw_fifo) == `CZ_FIFO_STATE(u_gate.u_aw_fifo))
        && (`CZ_FIFO_STATE(u_gold.u_w_seq) == `CZ_FIFO_STATE(u_gate.u_w_seq))
        && (`CZ_FIFO_STATE(u_gold.u_w_out) == `CZ_FIFO_STATE(u_gate.u_w_out))
        && (`CZ_FIFO_STATE(u_gold.u_b_fifo) == `CZ_FIFO_STATE(u_gate.u_b_fifo))
        && (`CZ_FIFO_STATE(u_gold.g_rsp[0].u_b_rec) == `CZ_FIFO_STATE(u_gate.g_rsp[0].u_b_rec))
        && (`CZ_FIFO_STATE(u_gold.g_rsp[1].u_b_rec) == `CZ_FIFO_STATE(u_gate.g_rsp[1].u_b_rec))
        && (`CZ_FIFO_STATE(u_gold.g_rsp[2].u_b_rec) == `CZ_FIFO_STATE(u_gate.g_rsp[2].u_b_rec))
        && (`CZ_FIFO_STATE(u_gold.g_rsp[3].u_b_rec) == `CZ_FIFO_STATE(u_gate.g_rsp[3].u_b_rec))
        && (u_gold.g_queue[0].u_queue.count_q == u_gate.g_queue[0].u_queue.count_q)
        && (u_gold.g_queue[1].u_queue.count_q == u_gate.g_queue[1].u_queue.count_q)
        && (u_gold.g_queue[2].u_queue.count_q == u_gate.g_queue[2].u_queue.count_q)
        && (u_gold.g_queue[3].u_queue.count_q == u_gate.g_queue[3].u_queue.count_q)
        && (u_gold.g_queue[0].u_queue.entry_q == u_gate.g_queue[0].u_queue.entry_q)
        && (u_gold.g_queue[1].u_queue.entry_q == u_gate.g_queue[1].u_queue.entry_q)
        && (u_gold.g_queue[2].u_queue.entry_q == u_gate.g_queue[2].u_queue.entry_q)
        && (u_gold.g_queue[3].u_queue.entry_q == u_gate.g_queue[3].u_queue.entry_q);
    return same;
  endfunction

  function automatic logic same_storage();
    return (u_gold.u_wtab.entry_q == u_gate.u_wtab.entry_q)
        && (u_gold.u_aw_fifo.g_flop.mem_q == u_gate.u_aw_fifo.g_flop.mem_q)
        && (u_gold.u_w_seq.g_flop.mem_q == u_gate.u_w_seq.g_flop.mem_q)
        && (u_gold.u_w_out.g_flop.mem_q == u_gate.u_w_out.g_flop.mem_q)
        && (u_gold.u_b_fifo.g_flop.mem_q == u_gate.u_b_fifo.g_flop.mem_q)
        && (u_gold.g_rsp[0].u_b_rec.g_flop.mem_q == u_gate.g_rsp[0].u_b_rec.g_flop.mem_q)
        && (u_gold.g_rsp[1].u_b_rec.g_flop.mem_q == u_gate.g_rsp[1].u_b_rec.g_flop.mem_q)
        && (u_gold.g_rsp[2].u_b_rec.g_flop.mem_q == u_gate.g_rsp[2].u_b_rec.g_flop.mem_q)
        && (u_gold.g_rsp[3].u_b_rec.g_flop.mem_q == u_gate.g_rsp[3].u_b_rec.g_flop.mem_q)
        && (u_gold.g_queue[0].u_queue.entry_q == u_gate.g_queue[0].u_queue.entry_q)
        && (u_gold.g_queue[1].u_queue.entry_q == u_gate.g_queue[1].u_queue.entry_q)
        && (u_gold.g_queue[2].u_queue.entry_q == u_gate.g_queue[2].u_queue.entry_q)
        && (u_gold.g_queue[3].u_queue.entry_q == u_gate.g_queue[3].u_queue.entry_q);
  endfunction
  `undef CZ_FIFO_STATE

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (same_storage());
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      assert (gold == gate);
      assert (same_state());
      assert (!u_gold.open_valid_q || (u_gold.open_stream_q == u_gate.open_stream_q));
    end
  end

endmodule
