// Metadata cache data array: line install, in-order lookup and update execution.
module cz_meta_exec
  import cz_pkg::*;
  import cz_meta_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input addr_t meta_base_i,

    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  exec_slot_t in_i,

    input logic      [NumPend-1:0] pend_valid_i,  // updates still in the tag pipeline
    input meta_upd_t [NumPend-1:0] pend_i,

    output logic       lk_valid_o,
    input  logic       lk_ready_i,
    output tile_meta_t lk_o,

    output miss_id_t   query_id_o,
    input  logic       query_ready_i,
    input  logic       query_err_i,
    input  line_data_t query_data_i,
    input  line_t      query_victim_i,

    output logic     install_valid_o,
    output miss_id_t install_id_o,
    output logic     install_wrote_o,
    output set_t     install_set_o,
    output way_t     install_way_o,
    output logic     install_dirty_o,

    input  logic [MetaSets-1:0][MetaWays-1:0] dirty_i,
    output logic                              write_valid_o,
    output set_t                              write_set_o,
    output way_t                              write_way_o,

    output logic wb_valid_o,
    output wb_t  wb_o,
    input  logic wb_credit_i,

    input  logic       line_read_i,      // walk read of a whole line, data next cycle
    input  set_t       line_read_set_i,
    input  way_t       line_read_way_i,
    output line_data_t line_read_data_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned SlotDepth = 8;
  localparam int unsigned SlotCountWidth = $clog2(SlotDepth + 1);
  localparam int unsigned OutDepth = ResultDepth;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    set_t set;
    way_t way;
    pos_t pos;
  } entry_addr_t;

  typedef struct packed {
    logic lk_valid;
    logic lk_read;
    tile_ctx_t lk;
    hist_stamp_t lk_stamp;
    entry_addr_t lk_addr;
    logic upd_valid;
    meta_upd_t upd;
    entry_addr_t upd_addr;
  } op_t;

  typedef struct packed {
    logic valid;
    entry_addr_t addr;
    meta_entry_t data;
  } write_t;

  // ===========================================================================
  // DATA ARRAY
  // ===========================================================================
  logic [MetaWays-1:0][MetaEntriesPerLine-1:0] ram_re;
  set_t [MetaWays-1:0][MetaEntriesPerLine-1:0] ram_raddr;
  set_t ram_waddr_install;
  entry_addr_t ram_waddr_update;
  logic install_write;
  line_data_t install_data;
  meta_entry_t update_data;
  logic update_write;
  logic [MetaWays-1:0][MetaEntriesPerLine-1:0][63:0] ram_rdata;

  for (genvar w = 0; w < MetaWays; w++) begin : g_way
    for (genvar p = 0; p < MetaEntriesPerLine; p++) begin : g_pos
      logic we;
      set_t waddr;
      logic [63:0] wdata;

      // Installs and updates never meet, since an install waits for an empty pipe
      always_comb begin
        we = 1'b0;
        waddr = ram_waddr_install;
        wdata = install_data[p];
        if (install_write && install_way_o == way_t'(w)) we = 1'b1;
        if (update_write && ram_waddr_update.way == way_t'(w) &&
            ram_waddr_update.pos == pos_t'(p)) begin
          we = 1'b1;
          waddr = ram_waddr_update.set;
          wdata = update_data;
        end
      end

      cz_ram_1r1w #(
          .Depth(MetaSets),
          .Width(64)
      ) u_entry_ram (
          .clk_i  (clk_i),
          .re_i   (ram_re[w][p]),
          .raddr_i(ram_raddr[w][p]),
          .rdata_o(ram_rdata[w][p]),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata)
      );
    end
  end

  // ===========================================================================
  // SLOT QUEUE
  // ===========================================================================
  // Kept in flops with the updates visible, because a result is not shown
  // while an update of its tile waits here.
  typedef logic [$clog2(SlotDepth)-1:0] slot_ptr_t;

  exec_slot_t [SlotDepth-1:0] slot_mem_q;
  logic [SlotDepth-1:0] slot_used_q, slot_used_d;
  slot_ptr_t slot_wr_q, slot_rd_q;
  logic head_valid, head_pop, slot_push;
  exec_slot_t head;
  logic [SlotCountWidth-1:0] slot_count;

  assign in_ready_o = !slot_used_q[slot_wr_q];
  assign slot_push = in_valid_i && in_ready_o;
  assign head_valid = slot_used_q[slot_rd_q];
  assign head = slot_mem_q[slot_rd_q];

  always_comb begin
    slot_used_d = slot_used_q;
    if (slot_push) slot_used_d[slot_wr_q] = 1'b1;
    if (head_pop) slot_used_d[slot_rd_q] = 1'b0;
    slot_count = '0;
    for (int e = 0; e < SlotDepth; e++) slot_count += SlotCountWidth'(slot_used_q[e]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
      slot_wr_q   <= '0;
      slot_rd_q   <= '0;
    end else begin
      slot_used_q <= slot_used_d;
      if (slot_push) slot_wr_q <= slot_wr_q + 1'b1;
      if (head_pop) slot_rd_q <= slot_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_push) slot_mem_q[slot_wr_q] <= in_i;
  end

  // ===========================================================================
  // HEAD: INSTALL OR ISSUE
  // ===========================================================================
  logic lk_installed_q, upd_installed_q, lk_issued_q;
  logic lk_installed_d, upd_installed_d, lk_issued_d;
  logic lk_need_install, upd_need_install, need_install;
  // The install needs the line location only
  /* verilator lint_off UNUSEDSIGNAL */
  loc_t install_loc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic victim_dirty;
  logic pipe_empty;
  logic install_go;
  logic issue_go, issue_lk, issue_upd, conflict;
  logic out_credit;
  logic e1_valid_q, e2_valid_q;
  op_t e1_q;
  // The result stage no longer needs the lookup address
  /* verilator lint_off UNUSEDSIGNAL */
  op_t e2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OutCountWidth-1:0] out_count;
  logic victim_valid_q;
  addr_t victim_addr_q;
  way_t victim_way_q;
  miss_id_t victim_id_q;
  way_t line_read_way_q;

  assign lk_need_install = head.lk_valid && head.lk_loc.alloc && !lk_installed_q;
  assign upd_need_install = head.upd_valid && head.upd_loc.alloc && !upd_installed_q;
  assign need_install = head_valid && (lk_need_install || upd_need_install);
  assign install_loc = lk_need_install ? head.lk_loc : head.upd_loc;
  assign query_id_o = install_loc.miss_id;
  assign victim_dirty = dirty_i[install_loc.set][install_loc.way];
  assign pipe_empty = !e1_valid_q && !e2_valid_q;
  assign install_go = need_install && query_ready_i && pipe_empty && (!victim_dirty || wb_credit_i);

  // Lookups in flight each hold a place in the output queue
  assign out_credit = (32'(out_count) + 32'(e1_valid_q && e1_q.lk_valid) +
                       32'(e2_valid_q && e2_q.lk_valid)) < OutDepth;

  always_comb begin
    issue_lk = head.lk_valid && !lk_issued_q;
    conflict = issue_lk && head.lk_loc.read && head.upd_valid &&
        (head.lk_loc.way == head.upd_loc.way) && (head.lk_loc.pos == head.upd_loc.pos) &&
        (head.lk_loc.set != head.upd_loc.set);
    issue_go = head_valid && !need_install && (!issue_lk || out_credit);
    issue_upd = head.upd_valid && !conflict;
    head_pop = issue_go && !conflict;
  end

  always_comb begin
    lk_installed_d  = lk_installed_q;
    upd_installed_d = upd_installed_q;
    lk_issued_d     = lk_issued_q;
    if (install_go) begin
      if (lk_need_install) lk_installed_d = 1'b1;
      else upd_installed_d = 1'b1;
    end
    if (issue_go && conflict) lk_issued_d = 1'b1;
    if (head_pop) begin
      lk_installed_d  = 1'b0;
      upd_installed_d = 1'b0;
      lk_issued_d     = 1'b0;
    end
  end

  // Install of a filled line; a dirty victim is read in the same cycle
  always_comb begin
    install_valid_o = install_go;
    install_id_o = install_loc.miss_id;
    install_wrote_o = victim_dirty;
    install_set_o = install_loc.set;
    install_way_o = install_loc.way;
    install_dirty_o = query_err_i;
    install_write = install_go;
    ram_waddr_install = install_loc.set;
    for (int p = 0; p < MetaEntriesPerLine; p++) begin
      install_data[p] = query_err_i ? ErrorEntry : query_data_i[p];
      install_data[p][63-:7] = '0;
    end
  end

  // Read enables
  always_comb begin
    ram_re = '0;
    for (int w = 0; w < MetaWays; w++) begin
      for (int p = 0; p < MetaEntriesPerLine; p++) begin
        ram_raddr[w][p] = head.lk_loc.set;
      end
    end
    if (issue_go && issue_lk && head.lk_loc.read) begin
      ram_re[head.lk_loc.way][head.lk_loc.pos] = 1'b1;
      ram_raddr[head.lk_loc.way][head.lk_loc.pos] = head.lk_loc.set;
    end
    if (issue_go && issue_upd) begin
      ram_re[head.upd_loc.way][head.upd_loc.pos] = 1'b1;
      ram_raddr[head.upd_loc.way][head.upd_loc.pos] = head.upd_loc.set;
    end
    if (install_go && victim_dirty) begin
      for (int p = 0; p < MetaEntriesPerLine; p++) begin
        ram_re[install_loc.way][p] = 1'b1;
        ram_raddr[install_loc.way][p] = install_loc.set;
      end
    end
    if (line_read_i) begin
      for (int p = 0; p < MetaEntriesPerLine; p++) begin
        ram_re[line_read_way_i][p] = 1'b1;
        ram_raddr[line_read_way_i][p] = line_read_set_i;
      end
    end
  end

  // ===========================================================================
  // E1: ARRAY OUTPUT AND FORWARD SELECT
  // ===========================================================================
  op_t e1_d;
  write_t w1_d;
  logic w1_valid_q;
  entry_addr_t w1_addr_q;
  meta_entry_t w1_data_q, w2_data_q;
  logic lk_fwd1_q, lk_fwd2_q, upd_fwd1_q, upd_fwd2_q;
  logic lk_fwd1_d, lk_fwd2_d, upd_fwd1_d, upd_fwd2_d;
  meta_entry_t lk_data_q, upd_data_q;

  always_comb begin
    e1_d.lk_valid = issue_lk;
    e1_d.lk_read = head.lk_loc.read;
    e1_d.lk = head.lk;
    e1_d.lk_stamp = head.lk_stamp;
    e1_d.lk_addr = '{set: head.lk_loc.set, way: head.lk_loc.way, pos: head.lk_loc.pos};
    e1_d.upd_valid = issue_upd;
    e1_d.upd = head.upd;
    e1_d.upd_addr = '{set: head.upd_loc.set, way: head.upd_loc.way, pos: head.upd_loc.pos};
  end

  // The entry written by the stage ahead lands one cycle too late for this
  // read, and the one before it in the same cycle, so both are forwarded.
  assign lk_fwd1_d  = e2_valid_q && e2_q.upd_valid && (e2_q.upd_addr == e1_q.lk_addr);
  assign lk_fwd2_d  = w1_valid_q && (w1_addr_q == e1_q.lk_addr);
  assign upd_fwd1_d = e2_valid_q && e2_q.upd_valid && (e2_q.upd_addr == e1_q.upd_addr);
  assign upd_fwd2_d = w1_valid_q && (w1_addr_q == e1_q.upd_addr);

  // ===========================================================================
  // E2: MERGE, WRITE AND RESULT
  // ===========================================================================
  meta_entry_t lk_entry, upd_old, upd_new;
  tile_meta_t out_d;
  logic out_push;

  always_comb begin
    lk_entry = lk_data_q;
    if (lk_fwd1_q) lk_entry = w1_data_q;
    else if (lk_fwd2_q) lk_entry = w2_data_q;
    upd_old = upd_data_q;
    if (upd_fwd1_q) upd_old = w1_data_q;
    else if (upd_fwd2_q) upd_old = w2_data_q;
  end

  cz_meta_merge u_merge (
      .entry_i(upd_old),
      .upd_i  (e2_q.upd),
      .entry_o(upd_new)
  );

  assign update_write = e2_valid_q && e2_q.upd_valid;
  assign ram_waddr_update = e2_q.upd_addr;
  assign update_data = upd_new;
  assign write_valid_o = update_write;
  assign write_set_o = e2_q.upd_addr.set;
  assign write_way_o = e2_q.upd_addr.way;

  assign w1_d.valid = update_write;
  assign w1_d.addr = e2_q.upd_addr;
  assign w1_d.data = upd_new;

  assign out_push = e2_valid_q && e2_q.lk_valid;
  // An update of the same slot and tile is shown too, as it was accepted
  // before the result can be presented.
  always_comb begin
    out_d.tc = e2_q.lk;
    out_d.stamp = e2_q.lk_stamp;
    out_d.entry = '0;
    if (e2_q.lk_read) begin
      out_d.entry = lk_entry;
      if (update_write && e2_q.upd.tile_index == e2_q.lk.tile_index) out_d.entry = upd_new;
    end
  end

  // ===========================================================================
  // RESULT QUEUE
  // ===========================================================================
  // Results wait here in flops and take every update executed after their
  // read. A result whose tile still has an update in flight when it is first
  // presented shows the whole range as bounds, so the bounds it shows always
  // cover every update accepted before that cycle. HiZ relies on this to
  // bracket widenings that reach the cache while a lookup waits.
  typedef logic [$clog2(OutDepth)-1:0] out_ptr_t;

  tile_meta_t [OutDepth-1:0] res_q, res_d;
  logic [OutDepth-1:0] res_used_q, res_used_d;
  out_ptr_t res_wr_q, res_rd_q;
  logic presented_q, presented_d;
  tile_meta_t res_head, res_shown;
  logic res_pop;
  meta_entry_t [OutDepth-1:0] res_patched;
  logic pend_hit;

  assign res_head = res_q[res_rd_q];

  for (genvar e = 0; e < OutDepth; e++) begin : g_patch
    cz_meta_merge u_patch (
        .entry_i(res_q[e].entry),
        .upd_i  (e2_q.upd),
        .entry_o(res_patched[e])
    );
  end

  // Updates accepted but not yet executed, matched against the head tile
  always_comb begin
    pend_hit = 1'b0;
    for (int k = 0; k < NumPend; k++) begin
      if (pend_valid_i[k] && pend_i[k].tile_index == res_head.tc.tile_index) pend_hit = 1'b1;
    end
    for (int e = 0; e < SlotDepth; e++) begin
      if (slot_used_q[e] && slot_mem_q[e].upd_valid &&
          slot_mem_q[e].upd.tile_index == res_head.tc.tile_index)
        pend_hit = 1'b1;
    end
    if (e1_valid_q && e1_q.upd_valid && e1_q.upd.tile_index == res_head.tc.tile_index)
      pend_hit = 1'b1;
    if (update_write && e2_q.upd.tile_index == res_head.tc.tile_index) pend_hit = 1'b1;
    if (res_head.tc.tile.end_of_draw) pend_hit = 1'b0;
  end

  always_comb begin
    res_shown = res_head;
    if (!presented_q && pend_hit) begin
      res_shown.entry.zmin = '0;
      res_shown.entry.zmax = '1;
    end
  end

  assign lk_valid_o = res_used_q[res_rd_q];
  assign lk_o = res_shown;
  assign res_pop = lk_valid_o && lk_ready_i;

  always_comb begin
    res_d = res_q;
    res_used_d = res_used_q;
    presented_d = presented_q;

    // Patch every waiting result except the one on the port
    for (int e = 0; e < OutDepth; e++) begin
      if (update_write && res_used_q[e] && !res_q[e].tc.tile.end_of_draw &&
          res_q[e].tc.tile_index == e2_q.upd.tile_index &&
          !(out_ptr_t'(e) == res_rd_q && lk_valid_o)) begin
        res_d[e].entry = res_patched[e];
      end
    end

    // The shown payload is kept until taken
    if (lk_valid_o && !lk_ready_i) begin
      res_d[res_rd_q] = res_shown;
      presented_d = 1'b1;
    end
    if (res_pop) begin
      res_used_d[res_rd_q] = 1'b0;
      presented_d = 1'b0;
    end

    if (out_push) begin
      res_d[res_wr_q] = out_d;
      res_used_d[res_wr_q] = 1'b1;
    end
  end

  always_comb begin
    out_count = '0;
    for (int e = 0; e < OutDepth; e++) out_count += OutCountWidth'(res_used_q[e]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_used_q <= '0;
      res_wr_q <= '0;
      res_rd_q <= '0;
      presented_q <= 1'b0;
    end else begin
      res_used_q  <= res_used_d;
      presented_q <= presented_d;
      if (out_push) res_wr_q <= res_wr_q + 1'b1;
      if (res_pop) res_rd_q <= res_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    res_q <= res_d;
  end

  // ===========================================================================
  // WRITE-BACK OF VICTIMS AND WALK READS
  // ===========================================================================
  always_comb begin
    wb_valid_o = victim_valid_q;
    wb_o.addr = victim_addr_q;
    wb_o.data = ram_rdata[victim_way_q];
    wb_o.is_miss = 1'b1;
    wb_o.miss_id = victim_id_q;
  end
  assign line_read_data_o = ram_rdata[line_read_way_q];

  // ===========================================================================
  // REGISTERS
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_installed_q <= 1'b0;
      upd_installed_q <= 1'b0;
      lk_issued_q <= 1'b0;
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      victim_valid_q <= 1'b0;
    end else begin
      lk_installed_q <= lk_installed_d;
      upd_installed_q <= upd_installed_d;
      lk_issued_q <= lk_issued_d;
      e1_valid_q <= issue_go;
      e2_valid_q <= e1_valid_q;
      w1_valid_q <= w1_d.valid;
      victim_valid_q <= install_go && victim_dirty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_go) e1_q <= e1_d;
    if (e1_valid_q) begin
      e2_q <= e1_q;
      lk_data_q <= ram_rdata[e1_q.lk_addr.way][e1_q.lk_addr.pos];
      upd_data_q <= ram_rdata[e1_q.upd_addr.way][e1_q.upd_addr.pos];
    end
    lk_fwd1_q  <= lk_fwd1_d;
    lk_fwd2_q  <= lk_fwd2_d;
    upd_fwd1_q <= upd_fwd1_d;
    upd_fwd2_q <= upd_fwd2_d;
    w1_addr_q  <= w1_d.addr;
    w1_data_q  <= w1_d.data;
    w2_data_q  <= w1_data_q;
    if (install_go) begin
      victim_addr_q <= line_addr(meta_base_i, query_victim_i);
      victim_way_q  <= install_loc.way;
      victim_id_q   <= install_loc.miss_id;
    end
    if (line_read_i) line_read_way_q <= line_read_way_i;
  end

  assign idle_o = (slot_count == '0) && pipe_empty && (out_count == '0) && !victim_valid_q;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(lk_hs, lk_valid_o, lk_ready_i, lk_o)
  `CZ_ASSERT(out_never_overflows, out_push |-> !res_used_q[res_wr_q])
  `CZ_ASSERT(shown_result_frozen, presented_q |-> lk_valid_o)
  `CZ_COVER(result_shown_wide, lk_valid_o && !presented_q && pend_hit)
  `CZ_ASSERT(install_not_with_update, install_write |-> !update_write)
  `CZ_ASSERT(walk_read_when_idle, line_read_i |-> !head_valid && pipe_empty && !victim_valid_q)
  `CZ_ASSERT(
      read_port_single_use,
      issue_go && issue_lk && head.lk_loc.read && issue_upd && head.lk_loc.way == head.upd_loc.way && head.lk_loc.pos == head.upd_loc.pos |-> head.lk_loc.set == head.upd_loc.set)
  `CZ_ASSERT_KNOWN(lk_valid_known, lk_valid_o)
  `CZ_ASSERT(issue_never_waits_for_room, head_valid && !need_install && issue_lk |-> out_credit)
  `CZ_COVER(read_conflict_split, issue_go && conflict)
  `CZ_COVER(forward_from_previous, e2_valid_q && (lk_fwd1_q || upd_fwd1_q))
  `CZ_COVER(forward_from_two_back, e2_valid_q && (lk_fwd2_q || upd_fwd2_q))
  `CZ_COVER(install_dirty_victim, install_go && victim_dirty)

endmodule
