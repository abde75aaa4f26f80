// Late Z quads per clock with depth writes on sets of resident tiles drawn at random
task automatic late_random_resident_mode(cz_env env, cz_model_flow flow, cz_quad_result_times times,
                                         msaa_e msaa, int unsigned sets, ref int unsigned draw_id,
                                         ref string names[$], ref real rates[$]);
  localparam int unsigned TilesX = 64;
  localparam int unsigned TilesY = 32;
  int unsigned tile_x[$];
  int unsigned tile_y[$];
  int unsigned distinct[int unsigned];
  string name;
  int unsigned resident;
  real rate;
  real worst;
  bit measured;
  bit all_measured;
  resident = (msaa == MSAA_4X) ? 48 : 100;
  worst = 0.0;
  all_measured = 1;

  for (int unsigned round = 0; round < sets; round++) begin
    name = $sformatf("late_rate_random_resident %0dx set %0d", msaa_samples(msaa), round);

    // Tile positions anywhere on the surface, repeats allowed
    tile_x.delete();
    tile_y.delete();
    distinct.delete();
    repeat (resident) begin
      tile_x.push_back($urandom_range(TilesX - 1));
      tile_y.push_back($urandom_range(TilesY - 1));
      distinct[tile_y[$]*TilesX+tile_x[$]] = 1;
    end
    $display("%s: %0d positions, %0d distinct tiles", name, resident, distinct.num());

    late_write_resident_rate(env, flow, times, msaa, name, tile_x, tile_y, draw_id, rate, measured);
    if (measured) begin
      $display("%s: %0.4f late quads per clock", name, rate);
      names.push_back(name);
      rates.push_back(rate);
      if (round == 0 || rate < worst) worst = rate;
    end else begin
      all_measured = 0;
    end
  end

  if (all_measured)
    $display("METRIC late_quads_per_clock_random_%0dx %0.3f", msaa_samples(msaa), worst);
endtask

// One late quad per clock with depth writes whatever the order of the resident tiles
task automatic test_late_rate_random_resident(cz_env env);
  cz_model_flow flow;
  cz_quad_result_times times;
  int unsigned draw_id;
  string names[$];
  real rates[$];
  flow = new(env, "late_rate_random_resident");
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 2709));
  flow.start_checker();
  times = new(env);
  times.run();
  draw_id = 0;

  // A tile's packets go in random slot order, so consecutive packets of two
  // tiles can fall in one cache bank at different rows
  flow.raster.shuffle_slots = 1;

  late_random_resident_mode(env, flow, times, MSAA_1X, 6, draw_id, names, rates);
  late_random_resident_mode(env, flow, times, MSAA_2X, 3, draw_id, names, rates);
  late_random_resident_mode(env, flow, times, MSAA_4X, 3, draw_id, names, rates);

  // Targets checked once every set has printed its figure, because the first
  // failed check ends the run
  foreach (rates[index]) late_write_rate_check(env, names[index], rates[index]);
  flow.finish();
endtask
`CZ_TEST(late_rate_random_resident)
