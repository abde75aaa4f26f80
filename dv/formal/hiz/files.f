cz_pkg.sv
cz_hiz_test.sv
cz_hiz_test_formal.sv
