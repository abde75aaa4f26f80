typedef class cz_query_check;

// Knobs of one frame of the generated scene
class cz_scene_run;
  string name;
  int unsigned width = 256;
  int unsigned height = 256;
  int unsigned scene_width = 0;  // 0 generates the scene at the surface size
  int unsigned scene_height = 0;
  int unsigned window_x = 0;  // surface corner in the scene, a multiple of 8
  int unsigned window_y = 0;
  bit check_queries = 1'b0;  // slot 0 over the frame, slot 1 over its first half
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

// One write-back of a tile as the trace sees it
class cz_scene_write_back;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  bit [3:0] chunks[MaxBlocks];
  bit [7:0] beats[MaxBlocks];  // two beats per chunk
  bit [MaxBlocks-1:0] changed;
endclass

// AXI bursts, tile beats and HiZ answers of a frame, one line each, for
// scripts/perf_traffic.py. Every port is sampled on the falling edge, where
// valid and ready have settled for the next rising edge. Each write-back also
// gets the best format that every written block could take.
class cz_scene_trace;
  localparam longint unsigned EpisodeGap = 256;  // as in scripts/perf_traffic.py
  localparam int unsigned ChunkBytes = 64;

  cz_env env;
  virtual cz_axi_if axi;
  virtual cz_tile_if tile_port;
  int file;
  bit running;
  axi_ax_t write_bursts[$];
  int unsigned write_beat;
  int unsigned same_beats;
  int unsigned blank_beats;  // beats with no strobes
  axi_w_t early_beats[$];

  // Surface and open write-backs
  cz_ddpcm_model codec;
  cz_addr_t depth_base;
  cz_addr_t meta_base;
  int unsigned tiles;
  longint unsigned depth_bytes;
  int unsigned blocks;
  fmt_e fmt;
  cz_scene_write_back open_backs[int unsigned];
  longint unsigned blocks_by_best[4];
  longint unsigned quarter_missed;  // blocks written HALF or RAW that QUARTER holds

  function new(cz_env env, string path);
    this.env = env;
    axi = env.mem.vif;
    tile_port = env.driver.tile_vif;
    file = $fopen(path, "w");
    if (file == 0) tb_error($sformatf("cannot open trace file %s", path));
    codec = new(8, 32);
  endfunction

  function void set_surface(cz_addr_t depth_base, cz_addr_t meta_base, int unsigned tiles,
                            msaa_e msaa, fmt_e fmt);
    this.depth_base = depth_base;
    this.meta_base = meta_base;
    this.tiles = tiles;
    blocks = msaa_samples(msaa);
    depth_bytes = longint'(tiles) * blocks * 256;
    this.fmt = fmt;
  endfunction

  // ===========================================================================
  // BEST FORMAT OF A BLOCK
  // ===========================================================================
  // Orders of a block as memory holds it after a write-back of chunks 0 to
  // count - 1
  function void read_block(int unsigned index, int unsigned block, blk_state_e state,
                           output cz_ddpcm_model::value_t samples[]);
    cz_ddpcm_model::image_t image;
    bit [31:0] word;
    cz_addr_t addr;
    image = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      if ((state == BLK_QUARTER && k > 0) || (state == BLK_HALF && k > 1)) break;
      for (int unsigned w = 0; w < 16; w++) begin
        addr = depth_base + longint'(index) * blocks * 256 + (k * blocks + block) * ChunkBytes + w * 4;
        word = env.mem.read_word32(addr);
        image[512*k+32*w+:32] = (state == BLK_RAW) ? depth_order(word, fmt) : word;
      end
    end
    codec.decode(state, image, samples);
  endfunction

  // Samples of the block that fit the plane within the HALF residual
  function bit [BlockSamples-1:0] plane_fit(
      cz_ddpcm_model::value_t samples[], cz_ddpcm_model::value_t anchor,
      cz_ddpcm_model::value_t step_x, cz_ddpcm_model::value_t step_y);
    bit [BlockSamples-1:0] fit;
    for (int unsigned p = 0; p < BlockSamples; p++)
    fit[p] = codec.fits(
        codec.wrap(
            longint'(samples[p]) - longint'(codec.plane_value(anchor, step_x, step_y, p % 8, p / 8))
        ),
        codec.half_bits
    );
    return fit;
  endfunction

  // Plane through three samples, rounded, as steps and anchor modulo 2^W
  function bit plane_through(cz_ddpcm_model::value_t samples[], int unsigned a, int unsigned b,
                             int unsigned c, output cz_ddpcm_model::value_t anchor,
                             output cz_ddpcm_model::value_t step_x,
                             output cz_ddpcm_model::value_t step_y);
    real bx;
    real by;
    real bz;
    real cx;
    real cy;
    real cz;
    real det;
    bx  = real'(int'(b % 8) - int'(a % 8));
    by  = real'(int'(b / 8) - int'(a / 8));
    bz  = real'(codec.signed_value(codec.wrap(longint'(samples[b]) - longint'(samples[a]))));
    cx  = real'(int'(c % 8) - int'(a % 8));
    cy  = real'(int'(c / 8) - int'(a / 8));
    cz  = real'(codec.signed_value(codec.wrap(longint'(samples[c]) - longint'(samples[a]))));
    det = bx * cy - by * cx;
    if (det == 0.0) return 0;
    step_x = codec.wrap(longint'((bz * cy - by * cz) / det));
    step_y = codec.wrap(longint'((bx * cz - bz * cx) / det));
    anchor = codec.wrap(longint'(samples[a]) - longint'(a % 8) * longint'(step_x)
                        - longint'(a / 8) * longint'(step_y));
    return 1;
  endfunction

  // Whether some pair of planes holds every sample within the HALF residual.
  // The candidates are the planes of every L of three neighbouring samples,
  // and for each candidate a plane through three spread samples of the rest.
  // A pair found is a HALF image, a pair missed may still exist.
  function bit two_planes(cz_ddpcm_model::value_t samples[]);
    bit [BlockSamples-1:0] masks[$];
    bit [BlockSamples-1:0] fit;
    bit [BlockSamples-1:0] rest;
    cz_ddpcm_model::value_t anchor;
    cz_ddpcm_model::value_t step_x;
    cz_ddpcm_model::value_t step_y;
    int unsigned corner;
    int unsigned across;
    int unsigned down;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    longint best;
    longint area;
    bit known;
    for (int unsigned y = 0; y < 7; y++) begin
      for (int unsigned x = 0; x < 7; x++) begin
        for (int unsigned turn = 0; turn < 2; turn++) begin
          corner = turn == 0 ? y * 8 + x : (y + 1) * 8 + x + 1;
          across = turn == 0 ? corner + 1 : corner - 1;
          down   = turn == 0 ? corner + 8 : corner - 8;
          step_x = codec.wrap(longint'(samples[across]) - longint'(samples[corner]));
          if (turn == 1) step_x = codec.wrap(-longint'(step_x));
          step_y = codec.wrap(longint'(samples[down]) - longint'(samples[corner]));
          if (turn == 1) step_y = codec.wrap(-longint'(step_y));
          anchor = codec.wrap(longint'(samples[corner]) - longint'(corner % 8) * longint'(step_x)
                              - longint'(corner / 8) * longint'(step_y));
          fit = plane_fit(samples, anchor, step_x, step_y);
          known = 0;
          foreach (masks[i]) begin
            if ((masks[i] | fit) == '1) return 1;
            if (masks[i] == fit) known = 1;
          end
          if (!known) masks.push_back(fit);
        end
      end
    end
    foreach (masks[i]) begin
      rest = ~masks[i];
      if ($countones(rest) <= 2) return 1;
      a = 0;
      while (!rest[a]) a++;
      b = a;
      best = -1;
      for (int unsigned p = 0; p < BlockSamples; p++) begin
        area = (int'(p % 8) - int'(a % 8)) * (int'(p % 8) - int'(a % 8))
            + (int'(p / 8) - int'(a / 8)) * (int'(p / 8) - int'(a / 8));
        if (rest[p] && area > best) begin
          best = area;
          b = p;
        end
      end
      c = a;
      best = 0;
      for (int unsigned p = 0; p < BlockSamples; p++) begin
        area = (int'(b % 8) - int'(a % 8)) * (int'(p / 8) - int'(a / 8))
            - (int'(b / 8) - int'(a / 8)) * (int'(p % 8) - int'(a % 8));
        if (area < 0) area = -area;
        if (rest[p] && area > best) begin
          best = area;
          c = p;
        end
      end
      if (best == 0) return 1;  // the rest lies on one line, which some plane holds
      if (!plane_through(samples, a, b, c, anchor, step_x, step_y)) continue;
      if ((plane_fit(samples, anchor, step_x, step_y) & rest) == rest) return 1;
    end
    return 0;
  endfunction

  // Smallest format that the block's contents allow, written as Q, H or R
  function string best_format(int unsigned index, int unsigned block, blk_state_e written);
    cz_ddpcm_model::value_t samples[];
    cz_ddpcm_model::image_t image;
    read_block(index, block, written, samples);
    if (codec.try_quarter(samples, image)) begin
      blocks_by_best[BLK_QUARTER]++;
      if (written != BLK_QUARTER) begin
        quarter_missed++;
        if (quarter_missed <= 3) begin
          string orders;
          orders = "";
          foreach (samples[p]) orders = $sformatf("%s %08h", orders, samples[p]);
          $display("scene trace: cycle %0d tile %0d block %0d written %s holds a QUARTER block:%s",
                   env.irq.cycles(), index, block, written.name(), orders);
        end
      end
      return "Q";
    end
    if (written == BLK_HALF || two_planes(samples)) begin
      blocks_by_best[BLK_HALF]++;
      return "H";
    end
    blocks_by_best[BLK_RAW]++;
    return "R";
  endfunction

  // ===========================================================================
  // WRITE-BACKS
  // ===========================================================================
  // One line per write-back, at its first cycle: per block the written format,
  // the best format and whether any byte changed, "-" for a block not written
  function void close_write_back(int unsigned index);
    cz_scene_write_back back;
    string written;
    string best;
    string changed;
    blk_state_e state;
    back = open_backs[index];
    open_backs.delete(index);
    written = "";
    best = "";
    changed = "";
    for (int unsigned s = 0; s < blocks; s++) begin
      case (back.chunks[s])
        4'b0000: begin
          written = {written, "-"};
          best = {best, "-"};
          changed = {changed, "-"};
          continue;
        end
        4'b0001: state = BLK_QUARTER;
        4'b0011: state = BLK_HALF;
        4'b1111: state = BLK_RAW;
        default: begin
          // Not a format of the specification, so no best format is claimed
          written = {written, "X"};
          best = {best, "X"};
          changed = {changed, back.changed[s] ? "1" : "0"};
          continue;
        end
      endcase
      written = {written, state == BLK_QUARTER ? "Q" : state == BLK_HALF ? "H" : "R"};
      best = {best, best_format(index, s, state)};
      changed = {changed, back.changed[s] ? "1" : "0"};
    end
    $fdisplay(file, "B %0d %0d %s %s %s", back.first_cycle, index, written, best, changed);
  endfunction

  // A depth beat about to be stored. Memory still holds the tile as the
  // previous write-back left it, so that one is closed first when this beat
  // starts a new one: after a gap, or when the beat was already written.
  // A beat with no strobes writes nothing, so it is no chunk of its block.
  function void note_depth_beat(cz_addr_t addr, bit unchanged, bit strobed);
    cz_scene_write_back back;
    int unsigned index;
    int unsigned line;
    int unsigned beat;
    longint unsigned cycle;
    if (!strobed) return;
    cycle = env.irq.cycles();
    index = (addr - depth_base) / (blocks * 256);
    line  = ((addr - depth_base) % (blocks * 256)) / ChunkBytes;
    beat  = 2 * (line / blocks) + ((addr - depth_base) % ChunkBytes) / AxiBeatBytes;
    if (open_backs.exists(
            index
        ) && (cycle - open_backs[index].last_cycle > EpisodeGap ||
              open_backs[index].beats[line%blocks][beat]))
      close_write_back(index);
    if (!open_backs.exists(index)) begin
      back = new();
      back.first_cycle = cycle;
      for (int s = 0; s < MaxBlocks; s++) begin
        back.chunks[s] = '0;
        back.beats[s]  = '0;
      end
      back.changed = '0;
      open_backs[index] = back;
    end
    back = open_backs[index];
    back.last_cycle = cycle;
    back.chunks[line%blocks][line/blocks] = 1'b1;
    back.beats[line%blocks][beat] = 1'b1;
    if (!unchanged) back.changed[line%blocks] = 1'b1;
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
      axi_w_t beat = early_beats.pop_front();
      cz_addr_t addr = burst.addr + write_beat * AxiBeatBytes;
      bit unchanged = beat_unchanged(addr, beat);
      bit strobed = |beat.strb;
      if (unchanged) same_beats++;
      if (!strobed) blank_beats++;
      if (blocks != 0 && addr >= depth_base && addr < depth_base + depth_bytes)
        note_depth_beat(addr, unchanged, strobed);
      if (write_beat == burst.len) begin
        $fdisplay(file, "W %0d %0d %0h %0d %0d %0d", env.irq.cycles(), burst.id, burst.addr,
                  burst.len, same_beats, blank_beats);
        void'(write_bursts.pop_front());
        write_beat  = 0;
        same_beats  = 0;
        blank_beats = 0;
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

  // One line per tile with the block states of its metadata entry, C, Q, H
  // or R per block. These come from the metadata stream, not from the depth
  // writes, so perf_traffic.py checks the formats of the B lines against them.
  function void write_states();
    meta_entry_t meta;
    string states;
    for (int unsigned index = 0; index < tiles; index++) begin
      meta   = env.mem.read_word64(meta_base + longint'(index) * MetaEntryBytes);
      states = "";
      for (int unsigned s = 0; s < blocks; s++)
      case (meta.state[s])
        BLK_QUARTER: states = {states, "Q"};
        BLK_HALF: states = {states, "H"};
        BLK_RAW: states = {states, "R"};
        default: states = {states, "C"};
      endcase
      $fdisplay(file, "S %0d %0d %s", env.irq.cycles(), index, states);
    end
  endfunction

  // The frame's last write-backs are closed, and the metadata written out,
  // before its end is marked
  function void mark(string what);
    int unsigned index;
    if (file == 0) return;
    if (what == "flushed") begin
      while (open_backs.first(index)) close_write_back(index);
      write_states();
    end
    $fdisplay(file, "M %0d %s", env.irq.cycles(), what);
  endfunction

  function void close();
    int unsigned index;
    running = 0;
    while (open_backs.first(index)) close_write_back(index);
    if (file != 0)
      $display(
          "scene trace: best formats of the written blocks QUARTER %0d HALF %0d RAW %0d, %0d written in a larger format hold QUARTER",
          blocks_by_best[BLK_QUARTER],
          blocks_by_best[BLK_HALF],
          blocks_by_best[BLK_RAW],
          quarter_missed
      );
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

// Write bursts of the frame in the order their addresses were accepted, each
// with the beats that carry strobes. Ports are sampled on the falling edge, as
// in the scene trace.
class cz_scene_strobes;
  localparam int unsigned MaxBurstBeats = 16;

  virtual cz_axi_if axi;
  bit running;
  axi_ax_t open_bursts[$];
  bit early_strobed[$];  // beats ahead of their address
  int unsigned beat;
  bit [MaxBurstBeats-1:0] strobed;
  cz_addr_t burst_addr[$];
  bit [MaxBurstBeats-1:0] burst_strobed[$];

  function new(virtual cz_axi_if axi);
    this.axi = axi;
  endfunction

  function void match_beats();
    while (open_bursts.size() != 0 && early_strobed.size() != 0) begin
      strobed[beat] = early_strobed.pop_front();
      if (beat == open_bursts[0].len) begin
        burst_addr.push_back(open_bursts[0].addr);
        burst_strobed.push_back(strobed);
        void'(open_bursts.pop_front());
        beat = 0;
        strobed = '0;
      end else begin
        beat++;
      end
    end
  endfunction

  task run();
    running = 1;
    beat = 0;
    strobed = '0;
    fork
      while (running) begin
        @(negedge axi.clk);
        if (axi.rst_n !== 1'b1) continue;
        if (axi.aw_valid && axi.aw_ready) open_bursts.push_back(axi.aw);
        if (axi.w_valid && axi.w_ready) early_strobed.push_back(|axi.w.strb);
        match_beats();
      end
    join_none
  endtask

  function void stop();
    running = 0;
    if (open_bursts.size() != 0 || early_strobed.size() != 0)
      tb_error($sformatf(
               "scene strobes: %0d write bursts and %0d beats unfinished at the end of the frame",
               open_bursts.size(),
               early_strobed.size()
               ));
  endfunction
endclass

// Tile write bytes split by the format that each written block took. A
// write-back writes chunks 0 to 3 of a RAW block, 0 and 1 of a HALF block and
// 0 of a QUARTER block, so the chunks of each block that one write-back wrote
// give its format. Writes to one tile less than 256 cycles apart form one
// write-back, unless a beat is written again. A burst that spans several
// blocks of a row carries beats with no strobes for the blocks whose format
// stops short of that row. Such a beat writes no chunk, and its bytes are
// counted apart.
function automatic void scene_write_formats(cz_env env, cz_model_flow flow,
                                            longint unsigned samples, cz_scene_strobes strobes);
  localparam longint unsigned EpisodeGap = 256;
  localparam int unsigned ChunkBytes = 64;
  string format_names[4] = '{"quarter", "half", "raw", "other"};
  longint unsigned format_bytes[4];
  longint unsigned format_blocks[4];
  longint unsigned blank_bytes;
  longint unsigned last_cycle[int unsigned];
  bit [3:0] chunks[int unsigned][MaxBlocks];
  bit [7:0] beats[int unsigned][MaxBlocks];
  int unsigned tile_bytes;
  int unsigned block;
  int unsigned beat_bit;
  int unsigned blocks;
  longint unsigned depth_end;
  cz_addr_t line_addr;
  int unsigned index;
  int unsigned offset;
  int unsigned format;
  int unsigned write_number;
  bit [cz_scene_strobes::MaxBurstBeats-1:0] strobed;

  blocks = msaa_samples(flow.model.surface.msaa);
  tile_bytes = blocks * 4 * ChunkBytes;
  depth_end = cz_model_flow::DepthBase + 2 * flow.model.layer_tiles() * tile_bytes;
  format_bytes = '{default: 0};
  format_blocks = '{default: 0};
  blank_bytes = 0;
  write_number = 0;
  foreach (env.mem.burst_log[i]) begin
    cz_axi_log_entry entry = env.mem.burst_log[i];
    if (!entry.write) continue;

    // Strobes of the same burst, seen on the port
    if (write_number >= strobes.burst_addr.size() || strobes.burst_addr[write_number] != entry.addr)
    begin
      tb_error($sformatf(
               "scene strobes: write burst %0d at %010h of the memory log was not seen",
               write_number,
               entry.addr
               ));
      return;
    end
    strobed = strobes.burst_strobed[write_number];
    write_number++;

    if (entry.addr < cz_model_flow::DepthBase || entry.addr >= depth_end) continue;
    for (int unsigned beat = 0; beat < entry.beats; beat++) begin
      if (!strobed[beat]) begin
        blank_bytes += AxiBeatBytes;
        continue;
      end
      line_addr = entry.addr + beat * AxiBeatBytes - cz_model_flow::DepthBase;
      index = line_addr / tile_bytes;
      offset = line_addr % tile_bytes;
      block = (offset / ChunkBytes) % blocks;
      beat_bit = 2 * (offset / (ChunkBytes * blocks)) + (offset % ChunkBytes) / AxiBeatBytes;
      if (chunks.exists(
              index
          ) && (entry.start_cycle - last_cycle[index] > EpisodeGap ||
                beats[index][block][beat_bit])) begin
        scene_close_write_back(chunks[index], beats[index], blocks, format_bytes, format_blocks);
        chunks.delete(index);
      end
      if (!chunks.exists(index))
        for (int s = 0; s < MaxBlocks; s++) begin
          chunks[index][s] = '0;
          beats[index][s]  = '0;
        end
      chunks[index][block][offset/(ChunkBytes*blocks)] = 1'b1;
      beats[index][block][beat_bit] = 1'b1;
      last_cycle[index] = entry.start_cycle;
    end
  end
  foreach (chunks[index])
  scene_close_write_back(chunks[index], beats[index], blocks, format_bytes, format_blocks);
  if (write_number != strobes.burst_addr.size())
    tb_error($sformatf(
             "scene strobes: %0d write bursts seen on the port, %0d in the memory log",
             strobes.burst_addr.size(),
             write_number
             ));

  $display("%s: written blocks QUARTER %0d HALF %0d RAW %0d other %0d, %0d beats with no strobes",
           flow.model.name, format_blocks[0], format_blocks[1], format_blocks[2], format_blocks[3],
           blank_bytes / AxiBeatBytes);
  for (format = 0; format < 4; format++)
  $display(
      "METRIC bytes_per_sample_tile_write_%s %0.4f",
      format_names[format],
      real'(format_bytes[format]) / real'(samples)
  );
  $display("METRIC bytes_per_sample_tile_write_unstrobed %0.4f",
           real'(blank_bytes) / real'(samples));
endfunction

function automatic void scene_close_write_back(
    bit [3:0] chunks[MaxBlocks], bit [7:0] beats[MaxBlocks], int unsigned blocks,
    ref longint unsigned format_bytes[4], ref longint unsigned format_blocks[4]);
  int unsigned format;
  for (int unsigned s = 0; s < blocks; s++) begin
    case (chunks[s])
      4'b0000: continue;
      4'b0001: format = 0;
      4'b0011: format = 1;
      4'b1111: format = 2;
      default: format = 3;
    endcase
    format_blocks[format]++;
    format_bytes[format] += $countones(beats[s]) * AxiBeatBytes;
  end
endfunction

// Clear to 1.0, the scene's triangles with LESS and depth writes in draws of
// 64, FLUSH, then the traffic of the frame, DECOMPRESS and the image
task automatic scene_frame(cz_env env, cz_scene_run run);
  localparam int unsigned TrianglesPerDraw = 64;
  cz_model_flow flow;
  cz_scene scene;
  cz_scene_trace trace;
  cz_scene_strobes strobes;
  cz_query_check queries;
  int unsigned scene_width;
  int unsigned scene_height;
  int unsigned draws;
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

  scene_width = run.scene_width != 0 ? run.scene_width : run.width;
  scene_height = run.scene_height != 0 ? run.scene_height : run.height;
  scene = new(scene_width, scene_height, 2, MSAA_4X, FMT_D32F);
  if (run.min_side >= 0.0) scene.min_side = run.min_side;
  if (run.max_side >= 0.0) scene.max_side = run.max_side;
  scene.generate_scene();
  $display("%s: %0d triangles, covered samples %0d and %0d", run.name, scene.triangles.size(),
           scene.covered[0], scene.covered[1]);
  $display("%s: triangle list of the %0d x %0d scene has checksum %08h", run.name, scene_width,
           scene_height, scene.checksum());
  if (scene_width != run.width || scene_height != run.height) begin
    scene.keep_window(run.window_x, run.window_y, run.width, run.height);
    $display("%s: %0d triangles reach the %0d x %0d window at (%0d,%0d)", run.name,
             scene.triangles.size(), run.width, run.height, run.window_x, run.window_y);
  end

  flow.set_surface(run.width, run.height, 2, MSAA_4X, FMT_D32F);
  flow.raster.origin_x = run.window_x;
  flow.raster.origin_y = run.window_y;
  flow.wait_model();
  if ($value$plusargs("SCENE_TRACE=%s", trace_path)) begin
    trace = new(env, trace_path);
    trace.set_surface(cz_model_flow::DepthBase, cz_model_flow::MetaBase,
                      2 * flow.model.layer_tiles(), MSAA_4X, FMT_D32F);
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
  env.mem.burst_log.delete();
  strobes = new(env.mem.vif);
  strobes.run();
  env.mem.log_bursts = 1'b1;
  lanes_before = flow.model.lanes_sent;
  answers_before = flow.model.tiles_answered;
  cycle_start = env.irq.cycles();
  if (trace != null) trace.mark("clear");
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D32F, CMP_LESS));
  if (run.check_queries) begin
    queries = new(env, flow);
    queries.begin_slot(0);
    queries.begin_slot(1);
  end
  draw_id = 0;
  draws   = 0;
  for (int first = 0; first < scene.triangles.size(); first += TrianglesPerDraw) begin
    if (queries != null && draws == (scene.triangles.size() + TrianglesPerDraw - 1)
        / TrianglesPerDraw / 2)
      queries.end_slot(1);
    draws++;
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
  env.mem.log_bursts = 1'b0;
  strobes.stop();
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
  scene_write_formats(env, flow, samples, strobes);
  env.mem.burst_log.delete();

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
  if (queries != null) begin
    queries.end_slot(0);
    queries.check_results(run.flush_cycles);
    foreach (flow.model.query_value[i])
    $display(
        "%s: query slot %0d counted %0d samples",
        run.name,
        flow.model.query_result_slot[i],
        flow.model.query_value[i]
    );
  end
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
