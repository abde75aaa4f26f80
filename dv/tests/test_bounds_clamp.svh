task automatic test_bounds_clamp(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  depth_t low;
  depth_t high;
  depth_state_t state;
  fmt_e fmt;
  int unsigned draw_id;
  flow = new(env, "bounds_clamp");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 303));
  flow.start_checker();
  draw_id = 0;

  for (int format = 0; format < 2; format++) begin
    fmt = fmt_e'(format);
    flow.set_surface(24, 16, 1, (format == 0) ? MSAA_1X : MSAA_4X, fmt);
    flow.clear(1, 1, flow.raster.encode_depth(0.5), 0);
    for (int draw = 0; draw < 32; draw++) begin
      values.delete();
      repeat (16) values.push_back(flow.raster.random_depth());
      state = cz_ref_model::make_state(fmt, cmp_e'($urandom_range(7)), $urandom_range(3) != 0);
      state.bounds_enable = $urandom_range(1);
      state.clamp_enable = $urandom_range(1);
      low = flow.raster.encode_depth(real'($urandom_range(500)) / 1000.0);
      high = flow.raster.encode_depth(0.5 + real'($urandom_range(500)) / 1000.0);
      state.bounds_min = low;
      state.bounds_max = high;
      low = flow.raster.encode_depth(real'($urandom_range(500)) / 1000.0);
      high = flow.raster.encode_depth(0.5 + real'($urandom_range(500)) / 1000.0);
      state.clamp_min = low;
      state.clamp_max = high;

      // Signed zero and infinities as range ends
      if (fmt == FMT_D32F && draw % 8 == 3) begin
        state.bounds_min = 32'h8000_0000;
        state.clamp_max  = 32'h7F80_0000;
      end
      flow.set_state(state);
      draw_id = (draw_id + 1) % 256;
      flow.draw_begin(draw_id);
      for (int unsigned tile_y = 0; tile_y < 2; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 3; tile_x++)
      flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 70);
      flow.raster.end_draw(draw_id);
      flow.send();
    end
    flow.decompress_and_check(0, 1);
  end
  flow.finish();
endtask
`CZ_TEST(bounds_clamp)
