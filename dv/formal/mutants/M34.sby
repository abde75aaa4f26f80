[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I . cz_pkg.sv cz_fifo.sv cz_ram_1r1w.sv cz_sb_pkg.sv cz_sb_ram.sv cz_sb_queue.sv cz_sb_pick.sv cz_sb_table.sv cz_sb_visit.sv cz_sb_lookup.sv cz_sb_release.sv cz_sb.sv --top cz_sb --blackboxed-module cz_sb_table
hierarchy -top cz_sb
opt_clean -purge
select -assert-count 1 cz_sb/w:ent_returned %co1
design -reset
read_slang -DSYNTHESIS -I . cz_pkg.sv cz_ram_1r1w.sv cz_sb_pkg.sv cz_sb_ram.sv cz_sb_queue.sv cz_sb_table.sv cz_sb_table_gate.sv cz_sb_table_miter.sv --top cz_sb_table_miter
prep -flatten -top cz_sb_table_miter
async2sync
memory_map
opt -full
techmap
opt -fast
opt_clean -purge

[files]
gold/rtl/common/cz_assert.svh
gold/rtl/pkg/cz_pkg.sv
gold/rtl/common/cz_fifo.sv
gold/rtl/common/cz_ram_1r1w.sv
gold/rtl/sb/cz_sb_pkg.sv
gold/rtl/sb/cz_sb_ram.sv
gold/rtl/sb/cz_sb_queue.sv
gold/rtl/sb/cz_sb_pick.sv
gold/rtl/sb/cz_sb_table.sv
gold/rtl/sb/cz_sb_visit.sv
gold/rtl/sb/cz_sb_lookup.sv
gold/rtl/sb/cz_sb_release.sv
gold/rtl/sb/cz_sb.sv
cz_sb_table_gate.sv
gold/dv/formal/mutants/cz_sb_table_miter.sv
