// SET_DEPTH_SURFACE pushed right behind draws that are still in flight
class cz_switch_surface;
  cz_addr_t depth_base;
  cz_addr_t stencil_base;
  cz_addr_t meta_base;
  int unsigned width;
  int unsigned height;
  int unsigned layers;
  msaa_e msaa;
  fmt_e fmt;
  depth_t depth_clear;  // as last pushed, so a surface set again keeps its clear values
  stencil_t stencil_clear;
  bit cleared;
  cz_scene shapes;

  function new(cz_addr_t depth_base, cz_addr_t stencil_base, cz_addr_t meta_base,
               int unsigned width, int unsigned height, int unsigned layers, msaa_e msaa,
               fmt_e fmt);
    this.depth_base = depth_base;
    this.stencil_base = stencil_base;
    this.meta_base = meta_base;
    this.width = width;
    this.height = height;
    this.layers = layers;
    this.msaa = msaa;
    this.fmt = fmt;
    shapes = new(width, height, layers, msaa, fmt);
    shapes.min_side = 8.0;
    shapes.max_side = 48.0;
  endfunction
endclass

task automatic switch_surface(cz_model_flow flow, cz_switch_surface target);
  bit [31:0] words[$];
  cz_ref_model::encode_surface(words, target.layers, target.msaa, target.fmt, target.depth_base,
                               target.stencil_base, target.meta_base, target.width, target.height,
                               target.depth_clear, target.stencil_clear);
  flow.raster.set_surface(target.fmt, target.msaa, target.width, target.height);
  flow.command(words);
endtask

// Reads of a 64-byte line whose last earlier write had its response at most
// window cycles before the read address
function automatic int unsigned reads_close_behind_writes(cz_env env, longint unsigned window);
  cz_axi_log_entry entry;
  longint unsigned last_response[cz_addr_t];
  longint unsigned first_line;
  longint unsigned last_line;
  cz_axi_log_entry events[$];
  int unsigned close;
  close = 0;

  // Writes by response cycle, reads by address cycle, in one pass over time
  foreach (env.mem.burst_log[i]) events.push_back(env.mem.burst_log[i]);
  events.sort() with (item.write ? item.end_cycle : item.start_cycle);
  foreach (events[i]) begin
    entry = events[i];
    first_line = entry.addr / 64;
    last_line = (entry.addr + entry.beats * AxiBeatBytes - 1) / 64;
    for (longint unsigned line = first_line; line <= last_line; line++) begin
      if (entry.write) begin
        if (entry.done) last_response[line] = entry.end_cycle;
        continue;
      end
      if (!last_response.exists(line)) continue;
      if (last_response[line] > entry.start_cycle) continue;
      if (entry.start_cycle - last_response[line] <= window) begin
        close++;
        break;
      end
    end
  end
  return close;
endfunction

task automatic test_surface_switch_inflight(cz_env env);
  localparam int unsigned Rounds = 24;
  cz_model_flow flow;
  cz_switch_surface surfaces[2];
  cz_switch_surface target;
  int unsigned current;
  int unsigned next;
  int unsigned draw_id;
  int unsigned switched_in_flight;
  int unsigned set_again;
  int unsigned close_reads;
  flow = new(env, "surface_switch_inflight");
  flow.stress();
  env.cfg.axi_min_latency = 40;
  env.cfg.axi_max_latency = 160;
  env.cfg.watchdog_cycles = 4_000_000;
  env.mem.log_bursts = 1'b1;
  void'($urandom(env.cfg.seed + 4242));
  flow.model.keep_left_surfaces = 1'b1;
  flow.start_checker();

  // Two surfaces far apart in memory
  surfaces[0] = new(
      cz_model_flow::DepthBase,
      cz_model_flow::StencilBase,
      cz_model_flow::MetaBase,
      64,
      48,
      2,
      MSAA_2X,
      FMT_D24
  );
  surfaces[1] =
      new(40'h06_0000_0000, 40'h07_0000_0000, 40'h08_0000_0000, 72, 40, 2, MSAA_4X, FMT_D32F);
  surfaces[0].depth_clear = 32'h00FF_FFFF;
  surfaces[0].stencil_clear = 8'h21;
  surfaces[1].depth_clear = 32'h3F80_0000;
  surfaces[1].stencil_clear = 8'h5A;
  draw_id = 0;
  current = 0;
  switched_in_flight = 0;
  set_again = 0;

  switch_surface(flow, surfaces[0]);
  flow.clear(1, 1, surfaces[0].depth_clear, surfaces[0].stencil_clear);
  surfaces[0].cleared = 1'b1;

  // DRAW, THEN SWITCH BEHIND IT
  // Every round leaves dirty lines of the current surface, and the switch is
  // pushed before the draw's results are in. One round in three sets the same
  // surface again, so its refills read what the switch wrote back.
  for (int unsigned round = 0; round < Rounds; round++) begin
    draw_id = (draw_id + 1) % 256;
    queue_random_draw(flow, surfaces[current].shapes, draw_id, surfaces[current].layers, 6);
    next = ($urandom_range(2) == 0) ? current : 1 - current;
    if (next == current) set_again++;
    target = surfaces[next];
    switch_surface(flow, target);
    if (flow.model.outstanding() != 0) switched_in_flight++;
    if (!target.cleared) begin
      flow.clear(1, 1, target.depth_clear, target.stencil_clear);
      target.cleared = 1'b1;
    end
    current = next;
  end
  draw_id = (draw_id + 1) % 256;
  queue_random_draw(flow, surfaces[current].shapes, draw_id, surfaces[current].layers, 6);
  flow.wait_model();

  env.check(switched_in_flight >= Rounds / 2, $sformatf(
            "surface_switch_inflight: only %0d of %0d switches were pushed with results owed",
            switched_in_flight,
            Rounds
            ));
  env.check(set_again != 0 && surfaces[1].cleared, $sformatf(
            "surface_switch_inflight: %0d switches to the same surface, second surface used %0d",
            set_again,
            surfaces[1].cleared
            ));

  // IMAGES
  // Each surface is set once more, decompressed and compared, the current one last
  for (int unsigned step = 0; step < 2; step++) begin
    target = surfaces[step==0?1-current : current];
    switch_surface(flow, target);
    flow.decompress_and_check(0, target.layers);
  end

  close_reads = reads_close_behind_writes(env, 64);
  $display("surface_switch_inflight: %0d switches, %0d with results owed, %0d to the same surface",
           Rounds, switched_in_flight, set_again);
  $display("surface_switch_inflight: %0d reads within 64 cycles of a write response to their line",
           close_reads);
  flow.finish();
endtask
`CZ_TEST(surface_switch_inflight)
