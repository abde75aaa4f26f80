task automatic test_scene_small(cz_env env);
  localparam int unsigned TrianglesPerDraw = 64;
  cz_model_flow flow;
  cz_scene scene;
  longint unsigned total_bytes;
  longint unsigned lanes_before;
  int unsigned draw_id;
  string stream_names[4] = '{"tile", "meta", "clear", "query"};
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

  flow.decompress_and_check(0, 2);
  flow.finish();
endtask
`CZ_TEST(scene_small)
