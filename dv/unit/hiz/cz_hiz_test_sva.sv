// Answer safety of every tile of the HiZ test pipeline, bound into cz_hiz_test.
module cz_hiz_test_sva
  import cz_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input surface_t                surface_i,
    input draw_ctx_t  [NumCtx-1:0] ctx_i,
    input logic                    lk_valid_i,
    input logic                    lk_ready_o,
    input tile_meta_t              lk_i,
    input logic                    rsv_valid_o,
    input logic                    rsv_ready_i,
    input rsv_req_t                rsv_o
);
  `include "cz_hiz_spec.svh"

  typedef struct packed {
    tile_meta_t tm;
    draw_ctx_t  ctx;
    logic       d32f;
  } seen_t;

  // Tiles in the pipeline in accept order, with the state they were accepted with
  seen_t seen[$];
  logic [32:0] draw_in, draw_st;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen.delete();
    end else begin
      if (rsv_valid_o && rsv_ready_i && seen.size() != 0) void'(seen.pop_front());
      if (lk_valid_i && lk_ready_o)
        seen.push_back('{lk_i, ctx_i[lk_i.tc.ctx], surface_i.fmt == FMT_D32F});
    end
  end

  // Own generator, so that the bench's random sequence is not disturbed
  function automatic logic [31:0] xorshift(logic [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  logic [31:0] rand_in_q = 32'h1234_5678;
  logic [31:0] rand_st_q = 32'h9E37_79B9;

  always_ff @(posedge clk_i) begin
    rand_in_q <= xorshift(rand_in_q);
    rand_st_q <= xorshift(rand_st_q);
  end

  assign draw_in = {1'b0, rand_in_q};
  assign draw_st = {1'b0, rand_st_q};

  // ===========================================================================
  // REFERENCE OF THE TILE AT THE OUTPUT
  // ===========================================================================
  // Lane depths of the tile's range against stored orders inside the
  // looked-up bounds: the four pairs of ends and one pair drawn anywhere.
  // Widenings of earlier tiles only widen the bounds, so a REJECT or ACCEPT
  // must hold against the looked-up bounds alone.
  localparam int unsigned Pairs = 5;

  seen_t head;
  logic head_valid;
  depth_state_t state;
  logic [31:0] range_min, range_max, clamp_min, clamp_max, rmin, rmax, lo, hi;
  logic [Pairs-1:0][31:0] incoming, stored;
  logic [Pairs-1:0] usable_pair, passes;
  logic [32:0] span;
  logic unusable, guard;
  logic any_pass, any_fail;
  hiz_ans_e table_answer;

  always_comb begin
    head_valid = (seen.size() != 0);
    head = head_valid ? seen[0] : '0;
    state = head.ctx.state;
    range_min = spec_depth(head.tm.tc.tile.zmin, head.d32f);
    range_max = spec_depth(head.tm.tc.tile.zmax, head.d32f);
    clamp_min = spec_depth(state.clamp_min, head.d32f);
    clamp_max = spec_depth(state.clamp_max, head.d32f);
    rmin = state.clamp_enable ? spec_clamp(range_min, clamp_min, clamp_max) : range_min;
    rmax = state.clamp_enable ? spec_clamp(range_max, clamp_min, clamp_max) : range_max;
    lo = spec_lo(head.tm.entry.zmin, head.d32f);
    hi = spec_hi(head.tm.entry.zmax, head.d32f);
    unusable = head.tm.tc.tile.range_unusable || (range_min > range_max);
    guard = spec_guard(state, head.tm.tc.tile.back_facing);
    table_answer = spec_table(state.depth_func, rmin, rmax, lo, hi);

    incoming[0] = range_min;
    stored[0] = lo;
    incoming[1] = range_min;
    stored[1] = hi;
    incoming[2] = range_max;
    stored[2] = lo;
    incoming[3] = range_max;
    stored[3] = hi;
    span = {1'b0, range_max} - {1'b0, range_min} + 33'd1;
    incoming[4] = (range_max < range_min) ? range_min : 32'({1'b0, range_min} + draw_in % span);
    span = {1'b0, hi} - {1'b0, lo} + 33'd1;
    stored[4] = (hi < lo) ? lo : 32'({1'b0, lo} + draw_st % span);

    any_pass = 1'b0;
    any_fail = 1'b0;
    for (int p = 0; p < Pairs; p++) begin
      // The drawn order stands for a lane value, which is canonicalized again
      incoming[p] = spec_depth(
        head.d32f ? (incoming[p][31] ? {1'b0, incoming[p][30:0]} : ~incoming[p]) : incoming[p],
        head.d32f
      );
      usable_pair[p] = (incoming[p] >= range_min) && (incoming[p] <= range_max)
          && (stored[p] >= lo) && (stored[p] <= hi) && spec_storable(stored[p], head.d32f);
      if (state.clamp_enable) incoming[p] = spec_clamp(incoming[p], clamp_min, clamp_max);
      passes[p] = spec_pass(state.depth_func, incoming[p], stored[p]);
      any_pass |= usable_pair[p] && passes[p];
      any_fail |= usable_pair[p] && !passes[p];
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  logic tile_out;
  assign tile_out = rsv_valid_o && head_valid && !head.tm.tc.tile.end_of_draw;

  hiz_sva_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsv_valid_o |-> head_valid && rsv_o.tc == head.tm.tc)
  else $error("%m: reservation request out of tile order");

  hiz_sva_reject_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_out && rsv_o.answer == HIZ_REJECT |-> !any_pass)
  else $error("%m: REJECT with a passing depth (pairs %b of %b)", passes, usable_pair);

  hiz_sva_accept_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_out && rsv_o.answer == HIZ_ACCEPT |-> !any_fail)
  else $error("%m: ACCEPT with a failing depth (pairs %b of %b)", passes, usable_pair);

  hiz_sva_reject_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_out && rsv_o.answer == HIZ_REJECT |-> table_answer == HIZ_REJECT && !guard && !unusable
        && !head.ctx.depth_export)
  else $error("%m: REJECT the answer table does not give");

  hiz_sva_accept_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_out && rsv_o.answer == HIZ_ACCEPT |-> table_answer == HIZ_ACCEPT && !unusable
        && !head.ctx.depth_export)
  else $error("%m: ACCEPT the answer table does not give");

  hiz_sva_reject_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_out && rsv_o.answer == HIZ_REJECT && usable_pair[4]);
  hiz_sva_accept_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_out && rsv_o.answer == HIZ_ACCEPT && usable_pair[4]);

endmodule

bind cz_hiz_test cz_hiz_test_sva u_answer_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .surface_i  (surface_i),
    .ctx_i      (ctx_i),
    .lk_valid_i (lk_valid_i),
    .lk_ready_o (lk_ready_o),
    .lk_i       (lk_i),
    .rsv_valid_o(rsv_valid_o),
    .rsv_ready_i(rsv_ready_i),
    .rsv_o      (rsv_o)
);
