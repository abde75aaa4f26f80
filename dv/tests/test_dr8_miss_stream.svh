task automatic test_dr8_miss_stream(cz_env env);
  localparam int unsigned LatencyCycles = 135;  // 300 ns at 450 MHz
  cz_model_flow flow;
  depth_t values[$];
  packet_t packet;
  longint unsigned first;
  longint unsigned last;
  int unsigned max_reads;
  int unsigned max_writes;
  int unsigned count;
  bit done;
  flow = new(env, "dr8_miss_stream");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 1010));
  flow.start_checker();

  // 2,048 tiles of 256 bytes written once, so every later visit misses
  flow.set_surface(512, 256, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.2 + real'($urandom_range(600)) / 1000.0));
  flow.draw_begin(1);
  for (int unsigned tile_y = 0; tile_y < 32; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 64; tile_x++)
      flow.raster.uniform_tile(1, 0, tile_x, tile_y, flow.raster.encode_depth(0.9));
  flow.raster.end_draw(1);
  flow.send();
  flow.flush_and_wait(2_000_000);

  // One partial packet per tile at full speed against a fixed 300 ns latency
  flow.full_speed();
  env.cfg.axi_min_latency = LatencyCycles;
  env.cfg.axi_max_latency = LatencyCycles;
  flow.draw_begin(2);
  flow.wait_model();
  for (int unsigned tile_y = 0; tile_y < 32; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 64; tile_x++) begin
      flow.raster.value_tile(2, 0, tile_x, tile_y, values, 50);

      // Keep one packet per tile
      packet = flow.raster.packets.pop_back();
      while (flow.raster.packets.size() > 0 && !flow.raster.packets[$].last)
      void'(flow.raster.packets.pop_back());
      flow.raster.packets.push_back(packet);
    end
  flow.raster.end_draw(2);
  count = 64 * 32;
  max_reads = 0;
  max_writes = 0;
  done = 0;
  fork
    while (!done) begin
      env.wait_cycles(1);
      if (env.mem.outstanding_reads() > max_reads) max_reads = env.mem.outstanding_reads();
      if (env.mem.outstanding_writes() > max_writes) max_writes = env.mem.outstanding_writes();
    end
  join_none
  flow.send();
  flow.time_results(count, first, last, 2_000_000);
  done = 1;
  $display(
      "dr8_miss_stream: %0d packets in %0d cycles, at most %0d reads and %0d writes outstanding",
      count, last - first, max_reads, max_writes);
  $display("METRIC miss_packets_per_clock %0.3f", real'(count - 1) / real'(last - first));
  $display("METRIC axi_max_reads_outstanding %0d", max_reads);
  $display("METRIC axi_max_writes_outstanding %0d", max_writes);
  env.check(max_reads <= AxiMaxReads, $sformatf("%0d reads outstanding", max_reads));
  env.check(max_writes <= AxiMaxWrites, $sformatf("%0d writes outstanding", max_writes));
  flow.stress();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(dr8_miss_stream)
