import cz_model_pkg::*;

class cz_model_flow;
  localparam addr_t DepthBase = 40'h01_0000_0000;
  localparam addr_t StencilBase = 40'h02_0000_0000;
  localparam addr_t MetaBase = 40'h03_0000_0000;

  cz_env env;
  cz_ref_model model;
  cz_raster raster;
  bit [31:0] fence_value;
  int unsigned image_mismatches;
  int unsigned max_messages;
  bit checker_running;

  function new(cz_env env, string name);
    this.env = env;
    model = new(name);
    raster = new();
    fence_value = 32'h0000_1000;
    max_messages = 10;
  endfunction

  // Random backpressure everywhere and random AXI latency
  function void stress();
    env.cfg.axi_min_latency = 2;
    env.cfg.axi_max_latency = 60;
    env.cfg.axi_ready_pct = 70;
    env.cfg.result_ready_pct = 70;
    env.cfg.hiz_ready_pct = 70;
    env.cfg.input_valid_pct = 85;
  endfunction

  // Every ready high and no input gaps, for the throughput windows
  function void full_speed();
    env.cfg.axi_ready_pct = 100;
    env.cfg.result_ready_pct = 100;
    env.cfg.hiz_ready_pct = 100;
    env.cfg.input_valid_pct = 100;
  endfunction

  // ===========================================================================
  // COMMANDS
  // ===========================================================================
  task command(bit [31:0] words[$]);
    model.add_command(words);
    env.push_cmd(words);
  endtask

  task set_surface(int unsigned width, int unsigned height, int unsigned layers, msaa_e msaa,
                   fmt_e fmt);
    bit [31:0] words[$];
    cz_ref_model::encode_surface(words, layers, msaa, fmt, DepthBase, StencilBase, MetaBase, width,
                                 height);
    raster.set_surface(fmt, msaa, width, height);
    command(words);
  endtask

  task clear(bit depth_plane, bit stencil_plane, depth_t depth_value, stencil_t stencil_value);
    bit [31:0] words[$];
    cz_ref_model::encode_clear(words, depth_plane, stencil_plane, depth_value, stencil_value);
    command(words);
  endtask

  task set_state(depth_state_t state);
    bit [31:0] words[$];
    cz_ref_model::encode_state(words, state);
    command(words);
  endtask

  task draw_begin(draw_id_t draw_id, bit late_z = 0, bit depth_export = 0);
    bit [31:0] words[$];
    cz_ref_model::encode_draw_begin(words, draw_id, late_z, depth_export);
    command(words);
  endtask

  task decompress(int unsigned layer);
    bit [31:0] words[$];
    cz_ref_model::encode_decompress(words, layer);
    command(words);
  endtask

  task flush_and_wait(longint unsigned max_cycles = 400_000);
    bit [31:0] words[$];
    fence_value++;
    cz_ref_model::encode_flush(words, fence_value);
    command(words);
    env.wait_fence(fence_value, max_cycles);
    wait_model(max_cycles);
  endtask

  // ===========================================================================
  // TILES
  // ===========================================================================
  // Hands the rasterizer output to the drivers and to the model in one order
  function void send();
    packet_t tile_packets[$];
    int unsigned next_packet;
    next_packet = 0;
    foreach (raster.tiles[i]) begin
      tile_packets.delete();
      model.add_tile(raster.tiles[i]);
      if (!raster.tiles[i].end_of_draw) begin
        do begin
          tile_packets.push_back(raster.packets[next_packet]);
          model.add_packet(raster.packets[next_packet]);
          next_packet++;
        end while (!tile_packets[$].last);
      end
      env.add_tile(raster.tiles[i], tile_packets);
    end
    raster.clear_output();
  endfunction

  task start_checker();
    if (checker_running) return;
    checker_running = 1;
    fork
      forever begin
        hiz_out_t answer;
        env.hiz_answers.get(answer);
        model.take_answer(answer);
      end
      forever begin
        result_t result;
        env.results.get(result);
        model.take_result(result);
      end
      forever begin
        cz_shader_return item;
        env.shader_returns.get(item);
        model.take_return(item.request.pkt_tag, item.request.quad_index, item.data.coverage,
                          item.data.depth);
      end
    join_none
  endtask

  // Waits until every tile has its answer and every packet its result
  task wait_model(longint unsigned max_cycles = 400_000);
    longint unsigned waited;
    waited = 0;
    model.run_commands();
    while (model.outstanding() != 0 && waited < max_cycles) begin
      env.wait_cycles(16);
      waited += 16;
      model.run_commands();
    end
    if (model.outstanding() != 0)
      tb_error($sformatf(
               "%s: %0d tiles and %0d results still owed after %0d cycles",
               model.name,
               model.tiles_owed(),
               model.outstanding() - model.tiles_owed(),
               waited
               ));
  endtask

  function longint unsigned answers_taken();
    return model.tiles_answered[HIZ_REJECT] + model.tiles_answered[HIZ_ACCEPT]
        + model.tiles_answered[HIZ_FINE];
  endfunction

  // Cycles of the first and last of the next count answers
  task time_answers(longint unsigned count, output longint unsigned first,
                    output longint unsigned last, input longint unsigned max_cycles = 400_000);
    longint unsigned base;
    longint unsigned waited;
    base   = answers_taken();
    first  = 0;
    last   = 0;
    waited = 0;
    while (answers_taken() < base + count && waited < max_cycles) begin
      env.wait_cycles(1);
      waited++;
      if (first == 0 && answers_taken() > base) first = env.irq.cycles();
    end
    last = env.irq.cycles();
  endtask

  // Cycles of the first and last of the next count results
  task time_results(longint unsigned count, output longint unsigned first,
                    output longint unsigned last, input longint unsigned max_cycles = 400_000);
    longint unsigned base;
    longint unsigned waited;
    base   = model.results_checked;
    first  = 0;
    last   = 0;
    waited = 0;
    while (model.results_checked < base + count && waited < max_cycles) begin
      env.wait_cycles(1);
      waited++;
      if (first == 0 && model.results_checked > base) first = env.irq.cycles();
    end
    last = env.irq.cycles();
  endtask

  // ===========================================================================
  // IMAGE
  // ===========================================================================
  function void image_error(string message);
    image_mismatches++;
    if (image_mismatches <= max_messages) tb_error($sformatf("%s: %s", model.name, message));
  endfunction

  function void check_image(int unsigned layer);
    depth_t wanted;
    stencil_t wanted_stencil;
    bit [31:0] seen;
    bit [7:0] seen_stencil;
    string problem;
    int unsigned index;
    int unsigned mismatches_before;
    longint key;
    longint unsigned compared;
    mismatches_before = image_mismatches;
    compared = 0;
    for (int unsigned tile = 0; tile < model.layer_tiles(); tile++) begin
      index = layer * model.layer_tiles() + tile;
      for (int unsigned sample = 0; sample < msaa_samples(model.surface.msaa); sample ++) begin
        for (int unsigned pixel = 0; pixel < BlockSamples; pixel++) begin
          key = cz_ref_model::sample_key(index, sample, pixel % 8, pixel / 8);
          if (model.read_depth(key, wanted)) begin
            seen = env.mem.read_word32(model.depth_address(index, sample, pixel % 8, pixel / 8));
            compared++;
            if (seen != wanted)
              image_error($sformatf(
                          "layer %0d tile (%0d,%0d) sample %0d pixel (%0d,%0d): depth %08h, expected %08h",
                          layer,
                          tile % model.surface.tiles_x,
                          tile / model.surface.tiles_x,
                          sample,
                          pixel % 8,
                          pixel / 8,
                          seen,
                          wanted
                          ));
          end
          if (model.read_stencil(key, wanted_stencil)) begin
            seen_stencil =
                env.mem.read_byte(model.stencil_address(index, sample, pixel % 8, pixel / 8));
            compared++;
            if (seen_stencil != wanted_stencil)
              image_error($sformatf(
                          "layer %0d tile (%0d,%0d) sample %0d pixel (%0d,%0d): stencil %02h, expected %02h",
                          layer,
                          tile % model.surface.tiles_x,
                          tile / model.surface.tiles_x,
                          sample,
                          pixel % 8,
                          pixel / 8,
                          seen_stencil,
                          wanted_stencil
                          ));
          end
        end
      end
      problem = model.check_meta(index, env.mem.read_word64(model.meta_address(index)));
      compared++;
      if (problem != "")
        image_error($sformatf(
                    "layer %0d tile (%0d,%0d) metadata %016h: %s",
                    layer,
                    tile % model.surface.tiles_x,
                    tile / model.surface.tiles_x,
                    env.mem.read_word64(
                        model.meta_address(index)
                    ),
                    problem
                    ));
    end
    env.check(image_mismatches == mismatches_before, $sformatf(
              "%s: layer %0d image has %0d mismatches",
              model.name,
              layer,
              image_mismatches - mismatches_before
              ));
    $display("%s: layer %0d image checked, %0d values compared, %0d mismatches", model.name, layer,
             compared, image_mismatches - mismatches_before);
  endfunction

  // DECOMPRESS of the given layers, then FLUSH, then the image of each
  task decompress_and_check(int unsigned first_layer, int unsigned layer_count);
    for (int unsigned layer = first_layer; layer < first_layer + layer_count; layer++)
      decompress(layer);
    flush_and_wait();
    for (int unsigned layer = first_layer; layer < first_layer + layer_count; layer++)
      check_image(layer);
  endtask

  // Model verdict for the test
  function void finish();
    model.run_commands();
    model.report();
    env.check(model.errors == 0, $sformatf("%s: %0d model errors", model.name, model.errors));
    env.check(model.results_checked != 0 || model.tiles_answered[HIZ_REJECT] != 0, $sformatf(
              "%s: no result was checked", model.name));
  endfunction

endclass
