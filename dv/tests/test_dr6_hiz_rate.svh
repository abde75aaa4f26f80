task automatic test_dr6_hiz_rate(cz_env env);
  cz_model_flow flow;
  longint unsigned first;
  longint unsigned last;
  int unsigned tiles_x;
  int unsigned tiles_y;
  int unsigned count;
  int unsigned draw_id;
  real rate;
  flow = new(env, "dr6_hiz_rate");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  flow.start_checker();
  draw_id = 0;

  for (int mode = 0; mode < 3; mode += 2) begin
    tiles_x = 32;
    tiles_y = (mode == 0) ? 32 : 8;
    flow.stress();
    flow.set_surface(tiles_x * 8, tiles_y * 8, 1, msaa_e'(mode), FMT_D24);
    flow.clear(1, 1, flow.raster.encode_depth(0.4), 0);
    flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));

    // Mixed stream under backpressure: hidden tiles and tiles in front
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_y = 0; tile_y < tiles_y; tile_y++)
    for (int unsigned tile_x = 0; tile_x < tiles_x; tile_x++)
    flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, flow.raster.encode_depth(
                             ((tile_x + tile_y) % 3 == 0) ? 0.3 : 0.8));
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.wait_model();

    // Reject stream at full speed, metadata resident
    flow.full_speed();
    for (int pass = 0; pass < 2; pass++) begin
      draw_id++;
      flow.draw_begin(draw_id);
      flow.wait_model();
      env.wait_cycles(200);
      for (int unsigned tile_y = 0; tile_y < tiles_y; tile_y++)
      for (int unsigned tile_x = 0; tile_x < tiles_x; tile_x++)
      flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, flow.raster.encode_depth(0.9));
      flow.raster.end_draw(draw_id);
      count = tiles_x * tiles_y;
      flow.send();
      flow.time_answers(count, first, last);
      rate = real'(count - 1) / real'(last - first);
      $display("dr6_hiz_rate: %0dx pass %0d, %0d rejected tiles in %0d cycles", 1 << mode, pass,
               count, last - first);
    end
    $display("METRIC tiles_rejected_per_clock_%0dx %0.3f", 1 << mode, rate);
    if (mode == 0) $display("METRIC tiles_rejected_per_clock %0.3f", rate);

    // Alternating rejected and fine tiles at full speed
    draw_id++;
    flow.draw_begin(draw_id);
    flow.wait_model();
    env.wait_cycles(200);
    for (int unsigned tile_y = 0; tile_y < tiles_y; tile_y++)
    for (int unsigned tile_x = 0; tile_x < tiles_x; tile_x++)
    flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, flow.raster.encode_depth(
                             (tile_x % 2 == 0) ? 0.95 : 0.05), 0, 4'b0001);
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.time_answers(count, first, last);
    $display("METRIC hiz_mixed_tiles_per_clock_%0dx %0.3f", 1 << mode,
             real'(count - 1) / real'(last - first));
    flow.decompress_and_check(0, 1);
  end
  flow.finish();
endtask
`CZ_TEST(dr6_hiz_rate)
