# Tile cache state history at Depth 4, StampWidth 4 (see the tile cache microarchitecture note).
FORMAL_RUNS += $(addprefix tilehist/cz_tile_hist.sby:,limit refill cover)
