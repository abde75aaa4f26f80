# Tile cache slot ownership and fill ownership at reduced size (see the tile cache microarchitecture note).
FORMAL_RUNS += $(addprefix tile/cz_tile_slots.sby:,slots slots8) tile/cz_tile_fill.sby:fill
