// RESUMMARIZE and DECOMPRESS of a surface written by software, with every
// depth read watched against the block states of its metadata
task automatic walk_chunk_part(cz_env env, cz_model_flow flow, cz_compress_check compress,
                               string part, int unsigned number, bit [1:0] pattern);
  cz_chunk_surface surface;
  meta_entry_t meta;
  depth_t low;
  depth_t high;
  longint unsigned stray_before;
  int unsigned wrong_bounds;
  int unsigned wrong_fields;

  surface = new(env, flow, number * 40'h00_0010_0000);
  surface.loose_bounds = 1'b1;
  surface.choose_states(pattern);
  surface.write_memory();
  surface.watch(surface.states);
  env.mem.burst_log.delete();
  surface.set_surface();

  // RESUMMARIZE
  stray_before = env.mem.stray_read_beats;
  flow.command(env.words_resummarize(0));
  flow.flush_and_wait();
  void'(surface.report_reads({part, ", RESUMMARIZE"}, STR_CLEAR, surface.states, 0));
  env.check(env.mem.stray_read_beats == stray_before, $sformatf(
            "walk_chunk_reads: %s: %0d depth read beats of RESUMMARIZE outside the chunks the states hold",
            part,
            env.mem.stray_read_beats - stray_before
            ));
  wrong_bounds = 0;
  wrong_fields = 0;
  for (int unsigned index = 0; index < surface.tiles; index++) begin
    meta = env.mem.read_word64(surface.meta_base + index * MetaEntryBytes);
    surface.exact_bounds(index, low, high);
    if (meta.zmin != low[23:0] || meta.zmax != high[23:0]) begin
      wrong_bounds++;
      if (wrong_bounds <= 4)
        $display(
            "walk_chunk_reads: %s: tile %0d bounds %06h..%06h after RESUMMARIZE, exact %06h..%06h",
            part,
            index,
            meta.zmin,
            meta.zmax,
            low[23:0],
            high[23:0]
        );
    end
    for (int unsigned s = 0; s < cz_chunk_surface::Samples; s++)
    if (meta.state[s] != surface.states[index*cz_chunk_surface::Samples+s]) wrong_fields++;
    if (!meta.stencil_cleared || meta.spare != 0) wrong_fields++;
  end
  env.check(wrong_bounds == 0, $sformatf(
            "walk_chunk_reads: %s: %0d tiles without their exact bounds after RESUMMARIZE",
            part,
            wrong_bounds
            ));
  env.check(
      wrong_fields == 0, $sformatf(
      "walk_chunk_reads: %s: %0d block states or flags changed by RESUMMARIZE", part, wrong_fields
      ));
  compress.clear_counts();
  compress.check_layer(0);
  compress.report({part, ", after RESUMMARIZE"});

  // DECOMPRESS
  env.mem.burst_log.delete();
  stray_before = env.mem.stray_read_beats;
  flow.decompress_and_check(0, 1);
  void'(surface.report_reads({part, ", DECOMPRESS"}, STR_CLEAR, surface.states, 0));
  env.check(env.mem.stray_read_beats == stray_before, $sformatf(
            "walk_chunk_reads: %s: %0d depth read beats of DECOMPRESS outside the chunks the states hold",
            part,
            env.mem.stray_read_beats - stray_before
            ));
  env.mem.unwatch_reads();
endtask

task automatic test_walk_chunk_reads(cz_env env);
  cz_model_flow flow;
  cz_compress_check compress;
  flow = new(env, "walk_chunk_reads");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 3232));
  env.mem.log_bursts = 1'b1;
  flow.start_checker();
  compress = new(env, flow);
  walk_chunk_part(env, flow, compress, "block 2 CLEARED", 0, 0);
  walk_chunk_part(env, flow, compress, "blocks 0 and 2 RAW", 1, 1);
  walk_chunk_part(env, flow, compress, "every state", 2, 2);
  compress.finish();

  // No draw runs, so the model's verdict is its command and image checks alone
  flow.model.run_commands();
  flow.model.report();
  env.check(flow.model.errors == 0, $sformatf(
            "walk_chunk_reads: %0d model errors", flow.model.errors));
endtask
`CZ_TEST(walk_chunk_reads)
