rtl/axi/cz_axi_pkg.sv
rtl/axi/cz_axi_req_q.sv
rtl/axi/cz_axi_wtab.sv
rtl/axi/cz_axi_rd.sv
rtl/axi/cz_axi_wr.sv
rtl/axi/cz_axi_mst.sv
dv/unit/axi/tb_cz_axi_mst.sv
dv/formal/axi/cz_axi_mst_check.sv
dv/unit/axi/cz_axi_mst_sva.sv
