# Command FIFO overflow against decoder errors (see the test plan, section "Formal proofs").
FORMAL_RUNS += $(addprefix cmd/cz_cmd_errors.sby:,errors cover)
