task automatic test_compress_formats(cz_env env);
  cz_model_flow flow;
  cz_compress_check check;
  depth_t values[$];
  int unsigned draw_id;
  real depth;
  flow = new(env, "compress_formats");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 2121));
  flow.start_checker();
  check   = new(env, flow);
  draw_id = 0;

  for (int mode = 0; mode < 2; mode++) begin
    if (mode == 0) flow.set_surface(64, 64, 1, MSAA_1X, FMT_D24);
    else flow.set_surface(64, 64, 1, MSAA_4X, FMT_D32F);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
    flow.set_state(cz_ref_model::make_state(flow.raster.fmt, CMP_LESS));
    values.delete();
    repeat (16)
    values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

    // Planes, edges, noise, untouched tiles and planes across a power of two
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned tile_y = 0; tile_y < 8; tile_y++) begin
      for (int unsigned tile_x = 0; tile_x < 8; tile_x++) begin
        depth = 0.2 + real'($urandom_range(600)) / 1000.0;
        case ((tile_y * 8 + tile_x) % 6)
          0:
          check.plane_tile(draw_id, 0, tile_x, tile_y, depth, real'($urandom_range(200
                           )) / 10000.0 - 0.01, real'($urandom_range(200)) / 10000.0 - 0.01);
          1:
          check.edge_tile(draw_id, 0, tile_x, tile_y, depth, 0.002, -0.003, real'($urandom_range(
                          1, 7)), real'($urandom_range(1, 7)));
          2: begin
            check.plane_tile(draw_id, 0, tile_x, tile_y, depth + 0.1, 0.004, 0.001);
            check.edge_tile(draw_id, 0, tile_x, tile_y, depth - 0.1, -0.001, 0.002,
                            real'($urandom_range(1, 7)), real'($urandom_range(1, 7)));
          end
          3: flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 100);
          4: ;
          default: check.plane_tile(draw_id, 0, tile_x, tile_y, 0.49, 0.003, 0.002);
        endcase
      end
    end
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.flush_and_wait();

    check.clear_counts();
    check.check_layer(0);
    check.report(mode == 0 ? "D24 1x" : "D32F 4x");
    env.check(
        check.wanted[BLK_QUARTER] != 0 && check.wanted[BLK_HALF] != 0 &&
                  check.wanted[BLK_RAW] != 0 && check.wanted[BLK_CLEARED] != 0,
        "compress_formats: the stimulus does not give every state");
    flow.decompress_and_check(0, 1);
  end
  check.finish();
  flow.finish();
endtask
`CZ_TEST(compress_formats)
