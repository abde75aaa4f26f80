// Every shader request field against the rasterizer's packets, on every MSAA
// mode, far tile coordinates, layers and non-canonical lane depths
task automatic test_shader_req_fields(cz_env env);
  cz_model_flow flow;
  cz_triangle_t triangle;
  depth_t values[$];
  tile_t tile;
  packet_t tile_packets[$];
  packet_t packet;
  int unsigned widths[3] = '{4096, 200, 64};
  int unsigned heights[3] = '{16, 40, 64};
  int unsigned layer_counts[3] = '{2, 3, 1};
  msaa_e modes[3] = '{MSAA_1X, MSAA_2X, MSAA_4X};
  fmt_e formats[3] = '{FMT_D24, FMT_D32F, FMT_D24};
  int unsigned tiles_x;
  int unsigned tiles_y;
  int unsigned tile_x;
  int unsigned tile_y;
  int unsigned draw_id;
  longint unsigned requests_before;
  longint unsigned late_quads;
  flow = new(env, "shader_req_fields");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 2808));
  flow.start_checker();
  draw_id = 0;

  for (int surface = 0; surface < 3; surface++) begin
    flow.set_surface(widths[surface], heights[surface], layer_counts[surface], modes[surface],
                     formats[surface]);
    flow.clear(1, 1, flow.raster.encode_depth(0.9), 8'h00);
    flow.set_state(cz_ref_model::make_state(formats[surface], CMP_ALWAYS));
    tiles_x = (widths[surface] + 7) / 8;
    tiles_y = (heights[surface] + 7) / 8;
    values.delete();
    repeat (24) values.push_back(flow.raster.random_depth());
    shader_knobs(env, 0, 100, 5, 10);
    requests_before = env.shader_model.requests_taken;
    late_quads = 0;

    // Random lanes of non-canonical depths on corner, edge and random tiles
    for (int draw = 0; draw < 3; draw++) begin
      draw_id++;
      flow.draw_begin(draw_id, 1, draw == 2);
      for (int i = 0; i < 12; i++) begin
        case (i)
          0: begin
            tile_x = 0;
            tile_y = 0;
          end
          1: begin
            tile_x = tiles_x - 1;
            tile_y = tiles_y - 1;
          end
          2: begin
            tile_x = tiles_x - 1;
            tile_y = 0;
          end
          default: begin
            tile_x = $urandom_range(tiles_x - 1);
            tile_y = $urandom_range(tiles_y - 1);
          end
        endcase
        flow.raster.value_tile(draw_id, $urandom_range(layer_counts[surface] - 1), tile_x, tile_y,
                               values, 40, $urandom_range(1), 1);
      end

      // A packet with no covered lane next to one with a single lane
      tile = flow.raster.make_tile(draw_id, layer_counts[surface] - 1, tiles_x - 1, 1, '0, '0, 1);
      tile_packets.delete();
      packet = '0;
      packet.pkt_slot = 0;
      tile_packets.push_back(packet);
      packet.pkt_slot = 1;
      packet.coverage[PktSamples-1] = 1'b1;
      packet.depth[PktSamples-1] = values[0];
      tile_packets.push_back(packet);
      flow.raster.push_tile(tile, tile_packets);
      flow.raster.end_draw(draw_id);
      late_quads += covered_quads(flow.raster);
      flow.send();
    end

    // Two overlapping late Z triangles of draws 17 and 18 on one quad
    for (int draw = 17; draw <= 18; draw++) begin
      flow.draw_begin(draw, 1, 0);
      triangle.layer = 0;
      triangle.back_facing = 0;
      triangle.x = '{8.0, 12.0, 8.0};
      triangle.y = '{8.0, 8.0, 12.0};
      triangle.z = '{0.2 + 0.1 * (draw - 17), 0.3, 0.4};
      void'(flow.raster.draw_triangle(triangle, draw));
      flow.raster.end_draw(draw);
      late_quads += covered_quads(flow.raster);
      flow.send();
    end
    late_settle(env, flow, "shader_req_fields");
    env.check(env.shader_model.requests_taken - requests_before == late_quads, $sformatf(
              "shader_req_fields: %0d shader requests for %0d covered late quads",
              env.shader_model.requests_taken - requests_before,
              late_quads
              ));
    flow.decompress_and_check(0, layer_counts[surface]);
    draw_id = 20 * (surface + 1);
  end
  flow.finish();
endtask
`CZ_TEST(shader_req_fields)
