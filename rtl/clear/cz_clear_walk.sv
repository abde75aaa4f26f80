// Decompress and resummarize walk over the metadata lines of one layer.
module cz_clear_walk
  import cz_pkg::*;
  import cz_clear_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                           start_i,
    // Only bases, MSAA and clear values are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  surface_t                       surface_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ TileCountWidth-1:0] first_tile_i,
    input  logic     [LayerTilesWidth-1:0] tile_count_i,
    input  logic                           last_layer_i,
    input  logic                           resummarize_i,
    output logic                           busy_o,

    output logic       mem_rd_req_valid_o,
    input  logic       mem_rd_req_ready_i,
    output mem_req_t   mem_rd_req_o,
    input  logic       mem_rd_valid_i,
    output logic       mem_rd_ready_o,
    // Beats are counted, so the last flag is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rdata_t mem_rd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wr_cmd_t wr_o,

    output logic         tile_valid_o,
    input  logic         tile_ready_i,
    output tile_work_t   tile_o,
    input  logic         tile_done_i,
    input  tile_bounds_t tile_bounds_i
);
  `include "cz_assert.svh"

  localparam int unsigned BufferBeats = 32;
  localparam int unsigned CreditWidth = $clog2(BufferBeats + 1);
  localparam int unsigned BeatIndexWidth = TileCountWidth - 2;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_SETUP,
    WALK_BASES,
    WALK_RUN
  } walk_state_e;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic err;
  } meta_beat_t;

  // ===========================================================================
  // SETUP
  // ===========================================================================
  walk_state_e state_d, state_q;
  logic [TileCountWidth-1:0] last_tile_d, last_tile_q;
  logic [BeatIndexWidth-1:0] beats_d, beats_q;
  logic [1:0] first_entry_d, first_entry_q;
  logic [1:0] last_entry_d, last_entry_q;
  addr_t rd_addr_d, rd_addr_q;
  logic [BeatIndexWidth-1:0] rd_left_d, rd_left_q;
  logic [BeatIndexWidth-1:0] proc_left_d, proc_left_q;
  logic proc_first_d, proc_first_q;
  addr_t meta_addr_d, meta_addr_q;
  addr_t depth_addr_d, depth_addr_q;  // depth of the head beat's first tile
  addr_t stencil_addr_d, stencil_addr_q;
  logic [CreditWidth-1:0] credits_d, credits_q;
  logic [BeatIndexWidth-1:0] first_beat;
  logic [BeatIndexWidth-1:0] last_beat;
  logic [$clog2(MaxMsaa)-1:0] msaa;
  logic rd_fire;
  logic load;
  logic work_busy;
  logic work_done;

  logic [4:0] row_shift, tile_shift, beat_shift;

  assign msaa = surface_i.msaa;
  assign row_shift = 5'd6 + 5'(msaa);
  assign tile_shift = 5'd8 + 5'(msaa);
  assign beat_shift = 5'd10 + 5'(msaa);
  assign first_beat = first_tile_i[TileCountWidth-1:2];
  assign last_beat = last_tile_q[TileCountWidth-1:2];

  // ===========================================================================
  // READS OF THE METADATA LINES
  // ===========================================================================
  logic [BurstCountBits-1:0] rd_beats;
  logic [3:0] to_boundary;

  // Bursts stop at 512-byte boundaries, so they never cross 4 KiB
  assign to_boundary = 4'd15 - rd_addr_q[8:5];
  assign rd_beats = (rd_left_q > BeatIndexWidth'(to_boundary)) ? BurstCountBits'(to_boundary) + 1'b1
      : BurstCountBits'(rd_left_q);

  assign mem_rd_req_valid_o = (state_q == WALK_RUN) && (rd_left_q != '0)
      && (credits_q >= CreditWidth'(rd_beats));
  assign mem_rd_req_o.addr = rd_addr_q;
  assign mem_rd_req_o.len = 8'(rd_beats - 1'b1);
  assign rd_fire = mem_rd_req_valid_o && mem_rd_req_ready_i;

  // ===========================================================================
  // BEAT BUFFER
  // ===========================================================================
  logic head_valid;
  meta_beat_t head;
  logic buffer_ready;
  // FIFO fill level is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BufferBeats+1)-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mem_rd_ready_o = 1'b1;

  cz_fifo #(
      .Width($bits(meta_beat_t)),
      .Depth(BufferBeats)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(mem_rd_valid_i),
      .push_ready_o(buffer_ready),
      .push_data_i ({mem_rd_i.data, mem_rd_i.err}),
      .pop_valid_o (head_valid),
      .pop_ready_i (load),
      .pop_data_o  (head),
      .count_o     (buffer_count)
  );

  // ===========================================================================
  // DECODE OF THE HEAD BEAT
  // ===========================================================================
  logic [EntriesPerBeat-1:0] in_layer;
  logic [EntriesPerBeat-1:0] depth_need;
  logic [EntriesPerBeat-1:0] stencil_need;
  logic [EntriesPerBeat-1:0][MaxBlocks-1:0] cleared;
  logic [EntriesPerBeat-1:0][MaxBlocks-1:0] stored;  // QUARTER, HALF or RAW
  logic [EntriesPerBeat-1:0][MaxBlocks-1:0] packed_blocks;  // QUARTER or HALF
  logic [EntriesPerBeat-1:0] data_need;
  hiz_t clear_hiz;
  meta_entry_t [EntriesPerBeat-1:0] entry_old, entry_new;
  logic [EntriesPerBeat-1:0] changed;
  logic [2:0] in_surface;  // leading entries of the beat inside the surface
  logic [MaxBlocks-1:0] present;

  always_comb begin
    for (int s = 0; s < MaxBlocks; s++) present[s] = (s < (1 << msaa));
  end

  // A beat that came back with an error is taken as a failed fill would be:
  // every block cleared, cleared stencil, bounds over the whole range. The
  // beat is written back whole, so entries of a neighbouring layer in a failed
  // beat take that state too.
  assign clear_hiz = hiz_of(depth_order(surface_i.depth_clear, surface_i.fmt), surface_i.fmt);

  assign in_surface = (last_layer_i && (proc_left_q == BeatIndexWidth'(1))) ?
      {1'b0, last_entry_q} + 3'd1 : 3'(EntriesPerBeat);

  // DECOMPRESS reads and rewrites the compressed blocks, RESUMMARIZE reads
  // every stored block for its bounds and writes only the entry
  always_comb begin
    for (int e = 0; e < EntriesPerBeat; e++) begin
      entry_old[e] = head.data[e*64+:64];
      if (head.err) begin
        entry_old[e] = '0;
        entry_old[e].stencil_cleared = 1'b1;
        entry_old[e].zmax = '1;
      end
      in_layer[e] = !(proc_first_q && (2'(e) < first_entry_q))
          && !((proc_left_q == BeatIndexWidth'(1)) && (2'(e) > last_entry_q));
      for (int s = 0; s < MaxBlocks; s++) begin
        cleared[e][s] = present[s] && (entry_old[e].state[s] == BLK_CLEARED);
        stored[e][s] = present[s] && (entry_old[e].state[s] != BLK_CLEARED);
        packed_blocks[e][s] = stored[e][s] && (entry_old[e].state[s] != BLK_RAW);
      end
      entry_new[e] = entry_old[e];
      if (resummarize_i) begin
        depth_need[e] = 1'b0;
        stencil_need[e] = 1'b0;
        data_need[e] = in_layer[e] && (|stored[e]);
        if (in_layer[e] && !data_need[e]) begin
          entry_new[e].zmin = clear_hiz;
          entry_new[e].zmax = clear_hiz;
        end
        changed[e] = in_layer[e];
      end else begin
        depth_need[e] = in_layer[e] && (|cleared[e]);
        stencil_need[e] = in_layer[e] && entry_old[e].stencil_cleared;
        data_need[e] = in_layer[e] && (|packed_blocks[e]);
        for (int s = 0; s < MaxBlocks; s++) begin
          if (cleared[e][s] || packed_blocks[e][s]) entry_new[e].state[s] = BLK_RAW;
        end
        entry_new[e].stencil_cleared = 1'b0;
        changed[e] = in_layer[e] && (depth_need[e] || stencil_need[e] || data_need[e] || head.err);
      end
      if (!in_layer[e]) entry_new[e] = entry_old[e];
    end
  end

  // ===========================================================================
  // WORK ON ONE BEAT
  // ===========================================================================
  logic work_valid_d, work_valid_q;
  logic [EntriesPerBeat-1:0] work_depth_d, work_depth_q;
  logic [EntriesPerBeat-1:0] work_stencil_d, work_stencil_q;
  logic [2:0] work_keep_d, work_keep_q;  // leading entries inside the surface
  logic work_meta_d, work_meta_q;
  logic [EntriesPerBeat-1:0][MaxBlocks-1:0] work_cleared_d, work_cleared_q;
  logic [EntriesPerBeat-1:0][MaxBlocks-1:0] work_stored_d, work_stored_q;
  logic [EntriesPerBeat-1:0] work_data_d, work_data_q;  // entries still to read
  logic [EntriesPerBeat-1:0][MaxBlocks-1:0] work_raw_d, work_raw_q;
  logic [EntriesPerBeat-1:0][MaxBlocks-1:0][1:0] work_states_d, work_states_q;  // as read
  logic tile_busy_d, tile_busy_q;  // a tile of this beat is with the worker
  logic [1:0] tile_entry_d, tile_entry_q;
  logic [1:0] data_entry;
  logic work_writes;
  meta_entry_t [EntriesPerBeat-1:0] work_entry_d, work_entry_q;
  addr_t work_meta_addr_d, work_meta_addr_q;
  addr_t work_depth_addr_d, work_depth_addr_q;
  addr_t work_stencil_addr_d, work_stencil_addr_q;
  logic [1:0] row_d, row_q;
  logic [MaxBlocks-1:0] row_done_d, row_done_q;  // blocks of the row already written
  logic [1:0] depth_entry;
  logic [1:0] stencil_entry;
  logic [MaxBlocks-1:0] row_left;
  logic [1:0] block;
  logic row_last;
  logic wr_fire;
  logic [AxiStrbWidth-1:0] meta_strb;

  // Lowest pending entry
  always_comb begin
    depth_entry   = '0;
    stencil_entry = '0;
    data_entry    = '0;
    for (int e = EntriesPerBeat - 1; e >= 0; e--) begin
      if (work_depth_q[e]) depth_entry = 2'(e);
      if (work_stencil_q[e]) stencil_entry = 2'(e);
      if (work_data_q[e]) data_entry = 2'(e);
    end
  end

  // Tiles with stored blocks go to the worker before any write of the beat,
  // because the entry takes the worker's bounds
  assign work_writes  = work_valid_q && (work_data_q == '0) && !tile_busy_q;
  assign tile_valid_o = work_valid_q && (work_data_q != '0) && !tile_busy_q;

  always_comb begin
    tile_o = '0;
    tile_o.tile_addr = work_depth_addr_q | (addr_t'(data_entry) << tile_shift);
    tile_o.blocks = resummarize_i ? work_stored_q[data_entry] :
        (work_stored_q[data_entry] & ~work_raw_q[data_entry]);
    tile_o.states = work_states_q[data_entry];
    tile_o.write_raw = resummarize_i ? '0 : tile_o.blocks;
    tile_o.has_cleared = (work_cleared_q[data_entry] != '0);
  end

  // Lowest cleared block of the row not yet written
  always_comb begin
    row_left = work_cleared_q[depth_entry] & ~row_done_q;
    block = '0;
    for (int s = MaxBlocks - 1; s >= 0; s--) begin
      if (row_left[s]) block = 2'(s);
    end
    row_last = ((row_left & ~(MaxBlocks'(1) << block)) == '0);
  end

  // Only the last beat of the surface goes out with partial strobes
  assign meta_strb = meta_beat_strb(work_keep_q);

  // Depth chunks first, then stencil, then the metadata beat, so that each
  // group is contiguous and merges into long bursts downstream. Every beat
  // carries full strobes, so a depth row is split into one two-beat chunk per
  // cleared block instead of masking the RAW ones.
  always_comb begin
    wr_o = '0;
    wr_o.last_strb = '1;
    wr_o.req.len = 8'((2 << msaa) - 1);
    if (work_depth_q != '0) begin
      wr_o.req.addr = work_depth_addr_q | (addr_t'(depth_entry) << tile_shift)
          | (addr_t'(row_q) << row_shift) | (addr_t'(block) << $clog2(ChunkBytes));
      wr_o.req.len = 8'd1;
      wr_o.data = {(2 * AxiDataWidth / DepthWidth) {surface_i.depth_clear}};
    end else if (work_stencil_q != '0) begin
      wr_o.req.addr = work_stencil_addr_q | (addr_t'(stencil_entry) << row_shift);
      wr_o.data = {(2 * AxiDataWidth / StencilWidth) {surface_i.stencil_clear}};
    end else begin
      wr_o.req.addr = work_meta_addr_q;
      wr_o.req.len = '0;
      wr_o.data = {2{work_entry_q}};
      wr_o.last_strb = meta_strb;
    end
  end

  assign wr_valid_o = work_writes;
  assign wr_fire = wr_valid_o && wr_ready_i;
  assign work_done = wr_fire && (work_depth_q == '0) && (work_stencil_q == '0);
  assign work_busy = work_valid_q && !work_done;
  assign load = (state_q == WALK_RUN) && head_valid && !work_busy;

  always_comb begin
    work_valid_d = work_valid_q && !work_done;
    work_depth_d = work_depth_q;
    work_stencil_d = work_stencil_q;
    work_meta_d = work_meta_q;
    work_cleared_d = work_cleared_q;
    work_stored_d = work_stored_q;
    work_raw_d = work_raw_q;
    work_states_d = work_states_q;
    work_data_d = work_data_q;
    tile_busy_d = tile_busy_q;
    tile_entry_d = tile_entry_q;
    if (tile_valid_o && tile_ready_i) begin
      work_data_d[data_entry] = 1'b0;
      tile_busy_d = 1'b1;
      tile_entry_d = data_entry;
    end
    work_keep_d  = work_keep_q;
    work_entry_d = work_entry_q;
    if (tile_done_i) begin
      tile_busy_d = 1'b0;
      if (resummarize_i || tile_bounds_i.err) begin
        work_entry_d[tile_entry_q].zmin = tile_bounds_i.zmin;
        work_entry_d[tile_entry_q].zmax = tile_bounds_i.zmax;
      end
    end
    work_meta_addr_d = work_meta_addr_q;
    work_depth_addr_d = work_depth_addr_q;
    work_stencil_addr_d = work_stencil_addr_q;
    row_d = row_q;
    row_done_d = row_done_q;
    if (wr_fire) begin
      if (work_depth_q != '0) begin
        row_done_d[block] = 1'b1;
        if (row_last) begin
          row_done_d = '0;
          row_d = row_q + 1'b1;
          if (row_q == 2'd3) work_depth_d[depth_entry] = 1'b0;
        end
      end else if (work_stencil_q != '0) begin
        work_stencil_d[stencil_entry] = 1'b0;
      end
    end
    if (load) begin
      work_valid_d = |changed;
      work_depth_d = depth_need;
      work_stencil_d = stencil_need;
      work_meta_d = |changed;
      work_cleared_d = cleared;
      work_stored_d = stored;
      for (int e = 0; e < EntriesPerBeat; e++) work_states_d[e] = entry_old[e].state;
      work_data_d = data_need;
      for (int e = 0; e < EntriesPerBeat; e++) begin
        for (int s = 0; s < MaxBlocks; s++) begin
          work_raw_d[e][s] = stored[e][s] && !packed_blocks[e][s];
        end
      end
      work_keep_d = in_surface;
      work_entry_d = entry_new;
      work_meta_addr_d = meta_addr_q;
      work_depth_addr_d = depth_addr_q;
      work_stencil_addr_d = stencil_addr_q;
      row_d = '0;
      row_done_d = '0;
    end
  end

  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  always_comb begin
    state_d = state_q;
    last_tile_d = last_tile_q;
    beats_d = beats_q;
    first_entry_d = first_entry_q;
    last_entry_d = last_entry_q;
    rd_addr_d = rd_addr_q;
    rd_left_d = rd_left_q;
    proc_left_d = proc_left_q;
    proc_first_d = proc_first_q;
    meta_addr_d = meta_addr_q;
    depth_addr_d = depth_addr_q;
    stencil_addr_d = stencil_addr_q;
    credits_d = credits_q + CreditWidth'(load)
        - (rd_fire ? CreditWidth'(rd_beats) : CreditWidth'(0));
    unique case (state_q)
      WALK_IDLE: begin
        if (start_i) begin
          state_d = WALK_SETUP;
          last_tile_d = first_tile_i + TileCountWidth'(tile_count_i) - 1'b1;
          first_entry_d = first_tile_i[1:0];
        end
      end
      WALK_SETUP: begin
        state_d = WALK_BASES;
        beats_d = last_beat - first_beat + 1'b1;
        last_entry_d = last_tile_q[1:0];
      end
      WALK_BASES: begin
        state_d = WALK_RUN;
        rd_left_d = beats_q;
        proc_left_d = beats_q;
        proc_first_d = 1'b1;
        rd_addr_d = surface_i.meta_base + (addr_t'(first_beat) << 5);
        meta_addr_d = surface_i.meta_base + (addr_t'(first_beat) << 5);
        depth_addr_d = surface_i.depth_base + (addr_t'(first_beat) << beat_shift);
        stencil_addr_d = surface_i.stencil_base + (addr_t'(first_beat) << tile_shift);
      end
      WALK_RUN: begin
        if (rd_fire) begin
          rd_addr_d = rd_addr_q + (addr_t'(rd_beats) << 5);
          rd_left_d = rd_left_q - BeatIndexWidth'(rd_beats);
        end
        if (load) begin
          proc_left_d = proc_left_q - 1'b1;
          proc_first_d = 1'b0;
          meta_addr_d = meta_addr_q + addr_t'(AxiBeatBytes);
          depth_addr_d = depth_addr_q + (addr_t'(1) << beat_shift);
          stencil_addr_d = stencil_addr_q + (addr_t'(1) << tile_shift);
        end
        if (proc_left_q == '0 && !work_valid_q) state_d = WALK_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      last_tile_q <= '0;
      beats_q <= '0;
      first_entry_q <= '0;
      last_entry_q <= '0;
      rd_addr_q <= '0;
      rd_left_q <= '0;
      proc_left_q <= '0;
      proc_first_q <= 1'b0;
      meta_addr_q <= '0;
      depth_addr_q <= '0;
      stencil_addr_q <= '0;
      credits_q <= CreditWidth'(BufferBeats);
      work_valid_q <= 1'b0;
      work_depth_q <= '0;
      work_stencil_q <= '0;
      work_meta_q <= 1'b0;
      work_data_q <= '0;
      tile_busy_q <= 1'b0;
      tile_entry_q <= '0;
      row_q <= '0;
      row_done_q <= '0;
    end else begin
      state_q <= state_d;
      last_tile_q <= last_tile_d;
      beats_q <= beats_d;
      first_entry_q <= first_entry_d;
      last_entry_q <= last_entry_d;
      rd_addr_q <= rd_addr_d;
      rd_left_q <= rd_left_d;
      proc_left_q <= proc_left_d;
      proc_first_q <= proc_first_d;
      meta_addr_q <= meta_addr_d;
      depth_addr_q <= depth_addr_d;
      stencil_addr_q <= stencil_addr_d;
      credits_q <= credits_d;
      work_valid_q <= work_valid_d;
      work_depth_q <= work_depth_d;
      work_stencil_q <= work_stencil_d;
      work_meta_q <= work_meta_d;
      work_data_q <= work_data_d;
      tile_busy_q <= tile_busy_d;
      tile_entry_q <= tile_entry_d;
      row_q <= row_d;
      row_done_q <= row_done_d;
    end
  end

  // Work payload carries no reset; it is read only while work_valid_q is set
  always_ff @(posedge clk_i) begin
    work_cleared_q <= work_cleared_d;
    work_stored_q <= work_stored_d;
    work_raw_q <= work_raw_d;
    work_states_q <= work_states_d;
    work_keep_q <= work_keep_d;
    work_entry_q <= work_entry_d;
    work_meta_addr_q <= work_meta_addr_d;
    work_depth_addr_q <= work_depth_addr_d;
    work_stencil_addr_q <= work_stencil_addr_d;
  end

  assign busy_o = (state_q != WALK_IDLE);

  // CHECKS
  `CZ_ASSERT(walk_buffer_room, mem_rd_valid_i |-> buffer_ready)
  `CZ_ASSERT(walk_credit_range, credits_q <= CreditWidth'(BufferBeats))
  `CZ_ASSERT(walk_meta_last,
             work_valid_q && work_depth_q == '0 && work_stencil_q == '0 |-> work_meta_q)
  `CZ_ASSERT(walk_load_in_run, load |-> proc_left_q != '0)
  `CZ_ASSERT(walk_row_has_block, work_valid_q && work_depth_q != '0 |-> row_left != '0)
  `CZ_ASSERT_HANDSHAKE(walk_rd_req, mem_rd_req_valid_o, mem_rd_req_ready_i, mem_rd_req_o)
  `CZ_ASSERT_HANDSHAKE(walk_wr, wr_valid_o, wr_ready_i, wr_o)
  `CZ_COVER(walk_read_error, load && head.err)

endmodule
