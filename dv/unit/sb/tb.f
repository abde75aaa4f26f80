-f rtl/sb/cz_sb.f
dv/unit/sb/tb_cz_sb.sv
dv/formal/sb/cz_sb_check.sv
