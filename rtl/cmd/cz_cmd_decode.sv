// Command decoder and execution sequencer.
module cz_cmd_decode
  import cz_pkg::*;
#(
    localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic quiesce_i,

    // Command FIFO pop side
    input  logic                      pop_valid_i,
    output logic                      pop_ready_o,
    input  logic [  ApbDataWidth-1:0] pop_data_i,
    input  logic [FifoCountWidth-1:0] fifo_count_i,

    // Surface
    output surface_t surface_o,

    // Contexts
    input  draw_ctx_t [NumCtx-1:0] ctx_i,
    input  logic      [NumCtx-1:0] open_i,
    input  logic                   free_valid_i,
    input  ctx_t                   free_index_i,
    input  logic                   ctx_busy_i,
    output logic                   alloc_valid_o,
    output ctx_t                   alloc_index_o,
    output draw_ctx_t              alloc_ctx_o,

    // Query slots
    input  logic  [ NumQuerySlots-1:0] query_active_i,
    input  logic  [ NumQuerySlots-1:0] query_pending_i,
    output logic                       query_begin_valid_o,
    output logic  [QuerySlotWidth-1:0] query_begin_slot_o,
    output logic                       query_end_valid_o,
    output logic  [QuerySlotWidth-1:0] query_end_slot_o,
    output addr_t                      query_end_addr_o,

    // Clear and resolve engine
    output logic     clr_cmd_valid_o,
    input  logic     clr_cmd_ready_i,
    output clr_cmd_t clr_cmd_o,
    input  logic     clr_done_i,

    // Events
    output logic                        err_valid_o,
    output logic     [             7:0] err_opcode_o,
    output cmd_err_e                    err_code_o,
    output logic                        fence_valid_o,
    output logic     [ApbDataWidth-1:0] fence_value_o,

    output logic busy_o
);
  `include "cz_assert.svh"

  localparam int unsigned MaxWords = LenSetDepthState;
  localparam int unsigned WordIndexWidth = $clog2(MaxWords + 1);
  localparam int unsigned OpcodeLsb = 24;
  localparam int unsigned BaseShift = 12;
  localparam int unsigned DrawLateZBit = 8;
  localparam int unsigned DrawExportBit = 9;
  localparam logic [DimWidth-1:0] MaxDim = DimWidth'(MaxSurfaceDim);
  localparam logic [7:0] LastOpcode = OP_FLUSH;
  localparam depth_t D24Max = 32'h00FF_FFFF;
  localparam depth_t D32fMax = 32'h7F80_0000;  // +inf

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_LOAD,
    DEC_CHECK,
    DEC_EXEC,
    DEC_DRAIN,
    DEC_CLR_SEND,
    DEC_CLR_WAIT,
    DEC_WAIT
  } dec_state_e;

  // Each arm assigns the result rather than returning, because Verilator
  // counts no coverage for a case item that ends in a return.
  function automatic logic [WordIndexWidth-1:0] cmd_length(logic [7:0] opcode);
    logic [WordIndexWidth-1:0] length;
    unique case (opcode)
      OP_NOP: length = WordIndexWidth'(LenNop);
      OP_SET_DEPTH_SURFACE: length = WordIndexWidth'(LenSetDepthSurface);
      OP_CLEAR_DEPTH: length = WordIndexWidth'(LenClearDepth);
      OP_SET_DEPTH_STATE: length = WordIndexWidth'(LenSetDepthState);
      OP_DRAW_BEGIN: length = WordIndexWidth'(LenDrawBegin);
      OP_DECOMPRESS: length = WordIndexWidth'(LenDecompress);
      OP_RESUMMARIZE: length = WordIndexWidth'(LenResummarize);
      OP_QUERY_BEGIN: length = WordIndexWidth'(LenQueryBegin);
      OP_QUERY_END: length = WordIndexWidth'(LenQueryEnd);
      OP_FLUSH: length = WordIndexWidth'(LenFlush);
      default: length = WordIndexWidth'(1);
    endcase
    return length;
  endfunction

  function automatic stencil_face_t face_of(logic [11:0] ops, stencil_t ref_value,
                                            logic [15:0] masks);
    stencil_face_t face;
    face.func = cmp_e'(ops[2:0]);
    face.fail_op = stencil_op_e'(ops[5:3]);
    face.zfail_op = stencil_op_e'(ops[8:6]);
    face.pass_op = stencil_op_e'(ops[11:9]);
    face.ref_value = ref_value;
    face.read_mask = masks[7:0];
    face.write_mask = masks[15:8];
    return face;
  endfunction

  function automatic logic [DimWidth-1:0] tiles_of(logic [DimWidth-1:0] pixels);
    logic [DimWidth:0] padded;
    padded = {1'b0, pixels} + (DimWidth + 1)'(TileDim - 1);
    return DimWidth'(padded >> $clog2(TileDim));
  endfunction

  dec_state_e state_d, state_q;
  logic [MaxWords-1:0][ApbDataWidth-1:0] words_d, words_q;
  logic [WordIndexWidth-1:0] index_d, index_q;
  logic [WordIndexWidth-1:0] length_d, length_q;
  cmd_err_e err_d, err_q;
  surface_t surface_d, surface_q;
  depth_state_t pending_d, pending_q;
  logic range_default_d, range_default_q;
  clr_cmd_t clr_cmd_d, clr_cmd_q;

  logic [7:0] head_opcode;
  logic [WordIndexWidth-1:0] head_length;
  logic [7:0] opcode;
  logic [QuerySlotWidth-1:0] slot;
  draw_id_t draw_id;
  logic reserved;
  logic field;
  logic needs_surface;
  cmd_err_e check;
  logic same_draw_open;
  logic draw_ready;
  surface_t new_surface;
  logic [DimWidth-1:0] new_width;
  logic [DimWidth-1:0] new_height;
  fmt_e new_fmt;
  depth_t fmt_max;
  logic clr_sent;

  assign head_opcode = pop_data_i[OpcodeLsb+:8];
  assign head_length = cmd_length(head_opcode);
  assign opcode = words_q[0][OpcodeLsb+:8];
  assign slot = words_q[0][QuerySlotWidth-1:0];
  assign draw_id = words_q[0][DrawIdWidth-1:0];

  // FIELD CHECKS
  assign new_width = words_q[4][DimWidth-1:0];
  assign new_height = words_q[4][16+:DimWidth];

  always_comb begin
    reserved = 1'b0;
    field = 1'b0;
    needs_surface = 1'b0;
    unique case (opcode)
      OP_NOP:   reserved = |words_q[0][23:0];
      OP_SET_DEPTH_SURFACE: begin
        reserved = |words_q[0][23:11] || |words_q[1][31:28] || |words_q[2][31:28]
            || |words_q[3][31:28] || |words_q[4][15:13] || |words_q[4][31:29]
            || |words_q[6][31:8];
        field = (words_q[0][9:8] == 2'd3) || (new_width == '0) || (new_width > MaxDim)
            || (new_height == '0) || (new_height > MaxDim);
      end
      OP_CLEAR_DEPTH: begin
        reserved = |words_q[0][7:2] || |words_q[0][23:16];
        field = (words_q[0][1:0] == 2'b00);
        needs_surface = 1'b1;
      end
      OP_SET_DEPTH_STATE: begin
        reserved = |words_q[0][23:7] || |words_q[5][15:12] || |words_q[5][31:24]
            || |words_q[6][31:16] || |words_q[7][15:12] || |words_q[7][31:24]
            || |words_q[8][31:16];
      end
      OP_DRAW_BEGIN: begin
        reserved = |words_q[0][23:10];
        needs_surface = 1'b1;
      end
      OP_DECOMPRESS, OP_RESUMMARIZE: begin
        reserved = |words_q[0][23:8];
        needs_surface = 1'b1;
        field = ({1'b0, words_q[0][LayerWidth-1:0]} >= surface_q.layers);
      end
      OP_QUERY_BEGIN: begin
        reserved = |words_q[0][23:3];
        field = query_active_i[slot];
      end
      OP_QUERY_END: begin
        reserved = |words_q[0][15:3];
        field = !query_active_i[slot] || |words_q[1][2:0];
      end
      OP_FLUSH: reserved = |words_q[0][23:0];
      default:  ;
    endcase
  end

  // Reserved bits win over a missing surface, which wins over field ranges,
  // because a range check against no surface has no meaning.
  always_comb begin
    check = CERR_NONE;
    if (opcode > LastOpcode) begin
      check = CERR_OPCODE;
    end else if (reserved) begin
      check = CERR_RESERVED;
    end else if (needs_surface && !surface_q.valid) begin
      check = CERR_NO_SURFACE;
    end else if (field) begin
      check = CERR_FIELD;
    end
  end

  // NEW SURFACE
  always_comb begin
    new_fmt = fmt_e'(words_q[0][10]);
    new_surface.valid = 1'b1;
    new_surface.depth_base = {words_q[1][AddrWidth-BaseShift-1:0], BaseShift'(0)};
    new_surface.stencil_base = {words_q[2][AddrWidth-BaseShift-1:0], BaseShift'(0)};
    new_surface.meta_base = {words_q[3][AddrWidth-BaseShift-1:0], BaseShift'(0)};
    new_surface.width = new_width;
    new_surface.height = new_height;
    new_surface.tiles_x = (TileCoordWidth + 1)'(tiles_of(new_width));
    new_surface.tiles_y = (TileCoordWidth + 1)'(tiles_of(new_height));
    new_surface.layers = {1'b0, words_q[0][LayerWidth-1:0]} + 1'b1;
    new_surface.fmt = new_fmt;
    new_surface.msaa = msaa_e'(words_q[0][9:8]);
    new_surface.depth_clear = depth_canon(words_q[5], new_fmt);
    new_surface.stencil_clear = words_q[6][StencilWidth-1:0];
  end

  // DRAW CONTEXT
  always_comb begin
    same_draw_open = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      same_draw_open = same_draw_open || (ctx_i[c].valid && open_i[c]
          && (ctx_i[c].draw_id == draw_id));
    end
  end

  assign fmt_max = (surface_q.fmt == FMT_D32F) ? D32fMax : D24Max;

  always_comb begin
    alloc_ctx_o = '0;
    alloc_ctx_o.valid = 1'b1;
    alloc_ctx_o.draw_id = draw_id;
    alloc_ctx_o.late_z = words_q[0][DrawLateZBit];
    alloc_ctx_o.depth_export = words_q[0][DrawExportBit];
    alloc_ctx_o.query_mask = query_active_i;
    alloc_ctx_o.state = pending_q;
    alloc_ctx_o.state.bounds_min = depth_canon(pending_q.bounds_min, surface_q.fmt);
    alloc_ctx_o.state.clamp_min = depth_canon(pending_q.clamp_min, surface_q.fmt);
    alloc_ctx_o.state.bounds_max = range_default_q ? fmt_max :
        depth_canon(pending_q.bounds_max, surface_q.fmt);
    alloc_ctx_o.state.clamp_max = range_default_q ? fmt_max :
        depth_canon(pending_q.clamp_max, surface_q.fmt);
  end

  assign draw_ready = free_valid_i && !same_draw_open;
  assign alloc_valid_o = (state_q == DEC_WAIT) && (opcode == OP_DRAW_BEGIN) && draw_ready;
  assign alloc_index_o = free_index_i;

  // QUERY COMMANDS
  assign query_begin_valid_o = (state_q == DEC_WAIT) && (opcode == OP_QUERY_BEGIN)
      && !query_pending_i[slot];
  assign query_begin_slot_o = slot;
  assign query_end_valid_o = (state_q == DEC_EXEC) && (err_q == CERR_NONE)
      && (opcode == OP_QUERY_END);
  assign query_end_slot_o = slot;
  assign query_end_addr_o = {words_q[0][23:16], words_q[1]};

  // SEQUENCER
  assign clr_sent = clr_cmd_valid_o && clr_cmd_ready_i;

  always_comb begin
    state_d = state_q;
    words_d = words_q;
    index_d = index_q;
    length_d = length_q;
    err_d = err_q;
    surface_d = surface_q;
    pending_d = pending_q;
    range_default_d = range_default_q;
    clr_cmd_d = clr_cmd_q;
    pop_ready_o = 1'b0;

    unique case (state_q)
      DEC_IDLE: begin
        if (pop_valid_i && !quiesce_i && (fifo_count_i >= FifoCountWidth'(head_length))) begin
          pop_ready_o = 1'b1;
          words_d = '0;
          words_d[0] = pop_data_i;
          index_d = WordIndexWidth'(1);
          length_d = head_length;
          state_d = (head_length == WordIndexWidth'(1)) ? DEC_CHECK : DEC_LOAD;
        end
      end

      DEC_LOAD: begin
        if (pop_valid_i && !quiesce_i) begin
          pop_ready_o = 1'b1;
          words_d[index_q] = pop_data_i;
          index_d = index_q + 1'b1;
          if (index_d == length_q) state_d = DEC_CHECK;
        end
      end

      DEC_CHECK: begin
        err_d   = check;
        state_d = DEC_EXEC;
      end

      DEC_EXEC: begin
        state_d = DEC_IDLE;
        if (err_q == CERR_NONE) begin
          unique case (opcode)
            OP_SET_DEPTH_SURFACE, OP_CLEAR_DEPTH, OP_DECOMPRESS, OP_RESUMMARIZE, OP_FLUSH:
            state_d = DEC_DRAIN;
            OP_DRAW_BEGIN, OP_QUERY_BEGIN: state_d = DEC_WAIT;
            OP_SET_DEPTH_STATE: begin
              pending_d.depth_func = cmp_e'(words_q[0][2:0]);
              pending_d.depth_write = words_q[0][3];
              pending_d.bounds_enable = words_q[0][4];
              pending_d.clamp_enable = words_q[0][5];
              pending_d.stencil_enable = words_q[0][6];
              pending_d.bounds_min = words_q[1];
              pending_d.bounds_max = words_q[2];
              pending_d.clamp_min = words_q[3];
              pending_d.clamp_max = words_q[4];
              pending_d.front = face_of(words_q[5][11:0], words_q[5][23:16], words_q[6][15:0]);
              pending_d.back = face_of(words_q[7][11:0], words_q[7][23:16], words_q[8][15:0]);
              range_default_d = 1'b0;
            end
            default: ;
          endcase
        end
      end

      // Whole-surface commands run only with every context retired.
      DEC_DRAIN: begin
        if (!ctx_busy_i) begin
          clr_cmd_d = '0;
          state_d   = DEC_CLR_SEND;
          unique case (opcode)
            OP_SET_DEPTH_SURFACE: begin
              clr_cmd_d.op = CLR_OP_SURFACE;
              if (!surface_q.valid) begin
                surface_d = new_surface;
                state_d   = DEC_IDLE;
              end
            end
            OP_CLEAR_DEPTH: begin
              clr_cmd_d.op = CLR_OP_CLEAR;
              unique case (words_q[0][1:0])
                2'b01:   clr_cmd_d.plane = PLANE_DEPTH;
                2'b10:   clr_cmd_d.plane = PLANE_STENCIL;
                default: clr_cmd_d.plane = PLANE_BOTH;
              endcase
              clr_cmd_d.depth_value   = depth_canon(words_q[1], surface_q.fmt);
              clr_cmd_d.stencil_value = words_q[0][8+:StencilWidth];
            end
            OP_DECOMPRESS, OP_RESUMMARIZE: begin
              clr_cmd_d.op = (opcode == OP_RESUMMARIZE) ? CLR_OP_RESUMMARIZE : CLR_OP_DECOMPRESS;
              clr_cmd_d.layer = words_q[0][LayerWidth-1:0];
            end
            default: clr_cmd_d.op = CLR_OP_FLUSH;
          endcase
        end
      end

      DEC_CLR_SEND: begin
        if (clr_sent) begin
          state_d = DEC_CLR_WAIT;
          if (opcode == OP_CLEAR_DEPTH) begin
            if (words_q[0][0]) surface_d.depth_clear = clr_cmd_q.depth_value;
            if (words_q[0][1]) surface_d.stencil_clear = clr_cmd_q.stencil_value;
          end
        end
      end

      DEC_CLR_WAIT: begin
        if (clr_done_i) begin
          state_d = DEC_IDLE;
          if (opcode == OP_SET_DEPTH_SURFACE) surface_d = new_surface;
        end
      end

      DEC_WAIT: begin
        if (alloc_valid_o || query_begin_valid_o) state_d = DEC_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DEC_IDLE;
      words_q <= '0;
      index_q <= '0;
      length_q <= '0;
      err_q <= CERR_NONE;
      surface_q <= '0;
      pending_q <= '{
          depth_func: CMP_LESS,
          depth_write: 1'b1,
          bounds_enable: 1'b0,
          clamp_enable: 1'b0,
          stencil_enable: 1'b0,
          bounds_min: '0,
          bounds_max: '1,
          clamp_min: '0,
          clamp_max: '1,
          front: '{
              func: CMP_ALWAYS,
              fail_op: SOP_KEEP,
              zfail_op: SOP_KEEP,
              pass_op: SOP_KEEP,
              ref_value: '0,
              read_mask: '1,
              write_mask: '1
          },
          back: '{
              func: CMP_ALWAYS,
              fail_op: SOP_KEEP,
              zfail_op: SOP_KEEP,
              pass_op: SOP_KEEP,
              ref_value: '0,
              read_mask: '1,
              write_mask: '1
          }
      };
      range_default_q <= 1'b1;
      clr_cmd_q <= '0;
    end else begin
      state_q <= state_d;
      words_q <= words_d;
      index_q <= index_d;
      length_q <= length_d;
      err_q <= err_d;
      surface_q <= surface_d;
      pending_q <= pending_d;
      range_default_q <= range_default_d;
      clr_cmd_q <= clr_cmd_d;
    end
  end

  // OUTPUTS
  assign surface_o = surface_q;
  assign clr_cmd_valid_o = (state_q == DEC_CLR_SEND);
  assign clr_cmd_o = clr_cmd_q;
  assign err_valid_o = (state_q == DEC_EXEC) && (err_q != CERR_NONE);
  assign err_opcode_o = opcode;
  assign err_code_o = err_q;
  assign fence_valid_o = (state_q == DEC_CLR_WAIT) && clr_done_i && (opcode == OP_FLUSH);
  assign fence_value_o = words_q[1];
  assign busy_o = (state_q != DEC_IDLE);

  // CHECKS
  `CZ_ASSERT_HANDSHAKE(dec_clr_cmd, clr_cmd_valid_o, clr_cmd_ready_i, clr_cmd_o)
  `CZ_ASSERT(dec_done_expected, clr_done_i |-> (state_q == DEC_CLR_WAIT))
  `CZ_ASSERT(dec_pop_has_data, pop_ready_o |-> pop_valid_i)
  `CZ_ASSERT(dec_no_pop_quiesced, quiesce_i |-> !pop_ready_o)
  `CZ_ASSERT(dec_length_range, (state_q == DEC_LOAD) |-> (index_q < length_q))
  `CZ_ASSERT(dec_alloc_one_event, !(alloc_valid_o && query_begin_valid_o))
  `CZ_ASSERT(dec_clear_no_context, clr_cmd_valid_o |-> !ctx_busy_i)
  `CZ_ASSERT_KNOWN(dec_state_known, state_q)
  `CZ_COVER(dec_cover_draw_wait, (state_q == DEC_WAIT) && (opcode == OP_DRAW_BEGIN) && !draw_ready)
  `CZ_COVER(dec_cover_same_draw, (state_q == DEC_WAIT) && same_draw_open)
  `CZ_COVER(dec_cover_query_wait,
            (state_q == DEC_WAIT) && (opcode == OP_QUERY_BEGIN) && query_pending_i[slot])
  `CZ_COVER(dec_cover_drain_wait, (state_q == DEC_DRAIN) && ctx_busy_i)

endmodule
