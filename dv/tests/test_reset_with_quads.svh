// Reset with late quads in the shader and in the return path, then accesses
// in the first cycle after reset and a checked frame with late Z
task automatic late_frame(cz_env env, cz_model_flow flow, int unsigned first_draw,
                          depth_t values[$]);
  flow.set_surface(64, 32, 1, MSAA_4X, FMT_D32F);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h11);
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LEQUAL));
  for (int draw = 0; draw < 3; draw++) begin
    flow.draw_begin(first_draw + draw, draw != 1, draw == 2);
    for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
    flow.raster.value_tile(first_draw + draw, 0, tile_x, tile_y, values, 70);
    flow.raster.end_draw(first_draw + draw);
    flow.send();
  end
  late_settle(env, flow, flow.model.name);
  flow.decompress_and_check(0, 1);
endtask

task automatic test_reset_with_quads(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  bit [31:0] value;
  longint unsigned start;
  flow = new(env, "reset_with_quads");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 2505));
  flow.start_checker();
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  for (int round = 0; round < 3; round++) begin
    // Late quads held by a slow shader, some returned, results backed up
    shader_knobs(env, 50, 400, 10, 10);
    env.cfg.result_ready_pct = (round == 1) ? 5 : 70;
    flow.set_surface(64, 32, 1, MSAA_1X, FMT_D24);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
    flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
    flow.draw_begin(2 * round + 1, 1, round == 2);
    for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
    flow.raster.value_tile(2 * round + 1, 0, tile_x, tile_y, values, 80);
    flow.raster.end_draw(2 * round + 1);
    flow.send();
    wait_held(env, 64, 50_000);
    env.check(env.shader_model.held_count() >= 64, $sformatf(
              "reset_with_quads: shader holds only %0d quads before the reset",
              env.shader_model.held_count()
              ));
    env.wait_cycles($urandom_range(0, 200));
    $display("reset_with_quads: reset with %0d quads in the shader, %0d returned",
             env.shader_model.held_count(), env.shader_model.returns_taken);

    // Quads sent before the reset are dropped by the shader with the block
    start = env.irq.cycles();
    env.reset($urandom_range(2, 12));
    env.read_reg(RegId, value);
    env.check(value == IdValue, $sformatf("reset_with_quads: ID after reset reads %08h", value));
    env.check(env.irq.cycles() - start < 64,
              "reset_with_quads: first APB read after reset was late");
    // This read completes in cycle 6, the first with qaccept_no high, so
    // STATUS has left its reset value 0x0000000A
    env.expect_reg(RegStatus, 32'h0000_0002, '1, "reset_with_quads: STATUS after the reset exit");
    env.check(env.mem.quiet(), "reset_with_quads: AXI memory holds bursts after reset");
    qchannel_check_reset_exit(env, "reset_with_quads");
    flow.model.reset();
    flow.model.name = $sformatf("reset_with_quads after reset %0d", round);
    env.cfg.result_ready_pct = 70;
    shader_knobs(env, 1, 60, 10, 15);
    late_frame(env, flow, 100 + 4 * round, values);
  end
  flow.finish();
endtask
`CZ_TEST(reset_with_quads)
