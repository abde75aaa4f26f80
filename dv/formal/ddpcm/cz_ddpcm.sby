[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 32
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeReady=0 -f files.f --top cz_ddpcm_formal
bmc: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeReady=1 -f files.f --top cz_ddpcm_formal
cover: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeReady=1 -f files.f --top cz_ddpcm_formal
prep -top cz_ddpcm_formal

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
