// Back-to-back tiles on a few tile addresses while their metadata lines miss
task automatic test_hiz_same_tile_stream(cz_env env);
  localparam int unsigned Addresses = 24;
  localparam int unsigned Visits = 12;
  cz_model_flow flow;
  int unsigned tile_x[Addresses];
  int unsigned tile_y[Addresses];
  depth_t values[$];
  depth_state_t state;
  int unsigned draw_id;
  int unsigned picked;
  bit used[int unsigned];
  flow = new(env, "hiz_same_tile_stream");
  flow.stress();
  env.cfg.watchdog_cycles = 3_000_000;
  void'($urandom(env.cfg.seed + 6161));
  flow.start_checker();
  draw_id = 0;

  // 128 x 8 tiles, so addresses in different columns sit in different
  // metadata lines
  flow.set_surface(1024, 64, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, 32'h00FF_FFFF, 8'h00);
  flow.flush_and_wait();

  for (int unsigned round = 0; round < 4; round++) begin
    // Fresh addresses each round, so every first visit misses in both caches
    picked = 0;
    while (picked < Addresses) begin
      tile_x[picked] = $urandom_range(127);
      tile_y[picked] = $urandom_range(7);
      if (used.exists(tile_y[picked] * 128 + tile_x[picked])) continue;
      used[tile_y[picked]*128+tile_x[picked]] = 1'b1;
      picked++;
    end

    // Each address visited again right behind the others at full speed, with
    // depths that go up and down, so an answer that missed an earlier widening
    // of its tile would be unsafe
    flow.full_speed();
    env.cfg.axi_min_latency = 250;
    env.cfg.axi_max_latency = 400;
    state = cz_ref_model::make_state(FMT_D24, (round % 2) ? CMP_GREATER : CMP_LESS);
    flow.set_state(state);
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned visit = 0; visit < Visits; visit++)
    for (int unsigned a = 0; a < Addresses; a++) begin
      if ($urandom_range(2) == 0)
        flow.raster.uniform_tile(draw_id, 0, tile_x[a], tile_y[a], flow.raster.encode_depth(
                                 0.1 + real'($urandom_range(800)) / 1000.0));
      else begin
        values.delete();
        repeat (4)
        values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));
        flow.raster.value_tile(draw_id, 0, tile_x[a], tile_y[a], values, 40);
      end
    end
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.wait_model();
    flow.stress();
  end
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask

`CZ_TEST(hiz_same_tile_stream)
