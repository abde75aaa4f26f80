// Packet as the rasterizer sent it, with the surface and draw it was sent under
class cz_sent_packet;
  tile_t tile;
  packet_t packet;
  fmt_e fmt;
  msaa_e msaa;
  bit late_z;
  bit depth_export;
  bit [MaxQuadsPerPkt-1:0] requested;  // quads already sent to the shader

  function int unsigned samples();
    return msaa_samples(msaa);
  endfunction

  function int unsigned quads();
    return PktSamples / (4 * samples());
  endfunction

  function bit tested_late();
    return late_z || depth_export;
  endfunction

  // Lanes of quad q as bits 0 .. 4m-1
  function logic [QuadSamples-1:0] quad_coverage(int unsigned quad);
    logic [QuadSamples-1:0] lanes;
    lanes = '0;
    for (int unsigned j = 0; j < 4 * samples(); j++) lanes[j] = packet.coverage[4*samples()*quad+j];
    return lanes;
  endfunction

  // Request the block owes for quad q
  function shader_req_t expected_request(int unsigned quad);
    shader_req_t request;
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    int unsigned first_lane;
    first_lane = 4 * samples() * quad;
    request = '0;
    request.pkt_tag = packet.tag;
    request.quad_index = 3'(quad);
    request.draw_id = tile.draw_id;
    request.layer = tile.layer;
    pixel_of_lane(first_lane, x, y, sample);
    request.quad_x   = QuadCoordWidth'((32'(tile.tile_x) * TileDim + x) / 2);
    request.quad_y   = QuadCoordWidth'((32'(tile.tile_y) * TileDim + y) / 2);
    request.coverage = quad_coverage(quad);
    for (int unsigned j = 0; j < 4 * samples(); j++)
    request.depth[j] = depth_canon(packet.depth[first_lane+j], fmt);
    return request;
  endfunction

  // Tile pixel and sample of a packet lane, from the lane numbering of the packet port
  function void pixel_of_lane(int unsigned lane, output int unsigned x, output int unsigned y,
                              output int unsigned sample);
    int unsigned m;
    int unsigned quad;
    int unsigned corner;
    m = samples();
    sample = lane % m;
    corner = (lane / m) % 4;
    quad = lane / (4 * m);
    case (m)
      4: begin
        x = 4 * (packet.pkt_slot % 2) + 2 * quad + corner % 2;
        y = 2 * (packet.pkt_slot / 2) + corner / 2;
      end
      2: begin
        x = 2 * quad + corner % 2;
        y = 2 * packet.pkt_slot + corner / 2;
      end
      default: begin
        x = 2 * (quad % 4) + corner % 2;
        y = 4 * packet.pkt_slot + 2 * (quad / 4) + corner / 2;
      end
    endcase
  endfunction
endclass

// Every packet given to the drivers, by packet tag. A tag names its latest packet,
// which is enough because tags are reused only after 65,536 packets.
class cz_packet_registry;
  cz_sent_packet by_tag[int unsigned];
  fmt_e fmt;
  msaa_e msaa;
  bit draw_late_z[int unsigned];
  bit draw_depth_export[int unsigned];
  bit late_draw_seen;  // a draw with late Z or depth export has begun since reset

  function void clear();
    by_tag.delete();
    draw_late_z.delete();
    draw_depth_export.delete();
    late_draw_seen = 0;
  endfunction

  // Surface and draw modes are taken from the command words as they are pushed
  function void take_command(bit [31:0] words[$]);
    if (words.size() == 0) return;
    case (words[0][31:24])
      OP_SET_DEPTH_SURFACE: begin
        if (words.size() < LenSetDepthSurface) return;
        msaa = msaa_e'(words[0][9:8]);
        fmt  = fmt_e'(words[0][10]);
      end
      OP_DRAW_BEGIN: begin
        draw_late_z[words[0][7:0]] = words[0][8];
        draw_depth_export[words[0][7:0]] = words[0][9];
        if (words[0][9:8] != 0) late_draw_seen = 1;
      end
      default: ;
    endcase
  endfunction

  function void add(tile_t tile, packet_t packet);
    cz_sent_packet entry;
    entry = new();
    entry.tile = tile;
    entry.packet = packet;
    entry.fmt = fmt;
    entry.msaa = msaa;
    entry.late_z = draw_late_z.exists(tile.draw_id) ? draw_late_z[tile.draw_id] : 0;
    entry.depth_export = draw_depth_export.exists(tile.draw_id) ? draw_depth_export[tile.draw_id] :
        0;
    entry.requested = '0;
    by_tag[packet.tag] = entry;
  endfunction

  function cz_sent_packet find(pkt_tag_t tag);
    if (!by_tag.exists(tag)) return null;
    return by_tag[tag];
  endfunction
endclass
