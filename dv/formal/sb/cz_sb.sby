[tasks]
order
tags
buffer
progress
links
cover

[options]
order: mode bmc
tags: mode bmc
buffer: mode bmc
progress: mode bmc
links: mode prove
cover: mode cover
order: depth 16
tags: depth 19
buffer: depth 19
progress: depth 26
links: depth 2
cover: depth 15

[engines]
smtbmc bitwuzla

[script]
order: read_slang -DSYNTHESIS -I . -G Check=1 -G NumEntries=4 -G NumVisits=2 -f files.f --top cz_sb_formal
tags: read_slang -DSYNTHESIS -I . -G Check=2 -G NumEntries=4 -G NumVisits=2 -f files.f --top cz_sb_formal
buffer: read_slang -DSYNTHESIS -I . -G Check=3 -G NumEntries=4 -G NumVisits=2 -f files.f --top cz_sb_formal
progress: read_slang -DSYNTHESIS -I . -G Check=4 -G NumEntries=8 -G NumVisits=8 -f files.f --top cz_sb_formal
links: read_slang -DSYNTHESIS -I . -G Check=5 -G NumEntries=8 -G NumVisits=8 -f files.f --top cz_sb_formal
cover: read_slang -DSYNTHESIS -I . -G Check=0 -G NumEntries=4 -G NumVisits=2 -f files.f --top cz_sb_formal
prep -flatten -top cz_sb_formal
async2sync

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/pkg/cz_pkg.sv
../../../rtl/common/cz_fifo.sv
../../../rtl/common/cz_ram_1r1w.sv
../../../rtl/sb/cz_sb_pkg.sv
../../../rtl/sb/cz_sb_ram.sv
../../../rtl/sb/cz_sb_queue.sv
../../../rtl/sb/cz_sb_pick.sv
../../../rtl/sb/cz_sb_table.sv
../../../rtl/sb/cz_sb_visit.sv
../../../rtl/sb/cz_sb_lookup.sv
../../../rtl/sb/cz_sb_release.sv
../../../rtl/sb/cz_sb.sv
cz_sb_formal.sv
