class cz_raster;
  localparam longint SubpixelScale = 256;  // vertices snap to 1/256 pixel

  fmt_e fmt;
  msaa_e msaa;
  int unsigned width;
  int unsigned height;
  int unsigned samples;  // per pixel
  int unsigned origin_x;  // pixel of a larger surface at which this one starts
  int unsigned origin_y;
  bit shuffle_slots;  // send a tile's packets in random slot order
  pkt_tag_t next_tag;

  tile_t tiles[$];
  packet_t packets[$];
  longint unsigned covered_samples;

  function new(fmt_e fmt = FMT_D32F, msaa_e msaa = MSAA_1X, int unsigned width = 64,
               int unsigned height = 64);
    set_surface(fmt, msaa, width, height);
  endfunction

  function void set_surface(fmt_e fmt, msaa_e msaa, int unsigned width, int unsigned height);
    this.fmt = fmt;
    this.msaa = msaa;
    this.width = width;
    this.height = height;
    samples = msaa_samples(msaa);
  endfunction

  function void clear_output();
    tiles.delete();
    packets.delete();
  endfunction

  // ===========================================================================
  // SAMPLE GEOMETRY
  // ===========================================================================
  function int unsigned slot_count();
    return 2 * samples;
  endfunction

  // Sample offset inside the pixel in 1/8 pixel units
  function void sample_offset(int unsigned sample, output int unsigned dx, output int unsigned dy);
    case (samples)
      1: begin
        dx = 4;
        dy = 4;
      end
      2: begin
        dx = (sample == 0) ? 6 : 2;
        dy = dx;
      end
      default: begin
        case (sample)
          0: begin
            dx = 3;
            dy = 1;
          end
          1: begin
            dx = 7;
            dy = 3;
          end
          2: begin
            dx = 1;
            dy = 5;
          end
          default: begin
            dx = 5;
            dy = 7;
          end
        endcase
      end
    endcase
  endfunction

  // Tile pixel and sample of a packet lane
  static function void lane_position(msaa_e msaa, int unsigned slot, int unsigned lane,
                                     output int unsigned x, output int unsigned y,
                                     output int unsigned sample);
    int unsigned m;
    int unsigned quad;
    int unsigned corner;
    int unsigned px;
    int unsigned py;
    m = msaa_samples(msaa);
    sample = lane % m;
    corner = (lane / m) % 4;
    quad = lane / (4 * m);
    case (m)
      4: begin
        px = 2 * quad + corner % 2;
        py = corner / 2;
        x  = 4 * (slot % 2) + px;
        y  = 2 * (slot / 2) + py;
      end
      2: begin
        px = 2 * quad + corner % 2;
        py = corner / 2;
        x  = px;
        y  = 2 * slot + py;
      end
      default: begin
        px = 2 * (quad % 4) + corner % 2;
        py = 2 * (quad / 4) + corner / 2;
        x  = px;
        y  = 4 * slot + py;
      end
    endcase
  endfunction

  // ===========================================================================
  // DEPTH ENCODING
  // ===========================================================================
  // Round to nearest even; values below the normal range flush to zero
  static function depth_t float_bits(real value);
    logic [63:0] bits64;
    int exponent;
    logic [23:0] mantissa;
    logic round_bit;
    logic sticky;
    bits64 = $realtobits(value);
    if (value == 0.0) return {bits64[63], 31'd0};
    exponent = int'(bits64[62:52]) - 1023 + 127;
    if (bits64[62:52] == 11'h7FF)
      return {bits64[63], 8'hFF, bits64[51:29] | {22'd0, |bits64[28:0]}};
    if (exponent <= 0) return {bits64[63], 31'd0};
    mantissa = {1'b1, bits64[51:29]};
    round_bit = bits64[28];
    sticky = |bits64[27:0];
    if (round_bit && (sticky || mantissa[0])) begin
      mantissa = mantissa + 1;
      if (mantissa == 0) begin
        mantissa = 24'h800000;
        exponent++;
      end
    end
    if (exponent >= 255) return {bits64[63], 8'hFF, 23'd0};
    return {bits64[63], exponent[7:0], mantissa[22:0]};
  endfunction

  function depth_t encode_depth(real value);
    real scaled;
    if (fmt == FMT_D32F) return float_bits(value);
    scaled = value * 16777215.0;
    if (scaled <= 0.0) return 32'd0;
    if (scaled >= 16777215.0) return 32'h00FF_FFFF;
    return depth_t'(longint'(scaled));
  endfunction

  // ===========================================================================
  // TRIANGLES
  // ===========================================================================
  static function longint edge_value(longint ax, longint ay, longint bx, longint by, longint px,
                                     longint py);
    return (bx - ax) * (py - ay) - (by - ay) * (px - ax);
  endfunction

  // Top edge runs right along a horizontal line, left edge runs up
  static function bit top_left(longint ax, longint ay, longint bx, longint by);
    return (by == ay && bx > ax) || (by < ay);
  endfunction

  // Tiles and packets of one triangle; returns the covered samples
  function longint unsigned draw_triangle(cz_triangle_t triangle, draw_id_t draw_id);
    longint vx[3];
    longint vy[3];
    real vz[3];
    longint area;
    longint swap_x;
    longint swap_y;
    real swap_z;
    real min_x;
    real max_x;
    real min_y;
    real max_y;
    int tile_x0;
    int tile_x1;
    int tile_y0;
    int tile_y1;
    longint unsigned covered;

    // The origin moves after snapping, so a window of a larger surface gets
    // exactly the samples and depths of that surface
    for (int v = 0; v < 3; v++) begin
      vx[v] = longint'(triangle.x[v] * SubpixelScale) - longint'(origin_x) * SubpixelScale;
      vy[v] = longint'(triangle.y[v] * SubpixelScale) - longint'(origin_y) * SubpixelScale;
      vz[v] = triangle.z[v];
    end
    area = edge_value(vx[0], vy[0], vx[1], vy[1], vx[2], vy[2]);
    if (area == 0) return 0;
    if (area < 0) begin
      swap_x = vx[1];
      vx[1]  = vx[2];
      vx[2]  = swap_x;
      swap_y = vy[1];
      vy[1]  = vy[2];
      vy[2]  = swap_y;
      swap_z = vz[1];
      vz[1]  = vz[2];
      vz[2]  = swap_z;
      area   = -area;
    end

    // Bounding box in tiles, clipped to the surface
    min_x = real'(vx[0]);
    max_x = real'(vx[0]);
    min_y = real'(vy[0]);
    max_y = real'(vy[0]);
    for (int v = 1; v < 3; v++) begin
      if (real'(vx[v]) < min_x) min_x = real'(vx[v]);
      if (real'(vx[v]) > max_x) max_x = real'(vx[v]);
      if (real'(vy[v]) < min_y) min_y = real'(vy[v]);
      if (real'(vy[v]) > max_y) max_y = real'(vy[v]);
    end
    tile_x0 = clip_tile($floor(min_x / (8.0 * SubpixelScale)), (width + 7) / 8);
    tile_x1 = clip_tile($floor(max_x / (8.0 * SubpixelScale)), (width + 7) / 8);
    tile_y0 = clip_tile($floor(min_y / (8.0 * SubpixelScale)), (height + 7) / 8);
    tile_y1 = clip_tile($floor(max_y / (8.0 * SubpixelScale)), (height + 7) / 8);

    covered = 0;
    for (int tile_y = tile_y0; tile_y <= tile_y1; tile_y++) begin
      for (int tile_x = tile_x0; tile_x <= tile_x1; tile_x++) begin
        covered += raster_tile(vx, vy, vz, area, tile_x, tile_y, triangle, draw_id);
      end
    end
    covered_samples += covered;
    return covered;
  endfunction

  static function int clip_tile(real tile, int unsigned tiles);
    if (tile < 0.0) return 0;
    if (tile > real'(tiles - 1)) return tiles - 1;
    return int'(tile);
  endfunction

  function longint unsigned raster_tile(longint vx[3], longint vy[3], real vz[3], longint area,
                                        int tile_x, int tile_y, cz_triangle_t triangle,
                                        draw_id_t draw_id);
    packet_t tile_packets[$];
    packet_t packet;
    tile_t tile;
    logic [MaxBlocks-1:0][BlockSamples-1:0] block_cover;
    depth_t range_min;
    depth_t range_max;
    bit any_covered;
    longint unsigned covered;
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    int unsigned dx;
    int unsigned dy;
    longint px;
    longint py;
    longint e0;
    longint e1;
    longint e2;
    bit is_inside;
    real depth;
    depth_t value;

    block_cover = '0;
    any_covered = 0;
    covered = 0;
    range_min = '0;
    range_max = '0;
    for (int unsigned slot = 0; slot < slot_count(); slot++) begin
      packet = '0;
      packet.pkt_slot = 3'(slot);
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        lane_position(msaa, slot, lane, x, y, sample);
        if (tile_x * 8 + x >= width || tile_y * 8 + y >= height) continue;
        sample_offset(sample, dx, dy);
        px = longint'((tile_x * 8 + x) * 8 + dx) * (SubpixelScale / 8);
        py = longint'((tile_y * 8 + y) * 8 + dy) * (SubpixelScale / 8);
        e0 = edge_value(vx[1], vy[1], vx[2], vy[2], px, py);
        e1 = edge_value(vx[2], vy[2], vx[0], vy[0], px, py);
        e2 = edge_value(vx[0], vy[0], vx[1], vy[1], px, py);
        is_inside = (e0 > 0 || (e0 == 0 && top_left(vx[1], vy[1], vx[2], vy[2]))) &&
            (e1 > 0 || (e1 == 0 && top_left(vx[2], vy[2], vx[0], vy[0]))) &&
            (e2 > 0 || (e2 == 0 && top_left(vx[0], vy[0], vx[1], vy[1])));
        if (!is_inside) continue;
        depth = (real'(e0) * vz[0] + real'(e1) * vz[1] + real'(e2) * vz[2]) / real'(area);
        value = depth_canon(encode_depth(depth), fmt);
        packet.coverage[lane] = 1'b1;
        packet.depth[lane] = value;
        block_cover[sample][y*8+x] = 1'b1;
        if (!any_covered || depth_order(value, fmt) < depth_order(range_min, fmt))
          range_min = value;
        if (!any_covered || depth_order(value, fmt) > depth_order(range_max, fmt))
          range_max = value;
        any_covered = 1;
        covered++;
      end
      if (packet.coverage != '0) tile_packets.push_back(packet);
    end
    if (!any_covered) return 0;

    tile = '0;
    tile.draw_id = draw_id;
    tile.layer = 8'(triangle.layer);
    tile.tile_x = 9'(tile_x);
    tile.tile_y = 9'(tile_y);
    tile.back_facing = triangle.back_facing;
    tile.zmin = range_min;
    tile.zmax = range_max;
    for (int s = 0; s < samples; s++) tile.full_cover[s] = &block_cover[s];
    push_tile(tile, tile_packets);
    return covered;
  endfunction

  // ===========================================================================
  // HAND-MADE TILES
  // ===========================================================================
  function tile_t make_tile(draw_id_t draw_id, int unsigned layer, int unsigned tile_x,
                            int unsigned tile_y, depth_t zmin, depth_t zmax, bit range_unusable = 0,
                            bit back_facing = 0);
    tile_t tile;
    tile = '0;
    tile.draw_id = draw_id;
    tile.layer = 8'(layer);
    tile.tile_x = 9'(tile_x);
    tile.tile_y = 9'(tile_y);
    tile.zmin = zmin;
    tile.zmax = zmax;
    tile.range_unusable = range_unusable;
    tile.back_facing = back_facing;
    return tile;
  endfunction

  // Lanes of a slot that lie inside the surface
  function smask_t inside_lanes(int unsigned tile_x, int unsigned tile_y, int unsigned slot);
    smask_t lanes;
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    lanes = '0;
    for (int unsigned lane = 0; lane < PktSamples; lane++) begin
      lane_position(msaa, slot, lane, x, y, sample);
      lanes[lane] = (tile_x * 8 + x < width) && (tile_y * 8 + y < height);
    end
    return lanes;
  endfunction

  // Appends a tile and its packets; tags and last flags are filled in here
  function void push_tile(tile_t tile, packet_t tile_packets[$]);
    packet_t packet;
    if (tile_packets.size() == 0) begin
      packet = '0;
      tile_packets.push_back(packet);
    end
    if (shuffle_slots) tile_packets.shuffle();
    tiles.push_back(tile);
    foreach (tile_packets[i]) begin
      packet = tile_packets[i];
      packet.tag = next_tag;
      packet.last = (i == tile_packets.size() - 1);
      next_tag++;
      packets.push_back(packet);
    end
  endfunction

  // Every inside lane of the chosen blocks at one depth, range exactly that depth
  function void uniform_tile(draw_id_t draw_id, int unsigned layer, int unsigned tile_x,
                             int unsigned tile_y, depth_t value, bit back_facing = 0,
                             logic [MaxBlocks-1:0] blocks = '1);
    tile_t tile;
    packet_t tile_packets[$];
    packet_t packet;
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    tile = make_tile(
        draw_id,
        layer,
        tile_x,
        tile_y,
        depth_canon(
            value, fmt
        ),
        depth_canon(
            value, fmt
        ),
        0,
        back_facing
    );
    for (int unsigned slot = 0; slot < slot_count(); slot++) begin
      packet = '0;
      packet.pkt_slot = 3'(slot);
      packet.coverage = inside_lanes(tile_x, tile_y, slot);
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        lane_position(msaa, slot, lane, x, y, sample);
        if (!blocks[sample]) packet.coverage[lane] = 1'b0;
        packet.depth[lane] = value;
      end
      tile_packets.push_back(packet);
    end
    if ((tile_x + 1) * 8 <= width && (tile_y + 1) * 8 <= height)
      tile.full_cover = blocks & 4'((1 << samples) - 1);
    covered_samples += count_lanes(tile_packets);
    push_tile(tile, tile_packets);
  endfunction

  static function longint unsigned count_lanes(packet_t tile_packets[$]);
    longint unsigned lanes;
    lanes = 0;
    foreach (tile_packets[i]) lanes += $countones(tile_packets[i].coverage);
    return lanes;
  endfunction

  // Random lanes drawn from a value list, range fitted to the covered lanes
  function void value_tile(draw_id_t draw_id, int unsigned layer, int unsigned tile_x,
                           int unsigned tile_y, depth_t values[$], int unsigned cover_percent = 100,
                           bit back_facing = 0, bit range_unusable = 0);
    tile_t   tile;
    packet_t tile_packets[$];
    packet_t packet;
    smask_t  lanes;
    tile = make_tile(draw_id, layer, tile_x, tile_y, '0, '0, range_unusable, back_facing);
    for (int unsigned slot = 0; slot < slot_count(); slot++) begin
      packet = '0;
      packet.pkt_slot = 3'(slot);
      lanes = inside_lanes(tile_x, tile_y, slot);
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        packet.depth[lane] = values[$urandom_range(values.size()-1)];
        packet.coverage[lane] = lanes[lane] && ($urandom_range(99) < cover_percent);
      end
      if (packet.coverage != '0 || cover_percent == 100) tile_packets.push_back(packet);
    end
    fit_range(tile, tile_packets);
    covered_samples += count_lanes(tile_packets);
    push_tile(tile, tile_packets);
  endfunction

  // Exact range and full_cover bits of the covered lanes
  function void fit_range(ref tile_t tile, input packet_t tile_packets[$]);
    logic [MaxBlocks-1:0][BlockSamples-1:0] block_cover;
    depth_t value;
    bit any;
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    any = 0;
    block_cover = '0;
    foreach (tile_packets[p]) begin
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        if (!tile_packets[p].coverage[lane]) continue;
        lane_position(msaa, tile_packets[p].pkt_slot, lane, x, y, sample);
        block_cover[sample][y*8+x] = 1'b1;
        value = depth_canon(tile_packets[p].depth[lane], fmt);
        if (!any || depth_order(value, fmt) < depth_order(tile.zmin, fmt)) tile.zmin = value;
        if (!any || depth_order(value, fmt) > depth_order(tile.zmax, fmt)) tile.zmax = value;
        any = 1;
      end
    end
    tile.full_cover = '0;
    for (int s = 0; s < samples; s++) tile.full_cover[s] = &block_cover[s];
  endfunction

  // Random depth with the special values of the format mixed in
  function depth_t random_depth();
    depth_t special_d32f[$] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h7FC0_0000,
        32'hFFC0_0001,
        32'h7F80_0001,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h3F80_0000,
        32'hBF80_0000,
        32'h0000_0001,
        32'h8000_0001,
        32'h3F00_0000
    };
    depth_t special_d24[$] = '{
        32'h0000_0000,
        32'h0080_0000,
        32'h00FF_FFFF,
        32'h007F_FFFF,
        32'hAB80_0000,
        32'hFF00_0001,
        32'h0000_0001
    };
    if ($urandom_range(3) == 0)
      return (fmt == FMT_D32F) ? special_d32f[$urandom_range(
          special_d32f.size()-1
      )] : special_d24[$urandom_range(
          special_d24.size()-1
      )];
    return encode_depth(real'($urandom_range(1000)) / 1000.0);
  endfunction

  function void end_draw(draw_id_t draw_id);
    tile_t tile;
    tile = '0;
    tile.draw_id = draw_id;
    tile.end_of_draw = 1'b1;
    tiles.push_back(tile);
  endfunction

endclass
