# Scoreboard at 4 and 8 tags (see the scoreboard microarchitecture note).
FORMAL_RUNS += $(addprefix sb/cz_sb.sby:,order tags buffer progress links cover)
