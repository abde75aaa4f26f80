// Scoreboard at a small size with a free out-of-order shader, ordering, tag, return buffer and progress checks.
module cz_sb_formal
  import cz_pkg::*;
  import cz_sb_pkg::*;
#(
    parameter int unsigned NumEntries = 8,
    parameter int unsigned NumVisits = 4,
    parameter int unsigned PassLimit = cz_sb_pkg::ChainPassLimit,
    parameter int unsigned Check = 0  // 1 order, 2 tags, 3 return buffer, 4 progress, 5 links, 0 cover
) (
    input logic clk_i,

    // Packets
    input logic       in_valid_i,
    input logic       in_late_i,
    input logic       in_pkt_slot_i,
    input logic [1:0] in_cover_i,     // one lane in each quad at 4x
    input logic       in_last_i,
    input logic       in_mark_a_i,
    input logic       in_mark_b_i,

    // Shader and output
    input logic                          sh_req_ready_i,
    input logic                          sh_ret_valid_i,
    input logic [$clog2(NumEntries)-1:0] sh_ret_tag_i,
    input logic                          sh_ret_cover_i,
    input logic                          out_ready_i,

    // Tracked position and tag
    input logic                          track_pkt_slot_i,
    input logic                          track_quad_i,
    input logic [$clog2(NumEntries)-1:0] track_tag_i
);

  localparam int unsigned TagWidth = $clog2(NumEntries);
  localparam int unsigned PassWidth = $clog2(PassLimit + NumEntries + 1);

  typedef logic [TagWidth-1:0] tag_t;

  // ===========================================================================
  // RESET AND TRACKED CHOICES
  // ===========================================================================
  logic init_q = 1'b1;
  logic rst_ni;
  logic pos_slot_q;
  logic pos_quad_q;
  tag_t track_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      pos_slot_q <= track_pkt_slot_i;
      pos_quad_q <= track_quad_i;
      track_q <= track_tag_i;
    end
  end

  // ===========================================================================
  // SCOREBOARD
  // ===========================================================================
  surface_t surface;
  draw_ctx_t [NumCtx-1:0] ctx;
  pkt_req_t in_pkt;
  logic in_ready;
  logic out_valid;
  ds_req_t out_req;
  logic sh_req_valid;
  shader_req_t sh_req;
  logic sh_ret_ready;
  shader_ret_t sh_ret;
  logic idle;

  // 4x MSAA, context 0 late Z, context 1 early
  always_comb begin
    surface = '0;
    surface.valid = 1'b1;
    surface.msaa = MSAA_4X;
    ctx = '0;
    ctx[0].valid = 1'b1;
    ctx[0].late_z = 1'b1;
    ctx[1].valid = 1'b1;
  end

  // Tile slot 0, tag bit 0 marks packet A and bit 1 packet B
  always_comb begin
    in_pkt = '0;
    in_pkt.req.pkt_slot = {2'b00, in_pkt_slot_i};
    in_pkt.req.ctx = in_late_i ? ctx_t'(0) : ctx_t'(1);
    in_pkt.req.coverage[0] = in_cover_i[0];
    in_pkt.req.coverage[16] = in_cover_i[1];
    in_pkt.req.release_tile = in_last_i;
    in_pkt.req.tag = {14'b0, in_mark_b_i, in_mark_a_i};
  end

  always_comb begin
    sh_ret = '0;
    sh_ret.sb_tag = sb_tag_t'(sh_ret_tag_i);
    sh_ret.coverage[0] = sh_ret_cover_i;
  end

  cz_sb #(
      .NumEntries(NumEntries),
      .NumVisits (NumVisits),
      .PassLimit (PassLimit)
  ) u_sb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .surface_i     (surface),
      .ctx_i         (ctx),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (in_ready),
      .in_i          (in_pkt),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready_i),
      .out_o         (out_req),
      .sh_req_valid_o(sh_req_valid),
      .sh_req_ready_i(sh_req_ready_i),
      .sh_req_o      (sh_req),
      .sh_ret_valid_i(sh_ret_valid_i),
      .sh_ret_ready_o(sh_ret_ready),
      .sh_ret_i      (sh_ret),
      .idle_o        (idle)
  );

  // ===========================================================================
  // PACKET SOURCE
  // ===========================================================================
  // Packets hold under backpressure. A visit uses each packet slot once and ends
  // with its last packet. A is marked once and B once after A.
  logic in_fire;
  logic in_wait_q;
  logic [6:0] in_held_q;
  logic visit_open_q;
  logic [1:0] visit_used_q;
  logic a_sent_q, b_sent_q;
  logic a_on_pos_q, b_on_pos_q;
  logic a_late_q, b_late_q;
  logic in_on_pos;

  assign in_fire   = in_valid_i && in_ready;
  assign in_on_pos = (in_pkt_slot_i == pos_slot_q) && in_cover_i[pos_quad_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_wait_q <= 1'b0;
      visit_open_q <= 1'b0;
      visit_used_q <= '0;
      a_sent_q <= 1'b0;
      b_sent_q <= 1'b0;
      a_on_pos_q <= 1'b0;
      b_on_pos_q <= 1'b0;
    end else begin
      in_wait_q <= in_valid_i && !in_ready;
      if (in_fire) begin
        visit_open_q <= !in_last_i;
        visit_used_q <= in_last_i ? 2'b00 : (visit_used_q | (2'b01 << in_pkt_slot_i));
        if (in_mark_a_i) begin
          a_sent_q   <= 1'b1;
          a_on_pos_q <= in_on_pos;
          a_late_q   <= in_late_i;
        end
        if (in_mark_b_i) begin
          b_sent_q   <= 1'b1;
          b_on_pos_q <= in_on_pos;
          b_late_q   <= in_late_i;
        end
      end
    end
    in_held_q <= {in_late_i, in_pkt_slot_i, in_cover_i, in_last_i, in_mark_a_i, in_mark_b_i};
  end

  always_comb begin
    if (rst_ni) begin
      if (in_wait_q) begin
        assume (in_valid_i);
        assume ({in_late_i, in_pkt_slot_i, in_cover_i, in_last_i, in_mark_a_i, in_mark_b_i}
                == in_held_q);
      end
      if (in_valid_i) begin
        assume (!(visit_open_q && visit_used_q[in_pkt_slot_i]));
        assume (!(in_mark_a_i && a_sent_q));
        assume (!(in_mark_b_i && (b_sent_q || !a_sent_q || in_mark_a_i)));
      end
    end else begin
      assume (!in_valid_i);
    end
  end

  // ===========================================================================
  // SHADER
  // ===========================================================================
  // The shader returns any quad it holds, in any order, after any delay, with
  // lane 0 kept or discarded. It records the quads of A and B on the tracked
  // position, and what it returned for them.
  logic [NumEntries-1:0] held_q;
  logic sh_req_fire;
  logic sh_ret_fire;
  tag_t req_tag;
  logic req_on_pos;
  logic a_quad_q, b_quad_q;  // the quad was requested
  tag_t a_tag_q, b_tag_q;
  logic a_req_cover_q, b_req_cover_q;
  logic a_ret_q, b_ret_q;
  logic a_ret_cover_q, b_ret_cover_q;

  assign sh_req_fire = sh_req_valid && sh_req_ready_i;
  assign sh_ret_fire = sh_ret_valid_i && sh_ret_ready;
  assign req_tag = tag_t'(sh_req.sb_tag);
  assign req_on_pos = (sh_req.quad_index == {2'b00, pos_quad_q});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q   <= '0;
      a_quad_q <= 1'b0;
      b_quad_q <= 1'b0;
      a_ret_q  <= 1'b0;
      b_ret_q  <= 1'b0;
    end else begin
      if (sh_ret_fire) held_q[sh_ret_tag_i] <= 1'b0;
      if (sh_req_fire) begin
        held_q[req_tag] <= 1'b1;
        if (sh_req.pkt_tag[0] && req_on_pos) begin
          a_quad_q <= 1'b1;
          a_tag_q <= req_tag;
          a_req_cover_q <= sh_req.coverage[0];
        end
        if (sh_req.pkt_tag[1] && req_on_pos) begin
          b_quad_q <= 1'b1;
          b_tag_q <= req_tag;
          b_req_cover_q <= sh_req.coverage[0];
        end
      end
      if (sh_ret_fire && a_quad_q && !a_ret_q && (sh_ret_tag_i == a_tag_q)) begin
        a_ret_q <= 1'b1;
        a_ret_cover_q <= sh_ret_cover_i;
      end
      if (sh_ret_fire && b_quad_q && !b_ret_q && (sh_ret_tag_i == b_tag_q)) begin
        b_ret_q <= 1'b1;
        b_ret_cover_q <= sh_ret_cover_i;
      end
    end
  end

  always_comb begin
    if (rst_ni && sh_ret_valid_i) assume (held_q[sh_ret_tag_i]);
  end

  // ===========================================================================
  // OUTPUT
  // ===========================================================================
  logic out_fire;
  logic out_on_pos;
  logic out_cover_lane;
  logic a_pos_out_q, b_pos_out_q;  // left on the tracked position
  logic a_early_out_q, b_early_out_q;

  assign out_fire = out_valid && out_ready_i;
  assign out_cover_lane = out_req.coverage[{pos_quad_q, 4'b0000}];
  assign out_on_pos = (out_req.pkt_slot == {2'b00, pos_slot_q})
                    && (out_req.is_quad ? (out_req.quad_index == {2'b00, pos_quad_q})
                                        : out_cover_lane);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_pos_out_q   <= 1'b0;
      b_pos_out_q   <= 1'b0;
      a_early_out_q <= 1'b0;
      b_early_out_q <= 1'b0;
    end else if (out_fire) begin
      if (out_req.tag[0] && out_on_pos) a_pos_out_q <= 1'b1;
      if (out_req.tag[1] && out_on_pos) b_pos_out_q <= 1'b1;
      if (out_req.tag[0] && !out_req.is_quad) a_early_out_q <= 1'b1;
      if (out_req.tag[1] && !out_req.is_quad) b_early_out_q <= 1'b1;
    end
  end

  // ===========================================================================
  // TAG SHADOW
  // ===========================================================================
  // Allocation is the entry write in W, release is stage P.
  logic [NumEntries-1:0] live_q;
  logic [NumEntries-1:0] returned_q;
  logic [NumEntries-1:0] unread_q;
  logic wr_valid;
  tag_t wr_tag;
  logic rel_fire;
  tag_t rel_tag;
  logic buf_we;
  tag_t buf_waddr;
  logic buf_re;
  tag_t buf_raddr;

  assign wr_valid = u_sb.wr_valid;
  assign wr_tag = u_sb.wr_tag;
  assign rel_fire = u_sb.rel_fire;
  assign rel_tag = u_sb.rel_tag;
  assign buf_we = u_sb.u_release.u_return.we_i;
  assign buf_waddr = u_sb.u_release.u_return.waddr_i;
  assign buf_re = u_sb.u_release.u_return.re_i;
  assign buf_raddr = u_sb.u_release.u_return.raddr_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      returned_q <= '0;
      unread_q <= '0;
    end else begin
      if (rel_fire) begin
        live_q[rel_tag] <= 1'b0;
        returned_q[rel_tag] <= 1'b0;
      end
      if (sh_ret_fire) returned_q[sh_ret_tag_i] <= 1'b1;
      if (wr_valid) live_q[wr_tag] <= 1'b1;
      if (buf_re) unread_q[buf_raddr] <= 1'b0;
      if (buf_we) unread_q[buf_waddr] <= 1'b1;
    end
  end

  // ===========================================================================
  // PROGRESS
  // ===========================================================================
  // Releases of other tags while the tracked tag waits in the head register of
  // the ready queue, where it has returned and its predecessor is gone
  logic track_head;
  logic [PassWidth-1:0] passed_q;

  assign track_head = u_sb.u_table.head_valid_q && (u_sb.u_table.head_q.tag == track_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !track_head) passed_q <= '0;
    else if (rel_fire && (rel_tag != track_q) && (passed_q != '1)) passed_q <= passed_q + 1'b1;
  end

  // ===========================================================================
  // LINKS
  // ===========================================================================
  logic [NumEntries-1:0][TagWidth-1:0] succ;
  logic [NumEntries-1:0][TagWidth-1:0] succ_last_q;
  logic wr_last_q;

  assign succ = u_sb.u_table.succ_q;

  always_ff @(posedge clk_i) begin
    succ_last_q <= succ;
    wr_last_q   <= wr_valid;
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  always_comb begin
    if (rst_ni && (Check == 1)) begin
      // order on the tracked position, and early packets in packet order
      if (out_fire && out_on_pos && out_req.tag[0]) assert (!a_pos_out_q && !b_pos_out_q);
      if (out_fire && out_on_pos && out_req.tag[1]) assert (!b_pos_out_q);
      if (out_fire && out_on_pos && out_req.tag[1]) assert (!a_on_pos_q || a_pos_out_q);
      if (out_fire && !out_req.is_quad && out_req.tag[0]) assert (!b_early_out_q);

      // the returned lane of A and B on the tracked position
      if (out_fire && out_on_pos && out_req.is_quad && out_req.tag[0])
        assert (a_ret_q && (out_cover_lane == (a_ret_cover_q && a_req_cover_q)));
      if (out_fire && out_on_pos && out_req.is_quad && out_req.tag[1])
        assert (b_ret_q && (out_cover_lane == (b_ret_cover_q && b_req_cover_q)));
    end

    if (rst_ni && (Check == 2)) begin
      if (wr_valid) assert (!live_q[wr_tag]);
      if (rel_fire) assert (live_q[rel_tag] && returned_q[rel_tag]);
      if (sh_req_valid) assert ((32'(sh_req.sb_tag) < NumEntries) && !held_q[req_tag]);
      if (sh_req_valid) assert (live_q[req_tag] && !returned_q[req_tag]);
      if (idle) assert (live_q == '0);
    end

    if (rst_ni && (Check == 3)) begin
      if (buf_we) assert (!unread_q[buf_waddr]);
      if (buf_re) assert (unread_q[buf_raddr]);
    end

    if (rst_ni && (Check == 4)) assert (32'(passed_q) <= PassLimit + NumEntries - 1);

    // a successor pointer changes only after an entry write
    if (rst_ni && (Check == 5) && !wr_last_q) assert (succ == succ_last_q);
  end

  // ===========================================================================
  // COVER
  // ===========================================================================
  // B leaves the tracked position after A: A late and B converted, A late and
  // B early, A early and B late. A freed tag allocated again, every tag in use
  // with a packet waiting behind S, and a release from the chain register.
  logic b_out_pos;

  assign b_out_pos = rst_ni && out_fire && out_on_pos && out_req.tag[1] && a_on_pos_q;

  always_comb begin
    if (Check == 0) begin
      cover (b_out_pos && a_late_q && !b_late_q && out_req.is_quad);
      cover (b_out_pos && a_late_q && !out_req.is_quad);
      cover (b_out_pos && !a_late_q && a_early_out_q && out_req.is_quad);
      cover (rst_ni && u_sb.alloc && !u_sb.u_table.fresh_left);
      cover (rst_ni && !u_sb.u_table.fresh_left && !u_sb.u_table.freed_valid
             && u_sb.u_lookup.s_valid_q && u_sb.u_lookup.c_valid_q);
      cover (rst_ni && u_sb.rel_fire && u_sb.u_table.chain_valid_q);
    end
  end

  logic unused;
  assign unused = ^{out_req, sh_req};

endmodule
