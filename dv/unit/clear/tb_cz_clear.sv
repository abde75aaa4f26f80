// Unit testbench of the clear and resolve engine with cache and memory models.
module tb_cz_clear;
  import cz_pkg::*;
  import cz_model_pkg::*;

  localparam int unsigned Seed = 11;
  localparam longint MaxCycles = 500000;
  localparam longint unsigned DepthBase = 64'h12_3000_0000;
  localparam longint unsigned StencilBase = 64'h12_3400_0000;
  localparam longint unsigned MetaBase = 64'h12_3800_0000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  surface_t surface;
  logic cmd_valid, cmd_ready, done;
  clr_cmd_t cmd;
  logic tc_valid, tc_ready, tc_done;
  tc_maint_t tc_op;
  logic mc_valid, mc_ready, mc_done;
  maint_op_e mc_op;
  logic upd_valid, upd_ready;
  meta_upd_t upd;
  logic rd_req_valid, rd_req_ready, rd_valid, rd_ready;
  mem_req_t   rd_req;
  mem_rdata_t rd_data;
  logic wr_req_valid, wr_req_ready, wr_valid, wr_ready, rsp_valid, rsp_ready;
  mem_req_t wr_req;
  mem_wdata_t wr_data;
  mem_wrsp_t rsp;
  logic idle;
  logic dec_req_valid, dec_req_ready;
  blk_state_e dec_req_state;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_req_data;
  cz_tile_pkg::dec_tag_t dec_req_tag;
  logic dec_res_valid, dec_res_ready;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_res_block;
  depth_t dec_res_min, dec_res_max;
  cz_tile_pkg::dec_tag_t dec_res_tag;

  always #5 clk = ~clk;

  cz_clear u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .done_o            (done),
      .tc_maint_valid_o  (tc_valid),
      .tc_maint_ready_i  (tc_ready),
      .tc_maint_o        (tc_op),
      .tc_maint_done_i   (tc_done),
      .mc_maint_valid_o  (mc_valid),
      .mc_maint_ready_i  (mc_ready),
      .mc_maint_o        (mc_op),
      .mc_maint_done_i   (mc_done),
      .mc_upd_valid_o    (upd_valid),
      .mc_upd_ready_i    (upd_ready),
      .mc_upd_o          (upd),
      .mem_rd_req_valid_o(rd_req_valid),
      .mem_rd_req_ready_i(rd_req_ready),
      .mem_rd_req_o      (rd_req),
      .mem_rd_valid_i    (rd_valid),
      .mem_rd_ready_o    (rd_ready),
      .mem_rd_i          (rd_data),
      .mem_wr_req_valid_o(wr_req_valid),
      .mem_wr_req_ready_i(wr_req_ready),
      .mem_wr_req_o      (wr_req),
      .mem_wr_valid_o    (wr_valid),
      .mem_wr_ready_i    (wr_ready),
      .mem_wr_o          (wr_data),
      .mem_wr_rsp_valid_i(rsp_valid),
      .mem_wr_rsp_ready_o(rsp_ready),
      .mem_wr_rsp_i      (rsp),
      .dec_req_valid_o   (dec_req_valid),
      .dec_req_ready_i   (dec_req_ready),
      .dec_req_state_o   (dec_req_state),
      .dec_req_data_o    (dec_req_data),
      .dec_req_tag_o     (dec_req_tag),
      .dec_res_valid_i   (dec_res_valid),
      .dec_res_ready_o   (dec_res_ready),
      .dec_res_block_i   (dec_res_block),
      .dec_res_min_i     (dec_res_min),
      .dec_res_max_i     (dec_res_max),
      .dec_res_tag_i     (dec_res_tag),
      .idle_o            (idle)
  );

  // ===========================================================================
  // DECODER BEHIND THE PORT
  // ===========================================================================
  // The tile cache's decoder stands in with random gaps on both sides and
  // the tile cache's limit of DecResultDepth blocks in flight. A block or
  // result once offered stays offered until it is taken, as in the tile cache.
  logic dec_in_gate = 1'b1;
  logic dec_out_gate = 1'b1;
  logic dec_in_offered_q, dec_out_offered_q;
  logic dec_in_valid, dec_in_ready, dec_out_valid, dec_out_ready;
  logic dec_in_open, dec_out_open;
  int dec_in_flight_q;

  assign dec_in_open   = (dec_in_gate && (dec_in_flight_q < cz_tile_pkg::DecResultDepth)) ||
      dec_in_offered_q;
  assign dec_out_open = dec_out_gate || dec_out_offered_q;
  assign dec_in_valid = dec_req_valid && dec_in_open;
  assign dec_req_ready = dec_in_ready && dec_in_open;
  assign dec_res_valid = dec_out_valid && dec_out_open;
  assign dec_out_ready = dec_res_ready && dec_out_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_in_offered_q  <= 1'b0;
      dec_out_offered_q <= 1'b0;
      dec_in_flight_q   <= 0;
    end else begin
      dec_in_flight_q <= dec_in_flight_q + int'(dec_in_valid && dec_in_ready) -
          int'(dec_res_valid && dec_res_ready);
      dec_in_offered_q <= dec_in_valid && !dec_in_ready;
      dec_out_offered_q <= dec_res_valid && !dec_res_ready;
    end
  end

  cz_ddpcm_dec #(
      .Side     (TileDim),
      .Width    (DepthWidth),
      .UserWidth(cz_tile_pkg::DecTagWidth)
  ) u_dec (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (dec_in_valid),
      .in_ready_o (dec_in_ready),
      .in_state_i (dec_req_state),
      .in_data_i  (dec_req_data),
      .in_user_i  (dec_req_tag),
      .out_valid_o(dec_out_valid),
      .out_ready_i(dec_out_ready),
      .out_block_o(dec_res_block),
      .out_min_o  (dec_res_min),
      .out_max_o  (dec_res_max),
      .out_user_o (dec_res_tag)
  );

  // ===========================================================================
  // MODEL STATE
  // ===========================================================================
  class Burst;
    longint unsigned addr;
    int len;
    longint ready_time;
    int beat;
    int err_first = -1;  // beats answered with an error
    int err_last = -1;
  endclass

  longint cyc = 0;
  byte unsigned mem[longint unsigned];
  byte unsigned expected[longint unsigned];

  int ready_pct = 100;
  int lat_max = 1;
  int err_beat = -1;  // read beat of the command answered with an error
  int rd_beat_count = 0;  // metadata beats
  int tile_beat_count = 0;
  int tile_burst_count = 0;
  int tile_err_burst = -1;  // tile read burst of the command answered with an error
  bit tile_err_all = 1'b0;  // on every beat of that burst, else on one
  int failed_tile = -1;
  logic [63:0] run_meta[];  // metadata entries as the command found them
  clr_op_e run_op;

  Burst rd_pend[$];
  Burst wr_pend[$];
  mem_wdata_t wbeats[$];
  longint rsp_due[$];
  int wr_requests = 0;
  int wr_responses = 0;
  longint wr_beat_count = 0;

  int tc_log[$];
  int mc_log[$];
  meta_upd_t upd_log[$];
  int tc_done_in = -1;
  int mc_done_in = -1;
  // Done in the clock of the maintenance handshake, every time
  bit tc_done_at_once = 1'b0;
  bit mc_done_at_once = 1'b0;
  int tc_at_once_count = 0;
  int mc_at_once_count = 0;
  longint run_limit = 0;  // clocks from a command to its done, when set

  // ===========================================================================
  // REFERENCE HELPERS
  // ===========================================================================
  function automatic logic [23:0] bound_of(logic [31:0] value, bit d32f);
    logic [31:0] order;
    if (!d32f) return value[23:0];
    order = value[31] ? ~value : (value | 32'h8000_0000);
    return order[31:8];
  endfunction

  cz_ddpcm_model codec = new(8, 32);

  // Orders of the samples of block s of tile t as the surface holds them
  function automatic void block_orders(int t, int s, logic [1:0] state, bit d32f,
                                       output logic [31:0] z[64]);
    longint unsigned tile_addr = DepthBase + longint'(t) * samples * 256;
    if (state == BLK_RAW) begin
      for (int p = 0; p < 64; p++) begin
        logic [31:0] w;
        longint unsigned a = tile_addr + ((p / 16) * samples + s) * 64 + (p % 16) * 4;
        for (int i = 0; i < 4; i++) w[8*i+:8] = expected[a+i];
        z[p] = depth_order(w, d32f ? FMT_D32F : FMT_D24);
      end
    end else begin
      cz_ddpcm_model::image_t image = '0;
      cz_ddpcm_model::value_t block[];
      int chunks = (state == BLK_QUARTER) ? 1 : 2;
      for (int b = 0; b < chunks * 64; b++)
      image[8*b+:8] = expected[tile_addr+((b/64)*samples+s)*64+b%64];
      codec.decode(blk_state_e'(state), image, block);
      for (int p = 0; p < 64; p++) z[p] = block[p];
    end
  endfunction

  function automatic logic [63:0] read64(longint unsigned addr);
    logic [63:0] value = '0;
    for (int i = 0; i < 8; i++) value[8*i+:8] = expected[addr+i];
    return value;
  endfunction

  function automatic void write64(longint unsigned addr, logic [63:0] value);
    for (int i = 0; i < 8; i++) expected[addr+i] = value[8*i+:8];
  endfunction

  function automatic void fill_bytes(longint unsigned addr, int count);
    for (int i = 0; i < count; i++) begin
      mem[addr+i] = 8'($urandom());
    end
  endfunction

  // Only the beat with the last metadata entry of the surface may be partial
  function automatic logic [31:0] strobes_of(longint unsigned addr);
    int count = tiles_x * tiles_y * layers;
    if (count % 4 != 0 && addr == MetaBase + longint'((count - 1) / 4) * 32) begin
      return (32'd1 << (8 * (count % 4))) - 1;
    end
    return '1;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ===========================================================================
  // MEMORY STREAM MODEL
  // ===========================================================================
  task automatic check_req(mem_req_t req, string kind);
    if (req.len > 8'd15 || req.addr[4:0] != 5'd0) $fatal(1, "%s request %p malformed", kind, req);
    if ((req.addr & 40'hFFF) + 32 * (req.len + 1) > 4096)
      $fatal(1, "%s request %p crosses 4 KiB", kind, req);
  endtask

  // Chunks of block s that a tile read of the command may touch: those of a
  // QUARTER or HALF block in a decompress, of every stored block in a
  // resummarize
  function automatic int chunks_needed(logic [63:0] entry, int s);
    logic [1:0] state = entry[48+2*s+:2];
    int chunks = (state == BLK_QUARTER) ? 1 : (state == BLK_HALF) ? 2 : (state == BLK_RAW) ? 4 : 0;
    if (run_op == CLR_OP_DECOMPRESS && state == BLK_RAW) return 0;
    if (run_op != CLR_OP_DECOMPRESS && run_op != CLR_OP_RESUMMARIZE) return 0;
    return chunks;
  endfunction

  task automatic check_tile_read(longint unsigned addr);
    int t, c, k, s;
    if (addr < DepthBase || addr >= StencilBase) $fatal(1, "tile read at %h", addr);
    t = int'((addr - DepthBase) / (samples * 256));
    c = int'(((addr - DepthBase) % (samples * 256)) / 64);
    k = c / samples;
    s = c % samples;
    if (t >= tile_count() || k >= chunks_needed(run_meta[t], s))
      $fatal(
          1,
          "%s read at %h: tile %0d chunk %0d of block %0d, state %0d",
          run_op.name(),
          addr,
          t,
          k,
          s,
          run_meta[t][48+2*s+:2]
      );
  endtask

  // Tile read beats of a resummarize or decompress of a layer, from the
  // states the command found: two for each chunk it needs. Tiles of a failed
  // metadata beat are not read.
  function automatic int tile_beats_needed(int layer, int bad_beat);
    int first = layer * tiles_x * tiles_y;
    int beats = 0;
    for (int t = first; t < first + tiles_x * tiles_y; t++) begin
      if (t / 4 - first / 4 == bad_beat) continue;
      for (int s = 0; s < samples; s++) beats += 2 * chunks_needed(run_meta[t], s);
    end
    return beats;
  endfunction

  task automatic mem_cycle();
    // Read requests
    rd_req_ready = chance(ready_pct);
    if (rd_req_valid && rd_req_ready) begin
      Burst burst = new();
      check_req(rd_req, "read");
      burst.addr = rd_req.addr;
      burst.len = int'(rd_req.len);
      burst.ready_time = cyc + $urandom_range(lat_max, 1);
      burst.beat = 0;
      if (burst.addr < MetaBase) begin
        for (int b = 0; b <= burst.len; b++) check_tile_read(burst.addr + 32 * b);
        if (tile_burst_count == tile_err_burst) begin
          burst.err_first = tile_err_all ? 0 : $urandom_range(burst.len);
          burst.err_last = tile_err_all ? burst.len : burst.err_first;
          failed_tile = int'((burst.addr - DepthBase) / (samples * 256));
        end
        tile_burst_count++;
      end
      rd_pend.push_back(burst);
    end

    // Read data, in order
    rd_valid = 1'b0;
    if (rd_pend.size() != 0 && rd_pend[0].ready_time <= cyc && chance(ready_pct)) begin
      Burst burst = rd_pend[0];
      rd_valid = 1'b1;
      for (int i = 0; i < 32; i++) rd_data.data[8*i+:8] = mem[burst.addr+32*burst.beat+i];
      rd_data.last = (burst.beat == burst.len);
      rd_data.err  = ((burst.addr >= MetaBase) && (rd_beat_count == err_beat)) ||
          (burst.beat >= burst.err_first && burst.beat <= burst.err_last);
      if (rd_data.err) rd_data.data = {8{32'hDEAD_BEEF}};
    end
    if (rd_valid && rd_ready) begin
      if (rd_pend[0].addr >= MetaBase) rd_beat_count++;
      else tile_beat_count++;
      if (rd_pend[0].beat == rd_pend[0].len) void'(rd_pend.pop_front());
      else rd_pend[0].beat++;
    end else if (rd_valid) begin
      $fatal(1, "read data refused");
    end

    // Write requests and data
    wr_req_ready = chance(ready_pct);
    if (wr_req_valid && wr_req_ready) begin
      Burst burst = new();
      check_req(wr_req, "write");
      burst.addr = wr_req.addr;
      burst.len  = int'(wr_req.len);
      wr_pend.push_back(burst);
      wr_requests++;
    end
    wr_ready = chance(ready_pct);
    if (wr_valid && wr_ready) begin
      wbeats.push_back(wr_data);
      wr_beat_count++;
    end
    while (wr_pend.size() != 0 && wbeats.size() > wr_pend[0].len) begin
      Burst burst = wr_pend.pop_front();
      for (int b = 0; b <= burst.len; b++) begin
        mem_wdata_t beat = wbeats.pop_front();
        if (beat.last != (b == burst.len)) $fatal(1, "write last flag wrong at %h", burst.addr);
        if (beat.strb != strobes_of(burst.addr + 32 * b))
          $fatal(1, "write beat at %h has strobes %h", burst.addr + 32 * b, beat.strb);
        for (int i = 0; i < 32; i++) if (beat.strb[i]) mem[burst.addr+32*b+i] = beat.data[8*i+:8];
      end
      rsp_due.push_back(cyc + $urandom_range(lat_max, 1));
    end

    // Responses, in order
    rsp_valid = (rsp_due.size() != 0 && rsp_due[0] <= cyc && chance(ready_pct));
    rsp.err   = 1'b0;
    if (rsp_valid && rsp_ready) begin
      void'(rsp_due.pop_front());
      wr_responses++;
    end else if (rsp_valid) begin
      $fatal(1, "write response refused");
    end
  endtask

  // ===========================================================================
  // CACHE MODELS
  // ===========================================================================
  task automatic cache_cycle();
    tc_done = 1'b0;
    mc_done = 1'b0;
    if (tc_done_in == 0) tc_done = 1'b1;
    if (tc_done_in >= 0) tc_done_in--;
    if (mc_done_in == 0) mc_done = 1'b1;
    if (mc_done_in >= 0) mc_done_in--;

    tc_ready = chance(ready_pct);
    if (tc_valid && tc_ready) begin
      if (tc_done_in >= 0) $fatal(1, "tile cache maintenance overlaps the previous one");
      tc_log.push_back(int'({tc_op.op, tc_op.plane}));
      if (tc_done_at_once) begin
        tc_done = 1'b1;
        tc_at_once_count++;
      end else begin
        tc_done_in = $urandom_range(20, 1);
      end
    end
    mc_ready = chance(ready_pct);
    if (mc_valid && mc_ready) begin
      if (mc_done_in >= 0) $fatal(1, "metadata cache maintenance overlaps the previous one");
      if (tc_done_in >= 0) $fatal(1, "metadata maintenance before the tile cache finished");
      mc_log.push_back(int'(mc_op));
      if (mc_done_at_once) begin
        mc_done = 1'b1;
        mc_at_once_count++;
      end else begin
        mc_done_in = $urandom_range(20, 1);
      end
    end
    upd_ready = chance(ready_pct);
    if (upd_valid && upd_ready) upd_log.push_back(upd);
    dec_in_gate  = chance(ready_pct);
    dec_out_gate = chance(ready_pct);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cyc++;
      mem_cycle();
      cache_cycle();
      if (cyc > MaxCycles) $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  // ===========================================================================
  // COMMANDS AND CHECKS
  // ===========================================================================
  int tiles_x, tiles_y, layers, samples;
  bit d32f;

  function automatic int tile_count();
    return tiles_x * tiles_y * layers;
  endfunction

  task automatic run(clr_cmd_t command, output longint cycles);
    longint start;
    tc_log.delete();
    mc_log.delete();
    upd_log.delete();
    rd_beat_count    = 0;
    tile_beat_count  = 0;
    tile_burst_count = 0;
    failed_tile      = -1;
    wr_beat_count    = 0;
    run_op           = command.op;
    run_meta         = new[tile_count()];
    foreach (run_meta[t]) for (int i = 0; i < 8; i++) run_meta[t][8*i+:8] = mem[MetaBase+8*t+i];
    @(negedge clk);
    cmd = command;
    cmd_valid = 1'b1;
    start = cyc;
    while (!cmd_ready) @(negedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (cmd_valid) $fatal(1, "command still offered");
      // A hang ends with $finish, so the run still writes its coverage
      if (run_limit > 0 && cyc - start > run_limit) begin
        $display("TEST FAILED: command %s, no done after %0d cycles", command.op.name(),
                 run_limit);
        $finish;
      end
    end
    cycles = cyc - start;
    if (wr_responses != wr_requests || rsp_due.size() != 0 || wr_pend.size() != 0) begin
      $fatal(1, "done before every write was answered");
    end
    if (rd_pend.size() != 0) $fatal(1, "done with reads outstanding");
    if (command.op == CLR_OP_RESUMMARIZE || command.op == CLR_OP_DECOMPRESS) begin
      int beats = tile_beats_needed(
          int'(command.layer), command.op == CLR_OP_DECOMPRESS ? err_beat : -1
      );
      if (tile_beat_count != beats)
        $fatal(
            1, "%s read %0d tile beats, expected %0d", command.op.name(), tile_beat_count, beats
        );
    end
    if (tc_done_in >= 0 || mc_done_in >= 0) $fatal(1, "done before maintenance finished");
    @(negedge clk);
    if (!idle) $fatal(1, "not idle after done");
  endtask

  task automatic expect_ops(int tc[$], int mc[$], string name);
    if (tc_log != tc) $fatal(1, "%s: tile cache maintenance %p, expected %p", name, tc_log, tc);
    if (mc_log != mc) $fatal(1, "%s: metadata maintenance %p, expected %p", name, mc_log, mc);
  endtask

  task automatic compare_memory(string name);
    int diffs = 0;
    foreach (expected[addr]) begin
      if (!mem.exists(addr) || mem[addr] != expected[addr]) begin
        if (diffs < 8)
          $display("%s: byte %h is %h, expected %h", name, addr, mem[addr], expected[addr]);
        diffs++;
      end
    end
    foreach (mem[addr]) if (!expected.exists(addr)) diffs++;
    if (diffs != 0) $fatal(1, "%s: %0d bytes differ", name, diffs);
  endtask

  // A tile whose read failed takes the bounds 000000 to FFFFFF. In a
  // decompress its depth and stencil are left undefined, and a resummarize
  // leaves both surfaces as they are.
  task automatic model_failed_tile(int t, bit undefined);
    logic [63:0] entry;
    longint unsigned depth_addr = DepthBase + longint'(t) * samples * 256;
    longint unsigned stencil_addr = StencilBase + longint'(t) * samples * 64;
    if (undefined) begin
      for (int i = 0; i < samples * 256; i++) expected[depth_addr+i] = mem[depth_addr+i];
      for (int i = 0; i < samples * 64; i++) expected[stencil_addr+i] = mem[stencil_addr+i];
    end
    entry = read64(MetaBase + 8 * t);
    entry[47:0] = {24'hFFFFFF, 24'h000000};
    write64(MetaBase + 8 * t, entry);
  endtask

  // Random metadata entries, depth and stencil contents over every layer,
  // plus one spare line after the metadata surface.
  task automatic init_surface();
    int count = tile_count();
    mem.delete();
    for (int t = 0; t < count + 8; t++) begin
      logic [63:0] entry = {$urandom(), $urandom()};
      entry[63:57] = '0;
      for (int i = 0; i < 8; i++) mem[MetaBase+8*t+i] = entry[8*i+:8];
    end
    fill_bytes(DepthBase, count * samples * 256);
    fill_bytes(StencilBase, count * samples * 64);
  endtask

  // Tiles of a layer with a QUARTER or HALF block outside the failed metadata
  // beat. A decompress reads at least one burst for each.
  function automatic int compressed_tiles(int layer, int bad_beat);
    int first = layer * tiles_x * tiles_y;
    int count = 0;
    for (int t = first; t < first + tiles_x * tiles_y; t++) begin
      logic [63:0] entry = read64(MetaBase + 8 * t);
      bit compressed = 1'b0;
      if (t / 4 - first / 4 == bad_beat) continue;
      for (int s = 0; s < samples; s++)
      if (entry[48+2*s+:2] == BLK_QUARTER || entry[48+2*s+:2] == BLK_HALF) compressed = 1'b1;
      count += int'(compressed);
    end
    if (count == 0) $fatal(1, "layer %0d has no compressed tile", layer);
    return count;
  endfunction

  // Reference of a decompress of one layer. A failed metadata beat is written
  // back whole, so its entries of a neighbouring layer become failed entries.
  task automatic model_decompress(int layer, logic [31:0] depth_clear, logic [7:0] stencil_clear,
                                  int bad_beat);
    int first = layer * tiles_x * tiles_y;
    int first_beat = first / 4;
    if (bad_beat >= 0) begin
      for (int t = 4 * (first_beat + bad_beat); t < 4 * (first_beat + bad_beat) + 4; t++) begin
        if (t < tile_count() && (t < first || t >= first + tiles_x * tiles_y))
          write64(MetaBase + 8 * t, {7'd0, 1'b1, 8'h00, 24'hFFFFFF, 24'h000000});
      end
    end
    for (int t = first; t < first + tiles_x * tiles_y; t++) begin
      logic [63:0] entry = read64(MetaBase + 8 * t);
      if (t / 4 - first_beat == bad_beat) entry = {7'd0, 1'b1, 8'h00, 24'hFFFFFF, 24'h000000};
      for (int s = 0; s < samples; s++) begin
        if (t / 4 - first_beat != bad_beat &&
            (entry[48+2*s+:2] == BLK_QUARTER || entry[48+2*s+:2] == BLK_HALF)) begin
          logic [31:0] z[64];
          longint unsigned tile_addr = DepthBase + longint'(t) * samples * 256;
          block_orders(t, s, entry[48+2*s+:2], d32f, z);
          for (int p = 0; p < 64; p++) begin
            logic [31:0] w = depth_from_order(z[p], d32f ? FMT_D32F : FMT_D24);
            for (int i = 0; i < 4; i++)
            expected[tile_addr+((p/16)*samples+s)*64+(p%16)*4+i] = w[8*i+:8];
          end
          entry[48+2*s+:2] = 2'd3;
        end
        if (entry[48+2*s+:2] == 2'd0) begin
          for (int k = 0; k < 4; k++) begin
            longint unsigned chunk = DepthBase + longint'(t) * samples * 256 + (k * samples + s) * 64;
            for (int i = 0; i < 64; i++) expected[chunk+i] = depth_clear[8*(i%4)+:8];
          end
          entry[48+2*s+:2] = 2'd3;
        end
      end
      if (entry[56]) begin
        for (int i = 0; i < samples * 64; i++) begin
          expected[StencilBase+longint'(t)*samples*64+i] = stencil_clear;
        end
        entry[56] = 1'b0;
      end
      write64(MetaBase + 8 * t, entry);
    end
  endtask

  // Reference of a resummarize of one layer: bounds from the exact contents
  task automatic model_resummarize(int layer, logic [31:0] depth_clear);
    int first = layer * tiles_x * tiles_y;
    for (int t = first; t < first + tiles_x * tiles_y; t++) begin
      logic [63:0] entry = read64(MetaBase + 8 * t);
      logic [31:0] lo = '1, hi = '0;
      for (int s = 0; s < samples; s++) begin
        logic [31:0] z[64];
        if (entry[48+2*s+:2] == BLK_CLEARED) begin
          for (int p = 0; p < 64; p++) z[p] = depth_order(depth_clear, d32f ? FMT_D32F : FMT_D24);
        end else begin
          block_orders(t, s, entry[48+2*s+:2], d32f, z);
        end
        for (int p = 0; p < 64; p++) begin
          if (z[p] < lo) lo = z[p];
          if (z[p] > hi) hi = z[p];
        end
      end
      entry[23:0]  = d32f ? lo[31:8] : lo[23:0];
      entry[47:24] = d32f ? hi[31:8] : hi[23:0];
      write64(MetaBase + 8 * t, entry);
    end
  endtask

  task automatic set_surface(int width, int height, int layer_count, msaa_e msaa, bit float_format);
    tiles_x = (width + 7) / 8;
    tiles_y = (height + 7) / 8;
    layers = layer_count;
    samples = 1 << msaa;
    d32f = float_format;
    surface = '0;
    surface.valid = 1'b1;
    surface.depth_base = AddrWidth'(DepthBase);
    surface.stencil_base = AddrWidth'(StencilBase);
    surface.meta_base = AddrWidth'(MetaBase);
    surface.width = DimWidth'(width);
    surface.height = DimWidth'(height);
    surface.tiles_x = (TileCoordWidth + 1)'(tiles_x);
    surface.tiles_y = (TileCoordWidth + 1)'(tiles_y);
    surface.layers = (LayerWidth + 1)'(layers);
    surface.fmt = float_format ? FMT_D32F : FMT_D24;
    surface.msaa = msaa;
    surface.depth_clear = float_format ? 32'h3F80_0000 : 32'h00FF_FFFF;
    surface.stencil_clear = 8'h5C;
  endtask

  task automatic run_config(int width, int height, int layer_count, msaa_e msaa, bit float_format);
    clr_cmd_t command;
    longint cycles;
    logic [31:0] value;
    logic [23:0] bound;
    int count;
    int layer;
    int first_beat;
    int layer_beats;

    set_surface(width, height, layer_count, msaa, float_format);
    count = tile_count();
    layer = layer_count / 2;
    $display("surface %0dx%0d, %0d layers, %0dx, %s: %0d tiles", width, height, layer_count,
             samples, float_format ? "D32F" : "D24", count);
    init_surface();
    expected = mem;

    // Flush and surface switch touch no memory
    command = '0;
    command.op = CLR_OP_FLUSH;
    run(command, cycles);
    expect_ops('{int'({MAINT_FLUSH, PLANE_BOTH})}, '{int'(MAINT_FLUSH)}, "flush");
    compare_memory("flush");
    command.op = CLR_OP_SURFACE;
    run(command, cycles);
    expect_ops('{int'({MAINT_FLUSH_INV, PLANE_BOTH})}, '{int'(MAINT_FLUSH_INV)}, "surface");
    compare_memory("surface");

    // Resummarize of the middle layer over every block state
    model_resummarize(layer, surface.depth_clear);
    command = '0;
    command.op = CLR_OP_RESUMMARIZE;
    command.layer = LayerWidth'(layer);
    run(command, cycles);
    expect_ops('{int'({MAINT_FLUSH_INV, PLANE_BOTH})}, '{int'(MAINT_FLUSH_INV)}, "resummarize");
    compare_memory("resummarize");
    $display("  resummarize of a layer: %0d cycles, %0d tile read beats", cycles, tile_beat_count);

    // Again, with every beat of one tile read failing. Memory is unchanged,
    // so the worker issues the same bursts.
    if (tile_burst_count == 0) $fatal(1, "resummarize read no tile");
    tile_err_burst = $urandom_range(tile_burst_count - 1);
    tile_err_all   = 1'b1;
    model_resummarize(layer, surface.depth_clear);
    run(command, cycles);
    tile_err_burst = -1;
    if (failed_tile < 0) $fatal(1, "resummarize: the failing tile read was not issued");
    model_failed_tile(failed_tile, 1'b0);
    expect_ops('{int'({MAINT_FLUSH_INV, PLANE_BOTH})}, '{int'(MAINT_FLUSH_INV)},
               "resummarize with a failed read");
    compare_memory("resummarize with a failed read");
    $display("  resummarize with tile %0d failing: %0d cycles", failed_tile, cycles);

    // Decompress of the middle layer, with one metadata beat and one beat of
    // a tile read failing
    first_beat = (layer * tiles_x * tiles_y) / 4;
    layer_beats = ((layer + 1) * tiles_x * tiles_y - 1) / 4 - first_beat + 1;
    err_beat = $urandom_range(layer_beats - 1);
    tile_err_burst = $urandom_range(compressed_tiles(layer, err_beat) - 1);
    tile_err_all = 1'b0;
    model_decompress(layer, surface.depth_clear, surface.stencil_clear, err_beat);
    command = '0;
    command.op = CLR_OP_DECOMPRESS;
    command.layer = LayerWidth'(layer);
    run(command, cycles);
    err_beat = -1;
    tile_err_burst = -1;
    if (failed_tile < 0) $fatal(1, "decompress: the failing tile read was not issued");
    model_failed_tile(failed_tile, 1'b1);
    expect_ops('{int'({MAINT_FLUSH_INV, PLANE_BOTH})}, '{int'(MAINT_FLUSH_INV)}, "decompress");
    compare_memory("decompress");
    $display("  decompress with tile %0d failing", failed_tile);
    if (rd_beat_count != layer_beats)
      $fatal(1, "decompress read %0d beats, expected %0d", rd_beat_count, layer_beats);

    // Clear of both planes writes every entry
    value = float_format ? 32'h3E80_0000 : 32'h0012_3456;
    bound = bound_of(value, float_format);
    for (int t = 0; t < count; t++) write64(MetaBase + 8 * t, {7'd0, 1'b1, 8'h00, bound, bound});
    command = '0;
    command.op = CLR_OP_CLEAR;
    command.plane = PLANE_BOTH;
    command.depth_value = value;
    command.stencil_value = 8'hA1;
    run(command, cycles);
    expect_ops('{int'({MAINT_INVALIDATE, PLANE_BOTH})}, '{int'(MAINT_INVALIDATE)}, "clear");
    compare_memory("clear");
    $display("  clear of %0d entries: %0d cycles, %0d write beats", count, cycles, wr_beat_count);

    // Decompress of a fully cleared layer writes the whole layer
    surface.depth_clear   = value;
    surface.stencil_clear = 8'hA1;
    model_decompress(layer, value, 8'hA1, -1);
    command = '0;
    command.op = CLR_OP_DECOMPRESS;
    command.layer = LayerWidth'(layer);
    run(command, cycles);
    compare_memory("decompress cleared");
    $display("  decompress of a cleared layer: %0d cycles, %0d write beats", cycles, wr_beat_count);

    // Clears of one plane go through the metadata cache
    for (int plane = 1; plane <= 2; plane++) begin
      command = '0;
      command.op = CLR_OP_CLEAR;
      command.plane = plane_e'(plane);
      command.depth_value = value;
      run(command, cycles);
      expect_ops('{int'({MAINT_INVALIDATE, plane_e'(plane)})}, '{}, "plane clear");
      compare_memory("plane clear");
      if (upd_log.size() != count) $fatal(1, "%0d updates, expected %0d", upd_log.size(), count);
      foreach (upd_log[t]) begin
        if (upd_log[t].tile_index != tile_index_t'(t))
          $fatal(1, "update %0d has tile %0d", t, upd_log[t].tile_index);
        if (plane == 1 && (upd_log[t].op != MUPD_CLR_DEPTH || upd_log[t].zmin != bound || upd_log[t].zmax != bound)) begin
          $fatal(1, "depth clear update %p", upd_log[t]);
        end
        if (plane == 2 && upd_log[t].op != MUPD_CLR_STENC)
          $fatal(1, "stencil clear update %p", upd_log[t]);
      end
    end
  endtask

  // Tiles whose stored blocks leave holes in their chunk rows, in turn: blocks
  // 0, 1 and 3 QUARTER with block 2 CLEARED, blocks 0 and 2 RAW with blocks 1
  // and 3 QUARTER, blocks 1 and 3 HALF with blocks 0 and 2 RAW, and random
  // states. Resummarize reads the stored blocks of layer 0 and decompress the
  // QUARTER and HALF blocks of layer 1.
  task automatic run_chunk_config(bit float_format);
    clr_cmd_t command;
    longint   cycles;
    set_surface(64, 64, 2, MSAA_4X, float_format);
    $display("surface 64x64, 2 layers, 4x, %s: holes in the chunk rows",
             float_format ? "D32F" : "D24");
    init_surface();
    for (int t = 0; t < tile_count(); t++) begin
      logic [7:0] states;
      case (t % 4)
        0: states = {BLK_QUARTER, BLK_CLEARED, BLK_QUARTER, BLK_QUARTER};
        1: states = {BLK_QUARTER, BLK_RAW, BLK_QUARTER, BLK_RAW};
        2: states = {BLK_HALF, BLK_RAW, BLK_HALF, BLK_RAW};
        default: states = 8'($urandom);
      endcase
      mem[MetaBase+8*t+6] = states;
    end
    expected = mem;

    model_resummarize(0, surface.depth_clear);
    command = '0;
    command.op = CLR_OP_RESUMMARIZE;
    command.layer = LayerWidth'(0);
    run(command, cycles);
    expect_ops('{int'({MAINT_FLUSH_INV, PLANE_BOTH})}, '{int'(MAINT_FLUSH_INV)}, "resummarize");
    compare_memory("resummarize");
    $display("  resummarize of a layer: %0d cycles, %0d tile read bursts, %0d beats", cycles,
             tile_burst_count, tile_beat_count);

    model_decompress(1, surface.depth_clear, surface.stencil_clear, -1);
    command = '0;
    command.op = CLR_OP_DECOMPRESS;
    command.layer = LayerWidth'(1);
    run(command, cycles);
    expect_ops('{int'({MAINT_FLUSH_INV, PLANE_BOTH})}, '{int'(MAINT_FLUSH_INV)}, "decompress");
    compare_memory("decompress");
    $display("  decompress of a layer: %0d cycles, %0d tile read bursts, %0d beats", cycles,
             tile_burst_count, tile_beat_count);
  endtask

  // One phase alone, chosen by +PHASE. Each runs every command on a small
  // surface with a cache that pulses done in the clock of the handshake.
  task automatic focus_phase(string name);
    ready_pct = 70;
    lat_max = 40;
    run_limit = 20000;
    case (name)
      "tile_done_at_once": begin
        tc_done_at_once = 1'b1;
        run_config(37, 21, 3, MSAA_4X, 1'b1);
        if (tc_at_once_count == 0) $fatal(1, "no tile cache done in the handshake clock");
      end
      "meta_done_at_once": begin
        mc_done_at_once = 1'b1;
        run_config(37, 21, 3, MSAA_4X, 1'b1);
        if (mc_at_once_count == 0) $fatal(1, "no metadata cache done in the handshake clock");
      end
      "chunk_reads": begin
        run_chunk_config(1'b0);
        run_chunk_config(1'b1);
      end
      default: $fatal(1, "unknown phase %s", name);
    endcase
  endtask

  string phase;

  initial begin
    void'($urandom(Seed));
    cmd_valid = 1'b0;
    cmd = '0;
    surface = '0;
    tc_ready = 1'b0;
    mc_ready = 1'b0;
    upd_ready = 1'b0;
    tc_done = 1'b0;
    mc_done = 1'b0;
    rd_req_ready = 1'b0;
    rd_valid = 1'b0;
    rd_data = '0;
    wr_req_ready = 1'b0;
    wr_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if ($value$plusargs("PHASE=%s", phase)) begin
      focus_phase(phase);
      $display("%0d cycles in all", cyc);
      $display("TEST PASSED");
      $finish;
    end

    // Backpressure and latency on every port
    ready_pct = 70;
    lat_max = 40;
    run_config(37, 21, 3, MSAA_4X, 1'b1);
    run_config(100, 9, 2, MSAA_1X, 1'b0);
    run_config(64, 64, 2, MSAA_2X, 1'b1);
    run_config(8, 4096, 1, MSAA_1X, 1'b0);  // 512 tile rows

    // Free-running memory for the write rate of a clear
    ready_pct = 100;
    lat_max   = 60;
    run_config(256, 256, 2, MSAA_4X, 1'b0);

    $display("%0d cycles in all", cyc);
    $display("TEST PASSED");
    $finish;
  end

endmodule
