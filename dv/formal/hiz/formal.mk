# HiZ test pipeline, one tile at full value width (see the test plan).
FORMAL_RUNS += $(addprefix hiz/cz_hiz.sby:,answer cover)
