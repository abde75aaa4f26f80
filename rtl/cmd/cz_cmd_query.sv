// Occlusion query slots and their result writes.
module cz_cmd_query
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commands from the decoder
    input  logic                       begin_valid_i,
    input  logic  [QuerySlotWidth-1:0] begin_slot_i,
    input  logic                       end_valid_i,
    input  logic  [QuerySlotWidth-1:0] end_slot_i,
    input  addr_t                      end_addr_i,
    output logic  [ NumQuerySlots-1:0] active_o,
    output logic  [ NumQuerySlots-1:0] pending_o,

    // Contexts and retired counts
    input draw_ctx_t [       NumCtx-1:0] ctx_i,
    input logic                          retire_valid_i,
    input logic      [NumQuerySlots-1:0] retire_mask_i,
    input logic      [CtxCountWidth-1:0] retire_count_i,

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

    // Results
    output logic [NumQuerySlots-1:0] done_o,
    output logic                     done_valid_o,
    output logic                     idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned HalfWidth = QueryCountWidth / 2;
  localparam int unsigned LaneBytes = QueryCountWidth / 8;
  localparam int unsigned NumLanes = AxiBeatBytes / LaneBytes;
  localparam int unsigned LaneWidth = $clog2(NumLanes);
  localparam int unsigned BeatOffsetWidth = $clog2(AxiBeatBytes);
  localparam int unsigned LaneOffsetWidth = $clog2(LaneBytes);

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_SEND,
    WR_RESP
  } wr_state_e;

  logic [NumQuerySlots-1:0] active_d, active_q;
  logic [NumQuerySlots-1:0] ending_d, ending_q;
  logic [NumQuerySlots-1:0] done_d, done_q;
  addr_t [NumQuerySlots-1:0] addr_d, addr_q;
  logic [NumQuerySlots-1:0][HalfWidth-1:0] acc_lo_d, acc_lo_q;
  logic [NumQuerySlots-1:0][HalfWidth-1:0] acc_hi_d, acc_hi_q;
  logic [NumQuerySlots-1:0] carry_d, carry_q;
  logic hi_valid_d, hi_valid_q;
  logic [NumQuerySlots-1:0] hi_mask_d, hi_mask_q;
  logic [CtxCountWidth-HalfWidth-1:0] hi_add_d, hi_add_q;

  logic [NumQuerySlots-1:0] counting;
  logic [NumQuerySlots-1:0] ready_to_write;
  logic pick_valid;
  logic [QuerySlotWidth-1:0] pick_slot;
  logic [LaneWidth-1:0] pick_lane;

  wr_state_e state_d, state_q;
  logic [QuerySlotWidth-1:0] wr_slot_d, wr_slot_q;
  mem_req_t wr_req_d, wr_req_q;
  mem_wdata_t wr_data_d, wr_data_q;
  logic req_sent_d, req_sent_q;
  logic data_sent_d, data_sent_q;
  logic wr_done;

  // SLOTS STILL COUNTING
  always_comb begin
    for (int s = 0; s < NumQuerySlots; s++) begin
      counting[s] = (retire_valid_i && retire_mask_i[s]) || (hi_valid_q && hi_mask_q[s]);
      for (int c = 0; c < NumCtx; c++) begin
        counting[s] = counting[s] || (ctx_i[c].valid && ctx_i[c].query_mask[s]);
      end
      ready_to_write[s] = ending_q[s] && !counting[s];
    end
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int s = NumQuerySlots - 1; s >= 0; s--) begin
      if (ready_to_write[s]) begin
        pick_valid = 1'b1;
        pick_slot  = QuerySlotWidth'(s);
      end
    end
  end

  assign pick_lane  = addr_q[pick_slot][LaneOffsetWidth+:LaneWidth];

  // ACCUMULATE
  // The 64-bit add is split over two clocks, low half with its carry first.
  assign hi_valid_d = retire_valid_i;
  assign hi_mask_d  = retire_valid_i ? retire_mask_i : '0;
  assign hi_add_d   = retire_valid_i ? retire_count_i[CtxCountWidth-1:HalfWidth] : '0;

  always_comb begin
    acc_lo_d = acc_lo_q;
    acc_hi_d = acc_hi_q;
    carry_d  = carry_q;
    for (int s = 0; s < NumQuerySlots; s++) begin
      if (retire_valid_i && retire_mask_i[s]) begin
        {carry_d[s], acc_lo_d[s]} = {1'b0, acc_lo_q[s]} + (HalfWidth + 1)'(retire_count_i[HalfWidth-1:0]);
      end
      if (hi_valid_q && hi_mask_q[s]) begin
        acc_hi_d[s] = acc_hi_q[s] + HalfWidth'(hi_add_q) + HalfWidth'(carry_q[s]);
      end
      if (begin_valid_i && (begin_slot_i == QuerySlotWidth'(s))) begin
        acc_lo_d[s] = '0;
        acc_hi_d[s] = '0;
        carry_d[s]  = 1'b0;
      end
    end
  end

  // SLOT STATE
  assign wr_done = (state_q == WR_RESP) && qry_wr_rsp_valid_i;

  always_comb begin
    active_d = active_q;
    ending_d = ending_q;
    done_d   = done_q;
    addr_d   = addr_q;
    if (begin_valid_i) begin
      active_d[begin_slot_i] = 1'b1;
      done_d[begin_slot_i]   = 1'b0;
    end
    if (end_valid_i) begin
      active_d[end_slot_i] = 1'b0;
      ending_d[end_slot_i] = 1'b1;
      addr_d[end_slot_i]   = end_addr_i;
    end
    if (wr_done) begin
      ending_d[wr_slot_q] = 1'b0;
      done_d[wr_slot_q]   = 1'b1;
    end
  end

  // RESULT WRITE
  always_comb begin
    state_d = state_q;
    wr_slot_d = wr_slot_q;
    wr_req_d = wr_req_q;
    wr_data_d = wr_data_q;
    req_sent_d = req_sent_q;
    data_sent_d = data_sent_q;
    unique case (state_q)
      WR_IDLE: begin
        if (pick_valid) begin
          state_d = WR_SEND;
          wr_slot_d = pick_slot;
          wr_req_d.addr = {addr_q[pick_slot][AddrWidth-1:BeatOffsetWidth], BeatOffsetWidth'(0)};
          wr_req_d.len = '0;
          wr_data_d.data = '0;
          wr_data_d.data[pick_lane*QueryCountWidth+:QueryCountWidth] = {
            acc_hi_q[pick_slot], acc_lo_q[pick_slot]
          };
          wr_data_d.strb = '0;
          wr_data_d.strb[pick_lane*LaneBytes+:LaneBytes] = '1;
          wr_data_d.last = 1'b1;
          req_sent_d = 1'b0;
          data_sent_d = 1'b0;
        end
      end
      WR_SEND: begin
        if (qry_wr_req_valid_o && qry_wr_req_ready_i) req_sent_d = 1'b1;
        if (qry_wr_valid_o && qry_wr_ready_i) data_sent_d = 1'b1;
        if (req_sent_d && data_sent_d) state_d = WR_RESP;
      end
      WR_RESP: begin
        if (qry_wr_rsp_valid_i) state_d = WR_IDLE;
      end
      default: state_d = WR_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      ending_q <= '0;
      done_q <= '0;
      addr_q <= '0;
      acc_lo_q <= '0;
      acc_hi_q <= '0;
      carry_q <= '0;
      hi_valid_q <= 1'b0;
      hi_mask_q <= '0;
      hi_add_q <= '0;
      state_q <= WR_IDLE;
      wr_slot_q <= '0;
      wr_req_q <= '0;
      wr_data_q <= '0;
      req_sent_q <= 1'b0;
      data_sent_q <= 1'b0;
    end else begin
      active_q <= active_d;
      ending_q <= ending_d;
      done_q <= done_d;
      addr_q <= addr_d;
      acc_lo_q <= acc_lo_d;
      acc_hi_q <= acc_hi_d;
      carry_q <= carry_d;
      hi_valid_q <= hi_valid_d;
      hi_mask_q <= hi_mask_d;
      hi_add_q <= hi_add_d;
      state_q <= state_d;
      wr_slot_q <= wr_slot_d;
      wr_req_q <= wr_req_d;
      wr_data_q <= wr_data_d;
      req_sent_q <= req_sent_d;
      data_sent_q <= data_sent_d;
    end
  end

  // STREAM PORTS
  assign qry_rd_req_valid_o = 1'b0;
  assign qry_rd_req_o = '0;
  assign qry_rd_ready_o = 1'b1;
  assign qry_wr_req_valid_o = (state_q == WR_SEND) && !req_sent_q;
  assign qry_wr_req_o = wr_req_q;
  assign qry_wr_valid_o = (state_q == WR_SEND) && !data_sent_q;
  assign qry_wr_o = wr_data_q;
  assign qry_wr_rsp_ready_o = 1'b1;

  logic unused_read_side;
  assign unused_read_side = ^{qry_rd_req_ready_i, qry_rd_i};

  assign active_o = active_q;
  assign pending_o = ending_q;
  assign done_o = done_q;
  assign done_valid_o = wr_done;
  assign idle_o = (ending_q == '0) && (state_q == WR_IDLE) && !hi_valid_q;

  // CHECKS
  `CZ_ASSERT_HANDSHAKE(qry_wr_req, qry_wr_req_valid_o, qry_wr_req_ready_i, qry_wr_req_o)
  `CZ_ASSERT_HANDSHAKE(qry_wr_data, qry_wr_valid_o, qry_wr_ready_i, qry_wr_o)
  `CZ_ASSERT(
      qry_begin_idle_slot,
      begin_valid_i |-> !active_q[begin_slot_i] && !ending_q[begin_slot_i] && !counting[begin_slot_i])
  `CZ_ASSERT(qry_end_active_slot, end_valid_i |-> active_q[end_slot_i])
  `CZ_ASSERT(qry_no_read_data, !qry_rd_valid_i)
  `CZ_ASSERT(qry_rsp_expected, qry_wr_rsp_valid_i |-> (state_q == WR_RESP))
  `CZ_ASSERT(qry_addr_aligned, end_valid_i |-> (end_addr_i[LaneOffsetWidth-1:0] == '0))
  `CZ_ASSERT_KNOWN(qry_wr_valid_known, qry_wr_valid_o)
  `CZ_COVER(qry_cover_two_ready, $countones(ready_to_write) > 1)
  `CZ_COVER(qry_cover_carry, hi_valid_q && |(carry_q & hi_mask_q))
  `CZ_COVER(qry_cover_rsp_err, wr_done && qry_wr_rsp_i.err)

endmodule
