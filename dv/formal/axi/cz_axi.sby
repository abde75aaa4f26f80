[tasks]
responses
guard
coalesce
handshake
cover
cover_four
guard_small
responses_small
responses_four
responses_deep
guard_deep
guard_pdr
responses_pdr

[options]
responses: mode bmc
responses: depth 11
guard: mode bmc
guard: depth 8
coalesce: mode bmc
coalesce: depth 9
handshake: mode bmc
handshake: depth 12
cover: mode cover
cover: depth 12
cover_four: mode cover
cover_four: depth 13
guard_small: mode bmc
guard_small: depth 12
responses_small: mode bmc
responses_small: depth 12
responses_four: mode bmc
responses_four: depth 13
responses_deep: mode bmc
responses_deep: depth 12
guard_deep: mode bmc
guard_deep: depth 12
guard_pdr: mode prove
responses_pdr: mode prove
vcd on

[engines]
responses: abc bmc3
guard: abc bmc3
coalesce: abc bmc3
handshake: abc bmc3
cover: smtbmc yices
cover_four: smtbmc yices
guard_small: abc bmc3
responses_small: abc bmc3
responses_four: abc bmc3
responses_deep: abc bmc3
guard_deep: abc bmc3
guard_pdr: abc pdr
responses_pdr: abc pdr

[script]
responses: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=1 -f files.f --top cz_axi_mst_formal
responses_deep: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=1 -f files.f --top cz_axi_mst_formal
guard: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=2 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
guard_deep: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=2 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
coalesce: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=3 -f files.f --top cz_axi_mst_formal
handshake: read_slang -DSYNTHESIS -I . -G Group=4 -f files.f --top cz_axi_mst_formal
cover: read_slang -DSYNTHESIS -I . -G Streams=1 -G MaxLen=0 -G PageBits=0 -G LineBits=1 -G Group=5 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
cover_four: read_slang -DSYNTHESIS -I . -G MaxWrites=4 -G Streams=2 -G MaxLen=0 -G PageBits=0 -G LineBits=1 -G Group=5 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
guard_small: read_slang -DSYNTHESIS -I . -G Streams=1 -G MaxLen=0 -G PageBits=0 -G LineBits=1 -G Group=2 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
guard_pdr: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=0 -G PageBits=0 -G LineBits=1 -G Group=2 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
responses_small: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=0 -G PageBits=0 -G LineBits=1 -G Group=1 -G DataBits=1 -f files.f --top cz_axi_mst_formal
responses_four: read_slang -DSYNTHESIS -I . -G MaxWrites=4 -G Streams=2 -G MaxLen=0 -G PageBits=0 -G LineBits=1 -G Group=1 -G DataBits=1 -f files.f --top cz_axi_mst_formal
responses_pdr: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=0 -G PageBits=0 -G LineBits=1 -G Group=1 -G DataBits=1 -f files.f --top cz_axi_mst_formal
prep -top cz_axi_mst_formal
async2sync

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/pkg/cz_pkg.sv
../../../rtl/common/cz_fifo.sv
../../../rtl/common/cz_ram_1r1w.sv
../../../rtl/axi/cz_axi_pkg.sv
../../../rtl/axi/cz_axi_req_q.sv
../../../rtl/axi/cz_axi_wtab.sv
../../../rtl/axi/cz_axi_rd.sv
../../../rtl/axi/cz_axi_wr.sv
../../../rtl/axi/cz_axi_mst.sv
cz_axi_mst_check.sv
cz_axi_mst_formal.sv
