// Scoreboard release datapath: payload RAM, return buffer and quad requests.
module cz_sb_release
  import cz_pkg::*;
  import cz_sb_pkg::*;
#(
    parameter  int unsigned NumEntries = cz_pkg::NumSbEntries,
    localparam int unsigned TagWidth   = $clog2(NumEntries)
) (
    input logic  clk_i,
    input logic  rst_ni,
    input msaa_e msaa_i,

    // Payload written in stage W
    input logic                       wr_valid_i,
    input logic        [TagWidth-1:0] wr_tag_i,
    input sb_payload_t                wr_payload_i,

    // Shader return
    input logic        ret_valid_i,
    input shader_ret_t ret_i,

    // Release in stage P
    output logic                credit_o,
    input  logic                rel_fire_i,
    input  logic [TagWidth-1:0] rel_tag_i,
    input  logic                rel_tile_i,

    // Release queue toward the merge
    output logic    rq_valid_o,
    input  logic    rq_ready_i,
    output ds_req_t rq_o,

    output logic busy_o
);
  `include "cz_assert.svh"

  localparam int unsigned RqCountWidth = $clog2(RelQueueDepth + 1);

  // ===========================================================================
  // RAMS
  // ===========================================================================
  sb_payload_t payload_rdata;
  sb_ret_word_t ret_rdata;
  sb_ret_word_t ret_wdata;

  logic [TagWidth-1:0] ret_tag;

  assign ret_tag   = TagWidth'(ret_i.sb_tag);
  assign ret_wdata = '{coverage: ret_i.coverage, depth: ret_i.depth};

  cz_sb_ram #(
      .Depth(NumEntries),
      .Width($bits(sb_payload_t))
  ) u_payload (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rel_fire_i),
      .raddr_i(rel_tag_i),
      .rdata_o(payload_rdata),
      .we_i   (wr_valid_i),
      .waddr_i(wr_tag_i),
      .wdata_i(wr_payload_i)
  );

  cz_sb_ram #(
      .Depth(NumEntries),
      .Width($bits(sb_ret_word_t))
  ) u_return (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rel_fire_i),
      .raddr_i(rel_tag_i),
      .rdata_o(ret_rdata),
      .we_i   (ret_valid_i),
      .waddr_i(ret_tag),
      .wdata_i(ret_wdata)
  );

  // ===========================================================================
  // STAGES M AND F
  // ===========================================================================
  logic m_valid_q, f_valid_q;
  logic m_tile_q, f_tile_q;
  sb_payload_t  f_payload_q;
  sb_ret_word_t f_ret_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
      m_tile_q  <= 1'b0;
      f_tile_q  <= 1'b0;
    end else begin
      m_valid_q <= rel_fire_i;
      f_valid_q <= m_valid_q;
      m_tile_q  <= rel_tile_i;
      f_tile_q  <= m_tile_q;
    end
  end

  // RAM outputs are registered before use.
  always_ff @(posedge clk_i) begin
    if (m_valid_q) begin
      f_payload_q <= payload_rdata;
      f_ret_q <= ret_rdata;
    end
  end

  // ===========================================================================
  // RELEASE QUEUE
  // ===========================================================================
  // The queue keeps the RAM words, and the request is built at its head.
  sb_release_t f_entry;
  sb_release_t head;
  logic rq_push_ready;
  logic [RqCountWidth-1:0] rq_count;

  assign f_entry = '{payload: f_payload_q, ret: f_ret_q, release_tile: f_tile_q};

  cz_fifo #(
      .Width($bits(sb_release_t)),
      .Depth(RelQueueDepth)
  ) u_rel_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(f_valid_q),
      .push_ready_o(rq_push_ready),
      .push_data_i (f_entry),
      .pop_valid_o (rq_valid_o),
      .pop_ready_i (rq_ready_i),
      .pop_data_o  (head),
      .count_o     (rq_count)
  );

  // QUAD REQUEST
  logic [QuadSamples-1:0] head_cov;

  assign head_cov = head.ret.coverage & head.payload.coverage;

  always_comb begin
    rq_o = '0;
    rq_o.is_quad = 1'b1;
    rq_o.quad_index = head.payload.quad_index;
    rq_o.slot = head.payload.slot;
    rq_o.pkt_slot = head.payload.pkt_slot;
    rq_o.ctx = head.payload.ctx;
    rq_o.force_pass = head.payload.force_pass;
    rq_o.back_facing = head.payload.back_facing;
    rq_o.use_stencil = head.payload.use_stencil;
    rq_o.tag = head.payload.tag;
    rq_o.release_tile = head.release_tile;
    rq_o.bubble = 1'b0;
    for (int lane = 0; lane < PktSamples; lane++) begin
      if (lane_in_quad(lane, head.payload.quad_index, msaa_i)) begin
        rq_o.coverage[lane] = head_cov[lane_element(lane, msaa_i)];
        rq_o.depth[lane] = head.ret.depth[lane_element(lane, msaa_i)];
      end
    end
  end

  // Room for the new release and the two in M and F
  assign credit_o = (32'(rq_count) + 32'(m_valid_q) + 32'(f_valid_q)) < RelQueueDepth;
  assign busy_o   = m_valid_q || f_valid_q || (rq_count != '0);

  // CHECKS
`ifndef SYNTHESIS
  // Return buffer words written and not yet read
  logic [NumEntries-1:0] ret_unread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ret_unread_q <= '0;
    else begin
      if (rel_fire_i) ret_unread_q[rel_tag_i] <= 1'b0;
      if (ret_valid_i) ret_unread_q[ret_tag] <= 1'b1;
    end
  end

  `CZ_ASSERT(return_no_overwrite, ret_valid_i |-> !ret_unread_q[ret_tag])
  `CZ_ASSERT(release_reads_return, rel_fire_i |-> ret_unread_q[rel_tag_i])
`endif
  `CZ_ASSERT(rel_queue_room, f_valid_q |-> rq_push_ready)
  `CZ_ASSERT(release_credit, rel_fire_i |-> credit_o)
  `CZ_COVER(release_discarded, rq_valid_o && (head_cov == '0))
  `CZ_COVER(release_tile_on_quad, rq_valid_o && head.release_tile)

endmodule
