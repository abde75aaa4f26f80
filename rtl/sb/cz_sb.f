rtl/sb/cz_sb_pkg.sv
rtl/sb/cz_sb_ram.sv
rtl/sb/cz_sb_queue.sv
rtl/sb/cz_sb_pick.sv
rtl/sb/cz_sb_table.sv
rtl/sb/cz_sb_visit.sv
rtl/sb/cz_sb_lookup.sv
rtl/sb/cz_sb_release.sv
rtl/sb/cz_sb.sv
