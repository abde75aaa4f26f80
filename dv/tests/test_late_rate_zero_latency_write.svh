// Late Z quads per clock with depth writes on resident tiles in one MSAA mode
task automatic late_write_rate_mode(cz_env env, cz_model_flow flow, cz_quad_result_times times,
                                    msaa_e msaa, ref int unsigned draw_id);
  localparam int unsigned TilesX = 64;
  int unsigned tile_x[$];
  int unsigned tile_y[$];
  string name;
  int unsigned resident;
  real rate;
  bit measured;
  name = $sformatf("late_rate_zero_latency_write %0dx", msaa_samples(msaa));
  resident = (msaa == MSAA_4X) ? 48 : 100;
  for (int unsigned tile = 0; tile < resident; tile++) begin
    tile_x.push_back(tile % TilesX);
    tile_y.push_back(tile / TilesX);
  end

  late_write_resident_rate(env, flow, times, msaa, name, tile_x, tile_y, draw_id, rate, measured);
  if (measured) begin
    $display("METRIC late_quads_per_clock_write_%0dx %0.3f", msaa_samples(msaa), rate);
    late_write_rate_check(env, name, rate);
  end
endtask

// Design review row 9 with depth writes: late Z at one quad per clock in every MSAA mode
task automatic test_late_rate_zero_latency_write(cz_env env);
  cz_model_flow flow;
  cz_quad_result_times times;
  int unsigned draw_id;
  flow = new(env, "late_rate_zero_latency_write");
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 2708));
  flow.start_checker();
  times = new(env);
  times.run();
  draw_id = 0;
  late_write_rate_mode(env, flow, times, MSAA_1X, draw_id);
  late_write_rate_mode(env, flow, times, MSAA_2X, draw_id);
  late_write_rate_mode(env, flow, times, MSAA_4X, draw_id);
  flow.finish();
endtask
`CZ_TEST(late_rate_zero_latency_write)
