// Random draws, early and late mixed, with random state, discards, exported
// depth, backpressure and queries
task automatic test_random_late_mix(cz_env env);
  cz_model_flow flow;
  cz_query_check queries;
  cz_scene shapes;
  cz_triangle_t triangle;
  depth_state_t state;
  int unsigned widths[2] = '{160, 96};
  int unsigned heights[2] = '{48, 40};
  int unsigned layer_counts[2] = '{2, 1};
  msaa_e modes[2] = '{MSAA_2X, MSAA_4X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  int unsigned draw_id;
  int unsigned mode;
  int unsigned late_draws;
  flow = new(env, "random_late_mix");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed * 7919 + 2606));
  queries = new(env, flow);
  flow.start_checker();
  draw_id = 0;
  late_draws = 0;

  for (int surface = 0; surface < 2; surface++) begin
    flow.set_surface(widths[surface], heights[surface], layer_counts[surface], modes[surface],
                     formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h40);
    shapes = new(widths[surface], heights[surface], layer_counts[surface], modes[surface],
                 formats[surface]);
    shapes.min_side = 4.0;
    shapes.max_side = 64.0;
    shapes.min_depth = 0.0;
    shapes.max_depth = 1.0;
    queries.begin_slot(0);
    for (int draw = 0; draw < 20; draw++) begin
      if (draw == 5) queries.begin_slot(1);
      if (draw == 15) queries.end_slot(1);
      state = cz_ref_model::make_state(formats[surface], cmp_e'($urandom_range(7)),
                                       $urandom_range(3) != 0);
      if ($urandom_range(2) == 0) begin
        state.depth_func  = ($urandom_range(1) == 0) ? CMP_LESS : CMP_GREATER;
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
      if ($urandom_range(3) == 0) begin
        state.clamp_enable = 1;
        state.clamp_min = flow.raster.encode_depth(0.1);
        state.clamp_max = flow.raster.encode_depth(0.7);
      end
      flow.set_state(state);

      // Early, late Z, depth export, or both
      mode = $urandom_range(99);
      mode = (mode < 40) ? 0 : (mode < 70) ? 1 : (mode < 85) ? 2 : 3;
      if (mode != 0) late_draws++;
      env.cfg.shader_min_latency = $urandom_range(0, 10);
      env.cfg.shader_max_latency = env.cfg.shader_min_latency + $urandom_range(0, 150);
      env.cfg.shader_discard_pct = $urandom_range(0, 30);
      env.cfg.shader_sample_discard_pct = $urandom_range(0, 40);
      env.cfg.shader_ready_pct = $urandom_range(30, 100);
      env.cfg.export_special_pct = $urandom_range(0, 50);
      draw_id = (draw_id + 1) % 256;
      flow.draw_begin(draw_id, mode[0], mode[1]);
      repeat ($urandom_range(
          1, 5
      )) begin
        triangle = shapes.random_triangle($urandom_range(layer_counts[surface] - 1));
        triangle.back_facing = $urandom_range(1);
        void'(flow.raster.draw_triangle(triangle, draw_id));
      end
      flow.raster.end_draw(draw_id);
      flow.send();
    end
    queries.end_slot(0);
    queries.check_results();
    late_settle(env, flow, "random_late_mix");
    flow.decompress_and_check(0, layer_counts[surface]);
  end
  $display("random_late_mix: %0d late draws, %0d late quads, %0d converted packets", late_draws,
           flow.model.late_quads_applied, flow.model.converted_packets);
  env.check(flow.model.late_quads_applied != 0, "random_late_mix: no late quad was tested");
  flow.finish();
endtask
`CZ_TEST(random_late_mix)
