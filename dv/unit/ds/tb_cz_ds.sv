// Unit testbench of the depth-stencil datapath against a per-lane reference.
module tb_cz_ds;
  import cz_pkg::*;

  localparam int unsigned NumWords = 1 << ($bits(tc_addr_t));
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned StallLimit = 2_000;
  localparam int unsigned VisibleDelay = 2;  // a read sees writes this many cycles old
  localparam int unsigned PoolSize = 12;

  // DUT PORTS
  logic clk;
  logic rst_n;
  surface_t surface;
  draw_ctx_t [NumCtx-1:0] ctx;
  logic req_valid;
  logic req_ready;
  ds_req_t req;
  logic tc_rd_valid;
  logic tc_rd_ready;
  tc_addr_t tc_rd_addr;
  logic tc_rd_data_valid;
  tc_word_t tc_rd_data;
  logic tc_wr_valid;
  tc_addr_t tc_wr_addr;
  tc_word_t tc_wr_data;
  logic tc_wr_stencil;
  logic res_valid;
  logic res_ready;
  result_t res;
  logic release_valid;
  tile_release_t release_info;
  logic [NumCtx-1:0][CtxCountWidth-1:0] ctx_count;
  logic [NumCtx-1:0] ctx_count_clear;
  logic [5:0] samples_tested;
  logic [5:0] samples_passed;
  logic quad_late;
  logic idle;

  cz_ds dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .ctx_i             (ctx),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .tc_rd_valid_o     (tc_rd_valid),
      .tc_rd_ready_i     (tc_rd_ready),
      .tc_rd_addr_o      (tc_rd_addr),
      .tc_rd_data_valid_i(tc_rd_data_valid),
      .tc_rd_data_i      (tc_rd_data),
      .tc_wr_valid_o     (tc_wr_valid),
      .tc_wr_addr_o      (tc_wr_addr),
      .tc_wr_data_o      (tc_wr_data),
      .tc_wr_stencil_o   (tc_wr_stencil),
      .res_valid_o       (res_valid),
      .res_ready_i       (res_ready),
      .res_o             (res),
      .release_valid_o   (release_valid),
      .release_o         (release_info),
      .ctx_count_o       (ctx_count),
      .ctx_count_clear_i (ctx_count_clear),
      .samples_tested_o  (samples_tested),
      .samples_passed_o  (samples_passed),
      .quad_late_o       (quad_late),
      .idle_o            (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE ARITHMETIC
  // Written from the fine test rules, sharing no code with the design.
  function automatic logic [31:0] ref_canon(logic [31:0] value, fmt_e fmt);
    if (fmt == FMT_D24) return value & 32'h00FF_FFFF;
    if (value[30:23] == 8'hFF && value[22:0] != '0) return 32'h0;
    if (value == 32'h8000_0000) return 32'h0;
    return value;
  endfunction

  // Numeric value of a canonical depth
  function automatic real ref_number(logic [31:0] value, fmt_e fmt);
    real magnitude;
    logic [10:0] exponent;
    if (fmt == FMT_D24) return real'(value[23:0]);
    if (value[30:23] == 8'hFF) begin
      magnitude = $bitstoreal(64'h7FF0_0000_0000_0000);
    end else if (value[30:23] == 8'h00) begin
      magnitude = real'(value[22:0]) * $bitstoreal(64'h36A0_0000_0000_0000);  // 2**-149
    end else begin
      exponent  = 11'(value[30:23]) + 11'd896;
      magnitude = $bitstoreal({1'b0, exponent, value[22:0], 29'd0});
    end
    return value[31] ? -magnitude : magnitude;
  endfunction

  function automatic logic ref_compare(cmp_e func, real a, real b);
    case (func)
      CMP_NEVER: return 1'b0;
      CMP_LESS: return a < b;
      CMP_EQUAL: return a == b;
      CMP_LEQUAL: return a <= b;
      CMP_GREATER: return a > b;
      CMP_NOTEQUAL: return a != b;
      CMP_GEQUAL: return a >= b;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [7:0] ref_stencil_op(stencil_op_e op, logic [7:0] value,
                                                logic [7:0] reference);
    case (op)
      SOP_KEEP: return value;
      SOP_ZERO: return 8'd0;
      SOP_REPLACE: return reference;
      SOP_INCR_SAT: return (value == 8'd255) ? 8'd255 : value + 8'd1;
      SOP_DECR_SAT: return (value == 8'd0) ? 8'd0 : value - 8'd1;
      SOP_INVERT: return ~value;
      SOP_INCR_WRAP: return value + 8'd1;
      default: return value - 8'd1;
    endcase
  endfunction

  // Depth clamp as min(max(z, lo), hi) on numbers
  function automatic logic [31:0] ref_clamp(logic [31:0] value, logic [31:0] low, logic [31:0] high,
                                            fmt_e fmt);
    logic [31:0] result = value;
    if (ref_number(result, fmt) < ref_number(low, fmt)) result = low;
    if (ref_number(result, fmt) > ref_number(high, fmt)) result = high;
    return result;
  endfunction

  function automatic int popcount(logic [31:0] mask);
    int sum = 0;
    for (int i = 0; i < 32; i++) sum += int'(mask[i]);
    return sum;
  endfunction

  // MEMORIES
  // tc: tile cache contents, visible: what a read returns, model: reference
  logic [31:0] tc_depth[NumWords][PktSamples];
  logic [7:0] tc_stencil[NumWords][PktSamples];
  logic [31:0] visible_depth[NumWords][PktSamples];
  logic [7:0] visible_stencil[NumWords][PktSamples];
  logic [31:0] model_depth[NumWords][PktSamples];
  logic [7:0] model_stencil[NumWords][PktSamples];

  typedef struct {
    longint cycle;
    int addr;
    tc_word_t data;
    logic stencil;
  } write_rec_t;
  write_rec_t pending_visible[$];

  typedef struct {
    longint   cycle;
    tc_word_t data;
  } read_rec_t;
  read_rec_t read_schedule[$];

  // EXPECTATIONS
  typedef struct {
    longint seq;
    int addr;
    logic [31:0] depth[PktSamples];
    logic [7:0] stencil[PktSamples];
    logic use_stencil;
    logic must;  // some lane changed
  } exp_write_t;

  typedef struct {
    longint  seq;
    result_t result;
  } exp_result_t;

  typedef struct {
    longint seq;
    tile_release_t info;
  } exp_release_t;

  exp_write_t exp_writes[$];
  exp_result_t exp_results[$];
  exp_release_t exp_releases[$];

  longint model_count[NumCtx];
  longint model_tested;
  longint model_passed;
  longint seen_tested;
  longint seen_passed;
  longint model_quads;
  longint seen_quads;
  longint total_bubbles;

  // STIMULUS STATE
  fmt_e fmt;
  msaa_e msaa;
  logic [31:0] depth_pool[PoolSize];
  logic [7:0] stencil_pool[8];
  tc_addr_t recent_addr[6];
  longint cycle;
  longint seq;
  longint last_progress;
  int errors;

  int rd_ready_pct;
  int res_ready_pct;
  int req_pct;
  int same_addr_pct;
  bit retire_enable;
  bit req_taken;

  // Context retire: the last request of a context carries release_tile, and
  // the count is checked and cleared in the cycle its release is seen.
  typedef enum int {
    RET_NONE,
    RET_SEND_LAST,
    RET_WAIT_RELEASE,
    RET_CLEAR,
    RET_REFILL
  } retire_state_e;
  retire_state_e retire_state;
  int retire_ctx;
  longint retire_seq;
  int retires_done;

  // Throughput window
  bit measuring;
  longint measure_valid_cycles;
  longint measure_accepts;

  // Counts printed at the end
  longint total_requests;
  longint total_writes;
  longint total_results;
  longint total_releases;
  longint total_forward_pairs;

  // RANDOM VALUES
  function automatic logic [31:0] float_special();
    case ($urandom_range(
        0, 15
    ))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h7F80_0000;
      3: return 32'hFF80_0000;
      4: return 32'h7FC0_0000;
      5: return 32'h7F80_0001;
      6: return 32'hFFC0_1234;
      7: return 32'h0000_0001;
      8: return 32'h8000_0001;
      9: return 32'h3F80_0000;
      10: return 32'hBF80_0000;
      11: return 32'h7F7F_FFFF;
      12: return 32'hFF7F_FFFF;
      13: return 32'h3F00_0000;
      default: return $urandom();
    endcase
  endfunction

  function automatic logic [31:0] raw_depth();
    if (fmt == FMT_D24) begin
      case ($urandom_range(
          0, 3
      ))
        0: return 32'h0000_0000 | ($urandom() & 32'hFF00_0000);
        1: return 32'h00FF_FFFF | ($urandom() & 32'hFF00_0000);
        default: return $urandom();
      endcase
    end
    return float_special();
  endfunction

  function automatic logic [31:0] pool_depth();
    return depth_pool[$urandom_range(0, PoolSize-1)];
  endfunction

  function automatic logic [7:0] pool_stencil();
    return stencil_pool[$urandom_range(0, 7)];
  endfunction

  function automatic logic [7:0] random_mask();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: return 8'hFF;
      4: return 8'h00;
      default: return 8'($urandom());
    endcase
  endfunction

  // Incoming lane depth in the surface format, often equal to the stored one
  function automatic logic [31:0] incoming_depth(logic [31:0] stored);
    int pick = $urandom_range(0, 9);
    if (pick < 3) begin
      if (fmt == FMT_D32F && stored == 32'h0 && $urandom_range(0, 1) == 1) return 32'h8000_0000;
      if (fmt == FMT_D24) return stored | ($urandom() & 32'hFF00_0000);
      return stored;
    end
    if (pick == 3) return stored + 32'd1;
    if (pick == 4) return stored - 32'd1;
    if (pick < 7) return pool_depth() | ((fmt == FMT_D24) ? ($urandom() & 32'hFF00_0000) : 32'h0);
    return raw_depth();
  endfunction

  function automatic void new_pools();
    for (int k = 0; k < PoolSize; k++) depth_pool[k] = ref_canon(raw_depth(), fmt);
    stencil_pool[0] = 8'h00;
    stencil_pool[1] = 8'h01;
    stencil_pool[2] = 8'h7F;
    stencil_pool[3] = 8'h80;
    stencil_pool[4] = 8'hFE;
    stencil_pool[5] = 8'hFF;
    stencil_pool[6] = 8'($urandom());
    stencil_pool[7] = 8'($urandom());
  endfunction

  function automatic stencil_face_t random_face();
    stencil_face_t face;
    face.func = cmp_e'($urandom_range(0, 7));
    face.fail_op = stencil_op_e'($urandom_range(0, 7));
    face.zfail_op = stencil_op_e'($urandom_range(0, 7));
    face.pass_op = stencil_op_e'($urandom_range(0, 7));
    face.ref_value = pool_stencil();
    face.read_mask = random_mask();
    face.write_mask = random_mask();
    return face;
  endfunction

  // Bounds and clamp ranges are canonical, as the command front end gives them
  function automatic void random_range(output logic [31:0] low, output logic [31:0] high);
    logic [31:0] a = ref_canon($urandom_range(0, 1) ? pool_depth() : raw_depth(), fmt);
    logic [31:0] b = ref_canon($urandom_range(0, 1) ? pool_depth() : raw_depth(), fmt);
    if ((ref_number(a, fmt) > ref_number(b, fmt)) == ($urandom_range(0, 4) != 0)) begin
      low  = b;
      high = a;
    end else begin
      low  = a;
      high = b;
    end
  endfunction

  function automatic draw_ctx_t random_ctx();
    draw_ctx_t c;
    c.valid = 1'b1;
    c.draw_id = 8'($urandom());
    c.late_z = 1'b0;
    c.depth_export = 1'b0;
    c.query_mask = 8'($urandom());
    c.state.depth_func = cmp_e'($urandom_range(0, 7));
    c.state.depth_write = ($urandom_range(0, 3) != 0);
    c.state.bounds_enable = ($urandom_range(0, 3) == 0);
    c.state.clamp_enable = ($urandom_range(0, 3) == 0);
    c.state.stencil_enable = $urandom_range(0, 1);
    random_range(c.state.bounds_min, c.state.bounds_max);
    random_range(c.state.clamp_min, c.state.clamp_max);
    c.state.front = random_face();
    c.state.back  = random_face();
    return c;
  endfunction

  function automatic tc_addr_t random_addr();
    tc_addr_t addr;
    int pick = $urandom_range(0, 99);
    if (pick < same_addr_pct) return recent_addr[0];
    if (pick < same_addr_pct + 15) return recent_addr[$urandom_range(1, 5)];
    case ($urandom_range(
        0, 3
    ))
      0: addr.slot = 8'h00;
      1: addr.slot = 8'h01;
      2: addr.slot = 8'h80;
      default: addr.slot = 8'hFF;
    endcase
    addr.pkt_slot = 3'($urandom());
    return addr;
  endfunction

  function automatic void new_request();
    tc_addr_t addr;
    int lanes;
    int quad;
    logic [31:0] lane_mask;
    int index;
    int choice;

    addr = random_addr();
    for (int k = 5; k > 0; k--) recent_addr[k] = recent_addr[k-1];
    recent_addr[0] = addr;
    index = int'(addr);

    req = '0;
    req.slot = addr.slot;
    req.pkt_slot = addr.pkt_slot;

    if (retire_state == RET_SEND_LAST) begin
      req.ctx = ctx_t'(retire_ctx);
      req.release_tile = 1'b1;
    end else begin
      do
      choice = $urandom_range(0, NumCtx - 1);
      while (retire_state != RET_NONE && choice == retire_ctx);
      req.ctx = ctx_t'(choice);
      req.release_tile = ($urandom_range(0, 9) == 0);
    end
    req.force_pass  = ($urandom_range(0, 6) == 0);
    req.back_facing = $urandom_range(0, 1);
    req.use_stencil = ctx[req.ctx].state.stencil_enable;

    case ($urandom_range(
        0, 9
    ))
      0: req.coverage = '0;
      1, 2, 3: req.coverage = '1;
      default: req.coverage = $urandom();
    endcase
    if ($urandom_range(0, 4) == 0) begin
      lanes = 4 << msaa;
      quad = $urandom_range(0, 32 / lanes - 1);
      lane_mask = ((33'd1 << lanes) - 1) << (quad * lanes);
      req.is_quad = 1'b1;
      req.quad_index = 3'(quad);
      req.coverage = req.coverage & lane_mask;
    end

    for (int i = 0; i < PktSamples; i++) req.depth[i] = incoming_depth(model_depth[index][i]);
    req.tag = 16'($urandom());

    // A bubble keeps its random coverage, which must be ignored
    if ($urandom_range(0, 14) == 0) begin
      req.bubble = 1'b1;
      if ($urandom_range(0, 3) != 0) req.release_tile = 1'b1;
    end
  endfunction

  function automatic void expect_release(tile_release_t info);
    exp_release_t rl;
    rl.seq  = seq;
    rl.info = info;
    exp_releases.push_back(rl);
  endfunction

  // REFERENCE MODEL OF ONE REQUEST
  function automatic void model_request(ds_req_t r);
    depth_state_t state = ctx[r.ctx].state;
    stencil_face_t face = r.back_facing ? state.back : state.front;
    int index = int'({r.slot, r.pkt_slot});
    exp_write_t wr;
    exp_result_t rs;
    smask_t pass = '0;
    logic bounds_ok, stencil_ok, depth_ok;
    logic [31:0] stored, incoming;
    logic [7:0] stored_stencil, value, masked_ref, masked_stored;
    stencil_op_e op;

    wr.seq = seq;
    wr.addr = index;
    wr.use_stencil = r.use_stencil;
    wr.must = 1'b0;

    // A bubble tests nothing, writes nothing and has no result
    if (r.bubble) begin
      if (r.release_tile) expect_release(tile_release_t'{slot: r.slot, ctx: r.ctx});
      total_bubbles++;
      return;
    end

    for (int i = 0; i < PktSamples; i++) begin
      stored = model_depth[index][i];
      stored_stencil = model_stencil[index][i];
      if (r.coverage[i]) begin
        bounds_ok = !state.bounds_enable ||
            ((ref_number(ref_canon(state.bounds_min, fmt), fmt) <= ref_number(stored, fmt)) &&
             (ref_number(stored, fmt) <= ref_number(ref_canon(state.bounds_max, fmt), fmt)));
        if (bounds_ok) begin
          masked_ref = face.ref_value & face.read_mask;
          masked_stored = stored_stencil & face.read_mask;
          stencil_ok = !r.use_stencil ||
              ref_compare(face.func, real'(masked_ref), real'(masked_stored));
          incoming = ref_canon(r.depth[i], fmt);
          if (state.clamp_enable) begin
            incoming = ref_clamp(incoming, ref_canon(state.clamp_min, fmt),
                                 ref_canon(state.clamp_max, fmt), fmt);
          end
          depth_ok = r.force_pass ||
              ref_compare(state.depth_func, ref_number(incoming, fmt), ref_number(stored, fmt));
          if (r.use_stencil) begin
            op = !stencil_ok ? face.fail_op : (!depth_ok ? face.zfail_op : face.pass_op);
            value = ref_stencil_op(op, stored_stencil, face.ref_value);
            model_stencil[index][i] = (stored_stencil & ~face.write_mask) |
                (value & face.write_mask);
          end
          if (stencil_ok && depth_ok && state.depth_write) model_depth[index][i] = incoming;
          pass[i] = stencil_ok && depth_ok;
        end
      end
      wr.depth[i]   = model_depth[index][i];
      wr.stencil[i] = model_stencil[index][i];
      if (wr.depth[i] != stored || wr.stencil[i] != stored_stencil) wr.must = 1'b1;
    end
    exp_writes.push_back(wr);

    rs.seq = seq;
    rs.result.tag = r.tag;
    rs.result.is_quad = r.is_quad;
    rs.result.quad_index = r.quad_index;
    rs.result.pass_mask = pass;
    exp_results.push_back(rs);

    if (r.release_tile) expect_release(tile_release_t'{slot: r.slot, ctx: r.ctx});

    model_count[r.ctx] += longint'(popcount(pass));
    model_tested += longint'(popcount(r.coverage));
    model_passed += longint'(popcount(pass));
    if (r.is_quad) model_quads++;
  endfunction

  // CHECKS OF DUT OUTPUTS
  function automatic void fail(string message);
    $display("[%0d] MISMATCH: %s", cycle, message);
    errors++;
    $fatal(1, "tb_cz_ds: %s", message);
  endfunction

  function automatic void check_write();
    exp_write_t exp;
    bit match;
    int index = int'(tc_wr_addr);
    forever begin
      if (exp_writes.size() == 0) fail($sformatf("unexpected write to word %0h", index));
      exp   = exp_writes[0];
      match = (exp.addr == index) && (tc_wr_stencil == exp.use_stencil);
      for (int i = 0; i < PktSamples; i++) begin
        if (tc_wr_data.depth[i] != exp.depth[i]) match = 1'b0;
        if (exp.use_stencil && tc_wr_data.stencil[i] != exp.stencil[i]) match = 1'b0;
      end
      if (match) break;
      if (exp.must) begin
        for (int i = 0; i < PktSamples; i++) begin
          if (tc_wr_data.depth[i] != exp.depth[i] ||
              (exp.use_stencil && tc_wr_data.stencil[i] != exp.stencil[i]))
            $display(
                "  lane %0d depth %h exp %h stencil %h exp %h",
                i,
                tc_wr_data.depth[i],
                exp.depth[i],
                tc_wr_data.stencil[i],
                exp.stencil[i]
            );
        end
        fail($sformatf(
             "write of request %0d: word %0h stencil %0b, expected word %0h stencil %0b",
             exp.seq,
             index,
             tc_wr_stencil,
             exp.addr,
             exp.use_stencil
             ));
      end
      void'(exp_writes.pop_front());
    end
    void'(exp_writes.pop_front());
    for (int i = 0; i < PktSamples; i++) begin
      tc_depth[index][i] = tc_wr_data.depth[i];
      if (tc_wr_stencil) tc_stencil[index][i] = tc_wr_data.stencil[i];
    end
    pending_visible.push_back('{cycle: cycle, addr: index, data: tc_wr_data,
                              stencil: tc_wr_stencil});
    total_writes++;
  endfunction

  function automatic void check_result();
    exp_result_t exp;
    if (exp_results.size() == 0) fail("unexpected result");
    exp = exp_results.pop_front();
    if (res !== exp.result) begin
      fail($sformatf(
           "result of request %0d: tag %h quad %0b/%0d mask %h, expected %h %0b/%0d %h",
           exp.seq,
           res.tag,
           res.is_quad,
           res.quad_index,
           res.pass_mask,
           exp.result.tag,
           exp.result.is_quad,
           exp.result.quad_index,
           exp.result.pass_mask
           ));
    end
    total_results++;
  endfunction

  function automatic void check_release();
    exp_release_t exp;
    if (exp_releases.size() == 0) fail("unexpected release");
    exp = exp_releases.pop_front();
    if (release_info !== exp.info) begin
      fail($sformatf(
           "release of request %0d: slot %h ctx %0d, expected slot %h ctx %0d",
           exp.seq,
           release_info.slot,
           release_info.ctx,
           exp.info.slot,
           exp.info.ctx
           ));
    end
    foreach (exp_writes[k]) begin
      if (exp_writes[k].seq <= exp.seq && exp_writes[k].must) begin
        fail($sformatf(
             "release of request %0d before the write of request %0d", exp.seq, exp_writes[k].seq));
      end
    end
    if (retire_state == RET_WAIT_RELEASE && exp.seq == retire_seq) begin
      if (ctx_count[retire_ctx] != CtxCountWidth'(model_count[retire_ctx])) begin
        fail($sformatf(
             "count of context %0d at its last release: %0d, expected %0d",
             retire_ctx,
             ctx_count[retire_ctx],
             model_count[retire_ctx]
             ));
      end
      retire_state = RET_CLEAR;
    end
    total_releases++;
  endfunction

  // ONE CYCLE
  // Inputs are driven just after the clock edge and outputs sampled just
  // before the next one, so every handshake seen here completes at that edge.
  task automatic drive_inputs();
    tc_rd_data_valid = 1'b0;
    tc_rd_data = tc_word_t'($urandom());
    if (read_schedule.size() != 0 && read_schedule[0].cycle == cycle) begin
      read_rec_t rec = read_schedule.pop_front();
      tc_rd_data_valid = 1'b1;
      tc_rd_data = rec.data;
    end

    tc_rd_ready = ($urandom_range(0, 99) < rd_ready_pct);
    res_ready = ($urandom_range(0, 99) < res_ready_pct);

    ctx_count_clear = '0;
    case (retire_state)
      RET_CLEAR: begin
        ctx_count_clear[retire_ctx] = 1'b1;
        model_count[retire_ctx] = 0;
        retire_state = RET_REFILL;
      end
      RET_REFILL: begin
        if (ctx_count[retire_ctx] != '0) fail("context count not cleared");
        ctx[retire_ctx] = random_ctx();
        retire_state = RET_NONE;
        retires_done++;
      end
      RET_NONE: begin
        if (retire_enable && $urandom_range(0, 199) == 0) begin
          retire_ctx   = $urandom_range(0, NumCtx - 1);
          retire_state = RET_SEND_LAST;
        end
      end
      default: ;
    endcase

    if (req_taken || !req_valid) begin
      req_valid = 1'b0;
      if ($urandom_range(0, 99) < req_pct) begin
        new_request();
        req_valid = 1'b1;
      end
    end
    req_taken = 1'b0;
  endtask

  task automatic sample_outputs();
    if ((exp_results.size() != 0 || exp_releases.size() != 0) && idle) fail("idle while busy");

    if (tc_wr_valid) check_write();

    while (pending_visible.size() != 0 && pending_visible[0].cycle + VisibleDelay <= cycle) begin
      write_rec_t rec = pending_visible.pop_front();
      for (int i = 0; i < PktSamples; i++) begin
        visible_depth[rec.addr][i] = rec.data.depth[i];
        if (rec.stencil) visible_stencil[rec.addr][i] = rec.data.stencil[i];
      end
    end

    if (tc_rd_valid && tc_rd_ready) begin
      read_rec_t rec;
      rec.cycle = cycle + TcReadLatency;
      for (int i = 0; i < PktSamples; i++) begin
        rec.data.depth[i]   = visible_depth[int'(tc_rd_addr)][i];
        rec.data.stencil[i] = visible_stencil[int'(tc_rd_addr)][i];
      end
      read_schedule.push_back(rec);
    end

    if (measuring && req_valid) measure_valid_cycles++;
    if (req_valid && req_ready) begin
      if (tc_rd_addr.slot != req.slot || tc_rd_addr.pkt_slot != req.pkt_slot) fail("read address");
      if (recent_addr[1] == recent_addr[0]) total_forward_pairs++;
      seq++;
      model_request(req);
      if (retire_state == RET_SEND_LAST && req.release_tile && int'(req.ctx) == retire_ctx) begin
        retire_seq   = seq;
        retire_state = RET_WAIT_RELEASE;
      end
      req_taken = 1'b1;
      total_requests++;
      last_progress = cycle;
      if (measuring) measure_accepts++;
    end

    if (res_valid && res_ready) begin
      check_result();
      last_progress = cycle;
    end

    if (release_valid) check_release();

    seen_tested += longint'(samples_tested);
    seen_passed += longint'(samples_passed);
    seen_quads += longint'(quad_late);

    if (cycle > WatchdogCycles) fail("watchdog: cycle limit");
    if (cycle - last_progress > StallLimit) fail("watchdog: no progress");
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    #1;
    drive_inputs();
    #3;
    sample_outputs();
  endtask

  // PHASES
  task automatic load_memory();
    for (int w = 0; w < NumWords; w++) begin
      for (int i = 0; i < PktSamples; i++) begin
        tc_depth[w][i]   = pool_depth();
        tc_stencil[w][i] = pool_stencil();
      end
    end
    copy_memory();
  endtask

  // The visible and model words start from the tile cache's
  function automatic void copy_memory();
    for (int w = 0; w < NumWords; w++) begin
      for (int i = 0; i < PktSamples; i++) begin
        visible_depth[w][i] = tc_depth[w][i];
        visible_stencil[w][i] = tc_stencil[w][i];
        model_depth[w][i] = tc_depth[w][i];
        model_stencil[w][i] = tc_stencil[w][i];
      end
    end
  endfunction

  // Surface format and contexts change only with the datapath empty
  task automatic start_phase(fmt_e phase_fmt, msaa_e phase_msaa);
    fmt = phase_fmt;
    msaa = phase_msaa;
    surface = '0;
    surface.valid = 1'b1;
    surface.fmt = fmt;
    surface.msaa = msaa;
    new_pools();
    load_memory();
    for (int c = 0; c < NumCtx; c++) ctx[c] = random_ctx();
    for (int k = 0; k < 6; k++) recent_addr[k] = '0;
  endtask

  task automatic run_requests(longint count);
    longint target = total_requests + count;
    while (total_requests < target) step();
  endtask

  task automatic drain_and_check(string name);
    req_pct = 0;
    retire_enable = 1'b0;
    while (retire_state == RET_SEND_LAST) begin
      req_pct = 100;
      step();
    end
    req_pct = 0;
    while (req_valid || exp_results.size() != 0 || exp_releases.size() != 0 ||
           retire_state != RET_NONE || !idle) begin
      if (res_ready_pct == 0) res_ready_pct = 50;
      step();
    end
    repeat (4) step();
    foreach (exp_writes[k]) begin
      if (exp_writes[k].must) fail($sformatf("write of request %0d missing", exp_writes[k].seq));
    end
    exp_writes.delete();
    for (int w = 0; w < NumWords; w++) begin
      for (int i = 0; i < PktSamples; i++) begin
        if (tc_depth[w][i] != model_depth[w][i] || tc_stencil[w][i] != model_stencil[w][i]) begin
          fail($sformatf(
               "%s: word %0h lane %0d holds %h/%h, expected %h/%h",
               name,
               w,
               i,
               tc_depth[w][i],
               tc_stencil[w][i],
               model_depth[w][i],
               model_stencil[w][i]
               ));
        end
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_count[c] != CtxCountWidth'(model_count[c])) begin
        fail($sformatf(
             "%s: count of context %0d is %0d, expected %0d", name, c, ctx_count[c], model_count[c]
             ));
      end
    end
    if (seen_quads != model_quads)
      fail($sformatf("%s: late quads counted %0d, expected %0d", name, seen_quads, model_quads));
    if (seen_tested != model_tested || seen_passed != model_passed) begin
      fail($sformatf(
           "%s: perf samples tested %0d passed %0d, expected %0d %0d",
           name,
           seen_tested,
           seen_passed,
           model_tested,
           model_passed
           ));
    end
    $display("[%0d] %s: %0d requests, %0d writes, %0d results, %0d releases, %0d retires checked",
             cycle, name, total_requests, total_writes, total_results, total_releases,
             retires_done);
  endtask

  task automatic phase(string name, fmt_e phase_fmt, msaa_e phase_msaa, longint count, int rd_pct,
                       int rs_pct, int rq_pct, int same_pct);
    start_phase(phase_fmt, phase_msaa);
    rd_ready_pct = rd_pct;
    res_ready_pct = rs_pct;
    req_pct = rq_pct;
    same_addr_pct = same_pct;
    retire_enable = 1'b1;
    run_requests(count);
    drain_and_check(name);
  endtask

  // Reset with requests in flight, then check the datapath comes back empty
  task automatic reset_in_traffic();
    start_phase(FMT_D32F, MSAA_4X);
    rd_ready_pct = 80;
    res_ready_pct = 60;
    req_pct = 90;
    same_addr_pct = 40;
    retire_enable = 1'b0;
    run_requests(500);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    req_valid = 1'b0;
    tc_rd_data_valid = 1'b0;
    ctx_count_clear = '0;
    #20;
    if (res_valid || release_valid || tc_wr_valid || tc_rd_valid || ctx_count != '0 || !idle)
      fail("outputs active in reset");
    exp_writes.delete();
    exp_results.delete();
    exp_releases.delete();
    read_schedule.delete();
    pending_visible.delete();
    copy_memory();
    for (int c = 0; c < NumCtx; c++) model_count[c] = 0;
    model_tested = seen_tested;
    model_passed = seen_passed;
    model_quads  = seen_quads;
    retire_state = RET_NONE;
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    run_requests(1_000);
    drain_and_check("reset in traffic");
  endtask

  task automatic measure_rate();
    real rate;
    start_phase(FMT_D32F, MSAA_4X);
    rd_ready_pct = 100;
    res_ready_pct = 100;
    req_pct = 100;
    same_addr_pct = 60;
    retire_enable = 1'b1;
    run_requests(50);
    measuring = 1'b1;
    run_requests(4_000);
    measuring = 1'b0;
    rate = 32.0 * real'(measure_accepts) / real'(measure_valid_cycles);
    $display("sustained rate: %.2f samples per clock (%0d requests in %0d cycles with a request)",
             rate, measure_accepts, measure_valid_cycles);
    if (measure_accepts != measure_valid_cycles) fail("rate below 32 samples per clock");
    drain_and_check("rate");
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    tc_rd_ready = 1'b0;
    tc_rd_data_valid = 1'b0;
    tc_rd_data = '0;
    res_ready = 1'b0;
    ctx_count_clear = '0;
    retire_state = RET_NONE;
    retire_ctx = 0;
    for (int c = 0; c < NumCtx; c++) model_count[c] = 0;
    start_phase(FMT_D24, MSAA_4X);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    phase("d24 random", FMT_D24, MSAA_4X, 6_000, 80, 70, 85, 40);
    phase("d32f random", FMT_D32F, MSAA_2X, 6_000, 80, 70, 85, 40);
    phase("d32f heavy backpressure", FMT_D32F, MSAA_1X, 3_000, 40, 25, 95, 50);
    phase("d24 same word", FMT_D24, MSAA_4X, 3_000, 100, 100, 100, 80);
    phase("d32f full rate", FMT_D32F, MSAA_4X, 3_000, 100, 100, 100, 40);
    reset_in_traffic();
    measure_rate();

    $display(
        "requests %0d, writes %0d, results %0d, releases %0d, retires %0d, same-word pairs %0d",
        total_requests, total_writes, total_results, total_releases, retires_done,
        total_forward_pairs);
    $display("bubbles %0d, late quads %0d", total_bubbles, model_quads);
    if (total_bubbles == 0 || model_quads == 0) fail("scenario not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
