// Unit testbench of the tile cache against memory, metadata and datapath models.
`timescale 1ns / 1ps

module tb_cz_tile_cache;
  import cz_pkg::*;
  import cz_model_pkg::*;

  localparam int MaxTiles = 512;
  localparam int MaxActive = 40;
  localparam int WatchdogCycles = 20000;
  localparam longint DepthBase0 = 64'h10_0000_0000;
  localparam longint StenBase0 = 64'h20_0000_0000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  surface_t surface;

  logic rsv_valid, rsv_ready;
  rsv_req_t rsv;
  logic rsvd_valid, rsvd_ready;
  rsv_done_t rsvd;
  hist_stamp_t hist_stamp, hist_limit, hist_lookups;
  logic rd_valid, rd_ready;
  tc_addr_t rd_addr;
  logic rd_data_valid;
  tc_word_t rd_data;
  logic wr_valid;
  tc_addr_t wr_addr;
  tc_word_t wr_data;
  logic wr_stencil;
  logic release_valid;
  slot_t release_slot;
  logic evict_valid, evict_ready;
  meta_upd_t evict;
  logic maint_valid, maint_ready;
  tc_maint_t maint;
  logic maint_done;
  logic mem_rd_req_valid, mem_rd_req_ready;
  mem_req_t mem_rd_req;
  logic mem_rd_valid, mem_rd_ready;
  mem_rdata_t mem_rd;
  logic mem_wr_req_valid, mem_wr_req_ready;
  mem_req_t mem_wr_req;
  logic mem_wr_valid, mem_wr_ready;
  mem_wdata_t mem_wr;
  logic mem_wr_rsp_valid, mem_wr_rsp_ready;
  mem_wrsp_t mem_wr_rsp;
  logic [7:0] bank_ce;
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

  cz_tile_cache dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .surface_i         (surface),
      .rsv_valid_i       (rsv_valid),
      .rsv_ready_o       (rsv_ready),
      .rsv_i             (rsv),
      .rsvd_valid_o      (rsvd_valid),
      .rsvd_ready_i      (rsvd_ready),
      .rsvd_o            (rsvd),
      .hist_stamp_o      (hist_stamp),
      .hist_limit_o      (hist_limit),
      .hist_lookups_i    (hist_lookups),
      .rd_valid_i        (rd_valid),
      .rd_ready_o        (rd_ready),
      .rd_addr_i         (rd_addr),
      .rd_data_valid_o   (rd_data_valid),
      .rd_data_o         (rd_data),
      .wr_valid_i        (wr_valid),
      .wr_addr_i         (wr_addr),
      .wr_data_i         (wr_data),
      .wr_stencil_i      (wr_stencil),
      .release_valid_i   (release_valid),
      .release_slot_i    (release_slot),
      .evict_valid_o     (evict_valid),
      .evict_ready_i     (evict_ready),
      .evict_o           (evict),
      .maint_valid_i     (maint_valid),
      .maint_ready_o     (maint_ready),
      .maint_i           (maint),
      .maint_done_o      (maint_done),
      .mem_rd_req_valid_o(mem_rd_req_valid),
      .mem_rd_req_ready_i(mem_rd_req_ready),
      .mem_rd_req_o      (mem_rd_req),
      .mem_rd_valid_i    (mem_rd_valid),
      .mem_rd_ready_o    (mem_rd_ready),
      .mem_rd_i          (mem_rd),
      .mem_wr_req_valid_o(mem_wr_req_valid),
      .mem_wr_req_ready_i(mem_wr_req_ready),
      .mem_wr_req_o      (mem_wr_req),
      .mem_wr_valid_o    (mem_wr_valid),
      .mem_wr_ready_i    (mem_wr_ready),
      .mem_wr_o          (mem_wr),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid),
      .mem_wr_rsp_ready_o(mem_wr_rsp_ready),
      .mem_wr_rsp_i      (mem_wr_rsp),
      .dec_req_valid_i   (dec_req_valid),
      .dec_req_ready_o   (dec_req_ready),
      .dec_req_state_i   (dec_req_state),
      .dec_req_data_i    (dec_req_data),
      .dec_req_tag_i     (dec_req_tag),
      .dec_res_valid_o   (dec_res_valid),
      .dec_res_ready_i   (dec_res_ready),
      .dec_res_block_o   (dec_res_block),
      .dec_res_min_o     (dec_res_min),
      .dec_res_max_o     (dec_res_max),
      .dec_res_tag_o     (dec_res_tag),
      .bank_ce_o         (bank_ce),
      .idle_o            (idle)
  );

  // ===========================================================================
  // TEST STATE
  // ===========================================================================
  int cyc = 0;
  // Loop bounds kept in variables so the simulator does not unroll the models
  int n4 = 4;
  int n32 = 32;
  int n64 = 64;
  int last_progress = 0;
  int errors = 0;
  int checks = 0;

  // Surface
  int m = 4;
  int lg = 2;
  int slots = 64;
  int tiles = 80;
  bit d32f = 1'b1;
  longint dbase, sbase;
  logic [31:0] dclear;
  logic [7:0] sclear;

  // Reference image and metadata
  logic [31:0] ref_d[MaxTiles][4][64];
  logic [7:0] ref_s[MaxTiles][4][64];
  bit def_d[MaxTiles][4][64];
  bit def_s[MaxTiles][4][64];
  bit soft_d[MaxTiles][4][64];  // undefined after a failed fill, need not be overwritten
  bit soft_s[MaxTiles][4][64];
  bit [1:0] mstate[MaxTiles][4];
  bit mscl[MaxTiles];
  bit err_blk[MaxTiles][4];
  bit err_sten[MaxTiles];
  logic [7:0] mem[longint];
  int chunk_beats[MaxTiles][4][4];  // depth beats read per tile, chunk row and block
  bit [3:0] nofill_of[MaxTiles];  // no-fill blocks of the tile's last reservation

  // Knobs
  int p_reject = 10;
  int p_eod = 5;
  int p_stencil = 50;
  int p_nofill = 15;
  bit nofill_holes = 1'b0;  // any set of blocks skips its fill, not only a prefix
  int p_err = 2;
  int p_nowrite = 25;
  int p_plane = 40;  // reservations whose writes put every lane on the tile's plane
  int rd_lat_min = 5;
  int rd_lat_max = 60;
  int rdy_pct = 85;
  int wr_rdy_pct = 85;
  int hot = 0;
  int pk_min = 1;
  int pk_extra = 0;
  bit gen_on = 1'b0;
  int gen_left = 0;
  bit seq_tiles = 1'b0;
  int seq_next = 0;
  int trace_until = 0;
  bit in_order = 1'b0;
  longint ev_wait = 0;
  longint ev_fwd = 0;
  longint ev_second = 0;
  longint ev_upgrade = 0;
  longint ev_dirty_victim = 0;
  longint ev_hit = 0;
  longint ev_alloc = 0;
  bit trace_alloc = 1'b0;
  longint ev_partial = 0;
  longint ev_history = 0;
  longint ev_gather_wait = 0;
  longint ev_buffer_stall = 0;
  bit rsv_taken = 1'b0;

  // Counters
  longint n_reads = 0;
  longint n_fill_beats = 0;
  longint n_wb_beats = 0;
  longint n_evicts = 0;
  longint n_rsv = 0;
  longint n_errs = 0;
  longint n_nofill = 0;
  longint n_maint = 0;
  longint n_bounds = 0;
  longint n_partial_updates = 0;  // updates that write some blocks but not all
  longint n_depth_bursts = 0;
  longint n_setup[4] = '{0, 0, 0, 0};
  longint n_state[4] = '{0, 0, 0, 0};

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic void fail(string msg);
    errors++;
    $fatal(1, "[%0d] %s", cyc, msg);
  endfunction

  // Tile pixel and sample of lane i in packet slot p, from the packet layout
  function automatic void lane_pos(int p, int i, output int x, output int y, output int s);
    int q, r, piq, lx, ly;
    q   = i / (4 * m);
    r   = i % (4 * m);
    piq = r / m;
    s   = r % m;
    if (m == 4) begin
      lx = 2 * q + piq % 2;
      ly = piq / 2;
      x  = 4 * (p % 2) + lx;
      y  = 2 * (p / 2) + ly;
    end else if (m == 2) begin
      x = 2 * q + piq % 2;
      y = 2 * p + piq / 2;
    end else begin
      x = 2 * (q % 4) + piq % 2;
      y = 4 * p + 2 * (q / 4) + piq / 2;
    end
  endfunction

  function automatic longint depth_addr(int t, int s, int x, int y);
    int k;
    k = y / 2;
    return dbase + longint'(t) * m * 256 + (k * m + s) * 64 + ((y % 2) * 8 + x) * 4;
  endfunction

  function automatic longint sten_addr(int t, int s, int x, int y);
    return sbase + longint'(t) * m * 64 + s * 64 + y * 8 + x;
  endfunction

  function automatic longint chunk_addr(int t, int s, int k);
    return dbase + longint'(t) * m * 256 + (k * m + s) * 64;
  endfunction

  function automatic int chunks_of(bit [1:0] state);
    return (state == BLK_QUARTER) ? 1 : (state == BLK_HALF) ? 2 : (state == BLK_RAW) ? 4 : 0;
  endfunction

  function automatic logic [31:0] order_of(logic [31:0] v);
    return depth_order(v, d32f ? FMT_D32F : FMT_D24);
  endfunction

  function automatic logic [31:0] from_order(logic [31:0] v);
    return depth_from_order(v, d32f ? FMT_D32F : FMT_D24);
  endfunction

  // One plane per tile and block, so that blocks written whole compress
  function automatic logic [31:0] plane_depth(int t, int s, int x, int y);
    logic [31:0] base;
    base = d32f ? 32'h9000_0000 + 32'(t) * 32'h1_0000 : 32'h20_0000 + 32'(t) * 32'h1000;
    return from_order(base + 32'(((t % 7) * 100 - 300) * x + ((t % 5) * 50 - 100) * y + 3 * s));
  endfunction

  function automatic logic [7:0] mem_byte(longint a);
    if (!mem.exists(a)) mem[a] = 8'($urandom);
    return mem[a];
  endfunction

  function automatic logic [31:0] mem_word(longint a);
    return {mem_byte(a + 3), mem_byte(a + 2), mem_byte(a + 1), mem_byte(a)};
  endfunction

  function automatic void mem_set_word(longint a, logic [31:0] v);
    for (int b = 0; b < n4; b++) mem[a+b] = v[8*b+:8];
  endfunction

  function automatic logic [31:0] rand_depth();
    if (d32f) return {1'b0, 8'($urandom_range(0, 254)), 23'($urandom)};
    return {8'h00, 24'($urandom)};
  endfunction

  function automatic int num_slots_of(int mm);
    return 64 * (4 / mm);
  endfunction

  // ===========================================================================
  // PHASE SETUP
  // ===========================================================================
  cz_ddpcm_model codec = new(8, 32);

  // A block of one plane (kind 0), of two planes split by an edge (kind 1) or
  // of random samples (kind 2), stored in the state the reference encoder picks
  function automatic void store_block(int t, int s, int kind);
    cz_ddpcm_model::value_t block [];
    cz_ddpcm_model::image_t image;
    cz_ddpcm_model::value_t lo, hi;
    blk_state_e state;
    logic [31:0] base, base2;
    int dx, dy, dx2, dy2;
    block = new[64];
    base = d32f ? 32'h9000_0000 + 32'($urandom_range(0, 32'h5000_0000)) :
        32'($urandom_range(32'h10_0000, 32'hD0_0000));
    base2 = base + 32'($urandom_range(0, 32'h8_0000));
    dx = $urandom_range(0, 4000) - 2000;
    dy = $urandom_range(0, 4000) - 2000;
    dx2 = $urandom_range(0, 400) - 200;
    dy2 = $urandom_range(0, 400) - 200;
    for (int i = 0; i < n64; i++) begin
      int x, y;
      x = i % 8;
      y = i / 8;
      if (kind == 2) block[i] = order_of(rand_depth());
      else if (kind == 1 && x + y > 6) block[i] = base2 + 32'(dx2 * x + dy2 * y);
      else block[i] = base + 32'(dx * x + dy * y);
      ref_d[t][s][i] = from_order(block[i]);
    end
    codec.encode(block, state, image, lo, hi);
    mstate[t][s] = state;
    n_setup[state]++;
    // A RAW image holds orders, memory the stored words
    if (state == BLK_RAW) begin
      for (int i = 0; i < n64; i++) mem_set_word(depth_addr(t, s, i % 8, i / 8), ref_d[t][s][i]);
    end else begin
      for (int b = 0; b < chunks_of(state) * 64; b++)
      mem[chunk_addr(t, s, b/64)+b%64] = image[8*b+:8];
    end
  endfunction
  function automatic void setup_surface(int mm, bit is_f, int n_tiles, int phase);
    m = mm;
    lg = (mm == 4) ? 2 : (mm == 2) ? 1 : 0;
    slots = num_slots_of(mm);
    tiles = n_tiles;
    d32f = is_f;
    dbase = DepthBase0 + longint'(phase) * 64'h1000_0000;
    sbase = StenBase0 + longint'(phase) * 64'h1000_0000;
    dclear = rand_depth();
    sclear = 8'($urandom);
    surface = '0;
    surface.valid = 1'b1;
    surface.depth_base = addr_t'(dbase);
    surface.stencil_base = addr_t'(sbase);
    surface.fmt = is_f ? FMT_D32F : FMT_D24;
    surface.msaa = msaa_e'(lg);
    surface.depth_clear = dclear;
    surface.stencil_clear = sclear;
    for (int t = 0; t < tiles; t++) begin
      mscl[t] = ($urandom_range(0, 1) == 1);
      err_sten[t] = 1'b0;
      for (int s = 0; s < n4; s++) begin
        mstate[t][s]  = ($urandom_range(0, 2) == 0) ? BLK_CLEARED : BLK_RAW;
        err_blk[t][s] = 1'b0;
        if (s < m && mstate[t][s] == BLK_RAW) store_block(t, s, $urandom_range(0, 2));
        for (int i = 0; i < n64; i++) begin
          int x, y;
          x = i % 8;
          y = i / 8;
          def_d[t][s][i] = 1'b1;
          def_s[t][s][i] = 1'b1;
          soft_d[t][s][i] = 1'b0;
          soft_s[t][s][i] = 1'b0;
          if (s >= m || mstate[t][s] == BLK_CLEARED) ref_d[t][s][i] = dclear;
          if (s < m && !mscl[t]) begin
            ref_s[t][s][i] = 8'($urandom);
            mem[sten_addr(t, s, x, y)] = ref_s[t][s][i];
          end else begin
            ref_s[t][s][i] = sclear;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // RESERVATIONS AND DATAPATH
  // ===========================================================================
  class rsv_c;
    int tile;
    int slot;
    bit sten;
    bit [3:0] nofill;
    bit plane;  // writes put every lane on the tile's plane
    int pkts[$];
    int outstanding;
  endclass

  typedef struct {
    int tile;
    bit pass;
    bit sten;
    bit [3:0] nofill;
  } exp_rsv_t;

  class rd_c;
    rsv_c r;
    int   pkt;
    int   issue;
  endclass

  class wr_c;
    rsv_c r;
    int pkt;
    tc_word_t data;
  endclass

  exp_rsv_t exp_q[$];
  rsv_c active[$];
  rd_c rd_q[$];
  rd_c rd_hold;
  wr_c wr_next[$];
  int rel_q[$];
  int inflight[int];
  int pinned_tile[int];  // slot -> tile
  int pin_count[int];  // slot -> references seen by the testbench

  function automatic rsv_req_t make_rsv(output exp_rsv_t e);
    rsv_req_t q;
    int t;
    q = '0;
    if (seq_tiles) begin
      t = seq_next;
      seq_next = (seq_next + 1) % tiles;
    end else if (hot > 0 && $urandom_range(0, 99) < 50) begin
      t = $urandom_range(0, hot - 1);
    end else begin
      t = $urandom_range(0, tiles - 1);
    end
    q.tc.tile_index = tile_index_t'(t);
    q.tc.tile.layer = '0;
    q.answer = HIZ_FINE;
    e.tile = t;
    e.pass = 1'b0;
    e.nofill = '0;
    e.sten = 1'b0;
    if ($urandom_range(0, 99) < p_eod) begin
      q.tc.tile.end_of_draw = 1'b1;
      e.pass = 1'b1;
    end else if ($urandom_range(0, 99) < p_reject) begin
      q.answer = HIZ_REJECT;
      e.pass   = 1'b1;
    end
    q.entry.zmin = '0;
    q.entry.zmax = 24'($urandom);
    q.entry.stencil_cleared = mscl[t];
    for (int s = 0; s < n4; s++) q.entry.state[s] = mstate[t][s];
    q.use_stencil = ($urandom_range(0, 99) < p_stencil);
    e.sten = q.use_stencil;
    if (!e.pass && $urandom_range(0, 99) < p_nofill) begin
      if (nofill_holes) begin
        e.nofill = 4'($urandom_range(1, (1 << m) - 1));
      end else begin
        int j;
        j = $urandom_range(0, m - 1);
        for (int s = 0; s <= j; s++) e.nofill[s] = 1'b1;
      end
      q.answer = HIZ_ACCEPT;
    end
    q.no_fill = e.nofill;
    nofill_of[t] = e.nofill;
    return q;
  endfunction

  function automatic void on_rsvd();
    exp_rsv_t e;
    rsv_c r;
    int b;
    if (exp_q.size() == 0) fail("unexpected rsvd");
    e = exp_q.pop_front();
    if (rsvd.req.tc.tile_index != tile_index_t'(e.tile)) fail("rsvd out of order");
    if (e.pass) return;
    if (int'(rsvd.slot) >= slots) fail($sformatf("slot %0d out of range", rsvd.slot));
    if (pin_count.exists(int'(rsvd.slot)) && pin_count[int'(rsvd.slot)] > 0) begin
      if (pinned_tile[int'(rsvd.slot)] != e.tile)
        fail($sformatf(
             "slot %0d given to tile %0d while pinned by %0d",
             rsvd.slot,
             e.tile,
             pinned_tile[int'(rsvd.slot)]
             ));
    end
    foreach (pinned_tile[sl]) begin
      if (pin_count[sl] > 0 && pinned_tile[sl] == e.tile && sl != int'(rsvd.slot))
        fail($sformatf("tile %0d in two slots", e.tile));
    end
    pinned_tile[int'(rsvd.slot)] = e.tile;
    if (!pin_count.exists(int'(rsvd.slot))) pin_count[int'(rsvd.slot)] = 0;
    pin_count[int'(rsvd.slot)]++;

    r = new;
    r.tile = e.tile;
    r.slot = int'(rsvd.slot);
    r.sten = e.sten;
    r.nofill = e.nofill;
    r.plane = ($urandom_range(0, 99) < p_plane);
    r.outstanding = 0;
    b = 2 * m;
    if (e.nofill != '0) begin
      int order[$];
      n_nofill++;
      for (int p = 0; p < b; p++) order.push_back(p);
      order.shuffle();
      foreach (order[i]) r.pkts.push_back(order[i]);
      for (int s = 0; s < m; s++) begin
        if (e.nofill[s]) begin
          for (int i = 0; i < n64; i++) begin
            def_d[e.tile][s][i]  = 1'b0;
            soft_d[e.tile][s][i] = 1'b0;
          end
        end
      end
    end
    for (int i = 0; i < pk_min + $urandom_range(0, pk_extra); i++)
    r.pkts.push_back($urandom_range(0, b - 1));
    active.push_back(r);
  endfunction

  // Choose the next read among active reservations
  function automatic void pick_read();
    int n;
    int start;
    n = active.size();
    if (n == 0) return;
    start = in_order ? 0 : $urandom_range(0, n - 1);
    for (int k = 0; k < n; k++) begin
      rsv_c r;
      int   key;
      r = active[(start+k)%n];
      if (r.pkts.size() == 0) continue;
      key = r.slot * 8 + r.pkts[0];
      if (inflight.exists(key) && inflight[key] > 0) continue;
      rd_hold = new;
      rd_hold.r = r;
      rd_hold.pkt = r.pkts.pop_front();
      r.outstanding++;
      inflight[key] = 1;
      return;
    end
  endfunction

  function automatic void check_read(rd_c rd);
    rsv_c r;
    tc_word_t w;
    bit write;
    r = rd.r;
    if (cyc != rd.issue + TcReadLatency)
      fail($sformatf("read data after %0d cycles", cyc - rd.issue));
    w = rd_data;
    write = ($urandom_range(0, 99) >= p_nowrite) || r.plane;
    for (int i = 0; i < n32; i++) begin
      int x, y, s, idx;
      lane_pos(rd.pkt, i, x, y, s);
      idx = y * 8 + x;
      if (def_d[r.tile][s][idx]) begin
        checks++;
        if (rd_data.depth[i] !== ref_d[r.tile][s][idx])
          fail($sformatf(
               "tile %0d slot %0d pkt %0d lane %0d depth %h expected %h",
               r.tile,
               r.slot,
               rd.pkt,
               i,
               rd_data.depth[i],
               ref_d[r.tile][s][idx]
               ));
      end else if (soft_d[r.tile][s][idx]) begin
        // Once read, a failed-fill sample must keep that value up to memory
        ref_d[r.tile][s][idx]  = rd_data.depth[i];
        def_d[r.tile][s][idx]  = 1'b1;
        soft_d[r.tile][s][idx] = 1'b0;
      end else begin
        write = 1'b1;
      end
      if (r.sten) begin
        if (def_s[r.tile][s][idx]) begin
          checks++;
          if (rd_data.stencil[i] !== ref_s[r.tile][s][idx])
            fail($sformatf(
                 "tile %0d pkt %0d lane %0d stencil %h expected %h",
                 r.tile,
                 rd.pkt,
                 i,
                 rd_data.stencil[i],
                 ref_s[r.tile][s][idx]
                 ));
        end else if (soft_s[r.tile][s][idx]) begin
          ref_s[r.tile][s][idx]  = rd_data.stencil[i];
          def_s[r.tile][s][idx]  = 1'b1;
          soft_s[r.tile][s][idx] = 1'b0;
        end else begin
          write = 1'b1;
        end
      end
    end
    if (!write) begin
      inflight[r.slot*8+rd.pkt] = 0;
      r.outstanding--;
      maybe_release(r);
      return;
    end
    for (int i = 0; i < n32; i++) begin
      int x, y, s, idx;
      lane_pos(rd.pkt, i, x, y, s);
      idx = y * 8 + x;
      if (r.plane) w.depth[i] = plane_depth(r.tile, s, x, y);
      else if ((!def_d[r.tile][s][idx] && !soft_d[r.tile][s][idx]) || $urandom_range(0, 1) == 1)
        w.depth[i] = rand_depth();
      if (r.sten && ((!def_s[r.tile][s][idx] && !soft_s[r.tile][s][idx]) || $urandom_range(
              0, 1
          ) == 1))
        w.stencil[i] = 8'($urandom);
    end
    begin
      wr_c wc;
      wc = new;
      wc.r = r;
      wc.pkt = rd.pkt;
      wc.data = w;
      wr_next.push_back(wc);
    end
  endfunction

  function automatic void maybe_release(rsv_c r);
    if (r.pkts.size() != 0 || r.outstanding != 0) return;
    foreach (active[i]) begin
      if (active[i] == r) begin
        active.delete(i);
        break;
      end
    end
    rel_q.push_back(r.slot);
  endfunction

  // Write presented this cycle: the reference follows it at once
  function automatic void apply_write(wr_c wc);
    rsv_c r;
    r = wc.r;
    for (int i = 0; i < n32; i++) begin
      int x, y, s, idx;
      lane_pos(wc.pkt, i, x, y, s);
      idx = y * 8 + x;
      ref_d[r.tile][s][idx] = wc.data.depth[i];
      def_d[r.tile][s][idx] = 1'b1;
      soft_d[r.tile][s][idx] = 1'b0;
      if (r.sten) begin
        ref_s[r.tile][s][idx]  = wc.data.stencil[i];
        def_s[r.tile][s][idx]  = 1'b1;
        soft_s[r.tile][s][idx] = 1'b0;
      end
    end
    inflight[r.slot*8+wc.pkt] = 0;
    r.outstanding--;
    maybe_release(r);
  endfunction

  // ===========================================================================
  // MEMORY MODEL
  // ===========================================================================
  typedef struct {
    longint addr;
    int len;
    int due;
    bit err;
  } mreq_t;

  mreq_t rreq_q[$];
  int rbeat = 0;
  mreq_t wreq_q[$];
  mem_wdata_t wbeat_q[$];
  int wbeat_n = 0;
  int wrsp_q[$];

  // A failed fill beat leaves its block undefined and must dirty it
  function automatic void note_read_error(longint a);
    if (a >= dbase && a < dbase + longint'(tiles) * m * 256) begin
      longint off;
      int t, c, s;
      off = a - dbase;
      t   = int'(off / (m * 256));
      c   = int'((off % (m * 256)) / 64);
      s   = c % m;
      if (mstate[t][s] != BLK_CLEARED) begin
        err_blk[t][s] = 1'b1;
        for (int i = 0; i < n64; i++) begin
          def_d[t][s][i]  = 1'b0;
          soft_d[t][s][i] = 1'b1;
        end
      end
    end else if (a >= sbase && a < sbase + longint'(tiles) * m * 64) begin
      int t;
      t = int'((a - sbase) / (m * 64));
      err_sten[t] = 1'b1;
      for (int s = 0; s < n4; s++) begin
        for (int i = 0; i < n64; i++) begin
          def_s[t][s][i]  = 1'b0;
          soft_s[t][s][i] = 1'b1;
        end
      end
    end else begin
      fail($sformatf("read outside the surface at %h", a));
    end
  endfunction

  // A depth read must stay inside the chunks that its block's state holds
  function automatic void note_depth_read(longint a);
    longint off;
    int t, c, k, s, held;
    if (a < dbase || a >= dbase + longint'(tiles) * m * 256) return;
    off  = a - dbase;
    t    = int'(off / (m * 256));
    c    = int'((off % (m * 256)) / 64);
    k    = c / m;
    s    = c % m;
    held = chunks_of(mstate[t][s]);
    if (k >= held)
      fail($sformatf(
           "read at %h: tile %0d chunk %0d of block %0d, whose state %0d holds %0d chunks",
           a,
           t,
           k,
           s,
           mstate[t][s],
           held
           ));
    chunk_beats[t][k][s]++;
  endfunction

  function automatic mem_rdata_t read_beat(mreq_t q, int b);
    mem_rdata_t d;
    longint a;
    a = q.addr + 32 * b;
    d.last = (b == q.len);
    d.err = q.err;
    for (int i = 0; i < n32; i++) d.data[8*i+:8] = q.err ? 8'($urandom) : mem_byte(a + i);
    return d;
  endfunction

  function automatic void write_beats();
    while (wreq_q.size() > 0 && wbeat_q.size() > 0) begin
      mem_wdata_t d;
      longint a;
      d = wbeat_q.pop_front();
      a = wreq_q[0].addr + 32 * wbeat_n;
      for (int i = 0; i < n32; i++) if (d.strb[i]) mem[a+i] = d.data[8*i+:8];
      if (d.last != (wbeat_n == wreq_q[0].len)) fail("write last flag misplaced");
      n_wb_beats++;
      if (wbeat_n == wreq_q[0].len) begin
        void'(wreq_q.pop_front());
        wbeat_n = 0;
        wrsp_q.push_back(cyc + $urandom_range(3, 30));
      end else begin
        wbeat_n++;
      end
    end
  endfunction

  // ===========================================================================
  // METADATA MODEL
  // ===========================================================================
  // Samples of a stored block: RAW words from memory, compressed blocks
  // through the codec reference model
  function automatic void block_words(int t, int s, output logic [31:0] w[64]);
    for (int i = 0; i < n64; i++) w[i] = dclear;
    if (mstate[t][s] == BLK_RAW) begin
      for (int i = 0; i < n64; i++) w[i] = mem_word(depth_addr(t, s, i % 8, i / 8));
    end else if (mstate[t][s] != BLK_CLEARED) begin
      cz_ddpcm_model::image_t image;
      cz_ddpcm_model::value_t block [];
      image = '0;
      for (int b = 0; b < chunks_of(mstate[t][s]) * 64; b++)
      image[8*b+:8] = mem_byte(chunk_addr(t, s, b / 64) + b % 64);
      codec.decode(blk_state_e'(mstate[t][s]), image, block);
      for (int i = 0; i < n64; i++) w[i] = from_order(block[i]);
    end
  endfunction


  function automatic void on_evict();
    int t;
    bit all_def;
    logic [31:0] lo, hi;
    t = int'(evict.tile_index);
    n_evicts++;
    if (evict.op != MUPD_EVICT) fail("bad metadata update");
    if (t >= tiles) fail("update for an unknown tile");
    foreach (pinned_tile[sl]) begin
      if (pin_count[sl] > 0 && pinned_tile[sl] == t) fail("update for a pinned tile");
    end

    // Bounds: exact over the tile when every sample is known, else a bracket
    all_def = 1'b1;
    lo = '1;
    hi = '0;
    for (int s = 0; s < m; s++) begin
      for (int i = 0; i < n64; i++) begin
        if (def_d[t][s][i]) begin
          if (order_of(ref_d[t][s][i]) < lo) lo = order_of(ref_d[t][s][i]);
          if (order_of(ref_d[t][s][i]) > hi) hi = order_of(ref_d[t][s][i]);
        end else begin
          all_def = 1'b0;
        end
      end
    end
    if (evict.bounds_valid) begin
      hiz_t elo, ehi;
      n_bounds++;
      elo = d32f ? lo[31:8] : lo[23:0];
      ehi = d32f ? hi[31:8] : hi[23:0];
      checks++;
      if (all_def && (evict.zmin != elo || evict.zmax != ehi))
        fail($sformatf("tile %0d bounds %h..%h expected %h..%h", t, evict.zmin, evict.zmax, elo, ehi
             ));
      if (!all_def && hi >= lo && (evict.zmin > elo || evict.zmax < ehi))
        fail($sformatf(
             "tile %0d bounds %h..%h do not bracket %h..%h", t, evict.zmin, evict.zmax, elo, ehi));
    end

    if (evict.block_mask != '0 && evict.block_mask != 4'((1 << m) - 1)) n_partial_updates++;
    for (int s = 0; s < m; s++) begin
      if (evict.block_mask[s]) begin
        logic [31:0] w[64];
        if (evict.state[s] == BLK_CLEARED) fail("update writes a CLEARED block");
        mstate[t][s] = evict.state[s];
        n_state[evict.state[s]]++;
        block_words(t, s, w);
        for (int i = 0; i < n64; i++) begin
          if (def_d[t][s][i]) begin
            checks++;
            if (w[i] !== ref_d[t][s][i])
              fail($sformatf(
                   "tile %0d block %0d sample %0d written %h expected %h",
                   t,
                   s,
                   i,
                   w[i],
                   ref_d[t][s][i]
                   ));
          end
        end
      end
    end
    if (!evict.stencil_cleared) begin
      mscl[t] = 1'b0;
      for (int s = 0; s < m; s++) begin
        for (int i = 0; i < n64; i++) begin
          if (def_s[t][s][i]) begin
            checks++;
            if (mem_byte(sten_addr(t, s, i % 8, i / 8)) !== ref_s[t][s][i])
              fail($sformatf("tile %0d stencil %0d/%0d written wrong", t, s, i));
          end
        end
      end
    end
  endfunction

  // Memory and metadata must hold the reference after a write-back of everything
  function automatic void check_image(bit depth, bit sten);
    for (int t = 0; t < tiles; t++) begin
      for (int s = 0; s < m; s++) begin
        logic [31:0] words[64];
        if (depth && err_blk[t][s] && mstate[t][s] == BLK_CLEARED)
          fail($sformatf("failed fill of tile %0d block %0d not written back", t, s));
        if (depth) block_words(t, s, words);
        for (int i = 0; i < n64; i++) begin
          logic [31:0] v;
          if (depth && def_d[t][s][i]) begin
            v = words[i];
            checks++;
            if (v !== ref_d[t][s][i])
              fail($sformatf(
                   "image tile %0d block %0d sample %0d is %h expected %h",
                   t,
                   s,
                   i,
                   v,
                   ref_d[t][s][i]
                   ));
          end
          if (sten && def_s[t][s][i]) begin
            logic [7:0] sv;
            sv = mscl[t] ? sclear : mem_byte(sten_addr(t, s, i % 8, i / 8));
            checks++;
            if (sv !== ref_s[t][s][i])
              fail($sformatf(
                   "image tile %0d stencil %0d/%0d is %h expected %h", t, s, i, sv, ref_s[t][s][i]
                   ));
          end
        end
      end
      if (sten && err_sten[t] && mscl[t]) fail("failed stencil fill not written back");
    end
  endfunction

  // What the clear engine does after an invalidate
  function automatic void emulate_clear(bit depth, bit sten);
    if (depth) dclear = rand_depth();
    if (sten) sclear = 8'($urandom);
    surface.depth_clear   = dclear;
    surface.stencil_clear = sclear;
    for (int t = 0; t < tiles; t++) begin
      if (sten) begin
        mscl[t] = 1'b1;
        err_sten[t] = 1'b0;
      end
      for (int s = 0; s < n4; s++) begin
        if (depth) begin
          mstate[t][s]  = BLK_CLEARED;
          err_blk[t][s] = 1'b0;
        end
        for (int i = 0; i < n64; i++) begin
          if (depth) begin
            ref_d[t][s][i]  = dclear;
            def_d[t][s][i]  = 1'b1;
            soft_d[t][s][i] = 1'b0;
          end
          if (sten) begin
            ref_s[t][s][i]  = sclear;
            def_s[t][s][i]  = 1'b1;
            soft_s[t][s][i] = 1'b0;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // CYCLE LOOP
  // ===========================================================================
  // Inputs change after the falling edge and handshakes are sampled just
  // before the rising edge, so the models never race the design.
  bit maint_req = 1'b0;
  tc_maint_t maint_op;
  bit maint_busy = 1'b0;
  bit maint_finished = 1'b0;
  longint rate_reads = 0;
  bit rate_count = 1'b0;
  longint beats_seen = 0;
  int evict_delay = 0;

  // ===========================================================================
  // CLEAR-ENGINE DECODES
  // ===========================================================================
  // Random blocks are offered on the second decoder port while fills run, and
  // every result is compared with the reference decoder and its bounds.
  typedef struct {
    logic [BlockSamples-1:0][DepthWidth-1:0] block;
    depth_t lo;
    depth_t hi;
    cz_tile_pkg::dec_tag_t tag;
  } dec_exp_t;

  int p_dec = 0;  // percent of free cycles with a new request
  int dec_rdy_pct = 70;
  bit dec_taken = 1'b0;
  dec_exp_t dec_next;
  dec_exp_t dec_exp_q[$];
  logic [2:0] dec_tag_count = '0;
  longint n_dec_req = 0;
  longint n_dec_res = 0;
  longint n_dec_state[4] = '{0, 0, 0, 0};
  longint n_dec_with_fill = 0;

  // A request that has been passed over this many times goes ahead of the
  // fill blocks. A pass counts only while the request has a result place.
  localparam int DecPassLimit = 8;
  int dec_passes = 0;
  longint n_dec_beside_fill = 0;  // taken while a fill block was offered
  longint n_dec_passed_limit = 0;  // passed over up to the limit

  function automatic void make_decode();
    cz_ddpcm_model::value_t block  [];
    cz_ddpcm_model::value_t decoded[];
    cz_ddpcm_model::image_t image;
    cz_ddpcm_model::value_t lo, hi;
    int unsigned lo_index, hi_index;
    blk_state_e state;
    logic [31:0] base, base2;
    int dx, dy, kind;
    block = new[64];
    kind = $urandom_range(0, 2);
    base = 32'($urandom);
    base2 = base + 32'($urandom_range(0, 32'h8_0000));
    dx = $urandom_range(0, 4000) - 2000;
    dy = $urandom_range(0, 4000) - 2000;
    for (int i = 0; i < n64; i++) begin
      int x, y;
      x = i % 8;
      y = i / 8;
      if (kind == 2) block[i] = 32'($urandom);
      else if (kind == 1 && x + y > 6) block[i] = base2 + 32'(dx * y - dy * x);
      else block[i] = base + 32'(dx * x + dy * y);
    end
    codec.encode(block, state, image, lo, hi);
    codec.decode(state, image, decoded);
    codec.min_max(decoded, lo, hi, lo_index, hi_index);
    n_dec_state[state]++;
    dec_req_state = state;
    dec_req_data  = image[BlockSamples*DepthWidth-1:0];
    dec_req_tag   = dec_tag_count;
    dec_tag_count = dec_tag_count + 3'd1;
    for (int i = 0; i < n64; i++) dec_next.block[i] = decoded[i];
    dec_next.lo  = lo;
    dec_next.hi  = hi;
    dec_next.tag = dec_req_tag;
  endfunction

  function automatic void drive_decode();
    if (dec_taken) begin
      dec_req_valid = 1'b0;
      dec_taken = 1'b0;
    end
    if (!dec_req_valid && p_dec > 0 && $urandom_range(0, 99) < p_dec) begin
      make_decode();
      dec_req_valid = 1'b1;
    end
    dec_res_ready = ($urandom_range(0, 99) < dec_rdy_pct);
  endfunction

  function automatic bit sample_decode();
    bit progress;
    bit fill_offered;
    bit fill_taken;
    progress = 1'b0;

    // Arbitration against the fill blocks at the decoder input
    fill_offered = dut.u_fill.u_decoder.fill_valid_i;
    fill_taken = fill_offered && dut.u_fill.u_decoder.fill_ready_o;
    if (dec_req_valid && dec_req_ready) begin
      if (fill_offered) n_dec_beside_fill++;
      dec_passes = 0;
    end else if (dec_req_valid && fill_taken &&
                 dec_exp_q.size() < cz_tile_pkg::DecResultDepth) begin
      dec_passes++;
      if (dec_passes == DecPassLimit) n_dec_passed_limit++;
      if (dec_passes > DecPassLimit)
        fail($sformatf("clear-engine request passed over %0d times", dec_passes));
    end

    if (dec_req_valid && dec_req_ready) begin
      dec_exp_q.push_back(dec_next);
      dec_taken = 1'b1;
      n_dec_req++;
      if (dut.u_fill.dec_count_q != 0) n_dec_with_fill++;
      progress = 1'b1;
    end
    if (dec_res_valid && dec_res_ready) begin
      dec_exp_t e;
      if (dec_exp_q.size() == 0) fail("decode result without a request");
      e = dec_exp_q.pop_front();
      checks++;
      if (dec_res_tag !== e.tag)
        fail($sformatf("decode result tag %0d, expected %0d", dec_res_tag, e.tag));
      if (dec_res_block !== e.block) fail($sformatf("decode result %0d: samples differ", e.tag));
      if (dec_res_min !== e.lo || dec_res_max !== e.hi)
        fail($sformatf(
             "decode result %0d: bounds %h..%h, expected %h..%h",
             e.tag,
             dec_res_min,
             dec_res_max,
             e.lo,
             e.hi
             ));
      n_dec_res++;
      progress = 1'b1;
    end
    return progress;
  endfunction

  function automatic void drive();
    drive_decode();
    // Datapath write from the read returned last cycle
    wr_valid = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_stencil = 1'b0;
    if (wr_next.size() > 0) begin
      wr_c wc;
      wc = wr_next.pop_front();
      wr_valid = 1'b1;
      wr_addr.slot = slot_t'(wc.r.slot);
      wr_addr.pkt_slot = 3'(wc.pkt);
      wr_data = wc.data;
      wr_stencil = wc.r.sten;
      apply_write(wc);
    end

    // Release, at most one per cycle
    release_valid = 1'b0;
    release_slot  = '0;
    if (rel_q.size() > 0 && $urandom_range(0, 3) != 0) begin
      int sl;
      sl = rel_q.pop_front();
      release_valid = 1'b1;
      release_slot = slot_t'(sl);
      pin_count[sl]--;
    end

    // Datapath read
    if (rd_hold == null) pick_read();
    rd_valid = (rd_hold != null);
    if (rd_hold != null) begin
      rd_addr.slot = slot_t'(rd_hold.r.slot);
      rd_addr.pkt_slot = 3'(rd_hold.pkt);
    end

    // Reservation
    if (rsv_taken) rsv_valid = 1'b0;
    rsv_taken = 1'b0;
    // A request is a lookup of the metadata model, stamped and counted as the
    // metadata cache would, and taken only within the history limit
    if (!rsv_valid && gen_on && gen_left > 0 && active.size() + exp_q.size() < MaxActive &&
        stamp_le(
            hist_lookups, hist_limit
        )) begin
      exp_rsv_t e;
      rsv = make_rsv(e);
      rsv.stamp = hist_stamp;
      hist_lookups = hist_lookups + 1'b1;
      rsv_valid = 1'b1;
      exp_q.push_back(e);
      gen_left--;
    end
    rsvd_ready = ($urandom_range(0, 99) < rdy_pct);

    // Maintenance
    maint_valid = maint_req;
    maint = maint_op;

    // Memory read side
    mem_rd_req_ready = ($urandom_range(0, 99) < rdy_pct);
    mem_rd_valid = 1'b0;
    mem_rd = '0;
    if (rreq_q.size() > 0 && cyc >= rreq_q[0].due && $urandom_range(0, 99) < rdy_pct + 10) begin
      mem_rd_valid = 1'b1;
      mem_rd = read_beat(rreq_q[0], rbeat);
    end

    // Memory write side
    mem_wr_req_ready = ($urandom_range(0, 99) < wr_rdy_pct);
    mem_wr_ready = ($urandom_range(0, 99) < wr_rdy_pct);
    mem_wr_rsp_valid = (wrsp_q.size() > 0 && cyc >= wrsp_q[0]);
    mem_wr_rsp = '0;

    // Metadata side
    if (evict_delay > 0) evict_delay--;
    evict_ready = (evict_delay == 0) && ($urandom_range(0, 99) < 70);
  endfunction

  function automatic void sample ();
    bit progress;
    // Clear-engine decodes run beside every phase, so they do not count as
    // progress for the watchdog, which would otherwise never fire.
    void'(sample_decode());
    progress = 1'b0;
    if (trace_until > cyc)
      $display(
          "[%0d] rst %b rsv %b/%b r %b ph %b wait %b o %b rsvd %b/%b rd %b/%b memrq %b/%b beat %b/%b",
          cyc,
          rst_n,
          rsv_valid,
          rsv_ready,
          dut.u_slots.r_valid_q,
          dut.u_slots.r_phase_q,
          dut.u_slots.r_wait_q,
          dut.u_slots.o_valid_q,
          rsvd_valid,
          rsvd_ready,
          rd_valid,
          rd_ready,
          mem_rd_req_valid,
          mem_rd_req_ready,
          mem_rd_valid,
          mem_rd_ready
      );

    if (rsv_valid && rsv_ready) begin
      rsv_taken = 1'b1;
      n_rsv++;
      progress = 1'b1;
    end
    if (rsvd_valid && rsvd_ready) begin
      on_rsvd();
      progress = 1'b1;
    end
    if (rd_data_valid) begin
      rd_c rd;
      if (rd_q.size() == 0) fail("read data without a read");
      rd = rd_q.pop_front();
      check_read(rd);
    end
    if (rd_valid && rd_ready) begin
      rd_hold.issue = cyc;
      rd_q.push_back(rd_hold);
      rd_hold = null;
      n_reads++;
      if (rate_count) rate_reads++;
      progress = 1'b1;
    end
    if (maint_valid && maint_ready) begin
      maint_req = 1'b0;
      progress  = 1'b1;
    end
    if (maint_done) begin
      if (!maint_busy) fail("maint_done without maintenance");
      maint_finished = 1'b1;
      progress = 1'b1;
    end
    if (evict_valid && evict_ready) begin
      on_evict();
      evict_delay = $urandom_range(0, 6);
      progress = 1'b1;
    end

    if (mem_rd_req_valid && mem_rd_req_ready) begin
      mreq_t q;
      q.addr = longint'(mem_rd_req.addr);
      q.len  = int'(mem_rd_req.len);
      q.due  = cyc + $urandom_range(rd_lat_min, rd_lat_max);
      q.err  = ($urandom_range(0, 999) < p_err * 10);
      if (q.addr >= dbase && q.addr < dbase + longint'(tiles) * m * 256) n_depth_bursts++;
      for (int b = 0; b <= q.len; b++) note_depth_read(q.addr + 32 * b);
      if (q.err) begin
        n_errs++;
        for (int b = 0; b <= q.len; b++) note_read_error(q.addr + 32 * b);
      end
      rreq_q.push_back(q);
      progress = 1'b1;
    end
    if (mem_rd_valid && mem_rd_ready) begin
      n_fill_beats++;
      beats_seen++;
      if (rbeat == rreq_q[0].len) begin
        void'(rreq_q.pop_front());
        rbeat = 0;
      end else begin
        rbeat++;
      end
      progress = 1'b1;
    end
    if (mem_wr_req_valid && mem_wr_req_ready) begin
      mreq_t q;
      q.addr = longint'(mem_wr_req.addr);
      q.len  = int'(mem_wr_req.len);
      q.due  = 0;
      q.err  = 1'b0;
      if (q.addr >= dbase + longint'(tiles) * m * 256 && q.addr < sbase)
        fail("write outside the depth surface");
      wreq_q.push_back(q);
      progress = 1'b1;
    end
    if (mem_wr_valid && mem_wr_ready) begin
      wbeat_q.push_back(mem_wr);
      progress = 1'b1;
    end
    write_beats();
    if (mem_wr_rsp_valid && mem_wr_rsp_ready) begin
      void'(wrsp_q.pop_front());
      progress = 1'b1;
    end

    // Corner events seen inside the design
    if (dut.u_slots.r_valid_q && dut.u_slots.r_phase_q && dut.u_slots.r_wait_q) ev_wait++;
    if (dut.u_banks.fw_valid_q && dut.u_banks.fw_depth_q) ev_fwd++;
    if (dut.u_slots.pop_requeue) ev_second++;
    if (dut.u_slots.do_hit && dut.u_slots.sten_upgrade) ev_upgrade++;
    if (dut.u_slots.do_alloc && dut.u_slots.alloc_dirty) ev_dirty_victim++;
    if (dut.u_slots.do_hit) ev_hit++;
    if (dut.u_slots.do_alloc) ev_alloc++;
    if (trace_alloc && dut.u_slots.do_alloc && !dut.u_slots.fresh_avail)
      $display(
          "[%0d] alloc tile %0d victim slot %0d tile %0d",
          cyc,
          dut.u_slots.r_req_q.tc.tile_index,
          dut.u_slots.victim_q,
          dut.u_slots.victim_tag
      );
    if (trace_alloc && dut.u_slots.do_hit)
      $display(
          "[%0d] hit tile %0d slot %0d",
          cyc,
          dut.u_slots.r_req_q.tc.tile_index,
          dut.u_slots.hit_slot
      );
    if (dut.u_fill.rq_load && dut.u_fill.iss_depth && !dut.u_fill.iss_in_full) ev_partial++;
    if (dut.u_slots.do_alloc && (dut.u_slots.r_ovr_blocks_q != '0 || dut.u_slots.r_ovr_sten_q))
      ev_history++;
    if ((dut.u_fill.op_valid_q && dut.u_fill.gather_pending_i[dut.u_fill.op_slot_q]) ||
        (dut.u_fill.cop_active_q && dut.u_fill.gather_pending_i[dut.u_fill.clr_job.slot]))
      ev_gather_wait++;
    if (rd_valid && dut.rd_slot_ready && !dut.rd_space) ev_buffer_stall++;

    if (progress) last_progress = cyc;
    if (cyc - last_progress > WatchdogCycles) begin
      $display("rsv %b/%b rsvd %b/%b rd %b/%b slot %0d pkt %0d exp %0d active %0d rdq %0d",
               rsv_valid, rsv_ready, rsvd_valid, rsvd_ready, rd_valid, rd_ready, rd_addr.slot,
               rd_addr.pkt_slot, exp_q.size(), active.size(), rd_q.size());
      $display("memrd req %b/%b beat %b/%b queued %0d memwr req %b data %b rsp %0d evict %b",
               mem_rd_req_valid, mem_rd_req_ready, mem_rd_valid, mem_rd_ready, rreq_q.size(),
               mem_wr_req_valid, mem_wr_valid, wrsp_q.size(), evict_valid);
      $display("slots r %b phase %b wait %b readable %b gpend %b maint %0d", dut.u_slots.r_valid_q,
               dut.u_slots.r_phase_q, dut.u_slots.r_wait_q, dut.u_slots.rd_slot_ready_o,
               dut.u_slots.gather_pending_o[rd_addr.slot], dut.u_slots.m_state_q);
      $display("fill wr %0d iss %0d dat %0d clr %0d op %b banks %b cop %b %b", dut.u_fill.wr_ptr_q,
               dut.u_fill.iss_ptr_q, dut.u_fill.dat_ptr_q, dut.u_fill.clr_ptr_q,
               dut.u_fill.op_valid_q, dut.u_fill.op_banks_q, dut.u_fill.cop_active_q,
               dut.u_fill.cop_banks_q);
      fail("watchdog: no progress");
    end
  endfunction

  always begin
    @(negedge clk);
    drive();
    #4;
    sample ();
    cyc++;
  end

  task automatic step();
    @(posedge clk);
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    while (gen_left > 0 || active.size() > 0 || exp_q.size() > 0 || rsv_valid || rd_hold != null ||
           rd_q.size() > 0 || wr_next.size() > 0 || rel_q.size() > 0) begin
      step();
      guard++;
      if (guard > 400000) fail("traffic did not drain");
    end
    repeat (4) step();
  endtask

  task automatic run_maint(maint_op_e op, plane_e plane);
    wait_quiet();
    maint_op.op = op;
    maint_op.plane = plane;
    maint_req = 1'b1;
    maint_busy = 1'b1;
    maint_finished = 1'b0;
    while (!maint_finished) step();
    maint_busy = 1'b0;
    n_maint++;
    if (wreq_q.size() != 0 || wbeat_q.size() != 0 || wrsp_q.size() != 0)
      fail("maintenance done before every write was answered");
    if (evict_valid) fail("maintenance done before every update was accepted");
    case (op)
      MAINT_FLUSH, MAINT_FLUSH_INV: check_image(1'b1, 1'b1);
      default: begin
        if (plane == PLANE_DEPTH) check_image(1'b0, 1'b1);
        if (plane == PLANE_STENCIL) check_image(1'b1, 1'b0);
        emulate_clear(plane != PLANE_STENCIL, plane != PLANE_DEPTH);
      end
    endcase
    repeat (2) step();
  endtask

  task automatic traffic(int n);
    gen_on   = 1'b1;
    gen_left = n;
    while (gen_left > 0) step();
    gen_on = 1'b0;
  endtask

  task automatic random_phase(int mm, bit is_f, int n_tiles, int phase, int rounds);
    setup_surface(mm, is_f, n_tiles, phase);
    repeat (2) step();
    for (int k = 0; k < rounds; k++) begin
      int sel;
      traffic($urandom_range(150, 400));
      sel = $urandom_range(0, 5);
      case (sel)
        0: run_maint(MAINT_FLUSH, PLANE_BOTH);
        1: run_maint(MAINT_INVALIDATE, PLANE_DEPTH);
        2: run_maint(MAINT_INVALIDATE, PLANE_STENCIL);
        3: run_maint(MAINT_INVALIDATE, PLANE_BOTH);
        default: run_maint(MAINT_FLUSH, PLANE_BOTH);
      endcase
    end
    run_maint(MAINT_FLUSH_INV, PLANE_BOTH);
    $display("phase %0d: %0dx %s, %0d tiles: reservations %0d reads %0d evictions %0d errors %0d",
             phase, mm, is_f ? "D32F" : "D24", n_tiles, n_rsv, n_reads, n_evicts, n_errs);
  endtask

  // Sweep over a few more tiles than slots: every reservation evicts the tile
  // that is needed again a few reservations later, with short read latency
  task automatic thrash_phase(int mm, int n_tiles, int phase);
    int lmin, lmax, nowrite, reject, eod;
    lmin = rd_lat_min;
    lmax = rd_lat_max;
    nowrite = p_nowrite;
    reject = p_reject;
    eod = p_eod;
    // Every reservation takes a slot, so the sweep overflows the cache
    p_reject = 0;
    p_eod = 0;
    rd_lat_min = 1;
    rd_lat_max = 8;
    p_nowrite = 0;
    // Slow write data keeps the staging buffer busy, so fills meet a gather
    wr_rdy_pct = 30;
    setup_surface(mm, 1'b1, n_tiles, phase);
    repeat (2) step();
    seq_tiles = 1'b1;
    seq_next = 0;
    trace_alloc = $test$plusargs("trace_alloc");
    traffic(4 * n_tiles);
    trace_alloc = 1'b0;
    seq_tiles   = 1'b0;
    run_maint(MAINT_FLUSH_INV, PLANE_BOTH);
    rd_lat_min = lmin;
    rd_lat_max = lmax;
    p_nowrite  = nowrite;
    p_reject   = reject;
    p_eod      = eod;
    wr_rdy_pct = 85;
    $display(
        "phase %0d: %0dx sweep over %0d tiles: allocations %0d hits %0d dirty victims %0d evicting waits %0d fills behind gather %0d",
        phase, mm, n_tiles, ev_alloc, ev_hit, ev_dirty_victim, ev_wait, ev_gather_wait);
  endtask

  // Resident read rate: a few tiles pinned, many packets each
  task automatic rate_resident(bit sten_on, output real rate);
    int start;
    setup_surface(4, 1'b1, 8, 10 + int'(sten_on));
    p_reject = 0;
    p_eod = 0;
    p_nofill = 0;
    p_err = 0;
    p_nowrite = 0;
    p_stencil = sten_on ? 100 : 0;
    rdy_pct = 100;
    wr_rdy_pct = 100;
    pk_min = 800;
    pk_extra = 0;
    hot = 0;
    seq_tiles = 1'b1;
    seq_next = 0;
    gen_on = 1'b1;
    gen_left = 8;
    // Distinct tiles, so that every reservation holds its own slot
    while (gen_left > 0) begin
      step();
    end
    gen_on = 1'b0;
    seq_tiles = 1'b0;
    repeat (300) step();
    rate_reads = 0;
    rate_count = 1'b1;
    start = cyc;
    repeat (2000) step();
    rate_count = 1'b0;
    pk_min = 1;
    rate = real'(rate_reads) / real'(cyc - start);
    wait_quiet();
    run_maint(MAINT_FLUSH_INV, PLANE_BOTH);
  endtask

  // Miss streaming: every reservation is a new RAW tile
  task automatic rate_miss(output real beats_per_clock, output real tiles_per_clock);
    int start;
    longint rsv0;
    setup_surface(4, 1'b0, 480, 12);
    for (int t = 0; t < tiles; t++) for (int s = 0; s < n4; s++) mstate[t][s] = BLK_RAW;
    for (int t = 0; t < tiles; t++) begin
      for (int s = 0; s < n4; s++) begin
        for (int i = 0; i < n64; i++) begin
          ref_d[t][s][i] = rand_depth();
          mem_set_word(depth_addr(t, s, i % 8, i / 8), ref_d[t][s][i]);
        end
      end
    end
    p_reject = 0;
    p_eod = 0;
    p_nofill = 0;
    p_err = 0;
    p_stencil = 0;
    p_nowrite = 100;
    rdy_pct = 100;
    wr_rdy_pct = 100;
    rd_lat_min = 60;
    rd_lat_max = 60;
    pk_min = 1;
    pk_extra = 0;
    seq_tiles = 1'b1;
    seq_next = 0;
    in_order = 1'b1;
    gen_on = 1'b1;
    gen_left = 100000;
    repeat (600) step();
    beats_seen = 0;
    rsv0 = n_rsv;
    start = cyc;
    repeat (2000) step();
    beats_per_clock = real'(beats_seen) / real'(cyc - start);
    tiles_per_clock = real'(n_rsv - rsv0) / real'(cyc - start);
    gen_left = 0;
    gen_on = 1'b0;
    seq_tiles = 1'b0;
    in_order = 1'b0;
    wait_quiet();
    run_maint(MAINT_FLUSH_INV, PLANE_BOTH);
  endtask

  // Misses of 4x tiles whose blocks are all stored compressed, so every fill
  // sends four blocks to the decoder, while the clear-engine port always
  // requests. The write channel slows in short stretches, so gathers hold
  // fill blocks at the decoder and the staging buffers fill up behind it. The
  // clear engine's results stall in some stretches, so its requests also wait
  // for a result place.
  task automatic shared_decoder_phase(int n_tiles, int phase);
    p_reject = 0;
    p_eod = 0;
    p_nofill = 0;
    p_err = 0;
    p_nowrite = 0;
    rd_lat_min = 1;
    rd_lat_max = 4;
    pk_min = 2;
    pk_extra = 6;
    p_dec = 100;
    setup_surface(4, 1'b1, n_tiles, phase);
    for (int t = 0; t < tiles; t++)
      for (int s = 0; s < m; s++) store_block(t, s, $urandom_range(0, 1));
    repeat (2) step();
    seq_tiles = 1'b1;
    seq_next = 0;
    gen_on = 1'b1;
    gen_left = 4 * n_tiles;
    while (gen_left > 0) begin
      dec_rdy_pct = ($urandom_range(0, 99) < 20) ? 0 : 100;
      wr_rdy_pct  = ($urandom_range(0, 99) < 50) ? 20 : 100;
      repeat ($urandom_range(5, 40)) step();
    end
    gen_on = 1'b0;
    seq_tiles = 1'b0;
    dec_rdy_pct = 70;
    wr_rdy_pct = 85;

    // Maintenance waits for every clear-engine block in the decoder, so the
    // port goes quiet first, as it is in the system during maintenance
    p_dec = 0;
    while (dec_req_valid || dec_exp_q.size() > 0) step();
    run_maint(MAINT_FLUSH_INV, PLANE_BOTH);
    $display(
        "phase %0d: 4x shared decoder over %0d tiles: %0d clear-engine requests, %0d taken beside a fill block, %0d passed over %0d times",
        phase, n_tiles, n_dec_req, n_dec_beside_fill, n_dec_passed_limit, DecPassLimit);
  endtask

  // Failed fills that the datapath reads and never writes, so only the blocks
  // with a failed chunk are dirty and write-backs write part of a tile. Each
  // reservation reads most packets, which defines the failed samples before
  // the write-back is checked.
  task automatic partial_writeback_phase(int mm, int n_tiles, int phase);
    longint read_errors_before, partial_before;
    read_errors_before = n_errs;
    partial_before = n_partial_updates;
    p_reject = 0;
    p_eod = 0;
    p_nofill = 0;
    p_err = 40;
    p_nowrite = 100;
    p_plane = 0;
    p_stencil = 50;
    pk_min = 2 * mm;
    pk_extra = 2 * mm;
    setup_surface(mm, 1'b0, n_tiles, phase);
    repeat (2) step();
    seq_tiles = 1'b1;
    seq_next  = 0;
    traffic(3 * n_tiles);
    seq_tiles = 1'b0;
    run_maint(MAINT_FLUSH, PLANE_BOTH);
    run_maint(MAINT_FLUSH_INV, PLANE_BOTH);
    $display(
        "phase %0d: %0dx failed fills left unwritten over %0d tiles: read errors %0d, partial updates %0d",
        phase, mm, n_tiles, n_errs - read_errors_before, n_partial_updates - partial_before);
  endtask

  // Block stored in the given state, with data the reference encoder stores
  // that way
  function automatic void store_state(int t, int s, blk_state_e state);
    int tries;
    if (state == BLK_CLEARED) begin
      mstate[t][s] = BLK_CLEARED;
      for (int i = 0; i < n64; i++) ref_d[t][s][i] = dclear;
      return;
    end
    tries = 0;
    do begin
      store_block(t, s, (state == BLK_QUARTER) ? 0 : (state == BLK_HALF) ? 1 : 2);
      tries++;
      if (tries > 200) fail($sformatf("no block of tile %0d stored in state %0d", t, state));
    end while (mstate[t][s] != state);
  endfunction

  // Fills of tiles whose read blocks leave holes in their chunk rows. Pattern
  // 0 stores blocks 0, 1 and 3 QUARTER and block 2 CLEARED, pattern 1 blocks 0
  // and 2 RAW and blocks 1 and 3 QUARTER, pattern 2 random states with random
  // no-fill blocks. Each tile is reserved once and the cache holds them all,
  // so every tile is filled exactly once, and its depth reads must cover
  // exactly the chunks that its read blocks hold, one time each.
  task automatic fill_chunks_phase(int mm, bit is_f, int n_tiles, int phase, int pattern);
    longint bursts_before;
    int chunks, expected, beats;
    p_reject = 0;
    p_eod = 0;
    p_err = 0;
    p_nowrite = 25;
    p_stencil = 50;
    p_nofill = (pattern == 2) ? 30 : 0;
    nofill_holes = 1'b1;
    pk_min = 2 * mm;
    pk_extra = 2 * mm;
    setup_surface(mm, is_f, n_tiles, phase);
    for (int t = 0; t < tiles; t++) begin
      nofill_of[t] = '0;
      for (int s = 0; s < m; s++) begin
        blk_state_e state;
        case (pattern)
          0: state = (s == 2) ? BLK_CLEARED : BLK_QUARTER;
          1: state = (s % 2 == 0) ? BLK_RAW : BLK_QUARTER;
          default: state = blk_state_e'($urandom_range(0, 3));
        endcase
        store_state(t, s, state);
      end
      for (int k = 0; k < n4; k++) for (int s = 0; s < n4; s++) chunk_beats[t][k][s] = 0;
    end
    bursts_before = n_depth_bursts;
    repeat (2) step();
    seq_tiles = 1'b1;
    seq_next  = 0;
    traffic(n_tiles);
    seq_tiles = 1'b0;
    wait_quiet();

    // Chunks each tile's states hold, from the testbench's metadata
    chunks = 0;
    beats  = 0;
    for (int t = 0; t < tiles; t++) begin
      for (int k = 0; k < n4; k++) begin
        for (int s = 0; s < m; s++) begin
          expected = (!nofill_of[t][s] && k < chunks_of(mstate[t][s])) ? 2 : 0;
          chunks += expected / 2;
          beats += chunk_beats[t][k][s];
          if (chunk_beats[t][k][s] != expected)
            fail($sformatf(
                 "tile %0d chunk %0d of block %0d (state %0d, no-fill %b) read in %0d beats, expected %0d",
                 t,
                 k,
                 s,
                 mstate[t][s],
                 nofill_of[t][s],
                 chunk_beats[t][k][s],
                 expected
                 ));
        end
      end
    end
    nofill_holes = 1'b0;
    run_maint(MAINT_FLUSH_INV, PLANE_BOTH);
    $display(
        "phase %0d: %0dx pattern %0d over %0d tiles: %0d depth bursts, %0d chunks read of %0d held",
        phase, mm, pattern, n_tiles, n_depth_bursts - bursts_before, beats / 2, chunks);
  endtask

  // One phase alone, chosen by +PHASE
  task automatic focus_phase(string name);
    case (name)
      "shared_decoder": begin
        shared_decoder_phase(120, 7);
        if (n_dec_beside_fill == 0 || n_dec_passed_limit == 0)
          fail("no clear-engine request taken beside a fill block or passed over to the limit");
      end
      "partial_writeback": begin
        partial_writeback_phase(4, 100, 8);
        partial_writeback_phase(2, 100, 9);
        if (n_partial_updates == 0) fail("no update wrote part of a tile");
      end
      "fill_chunks": begin
        fill_chunks_phase(4, 1'b0, 64, 13, 0);
        fill_chunks_phase(4, 1'b0, 64, 14, 1);
        fill_chunks_phase(4, 1'b1, 64, 15, 2);
        fill_chunks_phase(2, 1'b0, 128, 16, 2);
        fill_chunks_phase(1, 1'b1, 256, 17, 2);
      end
      default: fail($sformatf("unknown phase %s", name));
    endcase
    if (n_dec_res != n_dec_req || dec_exp_q.size() != 0) fail("clear-engine decodes incomplete");
    $display("totals: reservations %0d reads %0d updates %0d read errors %0d checks %0d", n_rsv,
             n_reads, n_evicts, n_errs, checks);
  endtask

  // ===========================================================================
  // MAIN
  // ===========================================================================
  initial begin
    real r0, r1, mb, mt;
    int seed;
    string focus;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace_until)) trace_until = 0;
    void'($urandom(seed));
    rsv_valid = 1'b0;
    rsv = '0;
    hist_lookups = '0;
    rd_valid = 1'b0;
    rd_addr = '0;
    wr_valid = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_stencil = 1'b0;
    release_valid = 1'b0;
    release_slot = '0;
    evict_ready = 1'b0;
    maint_valid = 1'b0;
    maint = '0;
    mem_rd_req_ready = 1'b0;
    mem_rd_valid = 1'b0;
    mem_rd = '0;
    mem_wr_req_ready = 1'b0;
    mem_wr_ready = 1'b0;
    mem_wr_rsp_valid = 1'b0;
    mem_wr_rsp = '0;
    rsvd_ready = 1'b0;
    dec_req_valid = 1'b0;
    dec_req_state = BLK_RAW;
    dec_req_data = '0;
    dec_req_tag = '0;
    dec_res_ready = 1'b0;
    setup_surface(4, 1'b1, 80, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if ($value$plusargs("PHASE=%s", focus)) begin
      focus_phase(focus);
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Random traffic in every mode, few tiles so that evictions and
    // re-reservations of evicting tiles are frequent
    hot = 12;
    pk_min = 1;
    pk_extra = 3;
    p_dec = 30;
    random_phase(4, 1'b1, 80, 1, 6);
    hot = 20;
    p_stencil = 0;
    random_phase(2, 1'b0, 150, 2, 5);
    hot = 30;
    p_stencil = 80;
    random_phase(1, 1'b1, 300, 3, 5);
    hot = 8;
    p_stencil = 50;
    p_err = 10;
    p_nowrite = 70;
    random_phase(4, 1'b0, 70, 4, 4);
    p_nowrite = 25;
    thrash_phase(4, 66, 5);
    thrash_phase(1, 258, 6);

    // Decoder requests stop before the rate measurements
    p_dec = 0;
    while (dec_req_valid || dec_exp_q.size() > 0) step();

    rate_resident(1'b0, r0);
    rate_resident(1'b1, r1);
    rate_miss(mb, mt);

    $display("resident read rate: %.3f words/clock (%.1f samples/clock) stencil off", r0,
             32.0 * r0);
    $display("resident read rate: %.3f words/clock (%.1f samples/clock) stencil on", r1, 32.0 * r1);
    $display("miss streaming: %.3f read beats/clock (%.1f samples/clock), %.4f tiles/clock", mb,
             8.0 * mb, mt);
    $display(
        "totals: reservations %0d reads %0d no-fill %0d fill beats %0d write-back beats %0d updates %0d read errors %0d maintenance %0d checks %0d",
        n_rsv, n_reads, n_nofill, n_fill_beats, n_wb_beats, n_evicts, n_errs, n_maint, checks);
    $display("updates with bounds %0d, blocks written QUARTER %0d HALF %0d RAW %0d", n_bounds,
             n_state[1], n_state[2], n_state[3]);
    $display("blocks stored at setup: QUARTER %0d HALF %0d RAW %0d", n_setup[1], n_setup[2],
             n_setup[3]);
    $display(
        "clear-engine decodes: %0d requests, %0d results, %0d taken with fill blocks in the decoder, QUARTER %0d HALF %0d RAW %0d",
        n_dec_req, n_dec_res, n_dec_with_fill, n_dec_state[1], n_dec_state[2], n_dec_state[3]);
    $display(
        "events: hits %0d dirty victims %0d evicting waits %0d history fills %0d second chances %0d",
        ev_hit, ev_dirty_victim, ev_wait, ev_history, ev_second);
    $display(
        "events: stencil upgrades %0d forwarded reads %0d partial read bursts %0d fills behind gather %0d buffer stalls %0d",
        ev_upgrade, ev_fwd, ev_partial, ev_gather_wait, ev_buffer_stall);
    // The random phases must reach the corners they are written for
    if (n_bounds == 0 || n_setup[1] == 0 || n_setup[2] == 0 || n_state[1] == 0 ||
        n_state[2] == 0 || ev_hit == 0 || ev_dirty_victim == 0 || ev_wait == 0 || ev_history == 0 ||
        ev_upgrade == 0 || ev_fwd == 0 || ev_partial == 0 || ev_gather_wait == 0 || n_errs == 0 || n_nofill == 0)
      $fatal(1, "a required corner was never reached");
    if (n_dec_res != n_dec_req || dec_exp_q.size() != 0 || n_dec_with_fill == 0 ||
        n_dec_state[1] == 0 || n_dec_state[2] == 0 || n_dec_state[3] == 0)
      $fatal(1, "clear-engine decodes incomplete or never interleaved with fills");
    if (r0 < 0.95 || r1 < 0.95) $fatal(1, "resident read rate below 0.95 words per clock");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
