rtl/hiz/cz_hiz_test.sv
rtl/hiz/cz_hiz_commit.sv
rtl/hiz/cz_hiz.sv
dv/unit/hiz/tb_cz_hiz.sv
