// Read side of the AXI manager: hazard guard, AR issue and R routing.
module cz_axi_rd
  import cz_pkg::*;
  import cz_axi_pkg::*;
#(
    parameter  int unsigned MaxReads     = AxiMaxReads,
    parameter  int unsigned MaxWrites    = AxiMaxWrites,
    localparam int unsigned RdPtrWidth   = $clog2(MaxReads),
    localparam int unsigned RdCountWidth = $clog2(MaxReads + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stream requests and read data
    input  logic       [NumStreams-1:0] rd_req_valid_i,
    output logic       [NumStreams-1:0] rd_req_ready_o,
    input  mem_req_t   [NumStreams-1:0] rd_req_i,
    output logic       [NumStreams-1:0] rd_valid_o,
    input  logic       [NumStreams-1:0] rd_ready_i,
    output mem_rdata_t [NumStreams-1:0] rd_o,

    // AXI read channels
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    output axi_ax_t ar_o,
    input  logic    r_valid_i,
    output logic    r_ready_o,
    input  axi_r_t  r_i,

    // Writes a read must wait for
    input logic       [ MaxWrites-1:0]                    wtab_valid_i,
    input wr_entry_t  [ MaxWrites-1:0]                    wtab_i,
    input logic       [NumStreams-1:0][ReqQueueDepth-1:0] wq_valid_i,
    input burst_req_t [NumStreams-1:0][ReqQueueDepth-1:0] wq_i,

    // Reads decided but not yet taken on AR, for the write guard
    output logic      [ReqQueueDepth-1:0] arq_valid_o,
    output ar_burst_t [ReqQueueDepth-1:0] arq_o,

    // Failed read bursts
    output logic     err_valid_o,
    output axi_err_t err_o,

    output logic [NumStreams-1:0] rd_beat_o,
    output logic                  idle_o
);
  `include "cz_assert.svh"

  // ===========================================================================
  // STREAM QUEUES AND HAZARD GUARD
  // ===========================================================================
  logic [NumStreams-1:0] head_valid;
  burst_req_t [NumStreams-1:0] head;
  logic [NumStreams-1:0] hazard;
  logic [NumStreams-1:0] eligible;
  logic [NumStreams-1:0] grant;
  logic issue;

  for (genvar s = 0; s < NumStreams; s++) begin : g_queue
    logic [ReqQueueDepth-1:0] entry_valid_unused;
    burst_req_t [ReqQueueDepth-1:0] entry_unused;

    cz_axi_req_q #(
        .Width($bits(burst_req_t))
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_valid_i (rd_req_valid_i[s]),
        .push_ready_o (rd_req_ready_o[s]),
        .push_data_i  (burst_of(rd_req_i[s])),
        .pop_valid_o  (head_valid[s]),
        .pop_ready_i  (grant[s] && issue),
        .pop_data_o   (head[s]),
        .entry_valid_o(entry_valid_unused),
        .entry_o      (entry_unused)
    );

    // Queued writes count too, so that no write reaches AW between this
    // compare and the AR handshake without the write guard seeing the read.
    always_comb begin
      hazard[s] = 1'b0;
      for (int slot = 0; slot < MaxWrites; slot++) begin
        if (wtab_valid_i[slot] && range_overlap(head[s].range, wtab_i[slot].range))
          hazard[s] = 1'b1;
      end
      for (int stream = 0; stream < NumStreams; stream++) begin
        for (int entry = 0; entry < ReqQueueDepth; entry++) begin
          if (wq_valid_i[stream][entry] && range_overlap(
                  head[s].range, wq_i[stream][entry].range
              )) begin
            hazard[s] = 1'b1;
          end
        end
      end
    end

    assign eligible[s] = head_valid[s] && !hazard[s];

    `CZ_ASSERT(rd_req_len_range, rd_req_valid_i[s] |-> rd_req_i[s].len < 8'd16)
    `CZ_ASSERT(rd_req_aligned, rd_req_valid_i[s] |-> rd_req_i[s].addr[BeatLsb-1:0] == '0)
    `CZ_ASSERT(
        rd_req_in_page,
        rd_req_valid_i[s] |-> 8'(rd_req_i[s].addr[PageLsb-1:BeatLsb]) + rd_req_i[s].len < 8'd128)
  end

  // ===========================================================================
  // ARBITRATION AND AR ISSUE
  // ===========================================================================
  logic [StreamIdxWidth-1:0] last_grant_d, last_grant_q;
  logic [StreamIdxWidth-1:0] grant_idx;
  logic [RdCountWidth-1:0] count_d, count_q;
  logic ar_push_ready;
  logic ar_fifo_valid;
  ar_burst_t ar_push, ar_head;

  // Round robin from the stream after the last grant
  always_comb begin
    grant = '0;
    grant_idx = last_grant_q;
    for (int step = NumStreams; step >= 1; step--) begin
      if (eligible[StreamIdxWidth'(last_grant_q+StreamIdxWidth'(step))]) begin
        grant_idx = StreamIdxWidth'(last_grant_q + StreamIdxWidth'(step));
      end
    end
    if (eligible[grant_idx]) grant[grant_idx] = 1'b1;
  end

  assign issue = |eligible && ar_push_ready && (count_q < RdCountWidth'(MaxReads));
  assign last_grant_d = issue ? grant_idx : last_grant_q;

  assign ar_push.stream = grant_idx;
  assign ar_push.burst = head[grant_idx];

  cz_axi_req_q #(
      .Width($bits(ar_burst_t))
  ) u_ar_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (issue),
      .push_ready_o (ar_push_ready),
      .push_data_i  (ar_push),
      .pop_valid_o  (ar_fifo_valid),
      .pop_ready_i  (ar_ready_i),
      .pop_data_o   (ar_head),
      .entry_valid_o(arq_valid_o),
      .entry_o      (arq_o)
  );

  assign ar_valid_o = ar_fifo_valid;
  always_comb begin
    ar_o = '0;
    ar_o.id = AxiIdWidth'(ar_head.stream);
    ar_o.addr = range_addr(ar_head.burst.range);
    ar_o.len = 8'(ar_head.burst.len);
    ar_o.size = AxiSize32B;
    ar_o.burst = AxiBurstIncr;
    ar_o.cache = 4'b0011;
  end

  // ===========================================================================
  // R BUFFER AND ROUTING
  // ===========================================================================
  logic r_head_valid;
  axi_r_t r_head;
  // FIFO fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] r_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r_pop;
  stream_idx_t r_stream;
  logic r_last_pop;
  logic r_failed;
  logic [1:0] r_fail_resp;
  logic [NumStreams-1:0] seen_err_d, seen_err_q;
  logic [NumStreams-1:0][1:0] first_resp_d, first_resp_q;

  cz_fifo #(
      .Width($bits(axi_r_t)),
      .Depth(2)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(r_valid_i),
      .push_ready_o(r_ready_o),
      .push_data_i (r_i),
      .pop_valid_o (r_head_valid),
      .pop_ready_i (r_pop),
      .pop_data_o  (r_head),
      .count_o     (r_fifo_count)
  );

  assign r_stream = r_head.id[StreamIdxWidth-1:0];
  assign r_pop = r_head_valid && rd_ready_i[r_stream];
  assign r_last_pop = r_pop && r_head.last;

  for (genvar s = 0; s < NumStreams; s++) begin : g_route
    assign rd_valid_o[s] = r_head_valid && (r_stream == StreamIdxWidth'(s));
    assign rd_o[s].data  = r_head.data;
    assign rd_o[s].last  = r_head.last;
    assign rd_o[s].err   = (r_head.resp != AxiRespOkay);
    assign rd_beat_o[s]  = r_pop && (r_stream == StreamIdxWidth'(s));

    `CZ_ASSERT_HANDSHAKE(rd_out, rd_valid_o[s], rd_ready_i[s], rd_o[s])
  end

  // First failing response of the burst
  assign r_failed = seen_err_q[r_stream] || (r_head.resp != AxiRespOkay);
  assign r_fail_resp = seen_err_q[r_stream] ? first_resp_q[r_stream] : r_head.resp;

  always_comb begin
    seen_err_d   = seen_err_q;
    first_resp_d = first_resp_q;
    if (r_pop) begin
      if (r_head.last) begin
        seen_err_d[r_stream] = 1'b0;
      end else if (!seen_err_q[r_stream] && r_head.resp != AxiRespOkay) begin
        seen_err_d[r_stream]   = 1'b1;
        first_resp_d[r_stream] = r_head.resp;
      end
    end
  end

  // ===========================================================================
  // OUTSTANDING BURSTS AND THEIR ADDRESSES
  // ===========================================================================
  // Each stream keeps its burst addresses in issue order in a ring. Two
  // streams share one 128 x 64 RAM, a row per burst, because at most one
  // burst is issued and one is read back per cycle. Stream bit 1 picks the
  // RAM and bit 0 the half. The address is read only for a failed burst, so
  // the error pulse leaves one cycle after the last beat.
  localparam int unsigned RingBanks = 2;
  localparam int unsigned RingsPerBank = NumStreams / RingBanks;
  localparam int unsigned RingDepth = RingsPerBank * MaxReads;
  localparam int unsigned RingWidth = 64;
  localparam int unsigned RingAddrWidth = $clog2(RingDepth);

  logic [NumStreams-1:0][RdPtrWidth-1:0] wr_ptr_d, wr_ptr_q;
  logic [NumStreams-1:0][RdPtrWidth-1:0] rd_ptr_d, rd_ptr_q;
  logic ring_re, ring_we;
  logic [RingAddrWidth-1:0] ring_raddr, ring_waddr;
  logic [RingWidth-1:0] ring_wdata;
  logic [RingBanks-1:0][RingWidth-1:0] ring_rdata;
  logic err_valid_d, err_valid_q;
  stream_idx_t err_stream_d, err_stream_q;
  logic [1:0] err_resp_d, err_resp_q;

  assign ring_re = r_last_pop && r_failed;
  assign ring_raddr = {r_stream[0], rd_ptr_q[r_stream]};
  assign ring_we = issue;
  assign ring_waddr = {grant_idx[0], wr_ptr_q[grant_idx]};
  assign ring_wdata = RingWidth'({head[grant_idx].range.page, head[grant_idx].range.first_beat});

  for (genvar b = 0; b < RingBanks; b++) begin : g_ring
    cz_ram_1r1w #(
        .Depth(RingDepth),
        .Width(RingWidth)
    ) u_ring (
        .clk_i  (clk_i),
        .re_i   (ring_re && (r_stream[1] == 1'(b))),
        .raddr_i(ring_raddr),
        .rdata_o(ring_rdata[b]),
        .we_i   (ring_we && (grant_idx[1] == 1'(b))),
        .waddr_i(ring_waddr),
        .wdata_i(ring_wdata)
    );
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_ptr
    assign wr_ptr_d[s] = wr_ptr_q[s] + RdPtrWidth'(issue && grant[s]);
    assign rd_ptr_d[s] = rd_ptr_q[s] + RdPtrWidth'(r_last_pop && (r_stream == StreamIdxWidth'(s)));
  end

  assign count_d = count_q + RdCountWidth'(issue) - RdCountWidth'(r_last_pop);
  assign err_valid_d = r_last_pop && r_failed;
  assign err_stream_d = r_last_pop ? r_stream : err_stream_q;
  assign err_resp_d = r_last_pop ? r_fail_resp : err_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= '0;
      count_q      <= '0;
      seen_err_q   <= '0;
      first_resp_q <= '0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      err_valid_q  <= 1'b0;
      err_stream_q <= '0;
      err_resp_q   <= '0;
    end else begin
      last_grant_q <= last_grant_d;
      count_q      <= count_d;
      seen_err_q   <= seen_err_d;
      first_resp_q <= first_resp_d;
      wr_ptr_q     <= wr_ptr_d;
      rd_ptr_q     <= rd_ptr_d;
      err_valid_q  <= err_valid_d;
      err_stream_q <= err_stream_d;
      err_resp_q   <= err_resp_d;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o.stream = axi_stream_e'(AxiIdWidth'(err_stream_q));
  assign err_o.is_write = 1'b0;
  assign err_o.resp = err_resp_q;
  // The upper bits of a ring row are padding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RingWidth-1:0] err_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign err_row = ring_rdata[err_stream_q[1]];
  assign err_o.addr = {err_row[BeatAddrWidth-1:0], BeatLsb'(0)};

  assign idle_o = (count_q == '0) && !(|head_valid) && !err_valid_q;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(rd_outstanding_limit, count_q <= RdCountWidth'(MaxReads))
  `CZ_ASSERT(rd_r_known_stream, r_head_valid |-> 32'(r_head.id) < NumStreams)
  `CZ_ASSERT(rd_r_expected, r_pop |-> count_q != '0)
  `CZ_ASSERT(rd_grant_onehot, $onehot0(grant))
  `CZ_ASSERT_INIT(rd_ring_fits, NumStreams == 4 && RingBanks == 2 && BeatAddrWidth <= RingWidth)
  `CZ_ASSERT_HANDSHAKE(rd_ar, ar_valid_o, ar_ready_i, ar_o)
  `CZ_ASSERT_KNOWN(rd_ar_valid_known, ar_valid_o)
  `CZ_ASSERT_KNOWN(rd_valid_known, rd_valid_o)
  `CZ_COVER(rd_hazard_wait, |(head_valid & hazard))
  `CZ_COVER(rd_limit_reached, count_q == RdCountWidth'(MaxReads))

endmodule
