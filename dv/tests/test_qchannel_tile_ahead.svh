// Quiesce with the tile channel ahead of the packet channel: every tile and the
// end-of-draw beat taken and answered, packets of answered tiles still held
// by the rasterizer when the request comes.
task automatic test_qchannel_tile_ahead(cz_env env);
  cz_model_flow flow;
  cz_quiesce_image_check image;
  packet_t held[$];
  packet_t tile_packets[$][$];
  hiz_out_t answer;
  bit accepted;
  bit denied;
  int unsigned next_packet;
  int unsigned draw_id;
  int unsigned tiles_sent;
  int unsigned released;
  flow = new(env, "qchannel_tile_ahead");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 816));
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
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
  for (int round = 0; round < 4; round++) begin
    // One or two draws; tiles and end-of-draw beats go out, packets wait
    tile_packets.delete();
    tiles_sent = 0;
    repeat (1 + round % 2) begin
      draw_id = (draw_id + 1) % 256;
      flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
      flow.draw_begin(draw_id);
      qchannel_random_draw(flow, 64, 48, 1, MSAA_4X, FMT_D32F, draw_id, 3);
      next_packet = 0;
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
        tiles_sent++;
      end
      flow.raster.clear_output();
    end

    // Wait for every answer, keeping the packets of the tiles not rejected
    for (int unsigned tile = 0; tile < tiles_sent; tile++) begin
      env.hiz_answers.get(answer);
      flow.model.take_answer(answer);
      if (answer.answer == HIZ_REJECT) tile_packets[tile].delete();
    end
    env.wait_cycles(20);
    env.check(env.tiles.num() == 0, "end-of-draw beats not taken");

    // Release all but some packets, then request
    held.delete();
    foreach (tile_packets[t]) foreach (tile_packets[t][p]) held.push_back(tile_packets[t][p]);
    released = (round < 2) ? 0 : $urandom_range(held.size() / 2);
    for (int unsigned p = 0; p < released; p++) void'(env.packets.try_put(held[p]));
    env.wait_cycles($urandom_range(0, 20));
    env.qchannel.lower();

    // No deny: no command waits and no draw is open. No accept while packets are missing.
    env.wait_cycles(300);
    if (held.size() > released)
      env.check(env.qchannel.state == cz_qchannel_model::QRequest, $sformatf(
                "round %0d: %0d packets still held, channel in %s, expected a drain that waits",
                round,
                held.size() - released,
                env.qchannel.state.name()
                ));
    for (int unsigned p = released; p < held.size(); p++) void'(env.packets.try_put(held[p]));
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

  env.auto_packets = 1;
  flow.start_checker();
  flow.decompress_and_check(0, 1);
  env.check(image.checked == 4, $sformatf("%0d accept checks ran, expected 4", image.checked));
  qchannel_finish(env);
  flow.finish();
endtask
`CZ_TEST(qchannel_tile_ahead)
