// Tiles of one surface at one depth, except the skipped tile
task automatic cover_other_tiles(cz_model_flow flow, draw_id_t draw_id, int unsigned skip_x,
                                 int unsigned skip_y, depth_t value);
  for (int unsigned tile_y = 0; tile_y < (flow.raster.height + 7) / 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < (flow.raster.width + 7) / 8; tile_x++)
      if (tile_x != skip_x || tile_y != skip_y)
        flow.raster.uniform_tile(draw_id, 0, tile_x, tile_y, value);
endtask

// Waits until the memory sees a depth write to the tile, which can only be
// its eviction while later tiles are drawn
task automatic wait_tile_written(cz_model_flow flow, int unsigned tile_x, int unsigned tile_y);
  addr_t first;
  addr_t tile_bytes;
  bit found;
  found = 0;
  for (int unsigned poll = 0; poll < 25_000 && !found; poll++) begin
    // The model takes the surface from the command stream, so it is read here
    tile_bytes = addr_t'(msaa_samples(flow.model.surface.msaa)) * 256;
    first = flow.model.surface.depth_base +
        addr_t'(tile_y * flow.model.surface.tiles_x + tile_x) * tile_bytes;
    // Coalesced bursts can start in the tile before
    foreach (flow.env.mem.burst_log[i])
    if (flow.env.mem.burst_log[i].write && flow.env.mem.burst_log[i].addr < first + tile_bytes &&
        flow.env.mem.burst_log[i].addr + addr_t'(flow.env.mem.burst_log[i].beats) * 32 > first)
      found = 1;
    if (!found) flow.env.wait_cycles(16);
  end
  if (found) cz_cover_pkg::cz_cover::hit("cleared_partial_evicted");
  else
    tb_error($sformatf("%s: partly drawn tile (%0d, %0d) was never written back", flow.model.name,
                       tile_x, tile_y));
  flow.env.mem.burst_log.delete();
endtask

task automatic test_cleared_partial_evict(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  int unsigned draw_id;
  flow = new(env, "cleared_partial_evict");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 505));
  flow.start_checker();
  env.mem.log_bursts = 1;
  draw_id = 0;

  for (int mode = 0; mode < 3; mode += 2) begin
    // 1x: 512 tiles of 256 bytes, 4x: 128 tiles of 1 KiB, each twice the tile cache
    if (mode == 0) flow.set_surface(256, 128, 1, MSAA_1X, FMT_D24);
    else flow.set_surface(128, 64, 1, MSAA_4X, FMT_D32F);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
    env.mem.burst_log.delete();
    flow.set_state(cz_ref_model::make_state(flow.raster.fmt, CMP_LESS));
    values.delete();
    repeat (16)
    values.push_back(flow.raster.encode_depth(0.2 + real'($urandom_range(600)) / 1000.0));

    // Partly drawn cleared tile
    draw_id++;
    flow.draw_begin(draw_id);
    flow.raster.value_tile(draw_id, 0, 3, 2, values, 40);
    flow.raster.end_draw(draw_id);
    flow.send();

    // Evict it
    draw_id++;
    flow.draw_begin(draw_id);
    cover_other_tiles(flow, draw_id, 3, 2, flow.raster.encode_depth(0.5));
    flow.raster.end_draw(draw_id);
    flow.send();
    wait_tile_written(flow, 3, 2);

    // Read it back through the fine test
    draw_id++;
    flow.draw_begin(draw_id);
    flow.raster.value_tile(draw_id, 0, 3, 2, values, 100);
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.decompress_and_check(0, 1);
  end
  flow.finish();
endtask
`CZ_TEST(cleared_partial_evict)
