[tasks]
errors
cover

[options]
errors: mode prove
errors: depth 4
cover: mode cover
cover: depth 12
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . -f files.f --top cz_cmd_errors_formal
prep -flatten -top cz_cmd_errors_formal
async2sync

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/pkg/cz_pkg.sv
../../../rtl/common/cz_fifo.sv
../../../rtl/common/cz_ram_1r1w.sv
../../../rtl/cmd/cz_cmd_apb.sv
../../../rtl/cmd/cz_cmd_decode.sv
cz_cmd_errors_formal.sv
