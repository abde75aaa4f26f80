task automatic test_cmd_errors(cz_env env);
  env.expect_reg(RegCmdSpace, CmdFifoDepth, '1, "CMD_SPACE");
endtask
`CZ_TEST(cmd_errors)
