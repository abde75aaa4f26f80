// Share of DDPCM formats on the generated scene, per candidate field width.
// Studied alternative for HALF: sides split at the midpoint of the range or at the binade of
// the maximum, anchored at the minimum and maximum samples
class cz_ddpcm_extremes extends cz_model_pkg::cz_ddpcm_model;
  function new(int unsigned side = 8, int unsigned width = 32);
    super.new(side, width);
  endfunction

  function bit mask_threshold(value_t minimum, value_t maximum, value_t value);
    value_t middle;
    middle = minimum + ((maximum - minimum) >> 1);
    return value > middle;
  endfunction

  function bit mask_exponent(value_t maximum, value_t value);
    return (value >> (width - 1 - width / 4)) == (maximum >> (width - 1 - width / 4));
  endfunction

  // Anchor and steps of one side, plane extrapolated to (0,0)
  function void side_plane(value_t block[], bit mask[], bit side_bit, int unsigned anchor,
                           output value_t plane_anchor, output value_t step_x,
                           output value_t step_y);
    int unsigned xa;
    int unsigned ya;
    longint anchor_value;
    xa = anchor % side;
    ya = anchor / side;
    anchor_value = longint'(block[anchor]);
    if (xa < side - 1 && mask[anchor+1] == side_bit)
      step_x = wrap(longint'(block[anchor+1]) - anchor_value);
    else if (xa > 0 && mask[anchor-1] == side_bit)
      step_x = wrap(anchor_value - longint'(block[anchor-1]));
    else step_x = '0;
    if (ya < side - 1 && mask[anchor+side] == side_bit)
      step_y = wrap(longint'(block[anchor+side]) - anchor_value);
    else if (ya > 0 && mask[anchor-side] == side_bit)
      step_y = wrap(anchor_value - longint'(block[anchor-side]));
    else step_y = '0;
    plane_anchor =
        wrap(anchor_value - longint'(xa) * longint'(step_x) - longint'(ya) * longint'(step_y));
  endfunction

  function bit try_half(value_t block[], bit mask[], int unsigned min_index, int unsigned max_index,
                        output image_t image);
    value_t plane_anchor[2];
    value_t step_x[2];
    value_t step_y[2];
    value_t residual;
    int unsigned s;
    bit ok;
    image = '0;
    side_plane(block, mask, 0, min_index, plane_anchor[0], step_x[0], step_y[0]);
    side_plane(block, mask, 1, max_index, plane_anchor[1], step_x[1], step_y[1]);
    for (int unsigned k = 0; k < 2; k++) begin
      put_field(image, (3 * k) * width, width, plane_anchor[k]);
      put_field(image, (3 * k + 1) * width, width, step_x[k]);
      put_field(image, (3 * k + 2) * width, width, step_y[k]);
    end
    ok = 1;
    for (int unsigned p = 0; p < samples; p++) begin
      s = mask[p];
      image[6*width+p] = mask[p];
      residual = wrap(
          longint'(block[p]) - longint'(plane_value(
              plane_anchor[s], step_x[s], step_y[s], p % side, p / side))
      );
      if (!fits(residual, half_bits)) ok = 0;
      put_field(image, 6 * width + samples + p * half_bits, half_bits, residual);
    end
    return ok;
  endfunction
  // Corners, edge middles and the centre as anchors, any pair
  function bit try_nine(value_t block[]);
    int unsigned xs[9] = '{0, 7, 0, 7, 4, 0, 7, 4, 4};
    int unsigned ys[9] = '{0, 0, 7, 7, 0, 4, 4, 7, 4};
    bit fit[9][64];
    value_t plane_anchor;
    value_t step_x;
    value_t step_y;
    int unsigned a;
    bit covered;
    for (int c = 0; c < 9; c++) begin
      a = ys[c] * side + xs[c];
      step_x = (xs[c] < side - 1) ? block[a+1] - block[a] : block[a] - block[a-1];
      step_y = (ys[c] < side - 1) ? block[a+side] - block[a] : block[a] - block[a-side];
      plane_anchor = block[a] - xs[c] * step_x - ys[c] * step_y;
      for (int unsigned p = 0; p < samples; p++)
      fit[c][p] =
          fits(block[p] - plane_value(plane_anchor, step_x, step_y, p % side, p / side), half_bits);
    end
    for (int c0 = 0; c0 < 9; c0++)
    for (int c1 = c0 + 1; c1 < 9; c1++) begin
      covered = 1;
      for (int unsigned p = 0; p < samples; p++) if (!fit[c0][p] && !fit[c1][p]) covered = 0;
      if (covered) return 1;
    end
    return 0;
  endfunction
endclass

module tb_cz_ddpcm_study;
  import cz_pkg::*;
  import cz_model_pkg::*;

  localparam int unsigned SurfaceSize = 256;
  localparam int unsigned Layers = 2;
  localparam int unsigned QuarterChoices = 6;
  localparam int unsigned HalfChoices = 6;
  localparam int unsigned QuarterWidths[QuarterChoices] = '{1, 2, 3, 4, 5, 6};
  localparam int unsigned HalfWidths[HalfChoices] = '{4, 6, 8, 10, 11, 12};

  typedef cz_ddpcm_model::value_t value_t;
  typedef cz_ddpcm_model::image_t image_t;

  int unsigned failures;
  longint unsigned blocks_checked;

  // Totals of one surface configuration
  typedef struct {
    longint unsigned blocks;
    longint unsigned untouched;
    longint unsigned quarter_fit[QuarterChoices];
    longint unsigned threshold_fit[HalfChoices];  // among blocks that are not QUARTER
    longint unsigned exponent_fit[HalfChoices];
    longint unsigned either_fit[HalfChoices];
    longint unsigned corner_fit[HalfChoices];
    longint unsigned nine_fit[HalfChoices];
    longint unsigned any_fit[HalfChoices];
    longint unsigned chosen[4];  // by state, specified widths
    longint unsigned regions[4];  // visible triangles and clear, 3 stands for 3 or more
    longint unsigned raw_regions[4];
  } tally_t;

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) $display("ERROR %s", message);
  endfunction

  // ===========================================================================
  // ONE BLOCK
  // ===========================================================================
  function automatic blk_state_e study_block(cz_ddpcm_extremes codec, value_t block[],
                                             ref tally_t tally);
    blk_state_e state;
    image_t image;
    image_t scratch;
    value_t minimum;
    value_t maximum;
    value_t decoded[];
    value_t truth_min;
    value_t truth_max;
    int unsigned min_index;
    int unsigned max_index;
    bit mask[];
    bit quarter_fits;
    bit threshold_fits;
    bit exponent_fits;
    bit corner_fits;

    // Specified encoder
    codec.quarter_bits = cz_ddpcm_model::quarter_width(codec.side, codec.width);
    codec.half_bits = cz_ddpcm_model::half_width(codec.side, codec.width);
    codec.encode(block, state, image, minimum, maximum);
    tally.chosen[state]++;
    codec.decode(state, image, decoded);
    blocks_checked++;
    foreach (block[p])
    if (decoded[p] != block[p]) begin
      fail(
          $sformatf(
          "state %s sample %0d decodes to %08h, encoded %08h", state.name(), p, decoded[p], block[p]
          ));
      break;
    end
    truth_min = block.min() [0];
    truth_max = block.max() [0];
    if (minimum != truth_min || maximum != truth_max)
      fail($sformatf("min/max %08h/%08h, expected %08h/%08h", minimum, maximum, truth_min, truth_max
           ));
    if (state == BLK_QUARTER)
      for (int unsigned p = 0; p < codec.samples; p++)
      if (codec.quarter_closed_form(image, p % codec.side, p / codec.side) != block[p])
        fail($sformatf("closed form of QUARTER sample %0d", p));
    if (state == BLK_QUARTER && (image >> codec.quarter_size()) != 0)
      fail("QUARTER image has bits beyond chunk 0");
    if (state == BLK_HALF && (image >> codec.half_size()) != 0)
      fail("HALF image has bits beyond chunk 1");

    // Candidate widths
    codec.min_max(block, minimum, maximum, min_index, max_index);
    mask = new[codec.samples];
    quarter_fits = 0;
    for (int i = 0; i < QuarterChoices; i++) begin
      codec.quarter_bits = QuarterWidths[i];
      if (codec.try_quarter(block, scratch)) tally.quarter_fit[i]++;
    end
    codec.quarter_bits = cz_ddpcm_model::quarter_width(codec.side, codec.width);
    if (codec.try_quarter(block, scratch)) return state;
    for (int i = 0; i < HalfChoices; i++) begin
      codec.half_bits = HalfWidths[i];
      foreach (mask[p]) mask[p] = codec.mask_threshold(minimum, maximum, block[p]);
      threshold_fits = codec.try_half(block, mask, min_index, max_index, scratch);
      foreach (mask[p]) mask[p] = codec.mask_exponent(maximum, block[p]);
      exponent_fits = codec.try_half(block, mask, min_index, max_index, scratch);
      if (threshold_fits) tally.threshold_fit[i]++;
      if (exponent_fits) tally.exponent_fit[i]++;
      if (threshold_fits || exponent_fits) tally.either_fit[i]++;
      corner_fits = codec.try_corners(block, scratch);
      if (corner_fits) tally.corner_fit[i]++;
      if (codec.try_nine(block)) tally.nine_fit[i]++;
      if (corner_fits || threshold_fits || exponent_fits) tally.any_fit[i]++;
    end
    codec.half_bits = cz_ddpcm_model::half_width(codec.side, codec.width);
    return state;
  endfunction

  // ===========================================================================
  // ONE SCENE
  // ===========================================================================
  task automatic study_scene(fmt_e fmt, msaa_e msaa, int unsigned seed);
    cz_scene scene;
    cz_raster raster;
    cz_ref_model model;
    cz_ddpcm_extremes codec;
    bit [31:0] words[$];
    tally_t tally;
    packet_t tile_packets[$];
    int unsigned next_packet;
    int unsigned index;
    longint key;
    depth_t value;
    value_t block[];
    bit touched;
    int unsigned visible[longint];  // triangle that wrote the sample last
    int unsigned owners[int];
    int unsigned region_count;
    cz_expect_t outcome;
    longint lane_key;
    string label;
    longint unsigned written;
    longint unsigned bytes;

    void'($urandom(seed));
    label = $sformatf("%s_%0dx", fmt == FMT_D24 ? "d24" : "d32f", msaa_samples(msaa));
    scene = new(SurfaceSize, SurfaceSize, Layers, msaa, fmt);
    scene.generate_scene();
    raster = new(fmt, msaa, SurfaceSize, SurfaceSize);

    // Exact buffer, cleared to 1.0, LESS
    model  = new(label);
    cz_ref_model::encode_surface(words, Layers, msaa, fmt, 40'h1000_0000, 40'h2000_0000,
                                 40'h3000_0000, SurfaceSize, SurfaceSize);
    model.execute(words);
    model.clear(1, 1, raster.encode_depth(1.0), 8'h00);
    model.contexts[1] = cz_ref_model::make_state(fmt, CMP_LESS);
    foreach (scene.triangles[t]) begin
      void'(raster.draw_triangle(scene.triangles[t], 1));
      next_packet = 0;
      foreach (raster.tiles[i]) begin
        do begin
          outcome = model.apply_packet(raster.tiles[i], raster.packets[next_packet], 0);
          for (int unsigned lane = 0; lane < PktSamples; lane++) begin
            if (!outcome.pass_mask[lane]) continue;
            model.lane_sample(raster.tiles[i], raster.packets[next_packet], lane, lane_key);
            visible[lane_key] = t;
          end
          next_packet++;
        end while (!raster.packets[next_packet-1].last);
      end
      raster.clear_output();
    end

    // Every block of every tile
    codec = new(8, 32);
    tally = '{default: 0};
    block = new[BlockSamples];
    for (int unsigned layer = 0; layer < Layers; layer++)
      for (int unsigned tile = 0; tile < model.layer_tiles(); tile++)
        for (int unsigned s = 0; s < msaa_samples(msaa); s++) begin
          index   = layer * model.layer_tiles() + tile;
          touched = 0;
          owners.delete();
          for (int unsigned p = 0; p < BlockSamples; p++) begin
            key = cz_ref_model::sample_key(index, s, p % 8, p / 8);
            if (model.depth_store.exists(key)) touched = 1;
            owners[visible.exists(key)?int'(visible[key]) :-1] = 1;
            void'(model.read_depth(key, value));
            block[p] = depth_order(value, fmt);
          end
          tally.blocks++;
          if (!touched) begin
            tally.untouched++;
            continue;
          end
          region_count = (owners.size() > 3) ? 3 : owners.size();
          tally.regions[region_count]++;
          if (study_block(codec, block, tally) == BLK_RAW) tally.raw_regions[region_count]++;
        end

    // Figures
    written = tally.blocks - tally.untouched;
    $display("%s: %0d triangles, %0d blocks, %0d never written", label, scene.triangles.size(),
             tally.blocks, tally.untouched);
    for (int i = 0; i < QuarterChoices; i++)
      $display(
          "METRIC %s_quarter_share_kq%0d %0.4f",
          label,
          QuarterWidths[i],
          real'(tally.quarter_fit[i]) / real'(written)
      );
    for (int i = 0; i < HalfChoices; i++) begin
      $display("METRIC %s_half_threshold_share_kh%0d %0.4f", label, HalfWidths[i],
               real'(tally.threshold_fit[i]) / real'(written));
      $display("METRIC %s_half_exponent_share_kh%0d %0.4f", label, HalfWidths[i],
               real'(tally.exponent_fit[i]) / real'(written));
      $display("METRIC %s_half_extremes_share_kh%0d %0.4f", label, HalfWidths[i],
               real'(tally.either_fit[i]) / real'(written));
      $display("METRIC %s_half_corners_share_kh%0d %0.4f", label, HalfWidths[i],
               real'(tally.corner_fit[i]) / real'(written));
      $display("METRIC %s_half_nine_anchors_share_kh%0d %0.4f", label, HalfWidths[i],
               real'(tally.nine_fit[i]) / real'(written));
      $display("METRIC %s_half_corners_or_extremes_share_kh%0d %0.4f", label, HalfWidths[i],
               real'(tally.any_fit[i]) / real'(written));
    end
    $display("METRIC %s_quarter_share %0.4f", label,
             real'(tally.chosen[BLK_QUARTER]) / real'(written));
    $display("METRIC %s_half_share %0.4f", label, real'(tally.chosen[BLK_HALF]) / real'(written));
    $display("METRIC %s_raw_share %0.4f", label, real'(tally.chosen[BLK_RAW]) / real'(written));
    for (int r = 1; r < 4; r++) begin
      $display("METRIC %s_blocks_%0d_regions_share %0.4f", label, r,
               real'(tally.regions[r]) / real'(written));
      $display("METRIC %s_raw_%0d_regions_share %0.4f", label, r,
               real'(tally.raw_regions[r]) / real'(written));
    end
    bytes = tally.chosen[BLK_QUARTER] * 64 + tally.chosen[BLK_HALF] * 128
        + tally.chosen[BLK_RAW] * 256;
    $display("METRIC %s_bytes_per_written_block %0.2f", label, real'(bytes) / real'(written));
    if (written < tally.blocks / 2)
      fail($sformatf("%s: only %0d of %0d blocks written", label, written, tally.blocks));
  endtask

  initial begin
    failures = 0;
    blocks_checked = 0;
    study_scene(FMT_D24, MSAA_1X, 1313);
    study_scene(FMT_D24, MSAA_4X, 1313);
    study_scene(FMT_D32F, MSAA_1X, 1313);
    study_scene(FMT_D32F, MSAA_4X, 1313);
    $display("study: %0d blocks encoded and decoded", blocks_checked);
    if (blocks_checked == 0) fail("no block was encoded");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", failures);
    $finish;
  end
endmodule
