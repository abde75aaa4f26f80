[tasks]
flow
bounds
order
identity_raw
identity
cover
format_quarter
format_closed
format_half_0
format_half_1
format_half_2
format_half_3
format_half_4
format_half_5
format_raw
encode_quarter
encode_half
decode_quarter
decode_half

[options]
flow: mode prove
bounds: mode prove
bounds: depth 8
order: mode bmc
order: depth 31
identity_raw: mode bmc
identity_raw: depth 26
identity: mode bmc
identity: depth 26
cover: mode cover
cover: depth 30
format_quarter: mode bmc
format_quarter: depth 1
format_closed: mode bmc
format_closed: depth 1
format_half_0: mode bmc
format_half_0: depth 16
format_half_1: mode bmc
format_half_1: depth 16
format_half_2: mode bmc
format_half_2: depth 16
format_half_3: mode bmc
format_half_3: depth 16
format_half_4: mode bmc
format_half_4: depth 16
format_half_5: mode bmc
format_half_5: depth 16
format_raw: mode bmc
format_raw: depth 1
encode_quarter: mode bmc
encode_quarter: depth 32
encode_half: mode bmc
encode_half: depth 32
decode_quarter: mode bmc
decode_quarter: depth 31
decode_half: mode bmc
decode_half: depth 31
vcd off

[engines]
flow: abc pdr
bounds: smtbmc bitwuzla
order: smtbmc bitwuzla
identity_raw: smtbmc bitwuzla
identity: smtbmc bitwuzla
cover: smtbmc bitwuzla
format_quarter: smtbmc yices -- --noincr
format_closed: smtbmc yices -- --noincr
format_half_0: smtbmc bitwuzla -- --noincr
format_half_1: smtbmc bitwuzla -- --noincr
format_half_2: smtbmc bitwuzla -- --noincr
format_half_3: smtbmc bitwuzla -- --noincr
format_half_4: smtbmc bitwuzla -- --noincr
format_half_5: smtbmc bitwuzla -- --noincr
format_raw: smtbmc bitwuzla -- --noincr
encode_quarter: smtbmc yices -- --noincr
encode_half: smtbmc bitwuzla -- --noincr
decode_quarter: smtbmc bitwuzla -- --noincr
decode_half: smtbmc bitwuzla -- --noincr

[script]
flow: read_slang -DSYNTHESIS -I . -G Latency=3 -f files.f --top cz_ddpcm_flow_formal
bounds: read_slang -DSYNTHESIS -I . -G Count=16 -G Width=16 -f files.f --top cz_ddpcm_minmax_formal
order: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_order_formal
identity_raw: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeValid=0 -G FreeReady=0 -G OnlyState=3 -f files.f --top cz_ddpcm_formal
identity: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -G FreeValid=0 -G FreeReady=0 -f files.f --top cz_ddpcm_formal
cover: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=16 -f files.f --top cz_ddpcm_formal
format_quarter: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=0 -f files.f --top cz_ddpcm_format_formal
format_closed: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=1 -f files.f --top cz_ddpcm_format_formal
format_half_0: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=0 -f files.f --top cz_ddpcm_format_formal
format_half_1: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=1 -f files.f --top cz_ddpcm_format_formal
format_half_2: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=2 -f files.f --top cz_ddpcm_format_formal
format_half_3: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=3 -f files.f --top cz_ddpcm_format_formal
format_half_4: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=4 -f files.f --top cz_ddpcm_format_formal
format_half_5: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=2 -G Pair=5 -f files.f --top cz_ddpcm_format_formal
format_raw: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Lemma=3 -f files.f --top cz_ddpcm_format_formal
encode_quarter: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=6 -G OnlyState=1 -G PinReady=1 -f files.f --top cz_ddpcm_encode_formal
encode_half: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=6 -G OnlyState=2 -G PinReady=1 -f files.f --top cz_ddpcm_encode_formal
decode_quarter: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=8 -G OnlyState=1 -G PinReady=1 -f files.f --top cz_ddpcm_decode_formal
decode_half: read_slang -DSYNTHESIS -I . -G Side=4 -G Width=36 -G Bound=8 -G OnlyState=2 -G PinReady=1 -f files.f --top cz_ddpcm_decode_formal
flow: prep -top cz_ddpcm_flow_formal
bounds: prep -top cz_ddpcm_minmax_formal
order: prep -top cz_ddpcm_order_formal
identity_raw: prep -top cz_ddpcm_formal
identity: prep -top cz_ddpcm_formal
cover: prep -top cz_ddpcm_formal
format_quarter: prep -top cz_ddpcm_format_formal
format_closed: prep -top cz_ddpcm_format_formal
format_half_0: prep -top cz_ddpcm_format_formal
format_half_1: prep -top cz_ddpcm_format_formal
format_half_2: prep -top cz_ddpcm_format_formal
format_half_3: prep -top cz_ddpcm_format_formal
format_half_4: prep -top cz_ddpcm_format_formal
format_half_5: prep -top cz_ddpcm_format_formal
format_raw: prep -top cz_ddpcm_format_formal
encode_quarter: prep -top cz_ddpcm_encode_formal
encode_half: prep -top cz_ddpcm_encode_formal
decode_quarter: prep -top cz_ddpcm_decode_formal
decode_half: prep -top cz_ddpcm_decode_formal

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/common/cz_fifo.sv
../../../rtl/pkg/cz_pkg.sv
../../../rtl/codec/cz_ddpcm_pkg.sv
../../../rtl/codec/cz_ddpcm_delay.sv
../../../rtl/codec/cz_ddpcm_flow.sv
../../../rtl/codec/cz_ddpcm_minmax.sv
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
cz_ddpcm_spec.svh
cz_ddpcm_format_formal.sv
cz_ddpcm_encode_formal.sv
cz_ddpcm_decode_formal.sv
