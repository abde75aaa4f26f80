// One sample lane of the fine depth-stencil test with its result register.
module cz_ds_lane
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request in the test stage
    input logic          valid_i,
    input logic          covered_i,
    input logic          force_pass_i,
    input logic          use_stencil_i,
    input cmp_e          depth_func_i,
    input logic          depth_write_i,
    input logic          bounds_enable_i,
    input depth_t        bounds_min_i,     // order
    input depth_t        bounds_max_i,     // order
    input stencil_face_t face_i,
    input depth_t        incoming_i,       // clamped order

    // Stored sample
    input logic     fwd_depth_i,      // take depth from own result register
    input logic     fwd_stencil_i,    // take stencil from own result register
    input depth_t   stored_depth_i,   // order
    input stencil_t stored_stencil_i,

    // Result register
    output depth_t   depth_o,    // order
    output stencil_t stencil_o,
    output logic     pass_o,
    output logic     write_o     // lane has a depth or stencil write enable
);
  `include "cz_assert.svh"

  localparam stencil_t StencilMax = '1;

  // Each arm assigns the result rather than returning, because Verilator
  // counts no coverage for a case item that ends in a return.
  function automatic logic compare(cmp_e func, logic less, logic equal);
    logic pass;
    unique case (func)
      CMP_NEVER:    pass = 1'b0;
      CMP_LESS:     pass = less;
      CMP_EQUAL:    pass = equal;
      CMP_LEQUAL:   pass = less || equal;
      CMP_GREATER:  pass = !less && !equal;
      CMP_NOTEQUAL: pass = !equal;
      CMP_GEQUAL:   pass = !less;
      default:      pass = 1'b1;
    endcase
    return pass;
  endfunction

  depth_t depth_d, depth_q;
  stencil_t stencil_d, stencil_q;
  logic pass_d, pass_q;
  logic write_d, write_q;

  depth_t stored_depth;
  stencil_t stored_stencil;
  logic bounds_pass;
  logic depth_pass;
  logic stencil_pass;
  logic depth_we;
  logic stencil_we;
  stencil_op_e op;
  stencil_t op_value;
  stencil_t ref_masked;
  stencil_t stored_masked;

  // STORED SAMPLE
  // The younger of two back-to-back requests to one word takes the older
  // result straight from the result register, so this mux sits in the loop.
  assign stored_depth = fwd_depth_i ? depth_q : stored_depth_i;
  assign stored_stencil = fwd_stencil_i ? stencil_q : stored_stencil_i;

  // TESTS
  assign bounds_pass = !bounds_enable_i ||
      ((stored_depth >= bounds_min_i) && (stored_depth <= bounds_max_i));

  assign ref_masked = face_i.ref_value & face_i.read_mask;
  assign stored_masked = stored_stencil & face_i.read_mask;
  assign stencil_pass = !use_stencil_i || compare(
      face_i.func, ref_masked < stored_masked, ref_masked == stored_masked
  );

  assign depth_pass = force_pass_i || compare(
      depth_func_i, incoming_i < stored_depth, incoming_i == stored_depth
  );

  // STENCIL OPERATION
  always_comb begin
    if (!stencil_pass) op = face_i.fail_op;
    else if (!depth_pass) op = face_i.zfail_op;
    else op = face_i.pass_op;

    unique case (op)
      SOP_KEEP:      op_value = stored_stencil;
      SOP_ZERO:      op_value = '0;
      SOP_REPLACE:   op_value = face_i.ref_value;
      SOP_INCR_SAT:  op_value = (stored_stencil == StencilMax) ? StencilMax : stored_stencil + 1'b1;
      SOP_DECR_SAT:  op_value = (stored_stencil == '0) ? '0 : stored_stencil - 1'b1;
      SOP_INVERT:    op_value = ~stored_stencil;
      SOP_INCR_WRAP: op_value = stored_stencil + 1'b1;
      default:       op_value = stored_stencil - 1'b1;
    endcase
  end

  // MERGE
  assign stencil_we = covered_i && bounds_pass && use_stencil_i && (op != SOP_KEEP) &&
      (face_i.write_mask != '0);
  assign depth_we = covered_i && bounds_pass && stencil_pass && depth_pass && depth_write_i;

  assign depth_d = depth_we ? incoming_i : stored_depth;
  assign stencil_d = stencil_we ?
      ((stored_stencil & ~face_i.write_mask) | (op_value & face_i.write_mask)) : stored_stencil;
  assign pass_d = covered_i && bounds_pass && stencil_pass && depth_pass;
  assign write_d = depth_we || stencil_we;

  // RESULT REGISTER
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      depth_q   <= depth_d;
      stencil_q <= stencil_d;
      pass_q    <= pass_d;
      write_q   <= write_d;
    end
  end

  assign depth_o = depth_q;
  assign stencil_o = stencil_q;
  assign pass_o = pass_q;
  assign write_o = write_q;

  // CHECKS
  `CZ_ASSERT(lane_pass_covered, valid_i && pass_d |-> covered_i)
  `CZ_ASSERT(lane_uncovered_keeps, valid_i && !covered_i |-> !write_d)
  `CZ_ASSERT(lane_bounds_fail_keeps, valid_i && !bounds_pass |-> !write_d && !pass_d)
  `CZ_ASSERT_KNOWN(lane_result_known, valid_i ? {pass_d, write_d} : 2'b00)
  `CZ_COVER(lane_stencil_wrap,
            valid_i && stencil_we && (op == SOP_INCR_WRAP) && (stored_stencil == StencilMax))

endmodule
