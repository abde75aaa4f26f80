dv/tb/cz_tb_if.sv
-f dv/model/model.f
dv/tb/cz_tb_pkg.sv
dv/formal/axi/cz_axi_mst_check.sv
dv/unit/axi/cz_axi_mst_sva.sv
dv/tb/tb_top.sv
