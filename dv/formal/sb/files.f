cz_pkg.sv
cz_fifo.sv
cz_ram_1r1w.sv
cz_sb_pkg.sv
cz_sb_ram.sv
cz_sb_queue.sv
cz_sb_pick.sv
cz_sb_table.sv
cz_sb_visit.sv
cz_sb_lookup.sv
cz_sb_release.sv
cz_sb.sv
cz_sb_formal.sv
