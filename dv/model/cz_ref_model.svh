// Packet in program order with what the block and the shader did with it
class cz_packet_record;
  longint unsigned seq;
  tile_t tile;
  packet_t packet;
  int unsigned samples;  // per pixel, at send time
  bit late;  // the draw had late Z or depth export when the packet was sent
  bit may_convert;  // a draw with late Z or depth export was sent before this packet
  bit rejected;
  bit processed;
  bit done;
  smask_t expect_mask;
  smask_t unknown_mask;

  // Shader returns per quad
  bit [MaxQuadsPerPkt-1:0] returned;
  logic [QuadSamples-1:0] return_coverage[MaxQuadsPerPkt];
  quad_depth_t return_depth[MaxQuadsPerPkt];

  // Results seen
  bit packet_result;
  smask_t packet_mask;
  bit [MaxQuadsPerPkt-1:0] quad_results;
  smask_t quad_masks[MaxQuadsPerPkt];
  bit must_be_quads;  // a later early packet left first, so this one was converted

  function int unsigned quads();
    return PktSamples / (4 * samples);
  endfunction

  function smask_t quad_lanes(int unsigned quad);
    smask_t lanes;
    lanes = '0;
    for (int unsigned j = 0; j < 4 * samples; j++) lanes[4*samples*quad+j] = 1'b1;
    return lanes;
  endfunction

  function bit [MaxQuadsPerPkt-1:0] covered_quads();
    bit [MaxQuadsPerPkt-1:0] quads_covered;
    quads_covered = '0;
    for (int unsigned q = 0; q < quads(); q++)
    quads_covered[q] = (packet.coverage & quad_lanes(q)) != '0;
    return quads_covered;
  endfunction

  function bit converted();
    return !late && quad_results != '0;
  endfunction
endclass

class cz_tile_record;
  tile_t tile;
  cz_packet_record packets[$];
  bit complete;  // its last packet is bound
  bit answered;
  hiz_out_t answer;
endclass

// Exact image of a surface that a SET_DEPTH_SURFACE left behind
class cz_surface_image;
  surface_t surface;
  bit depth_known;
  bit stencil_known;
  depth_t depth_store[longint];
  stencil_t stencil_store[longint];
  bit depth_undefined[longint];
  bit stencil_undefined[longint];
endclass

class cz_ref_model;
  typedef enum {
    WorkCommand,
    WorkTile
  } work_e;

  // Outcome of the fine test on one lane
  typedef struct {
    bit pass;
    bit unknown;  // depends on an undefined sample
    bit depth_write;
    depth_t depth;
    bit stencil_write;
    stencil_t stencil;
    bit depth_compare;  // depth test alone, before the forced pass
    bit depth_unknown;  // the stored depth is undefined
    bit stencil_unknown;  // the new stencil depends on an undefined stored value
    bit stencil_applied;  // a stencil operation ran, for the cover points
    int unsigned stencil_case;  // 0 stencil fail, 1 depth fail, 2 pass
    stencil_op_e operation;
  } lane_result_t;

  string name;
  int unsigned max_messages;

  // SURFACE AND BUFFER
  surface_t surface;
  bit depth_known;  // the plane is defined since the surface was set
  bit stencil_known;
  depth_t depth_store[longint];  // written samples, others hold the clear value
  stencil_t stencil_store[longint];
  bit depth_undefined[longint];
  bit stencil_undefined[longint];

  // The block flushes the old surface before it switches, so a surface set
  // again with the same fields finds the image it was left with. Only a test
  // that keeps surfaces apart in memory may turn this on.
  bit keep_left_surfaces;
  cz_surface_image left_surfaces[addr_t];  // by depth base

  // STATE
  depth_state_t pending;
  bit pending_from_reset;  // range maxima still follow the surface format
  depth_state_t contexts[int unsigned];  // by draw id
  logic [NumQuerySlots-1:0] draw_queries[int unsigned];
  logic [NumQuerySlots-1:0] active_queries;
  longint unsigned query_count[NumQuerySlots];
  int unsigned query_unknown[NumQuerySlots];
  int unsigned query_draws[NumQuerySlots];  // open draws counting into the slot
  bit query_ending[NumQuerySlots];
  addr_t query_address[NumQuerySlots];
  longint unsigned query_value[$];  // completed results in completion order
  addr_t query_result_address[$];
  int unsigned query_result_slot[$];
  logic [31:0] fence;
  int unsigned command_errors;
  cmd_err_e last_command_error;

  // WORK IN PROGRAM ORDER
  work_e work_kind[$];
  int unsigned work_length[$];
  bit [31:0] command_words[$];
  bit [31:0] decode_buffer[$];
  cz_tile_record tile_queue[$];  // tiles and end-of-draw beats in work order
  cz_tile_record wanting_packets[$];
  cz_tile_record awaiting_answer[$];
  packet_t packet_queue[$];  // packets not yet bound to a tile
  cz_packet_record by_tag[int unsigned][$];  // open packets by tag, oldest first
  cz_packet_record early_open[$];  // early packets with coverage, no result yet
  longint unsigned position_last[longint];  // newest packet with a quad result there
  longint unsigned next_seq;
  int unsigned open_records;
  int unsigned open_late_records;  // open records of late packets

  // Draw modes as the commands are queued, and as they execute
  bit send_late[int unsigned];
  bit send_late_seen;
  int unsigned send_samples;
  bit draw_late_z[int unsigned];
  bit draw_export[int unsigned];

  // STATISTICS
  int unsigned errors;
  longint unsigned checks;
  longint unsigned lanes_sent;
  longint unsigned lanes_passed;
  longint unsigned packets_sent;
  longint unsigned tiles_answered[3];
  longint unsigned results_checked;
  longint unsigned quad_results_checked;
  longint unsigned late_quads_applied;
  longint unsigned late_samples_discarded;
  longint unsigned early_packet_results;  // packet results of draws without late Z
  longint unsigned converted_packets;

  function new(string name = "model");
    this.name = name;
    max_messages = 20;
    reset();
  endfunction

  // State after a reset of the block; memory is not touched
  function void reset();
    surface = '0;
    depth_known = 0;
    stencil_known = 0;
    depth_store.delete();
    stencil_store.delete();
    depth_undefined.delete();
    stencil_undefined.delete();
    left_surfaces.delete();
    pending = default_state(FMT_D24);
    pending_from_reset = 1;
    contexts.delete();
    draw_queries.delete();
    active_queries = '0;
    for (int slot = 0; slot < NumQuerySlots; slot++) begin
      query_count[slot]   = 0;
      query_unknown[slot] = 0;
      query_draws[slot]   = 0;
      query_ending[slot]  = 0;
    end
    fence = '0;
    work_kind.delete();
    work_length.delete();
    command_words.delete();
    decode_buffer.delete();
    tile_queue.delete();
    wanting_packets.delete();
    awaiting_answer.delete();
    packet_queue.delete();
    by_tag.delete();
    early_open.delete();
    position_last.delete();
    open_records = 0;
    open_late_records = 0;
    send_late.delete();
    send_late_seen = 0;
    send_samples   = 1;
    draw_late_z.delete();
    draw_export.delete();
  endfunction

  static function depth_state_t default_state(fmt_e fmt);
    depth_state_t state;
    state = '0;
    state.depth_func = CMP_LESS;
    state.depth_write = 1'b1;
    state.bounds_max = format_max(fmt);
    state.clamp_max = format_max(fmt);
    state.front.func = CMP_ALWAYS;
    state.front.read_mask = 8'hFF;
    state.front.write_mask = 8'hFF;
    state.back = state.front;
    return state;
  endfunction

  function void error(string message);
    errors++;
    if (errors <= max_messages) $display("%t ERROR %s: %s", $realtime, name, message);
  endfunction

  // ===========================================================================
  // DEPTH ARITHMETIC
  // ===========================================================================
  function depth_t canon(depth_t value);
    return depth_canon(value, surface.fmt);
  endfunction

  function depth_t order(depth_t value);
    return depth_order(canon(value), surface.fmt);
  endfunction

  static function depth_t format_max(fmt_e fmt);
    return (fmt == FMT_D24) ? 32'h00FF_FFFF : 32'h7F80_0000;
  endfunction

  function depth_t range_value(depth_t value);
    return canon(value);
  endfunction

  static function bit compare(cmp_e func, depth_t left, depth_t right);
    case (func)
      CMP_NEVER: return 0;
      CMP_LESS: return left < right;
      CMP_EQUAL: return left == right;
      CMP_LEQUAL: return left <= right;
      CMP_GREATER: return left > right;
      CMP_NOTEQUAL: return left != right;
      CMP_GEQUAL: return left >= right;
      default: return 1;
    endcase
  endfunction

  static function stencil_t stencil_op(stencil_op_e op, stencil_t stored, stencil_t ref_value);
    case (op)
      SOP_KEEP: return stored;
      SOP_ZERO: return 8'd0;
      SOP_REPLACE: return ref_value;
      SOP_INCR_SAT: return (stored == 8'hFF) ? stored : stored + 1;
      SOP_DECR_SAT: return (stored == 8'h00) ? stored : stored - 1;
      SOP_INVERT: return ~stored;
      SOP_INCR_WRAP: return stored + 1;
      default: return stored - 1;
    endcase
  endfunction

  function depth_t clamp_depth(depth_state_t state, depth_t value);
    depth_t low;
    depth_t high;
    if (!state.clamp_enable) return value;
    low  = range_value(state.clamp_min);
    high = range_value(state.clamp_max);
    // min(max(z, clamp_min), clamp_max), so an inverted range gives clamp_max
    if (order(value) < order(low)) value = low;
    if (order(value) > order(high)) value = high;
    return value;
  endfunction

  // ===========================================================================
  // BUFFER
  // ===========================================================================
  function int unsigned tile_index(int unsigned layer, int unsigned tile_x, int unsigned tile_y);
    return (layer * surface.tiles_y + tile_y) * surface.tiles_x + tile_x;
  endfunction

  static function longint sample_key(int unsigned index, int unsigned sample, int unsigned x,
                                     int unsigned y);
    return longint'(index) * 256 + sample * 64 + y * 8 + x;
  endfunction

  // Returns 1 when the sample is defined
  function bit read_depth(longint key, output depth_t value);
    value = surface.depth_clear;
    if (depth_undefined.exists(key)) return 0;
    if (depth_store.exists(key)) begin
      value = depth_store[key];
      return 1;
    end
    return depth_known;
  endfunction

  function bit read_stencil(longint key, output stencil_t value);
    value = surface.stencil_clear;
    if (stencil_undefined.exists(key)) return 0;
    if (stencil_store.exists(key)) begin
      value = stencil_store[key];
      return 1;
    end
    return stencil_known;
  endfunction

  function void write_depth(longint key, depth_t value, bit defined);
    depth_store[key] = value;
    if (defined) depth_undefined.delete(key);
    else depth_undefined[key] = 1;
  endfunction

  function void write_stencil(longint key, stencil_t value, bit defined);
    stencil_store[key] = value;
    if (defined) stencil_undefined.delete(key);
    else stencil_undefined[key] = 1;
  endfunction

  // Blocks whose fill failed; their samples are masked until overwritten
  function void mark_depth_undefined(int unsigned index, int unsigned sample);
    for (int unsigned pixel = 0; pixel < BlockSamples; pixel++)
    depth_undefined[sample_key(index, sample, pixel%8, pixel/8)] = 1;
  endfunction

  function void mark_stencil_undefined(int unsigned index, int unsigned sample);
    for (int unsigned pixel = 0; pixel < BlockSamples; pixel++)
    stencil_undefined[sample_key(index, sample, pixel%8, pixel/8)] = 1;
  endfunction

  // ===========================================================================
  // FINE TEST
  // ===========================================================================
  function lane_result_t fine_lane(depth_state_t state, bit back_facing, bit force_pass,
                                   longint key, depth_t incoming);
    lane_result_t result;
    stencil_face_t face;
    depth_t stored;
    stencil_t stored_stencil;
    bit depth_defined;
    bit stencil_defined;
    bit bounds_pass;
    bit stencil_pass;
    bit depth_pass;
    stencil_t updated;
    stencil_op_e operation;

    face = back_facing ? state.back : state.front;
    depth_defined = read_depth(key, stored);
    stencil_defined = read_stencil(key, stored_stencil);
    incoming = clamp_depth(state, canon(incoming));
    result.depth = incoming;
    result.unknown = 0;
    result.depth_write = 0;
    result.stencil_write = 0;
    result.stencil_unknown = 0;
    result.stencil_applied = 0;
    result.stencil = stored_stencil;

    // Bounds
    bounds_pass = 1;
    if (state.bounds_enable) begin
      if (!depth_defined) result.unknown = 1;
      bounds_pass = order(stored) >= order(range_value(state.bounds_min)) &&
          order(stored) <= order(range_value(state.bounds_max));
    end

    // Stencil test
    stencil_pass = 1;
    if (state.stencil_enable) begin
      if (!stencil_defined && face.func != CMP_ALWAYS && face.func != CMP_NEVER) result.unknown = 1;
      stencil_pass = compare(
          face.func,
          {
            24'd0, face.ref_value & face.read_mask
          },
          {
            24'd0, stored_stencil & face.read_mask
          }
      );
    end

    // Depth test
    result.depth_compare = compare(state.depth_func, order(incoming), order(stored));
    result.depth_unknown = !depth_defined && state.depth_func != CMP_ALWAYS
        && state.depth_func != CMP_NEVER;
    depth_pass = force_pass || result.depth_compare;
    if (!depth_defined && !force_pass && state.depth_func != CMP_ALWAYS
        && state.depth_func != CMP_NEVER && bounds_pass && stencil_pass)
      result.unknown = 1;

    result.pass = bounds_pass && stencil_pass && depth_pass;
    if (!bounds_pass) return result;

    // Stencil update
    if (state.stencil_enable) begin
      if (!stencil_pass) operation = face.fail_op;
      else if (!depth_pass) operation = face.zfail_op;
      else operation = face.pass_op;
      result.stencil_applied = 1;
      result.stencil_case = !stencil_pass ? 0 : (!depth_pass ? 1 : 2);
      result.operation = operation;
      updated = stencil_op(operation, stored_stencil, face.ref_value);
      result.stencil = (stored_stencil & ~face.write_mask) | (updated & face.write_mask);
      result.stencil_write = (result.stencil != stored_stencil) || result.unknown;
      result.stencil_unknown = !stencil_defined && result.stencil_write &&
          (face.write_mask != 8'hFF || !(operation inside {SOP_ZERO, SOP_REPLACE}));
    end

    // Depth update
    result.depth_write = state.depth_write && ((stencil_pass && depth_pass) || result.unknown);
    return result;
  endfunction

  function void cover_lane(bit back_facing, lane_result_t lane_result, depth_t incoming);
    if (lane_result.stencil_applied)
      cz_cover_pkg::cz_cover::stencil_op(back_facing, lane_result.stencil_case,
                                         lane_result.operation);
    if (surface.fmt == FMT_D32F) cz_cover_pkg::cz_cover::d32f_incoming(incoming);
  endfunction

  function void lane_sample(tile_t tile, packet_t packet, int unsigned lane, output longint key);
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    cz_raster::lane_position(surface.msaa, packet.pkt_slot, lane, x, y, sample);
    key = sample_key(tile_index(tile.layer, tile.tile_x, tile.tile_y), sample, x, y);
  endfunction

  // Applies one packet and returns its expected result
  function cz_expect_t apply_packet(tile_t tile, packet_t packet, bit force_pass);
    cz_expect_t result;
    lane_result_t lane_result;
    depth_state_t state;
    longint key;
    bit stencil_defined;
    stencil_t stored_stencil;

    state = contexts[tile.draw_id];
    result.tag = packet.tag;
    result.pass_mask = '0;
    result.unknown_mask = '0;
    for (int unsigned lane = 0; lane < PktSamples; lane++) begin
      if (!packet.coverage[lane]) continue;
      lane_sample(tile, packet, lane, key);
      lane_result = fine_lane(state, tile.back_facing, force_pass, key, packet.depth[lane]);
      cover_lane(tile.back_facing, lane_result, packet.depth[lane]);
      result.pass_mask[lane] = lane_result.pass;
      result.unknown_mask[lane] = lane_result.unknown;
      if (lane_result.depth_write) write_depth(key, lane_result.depth, !lane_result.unknown);
      if (lane_result.stencil_write)
        write_stencil(key, lane_result.stencil,
                      !lane_result.unknown && !lane_result.stencil_unknown);
      else if (lane_result.unknown && state.stencil_enable) begin
        stencil_defined = read_stencil(key, stored_stencil);
        write_stencil(key, stored_stencil, 0);
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // HIZ SAFETY
  // ===========================================================================
  function void check_answer(tile_t tile, packet_t tile_packets[$], hiz_ans_e answer);
    depth_state_t state;
    lane_result_t lane_result;
    longint key;
    depth_t stored;
    stencil_t stored_stencil;
    string where;

    state = contexts[tile.draw_id];
    where = $sformatf("draw %0d layer %0d tile (%0d,%0d)", tile.draw_id, tile.layer, tile.tile_x,
                      tile.tile_y);
    foreach (tile_packets[p]) begin
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        if (!tile_packets[p].coverage[lane]) continue;
        lane_sample(tile, tile_packets[p], lane, key);
        lane_result = fine_lane(state, tile.back_facing, 0, key, tile_packets[p].depth[lane]);
        checks++;
        if (answer == HIZ_REJECT && lane_result.unknown) continue;
        if (answer == HIZ_REJECT && lane_result.pass) begin
          void'(read_depth(key, stored));
          error($sformatf(
                "unsafe REJECT of %s: slot %0d lane %0d passes (incoming %08h stored %08h)",
                where,
                tile_packets[p].pkt_slot,
                lane,
                tile_packets[p].depth[lane],
                stored
                ));
          return;
        end
        if (answer == HIZ_REJECT && lane_result.stencil_write) begin
          void'(read_stencil(key, stored_stencil));
          error($sformatf(
                "unsafe REJECT of %s: slot %0d lane %0d changes stencil %02h to %02h",
                where,
                tile_packets[p].pkt_slot,
                lane,
                stored_stencil,
                lane_result.stencil
                ));
          return;
        end
        if (answer == HIZ_ACCEPT && !lane_result.depth_compare && !lane_result.depth_unknown) begin
          void'(read_depth(key, stored));
          error($sformatf(
                "unsafe ACCEPT of %s: slot %0d lane %0d fails depth (incoming %08h stored %08h)",
                where,
                tile_packets[p].pkt_slot,
                lane,
                tile_packets[p].depth[lane],
                stored
                ));
          return;
        end
      end
    end
  endfunction

  // Stimulus rule: the tile range brackets every lane
  function void check_stimulus(tile_t tile, packet_t tile_packets[$]);
    if (tile.range_unusable) return;
    foreach (tile_packets[p]) begin
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        if (!tile_packets[p].coverage[lane]) continue;
        if (order(
                tile_packets[p].depth[lane]
            ) < order(
                tile.zmin
            ) || order(
                tile_packets[p].depth[lane]
            ) > order(
                tile.zmax
            )) begin
          error($sformatf(
                "stimulus: lane %0d depth %08h outside tile range %08h..%08h",
                lane,
                tile_packets[p].depth[lane],
                tile.zmin,
                tile.zmax
                ));
          return;
        end
      end
    end
  endfunction

  // ===========================================================================
  // WORK QUEUE
  // ===========================================================================
  function void add_command(bit [31:0] words[$]);
    work_kind.push_back(WorkCommand);
    work_length.push_back(words.size());
    foreach (words[i]) command_words.push_back(words[i]);

    // Packets need their draw's mode and the sample count before the commands run
    if (words.size() == 0) return;
    if (words[0][31:24] == OP_DRAW_BEGIN) begin
      send_late[words[0][7:0]] = words[0][9:8] != 0;
      if (words[0][9:8] != 0) send_late_seen = 1;
    end
    if (words[0][31:24] == OP_SET_DEPTH_SURFACE && words[0][9:8] != 2'd3)
      send_samples = msaa_samples(msaa_e'(words[0][9:8]));
  endfunction

  function void add_tile(tile_t tile);
    cz_tile_record entry;
    entry = new();
    entry.tile = tile;
    work_kind.push_back(WorkTile);
    tile_queue.push_back(entry);
    if (tile.end_of_draw) return;
    wanting_packets.push_back(entry);
    awaiting_answer.push_back(entry);
    bind_packets();
  endfunction

  function void add_packet(packet_t packet);
    packet_queue.push_back(packet);
    bind_packets();
  endfunction

  // Packets belong to the tiles in order, each tile up to its last packet
  local function void bind_packets();
    cz_packet_record entry;
    cz_tile_record   owner;
    while (packet_queue.size() > 0 && wanting_packets.size() > 0) begin
      owner = wanting_packets[0];
      entry = new();
      entry.seq = next_seq++;
      entry.tile = owner.tile;
      entry.packet = packet_queue.pop_front();
      entry.samples = send_samples;
      entry.late = send_late.exists(owner.tile.draw_id) && send_late[owner.tile.draw_id];
      entry.may_convert = send_late_seen;
      owner.packets.push_back(entry);
      by_tag[entry.packet.tag].push_back(entry);
      open_records++;
      if (entry.late) open_late_records++;
      if (!entry.late && (entry.packet.coverage != '0 || !entry.may_convert))
        early_open.push_back(entry);
      if (entry.packet.last) begin
        owner.complete = 1;
        void'(wanting_packets.pop_front());
      end
    end
  endfunction

  local function void close_record(cz_packet_record entry);
    if (entry.done) return;
    entry.done = 1;
    open_records--;
    if (entry.late) open_late_records--;
    foreach (by_tag[entry.packet.tag][i])
    if (by_tag[entry.packet.tag][i] == entry) begin
      by_tag[entry.packet.tag].delete(i);
      break;
    end
    if (by_tag[entry.packet.tag].size() == 0) by_tag.delete(entry.packet.tag);
  endfunction

  local function cz_packet_record open_record(pkt_tag_t tag);
    if (!by_tag.exists(tag)) return null;
    return by_tag[tag][0];
  endfunction

  // Executes everything whose inputs are known, in program order
  function void run_commands();
    cz_tile_record entry;
    while (work_kind.size() > 0) begin
      if (work_kind[0] == WorkCommand) begin
        void'(work_kind.pop_front());
        repeat (work_length.pop_front()) decode_buffer.push_back(command_words.pop_front());
        decode_commands();
        continue;
      end
      entry = tile_queue[0];
      if (entry.tile.end_of_draw) begin
        void'(work_kind.pop_front());
        void'(tile_queue.pop_front());
        end_draw(entry.tile.draw_id);
        continue;
      end
      if (!ready_to_apply(entry)) break;
      void'(work_kind.pop_front());
      void'(tile_queue.pop_front());
      apply_tile(entry);
    end
  endfunction

  // A late packet waits for the shader's return of every covered quad
  local function bit ready_to_apply(cz_tile_record entry);
    if (!entry.answered || !entry.complete) return 0;
    if (entry.answer.answer == HIZ_REJECT) return 1;
    foreach (entry.packets[p]) begin
      if (!entry.packets[p].late) continue;
      if ((entry.packets[p].covered_quads() & ~entry.packets[p].returned) != '0) return 0;
    end
    return 1;
  endfunction

  function void take_answer(hiz_out_t answer);
    cz_tile_record entry;
    if (awaiting_answer.size() == 0) begin
      error($sformatf(
            "HiZ answer with no tile outstanding (draw %0d tile (%0d,%0d))",
            answer.draw_id,
            answer.tile_x,
            answer.tile_y
            ));
      return;
    end
    entry = awaiting_answer.pop_front();
    entry.answered = 1;
    entry.answer = answer;
    if (answer.answer == HIZ_REJECT) begin
      foreach (entry.packets[p]) begin
        entry.packets[p].rejected = 1;
        close_record(entry.packets[p]);
      end
    end
    run_commands();
  endfunction

  local function void apply_tile(cz_tile_record entry);
    tile_t tile;
    hiz_out_t answer;
    packet_t tile_packets[$];
    cz_expect_t result;
    bit late;
    bit depth_export;

    tile   = entry.tile;
    answer = entry.answer;
    foreach (entry.packets[p]) tile_packets.push_back(entry.packets[p].packet);
    checks++;
    if (!entry.complete) error("tile without its packets in the model");
    if (answer.draw_id != tile.draw_id || answer.layer != tile.layer
        || answer.tile_x != tile.tile_x || answer.tile_y != tile.tile_y)
      error($sformatf(
            "HiZ answer echoes draw %0d layer %0d tile (%0d,%0d), expected %0d %0d (%0d,%0d)",
            answer.draw_id,
            answer.layer,
            answer.tile_x,
            answer.tile_y,
            tile.draw_id,
            tile.layer,
            tile.tile_x,
            tile.tile_y
            ));
    if (!contexts.exists(tile.draw_id)) begin
      error($sformatf("tile of draw %0d before its DRAW_BEGIN", tile.draw_id));
      return;
    end
    if (answer.answer > HIZ_FINE) begin
      error($sformatf("HiZ answer code %0d", answer.answer));
      return;
    end
    tiles_answered[answer.answer]++;
    late = draw_late_z[tile.draw_id] || draw_export[tile.draw_id];
    cover_tile(tile, answer.answer, tile_packets, late);
    depth_export = draw_export[tile.draw_id];
    check_stimulus(tile, tile_packets);
    if (depth_export) begin
      checks++;
      if (answer.answer != HIZ_FINE)
        error($sformatf(
              "HiZ answer %s for draw %0d tile (%0d,%0d), a depth-exporting draw is answered FINE",
              answer.answer.name(),
              tile.draw_id,
              tile.tile_x,
              tile.tile_y
              ));
    end else begin
      check_answer(tile, tile_packets, answer.answer);
    end
    if (answer.answer == HIZ_REJECT) return;

    foreach (entry.packets[p]) begin
      if (entry.packets[p].late != late)
        error($sformatf(
              "tag %04h: draw %0d late mode changed between send and test",
              entry.packets[p].packet.tag,
              tile.draw_id
              ));
      if (late) result = apply_late_packet(entry.packets[p], answer.answer == HIZ_ACCEPT);
      else result = apply_packet(tile, entry.packets[p].packet, answer.answer == HIZ_ACCEPT);
      entry.packets[p].expect_mask = result.pass_mask;
      entry.packets[p].unknown_mask = result.unknown_mask;
      entry.packets[p].processed = 1;
      packets_sent++;
      lanes_sent += $countones(tile_packets[p].coverage);
      lanes_passed += $countones(result.pass_mask);
      for (int slot = 0; slot < NumQuerySlots; slot++) begin
        if (!draw_queries[tile.draw_id][slot]) continue;
        query_count[slot] += $countones(result.pass_mask & ~result.unknown_mask);
        query_unknown[slot] += $countones(result.unknown_mask);
      end
      try_finish(entry.packets[p]);
    end
  endfunction

  function void cover_tile(tile_t tile, hiz_ans_e answer, packet_t tile_packets[$], bit late);
    depth_state_t state;
    string answer_name;
    string format_name;
    bit covered;
    bit outside;
    state = contexts[tile.draw_id];
    // Names are picked by if, because Verilator mangles a ?: between string literals
    if (answer == HIZ_REJECT) answer_name = "reject";
    else if (answer == HIZ_ACCEPT) answer_name = "accept";
    else answer_name = "fine";
    if (surface.fmt == FMT_D24) format_name = "d24";
    else format_name = "d32f";
    cz_cover_pkg::cz_cover::hit({"hiz_", answer_name, "_", format_name});
    if (tile.range_unusable) cz_cover_pkg::cz_cover::hit("tile_range_unusable");
    outside = 32'(tile.tile_x) * 8 + 8 > 32'(surface.width)
        || 32'(tile.tile_y) * 8 + 8 > 32'(surface.height);
    if (outside) cz_cover_pkg::cz_cover::hit("tile_edge_outside");
    covered = 0;
    foreach (tile_packets[p]) begin
      if (tile_packets[p].coverage != '0) covered = 1;
      else if (late && answer != HIZ_REJECT) cz_cover_pkg::cz_cover::hit("late_packet_no_lane");
    end
    if (covered && answer != HIZ_REJECT)
      cz_cover_pkg::cz_cover::depth_test(surface.fmt, surface.msaa, state.depth_func,
                                         state.depth_write);
  endfunction

  // ===========================================================================
  // LATE QUADS
  // ===========================================================================
  // D24 value of an exported float32, computed in real arithmetic: clamp to
  // [0, 1] with NaN and negative zero at 0, then round half to even of f x (2^24 - 1)
  static function depth_t export_d24(bit [31:0] value);
    real magnitude;
    real scaled;
    real whole;
    real fraction;
    longint rounded;
    int exponent;
    if (value[30:23] == 8'hFF && value[22:0] != 0) return 32'd0;
    if (value[31]) return 32'd0;
    if (value[30:23] == 8'hFF) return 32'h00FF_FFFF;
    exponent = int'(value[30:23]);
    if (exponent == 0) magnitude = real'(value[22:0]) * (2.0 ** (-149));
    else magnitude = (1.0 + real'(value[22:0]) / 8388608.0) * (2.0 ** (exponent - 127));
    if (magnitude >= 1.0) return 32'h00FF_FFFF;
    scaled = magnitude * 16777215.0;  // exact, 24 by 24 bits
    whole = $floor(scaled);
    fraction = scaled - whole;
    rounded = longint'(whole);
    if (fraction == 0.5) cz_cover_pkg::cz_cover::hit("export_d24_tie");
    if (fraction > 0.5 || (fraction == 0.5 && rounded % 2 == 1)) rounded++;
    return depth_t'(rounded);
  endfunction

  // Incoming depth of a lane of a late quad
  function depth_t late_incoming(cz_packet_record entry, int unsigned quad, int unsigned j);
    if (!draw_export[entry.tile.draw_id]) return entry.packet.depth[4*entry.samples*quad+j];
    cz_cover_pkg::cz_cover::exported(surface.fmt, entry.return_depth[quad][j]);
    if (surface.fmt == FMT_D24) return export_d24(entry.return_depth[quad][j]);
    return depth_canon(entry.return_depth[quad][j], FMT_D32F);
  endfunction

  // Quads apply with the returned coverage and depths; they touch distinct samples
  function cz_expect_t apply_late_packet(cz_packet_record entry, bit force_pass);
    cz_expect_t result;
    lane_result_t lane_result;
    depth_state_t state;
    longint key;
    bit stencil_defined;
    stencil_t stored_stencil;
    int unsigned lane;
    logic [QuadSamples-1:0] kept;

    state = contexts[entry.tile.draw_id];
    result.tag = entry.packet.tag;
    result.pass_mask = '0;
    result.unknown_mask = '0;
    for (int unsigned q = 0; q < entry.quads(); q++) begin
      if ((entry.packet.coverage & entry.quad_lanes(q)) == '0) continue;
      late_quads_applied++;
      kept = '0;
      for (int unsigned j = 0; j < 4 * entry.samples; j++) begin
        lane = 4 * entry.samples * q + j;
        if (!entry.packet.coverage[lane]) continue;
        if (!entry.return_coverage[q][j]) begin
          late_samples_discarded++;
          continue;
        end
        kept[j] = 1'b1;
        lane_sample(entry.tile, entry.packet, lane, key);
        lane_result =
            fine_lane(state, entry.tile.back_facing, force_pass, key, late_incoming(entry, q, j));
        cover_lane(entry.tile.back_facing, lane_result, entry.packet.depth[lane]);
        result.pass_mask[lane] = lane_result.pass;
        result.unknown_mask[lane] = lane_result.unknown;
        if (lane_result.depth_write) write_depth(key, lane_result.depth, !lane_result.unknown);
        if (lane_result.stencil_write)
          write_stencil(key, lane_result.stencil,
                        !lane_result.unknown && !lane_result.stencil_unknown);
        else if (lane_result.unknown && state.stencil_enable) begin
          stencil_defined = read_stencil(key, stored_stencil);
          write_stencil(key, stored_stencil, 0);
        end
      end
    end
    return result;
  endfunction

  function void cover_return(cz_packet_record entry, int unsigned quad,
                             logic [QuadSamples-1:0] coverage);
    logic [QuadSamples-1:0] requested;
    requested = '0;
    for (int unsigned j = 0; j < 4 * entry.samples && j < QuadSamples; j++)
    requested[j] = entry.packet.coverage[4*entry.samples*quad+j];
    if (!draw_late_z[entry.tile.draw_id]) return;
    if (requested != '0 && (requested & coverage) == '0)
      cz_cover_pkg::cz_cover::hit("late_quad_discarded");
    else if ((requested & ~coverage) != '0) cz_cover_pkg::cz_cover::hit("late_sample_discarded");
    if ((coverage & ~requested) != '0) cz_cover_pkg::cz_cover::hit("return_extra_coverage");
  endfunction

  // A shader return as the shader model saw it taken
  function void take_return(pkt_tag_t tag, int unsigned quad, logic [QuadSamples-1:0] coverage,
                            quad_depth_t depth);
    cz_packet_record entry;
    checks++;
    entry = open_record(tag);
    if (entry == null) begin
      error($sformatf("shader return for pkt_tag %04h quad %0d with no packet open", tag, quad));
      return;
    end
    if (quad >= entry.quads() || entry.returned[quad]) begin
      error($sformatf("shader return for pkt_tag %04h quad %0d twice or out of range", tag, quad));
      return;
    end
    cover_return(entry, quad, coverage);
    entry.returned[quad] = 1'b1;
    entry.return_coverage[quad] = coverage;
    entry.return_depth[quad] = depth;
    run_commands();
  endfunction

  // ===========================================================================
  // RESULTS
  // ===========================================================================
  // An early packet's result that leaves while an older late packet still has
  // quads at the shader. The search stops once the point is well covered.
  function void cover_early_past_late(cz_packet_record entry);
    string name = "early_past_held_late";
    if (cz_cover_pkg::cz_cover::hits.exists(name) && cz_cover_pkg::cz_cover::hits[name] >= 16)
      return;
    // Without an open late packet the search over every open packet is skipped
    if (open_late_records == 0) return;
    foreach (by_tag[tag]) begin
      foreach (by_tag[tag][i]) begin
        if (by_tag[tag][i].late && by_tag[tag][i].seq < entry.seq
            && (by_tag[tag][i].covered_quads() & ~by_tag[tag][i].returned) != '0) begin
          cz_cover_pkg::cz_cover::hit("early_past_held_late");
          return;
        end
      end
    end
  endfunction
  function void take_result(result_t result);
    cz_packet_record entry;
    cz_packet_record older;
    int unsigned quad;
    longint position;
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    string where;

    checks++;
    results_checked++;
    entry = open_record(result.tag);
    where = $sformatf(
        "result tag %04h%s",
        result.tag,
        result.is_quad ? $sformatf(
            " quad %0d", result.quad_index
        ) : ""
    );
    if (entry == null) begin
      error({where, " with no packet outstanding"});
      return;
    end

    if (!result.is_quad) begin
      if (entry.packet_result || entry.quad_results != '0) begin
        error({where, ": packet already has a result"});
        return;
      end
      if (entry.late && entry.packet.coverage != '0) begin
        error({where, ": packet result for a late packet with covered lanes"});
        return;
      end
      // Early results leave in packet order, so every older early packet still
      // without a result must be one that was converted
      if (!entry.late && entry.must_be_quads)
        error({where, ": early result left after the result of a later early packet"});
      else if (!entry.late && (entry.packet.coverage != '0 || !entry.may_convert)) begin
        while (early_open.size() > 0 && early_open[0] != entry) begin
          older = early_open.pop_front();
          if (!older.packet_result && older.quad_results == '0 && !older.rejected)
            older.must_be_quads = 1;
        end
        if (early_open.size() > 0) void'(early_open.pop_front());
      end
      if (!entry.late) begin
        early_packet_results++;
        cover_early_past_late(entry);
      end
      entry.packet_result = 1;
      entry.packet_mask   = result.pass_mask;
      try_finish(entry);
      return;
    end

    quad_results_checked++;
    quad = result.quad_index;
    if (quad >= entry.quads() || !entry.covered_quads() [quad]) begin
      error({where, ": no such covered quad in the packet"});
      return;
    end
    if (entry.packet_result || entry.quad_results[quad]) begin
      error({where, ": quad already has a result"});
      return;
    end
    if (!entry.late && !entry.may_convert)
      error({
            where, ": quad result for a packet of a draw without late Z, and no late draw before it"
            });
    if (!entry.returned[quad]) error({where, ": quad result before its shader return"});
    if ((result.pass_mask & ~entry.quad_lanes(quad)) != '0)
      error($sformatf("%s: mask %08h has lanes outside the quad", where, result.pass_mask));

    // Results of one quad position leave in primitive order
    cz_raster::lane_position(msaa_e'($clog2(entry.samples)), entry.packet.pkt_slot,
                             4 * entry.samples * quad, x, y, sample);
    position = (longint'(entry.tile.layer) << 24) |
        (longint'(entry.tile.tile_x * 4 + x / 2) << 12) | longint'(entry.tile.tile_y * 4 + y / 2);
    if (position_last.exists(position) && position_last[position] > entry.seq)
      error($sformatf(
            "%s: quad (%0d,%0d) layer %0d left after the result of a later quad there",
            where,
            entry.tile.tile_x * 4 + x / 2,
            entry.tile.tile_y * 4 + y / 2,
            entry.tile.layer
            ));
    else position_last[position] = entry.seq;

    entry.quad_results[quad] = 1'b1;
    entry.quad_masks[quad]   = result.pass_mask & entry.quad_lanes(quad);
    try_finish(entry);
  endfunction

  // Compares a packet once its expected masks and all of its results are known
  local function void try_finish(cz_packet_record entry);
    bit [MaxQuadsPerPkt-1:0] wanted_quads;
    smask_t lanes;
    if (entry.done || !entry.processed) return;
    wanted_quads = entry.covered_quads();
    if (!entry.packet_result && (wanted_quads == '0 || entry.quad_results != wanted_quads)) return;

    if (entry.packet_result) begin
      if (((entry.packet_mask ^ entry.expect_mask) & ~entry.unknown_mask) != '0)
        error($sformatf(
              "tag %04h pass mask %08h, expected %08h (unknown %08h)",
              entry.packet.tag,
              entry.packet_mask,
              entry.expect_mask,
              entry.unknown_mask
              ));
    end else begin
      if (!entry.late) begin
        converted_packets++;
        cz_cover_pkg::cz_cover::hit("packet_converted");
      end
      for (int unsigned q = 0; q < entry.quads(); q++) begin
        if (!wanted_quads[q]) continue;
        lanes = entry.quad_lanes(q);
        if (((entry.quad_masks[q] ^ entry.expect_mask) & lanes & ~entry.unknown_mask) != '0)
          error($sformatf(
                "tag %04h quad %0d pass mask %08h, expected %08h (unknown %08h)%s",
                entry.packet.tag,
                q,
                entry.quad_masks[q],
                entry.expect_mask & lanes,
                entry.unknown_mask & lanes,
                entry.late ? "" : ", converted"
                ));
      end
    end
    close_record(entry);
  endfunction

  // Results already applied but not yet seen are taken as unknown
  function void unknown_outstanding();
    foreach (by_tag[tag]) foreach (by_tag[tag][i]) by_tag[tag][i].unknown_mask = '1;
  endfunction

  // Tiles and results still owed by the block
  function int unsigned outstanding();
    return tile_queue.size() + open_records;
  endfunction

  function int unsigned tiles_owed();
    return tile_queue.size();
  endfunction

  // ===========================================================================
  // COMMANDS
  // ===========================================================================
  static function int unsigned command_length(logic [7:0] opcode);
    case (opcode)
      OP_NOP: return LenNop;
      OP_SET_DEPTH_SURFACE: return LenSetDepthSurface;
      OP_CLEAR_DEPTH: return LenClearDepth;
      OP_SET_DEPTH_STATE: return LenSetDepthState;
      OP_DRAW_BEGIN: return LenDrawBegin;
      OP_DECOMPRESS: return LenDecompress;
      OP_RESUMMARIZE: return LenResummarize;
      OP_QUERY_BEGIN: return LenQueryBegin;
      OP_QUERY_END: return LenQueryEnd;
      OP_FLUSH: return LenFlush;
      default: return 0;
    endcase
  endfunction

  function void command_error(cmd_err_e code);
    command_errors++;
    last_command_error = code;
  endfunction

  function void decode_commands();
    bit [31:0] words[$];
    int unsigned length;
    while (decode_buffer.size() > 0) begin
      length = command_length(decode_buffer[0][31:24]);
      if (length == 0) begin
        command_error(CERR_OPCODE);
        void'(decode_buffer.pop_front());
        continue;
      end
      if (decode_buffer.size() < length) break;
      words.delete();
      repeat (length) words.push_back(decode_buffer.pop_front());
      execute(words);
    end
  endfunction

  static function bit reserved_set(bit [31:0] words[$]);
    logic [7:0] opcode;
    opcode = words[0][31:24];
    case (opcode)
      OP_NOP, OP_FLUSH: return words[0][23:0] != 0;
      OP_SET_DEPTH_SURFACE:
      return words[0][23:11] != 0 || words[1][31:28] != 0 || words[2][31:28] != 0
          || words[3][31:28] != 0 || words[4][15:13] != 0 || words[4][31:29] != 0
          || words[6][31:8] != 0;
      OP_CLEAR_DEPTH: return words[0][7:2] != 0 || words[0][23:16] != 0;
      OP_SET_DEPTH_STATE:
      return words[0][23:7] != 0 || words[5][15:12] != 0 || words[5][31:24] != 0
          || words[6][31:16] != 0 || words[7][15:12] != 0 || words[7][31:24] != 0
          || words[8][31:16] != 0;
      OP_DRAW_BEGIN: return words[0][23:10] != 0;
      OP_DECOMPRESS, OP_RESUMMARIZE: return words[0][23:8] != 0;
      OP_QUERY_BEGIN: return words[0][23:3] != 0;
      OP_QUERY_END: return words[0][15:3] != 0;
      default: return 0;
    endcase
  endfunction

  static function stencil_face_t decode_face(logic [31:0] operations, logic [31:0] masks);
    stencil_face_t face;
    face.func = cmp_e'(operations[2:0]);
    face.fail_op = stencil_op_e'(operations[5:3]);
    face.zfail_op = stencil_op_e'(operations[8:6]);
    face.pass_op = stencil_op_e'(operations[11:9]);
    face.ref_value = operations[23:16];
    face.read_mask = masks[7:0];
    face.write_mask = masks[15:8];
    return face;
  endfunction

  function void execute(bit [31:0] words[$]);
    logic [7:0] opcode;
    logic [23:0] fields;
    int unsigned slot;
    opcode = words[0][31:24];
    fields = words[0][23:0];
    if (reserved_set(words)) begin
      command_error(CERR_RESERVED);
      return;
    end
    case (opcode)
      OP_SET_DEPTH_SURFACE: begin
        if (fields[9:8] == 2'd3 || words[4][12:0] == 0 || words[4][12:0] > MaxSurfaceDim
            || words[4][28:16] == 0 || words[4][28:16] > MaxSurfaceDim) begin
          command_error(CERR_FIELD);
          return;
        end
        set_surface(words);
      end
      OP_CLEAR_DEPTH: begin
        if (fields[1:0] == 0) command_error(CERR_FIELD);
        else if (!surface.valid) command_error(CERR_NO_SURFACE);
        else begin
          cz_cover_pkg::cz_cover::hit(
              fields[1:0] == 2'b01 ? "clear_depth_only" :
                                      (fields[1:0] == 2'b10 ? "clear_stencil_only" : "clear_both"));
          clear(fields[0], fields[1], words[1], fields[15:8]);
        end
      end
      OP_SET_DEPTH_STATE: begin
        pending_from_reset = 0;
        pending.depth_func = cmp_e'(fields[2:0]);
        pending.depth_write = fields[3];
        pending.bounds_enable = fields[4];
        pending.clamp_enable = fields[5];
        pending.stencil_enable = fields[6];
        pending.bounds_min = words[1];
        pending.bounds_max = words[2];
        pending.clamp_min = words[3];
        pending.clamp_max = words[4];
        pending.front = decode_face(words[5], words[6]);
        pending.back = decode_face(words[7], words[8]);
      end
      OP_DRAW_BEGIN: begin
        if (!surface.valid) command_error(CERR_NO_SURFACE);
        else begin
          draw_late_z[fields[7:0]] = fields[8];
          draw_export[fields[7:0]] = fields[9];
          draw_begin(fields[7:0]);
        end
      end
      OP_DECOMPRESS: begin
        if (!surface.valid) command_error(CERR_NO_SURFACE);
        else if (fields[7:0] >= surface.layers) command_error(CERR_FIELD);
      end
      OP_RESUMMARIZE: begin
        if (!surface.valid) command_error(CERR_NO_SURFACE);
        else if (fields[7:0] >= surface.layers) command_error(CERR_FIELD);
      end
      OP_QUERY_BEGIN: begin
        slot = fields[2:0];
        if (active_queries[slot]) begin
          command_error(CERR_FIELD);
          return;
        end
        active_queries[slot] = 1'b1;
        query_count[slot] = 0;
        query_unknown[slot] = 0;
        query_ending[slot] = 0;
      end
      OP_QUERY_END: begin
        slot = fields[2:0];
        if (!active_queries[slot] || words[1][2:0] != 0) begin
          command_error(CERR_FIELD);
          return;
        end
        active_queries[slot] = 1'b0;
        query_address[slot]  = {fields[23:16], words[1]};
        query_ending[slot]   = 1;
        finish_query(slot);
      end
      OP_FLUSH: fence = words[1];
      default:  ;
    endcase
  endfunction

  function void set_surface(bit [31:0] words[$]);
    cz_surface_image image;
    if (keep_left_surfaces && surface.valid) begin
      image = new();
      image.surface = surface;
      image.depth_known = depth_known;
      image.stencil_known = stencil_known;
      image.depth_store = depth_store;
      image.stencil_store = stencil_store;
      image.depth_undefined = depth_undefined;
      image.stencil_undefined = stencil_undefined;
      left_surfaces[surface.depth_base] = image;
    end

    surface = '0;
    surface.valid = 1'b1;
    surface.layers = words[0][7:0] + 1;
    surface.msaa = msaa_e'(words[0][9:8]);
    surface.fmt = fmt_e'(words[0][10]);
    surface.depth_base = {words[1][27:0], 12'h000};
    surface.stencil_base = {words[2][27:0], 12'h000};
    surface.meta_base = {words[3][27:0], 12'h000};
    surface.width = words[4][12:0];
    surface.height = words[4][28:16];
    surface.tiles_x = (surface.width + 7) / 8;
    surface.tiles_y = (surface.height + 7) / 8;
    surface.depth_clear = depth_canon(words[5], surface.fmt);
    surface.stencil_clear = words[6][7:0];
    depth_known = 0;
    stencil_known = 0;
    depth_store.delete();
    stencil_store.delete();
    depth_undefined.delete();
    stencil_undefined.delete();

    // Memory as the old surface left it, read with the same fields and clear values
    if (keep_left_surfaces && left_surfaces.exists(surface.depth_base)) begin
      image = left_surfaces[surface.depth_base];
      if (image.surface == surface) begin
        depth_known = image.depth_known;
        stencil_known = image.stencil_known;
        depth_store = image.depth_store;
        stencil_store = image.stencil_store;
        depth_undefined = image.depth_undefined;
        stencil_undefined = image.stencil_undefined;
      end
    end
  endfunction

  // Software initialized the new surface to its clear values
  function void assume_cleared();
    depth_known   = 1;
    stencil_known = 1;
  endfunction

  function void clear(bit depth_plane, bit stencil_plane, depth_t depth_value,
                      stencil_t stencil_value);
    if (depth_plane) begin
      surface.depth_clear = canon(depth_value);
      depth_known = 1;
      depth_store.delete();
      depth_undefined.delete();
    end
    if (stencil_plane) begin
      surface.stencil_clear = stencil_value;
      stencil_known = 1;
      stencil_store.delete();
      stencil_undefined.delete();
    end
  endfunction

  function void draw_begin(draw_id_t draw_id);
    if (pending_from_reset) begin
      pending.bounds_max = format_max(surface.fmt);
      pending.clamp_max  = format_max(surface.fmt);
    end
    contexts[draw_id] = pending;
    draw_queries[draw_id] = active_queries;
    for (int slot = 0; slot < NumQuerySlots; slot++) if (active_queries[slot]) query_draws[slot]++;
  endfunction

  function void end_draw(draw_id_t draw_id);
    if (!contexts.exists(draw_id)) begin
      error($sformatf("end of draw %0d before its DRAW_BEGIN", draw_id));
      return;
    end
    for (int slot = 0; slot < NumQuerySlots; slot++) begin
      if (!draw_queries[draw_id][slot]) continue;
      query_draws[slot]--;
      finish_query(slot);
    end
    draw_queries[draw_id] = '0;
  endfunction

  function void finish_query(int unsigned slot);
    if (!query_ending[slot] || query_draws[slot] != 0) return;
    query_ending[slot] = 0;
    query_value.push_back(query_count[slot]);
    query_result_address.push_back(query_address[slot]);
    query_result_slot.push_back(slot);
  endfunction

  // ===========================================================================
  // COMMAND WORDS
  // ===========================================================================
  static function void encode_surface(
      output bit [31:0] words[$], input int unsigned layers, msaa_e msaa, fmt_e fmt,
      addr_t depth_base, addr_t stencil_base, addr_t meta_base, int unsigned width,
      int unsigned height, depth_t depth_clear = '0, stencil_t stencil_clear = '0);
    words.delete();
    words.push_back({OP_SET_DEPTH_SURFACE, 13'd0, fmt, msaa, 8'(layers - 1)});
    words.push_back({4'd0, depth_base[39:12]});
    words.push_back({4'd0, stencil_base[39:12]});
    words.push_back({4'd0, meta_base[39:12]});
    words.push_back({3'd0, 13'(height), 3'd0, 13'(width)});
    words.push_back(depth_clear);
    words.push_back({24'd0, stencil_clear});
  endfunction

  static function void encode_clear(output bit [31:0] words[$], input bit depth_plane,
                                    bit stencil_plane, depth_t depth_value,
                                    stencil_t stencil_value);
    words.delete();
    words.push_back({OP_CLEAR_DEPTH, 8'd0, stencil_value, 6'd0, stencil_plane, depth_plane});
    words.push_back(depth_value);
  endfunction

  static function logic [31:0] encode_face_operations(stencil_face_t face);
    return {8'd0, face.ref_value, 4'd0, face.pass_op, face.zfail_op, face.fail_op, face.func};
  endfunction

  static function void encode_state(output bit [31:0] words[$], input depth_state_t state);
    words.delete();
    words.push_back({
                    OP_SET_DEPTH_STATE,
                    17'd0,
                    state.stencil_enable,
                    state.clamp_enable,
                    state.bounds_enable,
                    state.depth_write,
                    state.depth_func
                    });
    words.push_back(state.bounds_min);
    words.push_back(state.bounds_max);
    words.push_back(state.clamp_min);
    words.push_back(state.clamp_max);
    words.push_back(encode_face_operations(state.front));
    words.push_back({16'd0, state.front.write_mask, state.front.read_mask});
    words.push_back(encode_face_operations(state.back));
    words.push_back({16'd0, state.back.write_mask, state.back.read_mask});
  endfunction

  static function void encode_draw_begin(output bit [31:0] words[$], input draw_id_t draw_id,
                                         input bit late_z = 0, input bit depth_export = 0);
    words.delete();
    words.push_back({OP_DRAW_BEGIN, 14'd0, depth_export, late_z, draw_id});
  endfunction

  static function void encode_decompress(output bit [31:0] words[$], input int unsigned layer);
    words.delete();
    words.push_back({OP_DECOMPRESS, 16'd0, 8'(layer)});
  endfunction

  static function void encode_flush(output bit [31:0] words[$], input logic [31:0] fence_value);
    words.delete();
    words.push_back({OP_FLUSH, 24'd0});
    words.push_back(fence_value);
  endfunction

  static function void encode_query_begin(output bit [31:0] words[$], input int unsigned slot);
    words.delete();
    words.push_back({OP_QUERY_BEGIN, 21'd0, 3'(slot)});
  endfunction

  static function void encode_query_end(output bit [31:0] words[$], input int unsigned slot,
                                        addr_t address);
    words.delete();
    words.push_back({OP_QUERY_END, address[39:32], 13'd0, 3'(slot)});
    words.push_back(address[31:0]);
  endfunction

  // State with the given depth function and everything else at reset values
  static function depth_state_t make_state(fmt_e fmt, cmp_e func, bit depth_write = 1);
    depth_state_t state;
    state = default_state(fmt);
    state.depth_func = func;
    state.depth_write = depth_write;
    return state;
  endfunction

  // ===========================================================================
  // EXPECTED IMAGE
  // ===========================================================================
  function int unsigned layer_tiles();
    return surface.tiles_x * surface.tiles_y;
  endfunction

  function addr_t depth_address(int unsigned index, int unsigned sample, int unsigned x,
                                int unsigned y);
    int unsigned m;
    m = msaa_samples(surface.msaa);
    return surface.depth_base + addr_t'(index) * m * 256 + ((y / 2) * m + sample) * 64
        + (y % 2) * 32 + x * 4;
  endfunction

  function addr_t stencil_address(int unsigned index, int unsigned sample, int unsigned x,
                                  int unsigned y);
    return surface.stencil_base + addr_t'(index) * msaa_samples(surface.msaa) * 64 + sample * 64 +
        y * 8 + x;
  endfunction

  function addr_t meta_address(int unsigned index);
    return surface.meta_base + addr_t'(index) * 8;
  endfunction

  // Metadata entry of a tile after DECOMPRESS; returns an empty string when it fits
  function string check_meta(int unsigned index, logic [63:0] entry);
    meta_entry_t meta;
    depth_t value;
    depth_t low;
    depth_t high;
    bit any;
    meta = entry;
    if (meta.spare != 0) return $sformatf("spare bits %02h", meta.spare);
    if (meta.stencil_cleared) return "stencil_cleared set";
    for (int s = 0; s < MaxBlocks; s++) begin
      if (s < msaa_samples(surface.msaa) && meta.state[s] != BLK_RAW)
        return $sformatf("block %0d state %0d, expected RAW", s, meta.state[s]);
      if (s >= msaa_samples(surface.msaa) && meta.state[s] != BLK_CLEARED)
        return $sformatf("block %0d state %0d beyond the sample count", s, meta.state[s]);
    end
    any = 0;
    for (int unsigned s = 0; s < msaa_samples(surface.msaa); s++) begin
      for (int unsigned pixel = 0; pixel < BlockSamples; pixel++) begin
        if (!read_depth(sample_key(index, s, pixel % 8, pixel / 8), value)) continue;
        if (!any || order(value) < low) low = order(value);
        if (!any || order(value) > high) high = order(value);
        any = 1;
      end
    end
    if (!any) return "";
    if (hiz_lo(meta.zmin, surface.fmt) > low)
      return $sformatf("zmin %06h above the lowest sample (order %08h)", meta.zmin, low);
    if (hiz_hi(meta.zmax, surface.fmt) < high)
      return $sformatf("zmax %06h below the highest sample (order %08h)", meta.zmax, high);
    return "";
  endfunction

  function void report(string label = "");
    $display(
        "%s%s: %0d errors, %0d checks, tiles reject/accept/fine %0d/%0d/%0d, packets %0d, lanes %0d sent %0d passed",
        name, label, errors, checks, tiles_answered[HIZ_REJECT], tiles_answered[HIZ_ACCEPT],
        tiles_answered[HIZ_FINE], packets_sent, lanes_sent, lanes_passed);
  endfunction

endclass
