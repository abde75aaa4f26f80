-f rtl/codec/cz_ddpcm.f
rtl/tile/cz_tile_pkg.sv
rtl/clear/cz_clear_pkg.sv
rtl/clear/cz_clear_mul.sv
rtl/clear/cz_clear_wr.sv
rtl/clear/cz_clear_walk.sv
rtl/clear/cz_clear_tile.sv
rtl/clear/cz_clear.sv
-f dv/model/model.f
dv/unit/clear/tb_cz_clear.sv
