[gold]
read_slang -D CZ_NO_ASSERT -I gold/rtl/common gold/rtl/pkg/cz_pkg.sv gold/rtl/common/cz_fifo.sv gold/rtl/cmd/cz_cmd_tile.sv --top cz_cmd_tile
prep -top cz_cmd_tile
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
setundef -init -zero
async2sync

[gate]
read_slang -D CZ_NO_ASSERT -I gate/rtl/common gate/rtl/pkg/cz_pkg.sv gate/rtl/common/cz_fifo.sv gate/rtl/cmd/cz_cmd_tile.sv --top cz_cmd_tile
prep -top cz_cmd_tile
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
setundef -init -zero
async2sync

[match *]
nodefault
gold-nomatch in_tile_q
gold-nomatch in_valid_q
gold-match rst_ni
gold-match /[a-z0-9_]+_[io]/
gold-match /[a-z0-9_.]*_q/

[collect *]
join *

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 3
