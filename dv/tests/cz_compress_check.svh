// Depth memory in its compressed form against the codec model, and planar tile shapes
class cz_compress_check;
  cz_env env;
  cz_model_flow flow;
  cz_ddpcm_model codec;
  int unsigned mismatches;
  int unsigned max_messages;
  longint unsigned seen[4];  // metadata states of the blocks checked
  longint unsigned wanted[4];  // model states of the same blocks
  longint unsigned skipped;  // blocks with undefined samples or metadata
  bit meta_unknown[int unsigned];

  function new(cz_env env, cz_model_flow flow);
    this.env = env;
    this.flow = flow;
    codec = new(8, 32);
    max_messages = 10;
  endfunction

  function void clear_counts();
    seen = '{default: 0};
    wanted = '{default: 0};
    skipped = 0;
  endfunction

  // Mismatches are printed here and judged by finish(), so the other checks of the test run too
  function void error(string message);
    mismatches++;
    if (mismatches <= max_messages)
      $display("%s: compressed image mismatch: %s", flow.model.name, message);
  endfunction

  function void finish();
    env.check(mismatches == 0, $sformatf(
              "%s: %0d compressed image mismatches", flow.model.name, mismatches));
  endfunction

  // ===========================================================================
  // SHAPES
  // ===========================================================================
  static function cz_triangle_t triangle(real x0, real y0, real x1, real y1, real x2, real y2,
                                         real z0, real z1, real z2, int unsigned layer = 0);
    cz_triangle_t shape;
    shape.x = '{x0, x1, x2};
    shape.y = '{y0, y1, y2};
    shape.z = '{z0, z1, z2};
    shape.layer = layer;
    shape.back_facing = 0;
    return shape;
  endfunction

  // Depth of a plane at a pixel position
  static function real plane_depth(real depth, real slope_x, real slope_y, real x, real y);
    return depth + slope_x * x + slope_y * y;
  endfunction

  // One plane over the whole tile, two triangles on the tile's square
  function void plane_tile(draw_id_t draw_id, int unsigned layer, int unsigned tile_x,
                           int unsigned tile_y, real depth, real slope_x, real slope_y);
    real left;
    real top;
    left = 8.0 * tile_x;
    top  = 8.0 * tile_y;
    void'(flow.raster.draw_triangle(
        triangle(
            left,
            top,
            left + 8.0,
            top,
            left,
            top + 8.0,
            plane_depth(
                depth, slope_x, slope_y, 0.0, 0.0
            ),
            plane_depth(
                depth, slope_x, slope_y, 8.0, 0.0
            ),
            plane_depth(
                depth, slope_x, slope_y, 0.0, 8.0
            ),
            layer
        ),
        draw_id
    ));
    void'(flow.raster.draw_triangle(
        triangle(
            left + 8.0,
            top,
            left + 8.0,
            top + 8.0,
            left,
            top + 8.0,
            plane_depth(
                depth, slope_x, slope_y, 8.0, 0.0
            ),
            plane_depth(
                depth, slope_x, slope_y, 8.0, 8.0
            ),
            plane_depth(
                depth, slope_x, slope_y, 0.0, 8.0
            ),
            layer
        ),
        draw_id
    ));
  endfunction

  // One plane on the part of the tile beyond a straight edge through two border points
  function void edge_tile(draw_id_t draw_id, int unsigned layer, int unsigned tile_x,
                          int unsigned tile_y, real depth, real slope_x, real slope_y, real cut_top,
                          real cut_bottom);
    real left;
    real top;
    left = 8.0 * tile_x;
    top  = 8.0 * tile_y;
    void'(flow.raster.draw_triangle(
        triangle(
            left + cut_top,
            top,
            left + 8.0,
            top,
            left + cut_bottom,
            top + 8.0,
            plane_depth(
                depth, slope_x, slope_y, cut_top, 0.0
            ),
            plane_depth(
                depth, slope_x, slope_y, 8.0, 0.0
            ),
            plane_depth(
                depth, slope_x, slope_y, cut_bottom, 8.0
            ),
            layer
        ),
        draw_id
    ));
    void'(flow.raster.draw_triangle(
        triangle(
            left + 8.0,
            top,
            left + 8.0,
            top + 8.0,
            left + cut_bottom,
            top + 8.0,
            plane_depth(
                depth, slope_x, slope_y, 8.0, 0.0
            ),
            plane_depth(
                depth, slope_x, slope_y, 8.0, 8.0
            ),
            plane_depth(
                depth, slope_x, slope_y, cut_bottom, 8.0
            ),
            layer
        ),
        draw_id
    ));
  endfunction

  // ===========================================================================
  // MEMORY IMAGE
  // ===========================================================================
  function addr_t chunk_address(int unsigned index, int unsigned sample, int unsigned chunk);
    int unsigned m;
    m = msaa_samples(flow.model.surface.msaa);
    return flow.model.surface.depth_base + addr_t'(index) * m * 256 + (chunk * m + sample) * 64;
  endfunction

  // Every block of the layer: its state and chunks equal the model's encoding of the exact
  // contents, and a CLEARED block holds only the clear value. A block made RAW by DECOMPRESS
  // stays RAW until it is written back, so raw_allowed accepts a correct RAW image instead.
  function void check_layer(int unsigned layer, bit raw_allowed = 0);
    meta_entry_t meta;
    cz_ddpcm_model::value_t block[];
    cz_ddpcm_model::image_t image;
    cz_ddpcm_model::value_t minimum;
    cz_ddpcm_model::value_t maximum;
    blk_state_e state;
    depth_t value;
    bit defined;
    bit cleared;
    int unsigned index;
    int unsigned chunks;
    int unsigned errors_before;
    bit [31:0] word;
    fmt_e fmt;
    errors_before = mismatches;
    fmt = flow.model.surface.fmt;
    block = new[BlockSamples];
    for (int unsigned tile = 0; tile < flow.model.layer_tiles(); tile++) begin
      index = layer * flow.model.layer_tiles() + tile;
      if (meta_unknown.exists(index)) begin
        skipped += msaa_samples(flow.model.surface.msaa);
        continue;
      end
      meta = env.mem.read_word64(flow.model.meta_address(index));
      for (int unsigned s = 0; s < msaa_samples(flow.model.surface.msaa); s++) begin
        defined = 1;
        cleared = 1;
        for (int unsigned p = 0; p < BlockSamples; p++) begin
          if (!flow.model.read_depth(cz_ref_model::sample_key(index, s, p % 8, p / 8), value))
            defined = 0;
          if (value != flow.model.surface.depth_clear) cleared = 0;
          block[p] = depth_order(value, fmt);
        end
        if (!defined) begin
          skipped++;
          continue;
        end
        seen[meta.state[s]]++;
        if (meta.state[s] == BLK_CLEARED) begin
          wanted[BLK_CLEARED]++;
          if (!cleared)
            error($sformatf(
                  "layer %0d tile %0d block %0d is CLEARED but holds other values", layer, tile, s
                  ));
          continue;
        end
        codec.encode(block, state, image, minimum, maximum);
        wanted[state]++;
        if (raw_allowed && meta.state[s] == BLK_RAW) state = BLK_RAW;
        if (meta.state[s] != state) begin
          error($sformatf(
                "layer %0d tile %0d block %0d state %0d, the codec model gives %s",
                layer,
                tile,
                s,
                meta.state[s],
                state.name()
                ));
          continue;
        end
        chunks = (state == BLK_QUARTER) ? 1 : (state == BLK_HALF) ? 2 : 4;
        for (int unsigned k = 0; k < chunks; k++)
        for (int unsigned w = 0; w < 16; w++) begin
          word = env.mem.read_word32(chunk_address(index, s, k) + w * 4);
          if (state == BLK_RAW)
            void'(flow.model.read_depth(
                cz_ref_model::sample_key(index, s, w % 8, 2 * k + w / 8), value
            ));
          else value = image[512*k+32*w+:32];
          if (word != value) begin
            error($sformatf(
                  "layer %0d tile %0d block %0d %s chunk %0d word %0d is %08h, expected %08h",
                  layer,
                  tile,
                  s,
                  state.name(),
                  k,
                  w,
                  word,
                  value
                  ));
            break;
          end
        end
      end
    end
    $display("%s: layer %0d compressed image checked, %0d mismatches", flow.model.name, layer,
             mismatches - errors_before);
  endfunction

  function void report(string label);
    $display(
        "%s: %s blocks by metadata CLEARED %0d QUARTER %0d HALF %0d RAW %0d, model %0d/%0d/%0d/%0d, %0d skipped",
        flow.model.name, label, seen[0], seen[1], seen[2], seen[3], wanted[0], wanted[1],
        wanted[2], wanted[3], skipped);
  endfunction

endclass
