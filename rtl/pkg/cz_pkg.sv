// Types, constants, register map and command encoding shared by every unit.
package cz_pkg;

  // ===========================================================================
  // SIZES
  // ===========================================================================
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;  // 32
  localparam int unsigned AxiMaxReads = 64;
  localparam int unsigned AxiMaxWrites = 32;

  localparam int unsigned DepthWidth = 32;  // stored sample, D24 in bits [23:0]
  localparam int unsigned HizWidth = 24;  // metadata bound width
  localparam int unsigned StencilWidth = 8;
  localparam int unsigned PktSamples = 32;
  localparam int unsigned QuadSamples = 16;  // at 4x; fewer lanes used at 2x and 1x
  localparam int unsigned TileDim = 8;
  localparam int unsigned BlockSamples = TileDim * TileDim;  // 64
  localparam int unsigned BlockBytes = BlockSamples * DepthWidth / 8;  // 256
  localparam int unsigned ChunkBytes = 64;
  localparam int unsigned MaxMsaa = 4;
  localparam int unsigned MaxBlocks = MaxMsaa;  // blocks per tile
  localparam int unsigned MaxPktSlots = 8;  // packet slots per tile at 4x
  localparam int unsigned MaxQuadsPerPkt = 8;  // at 1x

  localparam int unsigned MaxSurfaceDim = 4096;
  localparam int unsigned DimWidth = 13;  // 1 .. 4096
  localparam int unsigned TileCoordWidth = 9;  // 512 tiles per axis
  localparam int unsigned LayerWidth = 8;  // 256 layers
  localparam int unsigned TileIndexWidth = 26;  // layer * 512 * 512
  localparam int unsigned QuadCoordWidth = 11;  // 2,048 quads per axis

  localparam int unsigned DrawIdWidth = 8;
  localparam int unsigned NumCtx = 8;
  localparam int unsigned CtxWidth = $clog2(NumCtx);
  localparam int unsigned PktTagWidth = 16;
  localparam int unsigned SbTagWidth = 8;  // 256 quads in flight
  localparam int unsigned NumSbEntries = 256;
  localparam int unsigned SlotWidth = 8;  // tile cache slot id
  localparam int unsigned NumQuerySlots = 8;
  localparam int unsigned QuerySlotWidth = $clog2(NumQuerySlots);
  localparam int unsigned QueryCountWidth = 64;
  localparam int unsigned CtxCountWidth = 40;  // passed samples per context
  localparam int unsigned TcReadLatency = 3;  // tile cache word read, accept to data
  localparam int unsigned JobQueueDepth = 64;  // reserved tiles waiting for packets
  localparam int unsigned HistStampWidth = 8;  // tile cache history and lookup counts, wrapping

  localparam int unsigned CmdFifoDepth = 64;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DepthWidth-1:0] depth_t;
  typedef logic [HizWidth-1:0] hiz_t;
  typedef logic [StencilWidth-1:0] stencil_t;
  typedef logic [PktSamples-1:0] smask_t;
  typedef logic [TileIndexWidth-1:0] tile_index_t;
  typedef logic [CtxWidth-1:0] ctx_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [DrawIdWidth-1:0] draw_id_t;
  typedef logic [PktTagWidth-1:0] pkt_tag_t;
  typedef logic [SbTagWidth-1:0] sb_tag_t;
  typedef logic [PktSamples-1:0][DepthWidth-1:0] pkt_depth_t;
  typedef logic [PktSamples-1:0][StencilWidth-1:0] pkt_stencil_t;
  typedef logic [QuadSamples-1:0][DepthWidth-1:0] quad_depth_t;
  typedef logic [HistStampWidth-1:0] hist_stamp_t;

  // ===========================================================================
  // ENCODINGS
  // ===========================================================================
  typedef enum logic {
    FMT_D24  = 1'b0,
    FMT_D32F = 1'b1
  } fmt_e;

  // log2 of samples per pixel; 2'd3 is malformed
  typedef enum logic [1:0] {
    MSAA_1X = 2'd0,
    MSAA_2X = 2'd1,
    MSAA_4X = 2'd2
  } msaa_e;

  // Depth and stencil compare, "incoming OP stored" (stencil: "ref OP stored")
  typedef enum logic [2:0] {
    CMP_NEVER    = 3'd0,
    CMP_LESS     = 3'd1,
    CMP_EQUAL    = 3'd2,
    CMP_LEQUAL   = 3'd3,
    CMP_GREATER  = 3'd4,
    CMP_NOTEQUAL = 3'd5,
    CMP_GEQUAL   = 3'd6,
    CMP_ALWAYS   = 3'd7
  } cmp_e;

  typedef enum logic [2:0] {
    SOP_KEEP      = 3'd0,
    SOP_ZERO      = 3'd1,
    SOP_REPLACE   = 3'd2,
    SOP_INCR_SAT  = 3'd3,
    SOP_DECR_SAT  = 3'd4,
    SOP_INVERT    = 3'd5,
    SOP_INCR_WRAP = 3'd6,
    SOP_DECR_WRAP = 3'd7
  } stencil_op_e;

  typedef enum logic [1:0] {
    BLK_CLEARED = 2'd0,
    BLK_QUARTER = 2'd1,
    BLK_HALF    = 2'd2,
    BLK_RAW     = 2'd3
  } blk_state_e;

  typedef enum logic [1:0] {
    HIZ_REJECT = 2'd0,
    HIZ_ACCEPT = 2'd1,
    HIZ_FINE   = 2'd2
  } hiz_ans_e;

  // AXI stream, used as ARID and AWID
  typedef enum logic [AxiIdWidth-1:0] {
    STR_TILE  = 4'd0,
    STR_META  = 4'd1,
    STR_CLEAR = 4'd2,
    STR_QUERY = 4'd3
  } axi_stream_e;
  localparam int unsigned NumStreams = 4;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32B = 3'd5;

  // ===========================================================================
  // METADATA ENTRY
  // ===========================================================================
  typedef struct packed {
    logic [6:0] spare;  // written as zero
    logic stencil_cleared;
    logic [MaxBlocks-1:0][1:0] state;  // block s at [49+2s:48+2s]
    hiz_t zmax;
    hiz_t zmin;
  } meta_entry_t;

  localparam int unsigned MetaEntryBytes = 8;
  localparam int unsigned MetaLineBytes = 64;
  localparam int unsigned MetaEntriesPerLine = MetaLineBytes / MetaEntryBytes;
  localparam int unsigned MetaEntriesPerBeat = AxiBeatBytes / MetaEntryBytes;

  // ===========================================================================
  // SURFACE AND DRAW STATE
  // ===========================================================================
  typedef struct packed {
    logic valid;  // a surface has been set
    addr_t depth_base;  // 4 KiB aligned
    addr_t stencil_base;
    addr_t meta_base;
    logic [DimWidth-1:0] width;  // 1 .. 4096
    logic [DimWidth-1:0] height;
    logic [TileCoordWidth:0] tiles_x;  // ceil(width / 8)
    logic [TileCoordWidth:0] tiles_y;
    logic [LayerWidth:0] layers;  // 1 .. 256
    fmt_e fmt;
    msaa_e msaa;
    depth_t depth_clear;  // canonical stored value
    stencil_t stencil_clear;
  } surface_t;

  typedef struct packed {
    cmp_e func;
    stencil_op_e fail_op;
    stencil_op_e zfail_op;
    stencil_op_e pass_op;
    stencil_t ref_value;
    stencil_t read_mask;
    stencil_t write_mask;
  } stencil_face_t;

  typedef struct packed {
    cmp_e depth_func;
    logic depth_write;
    logic bounds_enable;
    logic clamp_enable;
    logic stencil_enable;
    depth_t bounds_min;  // canonical stored values
    depth_t bounds_max;
    depth_t clamp_min;
    depth_t clamp_max;
    stencil_face_t front;
    stencil_face_t back;
  } depth_state_t;

  typedef struct packed {
    logic valid;  // context is in use
    draw_id_t draw_id;
    logic late_z;
    logic depth_export;
    logic [NumQuerySlots-1:0] query_mask;  // query slots active at DRAW_BEGIN
    depth_state_t state;
  } draw_ctx_t;

  // ===========================================================================
  // TOP-LEVEL STREAMS
  // ===========================================================================
  // Rasterizer tile, or an end-of-draw beat when end_of_draw is set
  typedef struct packed {
    draw_id_t draw_id;
    logic end_of_draw;  // only draw_id is meaningful
    logic [LayerWidth-1:0] layer;
    logic [TileCoordWidth-1:0] tile_x;
    logic [TileCoordWidth-1:0] tile_y;
    logic back_facing;
    logic range_unusable;
    depth_t zmin;  // surface format
    depth_t zmax;
    logic [MaxBlocks-1:0] full_cover;  // block s fully covered
  } tile_t;

  typedef struct packed {
    hiz_ans_e answer;
    draw_id_t draw_id;
    logic [LayerWidth-1:0] layer;
    logic [TileCoordWidth-1:0] tile_x;
    logic [TileCoordWidth-1:0] tile_y;
  } hiz_out_t;

  typedef struct packed {
    logic [2:0] pkt_slot;
    smask_t coverage;
    pkt_depth_t depth;  // lane i is packet sample i
    pkt_tag_t tag;
    logic last;  // last packet of the tile
  } packet_t;

  // One result per early packet, one per late or converted quad
  typedef struct packed {
    pkt_tag_t tag;
    logic is_quad;
    logic [2:0] quad_index;  // quad within the packet when is_quad
    smask_t pass_mask;  // packet sample numbering
  } result_t;

  typedef struct packed {
    sb_tag_t sb_tag;
    pkt_tag_t pkt_tag;
    logic [2:0] quad_index;
    draw_id_t draw_id;
    logic [LayerWidth-1:0] layer;
    logic [QuadCoordWidth-1:0] quad_x;  // pixel x / 2
    logic [QuadCoordWidth-1:0] quad_y;
    logic [QuadSamples-1:0] coverage;
    quad_depth_t depth;
  } shader_req_t;

  typedef struct packed {
    sb_tag_t sb_tag;
    logic [QuadSamples-1:0] coverage;  // after discard and alpha-to-coverage
    quad_depth_t depth;  // exported float32 or the request's depths
  } shader_ret_t;

  // ===========================================================================
  // AXI4 CHANNELS
  // ===========================================================================
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  // ===========================================================================
  // MEMORY STREAMS BETWEEN UNITS AND THE AXI MASTER
  // ===========================================================================
  // Burst of len+1 beats of 32 bytes, never crossing 4 KiB
  typedef struct packed {
    addr_t addr;
    logic [7:0] len;
  } mem_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic last;
    logic err;  // SLVERR or DECERR on this beat
  } mem_rdata_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic last;
  } mem_wdata_t;

  // One response per write request, in request order
  typedef struct packed {logic err;} mem_wrsp_t;

  typedef struct packed {
    axi_stream_e stream;
    logic is_write;
    logic [1:0] resp;
    addr_t addr;
  } axi_err_t;

  // ===========================================================================
  // TILE PIPELINE
  // ===========================================================================
  // Tile after the context map
  typedef struct packed {
    tile_t tile;
    ctx_t ctx;
    tile_index_t tile_index;  // layer, row and column in surface order
  } tile_ctx_t;

  // Tile after the metadata lookup
  typedef struct packed {
    tile_ctx_t   tc;
    meta_entry_t entry;
    hist_stamp_t stamp;  // tile cache write-backs whose update the entry holds
  } tile_meta_t;

  // Tile after the HiZ test, toward the reservation
  typedef struct packed {
    tile_ctx_t tc;
    hiz_ans_e answer;
    meta_entry_t entry;  // entry as seen at lookup
    logic [MaxBlocks-1:0] no_fill;  // block needs no fill
    logic use_stencil;  // reserve and fill a stencil line
    hiz_t widen_min;  // range to merge at commit
    hiz_t widen_max;
    hist_stamp_t stamp;  // stamp of the lookup
  } rsv_req_t;

  // Reservation done, in tile order; rejects and end-of-draw beats pass through
  typedef struct packed {
    rsv_req_t req;
    slot_t slot;
  } rsv_done_t;

  // One entry of the in-order queue of reserved tiles
  typedef struct packed {
    slot_t slot;
    ctx_t ctx;
    hiz_ans_e answer;
    logic back_facing;
    logic use_stencil;
    logic [LayerWidth-1:0] layer;
    logic [TileCoordWidth-1:0] tile_x;
    logic [TileCoordWidth-1:0] tile_y;
  } tile_job_t;

  typedef enum logic [2:0] {
    MUPD_WIDEN     = 3'd0,  // zmin = min(zmin, a), zmax = max(zmax, b)
    MUPD_EVICT     = 3'd1,  // write states of blocks in mask, bounds when bounds_valid
    MUPD_WRITE     = 3'd2,  // write the whole entry
    MUPD_CLR_DEPTH = 3'd3,  // every block CLEARED, bounds from the clear value
    MUPD_CLR_STENC = 3'd4   // stencil_cleared = 1
  } meta_upd_op_e;

  typedef struct packed {
    meta_upd_op_e op;
    tile_index_t tile_index;
    hiz_t zmin;
    hiz_t zmax;
    logic bounds_valid;
    logic [MaxBlocks-1:0] block_mask;
    logic [MaxBlocks-1:0][1:0] state;
    logic stencil_cleared;
  } meta_upd_t;

  typedef enum logic [1:0] {
    MAINT_FLUSH      = 2'd0,  // write back dirty lines, keep them valid
    MAINT_INVALIDATE = 2'd1,  // drop every line without writing
    MAINT_FLUSH_INV  = 2'd2   // write back dirty lines, then drop all
  } maint_op_e;

  typedef enum logic [1:0] {
    PLANE_BOTH    = 2'd0,
    PLANE_DEPTH   = 2'd1,
    PLANE_STENCIL = 2'd2
  } plane_e;

  // Tile cache maintenance: op applies to 'plane'; for MAINT_INVALIDATE of one
  // plane the other plane's dirty lines are written back first
  typedef struct packed {
    maint_op_e op;
    plane_e plane;
  } tc_maint_t;

  // Datapath request: an early packet or a released late quad
  typedef struct packed {
    logic is_quad;
    logic [2:0] quad_index;
    slot_t slot;
    logic [2:0] pkt_slot;
    ctx_t ctx;
    logic force_pass;  // ACCEPT tile
    logic back_facing;
    logic use_stencil;
    smask_t coverage;  // packet numbering; a quad uses its own lanes only
    pkt_depth_t depth;
    pkt_tag_t tag;
    logic release_tile;  // drop one tile reference after this request
    logic bubble;  // tests nothing and sends no result, only release_tile acts
  } ds_req_t;

  // Packet with its tile job, from the join toward the scoreboard
  typedef struct packed {
    ds_req_t req;
    logic [LayerWidth-1:0] layer;
    logic [TileCoordWidth-1:0] tile_x;
    logic [TileCoordWidth-1:0] tile_y;
  } pkt_req_t;

  // Tile cache word access from the datapath
  typedef struct packed {
    slot_t slot;
    logic [2:0] pkt_slot;
  } tc_addr_t;

  typedef struct packed {
    pkt_depth_t   depth;
    pkt_stencil_t stencil;
  } tc_word_t;

  // Tile reference dropped after the datapath
  typedef struct packed {
    slot_t slot;
    ctx_t  ctx;
  } tile_release_t;

  // Commands toward the clear and resolve engine
  typedef enum logic [2:0] {
    CLR_OP_CLEAR       = 3'd0,
    CLR_OP_DECOMPRESS  = 3'd1,
    CLR_OP_RESUMMARIZE = 3'd2,
    CLR_OP_FLUSH       = 3'd3,
    CLR_OP_SURFACE     = 3'd4   // flush and invalidate both caches
  } clr_op_e;

  typedef struct packed {
    clr_op_e op;
    plane_e plane;  // CLEAR only
    depth_t depth_value;  // CLEAR only, canonical
    stencil_t stencil_value;
    logic [LayerWidth-1:0] layer;  // DECOMPRESS and RESUMMARIZE
  } clr_cmd_t;

  // Per-clock event strobes for the performance counters
  typedef struct packed {
    logic tile_in;
    logic tile_reject;
    logic tile_accept;
    logic tile_fine;
    logic packet;
    logic [5:0] samples_tested;
    logic [5:0] samples_passed;
    logic quad_late;
    logic stall;
  } perf_evt_t;

  // ===========================================================================
  // COMMANDS
  // ===========================================================================
  // Header word: opcode in [31:24], fields in [23:0]
  typedef enum logic [7:0] {
    OP_NOP               = 8'h00,
    OP_SET_DEPTH_SURFACE = 8'h01,
    OP_CLEAR_DEPTH       = 8'h02,
    OP_SET_DEPTH_STATE   = 8'h03,
    OP_DRAW_BEGIN        = 8'h04,
    OP_DECOMPRESS        = 8'h05,
    OP_RESUMMARIZE       = 8'h06,
    OP_QUERY_BEGIN       = 8'h07,
    OP_QUERY_END         = 8'h08,
    OP_FLUSH             = 8'h09
  } opcode_e;

  // Words per command, header included
  localparam int unsigned LenNop = 1;
  localparam int unsigned LenSetDepthSurface = 7;
  localparam int unsigned LenClearDepth = 2;
  localparam int unsigned LenSetDepthState = 9;
  localparam int unsigned LenDrawBegin = 1;
  localparam int unsigned LenDecompress = 1;
  localparam int unsigned LenResummarize = 1;
  localparam int unsigned LenQueryBegin = 1;
  localparam int unsigned LenQueryEnd = 2;
  localparam int unsigned LenFlush = 2;

  typedef enum logic [3:0] {
    CERR_NONE        = 4'd0,
    CERR_OPCODE      = 4'd1,  // unknown opcode, header word dropped
    CERR_RESERVED    = 4'd2,  // reserved bit set
    CERR_FIELD       = 4'd3,  // field out of range
    CERR_NO_SURFACE  = 4'd4,  // needs a surface
    CERR_UNSUPPORTED = 4'd5,  // engine not built in this release
    CERR_OVERFLOW    = 4'd6   // push into a full command FIFO
  } cmd_err_e;

  // ===========================================================================
  // REGISTER MAP (byte offsets)
  // ===========================================================================
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCmdPush = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegCmdSpace = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegFence = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegCmdErrInfo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCmdErrCount = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegAxiErrInfo = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegAxiErrAddrLo = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegAxiErrAddrHi = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegAxiErrCount = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegQueryDone = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegPwrStatus = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegPerfBase = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegPerfClear = 12'h1FC;

  localparam logic [31:0] IdValue = 32'h435A_4801;

  // Interrupt status bits
  localparam int unsigned IrqFence = 0;
  localparam int unsigned IrqAxiErr = 1;
  localparam int unsigned IrqCmdErr = 2;
  localparam int unsigned IrqQuery = 3;
  localparam int unsigned NumIrq = 4;

  // PWR_STATUS fields
  typedef enum logic [2:0] {
    PWR_CMD   = 3'd0,
    PWR_META  = 3'd1,
    PWR_HIZ   = 3'd2,
    PWR_TILE  = 3'd3,
    PWR_JOIN  = 3'd4,
    PWR_DS    = 3'd5,
    PWR_CLEAR = 3'd6,
    PWR_AXI   = 3'd7
  } pwr_unit_e;

  localparam int unsigned NumPwrUnits = 8;
  localparam int unsigned PwrBankShift = 0;
  localparam int unsigned PwrUnitShift = 8;

  // Performance counters, 32-bit, at RegPerfBase + 4 * index
  typedef enum logic [4:0] {
    PERF_TILES_IN      = 5'd0,
    PERF_TILES_REJECT  = 5'd1,
    PERF_TILES_ACCEPT  = 5'd2,
    PERF_TILES_FINE    = 5'd3,
    PERF_PACKETS       = 5'd4,
    PERF_SAMPLES_TEST  = 5'd5,
    PERF_SAMPLES_PASS  = 5'd6,
    PERF_QUADS_LATE    = 5'd7,
    PERF_BUSY_CYCLES   = 5'd8,
    PERF_STALL_CYCLES  = 5'd9,
    PERF_RD_BYTES_TILE = 5'd10,
    PERF_WR_BYTES_TILE = 5'd11,
    PERF_RD_BYTES_META = 5'd12,
    PERF_WR_BYTES_META = 5'd13,
    PERF_RD_BYTES_CLR  = 5'd14,
    PERF_WR_BYTES_CLR  = 5'd15,
    PERF_WR_BYTES_QRY  = 5'd16
  } perf_idx_e;
  localparam int unsigned NumPerf = 17;

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  // Unsigned order of a stored value: D24 as is, D32F with sign folded
  function automatic depth_t depth_order(depth_t value, fmt_e fmt);
    if (fmt == FMT_D24) return {8'h00, value[23:0]};
    return value[31] ? ~value : (value | 32'h8000_0000);
  endfunction

  // Stored value of an ordered value, the inverse of depth_order
  function automatic depth_t depth_from_order(depth_t order, fmt_e fmt);
    if (fmt == FMT_D24) return {8'h00, order[23:0]};
    return order[31] ? {1'b0, order[30:0]} : ~order;
  endfunction

  // Chunks of 64 bytes that a block state occupies in memory
  function automatic logic [2:0] state_chunks(logic [1:0] state);
    case (state)
      BLK_QUARTER: return 3'd1;
      BLK_HALF: return 3'd2;
      BLK_RAW: return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

  // Stored value of an incoming sample: no negative zero, no NaN
  function automatic depth_t depth_canon(depth_t value, fmt_e fmt);
    if (fmt == FMT_D24) return {8'h00, value[23:0]};
    if (value[30:23] == 8'hFF && value[22:0] != '0) return 32'h0000_0000;
    if (value == 32'h8000_0000) return 32'h0000_0000;
    return value;
  endfunction

  // Metadata bound of an ordered value, rounded down
  function automatic hiz_t hiz_of(depth_t order, fmt_e fmt);
    if (fmt == FMT_D24) return order[23:0];
    return order[31:8];
  endfunction

  // Lowest and highest ordered value a metadata bound stands for
  function automatic depth_t hiz_lo(hiz_t bound, fmt_e fmt);
    if (fmt == FMT_D24) return {8'h00, bound};
    return {bound, 8'h00};
  endfunction

  function automatic depth_t hiz_hi(hiz_t bound, fmt_e fmt);
    if (fmt == FMT_D24) return {8'h00, bound};
    return {bound, 8'hFF};
  endfunction

  function automatic int unsigned msaa_samples(msaa_e msaa);
    return 1 << msaa;
  endfunction

  // Write strobes of a metadata beat whose first entries lie in the surface
  function automatic logic [AxiStrbWidth-1:0] meta_beat_strb(logic [2:0] entries);
    logic [AxiStrbWidth-1:0] strb;
    for (int e = 0; e < MetaEntriesPerBeat; e++) begin
      strb[e*MetaEntryBytes+:MetaEntryBytes] = {MetaEntryBytes{3'(e) < entries}};
    end
    return strb;
  endfunction

  // Order of two wrapping counts that are less than half the range apart
  function automatic logic stamp_le(hist_stamp_t a, hist_stamp_t b);
    hist_stamp_t diff;
    diff = b - a;
    return !diff[HistStampWidth-1];
  endfunction

endpackage
