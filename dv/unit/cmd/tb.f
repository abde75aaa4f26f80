rtl/cmd/cz_cmd_apb.sv
rtl/cmd/cz_cmd_perf.sv
rtl/cmd/cz_cmd_ctx.sv
rtl/cmd/cz_cmd_tile.sv
rtl/cmd/cz_cmd_query.sv
rtl/cmd/cz_cmd_decode.sv
rtl/cmd/cz_cmd.sv
dv/unit/cmd/tb_cz_cmd.sv
