// Late Z quads per clock on resident tiles at full speed, with the shader's
// latency drawn from [min_latency, max_latency] and returns out of order
task automatic late_rate_run(cz_env env, string name, int unsigned min_latency,
                             int unsigned max_latency, string suffix);
  localparam int unsigned Rounds = 8;
  cz_model_flow flow;
  depth_t values[$];
  longint unsigned first;
  longint unsigned last;
  longint unsigned steady_first;
  longint unsigned steady_last;
  longint unsigned count;
  longint unsigned base;
  longint unsigned waited;
  longint unsigned results_at[$];
  longint unsigned requests_at[$];
  longint unsigned returns_at[$];
  real steady_returns;
  real end_to_end;
  int unsigned draw_id;
  real rate;
  real request_rate;
  real return_rate;
  flow = new(env, name);
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 2707));
  flow.start_checker();
  draw_id = 0;

  // 32 tiles of 4x D32F stay resident
  flow.set_surface(64, 32, 1, MSAA_4X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  values.delete();
  repeat (32)
    values.push_back(flow.raster.encode_depth(0.05 + real'($urandom_range(900)) / 1000.0));
  draw_id++;
  flow.draw_begin(draw_id);
  for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
      flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 100, 0, 1);
  flow.raster.end_draw(draw_id);
  flow.send();
  flow.wait_model();

  // Full packets over every tile, every quad through the shader, no discards
  flow.full_speed();
  env.cfg.shader_ready_pct = 100;
  shader_knobs(env, min_latency, max_latency, 0, 0);
  draw_id++;
  flow.draw_begin(draw_id, 1, 0);
  flow.wait_model();
  env.wait_cycles(200);
  env.shader_model.clear_statistics();
  for (int round = 0; round < Rounds; round++)
    for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
        flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 100, round % 2, 1);
  flow.raster.end_draw(draw_id);
  count = covered_quads(flow.raster);
  flow.send();

  // Results and requests seen at every cycle
  base   = flow.model.results_checked;
  waited = 0;
  do begin
    env.wait_cycles(1);
    waited++;
    results_at.push_back(flow.model.results_checked - base);
    requests_at.push_back(env.shader_model.requests_taken);
    returns_at.push_back(env.shader_model.returns_taken);
  end while (results_at[$] < count && waited < 400_000);
  late_settle(env, flow, name);
  env.check(
      env.shader_model.requests_taken == count, $sformatf(
      "%s: %0d shader requests for %0d covered quads", name, env.shader_model.requests_taken, count
      ));

  // The steady window runs from the 256th result to the last request, so it
  // leaves out the shader's own latency at the start and at the end
  first = 0;
  last = 0;
  steady_first = 0;
  steady_last = 0;
  foreach (results_at[i]) begin
    if (first == 0 && results_at[i] >= 1) first = i;
    if (last == 0 && results_at[i] >= count) last = i;
    if (steady_first == 0 && results_at[i] >= NumSbEntries) steady_first = i;
    if (steady_last == 0 && requests_at[i] >= count) steady_last = i;
  end
  env.check(last > first && steady_last > steady_first, $sformatf(
            "%s: no measurement window (results at %0d to %0d, steady %0d to %0d)",
            name,
            first,
            last,
            steady_first,
            steady_last
            ));
  if (last <= first) last = first + 1;
  if (steady_last <= steady_first) steady_last = steady_first + 1;
  end_to_end = real'(count - 1) / real'(last - first);
  rate = real'(results_at[steady_last] - results_at[steady_first]) /
      real'(steady_last - steady_first);
  steady_returns = real'(returns_at[steady_last] - returns_at[steady_first]) /
      real'(steady_last - steady_first);
  request_rate = real'(env.shader_model.requests_taken - 1) /
      real'(env.shader_model.last_request_cycle - env.shader_model.first_request_cycle);
  return_rate = real'(env.shader_model.returns_taken - 1) /
      real'(env.shader_model.last_return_cycle - env.shader_model.first_return_cycle);
  $display(
      "%s: %0d late quads in %0d cycles, steady window %0d cycles, shader latency %0d to %0d, at most %0d held",
      name, count, last - first, steady_last - steady_first, min_latency, max_latency,
      env.shader_model.max_held);
  $display("METRIC late_quads_per_clock%s %0.3f", suffix, rate);
  $display("METRIC late_quads_per_clock_end_to_end%s %0.3f", suffix, end_to_end);
  $display("METRIC late_returns_per_clock_steady%s %0.3f", suffix, steady_returns);
  $display("METRIC late_requests_per_clock%s %0.3f", suffix, request_rate);
  $display("METRIC late_returns_per_clock%s %0.3f", suffix, return_rate);

  flow.stress();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask

task automatic test_late_rate(cz_env env);
  late_rate_run(env, "late_rate", 1, 64, "");
endtask
`CZ_TEST(late_rate)
