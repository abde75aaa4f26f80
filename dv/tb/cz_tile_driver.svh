class cz_tile_driver;
  virtual cz_tile_if tile_vif;
  virtual cz_packet_if packet_vif;
  cz_env_cfg cfg;
  cz_random rng;
  mailbox #(tile_t) tiles;
  mailbox #(packet_t) packets;
  longint unsigned tiles_sent;
  longint unsigned packets_sent;
  local bit tile_active;
  local bit packet_active;

  function new(virtual cz_tile_if tile_vif, virtual cz_packet_if packet_vif, cz_env_cfg cfg);
    this.tile_vif = tile_vif;
    this.packet_vif = packet_vif;
    this.cfg = cfg;
    rng = new(cfg.seed, 32'h0000_0B01);
    tiles = new();
    packets = new();
  endfunction

  task run();
    fork
      drive_tiles();
      drive_packets();
    join_none
  endtask

  function void flush();
    tile_t   tile;
    packet_t packet;
    while (tiles.try_get(
        tile
    )) begin
    end
    while (packets.try_get(
        packet
    )) begin
    end
  endfunction

  function bit idle();
    return !tile_active && !packet_active && tiles.num() == 0 && packets.num() == 0;
  endfunction

  // A beat stays valid until taken; gaps are only put in front of a beat
  local task drive_tiles();
    tile_t tile;
    tile_vif.cb.tile_valid <= 1'b0;
    tile_vif.cb.tile <= '0;
    forever begin
      `CZ_NEXT_EDGE(tile_vif.cb)
      if (!tile_vif.cb.rst_n) begin
        tile_active = 1'b0;
        tile_vif.cb.tile_valid <= 1'b0;
        continue;
      end
      if (tile_active && tile_vif.cb.tile_ready) begin
        tile_active = 1'b0;
        tiles_sent++;
      end
      if (!tile_active && rng.chance(cfg.input_valid_pct) && tiles.try_get(tile)) begin
        tile_active = 1'b1;
        tile_vif.cb.tile <= tile;
      end
      tile_vif.cb.tile_valid <= tile_active;
    end
  endtask

  local task drive_packets();
    packet_t packet;
    packet_vif.cb.packet_valid <= 1'b0;
    packet_vif.cb.packet <= '0;
    forever begin
      `CZ_NEXT_EDGE(packet_vif.cb)
      if (!packet_vif.cb.rst_n) begin
        packet_active = 1'b0;
        packet_vif.cb.packet_valid <= 1'b0;
        continue;
      end
      if (packet_active && packet_vif.cb.packet_ready) begin
        packet_active = 1'b0;
        packets_sent++;
      end
      if (!packet_active && rng.chance(cfg.input_valid_pct) && packets.try_get(packet)) begin
        packet_active = 1'b1;
        packet_vif.cb.packet <= packet;
      end
      packet_vif.cb.packet_valid <= packet_active;
    end
  endtask
endclass
