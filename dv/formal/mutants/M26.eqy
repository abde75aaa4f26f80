[gold]
read_slang -D CZ_NO_ASSERT --blackboxed-module cz_tile_decoder -I gold/rtl/common gold/rtl/pkg/cz_pkg.sv gold/rtl/common/cz_ram_1r1w.sv gold/rtl/common/cz_fifo.sv gold/rtl/codec/cz_ddpcm_pkg.sv gold/rtl/codec/cz_ddpcm_delay.sv gold/rtl/codec/cz_ddpcm_flow.sv gold/rtl/codec/cz_ddpcm_minmax.sv gold/rtl/codec/cz_ddpcm_dec_corr.sv gold/rtl/codec/cz_ddpcm_dec.sv gold/rtl/tile/cz_tile_pkg.sv gold/rtl/tile/cz_tile_decoder.sv gold/rtl/tile/cz_tile_fill.sv --top cz_tile_fill
hierarchy -top cz_tile_fill
proc
expose -input w:dec_fill_ready w:dec_out_valid w:dec_out_block w:dec_out_user w:dec_ext_busy
expose w:dec_in_valid w:dec_state w:dec_data w:dec_in_user w:dec_out_ready
delete t:cz_tile_decoder
hierarchy -top cz_tile_fill -purge_lib
prep -top cz_tile_fill
opt_dff -nodffe -nosdff
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
setundef -init -zero
async2sync

[gate]
read_slang -D CZ_NO_ASSERT --blackboxed-module cz_tile_decoder -I gate/rtl/common gate/rtl/pkg/cz_pkg.sv gate/rtl/common/cz_ram_1r1w.sv gate/rtl/common/cz_fifo.sv gate/rtl/codec/cz_ddpcm_pkg.sv gate/rtl/codec/cz_ddpcm_delay.sv gate/rtl/codec/cz_ddpcm_flow.sv gate/rtl/codec/cz_ddpcm_minmax.sv gate/rtl/codec/cz_ddpcm_dec_corr.sv gate/rtl/codec/cz_ddpcm_dec.sv gate/rtl/tile/cz_tile_pkg.sv gate/rtl/tile/cz_tile_decoder.sv gate/rtl/tile/cz_tile_fill.sv --top cz_tile_fill
hierarchy -top cz_tile_fill
proc
expose -input w:dec_fill_ready w:dec_out_valid w:dec_out_block w:dec_out_user w:dec_ext_busy
expose w:dec_in_valid w:dec_state w:dec_data w:dec_in_user w:dec_out_ready
delete t:cz_tile_decoder
hierarchy -top cz_tile_fill -purge_lib
prep -top cz_tile_fill
opt_dff -nodffe -nosdff
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
setundef -init -zero
async2sync

[match cz_tile_fill]
nodefault
gold-nomatch it_fresh_q
gold-nomatch it_s_q
gold-match rst_ni
gold-match /dec_(in_valid|fill_ready|state|data|in_user|out_valid|out_ready|out_block|out_user|ext_busy)/
gold-match /[a-z0-9_]+_[io]/
gold-match /[a-z0-9_.]*_q/
gold-match /cur_(sten|k|s|h|j)/

[collect cz_tile_fill]
join *

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 3
timeout 60

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 150
pin cz_tile_fill.fdw_depth_o
