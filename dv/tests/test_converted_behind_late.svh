// Early packets behind late quads held by the shader are converted, others pass
task automatic test_converted_behind_late(cz_env env);
  cz_model_flow flow;
  msaa_e modes[3] = '{MSAA_2X, MSAA_4X, MSAA_1X};
  fmt_e formats[3] = '{FMT_D24, FMT_D32F, FMT_D32F};
  int unsigned draw_id;
  longint unsigned held_late;
  longint unsigned early_before;
  longint unsigned converted_before;
  longint unsigned free_packets;
  longint unsigned waited;
  int unsigned slots;
  flow = new(env, "converted_behind_late");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 2202));
  flow.start_checker();
  draw_id = 0;

  for (int surface = 0; surface < 3; surface++) begin
    flow.set_surface(64, 32, 1, modes[surface], formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
    flow.set_state(cz_ref_model::make_state(formats[surface], CMP_LESS));
    slots = flow.raster.slot_count();
    for (int round = 0; round < 3; round++) begin
      // Late quads on the left half, held by the shader
      shader_knobs(env, 1, 30, 40, 20);
      env.cfg.shader_hold_returns = 1;
      held_late = env.shader_model.held_count();
      draw_id++;
      flow.draw_begin(draw_id, 1, 0);
      for (int unsigned tile_y = 0; tile_y < 2; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 4; tile_x++)
      flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, flow.raster.encode_depth(
                               0.5 - 0.1 * round));
      flow.raster.end_draw(draw_id);
      held_late += covered_quads(flow.raster);
      flow.send();
      wait_held(env, held_late);
      env.check(env.shader_model.held_count() == held_late, $sformatf(
                "converted_behind_late: shader holds %0d quads, expected %0d",
                env.shader_model.held_count(),
                held_late
                ));

      // Early draw over the whole surface: the left half must be converted,
      // the right half must not wait for the shader
      early_before = flow.model.early_packet_results;
      converted_before = flow.model.converted_packets;
      draw_id++;
      flow.draw_begin(draw_id);
      for (int unsigned tile_y = 0; tile_y < 2; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
      flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, flow.raster.encode_depth(
                               0.7 - 0.1 * round));
      flow.raster.end_draw(draw_id);
      free_packets = 2 * 4 * slots;
      flow.send();
      waited = 0;
      while (flow.model.early_packet_results < early_before + free_packets && waited < 20_000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.check(flow.model.early_packet_results == early_before + free_packets, $sformatf(
                "converted_behind_late: %0d early results with the shader stalled, expected %0d",
                flow.model.early_packet_results - early_before,
                free_packets
                ));
      wait_held(env, held_late * 2, 20_000);
      env.check(env.shader_model.held_count() == 2 * held_late, $sformatf(
                "converted_behind_late: shader holds %0d quads after the early draw, expected %0d",
                env.shader_model.held_count(),
                2 * held_late
                ));

      env.cfg.shader_hold_returns = 0;
      late_settle(env, flow, "converted_behind_late");
      env.check(flow.model.converted_packets == converted_before + 2 * 4 * slots, $sformatf(
                "converted_behind_late: %0d packets converted, expected %0d",
                flow.model.converted_packets - converted_before,
                2 * 4 * slots
                ));
    end
    flow.decompress_and_check(0, 1);
  end
  flow.finish();
endtask
`CZ_TEST(converted_behind_late)
