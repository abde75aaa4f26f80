task automatic test_compress_occluders(cz_env env);
  localparam int unsigned TileX = 3;
  localparam int unsigned TileY = 2;
  cz_model_flow flow;
  cz_compress_check check;
  longint unsigned rejects;
  meta_entry_t meta;
  int unsigned draw_id;
  real left;
  real top;
  flow = new(env, "compress_occluders");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 2222));
  flow.start_checker();
  check   = new(env, flow);
  draw_id = 0;

  // 128 tiles of 1 KiB, twice the tile cache
  flow.set_surface(128, 64, 1, MSAA_4X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));

  // Four quarter-tile occluders, the tile evicted after each
  for (int quadrant = 0; quadrant < 4; quadrant++) begin
    left = 8.0 * TileX + 4.0 * (quadrant % 2);
    top  = 8.0 * TileY + 4.0 * (quadrant / 2);
    draw_id++;
    flow.draw_begin(draw_id);
    void'(flow.raster.draw_triangle(
        cz_compress_check::triangle(
            left, top, left + 4.0, top, left, top + 4.0, 0.3, 0.3, 0.3
        ),
        draw_id
    ));
    void'(flow.raster.draw_triangle(
        cz_compress_check::triangle(
            left + 4.0, top, left + 4.0, top + 4.0, left, top + 4.0, 0.3, 0.3, 0.3
        ),
        draw_id
    ));
    flow.raster.end_draw(draw_id);
    draw_id++;
    flow.draw_begin(draw_id);
    cover_other_tiles(flow, draw_id, TileX, TileY, flow.raster.encode_depth(0.9 - 0.1 * quadrant));
    flow.raster.end_draw(draw_id);
    flow.send();
  end
  flow.wait_model();

  // The merged occluders hide a tile behind them
  rejects = flow.model.tiles_answered[HIZ_REJECT];
  draw_id++;
  flow.draw_begin(draw_id);
  flow.raster.uniform_tile(draw_id, 0, TileX, TileY, flow.raster.encode_depth(0.5));
  flow.raster.end_draw(draw_id);
  flow.send();
  flow.wait_model();
  rejects = flow.model.tiles_answered[HIZ_REJECT] - rejects;
  $display("compress_occluders: %0d rejects for the tile behind the occluders", rejects);

  flow.flush_and_wait();
  meta = env.mem.read_word64(flow.model.meta_address(flow.model.tile_index(0, TileX, TileY)));
  $display("compress_occluders: zmax %06h, exact maximum %06h", meta.zmax, hiz_of(
           flow.raster.encode_depth(0.3), FMT_D24));
  check.check_layer(0);
  check.report("after the occluders");
  flow.decompress_and_check(0, 1);
  check.finish();
  env.check(rejects == 1, $sformatf(
            "compress_occluders: %0d rejects for the tile behind the occluders, expected 1", rejects
            ));
  env.check(meta.zmax == hiz_of(flow.raster.encode_depth(0.3), FMT_D24), $sformatf(
            "compress_occluders: zmax %06h after the occluders, exact maximum %06h",
            meta.zmax,
            hiz_of(
                flow.raster.encode_depth(0.3), FMT_D24
            )
            ));
  flow.finish();
endtask
`CZ_TEST(compress_occluders)
