rtl/tile/cz_tile_pkg.sv
rtl/tile/cz_tile_bank.sv
rtl/tile/cz_tile_banks.sv
dv/unit/tile/tb_cz_tile_banks.sv
