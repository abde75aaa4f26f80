task automatic test_compress_errors(cz_env env);
  localparam cz_addr_t QueryBase = 40'h06_0000_0000;
  cz_model_flow flow;
  cz_compress_check check;
  cz_axi_error_check errors;
  cz_scene shapes;
  cz_triangle_t shape;
  int unsigned draw_id;
  flow = new(env, "compress_errors");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 2525));
  flow.start_checker();
  check = new(env, flow);
  errors = new(env, flow);
  errors.query_base = QueryBase;
  errors.watch.run();
  draw_id = 0;

  // 256 tiles of 512 bytes over two layers, twice the tile cache
  flow.set_surface(128, 64, 2, MSAA_2X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h40);
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  shapes = new(128, 64, 2, MSAA_2X, FMT_D32F);
  shapes.min_side = 16.0;
  shapes.max_side = 96.0;
  flow.flush_and_wait(100_000);
  errors.run_injector();

  for (int round = 0; round < 4; round++) begin
    // Compressed write-backs, then compressed fills, both with faults
    errors.inject = 1;
    for (int draw = 0; draw < 8; draw++) begin
      draw_id = (draw_id + 1) % 256;
      flow.draw_begin(draw_id);
      repeat ($urandom_range(
          4, 10
      )) begin
        shape = shapes.random_triangle($urandom_range(1));
        void'(flow.raster.draw_triangle(shape, draw_id));
      end
      flow.raster.end_draw(draw_id);
      flow.send();
      if (draw == 3) flow.flush_and_wait(200_000);
    end
    flow.flush_and_wait(200_000);

    // Quiet port for the registers and the images
    errors.inject = 0;
    flow.flush_and_wait(200_000);
    errors.check_registers($sformatf("round %0d", round));
    check.meta_unknown = errors.meta_unknown;
    for (int layer = 0; layer < 2; layer++) check.check_layer(layer, round != 0);
    for (int layer = 0; layer < 2; layer++) flow.decompress(layer);
    flow.flush_and_wait(200_000);
    for (int layer = 0; layer < 2; layer++) errors.check_image(layer);
  end
  check.report("end");
  env.check(errors.watch.failures.size() != 0, "compress_errors: no AXI error was injected");
  check.finish();
  flow.finish();
endtask
`CZ_TEST(compress_errors)
