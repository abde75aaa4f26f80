task automatic test_decompress_reset(cz_env env);
  cz_model_flow flow;
  cz_maint_stress maint;
  cz_axi_count traffic;
  bit [31:0] fence;
  depth_t values[$];
  flow = new(env, "decompress_reset");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 4343));
  flow.start_checker();
  maint   = new(env, flow);
  traffic = new(env);
  traffic.run();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // RESET IN THE LAYER WALK
  // The FLUSH behind the commands must not have posted its fence when the reset comes
  interleaved_setup(flow, maint, 0);
  flow.flush_and_wait(1_000_000);
  flow.decompress(0);
  flow.command(env.words_resummarize(8'd1));
  flow.fence_value++;
  env.cmd_flush(flow.fence_value);
  wait_traffic(env, traffic, 1 << STR_CLEAR, 12, "decompress");
  env.read_reg(RegFence, fence);
  env.check(fence != flow.fence_value,
            "decompress: DECOMPRESS and RESUMMARIZE done before the reset");
  env.check(env.mem.outstanding_reads() + env.mem.outstanding_writes() != 0,
            "decompress: no AXI transaction outstanding at the reset");
  reset_and_check(env, flow, "decompress");
  checked_frame(flow, 10, values);

  // The whole sequence again on a fresh surface, checked to the end
  maint.draw_id = 20;
  interleaved_setup(flow, maint, 1);
  flow.decompress(0);
  flow.command(env.words_resummarize(8'd1));
  repeat (2) maint.draw_random_tiles(3, 60);
  flow.flush_and_wait(1_000_000);
  for (int unsigned layer = 0; layer < 3; layer++) maint.stress.check.check_layer(layer, 1);
  flow.decompress_and_check(0, 3);
  maint.stress.check.finish();
  flow.finish();
endtask
`CZ_TEST(decompress_reset)
