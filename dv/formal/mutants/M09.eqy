[gold]
read_slang -D CZ_NO_ASSERT --blackboxed-module cz_axi_req_q -I gold/rtl/common gold/rtl/pkg/cz_pkg.sv gold/rtl/common/cz_fifo.sv gold/rtl/axi/cz_axi_pkg.sv gold/rtl/axi/cz_axi_req_q.sv gold/rtl/axi/cz_axi_wtab.sv gold/rtl/axi/cz_axi_wr.sv --top cz_axi_wr
hierarchy -top cz_axi_wr
proc
expose -evert -sep __ t:cz_axi_req_q
hierarchy -top cz_axi_wr -purge_lib
prep -top cz_axi_wr
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
setundef -init -zero
async2sync

[gate]
read_slang -D CZ_NO_ASSERT --blackboxed-module cz_axi_req_q -I gate/rtl/common gate/rtl/pkg/cz_pkg.sv gate/rtl/common/cz_fifo.sv gate/rtl/axi/cz_axi_pkg.sv gate/rtl/axi/cz_axi_req_q.sv gate/rtl/axi/cz_axi_wtab.sv gate/rtl/axi/cz_axi_wr.sv --top cz_axi_wr
hierarchy -top cz_axi_wr
proc
expose -evert -sep __ t:cz_axi_req_q
hierarchy -top cz_axi_wr -purge_lib
prep -top cz_axi_wr
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
setundef -init -zero
async2sync

[match cz_axi_wr]
nodefault
gold-nomatch open_valid_q
gold-nomatch open_stream_q
gold-match rst_ni
gold-match /.*u_queue__.*/
gold-match /[a-z0-9_]+_[io]/
gold-match /[a-z0-9_.]*_q/

[collect *]
join *

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 3
timeout 60

[strategy pdr]
use sby
engine abc pdr
timeout 300
