[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . cz_pkg.sv cz_fifo.sv cz_axi_pkg.sv cz_axi_req_q.sv cz_axi_wtab.sv cz_axi_wr.sv cz_axi_wr_gate.sv cz_axi_wr_miter.sv --top cz_axi_wr_miter
prep -top cz_axi_wr_miter
async2sync

[files]
gold/rtl/common/cz_assert.svh
gold/rtl/pkg/cz_pkg.sv
gold/rtl/common/cz_fifo.sv
gold/rtl/axi/cz_axi_pkg.sv
gold/rtl/axi/cz_axi_req_q.sv
gold/rtl/axi/cz_axi_wtab.sv
gold/rtl/axi/cz_axi_wr.sv
cz_axi_wr_gate.sv
gold/dv/formal/mutants/cz_axi_wr_miter.sv
