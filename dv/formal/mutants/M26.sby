[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -DSYNTHESIS -I . cz_pkg.sv cz_tile_pkg.sv cz_tile_decoder_shared.sv cz_tile_fill.sv cz_tile_fill_gate.sv cz_tile_fill_miter.sv --top cz_tile_fill_miter
prep -top cz_tile_fill_miter
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
setundef -init -zero
async2sync

[files]
gold/rtl/common/cz_assert.svh
gold/rtl/pkg/cz_pkg.sv
gold/rtl/tile/cz_tile_pkg.sv
gold/rtl/tile/cz_tile_fill.sv
cz_tile_fill_gate.sv
gold/dv/formal/mutants/cz_tile_decoder_shared.sv
gold/dv/formal/mutants/cz_tile_fill_miter.sv
