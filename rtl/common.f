+incdir+rtl/common
rtl/pkg/cz_pkg.sv
rtl/common/cz_fifo.sv
rtl/common/cz_ram_sp.sv
rtl/common/cz_ram_1r1w.sv
rtl/common/cz_sync.sv
rtl/common/cz_reset_sync.sv
rtl/common/cz_clock_gate.sv
