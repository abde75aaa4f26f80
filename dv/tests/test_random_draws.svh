task automatic test_random_draws(cz_env env);
  cz_model_flow flow;
  cz_scene shapes;
  cz_triangle_t triangle;
  depth_state_t state;
  int unsigned widths[3] = '{4096, 1000, 333};
  int unsigned heights[3] = '{8, 37, 61};
  int unsigned layer_counts[3] = '{2, 3, 2};
  msaa_e modes[3] = '{MSAA_1X, MSAA_4X, MSAA_2X};
  fmt_e formats[3] = '{FMT_D24, FMT_D32F, FMT_D24};
  int unsigned draw_id;
  flow = new(env, "random_draws");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 404));
  flow.start_checker();
  draw_id = 0;

  for (int surface = 0; surface < 3; surface++) begin
    flow.set_surface(widths[surface], heights[surface], layer_counts[surface], modes[surface],
                     formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h40);
    shapes = new(widths[surface], heights[surface], layer_counts[surface], modes[surface],
                 formats[surface]);
    shapes.min_side = 4.0;
    shapes.max_side = (widths[surface] > 1000) ? 160.0 : 80.0;
    shapes.min_depth = 0.0;
    shapes.max_depth = 1.0;
    for (int draw = 0; draw < 24; draw++) begin
      state = cz_ref_model::make_state(formats[surface], cmp_e'($urandom_range(7)),
                                       $urandom_range(3) != 0);
      if ($urandom_range(3) == 0) begin
        state.depth_func  = CMP_LESS;
        state.depth_write = 1;
      end
      if ($urandom_range(3) == 0) begin
        state.stencil_enable = 1;
        state.front = random_face();
        state.back = random_face();
      end
      if ($urandom_range(5) == 0) begin
        state.bounds_enable = 1;
        state.bounds_min = flow.raster.encode_depth(0.2);
        state.bounds_max = flow.raster.encode_depth(0.8);
      end
      if ($urandom_range(5) == 0) begin
        state.clamp_enable = 1;
        state.clamp_min = flow.raster.encode_depth(0.1);
        state.clamp_max = flow.raster.encode_depth(0.7);
      end
      flow.set_state(state);
      draw_id = (draw_id + 1) % 256;
      flow.draw_begin(draw_id);
      repeat ($urandom_range(
          6
      )) begin
        triangle = shapes.random_triangle($urandom_range(layer_counts[surface] - 1));
        triangle.back_facing = $urandom_range(1);
        void'(flow.raster.draw_triangle(triangle, draw_id));
      end
      flow.raster.end_draw(draw_id);
      flow.send();
    end
    flow.decompress_and_check(0, layer_counts[surface]);
  end
  flow.finish();
endtask
`CZ_TEST(random_draws)
