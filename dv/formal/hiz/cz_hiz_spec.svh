// HIZ TEST RULES
// Canonical value, order, clamp and compare of the depth-values section, and
// the answer table of the hierarchical-Z section, written from the
// specification for the proof harness and the simulation checker.

function automatic logic [31:0] spec_canon(logic [31:0] value, logic d32f);
  if (!d32f) return {8'h00, value[23:0]};
  if (value[30:23] == 8'hFF && value[22:0] != 23'd0) return 32'd0;
  if (value == 32'h8000_0000) return 32'd0;
  return value;
endfunction

function automatic logic [31:0] spec_order(logic [31:0] value, logic d32f);
  if (!d32f) return value;
  if (value[31]) return ~value;
  return {1'b1, value[30:0]};
endfunction

function automatic logic [31:0] spec_depth(logic [31:0] value, logic d32f);
  return spec_order(spec_canon(value, d32f), d32f);
endfunction

// An order that a stored sample can have
function automatic logic spec_storable(logic [31:0] order, logic d32f);
  logic [31:0] value;
  if (!d32f) return order[31:24] == 8'h00;
  value = order[31] ? {1'b0, order[30:0]} : ~order;
  return spec_canon(value, d32f) == value;
endfunction

function automatic logic [31:0] spec_clamp(logic [31:0] order, logic [31:0] clamp_min,
                                           logic [31:0] clamp_max);
  logic [31:0] raised;
  raised = (order < clamp_min) ? clamp_min : order;
  return (raised > clamp_max) ? clamp_max : raised;
endfunction

function automatic logic [31:0] spec_lo(logic [23:0] bound, logic d32f);
  return d32f ? {bound, 8'h00} : {8'h00, bound};
endfunction

function automatic logic [31:0] spec_hi(logic [23:0] bound, logic d32f);
  return d32f ? {bound, 8'hFF} : {8'h00, bound};
endfunction

function automatic logic spec_pass(cmp_e func, logic [31:0] incoming, logic [31:0] stored);
  case (func)
    CMP_NEVER:    return 1'b0;
    CMP_LESS:     return incoming < stored;
    CMP_EQUAL:    return incoming == stored;
    CMP_LEQUAL:   return incoming <= stored;
    CMP_GREATER:  return incoming > stored;
    CMP_NOTEQUAL: return incoming != stored;
    CMP_GEQUAL:   return incoming >= stored;
    default:      return 1'b1;
  endcase
endfunction

// Answer table, FINE when neither or both columns hold
function automatic hiz_ans_e spec_table(cmp_e func, logic [31:0] rmin, logic [31:0] rmax,
                                        logic [31:0] lo, logic [31:0] hi);
  logic reject, accept;
  case (func)
    CMP_NEVER: begin
      reject = 1'b1;
      accept = 1'b0;
    end
    CMP_LESS: begin
      reject = rmin >= hi;
      accept = rmax < lo;
    end
    CMP_LEQUAL: begin
      reject = rmin > hi;
      accept = rmax <= lo;
    end
    CMP_GREATER: begin
      reject = rmax <= lo;
      accept = rmin > hi;
    end
    CMP_GEQUAL: begin
      reject = rmax < lo;
      accept = rmin >= hi;
    end
    CMP_EQUAL: begin
      reject = (rmax < lo) || (rmin > hi);
      accept = 1'b0;
    end
    CMP_NOTEQUAL: begin
      reject = 1'b0;
      accept = (rmax < lo) || (rmin > hi);
    end
    default: begin
      reject = 1'b0;
      accept = 1'b1;
    end
  endcase
  if (reject && !accept) return HIZ_REJECT;
  if (accept && !reject) return HIZ_ACCEPT;
  return HIZ_FINE;
endfunction

// Stencil guard: rejected samples would still change stencil
function automatic logic spec_guard(depth_state_t state, logic back_facing);
  stencil_face_t face;
  face = back_facing ? state.back : state.front;
  return state.stencil_enable && (face.write_mask != 8'd0)
      && ((face.fail_op != SOP_KEEP) || (face.zfail_op != SOP_KEEP));
endfunction
