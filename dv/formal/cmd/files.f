cz_pkg.sv
cz_fifo.sv
cz_ram_1r1w.sv
cz_cmd_apb.sv
cz_cmd_decode.sv
cz_cmd_errors_formal.sv
