module tb_cz_cmd;
  import cz_pkg::*;

  localparam int unsigned Seed = 32'h5EED_C0DE;
  localparam longint unsigned CycleLimit = 400_000;
  localparam int unsigned NumBatches = 24;
  localparam int unsigned SyncTimeout = 20_000;
  localparam int unsigned RetireTimeout = 16;
  localparam int unsigned NumPairs = 4;
  localparam int unsigned PairHoldLimit = 200;  // cycles a held release waits for its partner

  // DUT PORTS
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic apb_psel_i, apb_penable_i, apb_pwrite_i;
  logic [ApbAddrWidth-1:0] apb_paddr_i;
  logic [31:0] apb_pwdata_i;
  logic [3:0] apb_pstrb_i;
  logic [2:0] apb_pprot_i;
  logic apb_pready_o;
  logic [31:0] apb_prdata_o;
  logic apb_pslverr_o;
  logic irq_o;
  logic tile_valid_i, tile_ready_o;
  tile_t tile_i;
  logic tile_valid_o, tile_ready_i;
  tile_ctx_t tile_o;
  surface_t surface_o;
  draw_ctx_t [NumCtx-1:0] ctx_o;
  logic tile_commit_valid_i;
  ctx_t tile_commit_ctx_i;
  logic eod_valid_i;
  ctx_t eod_ctx_i;
  logic release_valid_i;
  tile_release_t release_i;
  logic [NumCtx-1:0][CtxCountWidth-1:0] ctx_count_i;
  logic [NumCtx-1:0] ctx_count_clear_o;
  logic clr_cmd_valid_o, clr_cmd_ready_i;
  clr_cmd_t clr_cmd_o;
  logic clr_done_i;
  logic qry_rd_req_valid_o, qry_rd_req_ready_i;
  mem_req_t qry_rd_req_o;
  logic qry_rd_valid_i, qry_rd_ready_o;
  mem_rdata_t qry_rd_i;
  logic qry_wr_req_valid_o, qry_wr_req_ready_i;
  mem_req_t qry_wr_req_o;
  logic qry_wr_valid_o, qry_wr_ready_i;
  mem_wdata_t qry_wr_o;
  logic qry_wr_rsp_valid_i, qry_wr_rsp_ready_o;
  mem_wrsp_t qry_wr_rsp_i;
  logic axi_err_valid_i;
  axi_err_t axi_err_i;
  logic [NumStreams-1:0] axi_rd_beat_i, axi_wr_beat_i;
  perf_evt_t perf_evt_i;
  logic quiesce_i;
  logic cmd_pending_o, draw_open_o;
  logic [15:0] pwr_status_i;
  logic block_idle_i;
  logic idle_o;

  cz_cmd dut (.*);

  always #5 clk_i = ~clk_i;

  // MODEL TYPES
  typedef enum int {
    EV_CLR,
    EV_SURF,
    EV_CTX
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    clr_cmd_t clr;
    surface_t surf;
    logic allow_busy;
    draw_ctx_t ctx;
    int draw;
  } exp_ev_t;

  typedef struct {
    tile_t tile;
    int draw;
    logic [TileCoordWidth:0] tiles_x;
    logic [TileCoordWidth:0] tiles_y;
  } rast_t;

  typedef struct {
    rast_t  r;
    ctx_t   ctx;
    longint ready_at;
  } flight_t;

  typedef struct {
    ctx_t   ctx;
    longint ready_at;
  } rel_t;

  typedef struct {
    addr_t addr;
    int draws[$];
  } qexp_t;

  // MODEL STATE
  longint cycle;
  exp_ev_t exp_q[$];
  surface_t m_surface;
  depth_state_t m_pending;
  logic m_range_default;
  logic [NumQuerySlots-1:0] m_qactive;
  logic [NumQuerySlots-1:0] m_qdone;
  int m_qdraws[NumQuerySlots][$];
  qexp_t qexp_q[$];
  int unsigned m_err_count;
  logic m_err_valid;
  logic [7:0] m_err_opcode;
  cmd_err_e m_err_code;
  logic [31:0] m_fence;
  logic [NumIrq-1:0] m_irq;
  int unsigned m_axi_count;
  logic m_axi_valid;
  axi_err_t m_axi_first;
  longint unsigned m_perf[NumPerf];
  logic perf_on;
  int draw_seq;
  int draw_ctx[int];
  longint draw_total[int];
  logic draw_eod[int];
  rast_t rast_q[$];
  rast_t port_q[$];
  flight_t commit_q[$];
  rel_t rel_pool[$];
  logic [NumCtx-1:0] live;
  logic [NumCtx-1:0] closed;
  int live_draw[NumCtx];
  int outstanding[NumCtx];
  int retire_wait[NumCtx];
  logic [NumCtx-1:0] prev_valid;
  logic [NumCtx-1:0] freed_last;
  surface_t prev_surface;
  logic clr_busy;
  int clr_timer;
  int clr_delay_max;
  logic qreq_seen, qdata_seen;
  mem_req_t qreq;
  mem_wdata_t qdata;
  int qrsp_timer;
  int unsigned tile_wait_cycles;
  int unsigned checks;
  int unsigned cmds_sent;
  int unsigned err_cmds;
  int unsigned tiles_out;
  int unsigned queries_written;
  int unsigned clr_count;
  int unsigned resets_done;
  logic [15:0] m_pwr;
  int release_delay_max;
  int unsigned max_live;
  int unsigned wait_free_ctx;
  int unsigned wait_query_slot;
  int unsigned wait_same_draw;
  logic [3:0] draw_flags_seen;  // {depth_export, late_z} of accepted draws
  logic [7:0] last_op;
  cmd_err_e last_code;
  logic [15:0] single_codes;  // error codes checked one command at a time
  logic [15:0] single_ops;  // opcodes executed without error one at a time
  logic others_busy;  // units outside the front end hold work
  logic pair_mode;
  logic hold_draw[int];  // draws whose last release waits for another draw's end
  int unsigned pair_releases;
  int unsigned two_ready;  // clocks in which two contexts became free to retire
  int unsigned others_hold;  // extra busy cycles of those units
  longint unsigned last_step[NumPerf];  // events driven in the last clock
  logic err_at_irq_clear;  // AXI error in the access phase of the next IRQ_STATUS write
  logic done_at_irq_clear;  // clear done in the access phase of the next IRQ_STATUS write
  logic open_at_push;  // quiesce drops in the access phase of the next CMD_PUSH
  logic pop_at_push;  // a word left the FIFO in that access phase
  axi_err_t meet_err;
  int unsigned meets_reached;

  // Rest of the block: the clear engine, tiles between commit and release,
  // query writes and a forced busy window.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_busy <= 1'b0;
    end else begin
      others_busy <= clr_busy || commit_q.size() != 0 || rel_pool.size() != 0 || qrsp_timer != 0
          || others_hold != 0;
      if (others_hold != 0) others_hold--;
    end
  end

  assign block_idle_i = idle_o && !others_busy;

  // APB phase of the clock that starts at this edge, as driven at the last edge
  function automatic logic apb_setup(logic [ApbAddrWidth-1:0] addr);
    return apb_psel_i && !apb_penable_i && apb_pwrite_i && (apb_paddr_i == addr);
  endfunction

  function automatic logic apb_ended(logic [ApbAddrWidth-1:0] addr);
    return apb_psel_i && apb_penable_i && apb_pwrite_i && (apb_paddr_i == addr);
  endfunction

  // CHECK HELPERS
  function automatic void fail(string msg);
    $fatal(1, "[%0d] %s", cycle, msg);
  endfunction

  function automatic depth_t tb_canon(logic [31:0] v, fmt_e fmt);
    if (fmt == FMT_D24) return {8'h00, v[23:0]};
    if (v[30:23] == 8'hFF && v[22:0] != 0) return 32'h0;
    if (v == 32'h8000_0000) return 32'h0;
    return v;
  endfunction

  function automatic logic [31:0] rand_depth();
    unique case ($urandom_range(
        0, 7
    ))
      0: return 32'h8000_0000;
      1: return 32'h7FC0_0001;
      2: return 32'hFFFF_FFFF;
      3: return 32'h7F80_0000;
      default: return $urandom;
    endcase
  endfunction

  function automatic void model_reset();
    exp_q.delete();
    m_surface = '0;
    m_range_default = 1'b1;
    m_pending = '0;
    m_pending.depth_func = CMP_LESS;
    m_pending.depth_write = 1'b1;
    m_pending.bounds_max = '1;
    m_pending.clamp_max = '1;
    m_pending.front.func = CMP_ALWAYS;
    m_pending.front.read_mask = 8'hFF;
    m_pending.front.write_mask = 8'hFF;
    m_pending.back = m_pending.front;
    m_qactive = '0;
    m_qdone = '0;
    for (int s = 0; s < NumQuerySlots; s++) m_qdraws[s].delete();
    qexp_q.delete();
    m_err_count = 0;
    m_err_valid = 1'b0;
    m_err_opcode = '0;
    m_err_code = CERR_NONE;
    m_fence = '0;
    m_irq = '0;
    m_axi_count = 0;
    m_axi_valid = 1'b0;
    m_axi_first = '0;
    for (int i = 0; i < NumPerf; i++) m_perf[i] = 0;
    draw_ctx.delete();
    draw_total.delete();
    draw_eod.delete();
    hold_draw.delete();
    rast_q.delete();
    port_q.delete();
    commit_q.delete();
    rel_pool.delete();
    live   = '0;
    closed = '0;
    for (int c = 0; c < NumCtx; c++) begin
      outstanding[c] = 0;
      retire_wait[c] = 0;
      live_draw[c]   = -1;
    end
    prev_valid = '0;
    freed_last = '0;
    prev_surface = '0;
    clr_busy = 1'b0;
    clr_timer = 0;
    qreq_seen = 1'b0;
    qdata_seen = 1'b0;
    qrsp_timer = 0;
  endfunction

  // COMMAND GENERATOR
  function automatic void expect_error(logic [7:0] opcode, cmd_err_e code);
    m_err_count++;
    err_cmds++;
    m_irq[IrqCmdErr] = 1'b1;
    if (!m_err_valid) begin
      m_err_valid  = 1'b1;
      m_err_opcode = opcode;
      m_err_code   = code;
    end
  endfunction

  function automatic void expect_clr(clr_cmd_t clr);
    exp_ev_t ev;
    ev = '{kind: EV_CLR, clr: clr, surf: '0, allow_busy: 1'b0, ctx: '0, draw: -1};
    exp_q.push_back(ev);
  endfunction

  function automatic void expect_surface(surface_t surf, logic allow_busy);
    exp_ev_t ev;
    if (surf == m_surface) return;
    ev = '{kind: EV_SURF, clr: '0, surf: surf, allow_busy: allow_busy, ctx: '0, draw: -1};
    exp_q.push_back(ev);
    m_surface = surf;
  endfunction

  function automatic axi_err_t rand_axi_err();
    return '{
        stream: axi_stream_e'($urandom_range(0, 3)),
        is_write: 1'($urandom),
        resp: 2'($urandom_range(2, 3)),
        addr: {8'($urandom), 32'($urandom)}
    };
  endfunction

  function automatic logic [DimWidth-1:0] rand_dim();
    unique case ($urandom_range(
        0, 19
    ))
      0: return 13'd0;
      1: return 13'd4097 + 13'($urandom_range(0, 3000));
      2: return 13'd4096;
      3: return 13'd1;
      default: return 13'($urandom_range(1, 600));
    endcase
  endfunction

  function automatic void add_draw(draw_id_t id, logic late_z = 1'b0, logic depth_export = 1'b0,
                                   int fixed_tiles = -1);
    exp_ev_t ev;
    draw_ctx_t c;
    depth_t fmax;
    int tiles;
    c = '0;
    c.valid = 1'b1;
    c.draw_id = id;
    c.late_z = late_z;
    c.depth_export = depth_export;
    draw_flags_seen[{depth_export, late_z}] = 1'b1;
    c.query_mask = m_qactive;
    c.state = m_pending;
    fmax = (m_surface.fmt == FMT_D32F) ? 32'h7F80_0000 : 32'h00FF_FFFF;
    c.state.bounds_min = tb_canon(m_pending.bounds_min, m_surface.fmt);
    c.state.clamp_min = tb_canon(m_pending.clamp_min, m_surface.fmt);
    c.state.bounds_max = m_range_default ? fmax : tb_canon(m_pending.bounds_max, m_surface.fmt);
    c.state.clamp_max = m_range_default ? fmax : tb_canon(m_pending.clamp_max, m_surface.fmt);
    ev = '{kind: EV_CTX, clr: '0, surf: '0, allow_busy: 1'b0, ctx: c, draw: draw_seq};
    exp_q.push_back(ev);
    for (int s = 0; s < NumQuerySlots; s++) if (m_qactive[s]) m_qdraws[s].push_back(draw_seq);
    draw_eod[draw_seq] = 1'b0;
    tiles = (fixed_tiles < 0) ? $urandom_range(0, 6) : fixed_tiles;
    for (int t = 0; t <= tiles; t++) begin
      rast_t r;
      r.tile = tile_t'({$urandom, $urandom, $urandom, $urandom});
      r.tile.draw_id = id;
      r.tile.end_of_draw = (t == tiles);
      r.tile.layer = 8'($urandom_range(0, int'(m_surface.layers) - 1));
      r.tile.tile_x = 9'($urandom_range(0, int'(m_surface.tiles_x) - 1));
      r.tile.tile_y = 9'($urandom_range(0, int'(m_surface.tiles_y) - 1));
      r.draw = draw_seq;
      r.tiles_x = m_surface.tiles_x;
      r.tiles_y = m_surface.tiles_y;
      rast_q.push_back(r);
    end
    draw_seq++;
  endfunction

  // Builds one command, updates the model and returns its words.
  function automatic void gen_command(output logic [31:0] words[$]);
    int pick;
    logic [7:0] op;
    logic reserved, no_surface, field, unsupported;
    cmd_err_e code;
    clr_cmd_t clr;
    words.delete();
    pick = $urandom_range(0, 99);
    reserved = ($urandom_range(0, 99) < 6);
    no_surface = !m_surface.valid;
    field = 1'b0;
    unsupported = 1'b0;
    clr = '0;
    if (pick < 4) begin
      op = 8'($urandom_range(int'(OP_FLUSH) + 1, 255));
      words.push_back({op, 24'($urandom)});
      expect_error(op, CERR_OPCODE);
      last_op   = op;
      last_code = CERR_OPCODE;
      return;
    end else if (pick < 10) op = OP_NOP;
    else if (pick < 16) op = OP_SET_DEPTH_SURFACE;
    else if (pick < 22) op = OP_CLEAR_DEPTH;
    else if (pick < 36) op = OP_SET_DEPTH_STATE;
    else if (pick < 68) op = OP_DRAW_BEGIN;
    else if (pick < 72) op = OP_DECOMPRESS;
    else if (pick < 74) op = OP_RESUMMARIZE;
    else if (pick < 82) op = OP_QUERY_BEGIN;
    else if (pick < 92) op = OP_QUERY_END;
    else op = OP_FLUSH;

    unique case (op)
      OP_NOP: begin
        words.push_back({op, reserved ? 24'(1 << $urandom_range(0, 23)) : 24'h0});
        no_surface = 1'b0;
      end
      OP_SET_DEPTH_SURFACE: begin
        logic [DimWidth-1:0] width, height;
        logic [1:0] msaa;
        logic [7:0] layers;
        logic fmt;
        int rword;
        msaa = ($urandom_range(0, 19) == 0) ? 2'd3 : 2'($urandom_range(0, 2));
        layers = ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'($urandom_range(0, 3));
        fmt = 1'($urandom);
        width = rand_dim();
        height = rand_dim();
        words.push_back({op, 13'h0, fmt, msaa, layers});
        for (int b = 0; b < 3; b++) words.push_back({4'h0, 28'($urandom)});
        words.push_back({3'h0, height, 3'h0, width});
        words.push_back(rand_depth());
        words.push_back({24'h0, 8'($urandom)});
        if (reserved) begin
          rword = $urandom_range(0, 5);
          unique case (rword)
            0: words[0][$urandom_range(11, 23)] = 1'b1;
            1, 2, 3: words[rword][$urandom_range(28, 31)] = 1'b1;
            4:
            words[4][($urandom_range(0, 1)==0)?$urandom_range(13, 15) : $urandom_range(29, 31)] =
                1'b1;
            default: words[6][$urandom_range(8, 31)] = 1'b1;
          endcase
        end
        no_surface = 1'b0;
        field = (msaa == 2'd3) || (width == 0) || (width > 4096) || (height == 0) || (height > 4096);
      end
      OP_CLEAR_DEPTH: begin
        logic [1:0] planes;
        planes = ($urandom_range(0, 14) == 0) ? 2'b00 : 2'($urandom_range(1, 3));
        words.push_back({op, 8'h0, 8'($urandom), 6'h0, planes});
        words.push_back(rand_depth());
        if (reserved) begin
          if ($urandom_range(0, 1) == 0) words[0][$urandom_range(2, 7)] = 1'b1;
          else words[0][$urandom_range(16, 23)] = 1'b1;
        end
        field = (planes == 2'b00);
      end
      OP_SET_DEPTH_STATE: begin
        words.push_back({op, 17'h0, 7'($urandom)});
        for (int b = 0; b < 4; b++) words.push_back(rand_depth());
        for (int f = 0; f < 2; f++) begin
          words.push_back({8'h0, 8'($urandom), 4'h0, 12'($urandom)});
          words.push_back({16'h0, 16'($urandom)});
        end
        if (reserved) begin
          unique case ($urandom_range(
              0, 2
          ))
            0: words[0][$urandom_range(7, 23)] = 1'b1;
            1: begin
              int w = ($urandom_range(0, 1) == 0) ? 5 : 7;
              if ($urandom_range(0, 1) == 0) words[w][$urandom_range(12, 15)] = 1'b1;
              else words[w][$urandom_range(24, 31)] = 1'b1;
            end
            default: words[($urandom_range(0, 1)==0)?6 : 8][$urandom_range(16, 31)] = 1'b1;
          endcase
        end
        no_surface = 1'b0;
      end
      OP_DRAW_BEGIN: begin
        logic [1:0] flags;
        flags = ($urandom_range(0, 3) == 0) ? 2'($urandom_range(1, 3)) : 2'b00;
        words.push_back({op, 14'h0, flags, 8'($urandom_range(0, 11))});
        if (reserved) words[0][$urandom_range(10, 23)] = 1'b1;
      end
      OP_DECOMPRESS, OP_RESUMMARIZE: begin
        logic [7:0] layer;
        layer = ($urandom_range(0, 9) == 0 || !m_surface.valid) ? 8'($urandom) :
            8'($urandom_range(0, int'(m_surface.layers) - 1));
        words.push_back({op, 16'h0, layer});
        if (reserved) words[0][$urandom_range(8, 23)] = 1'b1;
        field = ({1'b0, layer} >= m_surface.layers);
      end
      OP_QUERY_BEGIN: begin
        logic [2:0] slot;
        slot = 3'($urandom);
        words.push_back({op, 21'h0, slot});
        if (reserved) words[0][$urandom_range(3, 23)] = 1'b1;
        no_surface = 1'b0;
        field = m_qactive[slot];
      end
      OP_QUERY_END: begin
        logic [2:0] slot;
        addr_t addr;
        slot = 3'($urandom);
        if (m_qactive != 0 && $urandom_range(0, 4) != 0) begin
          while (!m_qactive[slot]) slot = 3'($urandom);
        end
        addr = {8'($urandom), 21'($urandom), 8'(draw_seq), 3'b000};
        if ($urandom_range(0, 19) == 0) addr[2:0] = 3'($urandom_range(1, 7));
        words.push_back({op, addr[39:32], 13'h0, slot});
        words.push_back(addr[31:0]);
        if (reserved) words[0][$urandom_range(3, 15)] = 1'b1;
        no_surface = 1'b0;
        field = !m_qactive[slot] || (addr[2:0] != 0);
      end
      default: begin
        words.push_back({op, reserved ? 24'(1 << $urandom_range(0, 23)) : 24'h0});
        words.push_back($urandom);
        no_surface = 1'b0;
      end
    endcase

    // Expected outcome
    if (reserved) code = CERR_RESERVED;
    else if (no_surface) code = CERR_NO_SURFACE;
    else if (field) code = CERR_FIELD;
    else if (unsupported) code = CERR_UNSUPPORTED;
    else code = CERR_NONE;
    last_op   = op;
    last_code = code;
    if (code != CERR_NONE) begin
      expect_error(op, code);
      return;
    end

    unique case (op)
      OP_SET_DEPTH_SURFACE: begin
        surface_t s;
        s.valid = 1'b1;
        s.depth_base = {words[1][27:0], 12'h0};
        s.stencil_base = {words[2][27:0], 12'h0};
        s.meta_base = {words[3][27:0], 12'h0};
        s.width = words[4][12:0];
        s.height = words[4][28:16];
        s.tiles_x = 10'((int'(s.width) + 7) / 8);
        s.tiles_y = 10'((int'(s.height) + 7) / 8);
        s.layers = 9'(int'(words[0][7:0]) + 1);
        s.fmt = fmt_e'(words[0][10]);
        s.msaa = msaa_e'(words[0][9:8]);
        s.depth_clear = tb_canon(words[5], s.fmt);
        s.stencil_clear = words[6][7:0];
        if (m_surface.valid) begin
          clr.op = CLR_OP_SURFACE;
          expect_clr(clr);
        end
        expect_surface(s, 1'b0);
      end
      OP_CLEAR_DEPTH: begin
        surface_t s;
        clr.op = CLR_OP_CLEAR;
        clr.plane = (words[0][1:0] == 2'b11) ? PLANE_BOTH
            : (words[0][1:0] == 2'b01) ? PLANE_DEPTH : PLANE_STENCIL;
        clr.depth_value = tb_canon(words[1], m_surface.fmt);
        clr.stencil_value = words[0][15:8];
        expect_clr(clr);
        s = m_surface;
        if (words[0][0]) s.depth_clear = clr.depth_value;
        if (words[0][1]) s.stencil_clear = clr.stencil_value;
        expect_surface(s, 1'b1);
      end
      OP_SET_DEPTH_STATE: begin
        m_pending.depth_func = cmp_e'(words[0][2:0]);
        m_pending.depth_write = words[0][3];
        m_pending.bounds_enable = words[0][4];
        m_pending.clamp_enable = words[0][5];
        m_pending.stencil_enable = words[0][6];
        m_pending.bounds_min = words[1];
        m_pending.bounds_max = words[2];
        m_pending.clamp_min = words[3];
        m_pending.clamp_max = words[4];
        m_pending.front = '{
            func: cmp_e'(words[5][2:0]),
            fail_op: stencil_op_e'(words[5][5:3]),
            zfail_op: stencil_op_e'(words[5][8:6]),
            pass_op: stencil_op_e'(words[5][11:9]),
            ref_value: words[5][23:16],
            read_mask: words[6][7:0],
            write_mask: words[6][15:8]
        };
        m_pending.back = '{
            func: cmp_e'(words[7][2:0]),
            fail_op: stencil_op_e'(words[7][5:3]),
            zfail_op: stencil_op_e'(words[7][8:6]),
            pass_op: stencil_op_e'(words[7][11:9]),
            ref_value: words[7][23:16],
            read_mask: words[8][7:0],
            write_mask: words[8][15:8]
        };
        m_range_default = 1'b0;
      end
      OP_DRAW_BEGIN: add_draw(words[0][7:0], words[0][8], words[0][9]);
      OP_DECOMPRESS, OP_RESUMMARIZE: begin
        clr.op = (op == OP_RESUMMARIZE) ? CLR_OP_RESUMMARIZE : CLR_OP_DECOMPRESS;
        clr.layer = words[0][7:0];
        expect_clr(clr);
      end
      OP_QUERY_BEGIN: begin
        m_qactive[words[0][2:0]] = 1'b1;
        m_qdone[words[0][2:0]]   = 1'b0;
        m_qdraws[words[0][2:0]].delete();
      end
      OP_QUERY_END: begin
        qexp_t q;
        logic [2:0] slot;
        slot = words[0][2:0];
        q.addr = {words[0][23:16], words[1]};
        q.draws = m_qdraws[slot];
        qexp_q.push_back(q);
        m_qactive[slot] = 1'b0;
        m_qdone[slot]   = 1'b1;
      end
      OP_FLUSH: begin
        clr.op = CLR_OP_FLUSH;
        expect_clr(clr);
        m_fence = words[1];
        m_irq[IrqFence] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // APB DRIVER
  task automatic apb_access(input logic write, input logic [ApbAddrWidth-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    @(posedge clk_i);
    apb_psel_i <= 1'b1;
    apb_penable_i <= 1'b0;
    apb_pwrite_i <= write;
    apb_paddr_i <= addr;
    apb_pwdata_i <= wdata;
    apb_pstrb_i <= 4'($urandom);
    apb_pprot_i <= 3'($urandom);
    @(posedge clk_i);
    apb_penable_i <= 1'b1;
    @(negedge clk_i);
    if (!apb_pready_o) fail("PREADY low");
    rdata = apb_prdata_o;
    err   = apb_pslverr_o;
    @(posedge clk_i);
    apb_psel_i <= 1'b0;
    apb_penable_i <= 1'b0;
    apb_pwdata_i <= $urandom;
  endtask

  task automatic check_read(logic [ApbAddrWidth-1:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    logic err;
    apb_access(1'b0, addr, $urandom, data, err);
    if (err) fail($sformatf("read of %s gave PSLVERR", name));
    if (data !== expected) fail($sformatf("%s read %h, expected %h", name, data, expected));
    checks++;
  endtask

  task automatic check_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] value, logic expect_err,
                             string name);
    logic [31:0] data;
    logic err;
    apb_access(1'b1, addr, value, data, err);
    if (err !== expect_err)
      fail($sformatf("write to %s: PSLVERR %b, expected %b", name, err, expect_err));
    checks++;
  endtask

  task automatic read_reg(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, $urandom, data, err);
    if (err) fail($sformatf("read of %h gave PSLVERR", addr));
  endtask

  // Accesses that never change state: undefined offsets, writes to read-only
  // registers and reads of write-only registers.
  task automatic random_side_access();
    logic [31:0] data;
    logic err;
    logic [ApbAddrWidth-1:0] addr;
    unique case ($urandom_range(
        0, 4
    ))
      0: check_read(RegId, IdValue, "ID");
      1: begin
        do addr = 12'($urandom); while (is_defined(addr));
        apb_access(1'($urandom), addr, $urandom, data, err);
        if (!err) fail($sformatf("undefined offset %h without PSLVERR", addr));
        checks++;
      end
      2: begin
        logic [ApbAddrWidth-1:0] ro[] = '{
            RegId,
            RegStatus,
            RegCmdSpace,
            RegFence,
            RegCmdErrInfo,
            RegCmdErrCount,
            RegAxiErrInfo,
            RegAxiErrAddrLo,
            RegAxiErrAddrHi,
            RegAxiErrCount,
            RegQueryDone,
            RegPwrStatus,
            RegPerfBase + 12'h010
        };
        check_write(ro[$urandom_range(0, ro.size()-1)], $urandom, 1'b1, "read-only register");
      end
      3: check_read(RegCmdPush, 32'h0, "CMD_PUSH");
      default: check_read(RegPwrStatus, {16'h0, m_pwr}, "PWR_STATUS");
    endcase
  endtask

  function automatic logic is_defined(logic [ApbAddrWidth-1:0] addr);
    if (addr inside {RegId, RegStatus, RegCmdPush, RegCmdSpace, RegIrqStatus, RegIrqEnable,
        RegFence, RegCmdErrInfo, RegCmdErrCount, RegAxiErrInfo, RegAxiErrAddrLo,
        RegAxiErrAddrHi, RegAxiErrCount, RegQueryDone, RegPwrStatus, RegPerfClear})
      return 1'b1;
    return (addr >= RegPerfBase) && (addr < RegPerfBase + 12'(4 * NumPerf)) && (addr[1:0] == 0);
  endfunction

  // Pushes words, waiting for FIFO space as a driver would.
  task automatic push_words(logic [31:0] words[$]);
    logic [31:0] space;
    int i;
    i = 0;
    while (i < words.size()) begin
      read_reg(RegCmdSpace, space);
      if (space > CmdFifoDepth) fail($sformatf("CMD_SPACE %0d", space));
      while (space > 0 && i < words.size()) begin
        check_write(RegCmdPush, words[i], 1'b0, "CMD_PUSH");
        i++;
        space--;
      end
    end
  endtask

  // ENVIRONMENT AND MONITORS
  // The end of draw of a pair's second draw waits for that draw's releases.
  function automatic logic eod_waits();
    flight_t f;
    logic second;
    f = commit_q[0];
    second = !hold_draw.exists(f.r.draw);
    return pair_mode && f.r.tile.end_of_draw && second && outstanding[f.ctx] != 0;
  endfunction

  function automatic void check_ev(ev_kind_e kind, output exp_ev_t ev);
    if (exp_q.size() == 0) fail($sformatf("unexpected event %s", kind.name()));
    ev = exp_q.pop_front();
    if (ev.kind != kind) fail($sformatf("event %s, expected %s", kind.name(), ev.kind.name()));
    if (clr_busy && !ev.allow_busy) fail($sformatf("event %s before clear done", kind.name()));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_valid_i <= 1'b0;
      tile_ready_i <= 1'b0;
      tile_commit_valid_i <= 1'b0;
      eod_valid_i <= 1'b0;
      release_valid_i <= 1'b0;
      ctx_count_i <= '0;
      clr_cmd_ready_i <= 1'b0;
      clr_done_i <= 1'b0;
      qry_wr_req_ready_i <= 1'b0;
      qry_wr_ready_i <= 1'b0;
      qry_wr_rsp_valid_i <= 1'b0;
      axi_err_valid_i <= 1'b0;
      perf_evt_i <= '0;
      axi_rd_beat_i <= '0;
      axi_wr_beat_i <= '0;
    end else begin
      exp_ev_t ev;
      int pair_index;
      cycle++;
      if (cycle > CycleLimit) fail("watchdog: cycle limit reached");

      // Retire of contexts
      for (int c = 0; c < NumCtx; c++) begin
        if (freed_last[c] && ctx_o[c].valid)
          fail($sformatf("context %0d still valid after clear", c));
        freed_last[c] = 1'b0;
        if (ctx_count_clear_o[c]) begin
          if (!live[c]) fail($sformatf("count clear of idle context %0d", c));
          if (!draw_eod[live_draw[c]] || outstanding[c] != 0)
            fail($sformatf("context %0d retired early", c));
          draw_total[live_draw[c]] = longint'(ctx_count_i[c]);
          live[c] = 1'b0;
          freed_last[c] = 1'b1;
          ctx_count_i[c] <= '0;
        end
        if (live[c] && draw_eod[live_draw[c]] && outstanding[c] == 0) begin
          retire_wait[c]++;
          if (retire_wait[c] > RetireTimeout) fail($sformatf("context %0d not retired", c));
        end else retire_wait[c] = 0;
      end
      begin
        int fresh;
        fresh = 0;
        for (int c = 0; c < NumCtx; c++) fresh += (retire_wait[c] == 1);
        if (fresh > 1) two_ready++;
      end

      // Scenario coverage, read from the decoder only for the report
      if ($countones(live) > max_live) max_live = $countones(live);
      if (dut.u_decode.state_q == dut.u_decode.DEC_WAIT) begin
        if (dut.u_decode.opcode == OP_DRAW_BEGIN && !dut.free_valid) wait_free_ctx++;
        if (dut.u_decode.opcode == OP_DRAW_BEGIN && dut.u_decode.same_draw_open) wait_same_draw++;
        if (dut.u_decode.opcode == OP_QUERY_BEGIN && dut.query_pending[dut.u_decode.slot])
          wait_query_slot++;
      end

      // Context allocation
      for (int c = 0; c < NumCtx; c++) begin
        if (ctx_o[c].valid && !prev_valid[c]) begin
          check_ev(EV_CTX, ev);
          if (live[c]) fail($sformatf("context %0d allocated while in use", c));
          if (ctx_o[c] !== ev.ctx)
            fail($sformatf("context %0d content %h, expected %h", c, ctx_o[c], ev.ctx));
          live[c] = 1'b1;
          closed[c] = 1'b0;
          live_draw[c] = ev.draw;
          outstanding[c] = 0;
          draw_ctx[ev.draw] = c;
          checks++;
        end
        prev_valid[c] = ctx_o[c].valid;
      end

      // Surface
      if (surface_o !== prev_surface) begin
        check_ev(EV_SURF, ev);
        if (surface_o !== ev.surf) fail($sformatf("surface %h, expected %h", surface_o, ev.surf));
        checks++;
      end
      prev_surface = surface_o;

      // Clear engine
      clr_done_i <= 1'b0;
      if (clr_busy) begin
        if (clr_cmd_valid_o) fail("clear command before done of the previous one");
        if (done_at_irq_clear) begin
          if (apb_setup(RegIrqStatus)) begin
            clr_done_i <= 1'b1;
            clr_busy = 1'b0;
            done_at_irq_clear = 1'b0;
          end
        end else begin
          clr_timer--;
          if (clr_timer == 0) begin
            clr_done_i <= 1'b1;
            clr_busy = 1'b0;
          end
        end
      end else if (clr_cmd_valid_o && clr_cmd_ready_i) begin
        check_ev(EV_CLR, ev);
        if (live != 0) fail("whole-surface command with a context in use");
        if (clr_cmd_o.op !== ev.clr.op)
          fail($sformatf("clear op %s, expected %s", clr_cmd_o.op.name(), ev.clr.op.name()));
        if (ev.clr.op == CLR_OP_CLEAR) begin
          if (clr_cmd_o.plane !== ev.clr.plane) fail("clear plane");
          if (ev.clr.plane != PLANE_STENCIL && clr_cmd_o.depth_value !== ev.clr.depth_value)
            fail("clear depth value");
          if (ev.clr.plane != PLANE_DEPTH && clr_cmd_o.stencil_value !== ev.clr.stencil_value)
            fail("clear stencil value");
        end
        if (ev.clr.op == CLR_OP_DECOMPRESS && clr_cmd_o.layer !== ev.clr.layer)
          fail("decompress layer");
        clr_busy  = 1'b1;
        clr_timer = $urandom_range(1, clr_delay_max);
        clr_count++;
        checks++;
      end
      clr_cmd_ready_i <= ($urandom_range(0, 2) != 0);

      // Tile port
      if (tile_valid_i && !tile_ready_o && !draw_ctx.exists(rast_q[0].draw)) tile_wait_cycles++;
      if (quiesce_i && tile_ready_o) fail("tile port ready while quiesced");
      if (tile_valid_i && tile_ready_o) begin
        rast_t r;
        r = rast_q.pop_front();
        if (!draw_ctx.exists(r.draw)) fail("tile taken before its DRAW_BEGIN");
        if (closed[draw_ctx[r.draw]]) fail("tile taken after end of draw");
        if (r.tile.end_of_draw) closed[draw_ctx[r.draw]] = 1'b1;
        port_q.push_back(r);
        tile_valid_i <= 1'b0;
      end
      if (rast_q.size() > 0 && ($urandom_range(0, 3) != 0 || tile_valid_i)) begin
        tile_valid_i <= 1'b1;
        tile_i <= rast_q[0].tile;
      end

      // Tile output
      if (tile_valid_o && tile_ready_i) begin
        rast_t r;
        tile_index_t index;
        flight_t f;
        if (port_q.size() == 0) fail("tile out of nowhere");
        r = port_q.pop_front();
        index = tile_index_t'(int'(r.tile.layer) * int'(r.tiles_x) * int'(r.tiles_y)
            + int'(r.tile.tile_y) * int'(r.tiles_x) + int'(r.tile.tile_x));
        if (tile_o.tile !== r.tile) fail("tile payload");
        if (tile_o.ctx !== ctx_t'(draw_ctx[r.draw])) fail("tile context");
        if (!r.tile.end_of_draw && tile_o.tile_index !== index)
          fail($sformatf("tile index %0d, expected %0d", tile_o.tile_index, index));
        f = '{r: r, ctx: tile_o.ctx, ready_at: cycle + $urandom_range(1, 12)};
        commit_q.push_back(f);
        tiles_out++;
        checks++;
      end
      tile_ready_i <= ($urandom_range(0, 3) != 0);

      // Commit, in order
      tile_commit_valid_i <= 1'b0;
      eod_valid_i <= 1'b0;
      pair_index = -1;
      if (commit_q.size() > 0 && commit_q[0].ready_at <= cycle && !eod_waits()) begin
        flight_t f;
        f = commit_q.pop_front();
        if (f.r.tile.end_of_draw) begin
          eod_valid_i <= 1'b1;
          eod_ctx_i   <= f.ctx;
          draw_eod[f.r.draw] = 1'b1;
          // An end of draw with nothing outstanding takes the held last
          // release of an ended draw along in the same clock.
          if (pair_mode && outstanding[f.ctx] == 0) begin
            foreach (rel_pool[k]) begin
              ctx_t held;
              logic ended;
              held  = rel_pool[k].ctx;
              ended = hold_draw.exists(live_draw[held]) && draw_eod[live_draw[held]];
              if (pair_index < 0 && held != f.ctx && ended && outstanding[held] == 1)
                pair_index = k;
            end
          end
        end else if (pair_mode || $urandom_range(0, 3) != 0) begin
          tile_commit_valid_i <= 1'b1;
          tile_commit_ctx_i   <= f.ctx;
          outstanding[f.ctx]++;
          rel_pool.push_back('{ctx: f.ctx, ready_at: cycle + $urandom_range(2, release_delay_max)
                             });
        end
      end

      // Release, any order
      release_valid_i <= 1'b0;
      if (rel_pool.size() > 0) begin
        int   k;
        logic held;
        k = (pair_index >= 0) ? pair_index : $urandom_range(0, rel_pool.size() - 1);
        held = pair_mode && hold_draw.exists(live_draw[rel_pool[k].ctx]) &&
            (rel_pool[k].ready_at + PairHoldLimit > cycle);
        if (pair_index >= 0) pair_releases++;
        if (pair_index >= 0 || (rel_pool[k].ready_at <= cycle && !held)) begin
          longint unsigned passed;
          // Rare huge counts stand in for long draws and reach the upper half.
          passed = ($urandom_range(0, 49) == 0) ? {$urandom, 6'h0} : $urandom_range(0, 256);
          release_valid_i <= 1'b1;
          release_i <= '{slot: 8'($urandom), ctx: rel_pool[k].ctx};
          outstanding[rel_pool[k].ctx]--;
          ctx_count_i[rel_pool[k].ctx] <= ctx_count_i[rel_pool[k].ctx] + CtxCountWidth'(passed);
          rel_pool.delete(k);
        end
      end

      // Query writes
      qry_wr_rsp_valid_i <= 1'b0;
      if (qry_rd_req_valid_o) fail("query stream read");
      if (qry_wr_req_valid_o && qry_wr_req_ready_i) begin
        if (qreq_seen) fail("second query request before data");
        qreq_seen = 1'b1;
        qreq = qry_wr_req_o;
      end
      if (qry_wr_valid_o && qry_wr_ready_i) begin
        if (qdata_seen) fail("second query beat");
        qdata_seen = 1'b1;
        qdata = qry_wr_o;
      end
      if (qreq_seen && qdata_seen) begin
        int k;
        longint unsigned sum;
        int lane;
        k = -1;
        for (int i = 0; i < qexp_q.size(); i++) begin
          if ({qexp_q[i].addr[39:5], 5'h0} == qreq.addr) k = i;
        end
        if (k < 0) fail($sformatf("query write to %h not expected", qreq.addr));
        sum = 0;
        foreach (qexp_q[k].draws[d]) begin
          if (!draw_total.exists(qexp_q[k].draws[d]))
            fail("query written before its draws retired");
          sum += draw_total[qexp_q[k].draws[d]];
        end
        lane = int'(qexp_q[k].addr[4:3]);
        if (qreq.len !== 8'h0) fail("query burst length");
        if (!qdata.last) fail("query beat without last");
        if (qdata.strb !== (32'hFF << (8 * lane))) fail($sformatf("query strobe %h", qdata.strb));
        if (qdata.data[64*lane+:64] !== sum)
          fail($sformatf("query count %0d, expected %0d", qdata.data[64*lane+:64], sum));
        qexp_q.delete(k);
        qreq_seen  = 1'b0;
        qdata_seen = 1'b0;
        qrsp_timer = $urandom_range(1, 20);
        queries_written++;
        checks++;
      end
      if (qrsp_timer > 0) begin
        qrsp_timer--;
        if (qrsp_timer == 0) begin
          qry_wr_rsp_valid_i <= 1'b1;
          qry_wr_rsp_i <= '{err: 1'($urandom_range(0, 9) == 0)};
          m_irq[IrqQuery] = 1'b1;
        end
      end
      qry_wr_req_ready_i <= ($urandom_range(0, 2) != 0);
      qry_wr_ready_i <= ($urandom_range(0, 2) != 0);

      // PERF_CLEAR keeps only the events of its access phase
      if (apb_ended(RegPerfClear)) begin
        for (int i = 0; i < NumPerf; i++) m_perf[i] = last_step[i];
      end
      for (int i = 0; i < NumPerf; i++) last_step[i] = 0;

      // AXI errors and performance events
      axi_err_valid_i <= 1'b0;
      perf_evt_i <= '0;
      axi_rd_beat_i <= '0;
      axi_wr_beat_i <= '0;
      if (perf_on) begin
        perf_evt_t e;
        logic [NumStreams-1:0] rd, wr;
        e = perf_evt_t'($urandom);
        e.samples_tested = 6'($urandom_range(0, 32));
        e.samples_passed = 6'($urandom_range(0, int'(e.samples_tested)));
        rd = 4'($urandom) & 4'b0111;
        wr = 4'($urandom);
        perf_evt_i <= e;
        axi_rd_beat_i <= rd;
        axi_wr_beat_i <= wr;
        m_perf[PERF_TILES_IN] += e.tile_in;
        m_perf[PERF_TILES_REJECT] += e.tile_reject;
        m_perf[PERF_TILES_ACCEPT] += e.tile_accept;
        m_perf[PERF_TILES_FINE] += e.tile_fine;
        m_perf[PERF_PACKETS] += e.packet;
        m_perf[PERF_SAMPLES_TEST] += e.samples_tested;
        m_perf[PERF_SAMPLES_PASS] += e.samples_passed;
        m_perf[PERF_QUADS_LATE] += e.quad_late;
        m_perf[PERF_STALL_CYCLES] += e.stall;
        m_perf[PERF_RD_BYTES_TILE] += 32 * rd[0];
        m_perf[PERF_WR_BYTES_TILE] += 32 * wr[0];
        m_perf[PERF_RD_BYTES_META] += 32 * rd[1];
        m_perf[PERF_WR_BYTES_META] += 32 * wr[1];
        m_perf[PERF_RD_BYTES_CLR] += 32 * rd[2];
        m_perf[PERF_WR_BYTES_CLR] += 32 * wr[2];
        m_perf[PERF_WR_BYTES_QRY] += 32 * wr[3];
        last_step[PERF_TILES_IN] = e.tile_in;
        last_step[PERF_TILES_REJECT] = e.tile_reject;
        last_step[PERF_TILES_ACCEPT] = e.tile_accept;
        last_step[PERF_TILES_FINE] = e.tile_fine;
        last_step[PERF_PACKETS] = e.packet;
        last_step[PERF_SAMPLES_TEST] = e.samples_tested;
        last_step[PERF_SAMPLES_PASS] = e.samples_passed;
        last_step[PERF_QUADS_LATE] = e.quad_late;
        last_step[PERF_STALL_CYCLES] = e.stall;
        last_step[PERF_RD_BYTES_TILE] = 32 * rd[0];
        last_step[PERF_WR_BYTES_TILE] = 32 * wr[0];
        last_step[PERF_RD_BYTES_META] = 32 * rd[1];
        last_step[PERF_WR_BYTES_META] = 32 * wr[1];
        last_step[PERF_RD_BYTES_CLR] = 32 * rd[2];
        last_step[PERF_WR_BYTES_CLR] = 32 * wr[2];
        last_step[PERF_WR_BYTES_QRY] = 32 * wr[3];
        if ($urandom_range(0, 199) == 0) begin
          axi_err_t a;
          a = rand_axi_err();
          axi_err_valid_i <= 1'b1;
          axi_err_i <= a;
          m_axi_count++;
          m_irq[IrqAxiErr] = 1'b1;
          if (!m_axi_valid) begin
            m_axi_valid = 1'b1;
            m_axi_first = a;
          end
        end
      end

      // Requests that meet a register write
      if (err_at_irq_clear && apb_setup(RegIrqStatus)) begin
        meet_err = rand_axi_err();
        axi_err_valid_i <= 1'b1;
        axi_err_i <= meet_err;
        err_at_irq_clear = 1'b0;
      end
      if (pop_at_push) begin
        if (!(dut.pop_valid && dut.pop_ready)) fail("no word left the FIFO in the push clock");
        pop_at_push = 1'b0;
        meets_reached++;
      end
      if (open_at_push && apb_setup(RegCmdPush)) begin
        quiesce_i <= 1'b0;
        open_at_push = 1'b0;
        pop_at_push  = 1'b1;
      end
    end
  end

  // SYNC POINT CHECKS
  function automatic logic model_drained();
    return exp_q.size() == 0 && rast_q.size() == 0 && port_q.size() == 0 && commit_q.size() == 0
        && rel_pool.size() == 0 && qexp_q.size() == 0 && !clr_busy && qrsp_timer == 0
        && live == 0 && !tile_valid_i;
  endfunction

  task automatic sync_and_check();
    logic [31:0] data;
    int waited;
    waited = 0;
    while (!model_drained()) begin
      @(posedge clk_i);
      waited++;
      if (waited > SyncTimeout) begin
        fail($sformatf(
             "no progress: %0d events, %0d tiles, %0d queries, live %b",
             exp_q.size(),
             rast_q.size(),
             qexp_q.size(),
             live
             ));
      end
    end
    do begin
      read_reg(RegStatus, data);
      waited++;
      if (waited > SyncTimeout) fail($sformatf("block stays busy, STATUS %h", data));
    end while (data[0]);
    perf_on = 1'b0;
    repeat (4) @(posedge clk_i);
    if (!model_drained()) fail("events after the block went idle");

    read_reg(RegStatus, data);
    if (data !== {16'h0, 8'h00, 3'b000, m_surface.valid, quiesce_i, 3'b010})
      fail($sformatf("STATUS %h at sync", data));
    if (idle_o !== 1'b1 || cmd_pending_o !== 1'b0 || draw_open_o !== 1'b0) fail("not idle at sync");
    check_read(RegCmdSpace, CmdFifoDepth, "CMD_SPACE");
    check_read(RegFence, m_fence, "FENCE");
    check_read(RegCmdErrCount, m_err_count, "CMD_ERR_COUNT");
    check_read(RegCmdErrInfo, {m_err_valid, 19'h0, m_err_code, m_err_opcode}, "CMD_ERR_INFO");
    check_read(RegAxiErrCount, m_axi_count, "AXI_ERR_COUNT");
    check_read(RegAxiErrInfo, {
               m_axi_valid, 24'h0, m_axi_first.resp, m_axi_first.is_write, m_axi_first.stream},
               "AXI_ERR_INFO");
    check_read(RegAxiErrAddrLo, m_axi_first.addr[31:0], "AXI_ERR_ADDR_LO");
    check_read(RegAxiErrAddrHi, {24'h0, m_axi_first.addr[39:32]}, "AXI_ERR_ADDR_HI");
    check_read(RegQueryDone, {24'h0, m_qdone}, "QUERY_DONE");
    check_read(RegIrqStatus, {28'h0, m_irq}, "IRQ_STATUS");

    // Performance counters
    for (int i = 0; i < NumPerf; i++) begin
      if (i == PERF_BUSY_CYCLES) continue;
      check_read(RegPerfBase + 12'(4 * i), m_perf[i][31:0], $sformatf("PERF[%0d]", i));
    end
    begin
      logic [31:0] busy_a, busy_b;
      read_reg(RegPerfBase + 12'(4 * PERF_BUSY_CYCLES), busy_a);
      read_reg(RegPerfBase + 12'(4 * PERF_BUSY_CYCLES), busy_b);
      if (busy_a != busy_b) fail("busy counter moves while idle");
      if (busy_a > cycle) fail("busy counter above elapsed cycles");
      if (busy_a == 0 && clr_count > 0) fail("busy counter never moved");
    end

    // Busy seen from another unit only
    begin
      localparam int unsigned HoldCycles = 40;
      logic [31:0] data, busy_a, busy_b;
      read_reg(RegPerfBase + 12'(4 * PERF_BUSY_CYCLES), busy_a);
      others_hold = HoldCycles;
      repeat (4) @(posedge clk_i);
      read_reg(RegStatus, data);
      if (!data[0]) fail("STATUS not busy while another unit holds work");
      if (idle_o !== 1'b1) fail("front end left idle during the busy window");
      wait (others_hold == 0);
      repeat (4) @(posedge clk_i);
      read_reg(RegStatus, data);
      if (data[0]) fail("STATUS busy after every unit went idle");
      read_reg(RegPerfBase + 12'(4 * PERF_BUSY_CYCLES), busy_b);
      if (busy_b - busy_a != HoldCycles)
        fail($sformatf("busy counter moved %0d cycles, expected %0d", busy_b - busy_a, HoldCycles));
    end
    if ($urandom_range(0, 2) == 0) begin
      check_write(RegPerfClear, $urandom, 1'b0, "PERF_CLEAR");
      for (int i = 0; i < NumPerf; i++) begin
        if (i == PERF_BUSY_CYCLES) continue;
        check_read(RegPerfBase + 12'(4 * i), 32'h0, "PERF after clear");
      end
    end

    // Interrupt line
    begin
      logic [NumIrq-1:0] enable;
      enable = 4'($urandom);
      check_write(RegIrqEnable, {28'($urandom), enable}, 1'b0, "IRQ_ENABLE");
      check_read(RegIrqEnable, {28'h0, enable}, "IRQ_ENABLE");
      if (irq_o !== |(enable & m_irq)) fail("irq_o level");
      check_write(RegIrqStatus, 32'hF, 1'b0, "IRQ_STATUS");
      m_irq = '0;
      m_err_valid = 1'b0;
      m_err_opcode = '0;
      m_err_code = CERR_NONE;
      m_axi_valid = 1'b0;
      m_axi_first = '0;
      check_read(RegIrqStatus, 32'h0, "IRQ_STATUS after clear");
      check_read(RegCmdErrInfo, 32'h0, "CMD_ERR_INFO after clear");
      check_read(RegAxiErrInfo, 32'h0, "AXI_ERR_INFO after clear");
      check_read(RegAxiErrAddrLo, 32'h0, "AXI_ERR_ADDR_LO after clear");
      @(posedge clk_i);
      if (irq_o !== 1'b0) fail("irq_o after clear");
    end
    perf_on = 1'b1;
  endtask

  // TRAFFIC
  task automatic run_batch(int commands);
    logic [31:0] words[$];
    for (int n = 0; n < commands; n++) begin
      gen_command(words);
      push_words(words);
      cmds_sent++;
      if ($urandom_range(0, 3) == 0) random_side_access();
    end
  endtask

  task automatic push_now(logic [31:0] words[$]);
    foreach (words[i]) check_write(RegCmdPush, words[i], 1'b0, "CMD_PUSH");
  endtask

  // A FLUSH with a long clear holds the DRAW_BEGIN behind it while the tiles
  // of that draw are already at the port.
  task automatic directed_tile_wait();
    logic [31:0] words[$];
    int unsigned wait_start;
    clr_cmd_t clr;
    wait_start = tile_wait_cycles;
    clr_delay_max = 300;
    clr = '0;
    clr.op = CLR_OP_FLUSH;
    expect_clr(clr);
    m_fence = 32'hF00D_0001;
    m_irq[IrqFence] = 1'b1;
    add_draw(8'd200);
    push_now('{{OP_FLUSH, 24'h0}, 32'hF00D_0001, {OP_DRAW_BEGIN, 24'd200}});
    sync_and_check();
    clr_delay_max = 30;
    if (tile_wait_cycles - wait_start < 20) fail("tile did not wait for its DRAW_BEGIN");
  endtask

  function automatic void model_query_begin(logic [2:0] slot, ref logic [31:0] words[$]);
    m_qactive[slot] = 1'b1;
    m_qdone[slot]   = 1'b0;
    m_qdraws[slot].delete();
    words.push_back({OP_QUERY_BEGIN, 21'h0, slot});
  endfunction

  function automatic void model_query_end(logic [2:0] slot, ref logic [31:0] words[$]);
    qexp_t q;
    q.addr  = {8'h5A, 21'($urandom), 8'(draw_seq), 3'b000};
    q.draws = m_qdraws[slot];
    qexp_q.push_back(q);
    m_qactive[slot] = 1'b0;
    m_qdone[slot]   = 1'b1;
    words.push_back({OP_QUERY_END, q.addr[39:32], 13'h0, slot});
    words.push_back(q.addr[31:0]);
  endfunction

  // More draws than contexts with slow releases, so DRAW_BEGIN waits, and a
  // QUERY_BEGIN right behind the QUERY_END of its slot waits for the result.
  task automatic directed_all_contexts();
    logic [31:0] words[$];
    int slot;
    slot = -1;
    for (int s = NumQuerySlots - 1; s >= 0; s--) if (!m_qactive[s]) slot = s;
    if (slot < 0) fail("no free query slot");
    release_delay_max = 300;
    model_query_begin(3'(slot), words);
    for (int d = 0; d < NumCtx + 3; d++) begin
      add_draw(draw_id_t'(100 + d));
      words.push_back({OP_DRAW_BEGIN, 16'h0, 8'(100 + d)});
    end
    model_query_end(3'(slot), words);
    model_query_begin(3'(slot), words);
    model_query_end(3'(slot), words);
    push_words(words);
    sync_and_check();
    release_delay_max = 40;
  endtask

  // A 64 x 64 D24 surface with one layer
  function automatic void model_surface(ref logic [31:0] words[$]);
    surface_t s;
    clr_cmd_t clr;
    s = '0;
    s.valid = 1'b1;
    s.depth_base = 40'h01_2345_6000;
    s.stencil_base = 40'h01_4000_0000;
    s.meta_base = 40'h01_6000_0000;
    s.width = 13'd64;
    s.height = 13'd64;
    s.tiles_x = 10'd8;
    s.tiles_y = 10'd8;
    s.layers = 9'd1;
    s.fmt = FMT_D24;
    s.msaa = msaa_e'(2'd0);
    s.depth_clear = 32'h0080_0000;
    s.stencil_clear = 8'h5A;
    words.push_back({OP_SET_DEPTH_SURFACE, 24'h0});
    words.push_back({4'h0, s.depth_base[39:12]});
    words.push_back({4'h0, s.stencil_base[39:12]});
    words.push_back({4'h0, s.meta_base[39:12]});
    words.push_back({3'h0, s.height, 3'h0, s.width});
    words.push_back(32'hAB80_0000);
    words.push_back({24'h0, s.stencil_clear});
    if (m_surface.valid) begin
      clr = '0;
      clr.op = CLR_OP_SURFACE;
      expect_clr(clr);
    end
    expect_surface(s, 1'b0);
  endfunction

  // Pairs of draws whose contexts become free to retire in the same clock.
  // The single tile of the first draw of a pair is released only with the end
  // of draw of the second, whose own tiles are released before it. Each draw
  // has a query slot of its own, so each retired count is checked alone.
  task automatic directed_paired_retire();
    logic [31:0] words[$];
    clr_cmd_t clr;
    int unsigned pairs_before, ready_before;
    pairs_before = pair_releases;
    ready_before = two_ready;
    for (int s = 0; s < NumQuerySlots; s++) if (m_qactive[s]) model_query_end(3'(s), words);
    model_surface(words);
    for (int p = 0; p < NumPairs; p++) begin
      draw_id_t first_id, second_id;
      first_id  = draw_id_t'(210 + 2 * p);
      second_id = draw_id_t'(211 + 2 * p);
      model_query_begin(3'(2 * p), words);
      hold_draw[draw_seq] = 1'b1;
      add_draw(first_id, 1'b0, 1'b0, 1);
      words.push_back({OP_DRAW_BEGIN, 16'h0, first_id});
      model_query_end(3'(2 * p), words);
      model_query_begin(3'(2 * p + 1), words);
      add_draw(second_id, 1'b0, 1'b0, 2);
      words.push_back({OP_DRAW_BEGIN, 16'h0, second_id});
      model_query_end(3'(2 * p + 1), words);
    end
    clr = '0;
    clr.op = CLR_OP_FLUSH;
    expect_clr(clr);
    m_fence = 32'hFACE_0002;
    m_irq[IrqFence] = 1'b1;
    words.push_back({OP_FLUSH, 24'h0});
    words.push_back(32'hFACE_0002);
    pair_mode = 1'b1;
    release_delay_max = 3;
    push_words(words);
    sync_and_check();
    pair_mode = 1'b0;
    release_delay_max = 40;
    $display("paired retire: %0d paired releases, %0d clocks with two contexts ready",
             pair_releases - pairs_before, two_ready - ready_before);
    if (two_ready == ready_before) fail("no two contexts became ready in the same clock");
  endtask

  // With the decoder held by quiesce the FIFO count is exact.
  task automatic directed_overflow();
    logic [31:0] data;
    logic [31:0] dropped;
    quiesce_i <= 1'b1;
    add_draw(8'd201);
    @(posedge clk_i);
    for (int i = 0; i < CmdFifoDepth; i++) begin
      logic [31:0] word;
      word = (i == 0) ? {OP_DRAW_BEGIN, 24'd201} : {OP_NOP, 24'h0};
      check_write(RegCmdPush, word, 1'b0, "CMD_PUSH before full");
      if (i % 16 == 5) check_read(RegCmdSpace, CmdFifoDepth - i - 1, "CMD_SPACE while filling");
    end
    read_reg(RegStatus, data);
    if (data[3:1] !== 3'b110) fail($sformatf("STATUS %h with a full FIFO", data));
    dropped = {8'($urandom_range(0, 255)), 24'($urandom)};
    check_write(RegCmdPush, dropped, 1'b1, "CMD_PUSH into a full FIFO");
    expect_error(8'h00, CERR_OVERFLOW);
    err_cmds--;
    repeat (20) @(posedge clk_i);
    check_read(RegCmdSpace, 0, "CMD_SPACE while quiesced");
    if (tile_valid_i !== 1'b0 && tile_ready_o) fail("tile taken while quiesced");
    quiesce_i <= 1'b0;
    sync_and_check();
  endtask

  // Quiesce raised at every clock of a long command's load. The words left in
  // the FIFO must stay there until quiesce falls, and the command must then
  // complete as the model expects.
  task automatic directed_quiesce_load();
    logic [31:0] words[$];
    logic [31:0] space;
    logic [31:0] space_later;
    int inside_load;
    inside_load = 0;
    for (int delay = 0; delay < 10; delay++) begin
      forever begin
        gen_command(words);
        cmds_sent++;
        if (words.size() >= 7) break;
        push_words(words);
        sync_and_check();
      end
      push_now(words);
      repeat (delay) @(posedge clk_i);
      quiesce_i <= 1'b1;
      repeat (8) @(posedge clk_i);
      read_reg(RegCmdSpace, space);
      repeat (8) @(posedge clk_i);
      read_reg(RegCmdSpace, space_later);
      if (space_later != space)
        fail($sformatf("CMD_SPACE %0d then %0d while quiesced", space, space_later));
      if (space > CmdFifoDepth - words.size() && space < CmdFifoDepth) inside_load++;
      quiesce_i <= 1'b0;
      sync_and_check();
    end
    $display("quiesce inside a command load: %0d of 10", inside_load);
    if (inside_load == 0) fail("quiesce never fell inside a command load");
  endtask

  // A push into the full FIFO in the clock in which the decoder takes a word.
  // The refused word is a DRAW_BEGIN, so taking it would show as a context.
  task automatic directed_push_meets_pop();
    add_draw(8'd202);
    quiesce_i <= 1'b1;
    @(posedge clk_i);
    for (int i = 0; i < CmdFifoDepth; i++) begin
      check_write(RegCmdPush, (i == 0) ? {OP_DRAW_BEGIN, 24'd202} : {OP_NOP, 24'h0}, 1'b0,
                  "CMD_PUSH before full");
    end
    check_read(RegCmdSpace, 0, "CMD_SPACE with a full FIFO");
    open_at_push = 1'b1;
    check_write(RegCmdPush, {OP_DRAW_BEGIN, 24'd203}, 1'b1,
                "CMD_PUSH as a word leaves a full FIFO");
    expect_error(8'h00, CERR_OVERFLOW);
    err_cmds--;
    @(posedge clk_i);
    if (open_at_push || pop_at_push) fail("push did not meet the pop");
    sync_and_check();
  endtask

  // Write-one-to-clear of IRQ_STATUS in the clock in which an AXI error, and
  // then a FLUSH fence, sets the bit again.
  task automatic directed_irq_clear_meets_set();
    clr_cmd_t clr;
    int waited;
    perf_on = 1'b0;
    repeat (2) @(posedge clk_i);
    err_at_irq_clear = 1'b1;
    check_write(RegIrqStatus, 32'hF, 1'b0, "IRQ_STATUS with an AXI error");
    if (err_at_irq_clear) fail("AXI error did not meet the clear");
    m_irq = '0;
    m_err_valid = 1'b0;
    m_err_opcode = '0;
    m_err_code = CERR_NONE;
    m_irq[IrqAxiErr] = 1'b1;
    m_axi_valid = 1'b1;
    m_axi_first = meet_err;
    m_axi_count++;
    meets_reached++;
    check_read(RegIrqStatus, {28'h0, m_irq}, "IRQ_STATUS after clear with an AXI error");
    check_read(RegAxiErrInfo, {
               m_axi_valid, 24'h0, m_axi_first.resp, m_axi_first.is_write, m_axi_first.stream},
               "AXI_ERR_INFO after clear with an AXI error");
    check_read(RegAxiErrAddrLo, m_axi_first.addr[31:0], "AXI_ERR_ADDR_LO after the meeting");
    check_read(RegAxiErrCount, m_axi_count, "AXI_ERR_COUNT after the meeting");

    clr = '0;
    clr.op = CLR_OP_FLUSH;
    expect_clr(clr);
    m_fence = 32'hF00D_0003;
    done_at_irq_clear = 1'b1;
    push_now('{{OP_FLUSH, 24'h0}, 32'hF00D_0003});
    waited = 0;
    while (!clr_busy) begin
      @(posedge clk_i);
      waited++;
      if (waited > SyncTimeout) fail("FLUSH never reached the clear engine");
    end
    check_write(RegIrqStatus, 32'hF, 1'b0, "IRQ_STATUS with a fence");
    if (done_at_irq_clear) fail("fence did not meet the clear");
    m_irq = '0;
    m_axi_valid = 1'b0;
    m_axi_first = '0;
    m_irq[IrqFence] = 1'b1;
    meets_reached++;
    check_read(RegIrqStatus, {28'h0, m_irq}, "IRQ_STATUS after clear with a fence");
    check_read(RegFence, m_fence, "FENCE after the meeting");
    sync_and_check();
  endtask

  // PERF_CLEAR with random events on every counter in every clock
  task automatic directed_perf_clear_meets_add();
    for (int n = 0; n < 8; n++) begin
      perf_on = 1'b1;
      repeat ($urandom_range(3, 12)) @(posedge clk_i);
      check_write(RegPerfClear, $urandom, 1'b0, "PERF_CLEAR while counting");
      repeat ($urandom_range(0, 3)) @(posedge clk_i);
      perf_on = 1'b0;
      repeat (4) @(posedge clk_i);
      for (int i = 0; i < NumPerf; i++) begin
        if (i == PERF_BUSY_CYCLES) continue;
        check_read(RegPerfBase + 12'(4 * i), m_perf[i][31:0], "PERF after a clear while counting");
      end
    end
    meets_reached++;
  endtask

  // Reset with traffic in flight, then an access in the first clock after it.
  task automatic reset_in_traffic();
    logic [31:0] data;
    fork
      run_batch(40);
    join_none
    repeat ($urandom_range(200, 1500)) @(posedge clk_i);
    disable fork;
    @(negedge clk_i);
    rst_ni = 1'b0;
    apb_psel_i <= 1'b0;
    apb_penable_i <= 1'b0;
    quiesce_i <= 1'b0;
    repeat (3) @(posedge clk_i);
    model_reset();
    resets_done++;
    @(posedge clk_i);
    rst_ni <= 1'b1;
    apb_psel_i <= 1'b1;
    apb_penable_i <= 1'b0;
    apb_pwrite_i <= 1'b0;
    apb_paddr_i <= RegId;
    @(posedge clk_i);
    apb_penable_i <= 1'b1;
    @(negedge clk_i);
    if (apb_prdata_o !== IdValue || apb_pslverr_o !== 1'b0)
      fail("ID read in the first clock after reset");
    @(posedge clk_i);
    apb_psel_i <= 1'b0;
    apb_penable_i <= 1'b0;
    check_read(RegCmdSpace, CmdFifoDepth, "CMD_SPACE after reset");
    check_read(RegStatus, 32'h2, "STATUS after reset");
    check_read(RegIrqStatus, 32'h0, "IRQ_STATUS after reset");
    check_read(RegCmdErrCount, 32'h0, "CMD_ERR_COUNT after reset");
  endtask

  // MAIN
  initial begin
    void'($urandom(Seed));
    cycle = 0;
    checks = 0;
    cmds_sent = 0;
    err_cmds = 0;
    tiles_out = 0;
    queries_written = 0;
    clr_count = 0;
    resets_done = 0;
    tile_wait_cycles = 0;
    clr_delay_max = 30;
    release_delay_max = 40;
    max_live = 0;
    wait_free_ctx = 0;
    wait_query_slot = 0;
    wait_same_draw = 0;
    draw_flags_seen = 4'b0000;
    pair_mode = 1'b0;
    pair_releases = 0;
    two_ready = 0;
    perf_on = 1'b0;
    err_at_irq_clear = 1'b0;
    done_at_irq_clear = 1'b0;
    open_at_push = 1'b0;
    pop_at_push = 1'b0;
    meets_reached = 0;
    for (int i = 0; i < NumPerf; i++) last_step[i] = 0;
    m_pwr = 16'($urandom);
    pwr_status_i = m_pwr;
    quiesce_i = 1'b0;
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i = 1'b0;
    apb_paddr_i = '0;
    apb_pwdata_i = '0;
    apb_pstrb_i = '0;
    apb_pprot_i = '0;
    tile_i = '0;
    tile_commit_ctx_i = '0;
    eod_ctx_i = '0;
    release_i = '0;
    qry_rd_req_ready_i = 1'b1;
    qry_rd_valid_i = 1'b0;
    qry_rd_i = '0;
    qry_wr_rsp_i = '0;
    axi_err_i = '0;
    model_reset();
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    // One command at a time, so the error info of each is checked
    single_codes = '0;
    single_ops   = '0;
    for (int n = 0; n < 160; n++) begin
      run_batch(1);
      if (last_code == CERR_NONE) single_ops[last_op[3:0]] = 1'b1;
      else single_codes[last_code] = 1'b1;
      sync_and_check();
      if (n == 20) perf_on = 1'b1;
    end
    // Every command is supported, so CERR_UNSUPPORTED never occurs
    if (single_codes[5:1] != 5'b01111 || single_ops[9:0] != 10'h3FF)
      fail($sformatf("single commands cover codes %b, opcodes %b", single_codes, single_ops));

    for (int b = 0; b < NumBatches; b++) begin
      release_delay_max = (b % 3 == 2) ? 400 : 40;
      run_batch($urandom_range(20, 80));
      sync_and_check();
      if (b == 3) directed_tile_wait();
      if (b == 6) directed_overflow();
      if (b == 7) directed_quiesce_load();
      if (b == 8) directed_all_contexts();
      if (b == 12) directed_paired_retire();
      if (b == 10 || b == 17) begin
        reset_in_traffic();
        perf_on = 1'b1;
        run_batch(20);
        sync_and_check();
      end
    end

    // Requests that meet. They run last, so the random batches keep their stimulus.
    directed_push_meets_pop();
    directed_irq_clear_meets_set();
    directed_perf_clear_meets_add();

    $display(
        "max contexts in use %0d, wait cycles: free context %0d, same draw id %0d, query slot %0d, tile %0d",
        max_live, wait_free_ctx, wait_same_draw, wait_query_slot, tile_wait_cycles);
    if (err_cmds == 0 || queries_written == 0 || clr_count == 0 || resets_done == 0
        || max_live != NumCtx || wait_free_ctx == 0 || wait_query_slot == 0 || wait_same_draw == 0
        || draw_flags_seen != 4'b1111 || meets_reached != 4)
      fail("scenario not reached");
    $display(
        "commands %0d, command errors %0d, tiles %0d, clears %0d, query writes %0d, resets %0d, checks %0d, cycles %0d",
        cmds_sent, err_cmds, tiles_out, clr_count, queries_written, resets_done, checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
