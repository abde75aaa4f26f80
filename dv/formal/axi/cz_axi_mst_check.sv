// Stream and AXI port rules of the AXI manager, for its proof harness and its simulation benches.
module cz_axi_mst_check
  import cz_pkg::*;
#(
    parameter int unsigned MaxReads = AxiMaxReads,
    parameter int unsigned MaxWrites = AxiMaxWrites,
    parameter bit Formal = 1'b0,
    parameter int unsigned Group = 0,  // proof: 0 every rule, else one group of them
    parameter int unsigned CountWidth = 12,
    localparam int unsigned RingSize = 2 * MaxWrites,
    localparam int unsigned RingWidth = $clog2(RingSize),
    localparam int unsigned LenPtrWidth = $clog2(MaxReads)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [NumStreams-1:0] rd_req_valid_i,
    input logic       [NumStreams-1:0] rd_req_ready_o,
    input mem_req_t   [NumStreams-1:0] rd_req_i,
    input logic       [NumStreams-1:0] rd_valid_o,
    input logic       [NumStreams-1:0] rd_ready_i,
    input mem_rdata_t [NumStreams-1:0] rd_o,
    input logic       [NumStreams-1:0] wr_req_valid_i,
    input logic       [NumStreams-1:0] wr_req_ready_o,
    input mem_req_t   [NumStreams-1:0] wr_req_i,
    input logic       [NumStreams-1:0] wr_valid_i,
    input logic       [NumStreams-1:0] wr_ready_o,
    input mem_wdata_t [NumStreams-1:0] wr_i,
    input logic       [NumStreams-1:0] wr_rsp_valid_o,
    input logic       [NumStreams-1:0] wr_rsp_ready_i,
    input mem_wrsp_t  [NumStreams-1:0] wr_rsp_o,

    input logic    axi_ar_valid_o,
    input logic    axi_ar_ready_i,
    input axi_ax_t axi_ar_o,
    input logic    axi_r_valid_i,
    input logic    axi_r_ready_o,
    input axi_r_t  axi_r_i,
    input logic    axi_aw_valid_o,
    input logic    axi_aw_ready_i,
    input axi_ax_t axi_aw_o,
    input logic    axi_w_valid_o,
    input logic    axi_w_ready_i,
    input axi_w_t  axi_w_o,
    input logic    axi_b_valid_i,
    input logic    axi_b_ready_o,
    input axi_b_t  axi_b_i,
    input logic    idle_o,

    // Choices of the tracked transfers: free in a proof, drawn in simulation
    input logic       pick_write_i,
    input logic       pick_read_i,
    input logic       pick_aw_i,
    input logic       pick_r_i,
    input logic [3:0] pick_beat_i,
    input logic [4:0] pick_lane_i
);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AddrWidth-7:0] line_t;
  typedef logic [1:0] sid_t;

  // 64-byte lines of a burst
  typedef struct packed {
    line_t first;
    line_t last;
  } lines_t;

  function automatic lines_t lines_of(addr_t addr, logic [7:0] len);
    lines_t l;
    addr_t  end_addr;
    end_addr = addr + (addr_t'(len) << 5) + addr_t'(31);
    l.first  = addr[AddrWidth-1:6];
    l.last   = end_addr[AddrWidth-1:6];
    return l;
  endfunction

  function automatic logic lines_meet(lines_t a, lines_t b);
    return (a.first <= b.last) && (b.first <= a.last);
  endfunction

  // ===========================================================================
  // HANDSHAKES
  // ===========================================================================
  logic [NumStreams-1:0] rd_req_hs, wr_req_hs, rd_hs, wr_hs, rsp_hs;
  logic ar_hs, r_hs, aw_hs, w_hs, b_hs;
  sid_t ar_id, r_id, aw_id, b_id;

  assign rd_req_hs = rd_req_valid_i & rd_req_ready_o;
  assign wr_req_hs = wr_req_valid_i & wr_req_ready_o;
  assign rd_hs = rd_valid_o & rd_ready_i;
  assign wr_hs = wr_valid_i & wr_ready_o;
  assign rsp_hs = wr_rsp_valid_o & wr_rsp_ready_i;
  assign ar_hs = axi_ar_valid_o && axi_ar_ready_i;
  assign r_hs = axi_r_valid_i && axi_r_ready_o;
  assign aw_hs = axi_aw_valid_o && axi_aw_ready_i;
  assign w_hs = axi_w_valid_o && axi_w_ready_i;
  assign b_hs = axi_b_valid_i && axi_b_ready_o;
  assign ar_id = axi_ar_o.id[1:0];
  assign r_id = axi_r_i.id[1:0];
  assign aw_id = axi_aw_o.id[1:0];
  assign b_id = axi_b_i.id[1:0];

  // ===========================================================================
  // COUNTS PER STREAM AND ID
  // ===========================================================================
  count_t [NumStreams-1:0] rd_owed_q;  // read requests without AR
  count_t [NumStreams-1:0] ar_open_q;  // ARs without their last R beat
  count_t [NumStreams-1:0] wr_owed_q;  // write requests without response
  count_t [NumStreams-1:0] wr_beats_q;  // request beats not yet under an AW
  count_t [NumStreams-1:0] data_owed_q;  // request beats not yet taken as data
  count_t [NumStreams-1:0] aw_open_q;  // AWs without B
  count_t [NumStreams-1:0] r_beat_q;  // beats of the oldest open burst so far
  count_t r_held_q;  // R beats taken, not yet given to a stream
  count_t w_held_q;  // data beats taken, not yet on W
  count_t w_beat_q;  // beats of the current W burst so far

  // Lengths of the open ARs of each ID, in a ring per ID
  logic [NumStreams-1:0][MaxReads-1:0][3:0] ar_len_q;
  logic [NumStreams-1:0][LenPtrWidth-1:0] ar_len_wr_q, ar_len_rd_q;

  // AW IDs in AW order, and bursts with both AW and WLAST done
  sid_t [RingSize-1:0] aw_ring_q;
  logic [RingWidth-1:0] aw_total_q, wlast_total_q, done_total_q;
  count_t [NumStreams-1:0] done_q;  // bursts complete and without B
  logic complete;
  sid_t complete_id;

  assign complete = (done_total_q != aw_total_q) && (done_total_q != wlast_total_q);
  assign complete_id = aw_ring_q[done_total_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_owed_q <= '0;
      ar_open_q <= '0;
      wr_owed_q <= '0;
      wr_beats_q <= '0;
      data_owed_q <= '0;
      aw_open_q <= '0;
      r_beat_q <= '0;
      r_held_q <= '0;
      w_held_q <= '0;
      w_beat_q <= '0;
      aw_total_q <= '0;
      wlast_total_q <= '0;
      done_total_q <= '0;
      done_q <= '0;
      ar_len_wr_q <= '0;
      ar_len_rd_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        rd_owed_q[s] <= rd_owed_q[s] + count_t'(rd_req_hs[s])
            - count_t'(ar_hs && ar_id == sid_t'(s));
        ar_open_q[s] <= ar_open_q[s] + count_t'(ar_hs && ar_id == sid_t'(s))
            - count_t'(r_hs && r_id == sid_t'(s) && axi_r_i.last);
        wr_owed_q[s] <= wr_owed_q[s] + count_t'(wr_req_hs[s]) - count_t'(rsp_hs[s]);
        wr_beats_q[s] <= wr_beats_q[s] + (wr_req_hs[s] ? count_t'(wr_req_i[s].len) + 1'b1 : '0)
            - ((aw_hs && aw_id == sid_t'(s)) ? count_t'(axi_aw_o.len) + 1'b1 : '0);
        data_owed_q[s] <= data_owed_q[s] + (wr_req_hs[s] ? count_t'(wr_req_i[s].len) + 1'b1 : '0)
            - count_t'(wr_hs[s]);
        aw_open_q[s] <= aw_open_q[s] + count_t'(aw_hs && aw_id == sid_t'(s))
            - count_t'(b_hs && b_id == sid_t'(s));
        done_q[s] <= done_q[s] + count_t'(complete && complete_id == sid_t'(s))
            - count_t'(b_hs && b_id == sid_t'(s));
        if (r_hs && r_id == sid_t'(s)) r_beat_q[s] <= axi_r_i.last ? '0 : r_beat_q[s] + 1'b1;
        if (ar_hs && ar_id == sid_t'(s)) ar_len_wr_q[s] <= ar_len_wr_q[s] + 1'b1;
        if (r_hs && r_id == sid_t'(s) && axi_r_i.last) ar_len_rd_q[s] <= ar_len_rd_q[s] + 1'b1;
      end
      r_held_q <= r_held_q + count_t'(r_hs) - count_t'(|rd_hs);
      w_held_q <= w_held_q + count_t'(|wr_hs) - count_t'(w_hs);
      if (w_hs) w_beat_q <= axi_w_o.last ? '0 : w_beat_q + 1'b1;
      if (aw_hs) aw_total_q <= aw_total_q + 1'b1;
      if (w_hs && axi_w_o.last) wlast_total_q <= wlast_total_q + 1'b1;
      if (complete) done_total_q <= done_total_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_hs) aw_ring_q[aw_total_q] <= aw_id;
    if (ar_hs) ar_len_q[ar_id][ar_len_wr_q[ar_id]] <= axi_ar_o.len[3:0];
  end

  // ===========================================================================
  // TRACKED WRITE REQUEST AND ONE BYTE OF ONE OF ITS BEATS
  // ===========================================================================
  logic tw_q, tw_aw_q, tw_b_q, tw_rsp_q, tw_data_q, tw_wire_q;
  sid_t  tw_stream_q;
  addr_t tw_addr_q;
  logic [3:0] tw_len_q, tw_beat_q;
  lines_t tw_lines_q;
  count_t tw_rsp_ahead_q, tw_aw_ahead_q, tw_b_ahead_q, tw_data_ahead_q, tw_w_ahead_q;
  count_t tw_offset_q;  // first beat of the request in its burst
  logic [7:0] tw_aw_len_q;
  logic [RingWidth-1:0] tw_aw_seq_q;
  logic [1:0] tw_b_resp_q;
  logic [4:0] tw_lane_q;
  logic [7:0] tw_byte_q;
  logic tw_strb_q;
  logic [RingWidth-1:0] tw_w_seq_q;
  count_t tw_w_beat_q;
  logic tw_w_last_q;

  logic tw_pick, tw_done;
  logic [3:0] pick_beat;
  sid_t pick_stream;
  logic tw_aw_now, tw_b_now, tw_rsp_now, tw_data_now, tw_wire_now;

  always_comb begin
    pick_stream = '0;
    for (int s = NumStreams - 1; s >= 0; s--) if (wr_req_hs[s]) pick_stream = sid_t'(s);
  end

  assign tw_done = tw_rsp_q && tw_wire_q;
  assign pick_beat = (pick_beat_i > wr_req_i[pick_stream].len[3:0])
      ? wr_req_i[pick_stream].len[3:0] : pick_beat_i;
  assign tw_pick = pick_write_i && (|wr_req_hs) && (!tw_q || tw_done);
  assign tw_aw_now = tw_q && !tw_aw_q && aw_hs && aw_id == tw_stream_q
      && (tw_aw_ahead_q < count_t'(axi_aw_o.len) + 1'b1);
  assign tw_b_now = tw_aw_q && !tw_b_q && b_hs && b_id == tw_stream_q && tw_b_ahead_q == '0;
  assign tw_rsp_now = tw_q && !tw_rsp_q && rsp_hs[tw_stream_q] && tw_rsp_ahead_q == '0;
  assign tw_data_now = tw_q && !tw_data_q && wr_hs[tw_stream_q] && tw_data_ahead_q == '0;
  assign tw_wire_now = tw_data_q && !tw_wire_q && w_hs && tw_w_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_q <= 1'b0;
      tw_aw_q <= 1'b0;
      tw_b_q <= 1'b0;
      tw_rsp_q <= 1'b0;
      tw_data_q <= 1'b0;
      tw_wire_q <= 1'b0;
    end else if (tw_pick) begin
      tw_q <= 1'b1;
      tw_aw_q <= 1'b0;
      tw_b_q <= 1'b0;
      tw_rsp_q <= 1'b0;
      tw_data_q <= 1'b0;
      tw_wire_q <= 1'b0;
    end else begin
      if (tw_aw_now) tw_aw_q <= 1'b1;
      if (tw_b_now) tw_b_q <= 1'b1;
      if (tw_rsp_now) tw_rsp_q <= 1'b1;
      if (tw_data_now) tw_data_q <= 1'b1;
      if (tw_wire_now) tw_wire_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tw_pick) begin
      tw_stream_q <= pick_stream;
      tw_addr_q <= wr_req_i[pick_stream].addr;
      tw_len_q <= wr_req_i[pick_stream].len[3:0];
      tw_beat_q <= pick_beat;
      tw_lines_q <= lines_of(wr_req_i[pick_stream].addr, wr_req_i[pick_stream].len);
      tw_rsp_ahead_q <= wr_owed_q[pick_stream] - count_t'(rsp_hs[pick_stream]);
      tw_aw_ahead_q <= wr_beats_q[pick_stream] - ((aw_hs && aw_id == pick_stream)
          ? count_t'(axi_aw_o.len) + 1'b1 : '0);
      tw_data_ahead_q <= data_owed_q[pick_stream] - count_t'(wr_hs[pick_stream])
          + count_t'(pick_beat);
      tw_lane_q <= pick_lane_i;
    end else begin
      if (tw_q && !tw_aw_q && aw_hs && aw_id == tw_stream_q) begin
        if (tw_aw_now) begin
          tw_offset_q  <= tw_aw_ahead_q;
          tw_aw_len_q  <= axi_aw_o.len;
          tw_aw_seq_q  <= aw_total_q;
          tw_b_ahead_q <= aw_open_q[tw_stream_q] - count_t'(b_hs && b_id == tw_stream_q);
        end else begin
          tw_aw_ahead_q <= tw_aw_ahead_q - count_t'(axi_aw_o.len) - 1'b1;
        end
      end
      if (tw_aw_q && !tw_b_q && b_hs && b_id == tw_stream_q) begin
        if (tw_b_now) tw_b_resp_q <= axi_b_i.resp;
        else tw_b_ahead_q <= tw_b_ahead_q - 1'b1;
      end
      if (tw_q && !tw_rsp_q && rsp_hs[tw_stream_q]) tw_rsp_ahead_q <= tw_rsp_ahead_q - 1'b1;
      if (tw_q && !tw_data_q && wr_hs[tw_stream_q]) begin
        tw_data_ahead_q <= tw_data_ahead_q - 1'b1;
        if (tw_data_now) begin
          tw_byte_q <= wr_i[tw_stream_q].data[8*tw_lane_q+:8];
          tw_strb_q <= wr_i[tw_stream_q].strb[tw_lane_q];
          tw_w_ahead_q <= w_held_q - count_t'(w_hs);
        end
      end
      if (tw_data_q && !tw_wire_q && w_hs) tw_w_ahead_q <= tw_w_ahead_q - 1'b1;
    end
  end

  // ===========================================================================
  // TRACKED READ REQUEST
  // ===========================================================================
  logic tr_q, tr_after_write_q;
  sid_t tr_stream_q;
  addr_t tr_addr_q;
  logic [7:0] tr_len_q;
  lines_t tr_lines_q;
  count_t tr_ahead_q;
  logic tr_pick, tr_at_ar;
  sid_t read_stream;

  always_comb begin
    read_stream = '0;
    for (int s = NumStreams - 1; s >= 0; s--) if (rd_req_hs[s]) read_stream = sid_t'(s);
  end

  assign tr_pick  = pick_read_i && (|rd_req_hs) && !tr_q;
  assign tr_at_ar = tr_q && axi_ar_valid_o && ar_id == tr_stream_q && tr_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_q <= 1'b0;
      tr_after_write_q <= 1'b0;
    end else begin
      if (tr_pick) begin
        tr_q <= 1'b1;
        tr_after_write_q <= (tw_q && !tw_done) || tw_pick;
      end else if (tr_at_ar && axi_ar_ready_i) begin
        tr_q <= 1'b0;
      end
      if (tw_pick && !tr_pick) tr_after_write_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tr_pick) begin
      tr_stream_q <= read_stream;
      tr_addr_q <= rd_req_i[read_stream].addr;
      tr_len_q <= rd_req_i[read_stream].len;
      tr_lines_q <= lines_of(rd_req_i[read_stream].addr, rd_req_i[read_stream].len);
      tr_ahead_q <= rd_owed_q[read_stream] - count_t'(ar_hs && ar_id == read_stream);
    end else if (tr_q && ar_hs && ar_id == tr_stream_q) begin
      tr_ahead_q <= tr_ahead_q - 1'b1;
    end
  end

  // ===========================================================================
  // TRACKED AW BURST, FROM ITS FIRST CYCLE ON AW UNTIL ITS B
  // ===========================================================================
  logic aw_wait_q;  // AW was valid and not taken in the last cycle
  logic ta_q, ta_taken_q;
  sid_t   ta_id_q;
  lines_t ta_lines_q;
  count_t ta_b_ahead_q;
  logic ta_pick, ta_b_now;

  assign ta_pick  = pick_aw_i && axi_aw_valid_o && !aw_wait_q && !ta_q;
  assign ta_b_now = ta_taken_q && b_hs && b_id == ta_id_q && ta_b_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      ta_q <= 1'b0;
      ta_taken_q <= 1'b0;
    end else begin
      aw_wait_q <= axi_aw_valid_o && !axi_aw_ready_i;
      if (ta_pick) begin
        ta_q <= 1'b1;
        ta_taken_q <= axi_aw_ready_i;
      end else begin
        if (ta_q && !ta_taken_q && axi_aw_ready_i) ta_taken_q <= 1'b1;
        if (ta_b_now) begin
          ta_q <= 1'b0;
          ta_taken_q <= 1'b0;
        end
      end
    end
  end

  // Bursts of the ID ahead of the tracked one are counted at its AW handshake
  always_ff @(posedge clk_i) begin
    if (ta_pick) begin
      ta_id_q <= aw_id;
      ta_lines_q <= lines_of(axi_aw_o.addr, axi_aw_o.len);
    end
    if ((ta_pick || (ta_q && !ta_taken_q)) && axi_aw_ready_i) begin
      ta_b_ahead_q <= aw_open_q[aw_id] - count_t'(b_hs && b_id == aw_id);
    end else if (ta_taken_q && b_hs && b_id == ta_id_q) begin
      ta_b_ahead_q <= ta_b_ahead_q - 1'b1;
    end
  end

  // ===========================================================================
  // TRACKED R BEAT
  // ===========================================================================
  logic trb_q;
  sid_t trb_id_q;
  logic [AxiDataWidth-1:0] trb_data_q;
  logic trb_last_q, trb_err_q;
  count_t trb_ahead_q;
  logic trb_pick, trb_out;

  assign trb_pick = pick_r_i && r_hs && !trb_q;
  assign trb_out  = trb_q && (|rd_hs) && trb_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trb_q <= 1'b0;
    else if (trb_pick) trb_q <= 1'b1;
    else if (trb_out) trb_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (trb_pick) begin
      trb_id_q <= r_id;
      trb_data_q <= axi_r_i.data;
      trb_last_q <= axi_r_i.last;
      trb_err_q <= axi_r_i.resp != AxiRespOkay;
      trb_ahead_q <= r_held_q - count_t'(|rd_hs);
    end else if (trb_q && (|rd_hs)) begin
      trb_ahead_q <= trb_ahead_q - 1'b1;
    end
  end

  // ===========================================================================
  // ENVIRONMENT: STREAM REQUESTS AND THE AXI SUBORDINATE
  // ===========================================================================
  logic ok_stream_req;
  logic ok_r_hold, ok_r_legal, ok_b_hold, ok_b_legal;
  logic r_wait_q, b_wait_q;
  axi_r_t r_last_q;
  axi_b_t b_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_wait_q <= 1'b0;
      b_wait_q <= 1'b0;
    end else begin
      r_wait_q <= axi_r_valid_i && !axi_r_ready_o;
      b_wait_q <= axi_b_valid_i && !axi_b_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    r_last_q <= axi_r_i;
    b_last_q <= axi_b_i;
  end

  always_comb begin
    ok_stream_req = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      if (rd_req_valid_i[s]) begin
        ok_stream_req &= (rd_req_i[s].len < 8'd16) && (rd_req_i[s].addr[4:0] == '0)
            && (8'(rd_req_i[s].addr[11:5]) + rd_req_i[s].len < 8'd128);
      end
      if (wr_req_valid_i[s]) begin
        ok_stream_req &= (wr_req_i[s].len < 8'd16) && (wr_req_i[s].addr[4:0] == '0)
            && (8'(wr_req_i[s].addr[11:5]) + wr_req_i[s].len < 8'd128);
      end
    end
  end

  assign ok_r_hold = !r_wait_q || (axi_r_valid_i && axi_r_i == r_last_q);
  assign ok_r_legal = !axi_r_valid_i || (axi_r_i.id < AxiIdWidth'(NumStreams)
      && ar_open_q[r_id] != '0
      && axi_r_i.last == (r_beat_q[r_id] == count_t'(ar_len_q[r_id][ar_len_rd_q[r_id]])));
  assign ok_b_hold = !b_wait_q || (axi_b_valid_i && axi_b_i == b_last_q);
  assign ok_b_legal = !axi_b_valid_i || (axi_b_i.id < AxiIdWidth'(NumStreams)
      && (done_q[b_id] != '0 || (complete && complete_id == b_id)));

  // ===========================================================================
  // MANAGER RULES
  // ===========================================================================
  // Responses: every request is answered once, in order, with the data and the
  // error of its own AXI transfer. Nothing is left when the manager is idle.
  logic ok_ar_match, ok_ar_no_extra, ok_r_route, ok_rd_no_spare;
  logic ok_aw_no_extra, ok_aw_cover, ok_rsp_no_extra, ok_rsp_err;
  logic ok_idle;

  assign ok_ar_no_extra = !axi_ar_valid_o || (axi_ar_o.id < AxiIdWidth'(NumStreams)
      && rd_owed_q[ar_id] != '0);
  assign ok_ar_match = !tr_at_ar || (axi_ar_o.addr == tr_addr_q && axi_ar_o.len == tr_len_q);
  assign ok_rd_no_spare = !(|rd_valid_o)
      || (r_held_q != '0 && (rd_valid_o & (rd_valid_o - 1'b1)) == '0);
  assign ok_r_route = !trb_out || (rd_hs[trb_id_q] && rd_o[trb_id_q].data == trb_data_q
      && rd_o[trb_id_q].last == trb_last_q && rd_o[trb_id_q].err == trb_err_q);

  assign ok_aw_no_extra = !axi_aw_valid_o || (axi_aw_o.id < AxiIdWidth'(NumStreams)
      && wr_beats_q[aw_id] >= count_t'(axi_aw_o.len) + 1'b1);
  assign ok_aw_cover = !tw_aw_now || ((tw_aw_ahead_q + count_t'(tw_len_q) + 1'b1
      <= count_t'(axi_aw_o.len) + 1'b1)
      && (axi_aw_o.addr + (addr_t'(tw_aw_ahead_q) << 5) == tw_addr_q));
  assign ok_rsp_err = !tw_rsp_now || (tw_b_q && wr_rsp_o[tw_stream_q].err
      == (tw_b_resp_q != AxiRespOkay));

  always_comb begin
    ok_rsp_no_extra = 1'b1;
    ok_idle = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      if (wr_rsp_valid_o[s]) ok_rsp_no_extra &= (wr_owed_q[s] != '0);
      if (idle_o) begin
        ok_idle &= (rd_owed_q[s] == '0) && (ar_open_q[s] == '0) && (wr_owed_q[s] == '0)
            && (wr_beats_q[s] == '0) && (data_owed_q[s] == '0) && (aw_open_q[s] == '0);
      end
    end
    if (idle_o) ok_idle &= (r_held_q == '0) && (w_held_q == '0);
  end

  // Guard: a read accepted with or after an overlapping write never reaches
  // AR before that write's B, and AR never shows a line of an AW burst
  // between its first cycle on AW and its B. An AW of another ID never shows
  // a line of that burst either.
  logic ok_raw_order, ok_raw_port, ok_waw_port;

  assign ok_raw_order = !(tr_at_ar && tr_after_write_q && tw_q && !tw_b_q && lines_meet(
      tr_lines_q, tw_lines_q
  ));
  assign ok_raw_port = !(ta_q && axi_ar_valid_o && lines_meet(
      lines_of(axi_ar_o.addr, axi_ar_o.len), ta_lines_q
  ));
  assign ok_waw_port = !(ta_taken_q && axi_aw_valid_o && aw_id != ta_id_q && lines_meet(
      lines_of(axi_aw_o.addr, axi_aw_o.len), ta_lines_q
  ));

  // Coalescing: the tracked byte and strobe reach W at the beat of the burst
  // that holds the tracked request, with WLAST on that burst's last beat.
  // W may run ahead of AW, so the place is checked when the later of the
  // two is seen.
  logic ok_data_byte, ok_data_place;
  logic place_now;
  logic [RingWidth-1:0] place_aw_seq, place_w_seq;
  count_t place_offset, place_beat;
  logic [7:0] place_aw_len;
  logic place_last;

  assign ok_data_byte = !tw_wire_now || (axi_w_o.data[8*tw_lane_q+:8] == tw_byte_q
      && axi_w_o.strb[tw_lane_q] == tw_strb_q);

  assign place_now = (tw_wire_now && (tw_aw_q || tw_aw_now)) || (tw_aw_now && tw_wire_q);
  assign place_aw_seq = tw_aw_q ? tw_aw_seq_q : aw_total_q;
  assign place_offset = tw_aw_q ? tw_offset_q : tw_aw_ahead_q;
  assign place_aw_len = tw_aw_q ? tw_aw_len_q : axi_aw_o.len;
  assign place_w_seq = tw_wire_q ? tw_w_seq_q : wlast_total_q;
  assign place_beat = tw_wire_q ? tw_w_beat_q : w_beat_q;
  assign place_last = tw_wire_q ? tw_w_last_q : axi_w_o.last;
  assign ok_data_place = !place_now || (place_w_seq == place_aw_seq
      && place_beat == place_offset + count_t'(tw_beat_q)
      && place_last == (place_beat == count_t'(place_aw_len)));

  always_ff @(posedge clk_i) begin
    if (tw_wire_now) begin
      tw_w_seq_q  <= wlast_total_q;
      tw_w_beat_q <= w_beat_q;
      tw_w_last_q <= axi_w_o.last;
    end
  end

  // AXI handshakes: valid held until ready, payload stable
  logic ar_wait_q, w_wait_q;
  axi_ax_t ar_last_q, aw_last_q;
  axi_w_t w_last_q;
  logic ok_ar_stable, ok_aw_stable, ok_w_stable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      ar_wait_q <= axi_ar_valid_o && !axi_ar_ready_i;
      w_wait_q  <= axi_w_valid_o && !axi_w_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_last_q <= axi_ar_o;
    aw_last_q <= axi_aw_o;
    w_last_q  <= axi_w_o;
  end

  assign ok_ar_stable = !ar_wait_q || (axi_ar_valid_o && axi_ar_o == ar_last_q);
  assign ok_aw_stable = !aw_wait_q || (axi_aw_valid_o && axi_aw_o == aw_last_q);
  assign ok_w_stable  = !w_wait_q || (axi_w_valid_o && axi_w_o == w_last_q);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  // A proof assumes the environment rules and asserts the manager rules, one
  // expression each. Simulation checks both with their concurrent twins.
  if (Formal) begin : g_formal
    always_comb begin
      if (rst_ni) begin
        assume (ok_stream_req);
        assume (ok_r_hold);
        assume (ok_r_legal);
        assume (ok_b_hold);
        assume (ok_b_legal);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && (Group == 0 || Group == 1)) begin
        assert (ok_ar_no_extra);
        assert (ok_ar_match);
        assert (ok_rd_no_spare);
        assert (ok_r_route);
        assert (ok_aw_no_extra);
        assert (ok_rsp_no_extra);
        assert (ok_rsp_err);
        assert (ok_idle);
      end
      if (rst_ni && (Group == 0 || Group == 2)) begin
        assert (ok_raw_order);
        assert (ok_raw_port);
        assert (ok_waw_port);
      end
      if (rst_ni && (Group == 0 || Group == 3)) begin
        assert (ok_aw_cover);
        assert (ok_data_byte);
        assert (ok_data_place);
      end
      if (rst_ni && (Group == 0 || Group == 4)) begin
        assert (ok_ar_stable);
        assert (ok_aw_stable);
        assert (ok_w_stable);
      end
    end

    // Reachability of the cases the bounded depths must cover. Each flag is
    // cleared when a new transfer is tracked.
    logic tr_meets_tw;
    logic tr_held_q, tw_aw_stall_q, tw_w_stall_q, tw_b_stall_q, tw_rsp_stall_q;

    assign tr_meets_tw = tr_q && tr_after_write_q && tw_q && lines_meet(tr_lines_q, tw_lines_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tr_held_q <= 1'b0;
        tw_aw_stall_q <= 1'b0;
        tw_w_stall_q <= 1'b0;
        tw_b_stall_q <= 1'b0;
        tw_rsp_stall_q <= 1'b0;
      end else begin
        if (tr_pick || tw_pick) tr_held_q <= 1'b0;
        else if (tr_meets_tw && !tw_b_q) tr_held_q <= 1'b1;
        if (tw_pick) begin
          tw_aw_stall_q <= 1'b0;
          tw_w_stall_q <= 1'b0;
          tw_b_stall_q <= 1'b0;
          tw_rsp_stall_q <= 1'b0;
        end else if (tw_q && !tw_rsp_q) begin
          if (!tw_aw_q && axi_aw_valid_o && !axi_aw_ready_i) tw_aw_stall_q <= 1'b1;
          if (!tw_wire_q && axi_w_valid_o && !axi_w_ready_i) tw_w_stall_q <= 1'b1;
          if (axi_b_valid_i && !axi_b_ready_o) tw_b_stall_q <= 1'b1;
          if (wr_rsp_valid_o[tw_stream_q] && !wr_rsp_ready_i[tw_stream_q]) tw_rsp_stall_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && Group == 5) begin
        cover (tr_at_ar && axi_ar_ready_i && tr_held_q && tr_meets_tw && tw_b_q);
        cover (tw_rsp_now);
        cover (tw_rsp_now && tw_rsp_stall_q);
        cover (tw_rsp_now && tw_aw_stall_q);
        cover (tw_rsp_now && tw_w_stall_q);
        cover (tw_rsp_now && tw_b_resp_q != AxiRespOkay);
        // B is never back-pressured with two writes outstanding
        if (MaxWrites > 2) cover (tw_rsp_now && tw_b_stall_q);
      end
    end

  end else begin : g_sim
`ifndef SYNTHESIS
    `define CZ_AXI_CHECK(name, ok) \
      name: assert property (@(posedge clk_i) disable iff (!rst_ni) (ok)) \
        else $error("%m: %s", `"name`");
    `CZ_AXI_CHECK(axi_env_stream_req, ok_stream_req)
    `CZ_AXI_CHECK(axi_env_r_hold, ok_r_hold)
    `CZ_AXI_CHECK(axi_env_r_legal, ok_r_legal)
    `CZ_AXI_CHECK(axi_env_b_hold, ok_b_hold)
    `CZ_AXI_CHECK(axi_env_b_legal, ok_b_legal)
    `CZ_AXI_CHECK(axi_ar_no_extra, ok_ar_no_extra)
    `CZ_AXI_CHECK(axi_ar_match, ok_ar_match)
    `CZ_AXI_CHECK(axi_rd_no_spare, ok_rd_no_spare)
    `CZ_AXI_CHECK(axi_r_route, ok_r_route)
    `CZ_AXI_CHECK(axi_aw_no_extra, ok_aw_no_extra)
    `CZ_AXI_CHECK(axi_aw_cover, ok_aw_cover)
    `CZ_AXI_CHECK(axi_rsp_no_extra, ok_rsp_no_extra)
    `CZ_AXI_CHECK(axi_rsp_err, ok_rsp_err)
    `CZ_AXI_CHECK(axi_idle, ok_idle)
    `CZ_AXI_CHECK(axi_raw_order, ok_raw_order)
    `CZ_AXI_CHECK(axi_raw_port, ok_raw_port)
    `CZ_AXI_CHECK(axi_waw_port, ok_waw_port)
    `CZ_AXI_CHECK(axi_data_byte, ok_data_byte)
    `CZ_AXI_CHECK(axi_data_place, ok_data_place)
    `CZ_AXI_CHECK(axi_ar_stable, ok_ar_stable)
    `CZ_AXI_CHECK(axi_aw_stable, ok_aw_stable)
    `CZ_AXI_CHECK(axi_w_stable, ok_w_stable)
    `undef CZ_AXI_CHECK
`endif
  end

endmodule
