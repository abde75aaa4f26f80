[tasks]
slots
slots8

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
slots: read_slang -DSYNTHESIS -I . -G GroupSlots=2 -G NumGroups=2 -f files.f --top cz_tile_slots_formal
slots8: read_slang -DSYNTHESIS -I . -G GroupSlots=4 -G NumGroups=2 -f files.f --top cz_tile_slots_formal
prep -top cz_tile_slots_formal
async2sync

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/pkg/cz_pkg.sv
../../../rtl/common/cz_ram_1r1w.sv
../../../rtl/tile/cz_tile_pkg.sv
../../../rtl/tile/cz_tile_lru.sv
../../../rtl/tile/cz_tile_slot_group.sv
../../../rtl/tile/cz_tile_slots.sv
cz_tile_slots_formal.sv
