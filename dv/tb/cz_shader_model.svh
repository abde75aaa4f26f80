// One quad as the shader returned it
class cz_shader_return;
  shader_req_t request;
  shader_ret_t data;
  bit late_z;
  bit depth_export;
  longint unsigned request_cycle;
  longint unsigned return_cycle;
endclass

class cz_shader_quad;
  shader_req_t request;
  cz_sent_packet sent;
  longint unsigned request_cycle;
  longint unsigned due_cycle;
endclass

class cz_shader_model;
  virtual cz_shader_if vif;
  cz_env_cfg cfg;
  cz_random rng;
  cz_packet_registry registry;
  mailbox #(cz_shader_return) returns;  // in return order

  // STATISTICS
  longint unsigned requests_taken;
  longint unsigned returns_taken;
  longint unsigned first_request_cycle;
  longint unsigned last_request_cycle;
  longint unsigned first_return_cycle;
  longint unsigned last_return_cycle;
  int unsigned max_held;
  longint unsigned quads_discarded;
  longint unsigned samples_discarded;
  longint unsigned stalled_request_cycles;  // request valid with ready low
  longint unsigned dropped_at_reset;

  local cz_shader_quad held[$];
  local longint unsigned cycle;
  local int unsigned cycles_out_of_reset;
  local bit ready_q;
  local bit request_pending_q;
  local shader_req_t request_seen_q;
  local bit return_active;
  local cz_shader_return return_offered;
  local bit late_request_seen;
  local int unsigned ready_reports;

  function new(virtual cz_shader_if vif, cz_env_cfg cfg, cz_packet_registry registry);
    this.vif = vif;
    this.cfg = cfg;
    this.registry = registry;
    rng = new(cfg.seed, 32'h0000_0D01);
    returns = new();
  endfunction

  function int unsigned held_count();
    return held.size();
  endfunction

  // Distinct tiles of each draw among the held quads. A quad position divided
  // by four is its tile.
  function int unsigned held_tiles();
    bit seen[longint];
    shader_req_t request;
    foreach (held[i]) begin
      request = held[i].request;
      seen[{request.draw_id, request.layer, request.quad_x>>2, request.quad_y>>2}] = 1'b1;
    end
    return seen.num();
  endfunction

  function void clear_statistics();
    requests_taken = 0;
    returns_taken = 0;
    first_request_cycle = 0;
    last_request_cycle = 0;
    first_return_cycle = 0;
    last_return_cycle = 0;
    max_held = 0;
    dropped_at_reset = 0;
  endfunction

  function void flush();
    cz_shader_return item;
    held.delete();
    return_active = 1'b0;
    late_request_seen = 1'b0;
    while (returns.try_get(
        item
    )) begin
    end
  endfunction

  task run();
    vif.cb.request_ready <= 1'b0;
    vif.cb.return_valid  <= 1'b0;
    vif.cb.return_data   <= '0;
    forever begin
      `CZ_NEXT_EDGE(vif.cb)
      cycle++;

      // Reset drops every quad, as the specification requires of the shader
      if (!vif.cb.rst_n) begin
        dropped_at_reset += held.size() + (return_active ? 1 : 0);
        held.delete();
        return_active = 1'b0;
        ready_q = 1'b0;
        request_pending_q = 1'b0;
        cycles_out_of_reset = 0;
        late_request_seen = 1'b0;
        vif.cb.request_ready <= 1'b0;
        vif.cb.return_valid  <= 1'b0;
        continue;
      end
      cycles_out_of_reset++;

      // Return handshake
      if (cycles_out_of_reset > 3 && !vif.cb.return_ready) begin
        ready_reports++;
        if (ready_reports <= 5)
          tb_error($sformatf("sh_ret_ready_o low %0d cycles after reset", cycles_out_of_reset));
      end
      if (return_active && vif.cb.return_ready) begin
        return_offered.return_cycle = cycle;
        if (returns_taken == 0) first_return_cycle = cycle;
        last_return_cycle = cycle;
        returns_taken++;
        void'(returns.try_put(return_offered));
        return_active = 1'b0;
      end

      // Request handshake
      if (request_pending_q && (!vif.cb.request_valid || vif.cb.request != request_seen_q))
        tb_error("shader request valid dropped or payload changed before it was taken");
      if (ready_q && vif.cb.request_valid) take_request(vif.cb.request);
      if (!ready_q && vif.cb.request_valid) stalled_request_cycles++;
      request_pending_q = vif.cb.request_valid && !ready_q;
      request_seen_q = vif.cb.request;
      ready_q = rng.chance(cfg.shader_ready_pct);
      vif.cb.request_ready <= ready_q;

      // Next return, any due quad in any order
      if (!return_active && !cfg.shader_hold_returns) offer_return();
      vif.cb.return_valid <= return_active;
      if (return_active) vif.cb.return_data <= return_offered.data;
    end
  endtask

  // ===========================================================================
  // REQUESTS
  // ===========================================================================
  local function void take_request(shader_req_t request);
    cz_shader_quad quad;
    cz_sent_packet sent;
    shader_req_t wanted;
    string where;

    if (requests_taken == 0) first_request_cycle = cycle;
    last_request_cycle = cycle;
    requests_taken++;
    where = $sformatf(
        "shader request sb_tag %0d pkt_tag %04h quad %0d",
        request.sb_tag,
        request.pkt_tag,
        request.quad_index
    );
    if (!registry.late_draw_seen) tb_error({where, ": no draw with late Z has begun"});
    foreach (held[i])
    if (held[i].request.sb_tag == request.sb_tag)
      tb_error({where, ": sb_tag already held by the shader"});

    // Fields against the packet the rasterizer sent
    sent = registry.find(request.pkt_tag);
    if (sent == null) begin
      tb_error({where, ": no packet with that tag was sent"});
    end else if (request.quad_index >= sent.quads()) begin
      tb_error($sformatf("%s: quad index beyond the %0d quads of a packet", where, sent.quads()));
      sent = null;
    end else begin
      wanted = sent.expected_request(request.quad_index);
      wanted.sb_tag = request.sb_tag;
      if (request.draw_id != wanted.draw_id || request.layer != wanted.layer)
        tb_error($sformatf(
                 "%s: draw %0d layer %0d, packet is of draw %0d layer %0d",
                 where,
                 request.draw_id,
                 request.layer,
                 wanted.draw_id,
                 wanted.layer
                 ));
      if (request.quad_x != wanted.quad_x || request.quad_y != wanted.quad_y)
        tb_error($sformatf(
                 "%s: quad (%0d,%0d), expected (%0d,%0d)",
                 where,
                 request.quad_x,
                 request.quad_y,
                 wanted.quad_x,
                 wanted.quad_y
                 ));
      if (request.coverage != wanted.coverage)
        tb_error($sformatf(
                 "%s: coverage %04h, expected %04h", where, request.coverage, wanted.coverage));
      for (int j = 0; j < QuadSamples; j++)
      if (request.depth[j] != wanted.depth[j]) begin
        tb_error($sformatf(
                 "%s: depth %0d is %08h, expected %08h", where, j, request.depth[j], wanted.depth[j]
                 ));
        break;
      end
      if (wanted.coverage == '0) tb_error({where, ": the quad has no covered lane"});
      if (sent.requested[request.quad_index]) tb_error({where, ": quad requested twice"});
      sent.requested[request.quad_index] = 1'b1;
      if (sent.tested_late()) late_request_seen = 1'b1;
      else if (!late_request_seen)
        tb_error({where, ": packet of a draw without late Z converted with no late quad before it"
                 });
    end

    quad = new();
    quad.request = request;
    quad.sent = sent;
    quad.request_cycle = cycle;
    quad.due_cycle = cycle + rng.range(cfg.shader_min_latency, cfg.shader_max_latency);
    held.push_back(quad);
    if (held.size() > max_held) max_held = held.size();
    if (held.size() > NumSbEntries)
      tb_error(
          $sformatf(
          "shader holds %0d quads, more than the %0d scoreboard tags", held.size(), NumSbEntries));
  endfunction

  // ===========================================================================
  // RETURNS
  // ===========================================================================
  local function void offer_return();
    int unsigned   due  [$];
    int unsigned   pick;
    cz_shader_quad quad;
    foreach (held[i]) if (held[i].due_cycle <= cycle) due.push_back(i);
    if (due.size() == 0) return;
    pick = due[rng.range(0, due.size()-1)];
    quad = held[pick];
    held.delete(pick);
    return_offered = shade(quad);
    return_active  = 1'b1;
  endfunction

  // Discards and exported depth are decided here, at return time
  local function cz_shader_return shade(cz_shader_quad quad);
    cz_shader_return item;
    logic [QuadSamples-1:0] keep;
    item = new();
    item.request = quad.request;
    item.request_cycle = quad.request_cycle;
    item.late_z = (quad.sent != null) && quad.sent.late_z;
    item.depth_export = (quad.sent != null) && quad.sent.depth_export;
    item.data.sb_tag = quad.request.sb_tag;
    item.data.coverage = quad.request.coverage;
    item.data.depth = quad.request.depth;

    if (item.late_z) begin
      keep = '1;
      if (rng.chance(cfg.shader_discard_pct)) keep = '0;
      else
        for (int j = 0; j < QuadSamples; j++)
        if (rng.chance(cfg.shader_sample_discard_pct)) keep[j] = 1'b0;
      if (quad.request.coverage != '0 && (quad.request.coverage & keep) == '0) quads_discarded++;
      samples_discarded += $countones(quad.request.coverage & ~keep);
      item.data.coverage = quad.request.coverage & keep;
      // Bits the request had clear must be ignored by the block
      for (int j = 0; j < QuadSamples; j++)
      if (!quad.request.coverage[j] && rng.chance(cfg.shader_extra_bits_pct))
        item.data.coverage[j] = 1'b1;
    end
    if (item.depth_export)
      for (int j = 0; j < QuadSamples; j++) item.data.depth[j] = export_value();
    return item;
  endfunction

  // Float32 value written by the shader
  function bit [31:0] export_value();
    bit [31:0] special[$] = '{
        32'h7FC0_0000,  // NaN
        32'hFFC0_0001,  // negative NaN
        32'h7F80_0001,  // signalling NaN
        32'h8000_0000,  // -0.0
        32'h0000_0000,
        32'h7F80_0000,  // +inf
        32'hFF80_0000,  // -inf
        32'hBF80_0000,  // -1.0
        32'hBE80_0000,  // -0.25
        32'h8000_0001,  // negative denormal
        32'h0000_0001,  // denormal
        32'h3F80_0000,  // 1.0
        32'h3F80_0001,  // just above 1.0
        32'h4000_0000,  // 2.0
        32'h7F7F_FFFF,  // largest finite
        32'h3F00_0000,  // 0.5, the one D24 tie
        32'h3EFF_FFFF,  // just below 0.5
        32'h3F7F_FFFF  // just below 1.0
    };
    bit [31:0] value;
    if (rng.chance(cfg.export_special_pct)) return special[rng.range(0, special.size()-1)];
    // Random finite value in [0, 1)
    value = {1'b0, 8'(rng.range(100, 126)), 23'(rng.next())};
    return value;
  endfunction
endclass
