// Metadata cache tag pipeline: tag read, hit check, line allocation and line state.
module cz_meta_tag
  import cz_pkg::*;
  import cz_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic in_valid_i,
    output logic in_ready_o,
    input meta_slot_t in_i,

    output logic       out_valid_o,
    input  logic       out_ready_i,
    output exec_slot_t out_o,

    output logic        alloc_valid_o,
    input  logic        alloc_ready_i,
    input  miss_id_t    alloc_id_i,
    output miss_alloc_t alloc_o,

    input logic install_valid_i,  // fill written, line usable
    input set_t install_set_i,
    input way_t install_way_i,
    input logic install_dirty_i,

    input logic write_valid_i,  // entry updated
    input set_t write_set_i,
    input way_t write_way_i,

    input logic clean_valid_i,  // line written back by the walk
    input set_t clean_set_i,
    input way_t clean_way_i,
    input logic invalidate_i,

    input  logic                              tag_read_i,      // walk tag read, data next cycle
    input  set_t                              tag_read_set_i,
    output tag_t [MetaWays-1:0]               tag_read_o,
    output logic [MetaSets-1:0][MetaWays-1:0] valid_o,
    output logic [MetaSets-1:0][MetaWays-1:0] dirty_o,

    output logic      [NumPend-1:0] pend_valid_o,  // updates held in the buffer and stages
    output meta_upd_t [NumPend-1:0] pend_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned NumOps = 2;  // lookup copy and update copy of the tags
  localparam int unsigned OpLk = 0;
  localparam int unsigned OpUpd = 1;

  // ===========================================================================
  // LINE STATE
  // ===========================================================================
  logic [MetaSets-1:0][MetaWays-1:0] valid_q, valid_d;
  logic [MetaSets-1:0][MetaWays-1:0] pending_q, pending_d;
  logic [MetaSets-1:0][MetaWays-1:0] dirty_q, dirty_d;
  logic [MetaSets-1:0][2:0] plru_q, plru_d;

  assign valid_o = valid_q;
  assign dirty_o = dirty_q;

  // ===========================================================================
  // INPUT BUFFER
  // ===========================================================================
  // Slots wait in flops ahead of the read stage. The port is ready while an
  // entry is free, so the ready comes from a register and not from the hit
  // and allocation logic of the check stage.
  meta_slot_t [TagBufDepth-1:0] buf_q, buf_d;
  logic [TagBufDepth-1:0] buf_valid_q, buf_valid_d;  // entry 0 is the head
  logic head_valid;
  meta_slot_t head;
  logic buf_push;
  logic in_take;

  assign in_ready_o = !buf_valid_q[TagBufDepth-1];
  assign buf_push = in_valid_i && in_ready_o;
  assign head_valid = buf_valid_q[0];
  assign head = buf_q[0];

  always_comb begin
    logic placed;
    buf_d = buf_q;
    buf_valid_d = buf_valid_q;
    if (in_take) begin
      for (int e = 0; e < TagBufDepth - 1; e++) begin
        buf_d[e] = buf_q[e+1];
        buf_valid_d[e] = buf_valid_q[e+1];
      end
      buf_valid_d[TagBufDepth-1] = 1'b0;
    end
    placed = 1'b0;
    for (int e = 0; e < TagBufDepth; e++) begin
      if (buf_push && !placed && !buf_valid_d[e]) begin
        buf_d[e] = in_i;
        buf_valid_d[e] = 1'b1;
        placed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) buf_valid_q <= '0;
    else buf_valid_q <= buf_valid_d;
  end

  always_ff @(posedge clk_i) begin
    buf_q <= buf_d;
  end

  // ===========================================================================
  // TAG ARRAYS
  // ===========================================================================
  // Two copies so that the lookup and the update of one slot read in the same
  // cycle. Every allocation writes both. A row holds the tags of all ways of a
  // set, so an allocation writes the whole row from the check stage's copy.
  logic tag_re;
  set_t [NumOps-1:0] tag_raddr;
  tag_t [NumOps-1:0][MetaWays-1:0] tag_rdata;
  logic tag_we;
  set_t tag_waddr;
  tag_t [MetaWays-1:0] tag_wdata;

  always_comb begin
    tag_raddr[OpLk]  = set_of(head.lk.tile_index);
    tag_raddr[OpUpd] = set_of(head.upd.tile_index);
    if (tag_read_i) tag_raddr[OpLk] = tag_read_set_i;
  end
  assign tag_re = in_take || tag_read_i;
  assign tag_read_o = tag_rdata[OpLk];

  for (genvar o = 0; o < NumOps; o++) begin : g_copy
    cz_ram_1r1w #(
        .Depth(MetaSets),
        .Width(MetaWays * TagWidth)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .re_i   (tag_re),
        .raddr_i(tag_raddr[o]),
        .rdata_o(tag_rdata[o]),
        .we_i   (tag_we),
        .waddr_i(tag_waddr),
        .wdata_i(tag_wdata)
    );
  end

  // ===========================================================================
  // READ STAGE
  // ===========================================================================
  // The array does not see an allocation written in the cycle it is read, and
  // its output is held while this stage waits, so allocations are kept in an
  // override per way until the slot moves on.
  logic rd_valid_q;
  meta_slot_t rd_q;
  logic [NumOps-1:0][MetaWays-1:0] ovr_valid_q, ovr_valid_d;
  tag_t [NumOps-1:0][MetaWays-1:0] ovr_tag_q, ovr_tag_d;
  tag_t [NumOps-1:0][MetaWays-1:0] rd_tags;
  logic rd_move;

  logic alloc_fire;
  set_t alloc_set;
  way_t alloc_way;
  tag_t alloc_tag;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t op_set(meta_slot_t s, int unsigned op);
    return (op == OpLk) ? set_of(s.lk.tile_index) : set_of(s.upd.tile_index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int o = 0; o < NumOps; o++) begin
      for (int w = 0; w < MetaWays; w++) begin
        rd_tags[o][w] = ovr_valid_q[o][w] ? ovr_tag_q[o][w] : tag_rdata[o][w];
      end
    end
  end

  always_comb begin
    ovr_valid_d = ovr_valid_q;
    ovr_tag_d   = ovr_tag_q;
    if (in_take) ovr_valid_d = '0;
    for (int o = 0; o < NumOps; o++) begin
      if (alloc_fire && ((in_take && op_set(
              head, o
          ) == alloc_set) || (!in_take && op_set(
              rd_q, o
          ) == alloc_set))) begin
        ovr_valid_d[o][alloc_way] = 1'b1;
        ovr_tag_d[o][alloc_way]   = alloc_tag;
      end
    end
  end

  // ===========================================================================
  // CHECK STAGE
  // ===========================================================================
  function automatic logic [2:0] plru_touch(logic [2:0] tree, way_t way);
    logic [2:0] t;
    t = tree;
    t[0] = !way[1];
    if (!way[1]) t[1] = !way[0];
    else t[2] = !way[0];
    return t;
  endfunction

  logic ck_valid_q;
  meta_slot_t ck_q;
  tag_t [NumOps-1:0][MetaWays-1:0] ck_tags_q, ck_tags_d;
  logic [NumOps-1:0] ck_done_q, ck_done_d;  // allocated in an earlier cycle
  way_t [NumOps-1:0] ck_way_q, ck_way_d;
  miss_id_t [NumOps-1:0] ck_id_q, ck_id_d;

  logic [NumOps-1:0] op_valid;
  set_t [NumOps-1:0] op_set_v;
  tag_t [NumOps-1:0] op_tag;
  logic [NumOps-1:0][MetaWays-1:0] op_hit;
  logic [NumOps-1:0] op_hit_any;
  way_t [NumOps-1:0] op_hit_way;
  logic [NumOps-1:0] op_need;
  logic [NumOps-1:0] op_resolved;
  way_t [NumOps-1:0] op_way;
  logic [NumOps-1:0] op_alloc;
  miss_id_t [NumOps-1:0] op_id;

  // Line state rows of the check stage's sets and each operation's first and
  // second victim choice, all written in the cycle before the check. The
  // second choice is the victim with the first one excluded as well.
  logic [NumOps-1:0][MetaWays-1:0] row_valid_q, row_valid_d;
  logic [NumOps-1:0][MetaWays-1:0] row_pending_q, row_pending_d;
  logic [NumOps-1:0][2:0] row_plru_q, row_plru_d;
  logic [NumOps-1:0][1:0] cand_found_q, cand_found_d;
  way_t [NumOps-1:0][1:0] cand_way_q, cand_way_d;
  logic [NumOps-1:0][1:0] cand_valid;
  tag_t [NumOps-1:0][1:0] cand_tag;
  logic [NumOps-1:0] op_second;  // other operation hits the first choice
  logic [NumOps-1:0] op_victim_found;
  way_t [NumOps-1:0] op_victim_way;
  logic [NumOps-1:0] op_victim_valid;
  tag_t [NumOps-1:0] op_victim_tag;
  logic [NumOps-1:0] op_miss;
  logic [NumOps-1:0] op_claim;  // allocates this cycle if it finds a victim
  logic [NumOps-1:0] op_fire;

  logic alloc_op;  // operation allocating this cycle
  logic alloc_want;
  logic victim_found;
  way_t victim_way;
  logic ck_move;

  always_comb begin
    op_valid[OpLk] = ck_q.lk_valid && !ck_q.lk.tile.end_of_draw;
    op_valid[OpUpd] = ck_q.upd_valid;
    op_set_v[OpLk] = set_of(ck_q.lk.tile_index);
    op_set_v[OpUpd] = set_of(ck_q.upd.tile_index);
    op_tag[OpLk] = tag_of(ck_q.lk.tile_index);
    op_tag[OpUpd] = tag_of(ck_q.upd.tile_index);

    for (int o = 0; o < NumOps; o++) begin
      op_hit_way[o] = '0;
      for (int w = 0; w < MetaWays; w++) begin
        op_hit[o][w] = row_valid_q[o][w] && (ck_tags_q[o][w] == op_tag[o]);
        if (op_hit[o][w]) op_hit_way[o] = way_t'(w);
      end
      op_hit_any[o] = |op_hit[o];
      op_need[o] = ck_valid_q && op_valid[o] && !ck_done_q[o];
      op_miss[o] = op_need[o] && !op_hit_any[o];
    end

    // Only the other operation's hit on the first choice follows the compare
    for (int o = 0; o < NumOps; o++) begin
      int unsigned other;
      other = (o == OpLk) ? OpUpd : OpLk;
      for (int c = 0; c < 2; c++) begin
        cand_valid[o][c] = row_valid_q[o][cand_way_q[o][c]];
        cand_tag[o][c]   = ck_tags_q[o][cand_way_q[o][c]];
      end
      op_second[o] = op_valid[other] && op_set_v[other] == op_set_v[o] && !ck_done_q[other] &&
          op_hit[other][cand_way_q[o][0]];
      op_victim_found[o] = cand_found_q[o][op_second[o]];
      op_victim_way[o] = cand_way_q[o][op_second[o]];
      op_victim_valid[o] = cand_valid[o][op_second[o]];
      op_victim_tag[o] = cand_tag[o][op_second[o]];
    end

    // One allocation per cycle, lookup first
    op_claim[OpLk] = op_miss[OpLk];
    op_claim[OpUpd] = op_miss[OpUpd] && !op_miss[OpLk];
    alloc_want = |op_claim;
    alloc_op = op_claim[OpUpd];
    victim_found = op_victim_found[alloc_op];
    victim_way = op_victim_way[alloc_op];
    for (int o = 0; o < NumOps; o++) begin
      op_fire[o] = op_claim[o] && op_victim_found[o] && alloc_ready_i;
    end

    alloc_valid_o = |(op_claim & op_victim_found);
    alloc_fire = |op_fire;
    alloc_set = op_set_v[alloc_op];
    alloc_way = victim_way;
    alloc_tag = op_tag[alloc_op];
    alloc_o.line = alloc_op ? line_of(ck_q.upd.tile_index) : line_of(ck_q.lk.tile_index);
    alloc_o.set = alloc_set;
    alloc_o.way = victim_way;
    alloc_o.victim_valid = op_victim_valid[alloc_op];
    alloc_o.victim_line = {op_victim_tag[alloc_op], alloc_set};

    // Resolution of both operations. The location follows the claim rather
    // than the fire, so the miss queue's ready reaches only out_valid_o. The
    // two differ only while the slot is not offered.
    for (int o = 0; o < NumOps; o++) begin
      op_way[o] = ck_done_q[o] ? ck_way_q[o] : op_hit_way[o];
      op_alloc[o] = ck_done_q[o];
      op_id[o] = ck_id_q[o];
      op_resolved[o] = !op_need[o] || op_hit_any[o] || op_fire[o];
      if (op_claim[o]) begin
        op_way[o] = op_victim_way[o];
        op_alloc[o] = 1'b1;
        op_id[o] = alloc_id_i;
      end
    end
  end

  // Exec slot
  always_comb begin
    out_valid_o = ck_valid_q && op_resolved[OpLk] && op_resolved[OpUpd];
    out_o.lk_valid = ck_q.lk_valid;
    out_o.lk = ck_q.lk;
    out_o.lk_stamp = ck_q.lk_stamp;
    out_o.lk_loc.read = op_valid[OpLk];
    out_o.lk_loc.set = op_set_v[OpLk];
    out_o.lk_loc.way = op_way[OpLk];
    out_o.lk_loc.pos = pos_of(ck_q.lk.tile_index);
    out_o.lk_loc.alloc = op_alloc[OpLk];
    out_o.lk_loc.miss_id = op_id[OpLk];
    out_o.upd_valid = ck_q.upd_valid;
    out_o.upd = ck_q.upd;
    out_o.upd_loc.read = op_valid[OpUpd];
    out_o.upd_loc.set = op_set_v[OpUpd];
    out_o.upd_loc.way = op_way[OpUpd];
    out_o.upd_loc.pos = pos_of(ck_q.upd.tile_index);
    out_o.upd_loc.alloc = op_alloc[OpUpd];
    out_o.upd_loc.miss_id = op_id[OpUpd];
    // Locations of absent operations and end-of-draw beats are held at zero
    if (!op_valid[OpLk]) out_o.lk_loc = '0;
    if (!op_valid[OpUpd]) out_o.upd_loc = '0;
  end

  assign ck_move = !ck_valid_q || (out_valid_o && out_ready_i);
  assign rd_move = !rd_valid_q || ck_move;
  assign in_take = head_valid && rd_move && !tag_read_i;

  // Check stage tags follow allocations while the slot waits
  always_comb begin
    ck_tags_d = ck_tags_q;
    ck_done_d = ck_done_q;
    ck_way_d  = ck_way_q;
    ck_id_d   = ck_id_q;
    if (ck_move) begin
      ck_tags_d = rd_tags;
      ck_done_d = '0;
    end else begin
      for (int o = 0; o < NumOps; o++) begin
        if (op_fire[o]) begin
          ck_done_d[o] = 1'b1;
          ck_way_d[o]  = op_victim_way[o];
          ck_id_d[o]   = alloc_id_i;
        end
      end
    end
    for (int o = 0; o < NumOps; o++) begin
      if (alloc_fire && ((ck_move && op_set(
              rd_q, o
          ) == alloc_set) || (!ck_move && op_set_v[o] == alloc_set))) begin
        ck_tags_d[o][alloc_way] = alloc_tag;
      end
    end
  end

  // ===========================================================================
  // VICTIM CANDIDATES
  // ===========================================================================
  // The rows and candidates take this cycle's line state updates, so the
  // check stage never selects a set's state itself. A victim is neither
  // pending nor the line the other operation uses. It is the first invalid
  // way, else the pseudo-LRU way, else the first way left.
  function automatic way_t pick_way(logic [MetaWays-1:0] ok, logic [MetaWays-1:0] valid,
                                    logic [2:0] tree);
    way_t way;
    way_t plru_way;
    logic picked;
    way = '0;
    plru_way = tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
    picked = 1'b0;
    for (int w = 0; w < MetaWays; w++) begin
      if (!picked && ok[w] && !valid[w]) begin
        way = way_t'(w);
        picked = 1'b1;
      end
    end
    if (!picked && ok[plru_way]) begin
      way = plru_way;
      picked = 1'b1;
    end
    for (int w = 0; w < MetaWays; w++) begin
      if (!picked && ok[w]) begin
        way = way_t'(w);
        picked = 1'b1;
      end
    end
    return way;
  endfunction

  logic [NumOps-1:0] next_valid;
  set_t [NumOps-1:0] next_set;
  logic [NumOps-1:0][MetaWays-1:0] next_ok;

  always_comb begin
    next_valid[OpLk]  = ck_move ? rd_q.lk_valid && !rd_q.lk.tile.end_of_draw : op_valid[OpLk];
    next_valid[OpUpd] = ck_move ? rd_q.upd_valid : op_valid[OpUpd];
    for (int o = 0; o < NumOps; o++) begin
      next_set[o] = ck_move ? op_set(rd_q, o) : op_set_v[o];
    end

    // Rows of the sets in the check stage next cycle
    for (int o = 0; o < NumOps; o++) begin
      if (ck_move) begin
        row_valid_d[o]   = valid_q[op_set(rd_q, o)];
        row_pending_d[o] = pending_q[op_set(rd_q, o)];
        row_plru_d[o]    = plru_q[op_set(rd_q, o)];
      end else begin
        row_valid_d[o]   = row_valid_q[o];
        row_pending_d[o] = row_pending_q[o];
        row_plru_d[o]    = row_plru_q[o];
      end
      if (alloc_fire && alloc_set == next_set[o]) begin
        row_valid_d[o][alloc_way] = 1'b1;
        row_pending_d[o][alloc_way] = 1'b1;
        row_plru_d[o] = plru_touch(row_plru_d[o], alloc_way);
      end
      if (out_valid_o && out_ready_i) begin
        for (int k = 0; k < NumOps; k++) begin
          if (op_valid[k] && op_set_v[k] == next_set[o])
            row_plru_d[o] = plru_touch(row_plru_d[o], op_way[k]);
        end
      end
      if (install_valid_i && install_set_i == next_set[o]) row_pending_d[o][install_way_i] = 1'b0;
      if (invalidate_i) begin
        row_valid_d[o]   = '0;
        row_pending_d[o] = '0;
      end
    end

    // First and second choice
    for (int o = 0; o < NumOps; o++) begin
      int unsigned other;
      other = (o == OpLk) ? OpUpd : OpLk;
      next_ok[o] = ~row_pending_d[o];
      if (next_valid[other] && next_set[other] == next_set[o] && ck_done_d[other])
        next_ok[o][ck_way_d[other]] = 1'b0;
      cand_found_d[o][0] = |next_ok[o];
      cand_way_d[o][0] = pick_way(next_ok[o], row_valid_d[o], row_plru_d[o]);
      next_ok[o][cand_way_d[o][0]] = 1'b0;
      cand_found_d[o][1] = |next_ok[o];
      cand_way_d[o][1] = pick_way(next_ok[o], row_valid_d[o], row_plru_d[o]);
    end
  end

  // ===========================================================================
  // LINE STATE UPDATE
  // ===========================================================================
  always_comb begin
    valid_d   = valid_q;
    pending_d = pending_q;
    dirty_d   = dirty_q;
    plru_d    = plru_q;

    if (alloc_fire) begin
      valid_d[alloc_set][alloc_way] = 1'b1;
      pending_d[alloc_set][alloc_way] = 1'b1;
      plru_d[alloc_set] = plru_touch(plru_q[alloc_set], alloc_way);
    end
    if (out_valid_o && out_ready_i) begin
      for (int o = 0; o < NumOps; o++) begin
        if (op_valid[o]) plru_d[op_set_v[o]] = plru_touch(plru_d[op_set_v[o]], op_way[o]);
      end
    end
    if (install_valid_i) begin
      pending_d[install_set_i][install_way_i] = 1'b0;
      dirty_d[install_set_i][install_way_i]   = install_dirty_i;
    end
    if (write_valid_i) dirty_d[write_set_i][write_way_i] = 1'b1;
    if (clean_valid_i) dirty_d[clean_set_i][clean_way_i] = 1'b0;
    if (invalidate_i) begin
      valid_d   = '0;
      pending_d = '0;
      dirty_d   = '0;
    end
  end

  // The check stage's tags of the allocating operation are those of the
  // allocated set, with every earlier allocation applied.
  always_comb begin
    tag_we = alloc_fire;
    tag_waddr = alloc_set;
    tag_wdata = ck_tags_q[alloc_op];
    tag_wdata[alloc_way] = alloc_tag;
  end

  // ===========================================================================
  // REGISTERS
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pending_q <= '0;
      dirty_q <= '0;
      plru_q <= '0;
      rd_valid_q <= 1'b0;
      ck_valid_q <= 1'b0;
      ovr_valid_q <= '0;
      ck_done_q <= '0;
      row_valid_q <= '0;
      row_pending_q <= '0;
      row_plru_q <= '0;
    end else begin
      valid_q <= valid_d;
      pending_q <= pending_d;
      dirty_q <= dirty_d;
      plru_q <= plru_d;
      ovr_valid_q <= ovr_valid_d;
      ck_done_q <= ck_done_d;
      row_valid_q <= row_valid_d;
      row_pending_q <= row_pending_d;
      row_plru_q <= row_plru_d;
      if (rd_move) rd_valid_q <= in_take;
      if (ck_move) ck_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) rd_q <= head;
    if (ck_move) ck_q <= rd_q;
    ovr_tag_q <= ovr_tag_d;
    ck_tags_q <= ck_tags_d;
    ck_way_q <= ck_way_d;
    ck_id_q <= ck_id_d;
    cand_found_q <= cand_found_d;
    cand_way_q <= cand_way_d;
  end

  assign idle_o = !head_valid && !rd_valid_q && !ck_valid_q;

  for (genvar e = 0; e < TagBufDepth; e++) begin : g_pend_buf
    assign pend_valid_o[e] = buf_valid_q[e] && buf_q[e].upd_valid;
    assign pend_o[e] = buf_q[e].upd;
  end
  assign pend_valid_o[TagBufDepth] = rd_valid_q && rd_q.upd_valid;
  assign pend_o[TagBufDepth] = rd_q.upd;
  assign pend_valid_o[TagBufDepth+1] = ck_valid_q && ck_q.upd_valid;
  assign pend_o[TagBufDepth+1] = ck_q.upd;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, out_o)
  // The victim can still change while the miss queue is full, because
  // installs free pending ways, so only the request is held.
  `CZ_ASSERT(alloc_hold, alloc_valid_o && !alloc_ready_i |=> alloc_valid_o)
  `CZ_ASSERT(hit_onehot_lk, ck_valid_q |-> $onehot0(op_hit[OpLk]))
  `CZ_ASSERT(hit_onehot_upd, ck_valid_q |-> $onehot0(op_hit[OpUpd]))
  `CZ_ASSERT(alloc_victim_not_pending, alloc_fire |-> !pending_q[alloc_set][alloc_way])
  `CZ_ASSERT(install_of_pending, install_valid_i |-> pending_q[install_set_i][install_way_i])
  `CZ_ASSERT(walk_only_when_empty,
             tag_read_i |-> !head_valid && !rd_valid_q && !ck_valid_q && !in_valid_i)
  `CZ_ASSERT(buffer_packed, !buf_valid_q[0] |-> buf_valid_q == '0)
  for (genvar o = 0; o < NumOps; o++) begin : g_row_check
    `CZ_ASSERT(row_valid_follows, row_valid_q[o] == valid_q[op_set_v[o]])
    `CZ_ASSERT(row_pending_follows, row_pending_q[o] == pending_q[op_set_v[o]])
    `CZ_ASSERT(row_plru_follows, row_plru_q[o] == plru_q[op_set_v[o]])
    `CZ_ASSERT(second_choice_differs, cand_found_q[o][1] |-> cand_way_q[o][1] != cand_way_q[o][0])
  end
  `CZ_COVER(alloc_second_choice, alloc_fire && op_second[alloc_op])
  `CZ_COVER(alloc_two_in_slot, alloc_fire && alloc_op && ck_done_q[OpLk])
  `CZ_COVER(alloc_stall_no_victim, alloc_want && !victim_found)

endmodule
