// Knobs of one frame of the generated scene
class cz_scene_run;
  string name;
  int unsigned width = 256;
  int unsigned height = 256;
  real min_side = -1.0;  // negative keeps the generator's scaled sides
  real max_side = -1.0;
  bit stress = 1'b1;
  int unsigned image_tile_stride = 1;  // 1 checks every tile of the image
  longint unsigned max_outstanding = 0;  // 0 lets every draw queue up at once
  longint unsigned watchdog_cycles = 20_000_000;
  longint unsigned flush_cycles = 15_000_000;

  function new(string name);
    this.name = name;
  endfunction
endclass

// AXI bursts, tile beats and HiZ answers of a frame, one line each, for
// scripts/perf_traffic.py. Every port is sampled on the falling edge, where
// valid and ready have settled for the next rising edge.
class cz_scene_trace;
  cz_env env;
  virtual cz_axi_if axi;
  virtual cz_tile_if tile_port;
  int file;
  bit running;
  axi_ax_t write_bursts[$];
  int unsigned write_beat;
  int unsigned same_beats;
  axi_w_t early_beats[$];

  function new(cz_env env, string path);
    this.env = env;
    axi = env.mem.vif;
    tile_port = env.driver.tile_vif;
    file = $fopen(path, "w");
    if (file == 0) tb_error($sformatf("cannot open trace file %s", path));
  endfunction

  // A beat equals memory when every strobed byte is already stored with that value
  function bit beat_unchanged(cz_addr_t addr, axi_w_t beat);
    bit [7:0] value;
    for (int i = 0; i < AxiBeatBytes; i++) begin
      if (!beat.strb[i]) continue;
      if (!env.mem.stored_byte(addr + i, value) || value != beat.data[8*i+:8]) return 0;
    end
    return 1;
  endfunction

  function void match_beats();
    while (write_bursts.size() != 0 && early_beats.size() != 0) begin
      axi_ax_t burst = write_bursts[0];
      axi_w_t  beat = early_beats.pop_front();
      if (beat_unchanged(burst.addr + write_beat * AxiBeatBytes, beat)) same_beats++;
      if (write_beat == burst.len) begin
        $fdisplay(file, "W %0d %0d %0h %0d %0d", env.irq.cycles(), burst.id, burst.addr, burst.len,
                  same_beats);
        void'(write_bursts.pop_front());
        write_beat = 0;
        same_beats = 0;
      end else begin
        write_beat++;
      end
    end
  endfunction

  task run();
    if (file == 0) return;
    running = 1;
    fork
      while (running) begin
        @(negedge axi.clk);
        if (axi.rst_n !== 1'b1) continue;
        if (axi.ar_valid && axi.ar_ready)
          $fdisplay(
              file, "R %0d %0d %0h %0d", env.irq.cycles(), axi.ar.id, axi.ar.addr, axi.ar.len
          );
        if (axi.aw_valid && axi.aw_ready) write_bursts.push_back(axi.aw);
        if (axi.w_valid && axi.w_ready) early_beats.push_back(axi.w);
        match_beats();
        if (tile_port.tile_valid && tile_port.tile_ready && !tile_port.tile.end_of_draw)
          $fdisplay(
              file,
              "T %0d %0d %0d %0d %0h",
              env.irq.cycles(),
              tile_port.tile.layer,
              tile_port.tile.tile_x,
              tile_port.tile.tile_y,
              tile_port.tile.full_cover
          );
        if (tile_port.hiz_valid && tile_port.hiz_ready)
          $fdisplay(
              file,
              "A %0d %0d %0d %0d %0d",
              env.irq.cycles(),
              tile_port.hiz.layer,
              tile_port.hiz.tile_x,
              tile_port.hiz.tile_y,
              tile_port.hiz.answer
          );
      end
    join_none
  endtask

  function void mark(string what);
    if (file != 0) $fdisplay(file, "M %0d %s", env.irq.cycles(), what);
  endfunction

  function void close();
    running = 0;
    if (file != 0) $fclose(file);
    file = 0;
  endfunction
endclass

// Depth of a sample of tiles against the model, after DECOMPRESS. Every
// stride-th tile of the layer is compared, with its metadata entry.
function automatic void scene_check_tiles(cz_model_flow flow, int unsigned layer,
                                          int unsigned stride);
  depth_t wanted;
  bit [31:0] seen;
  string problem;
  int unsigned index;
  int unsigned mismatches_before;
  longint key;
  longint unsigned compared;
  mismatches_before = flow.image_mismatches;
  compared = 0;
  for (int unsigned tile = 0; tile < flow.model.layer_tiles(); tile += stride) begin
    index = layer * flow.model.layer_tiles() + tile;
    for (int unsigned sample = 0; sample < msaa_samples(flow.model.surface.msaa); sample ++) begin
      for (int unsigned pixel = 0; pixel < BlockSamples; pixel++) begin
        key = cz_ref_model::sample_key(index, sample, pixel % 8, pixel / 8);
        if (!flow.model.read_depth(key, wanted)) continue;
        seen =
            flow.env.mem.read_word32(flow.model.depth_address(index, sample, pixel % 8, pixel / 8));
        compared++;
        if (seen != wanted)
          flow.image_error($sformatf(
                           "layer %0d tile %0d sample %0d pixel (%0d,%0d): depth %08h, expected %08h",
                           layer,
                           tile,
                           sample,
                           pixel % 8,
                           pixel / 8,
                           seen,
                           wanted
                           ));
      end
    end
    problem =
        flow.model.check_meta(index, flow.env.mem.read_word64(flow.model.meta_address(index)));
    compared++;
    if (problem != "")
      flow.image_error($sformatf("layer %0d tile %0d metadata: %s", layer, tile, problem));
  end
  flow.env.check(flow.image_mismatches == mismatches_before && compared != 0, $sformatf(
                 "%s: layer %0d has %0d mismatches in %0d values",
                 flow.model.name,
                 layer,
                 flow.image_mismatches - mismatches_before,
                 compared
                 ));
  $display("%s: layer %0d checked on one tile in %0d, %0d values compared, %0d mismatches",
           flow.model.name, layer, stride, compared, flow.image_mismatches - mismatches_before);
endfunction

// Clear to 1.0, the scene's triangles with LESS and depth writes in draws of
// 64, FLUSH, then the traffic of the frame, DECOMPRESS and the image
task automatic scene_frame(cz_env env, cz_scene_run run);
  localparam int unsigned TrianglesPerDraw = 64;
  cz_model_flow flow;
  cz_scene scene;
  cz_scene_trace trace;
  string trace_path;
  string saif_path;
  bit power_run;
  longint unsigned total_bytes;
  longint unsigned lanes_before;
  longint unsigned samples;
  longint unsigned answers_before[3];
  longint unsigned answers;
  longint unsigned cycle_start;
  longint unsigned cycle_end;
  int unsigned draw_id;
  string stream_names[4] = '{"tile", "meta", "clear", "query"};
  string answer_names[3] = '{"reject", "accept", "fine"};
  longint unsigned block_states[4];
  longint unsigned written;
  meta_entry_t meta;
  flow = new(env, run.name);
  if (run.stress) flow.stress();
  else begin
    env.cfg.input_valid_pct  = 100;
    env.cfg.hiz_ready_pct    = 100;
    env.cfg.result_ready_pct = 100;
  end
  env.cfg.watchdog_cycles = run.watchdog_cycles;
  void'($urandom(env.cfg.seed + 1313));
  flow.start_checker();

  scene = new(run.width, run.height, 2, MSAA_4X, FMT_D32F);
  if (run.min_side >= 0.0) scene.min_side = run.min_side;
  if (run.max_side >= 0.0) scene.max_side = run.max_side;
  scene.generate_scene();
  $display("%s: %0d triangles, covered samples %0d and %0d", run.name, scene.triangles.size(),
           scene.covered[0], scene.covered[1]);

  flow.set_surface(run.width, run.height, 2, MSAA_4X, FMT_D32F);
  flow.wait_model();
  if ($value$plusargs("SCENE_TRACE=%s", trace_path)) begin
    trace = new(env, trace_path);
    trace.run();
  end
  // Activity for the power figure covers the run up to the end of the frame,
  // so such a run skips DECOMPRESS and the image
  power_run = $value$plusargs("SCENE_SAIF=%s", saif_path);
  if (power_run) begin
    $dumpfile(saif_path);
    $dumpvars(0, dut);
  end
  env.mem.clear_counters();
  lanes_before = flow.model.lanes_sent;
  answers_before = flow.model.tiles_answered;
  cycle_start = env.irq.cycles();
  if (trace != null) trace.mark("clear");
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  draw_id = 0;
  for (int first = 0; first < scene.triangles.size(); first += TrianglesPerDraw) begin
    draw_id = (draw_id + 1) % 256;
    flow.draw_begin(draw_id);
    for (int i = first; i < first + TrianglesPerDraw && i < scene.triangles.size(); i++)
    void'(flow.raster.draw_triangle(scene.triangles[i], draw_id));
    flow.raster.end_draw(draw_id);
    flow.send();
    while (run.max_outstanding != 0 && flow.model.outstanding() > run.max_outstanding)
    env.wait_cycles(256);
  end
  flow.flush_and_wait(run.flush_cycles);
  cycle_end = env.irq.cycles();
  if (trace != null) trace.mark("flushed");
  samples = flow.model.lanes_sent - lanes_before;

  // Traffic of the frame
  total_bytes = 0;
  for (int id = 0; id < 4; id++) begin
    total_bytes += env.mem.read_bytes[id] + env.mem.write_bytes[id];
    $display("%s: %s stream read %0d bytes, write %0d bytes", run.name, stream_names[id],
             env.mem.read_bytes[id], env.mem.write_bytes[id]);
  end
  $display("%s: %0d bytes, %0d samples reached the fine test", run.name, total_bytes, samples);
  for (int id = 0; id < 4; id++) begin
    $display("METRIC bytes_per_sample_%s_read %0.4f", stream_names[id],
             real'(env.mem.read_bytes[id]) / real'(samples));
    $display("METRIC bytes_per_sample_%s_write %0.4f", stream_names[id],
             real'(env.mem.write_bytes[id]) / real'(samples));
  end
  $display("METRIC bytes_per_sample %0.4f", real'(total_bytes) / real'(samples));

  // Written blocks by format, from the metadata block states
  written = 0;
  block_states = '{default: 0};
  for (int unsigned index = 0; index < 2 * flow.model.layer_tiles(); index++) begin
    meta = env.mem.read_word64(flow.model.meta_address(index));
    for (int s = 0; s < msaa_samples(MSAA_4X); s++) block_states[meta.state[s]]++;
  end
  written = block_states[BLK_QUARTER] + block_states[BLK_HALF] + block_states[BLK_RAW];
  $display("%s: blocks CLEARED %0d QUARTER %0d HALF %0d RAW %0d", run.name, block_states[0],
           block_states[1], block_states[2], block_states[3]);
  if (written != 0) begin
    $display("METRIC written_blocks_quarter_share %0.4f",
             real'(block_states[BLK_QUARTER]) / real'(written));
    $display("METRIC written_blocks_half_share %0.4f",
             real'(block_states[BLK_HALF]) / real'(written));
    $display("METRIC written_blocks_raw_share %0.4f",
             real'(block_states[BLK_RAW]) / real'(written));
  end

  // HiZ outcomes, bursts and rate of the frame
  answers = 0;
  for (int a = 0; a < 3; a++) answers += flow.model.tiles_answered[a] - answers_before[a];
  $display("%s: %0d tiles answered, %0d read and %0d write bursts, %0d cycles", run.name, answers,
           env.mem.read_bursts, env.mem.write_bursts, cycle_end - cycle_start);
  if (answers != 0)
    for (int a = 0; a < 3; a++)
      $display(
          "METRIC hiz_%s_share %0.4f",
          answer_names[a],
          real'(flow.model.tiles_answered[a] - answers_before[a]) / real'(answers)
      );
  $display("METRIC frame_cycles %0d", cycle_end - cycle_start);
  $display("METRIC frame_samples_per_clock %0.4f", real'(samples) / real'(cycle_end - cycle_start));
  $display("METRIC fine_tested_samples %0d", samples);
  $fflush();

  if (trace != null) trace.close();
  if (power_run) begin
    $dumpflush;
    $display("%s: activity run, DECOMPRESS and the image check skipped", run.name);
  end else begin
    flow.decompress(0);
    flow.decompress(1);
    flow.flush_and_wait(run.flush_cycles);
    for (int unsigned layer = 0; layer < 2; layer++)
    if (run.image_tile_stride <= 1) flow.check_image(layer);
    else scene_check_tiles(flow, layer, run.image_tile_stride);
  end
  flow.finish();
endtask

task automatic test_scene_small(cz_env env);
  cz_scene_run run;
  run = new("scene_small");
  scene_frame(env, run);
endtask
`CZ_TEST(scene_small)
