// Simulation checker of fill ownership, bound into cz_tile_cache at full size: writes follow the allocation of their job.
module cz_tile_fill_check
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter  int unsigned QueueDepth = 32,
    parameter  int unsigned Slots      = MaxSlots,
    localparam int unsigned PtrWidth   = $clog2(QueueDepth) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Surface mode and gathers of the slot table
    input msaa_e             msaa_i,
    input logic  [Slots-1:0] gathering_i,

    // Allocations of the slot table
    input logic  alloc_i,
    input slot_t alloc_slot_i,

    // Fill engine events
    input logic                      job_push_i,
    input fill_job_t                 job_i,
    input logic       [PtrWidth-1:0] wr_ptr_i,
    input logic       [PtrWidth-1:0] dat_ptr_i,
    input logic       [PtrWidth-1:0] clr_ptr_i,
    input logic                      stage_done_i,
    input logic                      dat_buf_i,
    input logic                      dec_buf_i,
    input logic                      sten_taken_i,
    input logic                      dec_push_i,
    input logic                      dec_pop_i,
    input logic                      sten_load_i,
    input logic                      op_valid_i,
    input slot_t                     op_slot_i,
    input slot_t                     clr_slot_i,
    input bank_mask_t                fdw_req_i,
    input row_t                      fdw_row_i,
    input bank_mask_t                fdw_grant_i,
    input bank_mask_t                cdw_req_i,
    input row_t                      cdw_row_i,
    input bank_mask_t                cdw_grant_i,
    input logic                      done_a_valid_i,
    input slot_t                     done_a_slot_i,
    input logic                      done_b_valid_i,
    input slot_t                     done_b_slot_i,
    input logic                      ferr_valid_i,
    input slot_t                     ferr_slot_i,
    input logic                      empty_i
);
  `include "cz_assert.svh"

`ifndef SYNTHESIS
  localparam int unsigned IndexWidth = PtrWidth - 1;

  // ===========================================================================
  // ALLOCATION GENERATIONS
  // ===========================================================================
  // Every job carries the generation of its slot at its push, and every
  // holder of it inside the fill engine carries that number along.
  // Allocations are numbered in one sequence over all slots, so a number
  // carried for one slot never matches the current number of another.
  int unsigned allocs_q;
  int unsigned gen_q[Slots];
  int unsigned queue_gen_q[QueueDepth];
  int unsigned stage_gen_q[2];
  int unsigned dec_gen_q[$];
  int unsigned sten_gen_q;
  int unsigned op_gen_q;
  int unsigned parts_q[Slots];
  int unsigned parts_total;
  int unsigned job_gen;
  int unsigned dat_gen;
  int unsigned clr_gen;
  int unsigned dec_gen;
  int unsigned job_parts;

  always_comb begin
    job_gen = (alloc_i && alloc_slot_i == job_i.slot) ? allocs_q + 1 : gen_q[job_i.slot];
    dat_gen = queue_gen_q[dat_ptr_i[IndexWidth-1:0]];
    clr_gen = queue_gen_q[clr_ptr_i[IndexWidth-1:0]];
    dec_gen = stage_gen_q[dec_buf_i];
    job_parts = ((job_i.read_blocks != '0) ? 1 : 0) + (job_i.sten_read ? 1 : 0) +
        (((job_i.clear_blocks != '0) || job_i.sten_clear) ? 1 : 0);
    parts_total = 0;
    for (int unsigned s = 0; s < Slots; s++) parts_total = parts_total + parts_q[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocs_q <= 0;
      for (int unsigned s = 0; s < Slots; s++) begin
        gen_q[s]   <= 0;
        parts_q[s] <= 0;
      end
      dec_gen_q.delete();
    end else begin
      if (alloc_i) begin
        allocs_q <= allocs_q + 1;
        gen_q[alloc_slot_i] <= allocs_q + 1;
      end
      if (job_push_i) queue_gen_q[wr_ptr_i[IndexWidth-1:0]] <= job_gen;
      if (stage_done_i) stage_gen_q[dat_buf_i] <= dat_gen;
      if (sten_taken_i) sten_gen_q <= dat_gen;
      if (sten_load_i) op_gen_q <= sten_gen_q;
      else if (dec_pop_i && dec_gen_q.size() != 0) op_gen_q <= dec_gen_q[0];
      if (dec_pop_i && dec_gen_q.size() != 0) void'(dec_gen_q.pop_front());
      if (dec_push_i) dec_gen_q.push_back(dec_gen);
      for (int unsigned s = 0; s < Slots; s++) begin
        parts_q[s] <= parts_q[s] + ((job_push_i && job_i.slot == slot_t'(s)) ? job_parts : 0) -
            ((done_a_valid_i && done_a_slot_i == slot_t'(s)) ? 1 : 0) -
            ((done_b_valid_i && done_b_slot_i == slot_t'(s)) ? 1 : 0);
      end
    end
  end

  // ===========================================================================
  // SLOTS THE BANK WRITES HIT
  // ===========================================================================
  // The placement is inverted directly instead of searched. A slot takes one
  // row and, below it in the slot number, the bank bits that pick its banks
  // (none at 4x, bank bit 2 at 2x, bank bits 2:1 at 1x).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t bank_slot(msaa_e msaa, row_t row, bank_t bank);
    case (msaa)
      MSAA_4X: return slot_t'(row);
      MSAA_2X: return slot_t'({row, bank[2]});
      default: return slot_t'({row, bank[2:1]});
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The slot found must exist and map back to the row and bank through the
  // package placement, which keeps the inversion above in step with it
  function automatic logic slot_placed(msaa_e msaa, slot_t slot, row_t row, bank_t bank);
    logic exists;
    bank_mask_t banks;
    exists = int'(slot) < Slots && (SlotWidth + 1)'(slot) < num_slots(msaa);
    banks  = slot_banks(msaa, slot);
    return exists && slot_row(msaa, slot) == row && banks[bank];
  endfunction

  bank_mask_t fdw_write;
  bank_mask_t fdw_unplaced;
  bank_mask_t fdw_stale;
  bank_mask_t fdw_ungathered;
  bank_mask_t cdw_write;
  bank_mask_t cdw_unplaced;
  bank_mask_t cdw_stale;
  bank_mask_t cdw_ungathered;
  slot_t fdw_slot[NumBanks];
  slot_t cdw_slot[NumBanks];

  assign fdw_write = fdw_req_i & fdw_grant_i;
  assign cdw_write = cdw_req_i & cdw_grant_i;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fdw_slot[b] = bank_slot(msaa_i, fdw_row_i, bank_t'(b));
      fdw_unplaced[b] = !slot_placed(msaa_i, fdw_slot[b], fdw_row_i, bank_t'(b));
      fdw_stale[b] = op_gen_q != gen_q[fdw_slot[b]];
      fdw_ungathered[b] = gathering_i[fdw_slot[b]];
      cdw_slot[b] = bank_slot(msaa_i, cdw_row_i, bank_t'(b));
      cdw_unplaced[b] = !slot_placed(msaa_i, cdw_slot[b], cdw_row_i, bank_t'(b));
      cdw_stale[b] = clr_gen != gen_q[cdw_slot[b]];
      cdw_ungathered[b] = gathering_i[cdw_slot[b]];
    end
  end

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(own_decoder_order, dec_pop_i |-> dec_gen_q.size() != 0)
  `CZ_ASSERT(own_fill_write_current,
             (fdw_req_i & fdw_grant_i) != '0 |-> op_gen_q == gen_q[op_slot_i])
  `CZ_ASSERT(own_clear_write_current,
             (cdw_req_i & cdw_grant_i) != '0 |-> clr_gen == gen_q[clr_slot_i])
  `CZ_ASSERT(own_fill_bank_placed, (fdw_write & fdw_unplaced) == '0)
  `CZ_ASSERT(own_fill_bank_current, (fdw_write & fdw_stale) == '0)
  `CZ_ASSERT(own_fill_bank_gathered, (fdw_write & fdw_ungathered) == '0)
  `CZ_ASSERT(own_clear_bank_placed, (cdw_write & cdw_unplaced) == '0)
  `CZ_ASSERT(own_clear_bank_current, (cdw_write & cdw_stale) == '0)
  `CZ_ASSERT(own_clear_bank_gathered, (cdw_write & cdw_ungathered) == '0)
  `CZ_ASSERT(own_fill_error_current,
             ferr_valid_i |-> (sten_load_i ? sten_gen_q : dec_gen) == gen_q[ferr_slot_i])
  `CZ_ASSERT(own_done_a_current, done_a_valid_i |-> op_valid_i && op_gen_q == gen_q[done_a_slot_i])
  `CZ_ASSERT(own_done_b_current, done_b_valid_i |-> clr_gen == gen_q[done_b_slot_i])
  `CZ_ASSERT(own_part_once_a, done_a_valid_i |-> parts_q[done_a_slot_i] != 0)
  `CZ_ASSERT(own_part_once_b, done_b_valid_i |-> parts_q[done_b_slot_i] != 0)
  `CZ_ASSERT(
      own_part_once_ab,
      done_a_valid_i && done_b_valid_i && done_a_slot_i == done_b_slot_i |-> parts_q[done_a_slot_i] > 1)
  `CZ_ASSERT(own_parts_drained, empty_i |-> parts_total == 0)
`endif

endmodule
