// Metadata cache miss queue, line fills and write-backs on the META stream.
module cz_meta_miss
  import cz_pkg::*;
  import cz_meta_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input addr_t                    meta_base_i,
    input logic  [TileCoordWidth:0] tiles_x_i,
    input logic  [TileCoordWidth:0] tiles_y_i,
    input logic  [    LayerWidth:0] layers_i,

    input  logic        alloc_valid_i,
    output logic        alloc_ready_o,
    output miss_id_t    alloc_id_o,
    // Set and way stay with the tag pipeline
    /* verilator lint_off UNUSEDSIGNAL */
    input  miss_alloc_t alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  miss_id_t   query_id_i,     // line the exec stage wants to install
    output logic       query_ready_o,
    output logic       query_err_o,
    output line_data_t query_data_o,
    output line_t      query_victim_o,

    input logic     install_valid_i,
    input miss_id_t install_id_i,
    input logic     install_wrote_i,  // victim goes to memory

    input  logic wb_valid_i,
    input  wb_t  wb_i,
    output logic wb_credit_o, // room for a push issued now and one issued last cycle

    output logic     mem_rd_req_valid_o,
    input  logic     mem_rd_req_ready_i,
    output mem_req_t mem_rd_req_o,

    input  logic       mem_rd_valid_i,
    output logic       mem_rd_ready_o,
    input  mem_rdata_t mem_rd_i,

    output logic     mem_wr_req_valid_o,
    input  logic     mem_wr_req_ready_i,
    output mem_req_t mem_wr_req_o,

    output logic       mem_wr_valid_o,
    input  logic       mem_wr_ready_i,
    output mem_wdata_t mem_wr_o,

    input  logic      mem_wr_rsp_valid_i,
    output logic      mem_wr_rsp_ready_o,
    input  mem_wrsp_t mem_wr_rsp_i,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned WbDepth = 4;
  localparam int unsigned WbCountWidth = $clog2(WbDepth + 1);
  localparam int unsigned TrackDepth = 8;  // write-backs awaiting their response
  localparam int unsigned TrackCountWidth = $clog2(TrackDepth + 1);
  localparam int unsigned BeatsPerLine = MetaLineBytes / AxiBeatBytes;
  localparam int unsigned BeatBits = AxiDataWidth;
  localparam logic [7:0] LineLen = 8'(BeatsPerLine - 1);
  localparam int unsigned LayerTilesWidth = 2 * (TileCoordWidth + 1);
  localparam int unsigned TileCountWidth = TileIndexWidth + 1;  // up to 512 x 512 x 256
  localparam int unsigned LineAddrWidth = AddrWidth - $clog2(MetaLineBytes);

  typedef struct packed {
    logic is_miss;
    miss_id_t miss_id;
  } track_t;

  // ===========================================================================
  // MISS ENTRIES
  // ===========================================================================
  logic [MissDepth-1:0] used_q, used_d;
  logic [MissDepth-1:0] done_q, done_d;  // fill data complete
  logic [MissDepth-1:0] err_q, err_d;
  logic [MissDepth-1:0] installed_q, installed_d;
  logic [MissDepth-1:0] wrote_q, wrote_d;
  logic [MissDepth-1:0] wb_done_q, wb_done_d;
  logic [MissDepth-1:0] issued_q, issued_d;
  logic [MissDepth-1:0] victim_valid_q;
  line_t [MissDepth-1:0] line_q;
  line_t [MissDepth-1:0] victim_q;
  addr_t [MissDepth-1:0] addr_q;
  line_data_t [MissDepth-1:0] data_q;

  miss_id_t alloc_ptr_q, issue_ptr_q, data_ptr_q, free_ptr_q;
  logic [MissIdWidth:0] count_q;
  logic [$clog2(BeatsPerLine)-1:0] beat_q;
  logic [$clog2(BeatsPerLine)-1:0] wr_beat_q;

  logic alloc_take, issue_take, data_take, data_last, free_take;
  logic issue_pending, hazard;

  assign alloc_ready_o = (count_q != (MissIdWidth + 1)'(MissDepth));
  assign alloc_id_o = alloc_ptr_q;
  assign alloc_take = alloc_valid_i && alloc_ready_o;

  // ===========================================================================
  // FILL REQUEST
  // ===========================================================================
  // A fill waits while an older victim of the same line may still be on its
  // way to memory, so it never reads data that is about to be replaced.
  always_comb begin
    hazard = 1'b0;
    for (int e = 0; e < MissDepth; e++) begin
      if (used_q[e] && victim_valid_q[e] && victim_q[e] == line_q[issue_ptr_q] &&
          !(installed_q[e] && (!wrote_q[e] || wb_done_q[e])))
        hazard = 1'b1;
    end
  end

  assign issue_pending = used_q[issue_ptr_q] && !issued_q[issue_ptr_q];
  assign mem_rd_req_valid_o = issue_pending && !hazard;
  assign mem_rd_req_o.addr = addr_q[issue_ptr_q];
  assign mem_rd_req_o.len = LineLen;
  assign issue_take = mem_rd_req_valid_o && mem_rd_req_ready_i;

  // ===========================================================================
  // FILL DATA
  // ===========================================================================
  assign mem_rd_ready_o = 1'b1;
  assign data_take = mem_rd_valid_i;
  assign data_last = data_take && (beat_q == '1);

  assign query_ready_o = done_q[query_id_i];
  assign query_err_o = err_q[query_id_i];
  assign query_data_o = data_q[query_id_i];
  assign query_victim_o = victim_q[query_id_i];

  // ===========================================================================
  // ENTRY STATE
  // ===========================================================================
  logic   rsp_take;
  track_t track_head;

  assign free_take = used_q[free_ptr_q] && installed_q[free_ptr_q] &&
      (!wrote_q[free_ptr_q] || wb_done_q[free_ptr_q]);

  always_comb begin
    used_d = used_q;
    done_d = done_q;
    err_d = err_q;
    installed_d = installed_q;
    wrote_d = wrote_q;
    wb_done_d = wb_done_q;
    issued_d = issued_q;

    if (alloc_take) begin
      used_d[alloc_ptr_q] = 1'b1;
      done_d[alloc_ptr_q] = 1'b0;
      err_d[alloc_ptr_q] = 1'b0;
      installed_d[alloc_ptr_q] = 1'b0;
      wrote_d[alloc_ptr_q] = 1'b0;
      wb_done_d[alloc_ptr_q] = 1'b0;
      issued_d[alloc_ptr_q] = 1'b0;
    end
    if (issue_take) issued_d[issue_ptr_q] = 1'b1;
    if (data_take && mem_rd_i.err) err_d[data_ptr_q] = 1'b1;
    if (data_last) done_d[data_ptr_q] = 1'b1;
    if (install_valid_i) begin
      installed_d[install_id_i] = 1'b1;
      wrote_d[install_id_i] = install_wrote_i;
    end
    if (rsp_take && track_head.is_miss) wb_done_d[track_head.miss_id] = 1'b1;
    if (free_take) used_d[free_ptr_q] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      done_q <= '0;
      err_q <= '0;
      installed_q <= '0;
      wrote_q <= '0;
      wb_done_q <= '0;
      issued_q <= '0;
      alloc_ptr_q <= '0;
      issue_ptr_q <= '0;
      data_ptr_q <= '0;
      free_ptr_q <= '0;
      count_q <= '0;
      beat_q <= '0;
    end else begin
      used_q <= used_d;
      done_q <= done_d;
      err_q <= err_d;
      installed_q <= installed_d;
      wrote_q <= wrote_d;
      wb_done_q <= wb_done_d;
      issued_q <= issued_d;
      if (alloc_take) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      if (issue_take) issue_ptr_q <= issue_ptr_q + 1'b1;
      if (data_last) data_ptr_q <= data_ptr_q + 1'b1;
      if (data_take) beat_q <= beat_q + 1'b1;
      if (free_take) free_ptr_q <= free_ptr_q + 1'b1;
      count_q <= count_q + (MissIdWidth + 1)'(alloc_take) - (MissIdWidth + 1)'(free_take);
    end
  end

  // Entry payload carries no reset, because used_q guards every read.
  always_ff @(posedge clk_i) begin
    if (alloc_take) begin
      line_q[alloc_ptr_q] <= alloc_i.line;
      victim_q[alloc_ptr_q] <= alloc_i.victim_line;
      victim_valid_q[alloc_ptr_q] <= alloc_i.victim_valid;
      addr_q[alloc_ptr_q] <= line_addr(meta_base_i, alloc_i.line);
    end
    if (data_take) begin
      data_q[data_ptr_q][beat_q*(BeatBits/64)+:(BeatBits/64)] <= mem_rd_i.data;
    end
  end

  // ===========================================================================
  // SURFACE END
  // ===========================================================================
  // The surface changes only after a flush and invalidation, so these stages
  // settle long before the next write-back.
  logic [LayerTilesWidth-1:0] layer_tiles_d, layer_tiles_q;
  logic [TileCountWidth-1:0] tile_count_d, tile_count_q;
  addr_t meta_end_d, meta_end_q;  // first byte past the metadata surface
  logic end_settled;  // every stage holds its next value

  assign layer_tiles_d = LayerTilesWidth'(tiles_x_i) * LayerTilesWidth'(tiles_y_i);
  assign tile_count_d = TileCountWidth'(layer_tiles_q) * TileCountWidth'(layers_i);
  assign meta_end_d = meta_base_i + addr_t'({tile_count_q, 3'b000});
  assign end_settled = (layer_tiles_q == layer_tiles_d) && (tile_count_q == tile_count_d) &&
      (meta_end_q == meta_end_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_tiles_q <= '0;
      tile_count_q <= '0;
      meta_end_q <= '0;
    end else begin
      layer_tiles_q <= layer_tiles_d;
      tile_count_q <= tile_count_d;
      meta_end_q <= meta_end_d;
    end
  end

  // ===========================================================================
  // WRITE-BACK QUEUE
  // ===========================================================================
  logic wb_head_valid, wb_pop, wb_push_ready;
  // The response tracker keeps the miss id, the head needs address and data
  /* verilator lint_off UNUSEDSIGNAL */
  wb_t wb_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WbCountWidth-1:0] wb_count;
  logic track_push_ready, track_valid;
  logic [TrackCountWidth-1:0] track_count;
  track_t track_push;
  logic req_sent_q;
  logic data_sent_q;
  logic req_take, wr_take;
  logic [LineAddrWidth-1:0] head_line, end_line;
  logic [3:0] line_entries;  // entries of the head line inside the surface
  logic [3:0] beat_first;
  logic [2:0] beat_entries;

  cz_fifo #(
      .Width($bits(wb_t)),
      .Depth(WbDepth)
  ) u_wb_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(wb_valid_i),
      .push_ready_o(wb_push_ready),
      .push_data_i (wb_i),
      .pop_valid_o (wb_head_valid),
      .pop_ready_i (wb_pop),
      .pop_data_o  (wb_head),
      .count_o     (wb_count)
  );

  assign track_push.is_miss = wb_i.is_miss;
  assign track_push.miss_id = wb_i.miss_id;

  cz_fifo #(
      .Width($bits(track_t)),
      .Depth(TrackDepth)
  ) u_track_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(wb_valid_i),
      .push_ready_o(track_push_ready),
      .push_data_i (track_push),
      .pop_valid_o (track_valid),
      .pop_ready_i (rsp_take),
      .pop_data_o  (track_head),
      .count_o     (track_count)
  );

  assign wb_credit_o = (32'(wb_count) + 2 <= WbDepth) && (32'(track_count) + 2 <= TrackDepth);

  // Request and data beats leave independently
  assign mem_wr_req_valid_o = wb_head_valid && !req_sent_q;
  assign mem_wr_req_o.addr = wb_head.addr;
  assign mem_wr_req_o.len = LineLen;
  assign req_take = mem_wr_req_valid_o && mem_wr_req_ready_i;

  // Entries past the end of the surface keep their bytes
  assign head_line = wb_head.addr[AddrWidth-1-:LineAddrWidth];
  assign end_line = meta_end_q[AddrWidth-1-:LineAddrWidth];
  assign beat_first = 4'(wr_beat_q) * 4'(MetaEntriesPerBeat);

  always_comb begin
    line_entries = 4'd0;
    if (head_line < end_line) line_entries = 4'(MetaEntriesPerLine);
    else if (head_line == end_line) line_entries = {1'b0, meta_end_q[5:3]};
    beat_entries = 3'd0;
    if (line_entries >= beat_first + 4'(MetaEntriesPerBeat)) beat_entries = 3'(MetaEntriesPerBeat);
    else if (line_entries > beat_first) beat_entries = 3'(line_entries - beat_first);
  end

  assign mem_wr_valid_o = wb_head_valid && !data_sent_q;
  assign mem_wr_o.data = wb_head.data[wr_beat_q*(BeatBits/64)+:(BeatBits/64)];
  assign mem_wr_o.strb = meta_beat_strb(beat_entries);
  assign mem_wr_o.last = (wr_beat_q == '1);
  assign wr_take = mem_wr_valid_o && mem_wr_ready_i;

  assign wb_pop = (req_sent_q || req_take) && (data_sent_q || (wr_take && mem_wr_o.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_sent_q  <= 1'b0;
      data_sent_q <= 1'b0;
      wr_beat_q   <= '0;
    end else begin
      if (wb_pop) begin
        req_sent_q  <= 1'b0;
        data_sent_q <= 1'b0;
      end else begin
        if (req_take) req_sent_q <= 1'b1;
        if (wr_take && mem_wr_o.last) data_sent_q <= 1'b1;
      end
      if (wr_take) wr_beat_q <= wr_beat_q + 1'b1;
    end
  end

  // ===========================================================================
  // WRITE RESPONSES
  // ===========================================================================
  // Response errors leave that memory undefined and are reported by the AXI
  // master, so they need no handling here.
  assign mem_wr_rsp_ready_o = 1'b1;
  assign rsp_take = mem_wr_rsp_valid_i && track_valid;

  logic unused_rsp;
  assign unused_rsp = mem_wr_rsp_i.err;

  assign idle_o = (used_q == '0) && !wb_head_valid && !track_valid;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(rd_req_hs, mem_rd_req_valid_o, mem_rd_req_ready_i, mem_rd_req_o)
  `CZ_ASSERT_HANDSHAKE(wr_req_hs, mem_wr_req_valid_o, mem_wr_req_ready_i, mem_wr_req_o)
  `CZ_ASSERT_HANDSHAKE(wr_hs, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)
  `CZ_ASSERT(wb_push_has_room, wb_valid_i |-> wb_push_ready && track_push_ready)
  `CZ_ASSERT(rsp_expected, mem_wr_rsp_valid_i |-> track_valid)
  `CZ_ASSERT(fill_data_expected, mem_rd_valid_i |-> used_q[data_ptr_q] && issued_q[data_ptr_q])
  `CZ_ASSERT(fill_last_on_second_beat, mem_rd_valid_i |-> mem_rd_i.last == (beat_q == '1))
  `CZ_ASSERT(install_after_fill, install_valid_i |-> done_q[install_id_i])
  `CZ_ASSERT_KNOWN(rd_req_valid_known, mem_rd_req_valid_o)
  `CZ_ASSERT(surface_end_settled, mem_wr_valid_o |-> end_settled)
  `CZ_COVER(fill_hazard_wait, issue_pending && hazard)
  `CZ_COVER(fill_error, data_take && mem_rd_i.err)
  `CZ_COVER(miss_queue_full, alloc_valid_i && !alloc_ready_o)
  `CZ_COVER(beat_partly_in_surface,
            wr_take && (beat_entries != '0) && (beat_entries != 3'(MetaEntriesPerBeat)))
  `CZ_COVER(beat_past_surface, wr_take && (beat_entries == '0))

endmodule
