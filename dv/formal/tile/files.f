cz_pkg.sv
cz_ram_1r1w.sv
cz_tile_pkg.sv
cz_tile_lru.sv
cz_tile_slot_group.sv
cz_tile_slots.sv
cz_tile_slots_formal.sv
