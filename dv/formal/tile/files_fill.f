cz_pkg.sv
cz_tile_pkg.sv
cz_tile_decoder_cut.sv
cz_tile_fill.sv
cz_tile_fill_formal.sv
