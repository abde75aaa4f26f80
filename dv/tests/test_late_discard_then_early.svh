// Late Z draws whose shader discards, then early draws on the same pixels
task automatic test_late_discard_then_early(cz_env env);
  cz_model_flow flow;
  msaa_e modes[2] = '{MSAA_1X, MSAA_4X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  int unsigned draw_id;
  longint unsigned late_quads;
  flow = new(env, "late_discard_then_early");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 2101));
  flow.start_checker();
  draw_id = 0;

  for (int surface = 0; surface < 2; surface++) begin
    flow.set_surface(64, 32, 1, modes[surface], formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
    flow.set_state(cz_ref_model::make_state(formats[surface], CMP_LESS));
    late_quads = 0;
    for (int round = 0; round < 4; round++) begin
      // Many discards and a slow shader, so the early quads meet late ones in flight
      shader_knobs(env, 20, 300, 35, 30);
      draw_id++;
      flow.draw_begin(draw_id, 1, 0);
      for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
      flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, flow.raster.encode_depth(
                               0.3 - 0.05 * round));
      flow.raster.end_draw(draw_id);
      late_quads += covered_quads(flow.raster);
      flow.send();

      // Passes only where the late quads were discarded
      draw_id++;
      flow.draw_begin(draw_id);
      for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
      flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, flow.raster.encode_depth(
                               0.6 - 0.05 * round));
      flow.raster.end_draw(draw_id);
      flow.send();
    end
    late_settle(env, flow, "late_discard_then_early");
    env.check(flow.model.late_samples_discarded != 0,
              "late_discard_then_early: no sample discarded");
    flow.decompress_and_check(0, 1);
  end
  $display(
      "late_discard_then_early: %0d late quads, %0d quads and %0d samples discarded, %0d packets converted",
      late_quads, env.shader_model.quads_discarded, flow.model.late_samples_discarded,
      flow.model.converted_packets);
  env.check(flow.model.converted_packets != 0,
            "late_discard_then_early: no early packet met a late quad in flight");
  flow.finish();
endtask
`CZ_TEST(late_discard_then_early)
