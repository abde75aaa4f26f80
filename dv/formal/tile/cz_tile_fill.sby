[tasks]
fill

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
fill: read_slang -DSYNTHESIS -I . -G QueueDepth=2 -G Slots=2 -f files_fill.f --top cz_tile_fill_formal
prep -top cz_tile_fill_formal
flatten
setundef -undriven -anyseq
memory_map
opt -fast
async2sync

[files]
files_fill.f
../../../rtl/common/cz_assert.svh
../../../rtl/pkg/cz_pkg.sv
../../../rtl/tile/cz_tile_pkg.sv
../../../rtl/tile/cz_tile_fill.sv
cz_tile_decoder_cut.sv
cz_tile_fill_formal.sv
