// Design review row 9: late Z at one quad per clock through the return buffer
task automatic test_late_rate_zero_latency(cz_env env);
  late_rate_run(env, "late_rate_zero_latency", 0, 0, "_zero_latency");
endtask
`CZ_TEST(late_rate_zero_latency)
