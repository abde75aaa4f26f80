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

// Cycle of every quad result taken at the result port
class cz_quad_result_times;
  virtual cz_packet_if vif;
  longint unsigned cycle;
  longint unsigned cycles[$];

  function new(cz_env env);
    vif = env.driver.packet_vif;
  endfunction

  task run();
    fork
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (vif.rst_n === 1'b1 && vif.result_valid && vif.result_ready && vif.result.is_quad)
          cycles.push_back(cycle);
      end
    join_none
  endtask
endclass

// Late Z quads per clock with depth writes on 512 x 256 D24 tiles made
// resident first, visited in the order of the list and again from its start.
// The early draw takes each listed tile once in raster order, so a list in
// another order visits the tiles in an order unrelated to their cache slots.
task automatic late_write_resident_rate(cz_env env, cz_model_flow flow, cz_quad_result_times times,
                                        msaa_e msaa, string name, int unsigned tile_x[$],
                                        int unsigned tile_y[$], ref int unsigned draw_id,
                                        output real rate, output bit measured);
  localparam int unsigned Beats = 2000;
  localparam int unsigned Skip = 200;  // results left out at each end of the window
  localparam int unsigned QuadsPerTile = 16;
  localparam int unsigned TilesX = 64;
  depth_t values[$];
  bit placed[int unsigned];
  int unsigned resident;
  int unsigned tile;
  longint unsigned count;
  longint unsigned first;
  longint unsigned last;
  flow.model.name = name;
  resident = tile_x.size();
  rate = 0.0;
  measured = 0;
  repeat (32)
    values.push_back(flow.raster.encode_depth(0.05 + real'($urandom_range(900)) / 1000.0));

  // Resident tiles from one early draw in raster order, written back by FLUSH
  flow.stress();
  flow.set_surface(512, 256, 1, msaa, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  draw_id++;
  flow.draw_begin(draw_id);
  foreach (tile_x[index]) placed[tile_y[index]*TilesX+tile_x[index]] = 1;
  foreach (placed[position])
    flow.raster.value_tile(draw_id, 0, position % TilesX, position / TilesX, values, 100);
  flow.raster.end_draw(draw_id);
  flow.send();
  flow.flush_and_wait();

  // Every port ready, the shader returning each quad as it was requested in
  // the cycle after its request
  flow.full_speed();
  env.cfg.shader_ready_pct = 100;
  shader_knobs(env, 0, 0, 0, 0);
  env.cfg.shader_extra_bits_pct = 0;
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_ALWAYS, 1));
  draw_id++;
  flow.draw_begin(draw_id, 1, 0);
  flow.wait_model();
  env.wait_cycles(200);

  // The resident tiles in turn, every sample covered. Unusable ranges keep
  // every tile FINE, so each quad reads and writes its samples.
  for (int unsigned beat = 0; beat < Beats; beat++) begin
    tile = beat % resident;
    flow.raster.value_tile(draw_id, 0, tile_x[tile], tile_y[tile], values, 100,
                           (beat / resident) % 2, 1);
  end
  flow.raster.end_draw(draw_id);
  count = covered_quads(flow.raster);
  env.check(count == Beats * QuadsPerTile, $sformatf(
            "%s: %0d covered quads in %0d tile beats", name, count, Beats));
  env.shader_model.clear_statistics();
  times.cycles.delete();
  flow.send();
  late_settle(env, flow, name);
  env.check(times.cycles.size() == count && env.shader_model.requests_taken == count, $sformatf(
            "%s: %0d quad results and %0d shader requests for %0d covered quads",
            name,
            times.cycles.size(),
            env.shader_model.requests_taken,
            count
            ));

  // From the 200th quad result to the one 200 before the last
  if (times.cycles.size() > 2 * Skip + 1) begin
    first = times.cycles[Skip-1];
    last = times.cycles[times.cycles.size()-1-Skip];
    rate = real'(times.cycles.size() - 2 * Skip) / real'(last - first);
    measured = 1;
    $display("%s: %0d quad results, window of %0d results in %0d cycles", name,
             times.cycles.size(), times.cycles.size() - 2 * Skip, last - first);
  end else begin
    env.check(0, $sformatf("%s: %0d quad results, no measurement window", name, times.cycles.size()
              ));
  end

  flow.stress();
  flow.decompress_and_check(0, 1);
endtask

// Target of one quad per clock, checked on the figure printed to three decimals
function automatic void late_write_rate_check(cz_env env, string name, real rate);
  localparam int Target = 1000;  // in thousandths
  int figure;
  figure = $rtoi(rate * 1000.0 + 0.5);
  env.check(figure >= Target, $sformatf(
            "%s: %0.3f late quads per clock with depth writes, target 1", name, rate));
endfunction
