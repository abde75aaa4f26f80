// Passed-sample counters per context, perf strobes and tile release.
module cz_ds_count
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request leaving the write stage
    input logic valid_i,
    input ctx_t ctx_i,
    input slot_t slot_i,
    input logic release_tile_i,
    input logic quad_i,  // late quad, not a bubble
    input smask_t coverage_i,
    input smask_t pass_mask_i,

    output logic [NumCtx-1:0][CtxCountWidth-1:0] ctx_count_o,
    input  logic [NumCtx-1:0]                    ctx_count_clear_i,

    output logic [5:0] samples_tested_o,
    output logic [5:0] samples_passed_o,
    output logic       quad_late_o,

    output logic          release_valid_o,
    output tile_release_t release_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned SampleCountWidth = $clog2(PktSamples + 1);

  function automatic logic [SampleCountWidth-1:0] popcount(smask_t mask);
    logic [SampleCountWidth-1:0] sum = '0;
    for (int i = 0; i < PktSamples; i++) sum += SampleCountWidth'(mask[i]);
    return sum;
  endfunction

  // POPULATION COUNT STAGE
  logic add_valid_d, add_valid_q;
  ctx_t  add_ctx_q;
  slot_t add_slot_q;
  logic  add_release_q;
  logic [SampleCountWidth-1:0] tested_d, tested_q;
  logic [SampleCountWidth-1:0] passed_d, passed_q;
  logic quad_q;

  assign add_valid_d = valid_i;
  assign tested_d = valid_i ? popcount(coverage_i) : '0;
  assign passed_d = valid_i ? popcount(pass_mask_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
      tested_q    <= '0;
      passed_q    <= '0;
      quad_q      <= 1'b0;
    end else begin
      add_valid_q <= add_valid_d;
      tested_q    <= tested_d;
      passed_q    <= passed_d;
      quad_q      <= valid_i && quad_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      add_ctx_q     <= ctx_i;
      add_slot_q    <= slot_i;
      add_release_q <= release_tile_i;
    end
  end

  assign samples_tested_o = tested_q;
  assign samples_passed_o = passed_q;
  assign quad_late_o = quad_q;

  // CONTEXT COUNTERS
  logic [NumCtx-1:0][CtxCountWidth-1:0] count_d, count_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      count_d[c] = count_q[c];
      if (ctx_count_clear_i[c]) begin
        count_d[c] = '0;
      end else if (add_valid_q && (add_ctx_q == ctx_t'(c))) begin
        count_d[c] = count_q[c] + CtxCountWidth'(passed_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign ctx_count_o = count_q;

  // RELEASE
  // Pulsed in the cycle the counter already holds the request, because the
  // context can be freed and its count taken in that same cycle.
  logic release_valid_d, release_valid_q;
  tile_release_t release_q;

  assign release_valid_d = add_valid_q && add_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= release_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_valid_d) release_q <= '{slot: add_slot_q, ctx: add_ctx_q};
  end

  assign release_valid_o = release_valid_q;
  assign release_o = release_q;

  assign idle_o = !add_valid_q && !release_valid_q;

  // CHECKS
  `CZ_ASSERT(count_clear_not_adding, add_valid_q |-> !ctx_count_clear_i[add_ctx_q])
  `CZ_ASSERT(count_passed_le_tested, passed_q <= tested_q)
  `CZ_ASSERT_KNOWN(count_release_known, release_valid_o)
  `CZ_ASSERT_KNOWN(count_release_payload_known, release_valid_o ? release_o : '0)
  `CZ_COVER(count_clear_other_add, add_valid_q && (ctx_count_clear_i != '0))

endmodule
