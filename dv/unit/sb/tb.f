-f rtl/sb/cz_sb.f
dv/unit/sb/tb_cz_sb.sv
