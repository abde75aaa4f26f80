# AXI manager, bounded (see the test plan). responses_deep, guard_deep,
# guard_pdr and responses_pdr are in the sby file but are not in the budget.
FORMAL_RUNS += $(addprefix axi/cz_axi.sby:,responses guard coalesce handshake cover cover_four \
  guard_small responses_small responses_four)
