// Shader-written depth under LESS and GREATER, clamp off and on, both formats
task automatic test_depth_export(cz_env env);
  cz_model_flow flow;
  depth_state_t state;
  depth_t values[$];
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  msaa_e modes[2] = '{MSAA_2X, MSAA_4X};
  cmp_e funcs[2] = '{CMP_LESS, CMP_GREATER};
  int unsigned draw_id;
  longint unsigned rejects_before;
  flow = new(env, "depth_export");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  env.cfg.export_special_pct = 40;
  void'($urandom(env.cfg.seed + 2303));
  flow.start_checker();
  draw_id = 0;

  for (int format = 0; format < 2; format++) begin
    flow.set_surface(48, 24, 2, modes[format], formats[format]);
    flow.clear(1, 1, flow.raster.encode_depth(0.5), 8'h00);
    values.delete();
    repeat (12) values.push_back(flow.raster.random_depth());

    // Inverted clamp range on fresh bounds: every exported lane lands on
    // clamp_max below the cleared value, and an unclamped GREATER draw above it
    // must not be rejected
    state = cz_ref_model::make_state(formats[format], CMP_LESS);
    state.clamp_enable = 1;
    state.clamp_min = flow.raster.encode_depth(0.75);
    state.clamp_max = flow.raster.encode_depth(0.25);
    flow.set_state(state);
    shader_knobs(env, 1, 80, 0, 0);
    draw_id++;
    flow.draw_begin(draw_id, 0, 1);
    for (int unsigned tile_x = 0; tile_x < 6; tile_x++)
    flow.raster.value_tile(draw_id, 0, tile_x, 0, values, 100, 0, 0);
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.set_state(cz_ref_model::make_state(formats[format], CMP_GREATER));
    rejects_before = flow.model.tiles_answered[HIZ_REJECT];
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_x = 0; tile_x < 6; tile_x++)
    flow.raster.uniform_tile(draw_id, 0, tile_x, 0, flow.raster.encode_depth(0.3));
    flow.raster.end_draw(draw_id);
    flow.send();
    late_settle(env, flow, "depth_export inverted clamp");
    env.check(flow.model.tiles_answered[HIZ_REJECT] == rejects_before,
              "depth_export: a tile was rejected after the inverted clamp export");
    flow.decompress_and_check(0, 1);
    flow.clear(1, 1, flow.raster.encode_depth(0.5), 8'h00);
    for (int func = 0; func < 2; func++) begin
      // Clamp off, on, and on with an inverted range, which clamps every lane to clamp_max
      for (int clamp = 0; clamp < 3; clamp++) begin
        state = cz_ref_model::make_state(formats[format], funcs[func]);
        if (clamp != 0) begin
          state.clamp_enable = 1;
          state.clamp_min = flow.raster.encode_depth(clamp == 1 ? 0.25 : 0.75);
          state.clamp_max = flow.raster.encode_depth(clamp == 1 ? 0.75 : 0.25);
        end
        flow.set_state(state);

        // Export alone, then export with discards, each over every tile of a layer
        for (int late_z = 0; late_z < 2; late_z++) begin
          shader_knobs(env, 1, 80, late_z ? 15 : 0, late_z ? 20 : 0);
          draw_id++;
          flow.draw_begin(draw_id, late_z, 1);
          for (int unsigned tile_y = 0; tile_y < 3; tile_y++)
          for (int unsigned tile_x = 0; tile_x < 6; tile_x++)
          flow.raster.value_tile(draw_id, (tile_x + late_z) % 2, tile_x, tile_y, values, 80,
                                 tile_y % 2, 0);
          flow.raster.end_draw(draw_id);
          flow.send();
        end

        // Early draw that reads back what was stored
        draw_id++;
        flow.draw_begin(draw_id);
        for (int unsigned tile_y = 0; tile_y < 3; tile_y++)
        for (int unsigned tile_x = 0; tile_x < 6; tile_x++)
        flow.raster.value_tile(draw_id, tile_x % 2, tile_x, tile_y, values, 50, 0, 0);
        flow.raster.end_draw(draw_id);
        flow.send();
      end
    end
    late_settle(env, flow, "depth_export");
    flow.decompress_and_check(0, 2);
  end
  flow.finish();
endtask
`CZ_TEST(depth_export)
