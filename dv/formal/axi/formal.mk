# AXI manager at two reads and two writes outstanding, bounded (see the test plan).
# responses_deep and guard_deep are in the sby file but do not finish.
FORMAL_RUNS += $(addprefix axi/cz_axi.sby:,responses guard coalesce handshake)
