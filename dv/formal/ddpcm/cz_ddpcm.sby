[tasks]
flow
bounds
order
identity_raw
identity
cover

[options]
flow: mode prove
bounds: mode prove
bounds: depth 8
order: mode bmc
order: depth 40
identity_raw: mode bmc
identity_raw: depth 26
identity: mode bmc
identity: depth 26
cover: mode cover
cover: depth 30
vcd off

[engines]
flow: abc pdr
bounds: smtbmc bitwuzla
order: smtbmc bitwuzla
identity_raw: smtbmc bitwuzla
identity: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
flow: read_slang -DSYNTHESIS -I . -G Latency=3 -f files.f --top cz_ddpcm_flow_formal
bounds: read_slang -DSYNTHESIS -I . -G Count=16 -G Width=16 -f files.f --top cz_ddpcm_minmax_formal
order: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_order_formal
identity_raw: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeValid=0 -G FreeReady=0 -G OnlyState=3 -f files.f --top cz_ddpcm_formal
identity: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeValid=0 -G FreeReady=0 -f files.f --top cz_ddpcm_formal
cover: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_formal
flow: prep -top cz_ddpcm_flow_formal
bounds: prep -top cz_ddpcm_minmax_formal
order: prep -top cz_ddpcm_order_formal
identity_raw: prep -top cz_ddpcm_formal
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
cz_ddpcm_minmax_formal.sv
cz_ddpcm_flow_formal.sv
