rtl/ds/cz_pkt_join.sv
dv/unit/ds/tb_cz_pkt_join.sv
