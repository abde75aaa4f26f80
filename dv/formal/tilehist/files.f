cz_pkg.sv
cz_tile_pkg.sv
cz_tile_hist.sv
cz_tile_hist_formal.sv
