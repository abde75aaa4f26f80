// A random tile of the layer with a stored block, or with a QUARTER or HALF block when
// compressed is set
function automatic int unsigned read_error_pick(cz_model_flow flow, int unsigned layer,
                                                bit compressed);
  meta_entry_t meta;
  int unsigned candidates[$];
  int unsigned index;
  for (int unsigned tile = 0; tile < flow.model.layer_tiles(); tile++) begin
    index = layer * flow.model.layer_tiles() + tile;
    meta  = flow.env.mem.read_word64(flow.model.meta_address(index));
    for (int unsigned s = 0; s < msaa_samples(flow.model.surface.msaa); s++) begin
      if (meta.state[s] == BLK_QUARTER || meta.state[s] == BLK_HALF ||
          (!compressed && meta.state[s] == BLK_RAW)) begin
        candidates.push_back(index);
        break;
      end
    end
  end
  flow.env.check(candidates.size() != 0, "decompress_read_error: no tile with a stored block");
  if (candidates.size() == 0) return 0;
  return candidates[$urandom_range(candidates.size()-1)];
endfunction

// The failed burst at the port, the error registers and irq_o after one failed CLEAR-stream read
// of the tile at [low, high), then IRQ_STATUS[1] cleared
task automatic read_error_report(cz_env env, cz_axi_watch watch, addr_t low, addr_t high,
                                 bit [1:0] resp, int unsigned failures, string where);
  cz_axi_failure_t failure;
  bit [31:0] info;
  bit [31:0] address_low;
  bit [31:0] address_high;
  addr_t address;

  // Port
  env.check(
      watch.failures.size() == failures, $sformatf(
      "%s: %0d failed bursts at the port, expected %0d", where, watch.failures.size(), failures));
  if (watch.failures.size() != 0) begin
    failure = watch.failures[$];
    env.check(
        failure.id == STR_CLEAR && !failure.write && failure.resp == resp &&
                  failure.addr >= low && failure.addr < high,
        $sformatf(
        "%s: failed burst id %0d write %0d resp %0d at %010h, expected a CLEAR read in %010h..%010h",
        where,
        failure.id,
        failure.write,
        failure.resp,
        failure.addr,
        low,
        high - 1
        ));
  end

  // Registers and interrupt
  env.read_reg(RegAxiErrInfo, info);
  env.read_reg(RegAxiErrAddrLo, address_low);
  env.read_reg(RegAxiErrAddrHi, address_high);
  address = {address_high[7:0], address_low};
  $display("decompress_read_error: %s AXI_ERR_INFO %08h address %010h", where, info, address);
  env.check(
      info == {1'b1, 24'h0, resp, 1'b0, 4'(STR_CLEAR)}, $sformatf(
      "%s: AXI_ERR_INFO %08h, expected a valid CLEAR read with response %0d", where, info, resp));
  env.check(address >= low && address < high && address_high[31:8] == 0, $sformatf(
            "%s: AXI_ERR address %02h%08h outside the tile at %010h",
            where,
            address_high[7:0],
            address_low,
            low
            ));
  env.expect_reg(RegAxiErrCount, failures, '1, {where, ": AXI_ERR_COUNT"});
  env.expect_reg(RegIrqStatus, 32'h2, 32'h2, {where, ": IRQ_STATUS[1]"});
  env.check(env.irq.level, $sformatf("%s: irq_o low with IRQ_STATUS[1] set and enabled", where));
  env.write_reg(RegIrqStatus, 32'h2);
  env.expect_reg(RegAxiErrInfo, 0, '1, {where, ": AXI_ERR_INFO after clearing IRQ_STATUS[1]"});
  env.expect_reg(RegIrqStatus, 0, 32'h2, {where, ": IRQ_STATUS[1] after clearing"});
  env.wait_cycles(4);
  env.check(!env.irq.level, $sformatf("%s: irq_o high after clearing IRQ_STATUS[1]", where));
endtask

task automatic test_decompress_read_error(cz_env env);
  msaa_e modes[2] = '{MSAA_2X, MSAA_4X};
  fmt_e formats[2] = '{FMT_D24, FMT_D32F};
  cz_model_flow flow;
  cz_tile_stress stress;
  cz_axi_watch watch;
  meta_entry_t old_entry;
  meta_entry_t new_entry;
  addr_t low;
  addr_t high;
  int unsigned index;
  int unsigned samples;
  int unsigned failures;
  int unsigned wrong;
  int unsigned draw_id;
  string where;
  flow = new(env, "decompress_read_error");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 5151));
  flow.start_checker();
  stress = new(env, flow);
  watch  = new(env);
  watch.run();
  failures = 0;
  draw_id  = 0;
  env.write_reg(RegIrqEnable, 32'h2);

  for (int unsigned pass = 0; pass < 2; pass++) begin
    samples = msaa_samples(modes[pass]);

    // Two layers of tiles in every block state
    flow.set_surface(64, 32, 2, modes[pass], formats[pass]);
    flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h30);
    stress.make_noise();
    flow.set_state(cz_ref_model::make_state(formats[pass], CMP_LESS));
    draw_id++;
    flow.draw_begin(draw_id);
    for (int unsigned layer = 0; layer < 2; layer++)
    for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
    stress.draw_tile(draw_id, layer, tile_x, tile_y, $urandom_range(4));
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.flush_and_wait();
    env.expect_reg(RegIrqStatus, 0, 32'h2, "IRQ_STATUS[1] before the first failure");

    // RESUMMARIZE WITH A FAILED READ
    // The tile takes the bounds 000000 to FFFFFF. Its states, its stencil flag and both
    // surfaces stay as they are, and every other tile takes its exact bounds.
    where = $sformatf("pass %0d RESUMMARIZE", pass);
    index = read_error_pick(flow, 0, 0);
    low = flow.model.depth_address(index, 0, 0, 0);
    high = low + samples * 256;
    old_entry = env.mem.read_word64(flow.model.meta_address(index));
    env.mem.fail_next_read(low, high, AxiRespSlverr);
    flow.command(env.words_resummarize(8'd0));
    flow.flush_and_wait();
    failures++;
    read_error_report(env, watch, low, high, AxiRespSlverr, failures, where);
    new_entry = env.mem.read_word64(flow.model.meta_address(index));
    env.check(new_entry.zmin == 24'h000000 && new_entry.zmax == 24'hFFFFFF, $sformatf(
              "%s: failed tile %0d bounds %06h..%06h, expected 000000..FFFFFF",
              where,
              index,
              new_entry.zmin,
              new_entry.zmax
              ));
    env.check(
        new_entry.state == old_entry.state &&
                  new_entry.stencil_cleared == old_entry.stencil_cleared && new_entry.spare == 0,
        $sformatf("%s: failed tile %0d entry %016h, was %016h", where, index, new_entry, old_entry
        ));
    wrong = stress.bounds_mismatches(0);
    env.check(wrong == 1, $sformatf(
              "%s: %0d tiles with bounds other than their exact contents, expected the failed one",
              where,
              wrong
              ));
    stress.check.check_layer(0);

    // DECOMPRESS WITH A FAILED READ
    // The tile is undefined and its entry takes the bounds 000000 to FFFFFF. Every other tile
    // is exact, and every entry of the layer is RAW with the stencil flag clear.
    where = $sformatf("pass %0d DECOMPRESS", pass);
    index = read_error_pick(flow, 0, 1);
    low   = flow.model.depth_address(index, 0, 0, 0);
    high  = low + samples * 256;
    env.mem.fail_next_read(low, high, AxiRespDecerr);
    flow.decompress(0);
    flow.flush_and_wait();
    failures++;
    for (int unsigned s = 0; s < samples; s++) begin
      flow.model.mark_depth_undefined(index, s);
      flow.model.mark_stencil_undefined(index, s);
    end
    read_error_report(env, watch, low, high, AxiRespDecerr, failures, where);
    new_entry = env.mem.read_word64(flow.model.meta_address(index));
    env.check(new_entry.zmin == 24'h000000 && new_entry.zmax == 24'hFFFFFF, $sformatf(
              "%s: failed tile %0d bounds %06h..%06h, expected 000000..FFFFFF",
              where,
              index,
              new_entry.zmin,
              new_entry.zmax
              ));
    flow.check_image(0);

    // The failed tile drawn over with ALWAYS is defined again, and layer 1 decompresses whole
    flow.set_state(cz_ref_model::make_state(formats[pass], CMP_ALWAYS));
    draw_id++;
    flow.draw_begin(draw_id);
    flow.raster.uniform_tile(draw_id, 0, (index % flow.model.layer_tiles()) % 8,
                             (index % flow.model.layer_tiles()) / 8, flow.raster.encode_depth(0.25
                             ));
    flow.raster.end_draw(draw_id);
    flow.send();
    flow.decompress_and_check(0, 2);
  end
  env.write_reg(RegIrqEnable, 32'h0);
  env.check(watch.failures.size() == failures, $sformatf(
            "decompress_read_error: %0d failed bursts at the port, %0d injected",
            watch.failures.size(),
            failures
            ));
  stress.check.finish();
  flow.finish();
endtask
`CZ_TEST(decompress_read_error)
