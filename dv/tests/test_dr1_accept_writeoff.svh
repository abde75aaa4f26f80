task automatic test_dr1_accept_writeoff(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  longint unsigned accepts;
  flow = new(env, "dr1_accept_writeoff");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 707));
  flow.start_checker();

  // 512 tiles of 256 bytes, twice the tile cache
  flow.set_surface(256, 128, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(0.5), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.3 + real'($urandom_range(200)) / 1000.0));

  // Varied contents on the tile, then other tiles through every slot
  flow.draw_begin(1);
  flow.raster.value_tile(1, 0, 5, 3, values, 100);
  flow.raster.end_draw(1);
  flow.draw_begin(2);
  cover_other_tiles(flow, 2, 5, 3, flow.raster.encode_depth(0.2));
  flow.raster.end_draw(2);
  flow.send();

  // Write-off draw in front of every sample, expected to be accepted
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS, 0));
  flow.draw_begin(3);
  flow.raster.uniform_tile(3, 0, 5, 3, flow.raster.encode_depth(0.1));
  flow.raster.end_draw(3);
  flow.send();
  flow.wait_model();
  accepts = flow.model.tiles_answered[HIZ_ACCEPT];

  // Fine draw against the real contents, then eviction
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(4);
  flow.raster.value_tile(4, 0, 5, 3, values, 100);
  flow.raster.end_draw(4);
  flow.draw_begin(5);
  cover_other_tiles(flow, 5, 5, 3, flow.raster.encode_depth(0.15));
  flow.raster.end_draw(5);
  flow.send();
  $display("dr1_accept_writeoff: write-off tile answered ACCEPT %0d time(s)", accepts);
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(dr1_accept_writeoff)
