task automatic test_scene_small(cz_env env);
  localparam int unsigned TrianglesPerDraw = 64;
  cz_model_flow flow;
  cz_scene scene;
  longint unsigned total_bytes;
  longint unsigned lanes_before;
  int unsigned draw_id;
  string stream_names[4] = '{"tile", "meta", "clear", "query"};
  longint unsigned block_states[4];
  longint unsigned written;
  meta_entry_t meta;
  flow = new(env, "scene_small");
  flow.stress();
  env.cfg.watchdog_cycles = 20_000_000;
  void'($urandom(env.cfg.seed + 1313));
  flow.start_checker();

  scene = new(256, 256, 2, MSAA_4X, FMT_D32F);
  scene.generate_scene();
  $display("scene_small: %0d triangles, covered samples %0d and %0d", scene.triangles.size(),
           scene.covered[0], scene.covered[1]);

  flow.set_surface(256, 256, 2, MSAA_4X, FMT_D32F);
  flow.wait_model();
  env.mem.clear_counters();
  lanes_before = flow.model.lanes_sent;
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
  end
  flow.flush_and_wait(15_000_000);

  // Traffic of the frame
  total_bytes = 0;
  for (int id = 0; id < 4; id++) begin
    total_bytes += env.mem.read_bytes[id] + env.mem.write_bytes[id];
    $display("scene_small: %s stream read %0d bytes, write %0d bytes", stream_names[id],
             env.mem.read_bytes[id], env.mem.write_bytes[id]);
  end
  $display("scene_small: %0d bytes, %0d samples reached the fine test", total_bytes,
           flow.model.lanes_sent - lanes_before);
  for (int id = 0; id < 4; id++) begin
    $display("METRIC bytes_per_sample_%s_read %0.4f", stream_names[id],
             real'(env.mem.read_bytes[id]) / real'(flow.model.lanes_sent - lanes_before));
    $display("METRIC bytes_per_sample_%s_write %0.4f", stream_names[id],
             real'(env.mem.write_bytes[id]) / real'(flow.model.lanes_sent - lanes_before));
  end
  $display("METRIC bytes_per_sample %0.4f",
           real'(total_bytes) / real'(flow.model.lanes_sent - lanes_before));

  // Written blocks by format, from the metadata block states
  written = 0;
  block_states = '{default: 0};
  for (int unsigned index = 0; index < 2 * flow.model.layer_tiles(); index++) begin
    meta = env.mem.read_word64(flow.model.meta_address(index));
    for (int s = 0; s < msaa_samples(MSAA_4X); s++) block_states[meta.state[s]]++;
  end
  written = block_states[BLK_QUARTER] + block_states[BLK_HALF] + block_states[BLK_RAW];
  $display("scene_small: blocks CLEARED %0d QUARTER %0d HALF %0d RAW %0d", block_states[0],
           block_states[1], block_states[2], block_states[3]);
  if (written != 0) begin
    $display("METRIC written_blocks_quarter_share %0.4f",
             real'(block_states[BLK_QUARTER]) / real'(written));
    $display("METRIC written_blocks_half_share %0.4f",
             real'(block_states[BLK_HALF]) / real'(written));
    $display("METRIC written_blocks_raw_share %0.4f",
             real'(block_states[BLK_RAW]) / real'(written));
  end

  flow.decompress_and_check(0, 2);
  flow.finish();
endtask
`CZ_TEST(scene_small)
