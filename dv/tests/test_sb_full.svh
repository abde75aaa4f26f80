// A full scoreboard, then a full return buffer behind a stalled result port,
// then a stalled shader request port, each released
task automatic test_sb_full(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  int unsigned draw_id;
  longint unsigned stalled_before;
  longint unsigned returns_before;
  flow = new(env, "sb_full");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 2404));
  flow.start_checker();
  draw_id = 0;
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // 1x packets carry eight quads, so 64 tiles hold 1,024 late quads
  flow.set_surface(64, 64, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h00);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));

  // Scoreboard full: the shader takes requests and returns nothing
  shader_knobs(env, 0, 20, 10, 10);
  env.cfg.shader_ready_pct = 100;
  env.cfg.shader_hold_returns = 1;
  env.shader_model.clear_statistics();
  draw_id++;
  flow.draw_begin(draw_id, 1, 0);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
      flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 100);
  flow.raster.end_draw(draw_id);
  flow.send();
  wait_held(env, NumSbEntries, 50_000);
  env.wait_cycles(2000);
  env.check(env.shader_model.held_count() == NumSbEntries, $sformatf(
            "sb_full: shader holds %0d quads with returns stalled, expected %0d",
            env.shader_model.held_count(),
            NumSbEntries
            ));
  env.check(env.shader_model.max_held == NumSbEntries, $sformatf(
            "sb_full: shader held at most %0d quads", env.shader_model.max_held));

  // Return buffer full: every held quad returns while no result can leave
  env.cfg.result_ready_pct = 0;
  env.cfg.shader_min_latency = 0;
  env.cfg.shader_max_latency = 0;
  returns_before = env.shader_model.returns_taken;
  env.cfg.shader_hold_returns = 0;
  env.wait_cycles(3000);
  env.check(env.shader_model.returns_taken - returns_before >= NumSbEntries, $sformatf(
            "sb_full: %0d returns taken with the result port stalled, expected at least %0d",
            env.shader_model.returns_taken - returns_before,
            NumSbEntries
            ));
  env.cfg.result_ready_pct = 70;
  late_settle(env, flow, "sb_full after the return buffer was full");

  // Shader request port stalled with late and early traffic queued
  env.cfg.shader_ready_pct = 0;
  shader_knobs(env, 1, 60, 10, 10);
  stalled_before = env.shader_model.stalled_request_cycles;
  for (int draw = 0; draw < 2; draw++) begin
    draw_id++;
    flow.draw_begin(draw_id, draw == 0, 0);
    for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
    flow.raster.value_tile(draw_id, 0, tile_x, tile_y, values, 70);
    flow.raster.end_draw(draw_id);
    flow.send();
  end
  env.wait_cycles(3000);
  env.check(env.shader_model.stalled_request_cycles - stalled_before > 2000, $sformatf(
            "sb_full: a shader request waited only %0d cycles of the stall",
            env.shader_model.stalled_request_cycles - stalled_before
            ));
  env.cfg.shader_ready_pct = 80;
  late_settle(env, flow, "sb_full after the request stall");
  flow.decompress_and_check(0, 1);
  $display("sb_full: %0d requests, %0d returns, at most %0d quads held",
           env.shader_model.requests_taken, env.shader_model.returns_taken,
           env.shader_model.max_held);
  flow.finish();
endtask
`CZ_TEST(sb_full)
