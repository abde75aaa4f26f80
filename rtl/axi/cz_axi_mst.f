rtl/axi/cz_axi_pkg.sv
rtl/axi/cz_axi_req_q.sv
rtl/axi/cz_axi_wtab.sv
rtl/axi/cz_axi_rd.sv
rtl/axi/cz_axi_wr.sv
rtl/axi/cz_axi_mst.sv
