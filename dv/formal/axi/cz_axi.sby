[tasks]
responses
guard
coalesce
handshake
responses_deep
guard_deep

[options]
responses: mode bmc
responses: depth 10
guard: mode bmc
guard: depth 8
coalesce: mode bmc
coalesce: depth 9
handshake: mode bmc
handshake: depth 12
responses_deep: mode bmc
responses_deep: depth 12
guard_deep: mode bmc
guard_deep: depth 12
vcd on

[engines]
responses: abc bmc3
guard: abc bmc3
coalesce: abc bmc3
handshake: abc bmc3
responses_deep: abc bmc3
guard_deep: abc bmc3

[script]
responses: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=1 -f files.f --top cz_axi_mst_formal
responses_deep: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=1 -f files.f --top cz_axi_mst_formal
guard: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=2 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
guard_deep: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=2 -G ZeroData=1 -f files.f --top cz_axi_mst_formal
coalesce: read_slang -DSYNTHESIS -I . -G Streams=2 -G MaxLen=3 -G Group=3 -f files.f --top cz_axi_mst_formal
handshake: read_slang -DSYNTHESIS -I . -G Group=4 -f files.f --top cz_axi_mst_formal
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
