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

// Late Z quads per clock with depth writes on resident tiles in one MSAA mode
task automatic late_write_rate_mode(cz_env env, cz_model_flow flow, cz_quad_result_times times,
                                    msaa_e msaa, ref int unsigned draw_id);
  localparam int unsigned Beats = 2000;
  localparam int unsigned Skip = 200;  // results left out at each end of the window
  localparam int unsigned QuadsPerTile = 16;
  localparam int unsigned TilesX = 64;
  localparam int Target = 1000;  // one quad per clock, in thousandths as printed
  depth_t values[$];
  string name;
  int unsigned resident;
  int unsigned tile;
  longint unsigned count;
  longint unsigned first;
  longint unsigned last;
  real rate;
  int figure;
  name = $sformatf("late_rate_zero_latency_write %0dx", msaa_samples(msaa));
  flow.model.name = name;
  resident = (msaa == MSAA_4X) ? 48 : 100;
  repeat (32)
    values.push_back(flow.raster.encode_depth(0.05 + real'($urandom_range(900)) / 1000.0));

  // Resident tiles from one early draw, written back by FLUSH
  flow.stress();
  flow.set_surface(512, 256, 1, msaa, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  draw_id++;
  flow.draw_begin(draw_id);
  for (tile = 0; tile < resident; tile++)
    flow.raster.value_tile(draw_id, 0, tile % TilesX, tile / TilesX, values, 100);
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
    flow.raster.value_tile(draw_id, 0, tile % TilesX, tile / TilesX, values, 100,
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
    first  = times.cycles[Skip-1];
    last   = times.cycles[times.cycles.size()-1-Skip];
    rate   = real'(times.cycles.size() - 2 * Skip) / real'(last - first);
    figure = $rtoi(rate * 1000.0 + 0.5);
    $display("%s: %0d quad results, window of %0d results in %0d cycles", name,
             times.cycles.size(), times.cycles.size() - 2 * Skip, last - first);
    $display("METRIC late_quads_per_clock_write_%0dx %0.3f", msaa_samples(msaa), rate);
    env.check(figure >= Target, $sformatf(
              "%s: %0.3f late quads per clock with depth writes, target 1", name, rate));
  end else begin
    env.check(0, $sformatf("%s: %0d quad results, no measurement window", name, times.cycles.size()
              ));
  end

  flow.stress();
  flow.decompress_and_check(0, 1);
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
