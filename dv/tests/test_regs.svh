task automatic test_regs(cz_env env);
  env.expect_reg(RegId, IdValue, '1, "ID");
endtask
`CZ_TEST(regs)
