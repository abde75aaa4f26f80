[gold]
read_slang -D CZ_NO_ASSERT -I gold/rtl/common gold/rtl/pkg/cz_pkg.sv gold/rtl/common/cz_fifo.sv gold/rtl/codec/cz_ddpcm_pkg.sv gold/rtl/codec/cz_ddpcm_delay.sv gold/rtl/codec/cz_ddpcm_flow.sv gold/rtl/codec/cz_ddpcm_minmax.sv gold/rtl/codec/cz_ddpcm_prefix.sv gold/rtl/codec/cz_ddpcm_dec_corr.sv gold/rtl/codec/cz_ddpcm_dec.sv gold/rtl/tile/cz_tile_pkg.sv gold/rtl/tile/cz_tile_fill.sv --top cz_tile_fill
prep -flatten -top cz_tile_fill
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w cz_tile_fill
setundef -init -zero
async2sync

[gate]
read_slang -D CZ_NO_ASSERT -I gate/rtl/common gate/rtl/pkg/cz_pkg.sv gate/rtl/common/cz_fifo.sv gate/rtl/codec/cz_ddpcm_pkg.sv gate/rtl/codec/cz_ddpcm_delay.sv gate/rtl/codec/cz_ddpcm_flow.sv gate/rtl/codec/cz_ddpcm_minmax.sv gate/rtl/codec/cz_ddpcm_prefix.sv gate/rtl/codec/cz_ddpcm_dec_corr.sv gate/rtl/codec/cz_ddpcm_dec.sv gate/rtl/tile/cz_tile_pkg.sv gate/rtl/tile/cz_tile_fill.sv --top cz_tile_fill
prep -flatten -top cz_tile_fill
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w cz_tile_fill
setundef -init -zero
async2sync

[match *]
nodefault
gold-nomatch it_fresh_q
gold-nomatch it_s_q
gold-match rst_ni
gold-match /[a-z0-9_]+_[io]/
gold-match /[a-z0-9_.]*_q/

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
xprop off
