function automatic stencil_face_t random_face();
  stencil_face_t face;
  stencil_t references[$] = '{8'h00, 8'h01, 8'h7F, 8'h80, 8'hFE, 8'hFF};
  stencil_t read_masks[$] = '{8'hFF, 8'h0F, 8'hF0, 8'h81};
  stencil_t write_masks[$] = '{8'hFF, 8'h00, 8'h3C, 8'hF0};
  face.func = cmp_e'($urandom_range(7));
  face.fail_op = stencil_op_e'($urandom_range(7));
  face.zfail_op = stencil_op_e'($urandom_range(7));
  face.pass_op = stencil_op_e'($urandom_range(7));
  face.ref_value = ($urandom_range(2) == 0) ? 8'($urandom) : references[$urandom_range(5)];
  face.read_mask = ($urandom_range(3) == 0) ? 8'($urandom) : read_masks[$urandom_range(3)];
  face.write_mask = ($urandom_range(3) == 0) ? 8'($urandom) : write_masks[$urandom_range(3)];
  return face;
endfunction

task automatic test_stencil_ops(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  depth_state_t state;
  int unsigned draw_id;
  flow = new(env, "stencil_ops");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 202));
  flow.start_checker();
  draw_id = 0;

  flow.set_surface(16, 12, 1, MSAA_2X, FMT_D24);
  for (int phase = 0; phase < 3; phase++) begin
    // Clears at both ends of the range drive the saturating operations
    flow.clear(1, 1, 32'h0080_0000, (phase == 0) ? 8'h01 : (phase == 1) ? 8'hFE : 8'h80);
    values.delete();
    repeat (8)
    values.push_back(flow.raster.encode_depth(0.3 + real'($urandom_range(400)) / 1000.0));
    for (int draw = 0; draw < 24; draw++) begin
      state = cz_ref_model::make_state(FMT_D24, cmp_e'($urandom_range(7)), $urandom_range(2) == 0);
      state.stencil_enable = 1;
      state.front = random_face();
      state.back = random_face();

      // Stencil-only writes with depth writes off
      if (draw % 4 == 0) begin
        state.depth_write = 0;
        state.depth_func = CMP_ALWAYS;
        state.front.pass_op = SOP_INCR_SAT;
        state.back.pass_op = SOP_DECR_WRAP;
        state.front.func = CMP_ALWAYS;
        state.front.write_mask = 8'hFF;
      end
      flow.set_state(state);
      draw_id = (draw_id + 1) % 256;
      flow.draw_begin(draw_id);
      for (int unsigned tile_y = 0; tile_y < 2; tile_y++)
      for (int unsigned tile_x = 0; tile_x < 2; tile_x++)
      flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 80, $urandom_range(1));
      flow.raster.end_draw(draw_id);
      flow.send();
    end
    flow.decompress_and_check(0, 1);
  end
  flow.finish();
endtask
`CZ_TEST(stencil_ops)
