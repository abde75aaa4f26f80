// Shadowed draw contexts and their retire counting.
module cz_cmd_ctx
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation from the decoder
    input logic      alloc_valid_i,
    input ctx_t      alloc_index_i,
    input draw_ctx_t alloc_ctx_i,

    // End-of-draw beat taken at the tile port
    input logic close_valid_i,
    input ctx_t close_index_i,

    // Commit and release events
    input logic          tile_commit_valid_i,
    input ctx_t          tile_commit_ctx_i,
    input logic          eod_valid_i,
    input ctx_t          eod_ctx_i,
    input logic          release_valid_i,
    input tile_release_t release_i,

    // Passed-sample counts
    input  logic [NumCtx-1:0][CtxCountWidth-1:0] ctx_count_i,
    output logic [NumCtx-1:0]                    ctx_count_clear_o,

    // Context state
    output draw_ctx_t [NumCtx-1:0] ctx_o,
    output logic      [NumCtx-1:0] open_o,
    output logic                   free_valid_o,
    output ctx_t                   free_index_o,
    output logic                   busy_o,

    // Retired context toward the query slots
    output logic                     retire_valid_o,
    output logic [NumQuerySlots-1:0] retire_mask_o,
    output logic [CtxCountWidth-1:0] retire_count_o
);
  `include "cz_assert.svh"

  localparam int unsigned PendWidth = 12;  // tiles between commit and release

  draw_ctx_t [NumCtx-1:0] ctx_d, ctx_q;
  logic [NumCtx-1:0] open_d, open_q;
  logic [NumCtx-1:0] eod_d, eod_q;
  logic [NumCtx-1:0] retiring_d, retiring_q;
  logic [NumCtx-1:0][PendWidth-1:0] pend_d, pend_q;

  logic [NumCtx-1:0] done;
  logic pick_valid;
  ctx_t pick_index;
  logic pick_valid_d, pick_valid_q;
  ctx_t pick_index_d, pick_index_q;
  logic retire_valid_d, retire_valid_q;
  logic [NumQuerySlots-1:0] retire_mask_d, retire_mask_q;
  logic [CtxCountWidth-1:0] retire_count_d, retire_count_q;

  // RETIRE SELECT
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      done[c] = ctx_q[c].valid && eod_q[c] && (pend_q[c] == '0) && !retiring_q[c];
    end
    pick_valid = 1'b0;
    pick_index = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (done[c]) begin
        pick_valid = 1'b1;
        pick_index = ctx_t'(c);
      end
    end
  end

  // One context retires per clock. The count is sampled in the clock of the
  // clear pulse, so it holds every release that came at least one clock earlier.
  assign pick_valid_d = pick_valid;
  assign pick_index_d = pick_index;

  always_comb begin
    ctx_count_clear_o = '0;
    if (pick_valid_q) ctx_count_clear_o[pick_index_q] = 1'b1;
    retire_valid_d = pick_valid_q;
    retire_mask_d  = pick_valid_q ? ctx_q[pick_index_q].query_mask : '0;
    retire_count_d = pick_valid_q ? ctx_count_i[pick_index_q] : '0;
  end

  // CONTEXT TABLE
  always_comb begin
    ctx_d = ctx_q;
    open_d = open_q;
    eod_d = eod_q;
    retiring_d = retiring_q;
    pend_d = pend_q;

    for (int c = 0; c < NumCtx; c++) begin
      if (tile_commit_valid_i && (tile_commit_ctx_i == ctx_t'(c))) pend_d[c] = pend_d[c] + 1'b1;
      if (release_valid_i && (release_i.ctx == ctx_t'(c))) pend_d[c] = pend_d[c] - 1'b1;
      if (eod_valid_i && (eod_ctx_i == ctx_t'(c))) eod_d[c] = 1'b1;
      if (close_valid_i && (close_index_i == ctx_t'(c))) open_d[c] = 1'b0;
    end

    if (pick_valid) retiring_d[pick_index] = 1'b1;
    if (pick_valid_q) begin
      ctx_d[pick_index_q].valid = 1'b0;
      retiring_d[pick_index_q]  = 1'b0;
    end

    if (alloc_valid_i) begin
      ctx_d[alloc_index_i] = alloc_ctx_i;
      ctx_d[alloc_index_i].valid = 1'b1;
      open_d[alloc_index_i] = 1'b1;
      eod_d[alloc_index_i] = 1'b0;
      pend_d[alloc_index_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      open_q <= '0;
      eod_q <= '0;
      retiring_q <= '0;
      pend_q <= '0;
      pick_valid_q <= 1'b0;
      pick_index_q <= '0;
      retire_valid_q <= 1'b0;
      retire_mask_q <= '0;
      retire_count_q <= '0;
    end else begin
      ctx_q <= ctx_d;
      open_q <= open_d;
      eod_q <= eod_d;
      retiring_q <= retiring_d;
      pend_q <= pend_d;
      pick_valid_q <= pick_valid_d;
      pick_index_q <= pick_index_d;
      retire_valid_q <= retire_valid_d;
      retire_mask_q <= retire_mask_d;
      retire_count_q <= retire_count_d;
    end
  end

  // FREE CONTEXT
  always_comb begin
    free_valid_o = 1'b0;
    free_index_o = '0;
    busy_o = 1'b0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (!ctx_q[c].valid) begin
        free_valid_o = 1'b1;
        free_index_o = ctx_t'(c);
      end
    end
    for (int c = 0; c < NumCtx; c++) busy_o = busy_o || ctx_q[c].valid;
  end

  assign ctx_o = ctx_q;
  assign open_o = open_q;
  assign retire_valid_o = retire_valid_q;
  assign retire_mask_o = retire_mask_q;
  assign retire_count_o = retire_count_q;

  // The slot of a release only matters to the tile cache.
  logic unused_release_slot;
  assign unused_release_slot = ^release_i.slot;

  // CHECKS
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx_checks
    `CZ_ASSERT(ctx_commit_needs_valid,
               tile_commit_valid_i && (tile_commit_ctx_i == ctx_t'(c)) |-> ctx_q[c].valid)
    `CZ_ASSERT(ctx_commit_before_eod,
               tile_commit_valid_i && (tile_commit_ctx_i == ctx_t'(c)) |-> !eod_q[c])
    `CZ_ASSERT(
        ctx_eod_after_close,
        eod_valid_i && (eod_ctx_i == ctx_t'(c)) |-> ctx_q[c].valid && !open_q[c] && !eod_q[c])
    `CZ_ASSERT(ctx_release_needs_tile,
               release_valid_i && (release_i.ctx == ctx_t'(c)) |-> ctx_q[c].valid
               && ((pend_q[c] != '0) || (tile_commit_valid_i && (tile_commit_ctx_i == ctx_t'(c)))))
    `CZ_ASSERT(ctx_pend_no_wrap, pend_q[c] != '1)
    `CZ_ASSERT(ctx_open_needs_valid, open_q[c] |-> ctx_q[c].valid)
  end
  `CZ_ASSERT(ctx_alloc_free, alloc_valid_i |-> !ctx_q[alloc_index_i].valid)
  `CZ_ASSERT(ctx_close_open, close_valid_i |-> open_q[close_index_i])
  `CZ_ASSERT(ctx_retire_onehot, $onehot0(ctx_count_clear_o))
  `CZ_ASSERT_KNOWN(ctx_clear_known, ctx_count_clear_o)
  `CZ_COVER(ctx_cover_all_busy, !free_valid_o)
  `CZ_COVER(ctx_cover_two_done, $countones(done) > 1)

endmodule
