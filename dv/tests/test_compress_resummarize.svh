task automatic test_compress_resummarize(cz_env env);
  cz_model_flow flow;
  cz_compress_check check;
  cz_scene shapes;
  cz_triangle_t shape;
  meta_entry_t meta;
  depth_t value;
  depth_t low;
  depth_t high;
  bit any;
  int unsigned index;
  int unsigned draw_id;
  int unsigned wrong;
  int unsigned wrong_total;
  fmt_e fmt;
  flow = new(env, "compress_resummarize");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 2424));
  flow.start_checker();
  check = new(env, flow);
  draw_id = 0;
  wrong_total = 0;

  for (int mode = 0; mode < 2; mode++) begin
    fmt = (mode == 0) ? FMT_D24 : FMT_D32F;
    flow.set_surface(128, 64, 2, MSAA_2X, fmt);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
    shapes = new(128, 64, 2, MSAA_2X, fmt);
    shapes.min_side = 8.0;
    shapes.max_side = 64.0;

    // Random draws, nearer ones with LESS and farther ones with GREATER, so the bounds widen
    for (int draw = 0; draw < 12; draw++) begin
      flow.set_state(cz_ref_model::make_state(fmt, (draw % 3 == 2) ? CMP_GREATER : CMP_LESS));
      draw_id = (draw_id + 1) % 256;
      flow.draw_begin(draw_id);
      repeat ($urandom_range(
          4, 12
      )) begin
        shape = shapes.random_triangle($urandom_range(1));
        void'(flow.raster.draw_triangle(shape, draw_id));
      end
      flow.raster.end_draw(draw_id);
      flow.send();
    end
    for (int layer = 0; layer < 2; layer++) flow.command(env.words_resummarize(8'(layer)));
    flow.flush_and_wait();

    // Bounds of every tile are those of its exact contents
    wrong = 0;
    for (index = 0; index < 2 * flow.model.layer_tiles(); index++) begin
      any = 0;
      for (int unsigned key = 0; key < 2 * BlockSamples; key++) begin
        void'(flow.model.read_depth(longint'(index) * 256 + key, value));
        value = depth_order(value, fmt);
        if (!any || value < low) low = value;
        if (!any || value > high) high = value;
        any = 1;
      end
      meta = env.mem.read_word64(flow.model.meta_address(index));
      if (meta.zmin != hiz_of(low, fmt) || meta.zmax != hiz_of(high, fmt)) begin
        wrong++;
        if (wrong <= 8)
          $display(
              "compress_resummarize: tile %0d bounds %06h..%06h, exact contents %06h..%06h",
              index,
              meta.zmin,
              meta.zmax,
              hiz_of(
                  low, fmt
              ),
              hiz_of(
                  high, fmt
              )
          );
      end
    end
    $display("compress_resummarize: %s, %0d tiles with bounds not exact", fmt.name(), wrong);
    wrong_total += wrong;
    for (int layer = 0; layer < 2; layer++) check.check_layer(layer);
    flow.decompress_and_check(0, 2);
  end
  check.finish();
  env.check(
      wrong_total == 0, $sformatf(
      "compress_resummarize: %0d tiles with bounds other than their exact contents", wrong_total));
  flow.finish();
endtask
`CZ_TEST(compress_resummarize)
