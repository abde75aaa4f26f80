// Atomic field update of one metadata entry.
module cz_meta_merge
  import cz_pkg::*;
(
    input  meta_entry_t entry_i,
    // The tile index has already chosen the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  meta_upd_t   upd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output meta_entry_t entry_o
);
  `include "cz_assert.svh"

  always_comb begin
    entry_o = entry_i;
    unique case (upd_i.op)
      MUPD_WIDEN: begin
        if (upd_i.zmin < entry_i.zmin) entry_o.zmin = upd_i.zmin;
        if (upd_i.zmax > entry_i.zmax) entry_o.zmax = upd_i.zmax;
      end
      MUPD_EVICT: begin
        for (int s = 0; s < MaxBlocks; s++) begin
          if (upd_i.block_mask[s]) entry_o.state[s] = upd_i.state[s];
        end
        if (upd_i.bounds_valid) begin
          entry_o.zmin = upd_i.zmin;
          entry_o.zmax = upd_i.zmax;
        end
        // A written-back stencil plane clears the flag, an untouched one keeps it
        entry_o.stencil_cleared = entry_i.stencil_cleared && upd_i.stencil_cleared;
      end
      MUPD_WRITE: begin
        entry_o.stencil_cleared = upd_i.stencil_cleared;
        entry_o.state = upd_i.state;
        entry_o.zmin = upd_i.zmin;
        entry_o.zmax = upd_i.zmax;
      end
      MUPD_CLR_DEPTH: begin
        entry_o.state = {MaxBlocks{BLK_CLEARED}};
        entry_o.zmin  = upd_i.zmin;
        entry_o.zmax  = upd_i.zmax;
      end
      MUPD_CLR_STENC: entry_o.stencil_cleared = 1'b1;
      default: ;
    endcase
    entry_o.spare = '0;
  end

  `CZ_ASSERT_INIT(merge_four_blocks, MaxBlocks == 4)

endmodule
