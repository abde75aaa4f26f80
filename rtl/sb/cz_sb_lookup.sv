// Scoreboard lookup: packet compare, route, quad split and entry write.
module cz_sb_lookup
  import cz_pkg::*;
  import cz_sb_pkg::*;
#(
    parameter  int unsigned NumEntries = cz_pkg::NumSbEntries,
    parameter  int unsigned NumVisits  = cz_sb_pkg::NumVisitRecords,
    localparam int unsigned TagWidth   = $clog2(NumEntries),
    localparam int unsigned VisitWidth = $clog2(NumVisits)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input msaa_e                  msaa_i,
    input fmt_e                   fmt_i,
    input draw_ctx_t [NumCtx-1:0] ctx_i,

    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  pkt_req_t in_i,

    // Entry views
    input logic      [NumEntries-1:0] ent_valid_i,
    input key_t      [NumEntries-1:0] ent_key_i,
    input quad_idx_t [NumEntries-1:0] ent_quad_i,
    input logic      [NumEntries-1:0] ent_tail_i,

    // Release in stage P
    input logic                rel_fire_i,
    input logic [TagWidth-1:0] rel_tag_i,

    // Tag allocation
    input  logic                alloc_ready_i,
    output logic                alloc_o,
    input  logic [TagWidth-1:0] alloc_tag_i,

    // Entry write in stage W
    output logic                         wr_valid_o,
    output logic        [  TagWidth-1:0] wr_tag_o,
    output key_t                         wr_key_o,
    output quad_idx_t                    wr_quad_o,
    output logic        [VisitWidth-1:0] wr_visit_o,
    output logic                         wr_has_pred_o,
    output logic        [  TagWidth-1:0] wr_pred_o,
    output sb_payload_t                  wr_payload_o,

    // Visit records
    output logic                  vis_split_o,
    output logic                  vis_early_o,
    output logic                  vis_last_o,
    output logic [QuadIdxWidth:0] vis_quads_o,
    input  logic                  vis_split_ok_i,
    input  logic [VisitWidth-1:0] vis_visit_i,
    input  logic                  vis_pass_release_i,

    // Early queue
    output logic    early_valid_o,
    input  logic    early_ready_i,
    output ds_req_t early_o,

    output logic        sh_req_valid_o,
    input  logic        sh_req_ready_i,
    output shader_req_t sh_req_o,

    output logic busy_o
);
  `include "cz_assert.svh"

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [VisitWidth-1:0] visit_t;
  typedef logic [NumEntries-1:0] entry_vec_t;

  localparam int unsigned ReqCountWidth = $clog2(ShReqDepth + 1);
  localparam int unsigned LaneWidth = $clog2(PktSamples);

  function automatic tag_t encode(entry_vec_t vec);
    tag_t tag;
    tag = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (vec[i]) tag = tag | tag_t'(i);
    end
    return tag;
  endfunction

  // Corrections applied to every held match vector
  entry_vec_t rel_clear;
  entry_vec_t wr_onehot;
  logic w_valid_q;
  tag_t w_tag_q;
  key_t w_key_q;

  assign rel_clear = rel_fire_i ? (entry_vec_t'(1) << rel_tag_i) : '0;
  assign wr_onehot = entry_vec_t'(1) << w_tag_q;

  function automatic entry_vec_t correct(entry_vec_t vec, key_t key);
    entry_vec_t next;
    next = vec & ~rel_clear;
    if (w_valid_q && (w_key_q == key)) next = next | wr_onehot;
    return next;
  endfunction

  // ===========================================================================
  // STAGE C
  // ===========================================================================
  logic c_valid_q;
  pkt_req_t c_pkt_q;
  key_t c_key;
  entry_vec_t c_match;
  logic c_late;
  draw_id_t c_draw;
  logic r_take;

  assign c_key = key_of(c_pkt_q.req.slot, c_pkt_q.req.pkt_slot);
  assign c_late = ctx_i[c_pkt_q.req.ctx].late_z || ctx_i[c_pkt_q.req.ctx].depth_export;
  assign c_draw = ctx_i[c_pkt_q.req.ctx].draw_id;
  assign in_ready_o = !c_valid_q || r_take;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      c_match[i] = ent_valid_i[i] && (ent_key_i[i] == c_key);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c_valid_q <= 1'b0;
    else if (in_ready_o) c_valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) c_pkt_q <= in_i;
  end

  // ===========================================================================
  // STAGE R
  // ===========================================================================
  logic r_valid_q;
  pkt_req_t r_pkt_q;
  logic r_late_q;
  draw_id_t r_draw_q;
  entry_vec_t r_vec_q;
  key_t r_key;
  quad_mask_t r_quads;
  logic r_conflict;
  logic r_to_split;
  logic r_fire_split;
  logic r_fire_early;
  logic s_valid_q;
  key_t s_key;
  logic s_take;

  assign r_key = key_of(r_pkt_q.req.slot, r_pkt_q.req.pkt_slot);
  assign r_quads = covered_quads(r_pkt_q.req.coverage, msaa_i);

  // The W entry and the quads left in S are not in the table yet.
  assign r_conflict = (|r_vec_q) || (w_valid_q && (w_key_q == r_key))
                   || (s_valid_q && (s_key == r_key));
  assign r_to_split = (r_late_q || r_conflict) && (r_quads != '0);
  assign r_fire_split = r_valid_q && r_to_split && s_take && vis_split_ok_i;
  assign r_fire_early = r_valid_q && !r_to_split && early_ready_i;
  assign r_take = !r_valid_q || r_fire_split || r_fire_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r_valid_q <= 1'b0;
    else if (r_take) r_valid_q <= c_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_pkt_q  <= c_pkt_q;
      r_late_q <= c_late;
      r_draw_q <= c_draw;
      r_vec_q  <= correct(c_match, c_key);
    end else begin
      r_vec_q <= correct(r_vec_q, r_key);
    end
  end

  // Early packets, with the tile release held back while the visit has quads
  always_comb begin
    early_o = r_pkt_q.req;
    early_o.is_quad = 1'b0;
    early_o.quad_index = '0;
    early_o.bubble = 1'b0;
    early_o.release_tile = r_pkt_q.req.release_tile && vis_pass_release_i;
  end

  assign early_valid_o = r_valid_q && !r_to_split;

  assign vis_split_o = r_fire_split;
  assign vis_early_o = r_fire_early;
  assign vis_last_o = r_pkt_q.req.release_tile;
  assign vis_quads_o = ($bits(vis_quads_o))'($countones(r_quads));

  // ===========================================================================
  // STAGE S
  // ===========================================================================
  pkt_req_t s_pkt_q;
  draw_id_t s_draw_q;
  entry_vec_t s_vec_q;
  quad_mask_t s_left_q;
  visit_t s_visit_q;
  quad_idx_t s_quad;
  quad_mask_t s_left_next;
  entry_vec_t s_tail_vec;
  logic s_w_hit;
  logic s_has_pred;
  tag_t s_pred;
  logic s_fire;
  logic s_last_fire;
  logic req_room;
  logic req_push_ready;
  logic [ReqCountWidth-1:0] req_count;
  logic w_valid_d;

  assign s_key = key_of(s_pkt_q.req.slot, s_pkt_q.req.pkt_slot);

  always_comb begin
    s_quad = '0;
    for (int q = MaxQuadsPerPkt - 1; q >= 0; q--) begin
      if (s_left_q[q]) s_quad = quad_idx_t'(q);
    end
  end

  assign s_left_next = s_left_q & ~(quad_mask_t'(1) << s_quad);

  // Tail: the W entry first, then the table
  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      s_tail_vec[i] = s_vec_q[i] && ent_tail_i[i] && (ent_quad_i[i] == s_quad);
    end
  end

  assign s_w_hit = w_valid_q && (w_key_q == s_key) && (wr_quad_o == s_quad);
  assign s_has_pred = s_w_hit || (|s_tail_vec);
  assign s_pred = s_w_hit ? w_tag_q : encode(s_tail_vec);

  assign req_room = (32'(req_count) + 32'(w_valid_q)) < ShReqDepth;
  assign s_fire = s_valid_q && alloc_ready_i && req_room;
  assign s_last_fire = s_fire && (s_left_next == '0);
  assign s_take = !s_valid_q || s_last_fire;
  assign alloc_o = s_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_left_q  <= '0;
    end else if (s_take) begin
      s_valid_q <= r_fire_split;
      s_left_q  <= r_quads;
    end else if (s_fire) begin
      s_left_q <= s_left_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_take) begin
      s_pkt_q   <= r_pkt_q;
      s_draw_q  <= r_draw_q;
      s_vec_q   <= correct(r_vec_q, r_key);
      s_visit_q <= vis_visit_i;
    end else begin
      s_vec_q <= correct(s_vec_q, s_key);
    end
  end

  // QUAD LANES
  logic [QuadSamples-1:0] s_cov;
  quad_depth_t s_depth;
  logic [1:0] s_col;
  logic [1:0] s_row;

  always_comb begin
    s_cov   = '0;
    s_depth = '0;
    for (int j = 0; j < QuadSamples; j++) begin
      case (msaa_i)
        MSAA_1X: begin
          if (j < 4) begin
            s_cov[j]   = s_pkt_q.req.coverage[LaneWidth'(4*s_quad)+LaneWidth'(j)];
            s_depth[j] = depth_canon(s_pkt_q.req.depth[LaneWidth'(4*s_quad)+LaneWidth'(j)], fmt_i);
          end
        end
        MSAA_2X: begin
          if (j < 8) begin
            s_cov[j]   = s_pkt_q.req.coverage[LaneWidth'(8*s_quad)+LaneWidth'(j)];
            s_depth[j] = depth_canon(s_pkt_q.req.depth[LaneWidth'(8*s_quad)+LaneWidth'(j)], fmt_i);
          end
        end
        default: begin
          s_cov[j]   = s_pkt_q.req.coverage[LaneWidth'(16*s_quad)+LaneWidth'(j)];
          s_depth[j] = depth_canon(s_pkt_q.req.depth[LaneWidth'(16*s_quad)+LaneWidth'(j)], fmt_i);
        end
      endcase
    end
  end

  always_comb begin
    case (msaa_i)
      MSAA_1X: begin
        s_col = s_quad[1:0];
        s_row = {s_pkt_q.req.pkt_slot[0], s_quad[2]};
      end
      MSAA_2X: begin
        s_col = s_quad[1:0];
        s_row = s_pkt_q.req.pkt_slot[1:0];
      end
      default: begin
        s_col = {s_pkt_q.req.pkt_slot[0], s_quad[0]};
        s_row = s_pkt_q.req.pkt_slot[2:1];
      end
    endcase
  end

  // ===========================================================================
  // STAGE W
  // ===========================================================================
  quad_idx_t w_quad_q;
  visit_t w_visit_q;
  logic w_has_pred_q;
  tag_t w_pred_q;
  sb_payload_t w_payload_q;
  shader_req_t w_req_q;

  assign w_valid_d = s_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_valid_q <= 1'b0;
    else w_valid_q <= w_valid_d;
  end

  always_ff @(posedge clk_i) begin
    if (s_fire) begin
      w_tag_q <= alloc_tag_i;
      w_key_q <= s_key;
      w_quad_q <= s_quad;
      w_visit_q <= s_visit_q;
      w_has_pred_q <= s_has_pred;
      w_pred_q <= s_pred;
      w_payload_q <= '{
          tag: s_pkt_q.req.tag,
          quad_index: s_quad,
          slot: s_pkt_q.req.slot,
          pkt_slot: s_pkt_q.req.pkt_slot,
          ctx: s_pkt_q.req.ctx,
          force_pass: s_pkt_q.req.force_pass,
          back_facing: s_pkt_q.req.back_facing,
          use_stencil: s_pkt_q.req.use_stencil,
          coverage: s_cov
      };
      w_req_q <= '{
          sb_tag: sb_tag_t'(alloc_tag_i),
          pkt_tag: s_pkt_q.req.tag,
          quad_index: s_quad,
          draw_id: s_draw_q,
          layer: s_pkt_q.layer,
          quad_x: {s_pkt_q.tile_x, s_col},
          quad_y: {s_pkt_q.tile_y, s_row},
          coverage: s_cov,
          depth: s_depth
      };
    end
  end

  assign wr_valid_o = w_valid_q;
  assign wr_tag_o = w_tag_q;
  assign wr_key_o = w_key_q;
  assign wr_quad_o = w_quad_q;
  assign wr_visit_o = w_visit_q;
  assign wr_has_pred_o = w_has_pred_q;
  assign wr_pred_o = w_pred_q;
  assign wr_payload_o = w_payload_q;

  // SHADER REQUESTS
  cz_fifo #(
      .Width($bits(shader_req_t)),
      .Depth(ShReqDepth)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(w_valid_q),
      .push_ready_o(req_push_ready),
      .push_data_i (w_req_q),
      .pop_valid_o (sh_req_valid_o),
      .pop_ready_i (sh_req_ready_i),
      .pop_data_o  (sh_req_o),
      .count_o     (req_count)
  );

  assign busy_o = c_valid_q || r_valid_q || s_valid_q || w_valid_q || (req_count != '0);

  // CHECKS
  `CZ_ASSERT(req_fifo_room, w_valid_q |-> req_push_ready)
  `CZ_ASSERT(tail_one_hot, s_valid_q |-> $onehot0(s_tail_vec))
  `CZ_ASSERT(split_has_quad, s_valid_q |-> (s_left_q != '0))
  `CZ_ASSERT(route_not_late_empty, r_fire_early && r_late_q |-> (r_quads == '0))
  `CZ_ASSERT(vector_subset, r_valid_q |-> ((r_vec_q & ~ent_valid_i) == '0))
  `CZ_COVER(packet_converted, r_fire_split && !r_late_q)
  `CZ_COVER(tail_from_w, s_fire && s_w_hit)
  `CZ_COVER(tail_from_table, s_fire && !s_w_hit && (|s_tail_vec))
  `CZ_COVER(split_back_to_back, s_last_fire && r_fire_split)
  `CZ_COVER(early_past_split, r_fire_early && s_valid_q)

endmodule
