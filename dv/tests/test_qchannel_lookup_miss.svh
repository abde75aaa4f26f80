// Quiesce requested once the end-of-draw beat is taken, while the tiles of the
// draw still wait for their metadata fills and the rasterizer holds every packet.
task automatic test_qchannel_lookup_miss(cz_env env);
  int unsigned rounds = 4;
  cz_model_flow flow;
  cz_quiesce_image_check image;
  cz_scene shapes;
  cz_triangle_t triangle;
  packet_t held[$];
  packet_t tile_packets[$][$];
  hiz_out_t answer;
  bit accepted;
  bit denied;
  int unsigned next_packet;
  int unsigned draw_id;
  int unsigned tiles_answered;
  longint unsigned beats_wanted;
  flow = new(env, "qchannel_lookup_miss");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 823));
  env.auto_packets = 0;
  image = new(flow, 1);
  env.qchannel.accept_check = image;
  draw_id = 0;
  fork
    forever begin
      result_t result;
      env.results.get(result);
      flow.model.take_result(result);
    end
  join_none

  flow.set_surface(64, 48, 1, MSAA_4X, FMT_D32F);
  shapes = new(64, 48, 1, MSAA_4X, FMT_D32F);
  shapes.min_side = 4.0;
  shapes.max_side = 12.0;
  shapes.min_depth = 0.0;
  shapes.max_depth = 0.9;
  for (int round = 0; round < rounds; round++) begin
    // CLEAR of both planes empties the metadata cache, so every lookup of the
    // draw misses. Slow memory keeps the tiles ahead of the HiZ tester.
    env.cfg.axi_min_latency = 2;
    env.cfg.axi_max_latency = 60;
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
    flow.wait_model();
    env.cfg.axi_min_latency = 300;
    env.cfg.axi_max_latency = 400;

    // A small draw whose tiles and end-of-draw beat all go out, packets held
    draw_id = (draw_id + 1) % 256;
    flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
    flow.draw_begin(draw_id);
    repeat (1 + round % 2) begin
      triangle = shapes.random_triangle(0);
      triangle.back_facing = $urandom_range(1);
      void'(flow.raster.draw_triangle(triangle, draw_id));
    end
    flow.raster.end_draw(draw_id);
    tile_packets.delete();
    next_packet  = 0;
    beats_wanted = env.driver.tiles_sent + flow.raster.tiles.size();
    foreach (flow.raster.tiles[i]) begin
      flow.model.add_tile(flow.raster.tiles[i]);
      void'(env.tiles.try_put(flow.raster.tiles[i]));
      if (flow.raster.tiles[i].end_of_draw) continue;
      held.delete();
      do begin
        held.push_back(flow.raster.packets[next_packet]);
        flow.model.add_packet(flow.raster.packets[next_packet]);
        next_packet++;
      end while (!held[$].last);
      tile_packets.push_back(held);
    end
    flow.raster.clear_output();

    // Request in the clock after the end-of-draw beat is taken
    while (env.driver.tiles_sent < beats_wanted) env.wait_cycles(1);
    env.qchannel.lower();
    env.wait_cycles(20);
    env.check(env.hiz_answers.num() == 0, $sformatf(
              "round %0d: %0d tiles answered before the metadata fills, the lookups did not miss",
              round,
              env.hiz_answers.num()
              ));

    // Packets of rejected tiles are never sent
    tiles_answered = 0;
    while (tiles_answered < tile_packets.size()) begin
      env.hiz_answers.get(answer);
      flow.model.take_answer(answer);
      if (answer.answer == HIZ_REJECT) tile_packets[tiles_answered].delete();
      tiles_answered++;
    end
    env.wait_cycles(1000);
    held.delete();
    foreach (tile_packets[t]) foreach (tile_packets[t][p]) held.push_back(tile_packets[t][p]);
    if (held.size() != 0)
      env.check(env.qchannel.state == cz_qchannel_model::QRequest, $sformatf(
                "round %0d: %0d packets still held, channel in %s, expected a drain that waits",
                round,
                held.size(),
                env.qchannel.state.name()
                ));

    // Packets go out and the drain completes
    foreach (held[p]) void'(env.packets.try_put(held[p]));
    env.qchannel.wait_answer(accepted, denied);
    env.check(accepted, $sformatf("round %0d: request %s", round, denied ? "denied" : "cut"));
    if (accepted) env.qchannel.run_accept_check();
    env.wait_cycles($urandom_range(1, 20));
    env.qchannel.raise();
    env.qchannel.wait_run();
    if (accepted)
      env.check(
          flow.model.outstanding() == 0, $sformatf(
          "round %0d: %0d tiles or results owed after the drain", round, flow.model.outstanding()));
    else flow.wait_model();
  end

  env.cfg.axi_min_latency = 2;
  env.cfg.axi_max_latency = 60;
  env.auto_packets = 1;
  flow.start_checker();
  flow.decompress_and_check(0, 1);
  env.check(image.checked == rounds, $sformatf(
            "%0d accept checks ran, expected %0d", image.checked, rounds));
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_lookup_miss)
