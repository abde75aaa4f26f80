dv/formal/tile/cz_tile_slots_check.sv
dv/formal/tile/cz_tile_fill_check.sv
dv/formal/tile/cz_tile_own_bind.sv
dv/tb/cz_tb_if.sv
-f dv/model/model.f
dv/tb/cz_tb_pkg.sv
dv/formal/axi/cz_axi_mst_check.sv
dv/unit/axi/cz_axi_mst_sva.sv
dv/tb/tb_top.sv
dv/formal/sb/cz_sb_check.sv
