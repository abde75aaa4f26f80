// Tile worker of the clear engine: reads a tile's stored blocks, decodes them, writes RAW and bounds.
module cz_clear_tile
  import cz_pkg::*;
  import cz_tile_pkg::*;
  import cz_clear_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the mode, format and depth clear value are used
    /* verilator lint_off UNUSEDSIGNAL */
    input surface_t surface_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       job_valid_i,
    output logic       job_ready_o,
    input  tile_work_t job_i,

    output logic         result_valid_o,
    output tile_bounds_t result_o,

    output logic       mem_rd_req_valid_o,
    input  logic       mem_rd_req_ready_i,
    output mem_req_t   mem_rd_req_o,
    input  logic       mem_rd_valid_i,
    output logic       mem_rd_ready_o,
    // Beats are counted, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rdata_t mem_rd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wr_cmd_t wr_o,

    // Decoder of the tile cache
    output logic                                          dec_req_valid_o,
    input  logic                                          dec_req_ready_i,
    output blk_state_e                                    dec_req_state_o,
    output logic       [BlockSamples-1:0][DepthWidth-1:0] dec_req_data_o,
    output dec_tag_t                                      dec_req_tag_o,
    input  logic                                          dec_res_valid_i,
    output logic                                          dec_res_ready_o,
    input  logic       [BlockSamples-1:0][DepthWidth-1:0] dec_res_block_i,
    input  depth_t                                        dec_res_min_i,
    input  depth_t                                        dec_res_max_i,
    input  dec_tag_t                                      dec_res_tag_i
);
  `include "cz_assert.svh"

  typedef enum logic [1:0] {
    TW_IDLE,
    TW_READ,
    TW_DECODE,
    TW_FINISH
  } tw_state_e;

  msaa_e msaa;
  assign msaa = surface_i.msaa;

  tw_state_e state_q;
  // has_cleared is taken at the job handshake
  /* verilator lint_off UNUSEDSIGNAL */
  tile_work_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] rows;

  assign rows = live_rows(msaa, job_q.blocks, job_q.states);
  assign job_ready_o = (state_q == TW_IDLE);

  // ===========================================================================
  // READ REQUESTS
  // ===========================================================================
  read_pos_t pos_q;
  logic reads_done;

  assign reads_done = read_done(msaa, job_q.blocks, job_q.states, pos_q.row);
  assign mem_rd_req_valid_o = (state_q == TW_READ) && !reads_done;
  assign mem_rd_req_o = read_burst(job_q.tile_addr, msaa, job_q.blocks, job_q.states, pos_q);

  // ===========================================================================
  // READ DATA
  // ===========================================================================
  chunk_t [MaxBlocks-1:0][3:0] stage_q;  // flops, read by block
  logic [1:0] it_k_q, it_s_q;
  logic it_h_q;
  logic [BeatWidth-1:0] hold_q;
  logic fail_q;
  block_mask_t cur_row;
  block_mask_t next_row;
  logic [1:0] row_next;
  logic row_end;
  logic depth_end;
  logic beat_take;

  assign cur_row = row_blocks(msaa, job_q.blocks, job_q.states, it_k_q);
  assign next_row = row_blocks(msaa, job_q.blocks, job_q.states, it_k_q + 2'd1);
  assign row_next = block_after(cur_row, it_s_q);
  assign row_end = (it_s_q == high_block(cur_row)) && it_h_q;
  assign depth_end = row_end && ({1'b0, it_k_q} + 3'd1 == rows);
  assign mem_rd_ready_o = (state_q == TW_READ);
  assign beat_take = mem_rd_valid_i && mem_rd_ready_o;

  always_ff @(posedge clk_i) begin
    if (beat_take && !it_h_q) hold_q <= mem_rd_i.data;
  end

  // Chunks are written with decoded enables, so the buffer stays flops
  // rather than an inferred memory above the macro limit
  for (genvar block = 0; block < MaxBlocks; block++) begin : g_block
    for (genvar row = 0; row < 4; row++) begin : g_row
      always_ff @(posedge clk_i) begin
        if (beat_take && it_h_q && (it_s_q == 2'(block)) && (it_k_q == 2'(row)))
          stage_q[block][row] <= {mem_rd_i.data, hold_q};
      end
    end
  end

  // ===========================================================================
  // DECODE
  // ===========================================================================
  typedef struct packed {
    logic [1:0] block;
    logic last;
  } dec_user_t;

  block_mask_t left_q;  // blocks still to send
  block_mask_t back_q;  // blocks whose results have returned
  block_mask_t owed;
  logic [1:0] dec_s;
  logic dec_last;
  dec_user_t dec_in_user;
  blk_state_e dec_state;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_data;
  logic dec_out_valid;
  logic dec_out_ready;
  logic dec_send;
  dec_user_t dec_out_user;

  assign dec_s = low_block(left_q);
  assign dec_last = ((left_q & ~(block_mask_t'(1) << dec_s)) == '0);
  assign dec_state = blk_state_e'(job_q.states[dec_s]);
  assign dec_in_user = '{block: dec_s, last: dec_last};
  assign owed = job_q.blocks & ~left_q & ~back_q;

  // RAW blocks enter as orders
  always_comb begin
    dec_data = {stage_q[dec_s][3], stage_q[dec_s][2], stage_q[dec_s][1], stage_q[dec_s][0]};
    if (dec_state == BLK_RAW) begin
      for (int unsigned i = 0; i < BlockSamples; i++) begin
        dec_data[i] = depth_order(dec_data[i], surface_i.fmt);
      end
    end
  end

  assign dec_req_valid_o = (state_q == TW_DECODE) && (left_q != '0);
  assign dec_req_state_o = dec_state;
  assign dec_req_data_o = dec_data;
  assign dec_req_tag_o = dec_tag_t'(dec_in_user);
  assign dec_send = dec_req_valid_o && dec_req_ready_i;

  // Results outside a decode can only be left over from before a reset of
  // this unit alone, and are dropped
  assign dec_out_valid = dec_res_valid_i && (state_q == TW_DECODE);
  assign dec_res_ready_o = dec_out_ready || (state_q != TW_DECODE);
  assign dec_out_user = dec_user_t'(dec_res_tag_i);

  // ===========================================================================
  // RAW WRITES AND BOUNDS
  // ===========================================================================
  // A decoded block that must become RAW is written as four two-beat chunks
  logic [BlockSamples-1:0][DepthWidth-1:0] raw_q;
  logic raw_valid_q;
  logic [1:0] raw_s_q;
  logic [1:0] raw_k_q;
  depth_t lo_q, hi_q;
  logic done_q;
  logic take;

  assign dec_out_ready = !raw_valid_q;
  assign take = dec_out_valid && dec_out_ready;
  assign wr_valid_o = raw_valid_q;

  always_comb begin
    wr_o = '0;
    wr_o.req.addr = job_q.tile_addr |
        addr_t'({(({2'b00, raw_k_q} << msaa) + {2'b00, raw_s_q}), 6'd0});
    wr_o.req.len = 8'd1;
    wr_o.data = raw_q[ChunkSamples*raw_k_q+:ChunkSamples];
    wr_o.last_strb = '1;
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int unsigned i = 0; i < BlockSamples; i++) begin
        raw_q[i] <= depth_from_order(dec_res_block_i[i], surface_i.fmt);
      end
      raw_s_q <= dec_out_user.block;
      if (dec_res_min_i < lo_q) lo_q <= dec_res_min_i;
      if (dec_res_max_i > hi_q) hi_q <= dec_res_max_i;
    end
    if (job_valid_i && job_ready_o) begin
      // CLEARED blocks of the tile count at the clear value
      lo_q <= job_i.has_cleared ? depth_order(surface_i.depth_clear, surface_i.fmt) : '1;
      hi_q <= job_i.has_cleared ? depth_order(surface_i.depth_clear, surface_i.fmt) : '0;
    end
  end

  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TW_IDLE;
      job_q <= '0;
      pos_q <= '0;
      it_k_q <= '0;
      it_s_q <= '0;
      it_h_q <= 1'b0;
      fail_q <= 1'b0;
      left_q <= '0;
      back_q <= '0;
      raw_valid_q <= 1'b0;
      raw_k_q <= '0;
      done_q <= 1'b0;
    end else begin
      if (mem_rd_req_valid_o && mem_rd_req_ready_i)
        pos_q <= read_next(msaa, job_q.blocks, job_q.states, pos_q);
      if (beat_take) begin
        fail_q <= fail_q || mem_rd_i.err;
        it_h_q <= !it_h_q;
        if (it_h_q) begin
          if (row_end) begin
            it_k_q <= it_k_q + 2'd1;
            it_s_q <= low_block(next_row);
          end else begin
            it_s_q <= row_next;
          end
        end
      end
      if (dec_send) left_q <= left_q & ~(block_mask_t'(1) << dec_s);
      if (take) begin
        back_q <= back_q | (block_mask_t'(1) << dec_out_user.block);
        raw_valid_q <= job_q.write_raw[dec_out_user.block];
        raw_k_q <= '0;
        done_q <= dec_out_user.last;
      end else if (wr_valid_o && wr_ready_i) begin
        raw_k_q <= raw_k_q + 2'd1;
        if (raw_k_q == 2'd3) raw_valid_q <= 1'b0;
      end
      unique case (state_q)
        TW_IDLE: begin
          if (job_valid_i) begin
            job_q   <= job_i;
            pos_q   <= '0;
            it_k_q  <= '0;
            it_s_q  <= low_block(job_i.blocks);
            it_h_q  <= 1'b0;
            fail_q  <= 1'b0;
            left_q  <= job_i.blocks;
            back_q  <= '0;
            done_q  <= 1'b0;
            state_q <= TW_READ;
          end
        end
        TW_READ: begin
          if (beat_take && depth_end) state_q <= TW_DECODE;
        end
        TW_DECODE: begin
          if (done_q && !raw_valid_q) state_q <= TW_FINISH;
        end
        TW_FINISH: state_q <= TW_IDLE;
      endcase
    end
  end

  // A failed read leaves the tile undefined, so its bounds cover the whole range
  assign result_valid_o = (state_q == TW_FINISH);
  always_comb begin
    result_o.err  = fail_q;
    result_o.zmin = fail_q ? '0 : hiz_of(lo_q, surface_i.fmt);
    result_o.zmax = fail_q ? '1 : hiz_of(hi_q, surface_i.fmt);
  end

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(tw_rd_req, mem_rd_req_valid_o, mem_rd_req_ready_i, mem_rd_req_o)
  `CZ_ASSERT_HANDSHAKE(tw_wr, wr_valid_o, wr_ready_i, wr_o)
  `CZ_ASSERT(tw_job_reads, job_valid_i && job_ready_o |-> job_i.blocks != '0)
  `CZ_ASSERT(tw_beats_in_read, mem_rd_valid_i && mem_rd_ready_o |-> pos_q != '0)
  `CZ_ASSERT(tw_beat_in_row, beat_take |-> cur_row[it_s_q])
  `CZ_ASSERT_HANDSHAKE(tw_dec_req, dec_req_valid_o, dec_req_ready_i, {
                       dec_req_state_o, dec_req_tag_o, dec_req_data_o})
  `CZ_ASSERT_KNOWN(tw_dec_res_ready_known, dec_res_ready_o)
  `CZ_ASSERT(tw_dec_result_owed, take |-> owed != '0)
  `CZ_ASSERT(tw_dec_result_order, take |-> dec_out_user.block == low_block(owed))
  `CZ_ASSERT(
      tw_dec_last_flag,
      take && dec_out_user.last |-> (left_q == '0) && (owed == (block_mask_t'(1) << dec_out_user.block)))
  `CZ_ASSERT(tw_dec_all_back, state_q == TW_FINISH |-> back_q == job_q.blocks)
  `CZ_COVER(tw_raw_write, wr_valid_o && wr_ready_i)
  `CZ_COVER(tw_failed_read, result_valid_o && fail_q)
  `CZ_COVER(tw_row_gap, beat_take && it_h_q && !row_end && row_next != it_s_q + 2'd1)

endmodule
