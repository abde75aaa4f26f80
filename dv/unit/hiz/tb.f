rtl/hiz/cz_hiz_test.sv
rtl/hiz/cz_hiz_commit.sv
rtl/hiz/cz_hiz.sv
+incdir+dv/formal/hiz
dv/unit/hiz/cz_hiz_test_sva.sv
dv/unit/hiz/tb_cz_hiz.sv
