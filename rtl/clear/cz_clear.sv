// Clear and resolve engine: flush walks, fast clear, decompress in place and resummarize.
module cz_clear
  import cz_pkg::*;
  import cz_clear_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input surface_t surface_i,

    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  clr_cmd_t cmd_i,
    output logic     done_o,

    // Cache maintenance and metadata updates
    output logic      tc_maint_valid_o,
    input  logic      tc_maint_ready_i,
    output tc_maint_t tc_maint_o,
    input  logic      tc_maint_done_i,
    output logic      mc_maint_valid_o,
    input  logic      mc_maint_ready_i,
    output maint_op_e mc_maint_o,
    input  logic      mc_maint_done_i,
    output logic      mc_upd_valid_o,
    input  logic      mc_upd_ready_i,
    output meta_upd_t mc_upd_o,

    // Memory stream CLEAR
    output logic       mem_rd_req_valid_o,
    input  logic       mem_rd_req_ready_i,
    output mem_req_t   mem_rd_req_o,
    input  logic       mem_rd_valid_i,
    output logic       mem_rd_ready_o,
    input  mem_rdata_t mem_rd_i,
    output logic       mem_wr_req_valid_o,
    input  logic       mem_wr_req_ready_i,
    output mem_req_t   mem_wr_req_o,
    output logic       mem_wr_valid_o,
    input  logic       mem_wr_ready_i,
    output mem_wdata_t mem_wr_o,
    input  logic       mem_wr_rsp_valid_i,
    output logic       mem_wr_rsp_ready_o,
    input  mem_wrsp_t  mem_wr_rsp_i,

    // Decoder of the tile cache
    output logic                                                     dec_req_valid_o,
    input  logic                                                     dec_req_ready_i,
    output blk_state_e                                               dec_req_state_o,
    output logic                  [BlockSamples-1:0][DepthWidth-1:0] dec_req_data_o,
    output cz_tile_pkg::dec_tag_t                                    dec_req_tag_o,
    input  logic                                                     dec_res_valid_i,
    output logic                                                     dec_res_ready_o,
    input  logic                  [BlockSamples-1:0][DepthWidth-1:0] dec_res_block_i,
    input  depth_t                                                   dec_res_min_i,
    input  depth_t                                                   dec_res_max_i,
    input  cz_tile_pkg::dec_tag_t                                    dec_res_tag_i,

    output logic idle_o
);
  `include "cz_assert.svh"

  typedef enum logic [3:0] {
    CLR_IDLE,
    CLR_MUL_LAYER,
    CLR_MUL_TOTAL,
    CLR_TC_REQ,
    CLR_TC_WAIT,
    CLR_MC_REQ,
    CLR_MC_WAIT,
    CLR_FILL,
    CLR_UPDATE,
    CLR_WALK_START,
    CLR_WALK,
    CLR_DRAIN,
    CLR_DONE
  } clr_state_e;

  // ===========================================================================
  // COMMAND
  // ===========================================================================
  clr_state_e state_d, state_q;
  clr_cmd_t cmd_d, cmd_q;
  hiz_t clear_hiz;
  logic clear_both;
  logic mul_start;
  logic mul_busy;
  logic [TileCountWidth-1:0] mul_a;
  logic [MulBWidth-1:0] mul_b;
  logic [TileCountWidth-1:0] mul_product;
  logic [LayerTilesWidth-1:0] layer_tiles_d, layer_tiles_q;
  logic [TileCountWidth-1:0] total_d, total_q;  // tiles to clear, or first tile of the layer
  logic walk_busy;
  logic wr_idle;
  logic walk_op;  // DECOMPRESS or RESUMMARIZE

  assign walk_op = (cmd_q.op == CLR_OP_DECOMPRESS) || (cmd_q.op == CLR_OP_RESUMMARIZE);

  assign clear_hiz = hiz_of(depth_order(cmd_q.depth_value, surface_i.fmt), surface_i.fmt);
  assign clear_both = (cmd_q.plane == PLANE_BOTH);
  assign cmd_ready_o = (state_q == CLR_IDLE);

  // Two multiplies by shift and add: tiles of a layer, then tiles of every
  // layer or the first tile of the decompressed layer.
  cz_clear_mul #(
      .AWidth(TileCountWidth),
      .BWidth(MulBWidth),
      .PWidth(TileCountWidth)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (mul_start),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .busy_o   (mul_busy),
      .product_o(mul_product)
  );

  always_comb begin
    mul_start = 1'b0;
    mul_a = TileCountWidth'(surface_i.tiles_x);
    mul_b = MulBWidth'(surface_i.tiles_y);
    if (state_q == CLR_MUL_LAYER && !mul_busy) begin
      mul_start = 1'b1;
      mul_a = TileCountWidth'(layer_tiles_d);
      mul_b = walk_op ? MulBWidth'(cmd_q.layer) : MulBWidth'(surface_i.layers);
    end else if (state_q == CLR_IDLE && cmd_valid_i) begin
      mul_start = (cmd_i.op == CLR_OP_CLEAR) || (cmd_i.op == CLR_OP_DECOMPRESS) ||
          (cmd_i.op == CLR_OP_RESUMMARIZE);
    end
  end

  // ===========================================================================
  // CLEAR OF BOTH PLANES: ENTRIES STRAIGHT TO MEMORY
  // ===========================================================================
  localparam int unsigned BeatCountWidth = TileCountWidth - 1;
  logic [BeatCountWidth-1:0] fill_left_d, fill_left_q;  // beats still to request
  addr_t fill_addr_d, fill_addr_q;
  meta_entry_t clear_entry;
  wr_cmd_t fill_cmd;
  logic fill_valid;
  logic [BurstCountBits-1:0] fill_beats;
  logic fill_last;
  logic wr_cmd_ready;

  always_comb begin
    clear_entry = '0;
    clear_entry.stencil_cleared = 1'b1;
    clear_entry.zmin = clear_hiz;
    clear_entry.zmax = clear_hiz;
  end

  assign fill_beats = (fill_left_q > BeatCountWidth'(MaxBurstBeats)) ? BurstCountBits'(MaxBurstBeats)
      : BurstCountBits'(fill_left_q);
  assign fill_last = (fill_left_q <= BeatCountWidth'(MaxBurstBeats));
  assign fill_valid = (state_q == CLR_FILL) && (fill_left_q != '0);

  // Entries past the last tile in the final beat keep their bytes
  always_comb begin
    fill_cmd = '0;
    fill_cmd.req.addr = fill_addr_q;
    fill_cmd.req.len = 8'(fill_beats - 1'b1);
    fill_cmd.data = {2 * EntriesPerBeat{clear_entry}};
    fill_cmd.last_strb = '1;
    if (fill_last) fill_cmd.last_strb = meta_beat_strb({total_q[1:0] == 2'd0, total_q[1:0]});
  end

  // ===========================================================================
  // CLEAR OF ONE PLANE: UPDATES THROUGH THE METADATA CACHE
  // ===========================================================================
  logic [TileCountWidth-1:0] upd_index_d, upd_index_q;

  assign mc_upd_valid_o = (state_q == CLR_UPDATE) && (upd_index_q != total_q);
  always_comb begin
    mc_upd_o = '0;
    mc_upd_o.op = (cmd_q.plane == PLANE_STENCIL) ? MUPD_CLR_STENC : MUPD_CLR_DEPTH;
    mc_upd_o.tile_index = tile_index_t'(upd_index_q);
    mc_upd_o.zmin = clear_hiz;
    mc_upd_o.zmax = clear_hiz;
    mc_upd_o.bounds_valid = (cmd_q.plane != PLANE_STENCIL);
    mc_upd_o.block_mask = (cmd_q.plane != PLANE_STENCIL) ? '1 : '0;
    mc_upd_o.stencil_cleared = (cmd_q.plane == PLANE_STENCIL);
  end

  // ===========================================================================
  // DECOMPRESS WALK AND WRITE ENGINE
  // ===========================================================================
  logic walk_wr_valid;
  wr_cmd_t walk_wr;
  logic wr_cmd_valid;
  wr_cmd_t wr_cmd;
  logic tile_valid, tile_ready, tile_done;
  tile_work_t tile_work;
  tile_bounds_t tile_bounds;
  logic tile_wr_valid;
  wr_cmd_t tile_wr;
  logic walk_rd_req_valid, walk_rd_req_ready;
  mem_req_t walk_rd_req;
  logic walk_rd_valid, walk_rd_ready;
  logic tile_rd_req_valid, tile_rd_req_ready;
  mem_req_t tile_rd_req;
  logic tile_rd_valid, tile_rd_ready;

  cz_clear_walk u_walk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (state_q == CLR_WALK_START),
      .surface_i         (surface_i),
      .first_tile_i      (total_q),
      .tile_count_i      (layer_tiles_q),
      .last_layer_i      ((LayerWidth + 1)'(cmd_q.layer) == surface_i.layers - 1'b1),
      .resummarize_i     (cmd_q.op == CLR_OP_RESUMMARIZE),
      .busy_o            (walk_busy),
      .mem_rd_req_valid_o(walk_rd_req_valid),
      .mem_rd_req_ready_i(walk_rd_req_ready),
      .mem_rd_req_o      (walk_rd_req),
      .mem_rd_valid_i    (walk_rd_valid),
      .mem_rd_ready_o    (walk_rd_ready),
      .mem_rd_i          (mem_rd_i),
      .wr_valid_o        (walk_wr_valid),
      .wr_ready_i        (wr_cmd_ready && (state_q == CLR_WALK) && !tile_wr_valid),
      .wr_o              (walk_wr),
      .tile_valid_o      (tile_valid),
      .tile_ready_i      (tile_ready),
      .tile_o            (tile_work),
      .tile_done_i       (tile_done),
      .tile_bounds_i     (tile_bounds)
  );

  cz_clear_tile u_tile (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .surface_i         (surface_i),
      .job_valid_i       (tile_valid),
      .job_ready_o       (tile_ready),
      .job_i             (tile_work),
      .result_valid_o    (tile_done),
      .result_o          (tile_bounds),
      .mem_rd_req_valid_o(tile_rd_req_valid),
      .mem_rd_req_ready_i(tile_rd_req_ready),
      .mem_rd_req_o      (tile_rd_req),
      .mem_rd_valid_i    (tile_rd_valid),
      .mem_rd_ready_o    (tile_rd_ready),
      .mem_rd_i          (mem_rd_i),
      .wr_valid_o        (tile_wr_valid),
      .wr_ready_i        (wr_cmd_ready),
      .wr_o              (tile_wr),
      .dec_req_valid_o   (dec_req_valid_o),
      .dec_req_ready_i   (dec_req_ready_i),
      .dec_req_state_o   (dec_req_state_o),
      .dec_req_data_o    (dec_req_data_o),
      .dec_req_tag_o     (dec_req_tag_o),
      .dec_res_valid_i   (dec_res_valid_i),
      .dec_res_ready_o   (dec_res_ready_o),
      .dec_res_block_i   (dec_res_block_i),
      .dec_res_min_i     (dec_res_min_i),
      .dec_res_max_i     (dec_res_max_i),
      .dec_res_tag_i     (dec_res_tag_i)
  );

  // Read routing: metadata reads of the walk and tile reads of the worker
  // share the stream, and beats return in request order
  localparam int unsigned RouteDepth = 32;
  logic route_push_ready;
  logic route_head_valid;
  logic route_head;  // beat belongs to the worker
  // Fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RouteDepth+1)-1:0] route_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic route_pop;

  logic route_tile;
  logic hold_walk_q;

  // A walk request once offered stays on the port until it is taken
  assign route_tile = tile_rd_req_valid && !hold_walk_q;
  assign tile_rd_req_ready = mem_rd_req_ready_i && route_push_ready && route_tile;
  assign walk_rd_req_ready = mem_rd_req_ready_i && route_push_ready && !route_tile;
  assign mem_rd_req_valid_o = route_push_ready && (route_tile || walk_rd_req_valid);
  assign mem_rd_req_o = route_tile ? tile_rd_req : walk_rd_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_walk_q <= 1'b0;
    else hold_walk_q <= mem_rd_req_valid_o && !route_tile && !mem_rd_req_ready_i;
  end

  cz_fifo #(
      .Width(1),
      .Depth(RouteDepth)
  ) u_route (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(mem_rd_req_valid_o && mem_rd_req_ready_i),
      .push_ready_o(route_push_ready),
      .push_data_i (route_tile),
      .pop_valid_o (route_head_valid),
      .pop_ready_i (route_pop),
      .pop_data_o  (route_head),
      .count_o     (route_count)
  );

  assign walk_rd_valid = mem_rd_valid_i && route_head_valid && !route_head;
  assign tile_rd_valid = mem_rd_valid_i && route_head_valid && route_head;
  assign mem_rd_ready_o = route_head_valid && (route_head ? tile_rd_ready : walk_rd_ready);
  assign route_pop = mem_rd_valid_i && mem_rd_ready_o && mem_rd_i.last;

  assign wr_cmd_valid = fill_valid || ((state_q == CLR_WALK) && (walk_wr_valid || tile_wr_valid));
  assign wr_cmd = fill_valid ? fill_cmd : (tile_wr_valid ? tile_wr : walk_wr);

  cz_clear_wr u_wr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (wr_cmd_valid),
      .cmd_ready_o       (wr_cmd_ready),
      .cmd_i             (wr_cmd),
      .mem_wr_req_valid_o(mem_wr_req_valid_o),
      .mem_wr_req_ready_i(mem_wr_req_ready_i),
      .mem_wr_req_o      (mem_wr_req_o),
      .mem_wr_valid_o    (mem_wr_valid_o),
      .mem_wr_ready_i    (mem_wr_ready_i),
      .mem_wr_o          (mem_wr_o),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_ready_o(mem_wr_rsp_ready_o),
      .mem_wr_rsp_i      (mem_wr_rsp_i),
      .idle_o            (wr_idle)
  );

  // ===========================================================================
  // MAINTENANCE REQUESTS
  // ===========================================================================
  assign tc_maint_valid_o = (state_q == CLR_TC_REQ);
  assign mc_maint_valid_o = (state_q == CLR_MC_REQ);

  always_comb begin
    tc_maint_o.plane = PLANE_BOTH;
    mc_maint_o = MAINT_FLUSH_INV;
    unique case (cmd_q.op)
      CLR_OP_FLUSH: begin
        tc_maint_o.op = MAINT_FLUSH;
        mc_maint_o = MAINT_FLUSH;
      end
      CLR_OP_CLEAR: begin
        tc_maint_o.op = MAINT_INVALIDATE;
        tc_maint_o.plane = cmd_q.plane;
        mc_maint_o = MAINT_INVALIDATE;
      end
      default: tc_maint_o.op = MAINT_FLUSH_INV;
    endcase
  end

  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  always_comb begin
    state_d = state_q;
    cmd_d = cmd_q;
    layer_tiles_d = layer_tiles_q;
    total_d = total_q;
    fill_left_d = fill_left_q;
    fill_addr_d = fill_addr_q;
    upd_index_d = upd_index_q;
    unique case (state_q)
      CLR_IDLE: begin
        if (cmd_valid_i) begin
          cmd_d = cmd_i;
          unique case (cmd_i.op)
            CLR_OP_CLEAR, CLR_OP_DECOMPRESS, CLR_OP_RESUMMARIZE: state_d = CLR_MUL_LAYER;
            CLR_OP_FLUSH, CLR_OP_SURFACE: state_d = CLR_TC_REQ;
            default: state_d = CLR_DONE;
          endcase
        end
      end
      CLR_MUL_LAYER: begin
        layer_tiles_d = LayerTilesWidth'(mul_product);
        if (!mul_busy) state_d = CLR_MUL_TOTAL;
      end
      CLR_MUL_TOTAL: begin
        if (!mul_busy) begin
          total_d = mul_product;
          state_d = CLR_TC_REQ;
        end
      end
      CLR_TC_REQ: begin
        if (tc_maint_ready_i) state_d = tc_maint_done_i ? CLR_MC_REQ : CLR_TC_WAIT;
        if (tc_maint_ready_i && cmd_q.op == CLR_OP_CLEAR && !clear_both) begin
          state_d = tc_maint_done_i ? CLR_UPDATE : CLR_TC_WAIT;
        end
      end
      CLR_TC_WAIT: begin
        if (tc_maint_done_i) begin
          state_d = (cmd_q.op == CLR_OP_CLEAR && !clear_both) ? CLR_UPDATE : CLR_MC_REQ;
        end
      end
      CLR_MC_REQ, CLR_MC_WAIT: begin
        if (state_q == CLR_MC_REQ && mc_maint_ready_i) state_d = CLR_MC_WAIT;
        if ((state_q == CLR_MC_WAIT || mc_maint_ready_i) && mc_maint_done_i) begin
          unique case (cmd_q.op)
            CLR_OP_CLEAR: state_d = CLR_FILL;
            CLR_OP_DECOMPRESS, CLR_OP_RESUMMARIZE: state_d = CLR_WALK_START;
            default: state_d = CLR_DONE;
          endcase
          fill_left_d = BeatCountWidth'((total_q + TileCountWidth'(3)) >> 2);
          fill_addr_d = surface_i.meta_base;
        end
      end
      CLR_FILL: begin
        if (fill_valid && wr_cmd_ready) begin
          fill_left_d = fill_left_q - BeatCountWidth'(fill_beats);
          fill_addr_d = fill_addr_q + addr_t'(MaxBurstBeats * AxiBeatBytes);
        end
        if (fill_left_q == '0) state_d = CLR_DRAIN;
      end
      CLR_UPDATE: begin
        if (mc_upd_valid_o && mc_upd_ready_i) upd_index_d = upd_index_q + 1'b1;
        if (upd_index_q == total_q) state_d = CLR_DONE;
      end
      CLR_WALK_START: state_d = CLR_WALK;
      CLR_WALK: begin
        if (!walk_busy) state_d = CLR_DRAIN;
      end
      CLR_DRAIN: begin
        if (wr_idle) state_d = CLR_DONE;
      end
      CLR_DONE: state_d = CLR_IDLE;
      default: state_d = CLR_IDLE;
    endcase
    if (state_q == CLR_IDLE) upd_index_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CLR_IDLE;
      cmd_q <= '0;
      layer_tiles_q <= '0;
      total_q <= '0;
      fill_left_q <= '0;
      fill_addr_q <= '0;
      upd_index_q <= '0;
    end else begin
      state_q <= state_d;
      cmd_q <= cmd_d;
      layer_tiles_q <= layer_tiles_d;
      total_q <= total_d;
      fill_left_q <= fill_left_d;
      fill_addr_q <= fill_addr_d;
      upd_index_q <= upd_index_d;
    end
  end

  assign done_o = (state_q == CLR_DONE);
  assign idle_o = (state_q == CLR_IDLE) && wr_idle && !walk_busy;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(clr_one_producer, !(fill_valid && (state_q == CLR_WALK)))
  `CZ_ASSERT(clr_walk_idle_outside,
             (state_q != CLR_WALK && state_q != CLR_WALK_START) |-> !walk_busy)
  `CZ_ASSERT(clr_tile_in_walk, tile_valid |-> state_q == CLR_WALK)
  `CZ_ASSERT(clr_route_known, mem_rd_valid_i |-> route_head_valid)
  `CZ_ASSERT_HANDSHAKE(clr_tc_maint, tc_maint_valid_o, tc_maint_ready_i, tc_maint_o)
  `CZ_ASSERT_HANDSHAKE(clr_mc_maint, mc_maint_valid_o, mc_maint_ready_i, mc_maint_o)
  `CZ_ASSERT_HANDSHAKE(clr_mc_upd, mc_upd_valid_o, mc_upd_ready_i, mc_upd_o)
  `CZ_ASSERT_KNOWN(clr_valid_known, {tc_maint_valid_o, mc_maint_valid_o, mc_upd_valid_o, done_o})
  `CZ_ASSERT_INIT(clr_mul_fits, MulBWidth >= $bits(surface_i.tiles_y) && MulBWidth > LayerWidth)
  `CZ_COVER(clr_partial_fill, fill_valid && fill_last && total_q[1:0] != 2'd0)

endmodule
