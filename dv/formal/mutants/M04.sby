# Tile index pipeline against the M04 copy, whose port tile resets to ones.
# Both copies share every input and reset, and the miter states the
# difference they may have as an inductive invariant. The products of the
# multiply stage are cut in both copies and tied by the miter's assumptions,
# because the solver does not decide two multipliers with separate operands.
# The cut relies on both copies forming the products from in_tile_q and
# stride_q under in_valid_q, which the mutated reset value does not change.
# After the cut only the shared stride multiplier is left.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . cz_pkg.sv cz_fifo.sv cz_cmd_tile.sv cz_cmd_tile_gate.sv cz_cmd_tile_miter.sv --top cz_cmd_tile_miter
prep -flatten -top cz_cmd_tile_miter
select -assert-count 4 w:u_gold.layer_part_d w:u_gold.row_part_d w:u_gate.layer_part_d w:u_gate.row_part_d
cutpoint -noscopeinfo w:u_gold.layer_part_d w:u_gold.row_part_d w:u_gate.layer_part_d w:u_gate.row_part_d
opt_clean
opt_merge
opt_clean
select -assert-count 1 t:$mul
async2sync

[files]
gold/rtl/common/cz_assert.svh
gold/rtl/pkg/cz_pkg.sv
gold/rtl/common/cz_fifo.sv
gold/rtl/cmd/cz_cmd_tile.sv
cz_cmd_tile_gate.sv
gold/dv/formal/mutants/cz_cmd_tile_miter.sv
