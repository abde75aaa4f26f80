// One packet in a random slot covering part of one random quad
function automatic void one_quad_tile(cz_raster raster, draw_id_t draw_id, int unsigned tile_x,
                                      int unsigned tile_y, depth_t values[$]);
  tile_t tile;
  packet_t packet;
  packet_t tile_packets[$];
  smask_t lanes;
  int unsigned width;
  int unsigned quad;
  width = 4 * raster.samples;
  quad = $urandom_range(PktSamples / width - 1);
  tile = raster.make_tile(draw_id, 0, tile_x, tile_y, '0, '0);
  packet = '0;
  packet.pkt_slot = 3'($urandom_range(raster.slot_count() - 1));
  lanes = raster.inside_lanes(tile_x, tile_y, packet.pkt_slot);
  do begin
    for (int unsigned j = 0; j < width; j++)
    packet.coverage[quad*width+j] = lanes[quad*width+j] && ($urandom_range(1) == 1);
  end while (packet.coverage == '0);
  for (int unsigned lane = 0; lane < PktSamples; lane++)
  packet.depth[lane] = values[$urandom_range(values.size()-1)];
  tile_packets.push_back(packet);
  raster.fit_range(tile, tile_packets);
  raster.covered_samples += raster.count_lanes(tile_packets);
  raster.push_tile(tile, tile_packets);
endfunction

// Tile visits with one late quad each until every scoreboard visit record is
// in use, with more visits queued behind them, then released
task automatic test_sb_visit_records(cz_env env);
  cz_model_flow flow;
  msaa_e modes[2] = '{MSAA_1X, MSAA_4X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  int unsigned sizes[2] = '{128, 64};
  depth_t values[$];
  int unsigned order[$];
  int unsigned tiles_x;
  int unsigned tiles;
  int unsigned draw_id;
  flow = new(env, "sb_visit_records");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 2611));
  flow.start_checker();
  draw_id = 0;

  // 256 distinct tiles in one draw at 1x, 64 tiles in four draws at 4x
  for (int surface = 0; surface < 2; surface++) begin
    flow.set_surface(sizes[surface], sizes[surface], 1, modes[surface], formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
    flow.set_state(cz_ref_model::make_state(formats[surface], CMP_LESS));
    values.delete();
    repeat (16)
    values.push_back(flow.raster.encode_depth(0.05 + real'($urandom_range(900)) / 1000.0));
    tiles_x = sizes[surface] / 8;
    tiles   = tiles_x * tiles_x;

    // Every quad held, so each visit keeps its record
    shader_knobs(env, 1, 200, 20, 20);
    env.cfg.shader_ready_pct = 100;
    env.cfg.shader_hold_returns = 1;
    env.shader_model.clear_statistics();
    for (int draw = 0; draw < NumSbEntries / tiles; draw++) begin
      draw_id++;
      flow.draw_begin(draw_id, 1, 0);
      order.delete();
      for (int unsigned t = 0; t < tiles; t++) order.push_back(t);
      order.shuffle();
      foreach (order[i])
      one_quad_tile(flow.raster, draw_id, order[i] % tiles_x, order[i] / tiles_x, values);
      flow.raster.end_draw(draw_id);
      flow.send();
    end
    wait_held(env, NumSbEntries, 200_000);

    // Visits behind them wait for a record and a tag
    draw_id++;
    flow.draw_begin(draw_id, 1, 0);
    for (int unsigned t = 0; t < 16; t++)
    one_quad_tile(flow.raster, draw_id, $urandom_range(tiles_x - 1), t % tiles_x, values);
    flow.raster.end_draw(draw_id);
    flow.send();
    env.wait_cycles(2000);
    env.check(env.shader_model.held_count() == NumSbEntries, $sformatf(
              "sb_visit_records: shader holds %0d quads, expected %0d",
              env.shader_model.held_count(),
              NumSbEntries
              ));
    env.check(env.shader_model.held_tiles() == NumSbEntries, $sformatf(
              "sb_visit_records: held quads come from %0d tile visits, expected %0d",
              env.shader_model.held_tiles(),
              NumSbEntries
              ));
    env.check(env.shader_model.requests_taken == NumSbEntries, $sformatf(
              "sb_visit_records: %0d shader requests while every record is in use, expected %0d",
              env.shader_model.requests_taken,
              NumSbEntries
              ));

    env.cfg.shader_hold_returns = 0;
    late_settle(env, flow, "sb_visit_records");
    env.check(env.shader_model.requests_taken == NumSbEntries + 16, $sformatf(
              "sb_visit_records: %0d shader requests, expected %0d",
              env.shader_model.requests_taken,
              NumSbEntries + 16
              ));
    flow.decompress_and_check(0, 1);
  end
  flow.finish();
endtask
`CZ_TEST(sb_visit_records)
