// Tile cache state history: write-back records, reservation overrides and the lookup limit.
module cz_tile_hist
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter  int unsigned Depth      = HistDepth,
    parameter  int unsigned StampWidth = HistStampWidth,
    localparam int unsigned IdxWidth   = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         push_i,
    input  tile_index_t                  push_tile_i,
    input  block_mask_t                  push_blocks_i,
    input  logic                         push_sten_i,
    output logic          [IdxWidth-1:0] push_index_o,
    input  logic                         set_i,
    input  logic          [IdxWidth-1:0] set_index_i,
    input  block_states_t                set_states_i,
    input  logic                         retire_i,       // update of a job that writes accepted
    input  logic                         drop_i,

    input  logic                           lk_check_i,
    input  tile_index_t                    lk_tile_i,
    // Read only by the coverage check
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [StampWidth-1:0] lk_stamp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output block_mask_t                    lk_ovr_blocks_o,
    output block_states_t                  lk_ovr_states_o,
    output logic                           lk_ovr_sten_o,

    input  logic                  leave_i,    // a request left the reservation stage
    input  logic                  fence_i,    // maintenance requested or running
    input  logic [StampWidth-1:0] lookups_i,  // lookups taken by the metadata cache
    output logic [StampWidth-1:0] stamp_o,
    output logic [StampWidth-1:0] limit_o,
    output logic                  quiet_o,    // no lookup can be taken
    output logic                  idle_o
);
  `include "cz_assert.svh"

  typedef logic [StampWidth-1:0] stamp_t;

  // Order of two wrapping counts that are less than half the range apart
  function automatic logic before_eq(stamp_t a, stamp_t b);
    stamp_t diff;
    diff = b - a;
    return !diff[StampWidth-1];
  endfunction

  typedef struct packed {
    tile_index_t tile;
    block_mask_t blocks;
    block_states_t states;
    logic sten;
  } hist_t;

  // ===========================================================================
  // RING
  // ===========================================================================
  // A push takes its blocks out of older records of the tile, so each block
  // of a tile has at most one record. The states arrive when the job's
  // encoding ends, which is before its update.
  hist_t [Depth-1:0] hist_q, hist_d;
  logic [Depth-1:0] hist_valid_q, hist_valid_d;
  logic [IdxWidth-1:0] hist_ptr_q;

  assign push_index_o = hist_ptr_q;

  always_comb begin
    hist_valid_d = hist_valid_q;
    hist_d = hist_q;
    if (set_i) hist_d[set_index_i].states = set_states_i;
    if (push_i) begin
      for (int unsigned h = 0; h < Depth; h++) begin
        if (hist_q[h].tile == push_tile_i) hist_d[h].blocks = hist_q[h].blocks & ~push_blocks_i;
      end
      hist_valid_d[hist_ptr_q] = 1'b1;
      hist_d[hist_ptr_q] = '{
          tile: push_tile_i,
          blocks: push_blocks_i,
          states: '0,
          sten: push_sten_i
      };
    end
    if (drop_i) hist_valid_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      hist_ptr_q   <= '0;
    end else begin
      hist_valid_q <= hist_valid_d;
      if (push_i) hist_ptr_q <= (hist_ptr_q == IdxWidth'(Depth - 1)) ? '0 : hist_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    hist_q <= hist_d;
  end

  // ===========================================================================
  // RESERVATION OVERRIDES
  // ===========================================================================
  always_comb begin
    lk_ovr_blocks_o = '0;
    lk_ovr_states_o = '0;
    lk_ovr_sten_o   = 1'b0;
    for (int unsigned h = 0; h < Depth; h++) begin
      if (hist_valid_q[h] && (hist_q[h].tile == lk_tile_i)) begin
        lk_ovr_blocks_o = lk_ovr_blocks_o | hist_q[h].blocks;
        lk_ovr_sten_o   = lk_ovr_sten_o | hist_q[h].sten;
        for (int unsigned s = 0; s < MaxBlocks; s++) begin
          if (hist_q[h].blocks[s]) lk_ovr_states_o[s] = lk_ovr_states_o[s] | hist_q[h].states[s];
        end
      end
    end
  end

  // ===========================================================================
  // LOOKUP LIMIT
  // ===========================================================================
  // Records are numbered in push order, which is also the order of their
  // updates. A lookup is stamped with the count of updates accepted, so it
  // can need every record from its stamp on. Until it reaches the
  // reservation stage, only the requests ahead of it can push records, one
  // victim each. The lookup numbered n (from zero) is therefore covered when
  //   (pushed - retired) + (n - left) <= Depth,
  // and the limit is the largest such n. It is registered, so it is made one
  // smaller to hold for a push in the clock it takes to arrive. Maintenance
  // walks push without that bound, so no lookup is taken from the clock
  // after a request for maintenance until the walk ends.
  stamp_t pushed_q;  // records pushed
  stamp_t retired_q;  // their updates accepted
  stamp_t left_q;  // requests that left the reservation stage
  stamp_t limit_q, limit_d;
  logic [1:0] fence_q;

  always_comb begin
    limit_d = left_q + stamp_t'(Depth - 1) - (pushed_q - retired_q);
    if (fence_i) limit_d = left_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q  <= '0;
      retired_q <= '0;
      left_q    <= '0;
      limit_q   <= stamp_t'(Depth - 1);
      fence_q   <= '0;
    end else begin
      if (push_i) pushed_q <= pushed_q + 1'b1;
      if (retire_i) retired_q <= retired_q + 1'b1;
      if (leave_i) left_q <= left_q + 1'b1;
      limit_q <= limit_d;
      fence_q <= {fence_q[0], fence_i};
    end
  end

  assign stamp_o = retired_q;
  assign limit_o = limit_q;

  // The closed limit reaches the metadata cache's registered check a clock
  // later, so no lookup is taken from two clocks into the fence
  assign quiet_o = (fence_q == 2'b11);

  // The limit has followed the last change, so the clock may stop. The
  // limit leaves reset at its value for empty counts, so the history is idle
  // from the first clock after reset.
  assign idle_o  = (limit_q == limit_d) && (fence_q == '0);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(retire_after_push, retire_i |-> pushed_q != retired_q)
  `CZ_ASSERT(left_after_lookup, leave_i |-> lookups_i != left_q)
  `CZ_ASSERT(push_not_dropped, !(push_i && drop_i))
  `CZ_ASSERT(records_outstanding, before_eq(retired_q, pushed_q))
  `CZ_ASSERT(lookups_in_flight, before_eq(left_q, lookups_i))
  // Maintenance is requested only once every lookup has left the stage, so
  // quiet_o does not wait for the lookup count
  `CZ_ASSERT(fence_no_lookup, fence_q == 2'b11 |-> lookups_i == left_q)

`ifndef SYNTHESIS
  // ===========================================================================
  // COVERAGE OF THE LOOKUP STAMP
  // ===========================================================================
  // The ring holds the records numbered from base on. A reservation compare
  // must find every record from its lookup's stamp on.
  stamp_t base_q;
  stamp_t lookup_age;
  int unsigned lookup_age_max_q;

  assign lookup_age = pushed_q - lk_stamp_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      lookup_age_max_q <= 0;
    end else begin
      if (drop_i) base_q <= pushed_q;
      else if (push_i && (pushed_q - base_q == stamp_t'(Depth))) base_q <= base_q + 1'b1;
      if (lk_check_i && 32'(lookup_age) > lookup_age_max_q) lookup_age_max_q <= 32'(lookup_age);
    end
  end

  `CZ_ASSERT(history_covers_lookup, lk_check_i |-> before_eq(base_q, lk_stamp_i) && before_eq(
                                    lk_stamp_i, retired_q))
  `CZ_COVER(history_lookup_oldest, lk_check_i && lk_stamp_i == base_q && lookup_age != '0)

  final begin
    $display("tile cache: oldest lookup at a reservation needed %0d of %0d history records",
             lookup_age_max_q, Depth);
  end
`endif

endmodule
