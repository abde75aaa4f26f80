// One tile through the HiZ test pipeline against the specification's answer rules.
module cz_hiz_test_formal
  import cz_pkg::*;
#(
    parameter int unsigned FwdEntries = 2,
    parameter int unsigned AnswerBy   = 9   // clocks from reset to the answer, at most
) (
    input logic                    clk_i,
    input surface_t                surface_i,
    input draw_ctx_t  [NumCtx-1:0] ctx_i,
    input tile_meta_t              lk_i,
    input logic                    rsv_ready_i,
    input logic       [      31:0] depth_i,      // any incoming lane depth
    input logic       [      31:0] stored_i      // any stored order
);
  `include "cz_hiz_spec.svh"

  localparam int unsigned FwdIdWidth = $clog2(FwdEntries);

  logic rst_ni;
  logic init_q = 1'b1;
  logic taken_q = 1'b0;
  logic checked_q = 1'b0;
  logic [3:0] cycle_q = '0;
  tile_meta_t tile_q;
  surface_t surface_q;
  draw_ctx_t [NumCtx-1:0] ctx_q;

  logic lk_valid, lk_ready;
  logic rsv_valid;
  rsv_req_t rsv;
  logic unused_fwd, unused_idle;
  logic [FwdIdWidth-1:0] unused_fwd_id;

  // ===========================================================================
  // RESET AND STIMULUS
  // ===========================================================================
  // Reset is held for the first cycle only. The draw state and the surface
  // stay as they were while the tile is in the pipeline.
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    surface_q <= surface_i;
    ctx_q <= ctx_i;
    if (cycle_q != 4'hF) cycle_q <= cycle_q + 1'b1;
  end

  assign rst_ni   = !init_q;
  assign lk_valid = rst_ni && !taken_q;

  always_comb begin
    if (!init_q) begin
      assume (surface_i == surface_q);
      assume (ctx_i == ctx_q);
    end
  end

  cz_hiz_test #(
      .FwdEntries(FwdEntries)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .surface_i      (surface_i),
      .ctx_i          (ctx_i),
      .lk_valid_i     (lk_valid),
      .lk_ready_o     (lk_ready),
      .lk_i           (lk_i),
      .rsv_valid_o    (rsv_valid),
      .rsv_ready_i    (rsv_ready_i),
      .rsv_o          (rsv),
      .rsv_fwd_o      (unused_fwd),
      .rsv_fwd_id_o   (unused_fwd_id),
      .release_valid_i(1'b0),
      .release_id_i   ('0),
      .idle_o         (unused_idle)
  );

  always_ff @(posedge clk_i) begin
    if (lk_valid && lk_ready) begin
      taken_q <= 1'b1;
      tile_q  <= lk_i;
    end
    if (rsv_valid) checked_q <= 1'b1;
  end

  // ===========================================================================
  // REFERENCE
  // ===========================================================================
  logic d32f;
  tile_t tile;
  depth_state_t state;
  logic [31:0] range_min, range_max, clamp_min, clamp_max, rmin, rmax, lo, hi;
  logic unusable;
  hiz_ans_e expected;
  logic [31:0] incoming, stored;
  logic in_range, in_bounds, passes;

  always_comb begin
    d32f = (surface_q.fmt == FMT_D32F);
    tile = tile_q.tc.tile;
    state = ctx_q[tile_q.tc.ctx].state;

    range_min = spec_depth(tile.zmin, d32f);
    range_max = spec_depth(tile.zmax, d32f);
    clamp_min = spec_depth(state.clamp_min, d32f);
    clamp_max = spec_depth(state.clamp_max, d32f);
    rmin = state.clamp_enable ? spec_clamp(range_min, clamp_min, clamp_max) : range_min;
    rmax = state.clamp_enable ? spec_clamp(range_max, clamp_min, clamp_max) : range_max;
    lo = spec_lo(tile_q.entry.zmin, d32f);
    hi = spec_hi(tile_q.entry.zmax, d32f);

    unusable = tile.range_unusable || (range_min > range_max);
    expected = spec_table(state.depth_func, rmin, rmax, lo, hi);
    if (unusable || ctx_q[tile_q.tc.ctx].depth_export) expected = HIZ_FINE;
    if (expected == HIZ_REJECT && spec_guard(state, tile.back_facing)) expected = HIZ_FINE;

    // Any lane depth the rasterizer may send for the tile, clamped, against
    // any stored sample the bounds bracket
    incoming = spec_depth(depth_i, d32f);
    in_range = tile.range_unusable || ((incoming >= range_min) && (incoming <= range_max));
    if (state.clamp_enable) incoming = spec_clamp(incoming, clamp_min, clamp_max);
    stored = stored_i;
    in_bounds = (stored >= lo) && (stored <= hi) && spec_storable(stored, d32f);
    passes = spec_pass(state.depth_func, incoming, stored);
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  logic check;
  assign check = rsv_valid && !checked_q;

  always_ff @(posedge clk_i) begin
    if (check && tile.end_of_draw) assert (rsv.answer == HIZ_REJECT);
    if (check && !tile.end_of_draw) begin
      assert (rsv.answer == expected);
      assert (!(rsv.answer == HIZ_REJECT && in_range && in_bounds && passes));
      assert (!(rsv.answer == HIZ_ACCEPT && in_range && in_bounds && !passes));
    end
    assert (checked_q || cycle_q < 4'(AnswerBy));
  end

  // ===========================================================================
  // COVER
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (check && !tile.end_of_draw) begin
      cover (d32f && rsv.answer == HIZ_REJECT && state.clamp_enable);
      cover (d32f && rsv.answer == HIZ_ACCEPT && state.clamp_enable);
      cover (!d32f && rsv.answer == HIZ_REJECT);
      cover (!d32f && rsv.answer == HIZ_ACCEPT);
      cover (d32f && rsv.answer == HIZ_ACCEPT && tile.zmin == 32'h8000_0000);
      cover (d32f && rsv.answer == HIZ_REJECT && tile.zmax[30:23] == 8'hFF && tile.zmax[22:0] != '0);
      cover (state.clamp_enable && clamp_min > clamp_max && rsv.answer == HIZ_REJECT);
    end
  end

endmodule
