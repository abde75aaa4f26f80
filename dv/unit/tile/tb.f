-f rtl/codec/cz_ddpcm.f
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
dv/formal/tile/cz_tile_slots_check.sv
dv/formal/tile/cz_tile_fill_check.sv
dv/formal/tile/cz_tile_own_bind.sv
-f dv/model/model.f
dv/unit/tile/tb_cz_tile_cache.sv
