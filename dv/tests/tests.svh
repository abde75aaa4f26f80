`include "test_regs.svh"
`include "test_cmd_errors.svh"
