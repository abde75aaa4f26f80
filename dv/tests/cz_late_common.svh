// Shader latency and discard knobs
function automatic void shader_knobs(cz_env env, int unsigned min_latency, int unsigned max_latency,
                                     int unsigned discard_pct, int unsigned sample_discard_pct);
  env.cfg.shader_min_latency = min_latency;
  env.cfg.shader_max_latency = max_latency;
  env.cfg.shader_discard_pct = discard_pct;
  env.cfg.shader_sample_discard_pct = sample_discard_pct;
endfunction

// Quads with a covered lane in the rasterizer output not yet sent
function automatic longint unsigned covered_quads(cz_raster raster);
  longint unsigned quads;
  int unsigned lanes;
  lanes = 4 * raster.samples;
  quads = 0;
  foreach (raster.packets[i])
  for (int unsigned q = 0; q < PktSamples / lanes; q++)
  if (((raster.packets[i].coverage >> (q * lanes)) & ((32'd1 << lanes) - 1)) != 0) quads++;
  return quads;
endfunction

// Everything owed has arrived and the shader holds nothing
task automatic late_settle(cz_env env, cz_model_flow flow, string what);
  flow.wait_model();
  env.wait_cycles(32);
  env.check(env.shader_model.held_count() == 0, $sformatf(
            "%s: shader still holds %0d quads", what, env.shader_model.held_count()));
  env.check(
      env.shader_model.requests_taken ==
                env.shader_model.returns_taken + env.shader_model.dropped_at_reset,
      $sformatf(
      "%s: %0d shader requests, %0d returns, %0d dropped at reset",
      what,
      env.shader_model.requests_taken,
      env.shader_model.returns_taken,
      env.shader_model.dropped_at_reset
      ));
endtask

// Waits until the shader holds at least count quads
task automatic wait_held(cz_env env, int unsigned count, longint unsigned max_cycles = 100_000);
  longint unsigned waited;
  waited = 0;
  while (env.shader_model.held_count() < count && waited < max_cycles) begin
    env.wait_cycles(1);
    waited++;
  end
endtask
