cz_pkg.sv
cz_fifo.sv
cz_ram_1r1w.sv
cz_axi_pkg.sv
cz_axi_req_q.sv
cz_axi_wtab.sv
cz_axi_rd.sv
cz_axi_wr.sv
cz_axi_mst.sv
cz_axi_mst_check.sv
cz_axi_mst_formal.sv
