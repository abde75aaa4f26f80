task automatic test_miss_stream_4x(cz_env env);
  localparam int unsigned LatencyCycles = 135;  // 300 ns at 450 MHz
  localparam int unsigned TilesX = 32;
  localparam int unsigned TilesY = 32;
  cz_model_flow flow;
  depth_t values[$];
  depth_state_t state;
  longint unsigned first;
  longint unsigned last;
  longint unsigned lanes_before;
  int unsigned count;
  flow = new(env, "miss_stream_4x");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 1111));
  flow.start_checker();

  // 1,024 tiles of one plane each, stored QUARTER, 16 times the 64 slots of 4x
  flow.set_surface(TilesX * 8, TilesY * 8, 1, MSAA_4X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(1);
  for (int unsigned tile_y = 0; tile_y < TilesY; tile_y++)
    for (int unsigned tile_x = 0; tile_x < TilesX; tile_x++)
      flow.raster.uniform_tile(1, 0, tile_x, tile_y, flow.raster.encode_depth(0.9));
  flow.raster.end_draw(1);
  flow.send();
  flow.flush_and_wait(2_000_000);

  // Full packets on every tile once, every tile FINE and a miss, against a
  // fixed 300 ns latency; depth writes are off, so victims are clean
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.2 + real'($urandom_range(600)) / 1000.0));
  state = cz_ref_model::make_state(FMT_D24, CMP_LESS, 0);
  flow.set_state(state);
  flow.full_speed();
  env.cfg.axi_min_latency = LatencyCycles;
  env.cfg.axi_max_latency = LatencyCycles;
  flow.draw_begin(2);
  flow.wait_model();
  for (int unsigned tile_y = 0; tile_y < TilesY; tile_y++)
    for (int unsigned tile_x = 0; tile_x < TilesX; tile_x++)
      flow.raster.value_tile(2, 0, tile_x, tile_y, values, 100, 0, 1);
  flow.raster.end_draw(2);
  count = TilesX * TilesY * 8;
  lanes_before = flow.model.lanes_sent;
  flow.send();
  flow.time_results(count, first, last, 2_000_000);
  $display("miss_stream_4x: %0d packets in %0d cycles", count, last - first);
  $display("METRIC miss_samples_per_clock_4x %0.2f",
           real'(flow.model.lanes_sent - lanes_before - 32) / real'(last - first));
  flow.stress();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(miss_stream_4x)
