dv/tb/cz_tb_if.sv
dv/tb/cz_tb_pkg.sv
-f dv/model/model.f
dv/tb/tb_top.sv
