task automatic test_tile_random_ops(cz_env env);
  cz_model_flow flow;
  cz_tile_stress stress;
  cz_scene shapes;
  cz_triangle_t triangle;
  depth_state_t state;
  cmp_e functions[6] = '{CMP_LESS, CMP_LESS, CMP_LEQUAL, CMP_GREATER, CMP_GEQUAL, CMP_ALWAYS};
  int unsigned widths[2] = '{96, 128};
  int unsigned heights[2] = '{48, 64};
  msaa_e modes[2] = '{MSAA_4X, MSAA_2X};
  fmt_e formats[2] = '{FMT_D32F, FMT_D24};
  int unsigned tiles_x;
  int unsigned tiles_y;
  int unsigned layer;
  int unsigned pick;
  int unsigned draw_id;
  int unsigned wrong;
  int unsigned wrong_total;
  int unsigned summaries_checked;
  int unsigned counts[5];  // draws, clears, decompresses, resummarizes, flushes
  bit clear_depth;
  bit clear_stencil;
  flow = new(env, "tile_random_ops");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 3232));
  flow.start_checker();
  stress = new(env, flow);
  draw_id = 0;
  wrong_total = 0;
  summaries_checked = 0;
  counts = '{default: 0};

  for (int pass = 0; pass < 2; pass++) begin
    flow.set_surface(widths[pass], heights[pass], 2, modes[pass], formats[pass]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h40);
    stress.make_noise();
    tiles_x = widths[pass] / 8;
    tiles_y = heights[pass] / 8;
    shapes = new(widths[pass], heights[pass], 2, modes[pass], formats[pass]);
    shapes.min_side = 4.0;
    shapes.max_side = 48.0;
    shapes.min_depth = 0.05;
    shapes.max_depth = 0.95;

    for (int step = 0; step < 40; step++) begin
      pick = $urandom_range(99);
      if (pick < 55) begin
        // Draw over random tiles of the surface, in every block state
        state = cz_ref_model::make_state(formats[pass], functions[$urandom_range(5)],
                                         $urandom_range(4) != 0);
        if ($urandom_range(3) == 0) begin
          state.stencil_enable = 1;
          state.front = random_face();
          state.back = random_face();
        end
        flow.set_state(state);
        draw_id = (draw_id + 1) % 256;
        flow.draw_begin(draw_id);
        repeat ($urandom_range(
            10, 60
        ))
        stress.draw_tile(draw_id, $urandom_range(1), $urandom_range(tiles_x - 1), $urandom_range(
                         tiles_y - 1), $urandom_range(4));
        repeat ($urandom_range(
            3
        )) begin
          triangle = shapes.random_triangle($urandom_range(1));
          triangle.back_facing = $urandom_range(1);
          void'(flow.raster.draw_triangle(triangle, draw_id));
        end
        flow.raster.end_draw(draw_id);
        flow.send();
        counts[0]++;
      end else if (pick < 65) begin
        // Either plane or both, behind the draws still in flight
        clear_depth   = $urandom_range(2) != 0;
        clear_stencil = !clear_depth || $urandom_range(1) != 0;
        flow.clear(clear_depth, clear_stencil, flow.raster.encode_depth(
                   0.5 + real'($urandom_range(500)) / 1000.0), 8'($urandom));
        counts[1]++;
      end else if (pick < 77) begin
        flow.decompress($urandom_range(1));
        counts[2]++;
      end else if (pick < 92) begin
        // Bounds of the summarized layer against the exact buffer, unless draws follow at once
        layer = $urandom_range(1);
        flow.command(env.words_resummarize(8'(layer)));
        counts[3]++;
        if ($urandom_range(4) < 3) begin
          flow.flush_and_wait(1_000_000);
          wrong = stress.bounds_mismatches(layer);
          summaries_checked++;
          $display(
              "tile_random_ops: step %0d, layer %0d summarized, %0d tiles with bounds not exact",
              step, layer, wrong);
          wrong_total += wrong;
        end
      end else begin
        // Compressed image against the codec model, blocks left RAW by DECOMPRESS allowed
        flow.flush_and_wait(1_000_000);
        for (int unsigned layer_index = 0; layer_index < 2; layer_index++)
        stress.check.check_layer(layer_index, 1);
        counts[4]++;
      end
    end

    flow.flush_and_wait(1_000_000);
    stress.check.clear_counts();
    for (int unsigned layer_index = 0; layer_index < 2; layer_index++)
    stress.check.check_layer(layer_index, 1);
    stress.check.report(pass == 0 ? "4x D32F" : "2x D24");
    flow.decompress_and_check(0, 2);
  end
  $display(
      "tile_random_ops: %0d draws, %0d clears, %0d decompresses, %0d resummarizes (%0d checked), %0d flushes",
      counts[0], counts[1], counts[2], counts[3], summaries_checked, counts[4]);
  stress.check.finish();
  env.check(summaries_checked != 0, "tile_random_ops: no RESUMMARIZE was checked");
  env.check(wrong_total == 0, $sformatf(
            "tile_random_ops: %0d tiles with bounds other than their exact contents after RESUMMARIZE",
            wrong_total
            ));
  flow.finish();
endtask
`CZ_TEST(tile_random_ops)
