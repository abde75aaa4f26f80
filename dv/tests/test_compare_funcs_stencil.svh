task automatic test_compare_funcs_stencil(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  depth_state_t state;
  fmt_e fmt;
  msaa_e msaa;
  int unsigned draw_id;
  flow = new(env, "compare_funcs_stencil");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 103));
  flow.start_checker();
  draw_id = 0;

  // Stencil writes on depth fail keep HiZ from rejecting, so NEVER reaches the fine test
  for (int format = 0; format < 2; format++) begin
    for (int mode = 0; mode < 3; mode++) begin
      fmt  = fmt_e'(format);
      msaa = msaa_e'(mode);
      flow.set_surface(20, 16, 1, msaa, fmt);
      if (fmt == FMT_D32F) flow.clear(1, 1, 32'h3F00_0000, 8'h40);
      else flow.clear(1, 1, 32'h0080_0000, 8'h40);

      values.delete();
      repeat (24) values.push_back(flow.raster.random_depth());
      for (int func = 0; func < 8; func++) begin
        for (int write = 0; write < 2; write++) begin
          state = cz_ref_model::make_state(fmt, cmp_e'(func), write);
          state.stencil_enable = 1;
          state.front.func = CMP_ALWAYS;
          state.front.fail_op = SOP_KEEP;
          state.front.zfail_op = SOP_INCR_WRAP;
          state.front.pass_op = SOP_DECR_WRAP;
          state.front.ref_value = 8'h40;
          state.front.read_mask = 8'hFF;
          state.front.write_mask = 8'hFF;
          state.back = state.front;
          state.back.zfail_op = SOP_INVERT;
          flow.set_state(state);
          draw_id = (draw_id + 1) % 256;
          flow.draw_begin(draw_id);
          for (int unsigned tile_y = 0; tile_y < 2; tile_y++)
          for (int unsigned tile_x = 0; tile_x < 3; tile_x++)
          flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 75, $urandom_range(1));
          flow.raster.end_draw(draw_id);
          flow.send();
        end
      end
      flow.decompress_and_check(0, 1);
    end
  end
  flow.finish();
endtask
`CZ_TEST(compare_funcs_stencil)
