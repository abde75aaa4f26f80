rtl/tile/cz_tile_pkg.sv
rtl/tile/cz_tile_bank.sv
rtl/tile/cz_tile_banks.sv
rtl/tile/cz_tile_lru.sv
rtl/tile/cz_tile_slot_group.sv
rtl/tile/cz_tile_slots.sv
rtl/tile/cz_tile_decoder.sv
rtl/tile/cz_tile_fill.sv
rtl/tile/cz_tile_evict.sv
rtl/tile/cz_tile_hist.sv
rtl/tile/cz_tile_cache.sv
