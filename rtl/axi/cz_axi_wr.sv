// Write side of the AXI manager: hazard guard, coalescing, W sequencing and responses.
module cz_axi_wr
  import cz_pkg::*;
  import cz_axi_pkg::*;
#(
    parameter  int unsigned MaxWrites   = AxiMaxWrites,
    localparam int unsigned WrSlotWidth = $clog2(MaxWrites)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stream requests, data and responses
    input  logic       [NumStreams-1:0] wr_req_valid_i,
    output logic       [NumStreams-1:0] wr_req_ready_o,
    input  mem_req_t   [NumStreams-1:0] wr_req_i,
    input  logic       [NumStreams-1:0] wr_valid_i,
    output logic       [NumStreams-1:0] wr_ready_o,
    input  mem_wdata_t [NumStreams-1:0] wr_i,
    output logic       [NumStreams-1:0] wr_rsp_valid_o,
    input  logic       [NumStreams-1:0] wr_rsp_ready_i,
    output mem_wrsp_t  [NumStreams-1:0] wr_rsp_o,

    // AXI write channels
    output logic    aw_valid_o,
    input  logic    aw_ready_i,
    output axi_ax_t aw_o,
    output logic    w_valid_o,
    input  logic    w_ready_i,
    output axi_w_t  w_o,
    input  logic    b_valid_i,
    output logic    b_ready_o,
    input  axi_b_t  b_i,

    // Reads waiting for AR, which a new write must not pass
    input logic      [ReqQueueDepth-1:0] arq_valid_i,
    input ar_burst_t [ReqQueueDepth-1:0] arq_i,

    // Writes seen by the read guard
    output logic       [ MaxWrites-1:0]                    wtab_valid_o,
    output wr_entry_t  [ MaxWrites-1:0]                    wtab_o,
    output logic       [NumStreams-1:0][ReqQueueDepth-1:0] wq_valid_o,
    output burst_req_t [NumStreams-1:0][ReqQueueDepth-1:0] wq_o,

    // Failed write bursts, held until the shared error port is free
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output axi_err_t err_o,

    output logic [NumStreams-1:0] wr_beat_o,
    output logic                  idle_o
);
  `include "cz_assert.svh"

  typedef struct packed {
    stream_idx_t stream;
    addr_t addr;
    logic [BurstLenWidth-1:0] len;
  } aw_entry_t;

  typedef struct packed {
    stream_idx_t stream;
    logic [BurstLenWidth-1:0] len;
  } w_entry_t;

  // Burst waiting for its response: table slot and requests merged into it
  typedef struct packed {
    logic [WrSlotWidth-1:0] slot;
    logic [BurstCountWidth-1:0] count;
  } b_entry_t;

  // ===========================================================================
  // STREAM QUEUES AND HAZARD GUARD
  // ===========================================================================
  logic [NumStreams-1:0] head_valid;
  burst_req_t [NumStreams-1:0] head;
  logic [NumStreams-1:0] hazard;
  logic [NumStreams-1:0] pop;
  logic tab_full;
  logic [WrSlotWidth-1:0] tab_free_slot;
  logic tab_empty;

  for (genvar s = 0; s < NumStreams; s++) begin : g_queue
    cz_axi_req_q #(
        .Width($bits(burst_req_t))
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_valid_i (wr_req_valid_i[s]),
        .push_ready_o (wr_req_ready_o[s]),
        .push_data_i  (burst_of(wr_req_i[s])),
        .pop_valid_o  (head_valid[s]),
        .pop_ready_i  (pop[s]),
        .pop_data_o   (head[s]),
        .entry_valid_o(wq_valid_o[s]),
        .entry_o      (wq_o[s])
    );

    // Writes of other streams only, because one ID keeps its own order. Reads
    // already decided but not yet on AR hold the write back.
    always_comb begin
      hazard[s] = 1'b0;
      for (int slot = 0; slot < MaxWrites; slot++) begin
        if (wtab_valid_o[slot] && (wtab_o[slot].stream != StreamIdxWidth'(s)) && range_overlap(
                head[s].range, wtab_o[slot].range
            )) begin
          hazard[s] = 1'b1;
        end
      end
      for (int entry = 0; entry < ReqQueueDepth; entry++) begin
        if (arq_valid_i[entry] && range_overlap(head[s].range, arq_i[entry].burst.range)) begin
          hazard[s] = 1'b1;
        end
      end
    end

    `CZ_ASSERT(wr_req_len_range, wr_req_valid_i[s] |-> wr_req_i[s].len < 8'd16)
    `CZ_ASSERT(wr_req_aligned, wr_req_valid_i[s] |-> wr_req_i[s].addr[BeatLsb-1:0] == '0)
    `CZ_ASSERT(
        wr_req_in_page,
        wr_req_valid_i[s] |-> 8'(wr_req_i[s].addr[PageLsb-1:BeatLsb]) + wr_req_i[s].len < 8'd128)
  end

  // ===========================================================================
  // OPEN BURST: MERGE, CLOSE, OPEN
  // ===========================================================================
  logic open_valid_d, open_valid_q;
  stream_idx_t open_stream_d, open_stream_q;
  logic [WrSlotWidth-1:0] open_slot_d, open_slot_q;
  line_range_t open_range_d, open_range_q;
  logic [BurstLenWidth-1:0] open_len_d, open_len_q;
  logic [BurstCountWidth-1:0] open_count_d, open_count_q;
  logic [BeatIdxWidth:0] open_next_d, open_next_q;  // next beat in the page, 128 at its end
  stream_idx_t last_grant_d, last_grant_q;

  burst_req_t merge_head;
  logic merge;
  logic close_ready;
  logic close;
  logic [NumStreams-1:0] eligible;
  stream_idx_t grant_idx;
  logic open_new;
  logic aw_push_ready, w_push_ready;
  logic [NumStreams-1:0] b_push_ready;
  aw_entry_t aw_push;
  w_entry_t w_push;
  b_entry_t b_push;
  wr_entry_t alloc_entry;

  assign merge_head = head[open_stream_q];
  assign merge = open_valid_q && head_valid[open_stream_q] && !hazard[open_stream_q]
      && (merge_head.range.page == open_range_q.page)
      && ({1'b0, merge_head.range.first_beat} == open_next_q)
      && (({1'b0, open_len_q} + {1'b0, merge_head.len}) < 5'd15);

  assign close_ready = aw_push_ready && w_push_ready && b_push_ready[open_stream_q];
  assign close = open_valid_q && !merge && close_ready;

  // Round robin for a new burst
  for (genvar s = 0; s < NumStreams; s++) begin : g_eligible
    assign eligible[s] = head_valid[s] && !hazard[s];
  end

  always_comb begin
    grant_idx = last_grant_q;
    for (int step = NumStreams; step >= 1; step--) begin
      if (eligible[StreamIdxWidth'(last_grant_q+StreamIdxWidth'(step))]) begin
        grant_idx = StreamIdxWidth'(last_grant_q + StreamIdxWidth'(step));
      end
    end
  end

  assign open_new = !merge && (|eligible) && !tab_full && (!open_valid_q || close);
  assign last_grant_d = open_new ? grant_idx : last_grant_q;

  always_comb begin
    pop = '0;
    if (merge) pop[open_stream_q] = 1'b1;
    if (open_new) pop[grant_idx] = 1'b1;
  end

  always_comb begin
    open_valid_d  = open_valid_q;
    open_stream_d = open_stream_q;
    open_slot_d   = open_slot_q;
    open_range_d  = open_range_q;
    open_len_d    = open_len_q;
    open_count_d  = open_count_q;
    open_next_d   = open_next_q;
    if (close) open_valid_d = 1'b0;
    if (merge) begin
      open_range_d.last_line = merge_head.range.last_line;
      open_len_d = open_len_q + merge_head.len + 1'b1;
      open_count_d = open_count_q + 1'b1;
      open_next_d = open_next_q + (BeatIdxWidth + 1)'(merge_head.len) + 1'b1;
    end
    if (open_new) begin
      open_valid_d = 1'b1;
      open_stream_d = grant_idx;
      open_slot_d = tab_free_slot;
      open_range_d = head[grant_idx].range;
      open_len_d = head[grant_idx].len;
      open_count_d = BurstCountWidth'(1);
      open_next_d = {1'b0, head[grant_idx].range.first_beat}
          + (BeatIdxWidth + 1)'(head[grant_idx].len) + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q  <= 1'b0;
      open_stream_q <= '0;
      open_slot_q   <= '0;
      open_range_q  <= '0;
      open_len_q    <= '0;
      open_count_q  <= '0;
      open_next_q   <= '0;
      last_grant_q  <= '0;
    end else begin
      open_valid_q  <= open_valid_d;
      open_stream_q <= open_stream_d;
      open_slot_q   <= open_slot_d;
      open_range_q  <= open_range_d;
      open_len_q    <= open_len_d;
      open_count_q  <= open_count_d;
      open_next_q   <= open_next_d;
      last_grant_q  <= last_grant_d;
    end
  end

  // ===========================================================================
  // OUTSTANDING WRITE TABLE
  // ===========================================================================
  logic b_pop;
  logic [WrSlotWidth-1:0] b_slot;

  assign alloc_entry.stream = grant_idx;
  assign alloc_entry.range  = head[grant_idx].range;

  cz_axi_wtab #(
      .MaxWrites(MaxWrites)
  ) u_wtab (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_i           (open_new),
      .alloc_entry_i     (alloc_entry),
      .full_o            (tab_full),
      .free_slot_o       (tab_free_slot),
      .extend_i          (merge),
      .extend_slot_i     (open_slot_q),
      .extend_last_line_i(merge_head.range.last_line),
      .release_i         (b_pop),
      .release_slot_i    (b_slot),
      .valid_o           (wtab_valid_o),
      .entry_o           (wtab_o),
      .empty_o           (tab_empty)
  );

  // ===========================================================================
  // AW ISSUE
  // ===========================================================================
  logic aw_fifo_valid;
  aw_entry_t aw_head;
  // FIFO fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] aw_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign aw_push.stream = open_stream_q;
  assign aw_push.addr = range_addr(open_range_q);
  assign aw_push.len = open_len_q;

  cz_fifo #(
      .Width($bits(aw_entry_t)),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(close),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_push),
      .pop_valid_o (aw_fifo_valid),
      .pop_ready_i (aw_ready_i),
      .pop_data_o  (aw_head),
      .count_o     (aw_fifo_count)
  );

  assign aw_valid_o = aw_fifo_valid;
  always_comb begin
    aw_o = '0;
    aw_o.id = AxiIdWidth'(aw_head.stream);
    aw_o.addr = aw_head.addr;
    aw_o.len = 8'(aw_head.len);
    aw_o.size = AxiSize32B;
    aw_o.burst = AxiBurstIncr;
    aw_o.cache = 4'b0011;
  end

  // ===========================================================================
  // W SEQUENCING
  // ===========================================================================
  // Bursts leave in close order, which is the AW order. W data of a burst can
  // go out before its AW handshake.
  logic w_seq_valid;
  w_entry_t w_seq_head;
  // FIFO fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MaxWrites+1)-1:0] w_seq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BurstLenWidth-1:0] w_beat_d, w_beat_q;
  logic w_out_ready;
  logic w_push_beat;
  logic w_burst_end;
  axi_w_t w_beat;
  // FIFO fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] w_out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_push.stream = open_stream_q;
  assign w_push.len = open_len_q;

  cz_fifo #(
      .Width($bits(w_entry_t)),
      .Depth(MaxWrites)
  ) u_w_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(close),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push),
      .pop_valid_o (w_seq_valid),
      .pop_ready_i (w_push_beat && w_burst_end),
      .pop_data_o  (w_seq_head),
      .count_o     (w_seq_count)
  );

  for (genvar s = 0; s < NumStreams; s++) begin : g_w_ready
    assign wr_ready_o[s] = w_seq_valid && (w_seq_head.stream == StreamIdxWidth'(s)) && w_out_ready;
    assign wr_beat_o[s]  = wr_valid_i[s] && wr_ready_o[s];
  end

  assign w_push_beat = wr_valid_i[w_seq_head.stream] && wr_ready_o[w_seq_head.stream];
  assign w_burst_end = (w_beat_q == w_seq_head.len);
  assign w_beat_d = !w_push_beat ? w_beat_q : (w_burst_end ? '0 : w_beat_q + 1'b1);

  assign w_beat.data = wr_i[w_seq_head.stream].data;
  assign w_beat.strb = wr_i[w_seq_head.stream].strb;
  assign w_beat.last = w_burst_end;

  cz_fifo #(
      .Width($bits(axi_w_t)),
      .Depth(2)
  ) u_w_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(w_push_beat),
      .push_ready_o(w_out_ready),
      .push_data_i (w_beat),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_ready_i),
      .pop_data_o  (w_o),
      .count_o     (w_out_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_beat_q <= '0;
    else w_beat_q <= w_beat_d;
  end

  // ===========================================================================
  // B ROUTING AND STREAM RESPONSES
  // ===========================================================================
  logic b_head_valid;
  axi_b_t b_head;
  // FIFO fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] b_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  stream_idx_t b_stream;
  logic [NumStreams-1:0] b_rec_valid;
  b_entry_t [NumStreams-1:0] b_rec;
  // FIFO fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumStreams-1:0][$clog2(MaxWrites+1)-1:0] b_rec_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumStreams-1:0][BurstCountWidth-1:0] pend_d, pend_q;
  logic [NumStreams-1:0] pend_err_d, pend_err_q;
  logic [NumStreams-1:0] rsp_take;
  logic b_failed;
  logic err_valid_d, err_valid_q;
  axi_err_t err_d, err_q;

  assign b_push.slot  = open_slot_q;
  assign b_push.count = open_count_q;

  cz_fifo #(
      .Width($bits(axi_b_t)),
      .Depth(2)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_valid_i),
      .push_ready_o(b_ready_o),
      .push_data_i (b_i),
      .pop_valid_o (b_head_valid),
      .pop_ready_i (b_pop),
      .pop_data_o  (b_head),
      .count_o     (b_fifo_count)
  );

  assign b_stream = b_head.id[StreamIdxWidth-1:0];
  assign b_slot = b_rec[b_stream].slot;
  assign b_failed = (b_head.resp != AxiRespOkay);

  // A burst answer is taken when the stream has room for its responses and a
  // failure has room on the error port.
  assign b_pop = b_head_valid && b_rec_valid[b_stream]
      && ((pend_q[b_stream] == '0) || ((pend_q[b_stream] == BurstCountWidth'(1)) && rsp_take[b_stream]))
      && (!b_failed || !err_valid_q || err_ready_i);

  for (genvar s = 0; s < NumStreams; s++) begin : g_rsp
    cz_fifo #(
        .Width($bits(b_entry_t)),
        .Depth(MaxWrites)
    ) u_b_rec (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(close && (open_stream_q == StreamIdxWidth'(s))),
        .push_ready_o(b_push_ready[s]),
        .push_data_i (b_push),
        .pop_valid_o (b_rec_valid[s]),
        .pop_ready_i (b_pop && (b_stream == StreamIdxWidth'(s))),
        .pop_data_o  (b_rec[s]),
        .count_o     (b_rec_count[s])
    );

    assign wr_rsp_valid_o[s] = (pend_q[s] != '0);
    assign wr_rsp_o[s].err = pend_err_q[s];
    assign rsp_take[s] = wr_rsp_valid_o[s] && wr_rsp_ready_i[s];

    always_comb begin
      pend_d[s] = pend_q[s] - BurstCountWidth'(rsp_take[s]);
      pend_err_d[s] = pend_err_q[s];
      if (b_pop && (b_stream == StreamIdxWidth'(s))) begin
        pend_d[s] = b_rec[s].count;
        pend_err_d[s] = b_failed;
      end
    end

    `CZ_ASSERT_HANDSHAKE(wr_rsp_out, wr_rsp_valid_o[s], wr_rsp_ready_i[s], wr_rsp_o[s])
  end

  // Error capture
  always_comb begin
    err_valid_d = err_valid_q && !err_ready_i;
    err_d = err_q;
    if (b_pop && b_failed) begin
      err_valid_d = 1'b1;
      err_d.stream = axi_stream_e'(AxiIdWidth'(b_stream));
      err_d.is_write = 1'b1;
      err_d.resp = b_head.resp;
      err_d.addr = range_addr(wtab_o[b_slot].range);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= '0;
      pend_err_q  <= '0;
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      pend_q      <= pend_d;
      pend_err_q  <= pend_err_d;
      err_valid_q <= err_valid_d;
      err_q       <= err_d;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  assign idle_o = tab_empty && !(|head_valid) && !(|pend_q) && !err_valid_q && !w_valid_o;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(wr_merge_or_open, !(merge && open_new))
  `CZ_ASSERT(wr_open_in_page,
             open_valid_q |-> open_next_q <= (BeatIdxWidth + 1)'(1 << BeatIdxWidth))
  `CZ_ASSERT(wr_open_len, open_valid_q |-> open_count_q <= BurstCountWidth'(open_len_q) + 1'b1)
  `CZ_ASSERT(wr_b_expected, b_head_valid |-> b_rec_valid[b_stream])
  `CZ_ASSERT(wr_b_known_stream, b_head_valid |-> 32'(b_head.id) < NumStreams)
  `CZ_ASSERT(wr_data_last_matches, w_push_beat && w_burst_end |-> wr_i[w_seq_head.stream].last)
  `CZ_ASSERT(wr_err_not_lost, b_pop && b_failed |-> !err_valid_q || err_ready_i)
  `CZ_ASSERT_HANDSHAKE(wr_aw, aw_valid_o, aw_ready_i, aw_o)
  `CZ_ASSERT_HANDSHAKE(wr_w, w_valid_o, w_ready_i, w_o)
  `CZ_ASSERT_KNOWN(wr_aw_valid_known, aw_valid_o)
  `CZ_ASSERT_KNOWN(wr_w_valid_known, w_valid_o)
  `CZ_ASSERT_KNOWN(wr_rsp_valid_known, wr_rsp_valid_o)
  `CZ_COVER(wr_merged, merge)
  `CZ_COVER(wr_hazard_wait, |(head_valid & hazard))
  `CZ_COVER(wr_table_full, tab_full)

endmodule
