// Tile contents in every block state, HiZ stall phases and write-back windows from the AXI log
class cz_tile_stress;
  cz_env env;
  cz_model_flow flow;
  cz_compress_check check;
  depth_t noise[$];
  bit stalls_running;
  bit stop_stalls;

  // Write-back window figures of the last report
  int unsigned jobs;
  int unsigned refills;
  int unsigned close_refills;
  int unsigned jobs_in_flight_max;
  int unsigned jobs_before_refill_max;
  int unsigned jobs_before_close_refill_max;
  int unsigned meta_fills;
  int unsigned meta_refills;

  function new(cz_env env, cz_model_flow flow);
    this.env = env;
    this.flow = flow;
    check = new(env, flow);
  endfunction

  // New noise values in the surface format, drawn after set_surface
  function void make_noise();
    noise.delete();
    repeat (16)
    noise.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));
  endfunction

  // ===========================================================================
  // TILE CONTENTS
  // ===========================================================================
  // kind 0 plane (QUARTER), 1 edge over what is there (HALF), 2 two planes split by an edge,
  // 3 noise (RAW), 4 one depth on some blocks only (other blocks keep their state)
  function void draw_tile(draw_id_t draw_id, int unsigned layer, int unsigned tile_x,
                          int unsigned tile_y, int unsigned kind);
    real depth;
    logic [MaxBlocks-1:0] blocks;
    logic [MaxBlocks-1:0] limit;
    depth = 0.2 + real'($urandom_range(600)) / 1000.0;
    case (kind)
      0:
      check.plane_tile(draw_id, layer, tile_x, tile_y, depth, real'($urandom_range(200
                       )) / 10000.0 - 0.01, real'($urandom_range(200)) / 10000.0 - 0.01);
      1:
      check.edge_tile(draw_id, layer, tile_x, tile_y, depth, 0.002, -0.003, real'($urandom_range(
                      1, 7)), real'($urandom_range(1, 7)));
      2: begin
        check.plane_tile(draw_id, layer, tile_x, tile_y, depth + 0.1, 0.004, 0.001);
        check.edge_tile(draw_id, layer, tile_x, tile_y, depth - 0.1, -0.001, 0.002,
                        real'($urandom_range(1, 7)), real'($urandom_range(1, 7)));
      end
      3: flow.raster.value_tile(draw_id, layer, tile_x, tile_y, noise, 100);
      default: begin
        blocks = '0;
        limit  = MaxBlocks'((1 << msaa_samples(flow.raster.msaa)) - 1);
        while ((blocks & limit) == '0) blocks = MaxBlocks'($urandom);
        flow.raster.uniform_tile(draw_id, layer, tile_x, tile_y, flow.raster.encode_depth(depth), 0,
                                 blocks);
      end
    endcase
  endfunction

  // ===========================================================================
  // HIZ STALLS
  // ===========================================================================
  // Alternates free-running and nearly stopped HiZ answer phases, so lookups pile up ahead of
  // the reservation and then drain at full rate
  task start_hiz_stalls();
    if (stalls_running) return;
    stalls_running = 1;
    stop_stalls = 0;
    fork
      begin
        while (!stop_stalls) begin
          env.cfg.hiz_ready_pct = 100;
          env.wait_cycles($urandom_range(100, 600));
          if (stop_stalls) break;
          env.cfg.hiz_ready_pct = 10;
          env.wait_cycles($urandom_range(50, 400));
        end
        env.cfg.hiz_ready_pct = 70;
        stalls_running = 0;
      end
    join_none
  endtask

  task stop_hiz_stalls();
    stop_stalls = 1;
    while (stalls_running) env.wait_cycles(16);
  endtask

  // ===========================================================================
  // WRITE-BACK WINDOWS
  // ===========================================================================
  // Groups the depth write bursts of the AXI log into write-back jobs (consecutive bursts of
  // one tile) and relates every depth fill read to the last job of its tile. A job is counted
  // in flight while it issues its address before the older job's last response. The jobs
  // addressed between a tile's write-back and its refill are a lower bound of the history
  // records pushed after the tile's own record, because jobs that are still encoding have no
  // address yet. A refill soon after the last response most likely waited on the write-back
  // table, so its lookup may predate the update and the refill needs the record.
  function void window_report(string label);
    cz_axi_log_entry entry;
    int unsigned tile_bytes;
    int unsigned tile;
    longint first_address[$];  // per job, cycle of its first write address
    longint last_response[$];  // per job, cycle of its last write response
    int unsigned job_tile[$];
    int last_job[int unsigned];  // per tile, its newest job
    int unsigned current;
    int unsigned between;
    int unsigned next;
    bit open;
    bit seen_line[longint unsigned];
    longint unsigned line;
    addr_t depth_end;
    addr_t meta_end;
    tile_bytes = msaa_samples(flow.model.surface.msaa) * 256;
    depth_end = flow.model.surface.depth_base + addr_t'(flow.model.layer_tiles()) *
        flow.model.surface.layers * tile_bytes;
    meta_end = flow.model.surface.meta_base + addr_t'(flow.model.layer_tiles()) *
        flow.model.surface.layers * 8;
    jobs = 0;
    refills = 0;
    close_refills = 0;
    jobs_in_flight_max = 0;
    jobs_before_refill_max = 0;
    jobs_before_close_refill_max = 0;
    meta_fills = 0;
    meta_refills = 0;
    open = 0;
    current = 0;
    next = 0;

    foreach (env.mem.burst_log[i]) begin
      entry = env.mem.burst_log[i];
      if (!entry.done) continue;

      // Metadata fills and fills of a line read before
      if (!entry.write && entry.addr >= flow.model.surface.meta_base && entry.addr < meta_end) begin
        line = (entry.addr - flow.model.surface.meta_base) / 64;
        for (int unsigned b = 0; b < entry.beats * 32 / 64; b++) begin
          if (seen_line.exists(line + b)) meta_refills++;
          seen_line[line+b] = 1;
        end
        meta_fills++;
        continue;
      end
      if (entry.addr < flow.model.surface.depth_base || entry.addr >= depth_end) continue;
      tile = (entry.addr - flow.model.surface.depth_base) / tile_bytes;

      // Depth writes: a new job unless it continues the job of the same tile
      if (entry.write) begin
        if (open && job_tile[current] == tile) begin
          if (entry.end_cycle > last_response[current]) last_response[current] = entry.end_cycle;
        end else begin
          first_address.push_back(entry.start_cycle);
          last_response.push_back(entry.end_cycle);
          job_tile.push_back(tile);
          current = job_tile.size() - 1;
          last_job[tile] = current;
          open = 1;
        end
        continue;
      end

      // Depth reads after a write-back of the same tile
      if (open && job_tile[current] == tile) open = 0;
      if (!last_job.exists(tile)) continue;
      current = last_job[tile];
      if (last_response[current] > entry.start_cycle) continue;
      refills++;
      between = 0;
      for (int unsigned j = current + 1; j < job_tile.size(); j++)
      if (first_address[j] < entry.start_cycle) between++;
      if (between > jobs_before_refill_max) jobs_before_refill_max = between;
      if (entry.start_cycle - last_response[current] < 64) begin
        close_refills++;
        if (between > jobs_before_close_refill_max) jobs_before_close_refill_max = between;
      end
      last_job.delete(tile);
      current = job_tile.size() - 1;
    end

    jobs = job_tile.size();
    foreach (job_tile[j]) begin
      int unsigned count;
      count = 0;
      for (int unsigned k = j + 1; k < job_tile.size() && first_address[k] <= last_response[j]; k++)
      count++;
      if (count > jobs_in_flight_max) jobs_in_flight_max = count;
    end
    $display(
        "%s: %s %0d write-back jobs, at most %0d younger ones addressed before a job's last response",
        flow.model.name, label, jobs, jobs_in_flight_max);
    $display("%s: %s %0d refills after a write-back, %0d within 64 cycles of its last response",
             flow.model.name, label, refills, close_refills);
    $display(
        "%s: %s at most %0d jobs addressed between a write-back and its refill, %0d for a refill within 64 cycles",
        flow.model.name, label, jobs_before_refill_max, jobs_before_close_refill_max);
    $display("%s: %s %0d metadata fill reads, %0d of a line filled before", flow.model.name, label,
             meta_fills, meta_refills);
    env.mem.burst_log.delete();
  endfunction

  // ===========================================================================
  // BOUNDS
  // ===========================================================================
  // Bounds of every tile of the layer in memory against the exact contents of the model
  function int unsigned bounds_mismatches(int unsigned layer);
    meta_entry_t meta;
    depth_t value;
    depth_t low;
    depth_t high;
    bit any;
    int unsigned index;
    int unsigned wrong;
    fmt_e fmt;
    fmt   = flow.model.surface.fmt;
    wrong = 0;
    for (int unsigned tile = 0; tile < flow.model.layer_tiles(); tile++) begin
      index = layer * flow.model.layer_tiles() + tile;
      any   = 0;
      for (int unsigned sample = 0; sample < msaa_samples(flow.model.surface.msaa); sample ++)
      for (int unsigned pixel = 0; pixel < BlockSamples; pixel++) begin
        void'(flow.model.read_depth(
            cz_ref_model::sample_key(index, sample, pixel % 8, pixel / 8), value
        ));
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
              "%s: layer %0d tile %0d bounds %06h..%06h, exact contents %06h..%06h",
              flow.model.name,
              layer,
              tile,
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
    return wrong;
  endfunction

endclass
