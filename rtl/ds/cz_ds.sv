// Depth-stencil datapath: 32 lanes of fine test and update per clock.
module cz_ds
  import cz_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input surface_t               surface_i,
    input draw_ctx_t [NumCtx-1:0] ctx_i,

    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  ds_req_t req_i,

    output logic     tc_rd_valid_o,
    input  logic     tc_rd_ready_i,
    output tc_addr_t tc_rd_addr_o,
    input  logic     tc_rd_data_valid_i,
    input  tc_word_t tc_rd_data_i,

    output logic     tc_wr_valid_o,
    output tc_addr_t tc_wr_addr_o,
    output tc_word_t tc_wr_data_o,
    output logic     tc_wr_stencil_o,

    output logic    res_valid_o,
    input  logic    res_ready_i,
    output result_t res_o,

    output logic          release_valid_o,
    output tile_release_t release_o,

    output logic [NumCtx-1:0][CtxCountWidth-1:0] ctx_count_o,
    input  logic [NumCtx-1:0]                    ctx_count_clear_i,

    output logic [5:0] samples_tested_o,
    output logic [5:0] samples_passed_o,
    output logic       quad_late_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  // PIPELINE SIZES
  // The result queue has two entries beyond the stages in flight, so reads
  // keep issuing every cycle while results are taken.
  localparam int unsigned PipeStages = TcReadLatency + 3;
  localparam int unsigned ResultDepth = PipeStages + 2;
  localparam int unsigned CreditWidth = $clog2(ResultDepth + 1);

  typedef struct packed {
    logic is_quad;
    logic [2:0] quad_index;
    tc_addr_t addr;
    ctx_t ctx;
    logic force_pass;
    logic use_stencil;
    logic release_tile;
    logic bubble;
    smask_t coverage;
    pkt_tag_t tag;
  } ctrl_t;

  // Depth values are raw in the first read stage and in order after it
  typedef struct packed {
    cmp_e depth_func;
    logic depth_write;
    logic bounds_enable;
    logic clamp_enable;
    depth_t bounds_min;
    depth_t bounds_max;
    depth_t clamp_min;
    depth_t clamp_max;
    stencil_face_t face;
  } state_t;

  typedef struct packed {
    cmp_e depth_func;
    logic depth_write;
    logic bounds_enable;
    depth_t bounds_min;
    depth_t bounds_max;
    stencil_face_t face;
  } test_state_t;

  // The result is assigned in both arms, because Verilator counts no
  // coverage for a branch that ends in a return.
  function automatic depth_t depth_unorder(depth_t order, fmt_e fmt);
    depth_t depth;
    if (fmt == FMT_D24) depth = {8'h00, order[23:0]};
    else depth = order[31] ? {1'b0, order[30:0]} : ~order;
    return depth;
  endfunction

  fmt_e fmt;
  assign fmt = surface_i.fmt;

  // ISSUE
  // A read is issued only with a free result entry, because read data cannot
  // be stalled once the read is accepted. A bubble reads and tests like a
  // packet with no coverage and gives its entry back at the write stage.
  logic [CreditWidth-1:0] credit_d, credit_q;
  logic issue_ok;
  logic issue;
  logic res_pop;
  logic bubble_done;
  depth_state_t issue_state;

  assign issue_ok = (credit_q != '0);
  assign tc_rd_valid_o = req_valid_i && issue_ok;
  assign tc_rd_addr_o = '{slot: req_i.slot, pkt_slot: req_i.pkt_slot};
  assign req_ready_o = issue_ok && tc_rd_ready_i;
  assign issue = req_valid_i && req_ready_o;

  assign credit_d = credit_q - CreditWidth'(issue) + CreditWidth'(res_pop) +
      CreditWidth'(bubble_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(ResultDepth);
    end else begin
      credit_q <= credit_d;
    end
  end

  assign issue_state = ctx_i[req_i.ctx].state;

  // READ STAGE 1: CAPTURE
  logic rd1_valid_q;
  ctrl_t rd1_ctrl_q;
  state_t rd1_state_q;
  pkt_depth_t rd1_depth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_valid_q <= 1'b0;
    end else begin
      rd1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd1_ctrl_q <= '{
          is_quad: req_i.is_quad,
          quad_index: req_i.quad_index,
          addr: '{slot: req_i.slot, pkt_slot: req_i.pkt_slot},
          ctx: req_i.ctx,
          force_pass: req_i.force_pass,
          use_stencil: req_i.use_stencil,
          release_tile: req_i.release_tile,
          bubble: req_i.bubble,
          coverage: req_i.bubble ? '0 : req_i.coverage,
          tag: req_i.tag
      };
      rd1_state_q <= '{
          depth_func: issue_state.depth_func,
          depth_write: issue_state.depth_write,
          bounds_enable: issue_state.bounds_enable,
          clamp_enable: issue_state.clamp_enable,
          bounds_min: issue_state.bounds_min,
          bounds_max: issue_state.bounds_max,
          clamp_min: issue_state.clamp_min,
          clamp_max: issue_state.clamp_max,
          face: req_i.back_facing ? issue_state.back : issue_state.front
      };
      rd1_depth_q <= req_i.depth;
    end
  end

  // READ STAGE 2: CANONICAL ORDER
  logic  rd2_valid_q;
  ctrl_t rd2_ctrl_q;
  state_t rd2_state_d, rd2_state_q;
  pkt_depth_t rd2_depth_d, rd2_depth_q;

  always_comb begin
    rd2_state_d = rd1_state_q;
    rd2_state_d.bounds_min = depth_order(depth_canon(rd1_state_q.bounds_min, fmt), fmt);
    rd2_state_d.bounds_max = depth_order(depth_canon(rd1_state_q.bounds_max, fmt), fmt);
    rd2_state_d.clamp_min = depth_order(depth_canon(rd1_state_q.clamp_min, fmt), fmt);
    rd2_state_d.clamp_max = depth_order(depth_canon(rd1_state_q.clamp_max, fmt), fmt);
    for (int i = 0; i < PktSamples; i++) begin
      rd2_depth_d[i] = depth_order(depth_canon(rd1_depth_q[i], fmt), fmt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd2_valid_q <= 1'b0;
    end else begin
      rd2_valid_q <= rd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd1_valid_q) begin
      rd2_ctrl_q  <= rd1_ctrl_q;
      rd2_state_q <= rd2_state_d;
      rd2_depth_q <= rd2_depth_d;
    end
  end

  // READ STAGE 3: CLAMP COMPARE
  logic rd3_valid_q;
  ctrl_t rd3_ctrl_q;
  state_t rd3_state_q;
  pkt_depth_t rd3_depth_q;
  smask_t below_d, below_q;
  smask_t above_d, above_q;
  logic inverted_d, inverted_q;

  always_comb begin
    inverted_d = rd2_state_q.clamp_min > rd2_state_q.clamp_max;
    for (int i = 0; i < PktSamples; i++) begin
      below_d[i] = rd2_depth_q[i] < rd2_state_q.clamp_min;
      above_d[i] = rd2_depth_q[i] > rd2_state_q.clamp_max;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd3_valid_q <= 1'b0;
    end else begin
      rd3_valid_q <= rd2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd2_valid_q) begin
      rd3_ctrl_q  <= rd2_ctrl_q;
      rd3_state_q <= rd2_state_q;
      rd3_depth_q <= rd2_depth_q;
      below_q     <= below_d;
      above_q     <= above_d;
      inverted_q  <= inverted_d;
    end
  end

  // FORWARD STAGE INPUT: CLAMP SELECT
  // An inverted clamp range yields clamp_max, as min(max(z, lo), hi) does.
  logic fw_valid_q;
  ctrl_t fw_ctrl_q;
  test_state_t fw_state_q;
  pkt_depth_t fw_depth_d, fw_depth_q;

  always_comb begin
    for (int i = 0; i < PktSamples; i++) begin
      fw_depth_d[i] = rd3_depth_q[i];
      if (rd3_state_q.clamp_enable) begin
        if (inverted_q || above_q[i]) fw_depth_d[i] = rd3_state_q.clamp_max;
        else if (below_q[i]) fw_depth_d[i] = rd3_state_q.clamp_min;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_valid_q <= 1'b0;
    end else begin
      fw_valid_q <= rd3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd3_valid_q) begin
      fw_ctrl_q <= rd3_ctrl_q;
      fw_state_q <= '{
          depth_func: rd3_state_q.depth_func,
          depth_write: rd3_state_q.depth_write,
          bounds_enable: rd3_state_q.bounds_enable,
          bounds_min: rd3_state_q.bounds_min,
          bounds_max: rd3_state_q.bounds_max,
          face: rd3_state_q.face
      };
      fw_depth_q <= fw_depth_d;
    end
  end

  // FORWARDING
  // Requests on the word of an older request in flight take its result by
  // forwarding and never stall. The tile cache is taken to return every write
  // presented at least two cycles before the read.
  logic ts_valid_q;
  ctrl_t ts_ctrl_q;
  test_state_t ts_state_q;
  pkt_depth_t ts_incoming_q;
  pkt_depth_t ts_stored_depth_d, ts_stored_depth_q;
  pkt_stencil_t ts_stored_stencil_d, ts_stored_stencil_q;
  logic ts_fwd_depth;
  logic ts_fwd_stencil;

  logic wb_valid_q;
  ctrl_t wb_ctrl_q;
  pkt_depth_t wb_depth;
  pkt_stencil_t wb_stencil;
  smask_t wb_pass;
  smask_t wb_write;

  cz_ds_fwd u_fwd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fmt_i             (fmt),
      .data_valid_i      (rd3_valid_q),
      .data_addr_i       (rd3_ctrl_q.addr),
      .data_i            (tc_rd_data_i),
      .fwd_valid_i       (fw_valid_q),
      .fwd_addr_i        (fw_ctrl_q.addr),
      .test_valid_i      (ts_valid_q),
      .test_addr_i       (ts_ctrl_q.addr),
      .test_stencil_i    (ts_ctrl_q.use_stencil),
      .wb_valid_i        (wb_valid_q),
      .wb_addr_i         (wb_ctrl_q.addr),
      .wb_stencil_i      (wb_ctrl_q.use_stencil),
      .wb_depth_i        (wb_depth),
      .wb_stencil_data_i (wb_stencil),
      .depth_o           (ts_stored_depth_d),
      .stencil_o         (ts_stored_stencil_d),
      .test_fwd_depth_o  (ts_fwd_depth),
      .test_fwd_stencil_o(ts_fwd_stencil)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_valid_q <= 1'b0;
    end else begin
      ts_valid_q <= fw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_valid_q) begin
      ts_ctrl_q           <= fw_ctrl_q;
      ts_state_q          <= fw_state_q;
      ts_incoming_q       <= fw_depth_q;
      ts_stored_depth_q   <= ts_stored_depth_d;
      ts_stored_stencil_q <= ts_stored_stencil_d;
    end
  end

  // TEST LANES
  for (genvar i = 0; i < PktSamples; i++) begin : g_lane
    cz_ds_lane u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .valid_i         (ts_valid_q),
        .covered_i       (ts_ctrl_q.coverage[i]),
        .force_pass_i    (ts_ctrl_q.force_pass),
        .use_stencil_i   (ts_ctrl_q.use_stencil),
        .depth_func_i    (ts_state_q.depth_func),
        .depth_write_i   (ts_state_q.depth_write),
        .bounds_enable_i (ts_state_q.bounds_enable),
        .bounds_min_i    (ts_state_q.bounds_min),
        .bounds_max_i    (ts_state_q.bounds_max),
        .face_i          (ts_state_q.face),
        .incoming_i      (ts_incoming_q[i]),
        .fwd_depth_i     (ts_fwd_depth),
        .fwd_stencil_i   (ts_fwd_stencil),
        .stored_depth_i  (ts_stored_depth_q[i]),
        .stored_stencil_i(ts_stored_stencil_q[i]),
        .depth_o         (wb_depth[i]),
        .stencil_o       (wb_stencil[i]),
        .pass_o          (wb_pass[i]),
        .write_o         (wb_write[i])
    );
  end

  // WRITE STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= ts_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ts_valid_q) wb_ctrl_q <= ts_ctrl_q;
  end

  // A word with no write enable in any lane is not written back.
  assign tc_wr_valid_o = wb_valid_q && (wb_write != '0);
  assign tc_wr_addr_o = wb_ctrl_q.addr;
  assign tc_wr_stencil_o = wb_ctrl_q.use_stencil;
  always_comb begin
    for (int i = 0; i < PktSamples; i++) begin
      tc_wr_data_o.depth[i] = depth_unorder(wb_depth[i], fmt);
    end
    tc_wr_data_o.stencil = wb_stencil;
  end

  // RESULT QUEUE
  logic res_push;
  logic res_push_ready;
  logic [$clog2(ResultDepth+1)-1:0] res_count;
  result_t res_push_data;

  assign res_push = wb_valid_q && !wb_ctrl_q.bubble;
  assign bubble_done = wb_valid_q && wb_ctrl_q.bubble;
  assign res_push_data = '{
          tag: wb_ctrl_q.tag,
          is_quad: wb_ctrl_q.is_quad,
          quad_index: wb_ctrl_q.quad_index,
          pass_mask: wb_pass
      };

  cz_fifo #(
      .Width($bits(result_t)),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(res_push),
      .push_ready_o(res_push_ready),
      .push_data_i (res_push_data),
      .pop_valid_o (res_valid_o),
      .pop_ready_i (res_ready_i),
      .pop_data_o  (res_o),
      .count_o     (res_count)
  );

  assign res_pop = res_valid_o && res_ready_i;

  // COUNTERS AND RELEASE
  logic count_idle;

  cz_ds_count u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (wb_valid_q),
      .ctx_i            (wb_ctrl_q.ctx),
      .slot_i           (wb_ctrl_q.addr.slot),
      .release_tile_i   (wb_ctrl_q.release_tile),
      .quad_i           (wb_ctrl_q.is_quad && !wb_ctrl_q.bubble),
      .coverage_i       (wb_ctrl_q.coverage),
      .pass_mask_i      (wb_pass),
      .ctx_count_o      (ctx_count_o),
      .ctx_count_clear_i(ctx_count_clear_i),
      .samples_tested_o (samples_tested_o),
      .samples_passed_o (samples_passed_o),
      .quad_late_o      (quad_late_o),
      .release_valid_o  (release_valid_o),
      .release_o        (release_o),
      .idle_o           (count_idle)
  );

  // IDLE
  logic pipe_busy;

  assign pipe_busy = rd1_valid_q || rd2_valid_q || rd3_valid_q || fw_valid_q || ts_valid_q ||
      wb_valid_q;
  assign idle_o = !pipe_busy && (res_count == '0) && count_idle;

  // The request's use_stencil stands for the context's stencil enable.
  logic unused_inputs;
  assign unused_inputs = ^{
    surface_i, ctx_i, issue_state.stencil_enable, tc_rd_data_valid_i, wb_ctrl_q.force_pass
  };

  // CHECKS
  logic [NumCtx-1:0] busy_ctx;

  always_comb begin
    busy_ctx = '0;
    if (rd1_valid_q) busy_ctx[rd1_ctrl_q.ctx] = 1'b1;
    if (rd2_valid_q) busy_ctx[rd2_ctrl_q.ctx] = 1'b1;
    if (rd3_valid_q) busy_ctx[rd3_ctrl_q.ctx] = 1'b1;
    if (fw_valid_q) busy_ctx[fw_ctrl_q.ctx] = 1'b1;
    if (ts_valid_q) busy_ctx[ts_ctrl_q.ctx] = 1'b1;
    if (wb_valid_q) busy_ctx[wb_ctrl_q.ctx] = 1'b1;
  end

  `CZ_ASSERT_HANDSHAKE(req_hs, req_valid_i, req_ready_o, req_i)
  `CZ_ASSERT_HANDSHAKE(tc_rd_hs, tc_rd_valid_o, tc_rd_ready_i, tc_rd_addr_o)
  `CZ_ASSERT_HANDSHAKE(res_hs, res_valid_o, res_ready_i, res_o)
  `CZ_ASSERT(read_data_on_time, tc_rd_data_valid_i == rd3_valid_q)
  `CZ_ASSERT(result_room, res_push |-> res_push_ready)
  `CZ_ASSERT(bubble_untested, wb_valid_q && wb_ctrl_q.bubble |-> (wb_pass == '0) && !tc_wr_valid_o)
  `CZ_ASSERT(credit_range, credit_q <= CreditWidth'(ResultDepth))
  `CZ_ASSERT(clear_only_free_ctx, (busy_ctx & ctx_count_clear_i) == '0)
  `CZ_ASSERT(req_ctx_valid, req_valid_i |-> ctx_i[req_i.ctx].valid)
  `CZ_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `CZ_ASSERT_KNOWN(tc_rd_valid_known, tc_rd_valid_o)
  `CZ_ASSERT_KNOWN(tc_wr_valid_known, tc_wr_valid_o)
  `CZ_ASSERT_KNOWN(res_valid_known, res_valid_o)
  `CZ_ASSERT_KNOWN(tc_wr_payload_known, tc_wr_valid_o ? {tc_wr_addr_o, tc_wr_data_o.depth} : '0)
  `CZ_ASSERT_INIT(read_latency_three, TcReadLatency == 3)
  `CZ_COVER(result_backpressure, res_valid_o && !res_ready_i && req_valid_i)
  `CZ_COVER(credit_empty, req_valid_i && !issue_ok)
  `CZ_COVER(read_refused, tc_rd_valid_o && !tc_rd_ready_i)
  `CZ_COVER(back_to_back_word, ts_valid_q && ts_fwd_depth)
  `CZ_COVER(bubble_release, bubble_done && wb_ctrl_q.release_tile)
  `CZ_COVER(quad_result, res_push && wb_ctrl_q.is_quad)

endmodule
