[tasks]
answer
cover

[options]
answer: mode bmc
answer: depth 12
cover: mode cover
cover: depth 12
vcd off

[engines]
answer: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . -f files.f --top cz_hiz_test_formal
prep -top cz_hiz_test_formal

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/pkg/cz_pkg.sv
../../../rtl/hiz/cz_hiz_test.sv
cz_hiz_test_formal.sv
cz_hiz_spec.svh
