// Compressible draws around whole-layer commands, write-channel stalls and order checks
class cz_maint_stress;
  cz_env env;
  cz_model_flow flow;
  cz_tile_stress stress;
  bit stalls_running;
  bit stop_stalls;
  int unsigned draw_id;

  // Order figures of the last order_report
  int unsigned clear_bursts;
  int unsigned tile_bursts_inside;
  int unsigned tile_reads_after;

  function new(cz_env env, cz_model_flow flow);
    this.env = env;
    this.flow = flow;
    stress = new(env, flow);
    draw_id = 0;
  endfunction

  // ===========================================================================
  // DRAWS
  // ===========================================================================
  // One draw of compressible and noisy contents on every tile of the given layers
  task draw_layers(int unsigned first_layer, int unsigned layer_count);
    int unsigned kinds;
    kinds = (flow.raster.msaa == MSAA_1X) ? 3 : 4;
    flow.set_state(cz_ref_model::make_state(flow.raster.fmt, CMP_LESS));
    draw_id = (draw_id + 1) % 256;
    flow.draw_begin(draw_id);
    for (int unsigned layer = first_layer; layer < first_layer + layer_count; layer++)
      for (int unsigned tile_y = 0; tile_y < (flow.raster.height + 7) / 8; tile_y++)
        for (int unsigned tile_x = 0; tile_x < (flow.raster.width + 7) / 8; tile_x++)
          stress.draw_tile(draw_id, layer, tile_x, tile_y, $urandom_range(kinds));
    flow.raster.end_draw(draw_id);
    flow.send();
  endtask

  // Random tiles of random layers under a random function, with far tiles that HiZ can reject
  // once the bounds are tight
  task draw_random_tiles(int unsigned layers, int unsigned count);
    depth_state_t state;
    cmp_e functions[4] = '{CMP_LESS, CMP_LEQUAL, CMP_GREATER, CMP_ALWAYS};
    int unsigned tile_x;
    int unsigned tile_y;
    int unsigned layer;
    state = cz_ref_model::make_state(flow.raster.fmt, functions[$urandom_range(3)],
                                     $urandom_range(3) != 0);
    if ($urandom_range(2) == 0) begin
      state.stencil_enable = 1;
      state.front = random_face();
      state.back = random_face();
    end
    flow.set_state(state);
    draw_id = (draw_id + 1) % 256;
    flow.draw_begin(draw_id);
    repeat (count) begin
      layer  = $urandom_range(layers - 1);
      tile_x = $urandom_range((flow.raster.width + 7) / 8 - 1);
      tile_y = $urandom_range((flow.raster.height + 7) / 8 - 1);
      if ($urandom_range(3) == 0)
        flow.raster.uniform_tile(draw_id, layer, tile_x, tile_y, flow.raster.encode_depth(
                                 0.97 + real'($urandom_range(20)) / 1000.0));
      else stress.draw_tile(draw_id, layer, tile_x, tile_y, $urandom_range(4));
    end
    flow.raster.end_draw(draw_id);
    flow.send();
  endtask

  // ===========================================================================
  // WRITE-CHANNEL STALLS
  // ===========================================================================
  // AW and W ready drop to zero for long phases, with phases at a low rate in between
  task start_write_stalls(int unsigned open_pct, int unsigned stall_min, int unsigned stall_max,
                          int unsigned open_min, int unsigned open_max);
    if (stalls_running) return;
    stalls_running = 1;
    stop_stalls = 0;
    env.cfg.axi_write_ready_own = 1;
    fork
      begin
        while (!stop_stalls) begin
          env.cfg.axi_write_ready_pct = 0;
          env.wait_cycles($urandom_range(stall_min, stall_max));
          if (stop_stalls) break;
          env.cfg.axi_write_ready_pct = open_pct;
          env.wait_cycles($urandom_range(open_min, open_max));
        end
        env.cfg.axi_write_ready_own = 0;
        stalls_running = 0;
      end
    join_none
  endtask

  task stop_write_stalls();
    stop_stalls = 1;
    while (stalls_running) env.wait_cycles(16);
  endtask

  // ===========================================================================
  // ORDER
  // ===========================================================================
  // Whole-layer commands run only after every earlier draw has retired, and the commands behind
  // them (DRAW_BEGIN included) wait for them, so no tile-stream burst may be addressed between
  // the first and the last clear-stream burst of one command group. The log must hold exactly
  // one such group, and tile fills must follow it.
  function void order_report(string label);
    cz_axi_log_entry entry;
    longint unsigned first_start;
    longint unsigned last_end;
    clear_bursts = 0;
    tile_bursts_inside = 0;
    tile_reads_after = 0;
    first_start = 0;
    last_end = 0;
    foreach (env.mem.burst_log[i]) begin
      entry = env.mem.burst_log[i];
      if (entry.id != STR_CLEAR) continue;
      if (clear_bursts == 0 || entry.start_cycle < first_start) first_start = entry.start_cycle;
      if (!entry.done) last_end = '1;
      else if (entry.end_cycle > last_end) last_end = entry.end_cycle;
      clear_bursts++;
    end
    foreach (env.mem.burst_log[i]) begin
      entry = env.mem.burst_log[i];
      if (entry.id != STR_TILE) continue;
      if (entry.start_cycle > first_start && entry.start_cycle < last_end) begin
        tile_bursts_inside++;
        if (tile_bursts_inside <= 4)
          $display(
              "%s: %s tile %s burst at %010h addressed in cycle %0d, inside the clear window %0d..%0d",
              flow.model.name,
              label,
              entry.write ? "write" : "read",
              entry.addr,
              entry.start_cycle,
              first_start,
              last_end
          );
      end
      if (!entry.write && entry.start_cycle > last_end) tile_reads_after++;
    end
    $display(
        "%s: %s %0d clear-stream bursts in cycles %0d..%0d, %0d tile bursts inside, %0d tile reads after",
        flow.model.name, label, clear_bursts, first_start, last_end, tile_bursts_inside,
        tile_reads_after);
    env.check(clear_bursts != 0, $sformatf("%s: %s no clear-stream burst", flow.model.name, label));
    env.check(tile_bursts_inside == 0, $sformatf(
              "%s: %s %0d tile bursts inside the clear-stream window",
              flow.model.name,
              label,
              tile_bursts_inside
              ));
    env.check(tile_reads_after != 0, $sformatf(
              "%s: %s no tile fill after the clear-stream window", flow.model.name, label));
  endfunction

endclass
