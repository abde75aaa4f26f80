// Surface written by software with chosen block states, and the depth reads
// that its metadata allows
class cz_chunk_surface;
  localparam int unsigned Width = 64;
  localparam int unsigned Height = 64;
  localparam msaa_e Msaa = MSAA_4X;
  localparam int unsigned Samples = 4;
  localparam int unsigned TileBytes = Samples * 256;
  localparam depth_t DepthClear = 32'h00C0_0000;

  cz_env env;
  cz_model_flow flow;
  cz_ddpcm_model codec;
  cz_addr_t depth_base;
  cz_addr_t stencil_base;
  cz_addr_t meta_base;
  int unsigned tiles;
  bit loose_bounds;  // metadata bounds 0x000000 to 0xFFFFFF instead of the exact ones
  blk_state_e states[];  // by tile index times Samples plus block, as software wrote them
  cz_ddpcm_model::value_t contents[];  // by the same index times BlockSamples plus sample

  function new(cz_env env, cz_model_flow flow, cz_addr_t offset);
    this.env = env;
    this.flow = flow;
    codec = new(8, 32);
    depth_base = cz_model_flow::DepthBase + offset;
    stencil_base = cz_model_flow::StencilBase + offset;
    meta_base = cz_model_flow::MetaBase + offset;
    tiles = (Width / 8) * (Height / 8);
    states = new[tiles * Samples];
    contents = new[tiles * Samples * BlockSamples];
  endfunction

  // Pattern 0 has block 2 CLEARED and the others QUARTER, pattern 1 blocks 0
  // and 2 RAW and blocks 1 and 3 QUARTER, pattern 2 every state, turned by one
  // block from tile to tile
  function void choose_states(int unsigned pattern);
    for (int unsigned index = 0; index < tiles; index++)
    for (int unsigned s = 0; s < Samples; s++)
    case (pattern)
      0: states[index*Samples+s] = (s == 2) ? BLK_CLEARED : BLK_QUARTER;
      1: states[index*Samples+s] = (s % 2 == 0) ? BLK_RAW : BLK_QUARTER;
      default: states[index*Samples+s] = blk_state_e'((s + index) % 4);
    endcase
  endfunction

  static function int unsigned chunks_held(blk_state_e state);
    case (state)
      BLK_QUARTER: return 1;
      BLK_HALF: return 2;
      BLK_RAW: return 4;
      default: return 0;
    endcase
  endfunction

  function cz_addr_t chunk_address(int unsigned index, int unsigned block, int unsigned chunk);
    return depth_base + cz_addr_t'(index) * TileBytes + (chunk * Samples + block) * 64;
  endfunction

  // ===========================================================================
  // BLOCK CONTENTS
  // ===========================================================================
  static function int signed random_step();
    return int'($urandom_range(8000)) - 4000;
  endfunction

  // One plane, a few samples off by one
  function void plane(ref cz_ddpcm_model::value_t block[]);
    int signed base;
    int signed step_x;
    int signed step_y;
    base   = int'($urandom_range(32'h0030_0000, 32'h0090_0000));
    step_x = random_step();
    step_y = random_step();
    for (int unsigned p = 0; p < BlockSamples; p++)
    block[p] = base + step_x * int'(p % 8) + step_y * int'(p / 8) + ($urandom_range(7) == 0);
  endfunction

  // Two planes a long way apart on either side of a vertical edge
  function void two_planes(ref cz_ddpcm_model::value_t block[]);
    int signed   base;
    int unsigned cut;
    int signed   step_x[2];
    int signed   step_y[2];
    base = int'($urandom_range(32'h0030_0000, 32'h0080_0000));
    cut  = $urandom_range(2, 6);
    foreach (step_x[side]) begin
      step_x[side] = random_step();
      step_y[side] = random_step();
    end
    for (int unsigned p = 0; p < BlockSamples; p++) begin
      if (p % 8 < cut) block[p] = base + step_x[0] * int'(p % 8) + step_y[0] * int'(p / 8);
      else block[p] = base + 32'h0010_0000 + step_x[1] * int'(p % 8) + step_y[1] * int'(p / 8);
    end
  endfunction

  function void noise(ref cz_ddpcm_model::value_t block[]);
    for (int unsigned p = 0; p < BlockSamples; p++)
    block[p] = $urandom_range(32'h0030_0000, 32'h0090_0000);
  endfunction

  // ===========================================================================
  // MEMORY AND MODEL
  // ===========================================================================
  // Every block gets contents the codec model stores in the wanted state, and
  // the chunks its state does not hold get bytes that would show if used
  function void write_memory();
    cz_ddpcm_model::image_t image;
    cz_ddpcm_model::value_t minimum;
    cz_ddpcm_model::value_t maximum;
    cz_ddpcm_model::value_t block[];
    blk_state_e state;
    meta_entry_t meta;
    depth_t low;
    depth_t high;
    bit [31:0] word;
    for (int unsigned index = 0; index < tiles; index++) begin
      low = DepthClear;
      high = DepthClear;
      meta = '0;
      meta.stencil_cleared = 1'b1;
      for (int unsigned s = 0; s < Samples; s++) begin
        block = new[BlockSamples];
        case (states[index*Samples+s])
          BLK_QUARTER: plane(block);
          BLK_HALF: two_planes(block);
          BLK_RAW: noise(block);
          default: begin
            // A CLEARED block's chunk 0 holds a stale plane of other depths
            plane(block);
            foreach (block[p]) block[p] = block[p] - 32'h0020_0000;
          end
        endcase
        codec.encode(block, state, image, minimum, maximum);
        if (states[index*Samples+s] != BLK_CLEARED && state != states[index*Samples+s])
          tb_error($sformatf(
                   "%s: tile %0d block %0d encodes as %s, wanted %s",
                   flow.model.name,
                   index,
                   s,
                   state.name(),
                   states[index*Samples+s].name()
                   ));
        for (int unsigned k = 0; k < 4; k++) begin
          for (int unsigned w = 0; w < 16; w++) begin
            if (k < chunks_held(state)) word = image[512*k+32*w+:32];
            else word = $urandom();
            env.mem.write_word32(chunk_address(index, s, k) + w * 4, word);
          end
        end
        meta.state[s] = states[index*Samples+s];
        if (states[index*Samples+s] == BLK_CLEARED) begin
          foreach (block[p]) block[p] = DepthClear;
        end else begin
          if (minimum < low) low = minimum;
          if (maximum > high) high = maximum;
        end
        foreach (block[p]) contents[(index*Samples+s)*BlockSamples+p] = block[p];
      end
      meta.zmin = loose_bounds ? 24'h00_0000 : low[23:0];
      meta.zmax = loose_bounds ? 24'hFF_FFFF : high[23:0];
      env.mem.write_word64(meta_base + index * MetaEntryBytes, meta);
      for (int unsigned b = 0; b < Samples * 64; b++)
      env.mem.write_byte(stencil_base + index * Samples * 64 + b, 8'h00);
    end
  endfunction

  // SET_DEPTH_SURFACE takes memory as it stands, so the model starts from the
  // same contents once it has run the command
  task set_surface();
    bit [31:0] words[$];
    cz_ref_model::encode_surface(words, 1, Msaa, FMT_D24, depth_base, stencil_base, meta_base,
                                 Width, Height, DepthClear, 8'h00);
    flow.raster.set_surface(FMT_D24, Msaa, Width, Height);
    flow.command(words);
    flow.model.run_commands();
    env.check(flow.model.surface.depth_base == depth_base, $sformatf(
              "%s: the model has not taken the new surface", flow.model.name));
    flow.model.assume_cleared();
    for (int unsigned index = 0; index < tiles; index++)
      for (int unsigned s = 0; s < Samples; s++)
        for (int unsigned p = 0; p < BlockSamples; p++)
          flow.model.write_depth(cz_ref_model::sample_key(index, s, p % 8, p / 8),
                                 contents[(index*Samples+s)*BlockSamples+p], 1);
  endtask

  // ===========================================================================
  // READ WINDOW
  // ===========================================================================
  // Reads of the depth surface may touch only the chunks the given states hold
  function void watch(blk_state_e held[]);
    env.mem.watch_reads(depth_base, depth_base + cz_addr_t'(tiles) * TileBytes);
    for (int unsigned index = 0; index < tiles; index++)
    for (int unsigned s = 0; s < Samples; s++)
    for (int unsigned k = 0; k < chunks_held(held[index*Samples+s]); k++)
    env.mem.allow_read(chunk_address(index, s, k), chunk_address(index, s, k) + 64);
  endfunction

  // Chunks read on one stream since the burst log was cleared, by tile, against
  // the given states. Every tile is listed when every is set, else only the
  // first tiles with a chunk outside their states. Returns the tiles read.
  function int unsigned report_reads(string label, axi_stream_e stream, blk_state_e held[],
                                     bit every);
    bit [15:0] read_chunks[int unsigned];
    int unsigned bursts[int unsigned];
    longint unsigned outside[4];
    longint unsigned total_read;
    longint unsigned total_held;
    longint unsigned total_bursts;
    int unsigned listed;
    cz_addr_t offset;
    int unsigned index;
    int unsigned chunk;
    int unsigned tile_held;
    int unsigned tile_outside;
    blk_state_e state;
    string blocks;
    foreach (env.mem.burst_log[i]) begin
      if (env.mem.burst_log[i].write || env.mem.burst_log[i].id != stream) continue;
      if (env.mem.burst_log[i].addr < depth_base ||
          env.mem.burst_log[i].addr >= depth_base + cz_addr_t'(tiles) * TileBytes)
        continue;
      offset = env.mem.burst_log[i].addr - depth_base;
      index  = int'(offset / TileBytes);
      if (!read_chunks.exists(index)) read_chunks[index] = '0;
      bursts[index]++;
      for (int unsigned beat = 0; beat < env.mem.burst_log[i].beats; beat++) begin
        chunk = int'((offset % TileBytes + beat * AxiBeatBytes) / 64);
        read_chunks[index][chunk] = 1'b1;
      end
    end

    outside = '{default: 0};
    total_read = 0;
    total_held = 0;
    total_bursts = 0;
    listed = 0;
    foreach (read_chunks[tile]) begin
      tile_held = 0;
      tile_outside = 0;
      blocks = "";
      for (int unsigned s = 0; s < Samples; s++) begin
        state = held[tile*Samples+s];
        tile_held += chunks_held(state);
        blocks = {blocks, " ", state.name()};
        for (int unsigned k = chunks_held(state); k < 4; k++) begin
          if (!read_chunks[tile][k*Samples+s]) continue;
          outside[state]++;
          tile_outside++;
        end
      end
      total_read += $countones(read_chunks[tile]);
      total_held += tile_held;
      total_bursts += bursts[tile];
      if (every || (tile_outside != 0 && listed < 4)) begin
        $display(
            "%s: %s: tile (%0d,%0d) blocks%s: %0d chunks read in %0d bursts (mask %04h), the states hold %0d",
            flow.model.name, label, tile % (Width / 8), tile / (Width / 8), blocks,
            $countones(read_chunks[tile]), bursts[tile], read_chunks[tile], tile_held);
        if (!every) listed++;
      end
    end
    $display(
        "%s: %s: %0d tiles read %0d chunks in %0d bursts, their states hold %0d, %0d outside (CLEARED %0d, QUARTER %0d, HALF %0d)",
        flow.model.name, label, read_chunks.size(), total_read, total_bursts, total_held,
        outside[0] + outside[1] + outside[2], outside[0], outside[1], outside[2]);
    return read_chunks.size();
  endfunction

  // Exact bounds of a tile's contents, CLEARED blocks at the clear value
  function void exact_bounds(int unsigned index, output depth_t low, output depth_t high);
    low  = contents[index*Samples*BlockSamples];
    high = low;
    for (int unsigned i = 0; i < Samples * BlockSamples; i++) begin
      if (contents[index*Samples*BlockSamples+i] < low)
        low = contents[index*Samples*BlockSamples+i];
      if (contents[index*Samples*BlockSamples+i] > high)
        high = contents[index*Samples*BlockSamples+i];
    end
  endfunction

  static function string state_label(blk_state_e state);
    case (state)
      BLK_QUARTER: return "quarter";
      BLK_HALF: return "half";
      BLK_RAW: return "raw";
      default: return "cleared";
    endcase
  endfunction
endclass

// One part: software surface, one LEQUAL draw over tiles (0,0) to (3,0) with
// its depth fills watched, then FLUSH, the compressed image, DECOMPRESS and the
// image
task automatic fill_chunk_part(cz_env env, cz_model_flow flow, cz_compress_check compress,
                               string part, int unsigned number, bit [1:0] pattern);
  cz_chunk_surface surface;
  tile_t tile;
  packet_t tile_packets[$];
  packet_t packet;
  int unsigned lanes[$];
  longint unsigned stray_before;
  longint unsigned fine_before;
  int unsigned filled;
  draw_id_t draw_id;
  depth_state_t state;

  surface = new(env, flow, number * 40'h00_0010_0000);
  surface.choose_states(pattern);
  surface.write_memory();
  surface.watch(surface.states);
  stray_before = env.mem.stray_read_beats;
  env.mem.burst_log.delete();
  surface.set_surface();

  // HALF THE LANES OF FOUR TILES, EVERY TILE FINE
  state = cz_ref_model::make_state(FMT_D24, CMP_LEQUAL);
  flow.set_state(state);
  draw_id = draw_id_t'(number + 1);
  flow.draw_begin(draw_id);
  for (int unsigned tile_x = 0; tile_x < 4; tile_x++) begin
    tile = flow.raster.make_tile(draw_id, 0, tile_x, 0, 32'h0010_0000, 32'h00F0_0000);
    tile_packets.delete();
    for (int unsigned slot = 0; slot < flow.raster.slot_count(); slot++) begin
      packet = '0;
      packet.pkt_slot = 3'(slot);
      lanes.delete();
      for (int unsigned lane = 0; lane < PktSamples; lane++) lanes.push_back(lane);
      lanes.shuffle();
      for (int unsigned i = 0; i < PktSamples / 2; i++) packet.coverage[lanes[i]] = 1'b1;
      for (int unsigned lane = 0; lane < PktSamples; lane++)
      packet.depth[lane] = $urandom_range(32'h0010_0000, 32'h00F0_0000);
      tile_packets.push_back(packet);
    end
    flow.raster.push_tile(tile, tile_packets);
  end
  flow.raster.end_draw(draw_id);
  fine_before = flow.model.tiles_answered[HIZ_FINE];
  flow.send();
  flow.wait_model();
  env.check(flow.model.tiles_answered[HIZ_FINE] == fine_before + 4, $sformatf(
            "fill_chunk_reads: %s: %0d of 4 tiles answered FINE",
            part,
            flow.model.tiles_answered[HIZ_FINE] - fine_before
            ));
  filled = surface.report_reads(part, STR_TILE, surface.states, 1);
  env.check(
      filled == 4, $sformatf(
      "fill_chunk_reads: %s: depth fills of %0d tiles, expected the four drawn ones", part, filled
      ));
  for (int unsigned block = 0; block < 4 * cz_chunk_surface::Samples; block++)
    cz_cover_pkg::cz_cover::hit(
        {"fill_of_block_", cz_chunk_surface::state_label(surface.states[block])});
  env.check(env.mem.stray_read_beats == stray_before, $sformatf(
            "fill_chunk_reads: %s: %0d depth read beats outside the chunks the states hold",
            part,
            env.mem.stray_read_beats - stray_before
            ));
  env.mem.unwatch_reads();

  // WRITE-BACK, COMPRESSED IMAGE AND IMAGE
  flow.flush_and_wait();
  compress.clear_counts();
  compress.check_layer(0);
  compress.report(part);
  flow.decompress_and_check(0, 1);
endtask

task automatic test_fill_chunk_reads(cz_env env);
  cz_model_flow flow;
  cz_compress_check compress;
  flow = new(env, "fill_chunk_reads");
  flow.stress();
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 3131));
  env.mem.log_bursts = 1'b1;
  flow.start_checker();
  compress = new(env, flow);
  fill_chunk_part(env, flow, compress, "block 2 CLEARED", 0, 0);
  fill_chunk_part(env, flow, compress, "blocks 0 and 2 RAW", 1, 1);
  fill_chunk_part(env, flow, compress, "every state", 2, 2);
  compress.finish();
  flow.finish();
endtask
`CZ_TEST(fill_chunk_reads)
