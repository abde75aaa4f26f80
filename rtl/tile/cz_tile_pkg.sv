// Tile cache internal types and bank, lane and burst mapping helpers.
package cz_tile_pkg;
  import cz_pkg::*;

  // ===========================================================================
  // SIZES
  // ===========================================================================
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankRows = 64;
  localparam int unsigned RowWidth = $clog2(BankRows);
  localparam int unsigned BankSlices = 4;
  localparam int unsigned SliceWidth = 256;
  localparam int unsigned BankWidth = BankSlices * SliceWidth;  // 1,024
  localparam int unsigned StencilBankWidth = PktSamples * StencilWidth;  // 256
  localparam int unsigned MaxSlots = 256;
  localparam int unsigned ChunkSamples = 16;
  localparam int unsigned ChunkWidth = ChunkSamples * DepthWidth;  // 512
  localparam int unsigned BeatWidth = AxiDataWidth;
  localparam int unsigned StencilTileBytes = MaxBlocks * BlockSamples;  // 256
  localparam int unsigned EvictJobs = 32;  // write-back table
  localparam int unsigned HistDepth = 48;  // state history records
  localparam int unsigned HistIdxWidth = $clog2(HistDepth);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [$clog2(NumBanks)-1:0] bank_t;
  typedef logic [NumBanks-1:0] bank_mask_t;
  typedef logic [BankSlices-1:0] slice_mask_t;
  typedef logic [BankWidth-1:0] bank_word_t;
  typedef logic [StencilBankWidth-1:0] sten_word_t;
  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [MaxBlocks-1:0] block_mask_t;
  typedef logic [MaxBlocks-1:0][1:0] block_states_t;

  // ===========================================================================
  // JOBS
  // ===========================================================================
  typedef struct packed {
    slot_t slot;
    tile_index_t tile;
    block_mask_t read_blocks;
    block_states_t states;  // stored states of the read blocks
    block_mask_t clear_blocks;
    logic sten_read;
    logic sten_clear;
    depth_t err_value;  // in-bounds value for failed chunks
  } fill_job_t;

  typedef struct packed {
    slot_t slot;
    tile_index_t tile;
    block_mask_t blocks;  // dirty depth blocks to write
    logic sten;  // dirty stencil plane to write
    logic victim;  // tag stays visible until the update is accepted
    logic bounds;  // update carries the exact bounds of the contents
  } evict_job_t;

  // ===========================================================================
  // SLOT PLACEMENT
  // ===========================================================================
  // Slots per mode: 64 at 4x, 128 at 2x, 256 at 1x
  function automatic logic [SlotWidth:0] num_slots(msaa_e msaa);
    case (msaa)
      MSAA_4X: return (SlotWidth + 1)'(64);
      MSAA_2X: return (SlotWidth + 1)'(128);
      default: return (SlotWidth + 1)'(256);
    endcase
  endfunction

  function automatic row_t slot_row(msaa_e msaa, slot_t slot);
    case (msaa)
      MSAA_4X: return slot[5:0];
      MSAA_2X: return slot[6:1];
      default: return slot[7:2];
    endcase
  endfunction

  // First bank of a slot; the row bits are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t slot_base(msaa_e msaa, slot_t slot);
    case (msaa)
      MSAA_4X: return bank_t'(0);
      MSAA_2X: return {slot[0], 2'b00};
      default: return {slot[1:0], 1'b0};
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bank_mask_t slot_banks(msaa_e msaa, slot_t slot);
    case (msaa)
      MSAA_4X: return 8'hFF;
      MSAA_2X: return 8'h0F << slot_base(msaa, slot);
      default: return 8'h03 << slot_base(msaa, slot);
    endcase
  endfunction

  function automatic bank_t word_bank(msaa_e msaa, tc_addr_t addr);
    case (msaa)
      MSAA_4X: return addr.pkt_slot;
      MSAA_2X: return slot_base(msaa, addr.slot) | {1'b0, addr.pkt_slot[1:0]};
      default: return slot_base(msaa, addr.slot) | {2'b00, addr.pkt_slot[0]};
    endcase
  endfunction

  function automatic block_mask_t all_blocks(msaa_e msaa);
    case (msaa)
      MSAA_4X: return 4'hF;
      MSAA_2X: return 4'h3;
      default: return 4'h1;
    endcase
  endfunction

  // Slices holding block s in every bank of its slot
  function automatic slice_mask_t block_slices(msaa_e msaa, logic [1:0] s);
    case (msaa)
      MSAA_4X: return slice_mask_t'(1) << s;
      MSAA_2X: return slice_mask_t'(3) << {s[0], 1'b0};
      default: return 4'hF;
    endcase
  endfunction

  // ===========================================================================
  // LANE ORDER
  // ===========================================================================
  // Depth is stored with block s in its own slices, so that a 64-byte chunk
  // of a block maps to exactly two whole slices and fills need no byte masks.
  // Returns the stored lane of packet lane 'lane'.
  function automatic logic [4:0] phys_lane(msaa_e msaa, logic [4:0] lane);
    case (msaa)
      MSAA_4X: return {lane[1:0], lane[3], lane[4], lane[2]};
      MSAA_2X: return {lane[0], lane[2], lane[4:3], lane[1]};
      default: return {lane[4], lane[1], lane[3:2], lane[0]};
    endcase
  endfunction

  // Packet lane held in stored lane 'phys', the inverse of phys_lane
  function automatic logic [4:0] pkt_lane(msaa_e msaa, logic [4:0] phys);
    case (msaa)
      MSAA_4X: return {phys[1], phys[2], phys[0], phys[4:3]};
      MSAA_2X: return {phys[2:1], phys[3], phys[0], phys[4]};
      default: return {phys[4], phys[2:1], phys[3], phys[0]};
    endcase
  endfunction

  // Byte of the tile's stencil plane that holds lane 'lane' of packet slot 'pkt'
  function automatic logic [7:0] sten_byte(msaa_e msaa, logic [2:0] pkt, logic [4:0] lane);
    logic [1:0] s;
    logic [2:0] x;
    logic [2:0] y;
    case (msaa)
      MSAA_4X: begin
        s = lane[1:0];
        x = {pkt[0], lane[4], lane[2]};
        y = {pkt[2:1], lane[3]};
      end
      MSAA_2X: begin
        s = {1'b0, lane[0]};
        x = {lane[4:3], lane[1]};
        y = {pkt[1:0], lane[2]};
      end
      default: begin
        s = 2'd0;
        x = {lane[3:2], lane[0]};
        y = {pkt[0], lane[4], lane[1]};
      end
    endcase
    return {s, y, x};
  endfunction

  // ===========================================================================
  // BURSTS
  // ===========================================================================
  // The top and bottom block never decide their own search
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] low_block(block_mask_t blocks);
    if (blocks[0]) return 2'd0;
    if (blocks[1]) return 2'd1;
    if (blocks[2]) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic [1:0] high_block(block_mask_t blocks);
    if (blocks[3]) return 2'd3;
    if (blocks[2]) return 2'd2;
    if (blocks[1]) return 2'd1;
    return 2'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Blocks of the mask that occupy chunk row k in their state
  function automatic block_mask_t row_blocks(msaa_e msaa, block_mask_t blocks,
                                             block_states_t states, logic [1:0] k);
    block_mask_t row;
    for (int unsigned s = 0; s < MaxBlocks; s++) begin
      row[s] = blocks[s] && all_blocks(msaa) [s] && (state_chunks(states[s]) > {1'b0, k});
    end
    return row;
  endfunction

  // Leading chunk rows that hold every block of the tile
  function automatic logic [2:0] full_rows(msaa_e msaa, block_mask_t blocks, block_states_t states);
    logic [2:0] rows;
    rows = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      if (rows == 3'(k) && row_blocks(msaa, blocks, states, 2'(k)) == all_blocks(msaa))
        rows = 3'(k + 1);
    end
    return rows;
  endfunction

  // Chunk rows with at least one block; the rows of a tile are nested
  function automatic logic [2:0] live_rows(msaa_e msaa, block_mask_t blocks, block_states_t states);
    logic [2:0] rows;
    rows = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      if (row_blocks(msaa, blocks, states, 2'(k)) != '0) rows = 3'(k + 1);
    end
    return rows;
  endfunction

  function automatic logic [2:0] full_bursts(msaa_e msaa, logic [2:0] rows);
    if (rows == '0) return 3'd0;
    if (msaa == MSAA_4X) return (rows + 3'd1) >> 1;
    return 3'd1;
  endfunction

  // Write-back bursts of a tile: the leading full rows as one run in bursts of
  // up to 16 beats, then one burst per further row spanning its blocks, with
  // no strobes on the blocks between
  function automatic logic [2:0] depth_bursts(msaa_e msaa, block_mask_t blocks,
                                              block_states_t states);
    logic [2:0] full;
    full = full_rows(msaa, blocks, states);
    return full_bursts(msaa, full) + live_rows(msaa, blocks, states) - full;
  endfunction

  function automatic mem_req_t depth_burst(addr_t tile_addr, msaa_e msaa, block_mask_t blocks,
                                           block_states_t states, logic [2:0] burst);
    mem_req_t req;
    logic [2:0] full;
    logic [2:0] nfull;
    logic [5:0] run_beats;
    logic [5:0] left;
    logic [1:0] k;
    block_mask_t row;
    full  = full_rows(msaa, blocks, states);
    nfull = full_bursts(msaa, full);
    if (burst < nfull) begin
      run_beats = 6'(full) << (msaa + 2'd1);
      left = run_beats - {burst[1:0], 4'd0};
      req.addr = tile_addr + addr_t'({burst[1:0], 9'd0});
      req.len = (left > 6'd16) ? 8'd15 : 8'(left - 6'd1);
    end else begin
      k = 2'(full + (burst - nfull));
      row = row_blocks(msaa, blocks, states, k);
      req.addr = tile_addr + addr_t'({(({2'b00, k} << msaa) + {2'b00, low_block(row)}), 6'd0});
      req.len = {5'd0, high_block(row) - low_block(row), 1'b1};
    end
    return req;
  endfunction

  function automatic logic [7:0] sten_burst_len(msaa_e msaa);
    case (msaa)
      MSAA_4X: return 8'd7;
      MSAA_2X: return 8'd3;
      default: return 8'd1;
    endcase
  endfunction

  function automatic addr_t depth_tile_addr(addr_t base, tile_index_t tile, msaa_e msaa);
    return base + (addr_t'(tile) << (4'd8 + 4'(msaa)));
  endfunction

  function automatic addr_t sten_tile_addr(addr_t base, tile_index_t tile, msaa_e msaa);
    return base + (addr_t'(tile) << (4'd6 + 4'(msaa)));
  endfunction

  // Burst n of a tile move: the depth bursts of the blocks, then the stencil
  function automatic mem_req_t tile_burst(addr_t depth_base, addr_t stencil_base, msaa_e msaa,
                                          tile_index_t tile, block_mask_t blocks,
                                          block_states_t states, logic [2:0] burst);
    mem_req_t req;
    if (burst < depth_bursts(msaa, blocks, states)) begin
      req = depth_burst(depth_tile_addr(depth_base, tile, msaa), msaa, blocks, states, burst);
    end else begin
      req.addr = sten_tile_addr(stencil_base, tile, msaa);
      req.len  = sten_burst_len(msaa);
    end
    return req;
  endfunction

  // ===========================================================================
  // READ BURSTS
  // ===========================================================================
  // Reads take the leading full rows as write-backs do, but split every
  // further row into its runs of adjacent blocks, so that no chunk outside a
  // block's state is read. A tile is walked by position, one burst a clock.
  typedef struct packed {
    logic [2:0] row;  // 4 once the last row is issued
    logic part;  // second run of the row
  } read_pos_t;

  // Lowest run of adjacent blocks in a chunk row
  function automatic block_mask_t first_run(block_mask_t row);
    block_mask_t run;
    logic seen;
    logic open;
    run  = '0;
    seen = 1'b0;
    open = 1'b0;
    for (int unsigned s = 0; s < MaxBlocks; s++) begin
      run[s] = row[s] && (!seen || open);
      open   = run[s];
      seen   = seen || row[s];
    end
    return run;
  endfunction

  // Four blocks hold at most two runs, so the second is the rest of the row
  function automatic block_mask_t row_run(block_mask_t row, logic part);
    return part ? (row & ~first_run(row)) : first_run(row);
  endfunction

  // Next block of the row above block s
  function automatic logic [1:0] block_after(block_mask_t row, logic [1:0] s);
    return low_block(row & (block_mask_t'(4'b1110) << s));
  endfunction

  // Depth reads of a tile end at the first row that no block holds
  function automatic logic read_done(msaa_e msaa, block_mask_t blocks, block_states_t states,
                                     logic [2:0] row);
    return row[2] || (row_blocks(msaa, blocks, states, row[1:0]) == '0);
  endfunction

  // The surface base is 4 KiB aligned, so a tile address has no bits below
  // the tile size and the offset is ORed in without a carry
  function automatic mem_req_t read_burst(addr_t tile_addr, msaa_e msaa, block_mask_t blocks,
                                          block_states_t states, read_pos_t pos);
    mem_req_t req;
    logic [2:0] full;
    logic [2:0] rows;
    logic [5:0] beats;
    logic [9:0] offset;
    block_mask_t run;
    full = full_rows(msaa, blocks, states);
    if (pos.row < full) begin
      rows = full - pos.row;
      if (msaa == MSAA_4X && rows > 3'd2) rows = 3'd2;
      beats = 6'(rows) << (msaa + 2'd1);
      offset = {2'b00, pos.row[1:0], 6'd0} << msaa;
      req.addr = tile_addr | addr_t'(offset);
      req.len = 8'(beats - 6'd1);
    end else begin
      run = row_run(row_blocks(msaa, blocks, states, pos.row[1:0]), pos.part);
      req.addr = tile_addr |
          addr_t'({(({2'b00, pos.row[1:0]} << msaa) + {2'b00, low_block(run)}), 6'd0});
      req.len = {5'd0, high_block(run) - low_block(run), 1'b1};
    end
    return req;
  endfunction

  function automatic read_pos_t read_next(msaa_e msaa, block_mask_t blocks, block_states_t states,
                                          read_pos_t pos);
    read_pos_t next;
    logic [2:0] full;
    block_mask_t row;
    full = full_rows(msaa, blocks, states);
    row  = row_blocks(msaa, blocks, states, pos.row[1:0]);
    next = '{row: pos.row + 3'd1, part: 1'b0};
    if (pos.row < full) begin
      next.row = (msaa == MSAA_4X && full > pos.row + 3'd2) ? pos.row + 3'd2 : full;
    end else if (!pos.part && row_run(row, 1'b1) != '0) begin
      next.part = 1'b1;
      next.row  = pos.row;
    end
    return next;
  endfunction

  // Read burst at a position of a tile fill: the depth, then the stencil
  function automatic mem_req_t tile_read(addr_t depth_base, addr_t stencil_base, msaa_e msaa,
                                         tile_index_t tile, block_mask_t blocks,
                                         block_states_t states, read_pos_t pos);
    mem_req_t req;
    if (!read_done(msaa, blocks, states, pos.row)) begin
      req = read_burst(depth_tile_addr(depth_base, tile, msaa), msaa, blocks, states, pos);
    end else begin
      req.addr = sten_tile_addr(stencil_base, tile, msaa);
      req.len  = sten_burst_len(msaa);
    end
    return req;
  endfunction

  // ===========================================================================
  // BLOCK ORDER IN THE BANKS
  // ===========================================================================
  // Sample y*8+x of a block held by bank word 'pb' (bank minus the slot's
  // first bank) at lane j of the block's slices
  function automatic logic [5:0] block_sample(msaa_e msaa, logic [2:0] pb, logic [4:0] j);
    case (msaa)
      MSAA_4X: return {pb[2:1], j[2], pb[0], j[1:0]};
      MSAA_2X: return {pb[1:0], j[3:0]};
      default: return {pb[0], j};
    endcase
  endfunction

  // Bank word (minus the slot's first bank) and lane of sample i of block s
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] sample_bank(msaa_e msaa, logic [5:0] i);
    case (msaa)
      MSAA_4X: return {i[5:4], i[2]};
      MSAA_2X: return {1'b0, i[5:4]};
      default: return {2'b00, i[5]};
    endcase
  endfunction

  function automatic logic [4:0] sample_lane(msaa_e msaa, logic [1:0] s, logic [5:0] i);
    case (msaa)
      MSAA_4X: return {s, i[3], i[1:0]};
      MSAA_2X: return {s[0], i[3:0]};
      default: return i[4:0];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lanes of one block in one bank word
  function automatic int unsigned block_lanes(msaa_e msaa);
    case (msaa)
      MSAA_4X: return 8;
      MSAA_2X: return 16;
      default: return 32;
    endcase
  endfunction

  // In-bounds value for a failed fill, from the entry's upper bound
  function automatic depth_t fill_err_value(hiz_t zmax, fmt_e fmt);
    depth_t order;
    if (fmt == FMT_D24) return {8'h00, zmax};
    order = hiz_lo(zmax, fmt);
    // Clamp to the order of -inf and +inf so the value is never a NaN
    if (order < 32'h007F_FFFF) order = 32'h007F_FFFF;
    if (order > 32'hFF80_0000) order = 32'hFF80_0000;
    return order[31] ? {1'b0, order[30:0]} : ~order;
  endfunction

  // Decode requests of the clear engine, served by the fill decoder
  localparam int unsigned DecTagWidth = 3;  // block and last flag
  localparam int unsigned DecResultDepth = 2;

  typedef logic [DecTagWidth-1:0] dec_tag_t;

endpackage
