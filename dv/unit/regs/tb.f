dv/unit/regs/cz_regs_values.c
dv/unit/regs/tb_cz_regs.sv
