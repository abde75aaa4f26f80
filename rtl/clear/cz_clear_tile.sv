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
    output wr_cmd_t wr_o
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
  logic [2:0] bursts;
  logic [2:0] rows;

  assign bursts = depth_bursts(msaa, job_q.blocks, job_q.states);
  assign rows = live_rows(msaa, job_q.blocks, job_q.states);
  assign job_ready_o = (state_q == TW_IDLE);

  // ===========================================================================
  // READ REQUESTS
  // ===========================================================================
  logic [2:0] burst_q;

  assign mem_rd_req_valid_o = (state_q == TW_READ) && (burst_q != bursts);
  assign mem_rd_req_o = depth_burst(job_q.tile_addr, msaa, job_q.blocks, job_q.states, burst_q);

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
  logic row_end;
  logic depth_end;
  logic beat_take;

  assign cur_row = row_blocks(msaa, job_q.blocks, job_q.states, it_k_q);
  assign next_row = row_blocks(msaa, job_q.blocks, job_q.states, it_k_q + 2'd1);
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
        if (beat_take && it_h_q && cur_row[it_s_q] && (it_s_q == 2'(block)) && (it_k_q == 2'(row)))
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

  block_mask_t left_q;
  logic [1:0] dec_s;
  logic dec_last;
  dec_user_t dec_in_user;
  logic dec_in_valid;
  logic dec_in_ready;
  blk_state_e dec_state;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_data;
  logic dec_out_valid;
  logic dec_out_ready;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_out_block;
  depth_t dec_out_min;
  depth_t dec_out_max;
  dec_user_t dec_out_user;

  assign dec_s = low_block(left_q);
  assign dec_last = ((left_q & ~(block_mask_t'(1) << dec_s)) == '0);
  assign dec_in_valid = (state_q == TW_DECODE) && (left_q != '0);
  assign dec_state = blk_state_e'(job_q.states[dec_s]);
  assign dec_in_user = '{block: dec_s, last: dec_last};

  // RAW blocks enter as orders
  always_comb begin
    dec_data = {stage_q[dec_s][3], stage_q[dec_s][2], stage_q[dec_s][1], stage_q[dec_s][0]};
    if (dec_state == BLK_RAW) begin
      for (int unsigned i = 0; i < BlockSamples; i++) begin
        dec_data[i] = depth_order(dec_data[i], surface_i.fmt);
      end
    end
  end

  cz_ddpcm_dec #(
      .Side     (TileDim),
      .Width    (DepthWidth),
      .UserWidth($bits(dec_user_t))
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dec_in_valid),
      .in_ready_o (dec_in_ready),
      .in_state_i (dec_state),
      .in_data_i  (dec_data),
      .in_user_i  (dec_in_user),
      .out_valid_o(dec_out_valid),
      .out_ready_i(dec_out_ready),
      .out_block_o(dec_out_block),
      .out_min_o  (dec_out_min),
      .out_max_o  (dec_out_max),
      .out_user_o (dec_out_user)
  );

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

  assign dec_out_ready = !raw_valid_q && (state_q == TW_DECODE);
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
        raw_q[i] <= depth_from_order(dec_out_block[i], surface_i.fmt);
      end
      raw_s_q <= dec_out_user.block;
      if (dec_out_min < lo_q) lo_q <= dec_out_min;
      if (dec_out_max > hi_q) hi_q <= dec_out_max;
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
      burst_q <= '0;
      it_k_q <= '0;
      it_s_q <= '0;
      it_h_q <= 1'b0;
      fail_q <= 1'b0;
      left_q <= '0;
      raw_valid_q <= 1'b0;
      raw_k_q <= '0;
      done_q <= 1'b0;
    end else begin
      if (mem_rd_req_valid_o && mem_rd_req_ready_i) burst_q <= burst_q + 3'd1;
      if (beat_take) begin
        fail_q <= fail_q || mem_rd_i.err;
        it_h_q <= !it_h_q;
        if (it_h_q) begin
          if (row_end) begin
            it_k_q <= it_k_q + 2'd1;
            it_s_q <= low_block(next_row);
          end else begin
            it_s_q <= it_s_q + 2'd1;
          end
        end
      end
      if (dec_in_valid && dec_in_ready) left_q <= left_q & ~(block_mask_t'(1) << dec_s);
      if (take) begin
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
            burst_q <= '0;
            it_k_q  <= '0;
            it_s_q  <= low_block(job_i.blocks);
            it_h_q  <= 1'b0;
            fail_q  <= 1'b0;
            left_q  <= job_i.blocks;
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
        default:   state_q <= TW_IDLE;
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
  `CZ_ASSERT(tw_beats_in_read, mem_rd_valid_i && mem_rd_ready_o |-> burst_q != '0)
  `CZ_COVER(tw_raw_write, wr_valid_o && wr_ready_i)
  `CZ_COVER(tw_failed_read, result_valid_o && fail_q)

endmodule
