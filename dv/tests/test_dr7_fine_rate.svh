task automatic test_dr7_fine_rate(cz_env env);
  localparam int unsigned Rounds = 24;
  cz_model_flow flow;
  depth_t values[$];
  depth_state_t state;
  longint unsigned first;
  longint unsigned last;
  longint unsigned lanes_before;
  int unsigned count;
  int unsigned draw_id;
  real rate;
  flow = new(env, "dr7_fine_rate");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 909));
  flow.start_checker();
  draw_id = 0;

  // 32 tiles of 1 KiB depth and 256 bytes stencil stay resident
  flow.set_surface(64, 32, 1, MSAA_4X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  values.delete();
  repeat (32)
    values.push_back(flow.raster.encode_depth(0.05 + real'($urandom_range(900)) / 1000.0));

  for (int stencil = 0; stencil < 2; stencil++) begin
    state = cz_ref_model::make_state(FMT_D32F, CMP_LESS);
    if (stencil == 1) begin
      state.stencil_enable = 1;
      state.front.pass_op = SOP_INCR_WRAP;
      state.front.zfail_op = SOP_DECR_WRAP;
      state.back = state.front;
    end
    flow.stress();
    flow.set_state(state);

    // Warm the cache under backpressure
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
    flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 100, 0, 1);
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.wait_model();

    // Full packets spread over every tile, unusable ranges keep every tile FINE
    flow.full_speed();
    draw_id++;
    flow.draw_begin(draw_id);
    flow.wait_model();
    env.wait_cycles(200);
    for (int round = 0; round < Rounds; round++)
    for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
    flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 100, round % 2, 1);
    flow.raster.end_draw(draw_id);
    count = Rounds * 32 * 8;
    lanes_before = flow.model.lanes_sent;
    flow.send();
    flow.time_results(count, first, last);
    rate = real'(flow.model.lanes_sent - lanes_before - 32) / real'(last - first);
    $display("dr7_fine_rate: stencil %0d, %0d packets in %0d cycles", stencil, count, last - first);
    $display("METRIC samples_per_clock%s %0.2f", stencil ? "_stencil" : "", rate);
  end
  flow.stress();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(dr7_fine_rate)
