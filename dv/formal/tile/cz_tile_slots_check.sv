// Simulation checker of slot ownership in the slot table, bound into cz_tile_slots at full size.
module cz_tile_slots_check
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned Slots = MaxSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [Slots-1:0]      valid_i,
    input tile_index_t [Slots-1:0]      tag_i,
    input logic        [Slots-1:0][7:0] ref_i,
    input logic        [Slots-1:0][2:0] pend_i,
    input logic        [Slots-1:0]      gpend_i,

    input logic        alloc_i,
    input slot_t       alloc_slot_i,
    input tile_index_t alloc_tile_i,
    input logic        victim_valid_i,
    input slot_t       victim_i,
    input logic        evict_valid_i,
    input logic        evict_ready_i,
    input evict_job_t  evict_i,

    input logic      rsvd_valid_i,
    input logic      rsvd_ready_i,
    input rsv_done_t rsvd_i,
    input logic      release_valid_i,
    input slot_t     release_slot_i,

    input logic maint_valid_i,
    input logic rsv_valid_i
);
  `include "cz_assert.svh"

`ifndef SYNTHESIS
  // ===========================================================================
  // ONE TILE PER SLOT
  // ===========================================================================
  // Tags change only at an allocation, so checking the new tile against every
  // other valid slot there keeps all valid tags distinct.
  logic tile_elsewhere;

  always_comb begin
    tile_elsewhere = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (valid_i[s] && tag_i[s] == alloc_tile_i && slot_t'(s) != alloc_slot_i)
        tile_elsewhere = 1'b1;
    end
  end

  `CZ_ASSERT(own_tile_unique, alloc_i |-> !tile_elsewhere)

  // A valid tag is replaced only by an eviction that carries it
  `CZ_ASSERT(
      own_tag_evicted,
      alloc_i && valid_i[alloc_slot_i] |-> evict_valid_i && evict_ready_i && evict_i.victim && evict_i.slot == alloc_slot_i && evict_i.tile == tag_i[alloc_slot_i])

  // ===========================================================================
  // VICTIMS
  // ===========================================================================
  `CZ_ASSERT(
      own_victim_unpinned,
      alloc_i |-> ref_i[alloc_slot_i] == '0 && pend_i[alloc_slot_i] == '0 && !gpend_i[alloc_slot_i])
  `CZ_ASSERT(own_victim_ready_unpinned, victim_valid_i |-> ref_i[victim_i] == '0)

  // ===========================================================================
  // PINS
  // ===========================================================================
  // Every pin is a reservation in the output register or held by the
  // datapath, and each is released once.
  int unsigned held_q[Slots];
  logic pins_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) held_q[s] <= 0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        held_q[s] <= held_q[s] +
            ((rsvd_valid_i && rsvd_ready_i && rsvd_i.req.answer != HIZ_REJECT &&
              !rsvd_i.req.tc.tile.end_of_draw && rsvd_i.slot == slot_t'(s)) ? 1 : 0) -
            ((release_valid_i && release_slot_i == slot_t'(s)) ? 1 : 0);
      end
    end
  end

  always_comb begin
    pins_match = 1'b1;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (32'(ref_i[s]) != held_q[s] + ((rsvd_valid_i && rsvd_i.req.answer != HIZ_REJECT &&
          !rsvd_i.req.tc.tile.end_of_draw && rsvd_i.slot == slot_t'(s)) ? 1 : 0)) begin
        pins_match = 1'b0;
      end
    end
  end

  `CZ_ASSERT(own_release_held, release_valid_i |-> held_q[release_slot_i] != 0)
  `CZ_ASSERT(own_pins_counted, pins_match)

  // ===========================================================================
  // MAINTENANCE ALONE
  // ===========================================================================
  // The slot table proof assumes that maintenance is requested only with no
  // tile held, none in the output register and none offered. This checks that
  // assumption at full size.
  logic none_held;

  always_comb begin
    none_held = 1'b1;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (held_q[s] != 0) none_held = 1'b0;
    end
  end

  `CZ_ASSERT(own_maint_alone, maint_valid_i |-> none_held && !rsvd_valid_i && !rsv_valid_i)
`endif

endmodule
