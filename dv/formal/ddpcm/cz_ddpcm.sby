[tasks]
order
identity
cover

[options]
order: mode prove
identity: mode bmc
identity: depth 26
cover: mode cover
cover: depth 30
vcd off

[engines]
order: abc pdr
identity: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
order: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_order_formal
identity: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeValid=0 -G FreeReady=0 -f files.f --top cz_ddpcm_formal
cover: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_formal
order: prep -top cz_ddpcm_order_formal
identity: prep -top cz_ddpcm_formal
cover: prep -top cz_ddpcm_formal

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/common/cz_fifo.sv
../../../rtl/pkg/cz_pkg.sv
../../../rtl/codec/cz_ddpcm_pkg.sv
../../../rtl/codec/cz_ddpcm_delay.sv
../../../rtl/codec/cz_ddpcm_flow.sv
../../../rtl/codec/cz_ddpcm_minmax.sv
../../../rtl/codec/cz_ddpcm_prefix.sv
../../../rtl/codec/cz_ddpcm_enc_quarter.sv
../../../rtl/codec/cz_ddpcm_enc_corner.sv
../../../rtl/codec/cz_ddpcm_enc_half.sv
../../../rtl/codec/cz_ddpcm_enc.sv
../../../rtl/codec/cz_ddpcm_dec_corr.sv
../../../rtl/codec/cz_ddpcm_dec.sv
cz_ddpcm_formal.sv
cz_ddpcm_order_formal.sv
