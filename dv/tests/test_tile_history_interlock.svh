task automatic test_tile_history_interlock(cz_env env);
  cz_model_flow flow;
  cz_tile_stress stress;
  int unsigned widths[2] = '{4096, 1024};
  int unsigned layer_counts[2] = '{12, 6};
  msaa_e modes[2] = '{MSAA_1X, MSAA_2X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  int unsigned visit_counts[2] = '{900, 600};
  int unsigned fresh[$];  // tiles not drawn yet, in the order they are taken
  int unsigned recent[$];  // drawn tiles, least recently drawn first
  int unsigned slots;
  int unsigned tiles_x;
  int unsigned tile;
  int unsigned back;
  int unsigned revisits;
  int unsigned close_refills;
  int unsigned draw_id;
  int found[$];
  int unsigned pick;
  depth_state_t state;
  flow = new(env, "tile_history_interlock");
  flow.stress();
  env.cfg.watchdog_cycles = 8_000_000;
  void'($urandom(env.cfg.seed + 5171));
  flow.start_checker();
  stress = new(env, flow);
  draw_id = 0;
  close_refills = 0;

  for (int pass = 0; pass < 2; pass++) begin
    flow.set_surface(widths[pass], 8, layer_counts[pass], modes[pass], formats[pass]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
    stress.make_noise();
    slots   = 256 >> modes[pass];
    tiles_x = widths[pass] / 8;

    // At 1x the fresh tiles go round 32 metadata sets with six lines each, more than the four
    // ways, so their lookups miss and wait for metadata fills behind the write-backs
    fresh.delete();
    recent.delete();
    if (pass == 0) begin
      for (int unsigned k = 0; k < 6144; k++)
      fresh.push_back(
          8 * ((k % 32) + 32 * ((k / 1536) % 4) + 128 * ((k / 32) % 6)) + (k / 192) % 8);
    end else begin
      for (int unsigned k = 0; k < layer_counts[pass] * tiles_x; k++) fresh.push_back(k);
      fresh.shuffle();
    end

    // Write responses are slow and write data flows freely, so the write-back table stays full
    // of jobs that write, and HiZ answers stall in phases so lookups wait in the tile path
    env.cfg.axi_ready_pct = 90;
    env.cfg.axi_min_latency = 20;
    env.cfg.axi_max_latency = 150;
    env.cfg.axi_write_latency_own = 1;
    env.cfg.axi_write_min_latency = 400;
    env.cfg.axi_write_max_latency = 1200;
    env.mem.burst_log.delete();
    env.mem.log_bursts = 1;
    stress.start_hiz_stalls();

    // Every new tile evicts a dirty one, and a third of the visits come back to a tile evicted
    // one to 40 tiles before, so its lookup can read the entry before the eviction's update
    revisits = 0;
    for (int unsigned visit = 0; visit < visit_counts[pass]; visit++) begin
      if (visit % 40 == 0) begin
        if (visit != 0) begin
          flow.raster.end_draw(draw_id);
          flow.send();
        end
        state = cz_ref_model::make_state(formats[pass], CMP_LESS);
        pick  = $urandom_range(9);
        if (pick >= 6) begin
          state.stencil_enable = 1;
          state.front.func = CMP_ALWAYS;
          state.front.zfail_op = SOP_INCR_WRAP;
          state.front.pass_op = SOP_INCR_WRAP;
          state.back = state.front;
        end
        flow.set_state(state);
        draw_id = (draw_id + 1) % 256;
        flow.draw_begin(draw_id);
      end
      back = 0;
      if (recent.size() > slots + 48 && ($urandom_range(99) < 33 || fresh.size() == 0))
        back = slots + $urandom_range(1, 40);
      if (back != 0) begin
        tile  = recent[recent.size()-back];
        found = recent.find_first_index(x) with (x == tile);
        recent.delete(found[0]);
        revisits++;
      end else begin
        tile = fresh.pop_front();
      end
      recent.push_back(tile);
      stress.draw_tile(draw_id, tile / tiles_x, tile % tiles_x, 0, $urandom_range(
                       modes[pass] == MSAA_1X ? 3 : 4));
    end
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.flush_and_wait(4_000_000);
    stress.stop_hiz_stalls();
    env.mem.log_bursts = 0;
    stress.window_report(pass == 0 ? "1x D24" : "2x D32F");
    $display("tile_history_interlock: %0d visits, %0d of them revisits", visit_counts[pass],
             revisits);
    close_refills += stress.close_refills;

    // Compressed image against the codec model, then the exact image after DECOMPRESS
    env.cfg.axi_write_latency_own = 0;
    env.cfg.axi_min_latency = 2;
    env.cfg.axi_max_latency = 60;
    env.cfg.axi_ready_pct = 70;
    stress.check.clear_counts();
    for (int unsigned layer = 0; layer < layer_counts[pass]; layer++)
    stress.check.check_layer(layer);
    stress.check.report(pass == 0 ? "1x D24" : "2x D32F");
    flow.decompress_and_check(0, layer_counts[pass]);
  end
  env.check(close_refills != 0,
            "tile_history_interlock: no tile was read back within 64 cycles of its write-back");
  stress.check.finish();
  flow.finish();
endtask
`CZ_TEST(tile_history_interlock)
