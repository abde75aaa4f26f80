// Tile cache miss queue and fill engine: read requests, chunk scatter and clear-value fills.
module cz_tile_fill
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned QueueDepth = 32  // miss queue, the reservation window
) (
    input logic     clk_i,
    input logic     rst_ni,
    // Only the mode, format, bases and clear values are used
    /* verilator lint_off UNUSEDSIGNAL */
    input surface_t surface_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  fill_job_t job_i,
    output logic      empty_o,

    input logic [MaxSlots-1:0] gather_pending_i,

    output logic       mem_rd_req_valid_o,
    input  logic       mem_rd_req_ready_i,
    output mem_req_t   mem_rd_req_o,
    input  logic       mem_rd_valid_i,
    output logic       mem_rd_ready_o,
    input  mem_rdata_t mem_rd_i,

    output bank_mask_t                                       fdw_req_o,
    output row_t                                             fdw_row_o,
    output slice_mask_t                                      fdw_slices_o,
    output logic                                             fdw_sten_we_o,
    output logic        [NumBanks-1:0][       BankWidth-1:0] fdw_depth_o,
    output logic        [NumBanks-1:0][StencilBankWidth-1:0] fdw_sten_o,
    input  bank_mask_t                                       fdw_grant_i,

    output bank_mask_t  cdw_req_o,
    output row_t        cdw_row_o,
    output slice_mask_t cdw_slices_o,
    output logic        cdw_sten_we_o,
    output depth_t      cdw_value_o,
    output stencil_t    cdw_sten_value_o,
    input  bank_mask_t  cdw_grant_i,

    output logic        done_a_valid_o,
    output slot_t       done_a_slot_o,
    output logic        done_b_valid_o,
    output slot_t       done_b_slot_o,
    output logic        ferr_valid_o,
    output slot_t       ferr_slot_o,
    output block_mask_t ferr_blocks_o,
    output logic        ferr_sten_o,

    // Decoder requests and results of the clear engine
    input  logic                                          dec_req_valid_i,
    output logic                                          dec_req_ready_o,
    input  blk_state_e                                    dec_req_state_i,
    input  logic       [BlockSamples-1:0][DepthWidth-1:0] dec_req_data_i,
    input  dec_tag_t                                      dec_req_tag_i,
    output logic                                          dec_res_valid_o,
    input  logic                                          dec_res_ready_i,
    output logic       [BlockSamples-1:0][DepthWidth-1:0] dec_res_block_o,
    output depth_t                                        dec_res_min_o,
    output depth_t                                        dec_res_max_o,
    output dec_tag_t                                      dec_res_tag_o
);
  `include "cz_assert.svh"

  localparam int unsigned PtrWidth = $clog2(QueueDepth) + 1;
  localparam int unsigned StenBeats = 8;

  typedef logic [PtrWidth-1:0] ptr_t;

  msaa_e msaa;
  assign msaa = surface_i.msaa;

  // ===========================================================================
  // MISS QUEUE
  // ===========================================================================
  fill_job_t queue_q[QueueDepth];
  ptr_t wr_ptr_d, wr_ptr_q;
  ptr_t iss_ptr_d, iss_ptr_q;
  ptr_t dat_ptr_d, dat_ptr_q;
  ptr_t clr_ptr_d, clr_ptr_q;
  ptr_t used_iss, used_dat, used_clr;

  assign used_iss = wr_ptr_q - iss_ptr_q;
  assign used_dat = wr_ptr_q - dat_ptr_q;
  assign used_clr = wr_ptr_q - clr_ptr_q;
  assign job_ready_o = (used_iss != ptr_t'(QueueDepth)) && (used_dat != ptr_t'(QueueDepth)) &&
      (used_clr != ptr_t'(QueueDepth));
  assign wr_ptr_d = wr_ptr_q + ptr_t'(job_valid_i && job_ready_o);

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) queue_q[wr_ptr_q[PtrWidth-2:0]] <= job_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      iss_ptr_q <= '0;
      dat_ptr_q <= '0;
      clr_ptr_q <= '0;
    end else begin
      wr_ptr_q  <= wr_ptr_d;
      iss_ptr_q <= iss_ptr_d;
      dat_ptr_q <= dat_ptr_d;
      clr_ptr_q <= clr_ptr_d;
    end
  end

  // ===========================================================================
  // READ REQUESTS
  // ===========================================================================
  // Each stage reads only its own fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  fill_job_t iss_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic iss_has;
  logic iss_reads;
  logic iss_depth;  // a depth burst, else the stencil burst
  logic iss_in_full;
  read_pos_t iss_pos_d, iss_pos_q;
  read_pos_t iss_next;
  logic iss_next_done;
  logic iss_last;
  logic rq_valid_d, rq_valid_q;
  mem_req_t rq_d, rq_q;
  logic rq_load;

  assign iss_job = queue_q[iss_ptr_q[PtrWidth-2:0]];
  assign iss_has = (iss_ptr_q != wr_ptr_q);
  assign iss_reads = (iss_job.read_blocks != '0) || iss_job.sten_read;
  assign iss_depth = !read_done(msaa, iss_job.read_blocks, iss_job.states, iss_pos_q.row);
  assign iss_in_full = (iss_pos_q.row < full_rows(msaa, iss_job.read_blocks, iss_job.states));
  assign iss_next = read_next(msaa, iss_job.read_blocks, iss_job.states, iss_pos_q);
  assign iss_next_done = read_done(msaa, iss_job.read_blocks, iss_job.states, iss_next.row);
  assign iss_last = !iss_depth || (iss_next_done && !iss_job.sten_read);
  assign rq_load = iss_has && iss_reads && (!rq_valid_q || mem_rd_req_ready_i);

  always_comb begin
    iss_ptr_d = iss_ptr_q;
    iss_pos_d = iss_pos_q;
    rq_valid_d = rq_valid_q && !mem_rd_req_ready_i;
    rq_d = rq_q;
    if (iss_has && !iss_reads) begin
      iss_ptr_d = iss_ptr_q + 1'b1;
    end else if (rq_load) begin
      rq_valid_d = 1'b1;
      rq_d = tile_read(
        surface_i.depth_base,
        surface_i.stencil_base,
        msaa,
        iss_job.tile,
        iss_job.read_blocks,
        iss_job.states,
        iss_pos_q
      );
      if (iss_last) begin
        iss_ptr_d = iss_ptr_q + 1'b1;
        iss_pos_d = '0;
      end else begin
        iss_pos_d = iss_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_pos_q  <= '0;
      rq_valid_q <= 1'b0;
      rq_q       <= '0;
    end else begin
      iss_pos_q  <= iss_pos_d;
      rq_valid_q <= rq_valid_d;
      rq_q       <= rq_d;
    end
  end

  assign mem_rd_req_valid_o = rq_valid_q;
  assign mem_rd_req_o = rq_q;

  // ===========================================================================
  // READ DATA
  // ===========================================================================
  // Each stage reads only its own fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  fill_job_t dat_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dat_has;
  logic dat_reads;
  logic [2:0] dat_rows;

  assign dat_job   = queue_q[dat_ptr_q[PtrWidth-2:0]];
  assign dat_has   = (dat_ptr_q != wr_ptr_q);
  assign dat_reads = (dat_job.read_blocks != '0) || dat_job.sten_read;
  assign dat_rows  = live_rows(msaa, dat_job.read_blocks, dat_job.states);

  // Beat position: chunk row k, block s, half h, or stencil beat j
  logic it_fresh_d, it_fresh_q;
  logic it_sten_d, it_sten_q;
  logic [1:0] it_k_d, it_k_q;
  logic [1:0] it_s_d, it_s_q;
  logic it_h_d, it_h_q;
  logic [2:0] it_j_d, it_j_q;
  logic cur_sten;
  logic [1:0] cur_k;
  logic [1:0] cur_s;
  logic cur_h;
  logic [2:0] cur_j;
  logic [2:0] sten_last_j;
  block_mask_t cur_row;
  block_mask_t next_row;
  logic [1:0] row_high;
  logic [1:0] row_next;
  logic row_end;
  logic depth_end;

  assign cur_row = row_blocks(msaa, dat_job.read_blocks, dat_job.states, cur_k);
  assign next_row = row_blocks(msaa, dat_job.read_blocks, dat_job.states, cur_k + 2'd1);
  assign row_high = high_block(cur_row);
  assign row_next = block_after(cur_row, cur_s);
  assign cur_sten = it_fresh_q ? (dat_job.read_blocks == '0) : it_sten_q;
  assign cur_k = it_fresh_q ? 2'd0 : it_k_q;
  assign cur_s = it_fresh_q ? low_block(dat_job.read_blocks) : it_s_q;
  assign cur_h = it_fresh_q ? 1'b0 : it_h_q;
  assign cur_j = it_fresh_q ? 3'd0 : it_j_q;
  assign sten_last_j = 3'(sten_burst_len(msaa));
  assign row_end = (cur_s == row_high) && cur_h;
  assign depth_end = row_end && ({1'b0, cur_k} + 3'd1 == dat_rows);

  // Depth staging: two tiles, so one is decoded while the next arrives
  localparam int unsigned NumStages = 2;

  typedef struct packed {
    slot_t slot;
    block_mask_t blocks;
    block_states_t states;
    depth_t err_order;
  } stage_info_t;

  chunk_t [NumStages-1:0][MaxBlocks-1:0][3:0] stage_q;  // flops, read by block
  logic [NumStages-1:0][MaxBlocks-1:0][3:0] stage_err_q;
  stage_info_t [NumStages-1:0] stage_info_q;
  logic [NumStages-1:0] stage_full_q, stage_full_d;
  logic dat_buf_q;
  logic stage_write;
  logic stage_done;

  logic beat_ready;
  logic beat_take;
  logic beat_last;
  logic [BeatWidth-1:0] hold_q;
  logic hold_err_q;
  logic sten_err_d, sten_err_q;
  logic [StenBeats-1:0][BeatWidth-1:0] sten_stage_q;

  // Stencil operation waiting for the scatter port
  logic sten_pend_d, sten_pend_q;
  slot_t sten_slot_q;
  logic  sten_fail_q;
  logic  sten_busy;
  logic  sten_load;

  always_comb begin
    if (cur_sten) beat_ready = !sten_busy;
    else beat_ready = !stage_full_q[dat_buf_q];
  end

  assign mem_rd_ready_o = dat_has && dat_reads && beat_ready;
  assign beat_take = mem_rd_valid_i && mem_rd_ready_o;
  assign beat_last = cur_sten ? (cur_j == sten_last_j) : (depth_end && !dat_job.sten_read);
  assign stage_write = beat_take && !cur_sten && cur_h;
  assign stage_done = beat_take && !cur_sten && depth_end;

  always_comb begin
    dat_ptr_d = dat_ptr_q;
    it_fresh_d = it_fresh_q;
    it_sten_d = cur_sten;
    it_k_d = cur_k;
    it_s_d = cur_s;
    it_h_d = cur_h;
    it_j_d = cur_j;
    sten_err_d = sten_err_q;
    sten_pend_d = sten_pend_q;

    if (dat_has && !dat_reads) begin
      dat_ptr_d = dat_ptr_q + 1'b1;
    end else if (beat_take) begin
      it_fresh_d = 1'b0;
      if (!cur_sten) begin
        it_h_d = !cur_h;
        if (cur_h) begin
          if (row_end) begin
            it_k_d = cur_k + 1'b1;
            it_s_d = low_block(next_row);
            if (depth_end) it_sten_d = 1'b1;
          end else begin
            it_s_d = row_next;
          end
        end
      end else begin
        sten_err_d = (cur_j != '0 && sten_err_q) || mem_rd_i.err;
        it_j_d = cur_j + 1'b1;
        if (beat_last) sten_pend_d = 1'b1;
      end
      if (beat_last) begin
        dat_ptr_d  = dat_ptr_q + 1'b1;
        it_fresh_d = 1'b1;
      end
    end
    if (sten_load) sten_pend_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      it_fresh_q <= 1'b1;
      it_sten_q <= 1'b0;
      it_k_q <= '0;
      it_s_q <= '0;
      it_h_q <= 1'b0;
      it_j_q <= '0;
      hold_err_q <= 1'b0;
      sten_err_q <= 1'b0;
      sten_pend_q <= 1'b0;
      sten_slot_q <= '0;
      sten_fail_q <= 1'b0;
      dat_buf_q <= 1'b0;
      stage_full_q <= '0;
    end else begin
      it_fresh_q <= it_fresh_d;
      it_sten_q <= it_sten_d;
      it_k_q <= it_k_d;
      it_s_q <= it_s_d;
      it_h_q <= it_h_d;
      it_j_q <= it_j_d;
      sten_err_q <= sten_err_d;
      sten_pend_q <= sten_pend_d;
      stage_full_q <= stage_full_d;
      if (beat_take && !cur_sten && !cur_h) hold_err_q <= mem_rd_i.err;
      if (beat_take && cur_sten && beat_last) begin
        sten_slot_q <= dat_job.slot;
        sten_fail_q <= sten_err_d;
      end
      if (stage_done) dat_buf_q <= !dat_buf_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take && !cur_sten && !cur_h) hold_q <= mem_rd_i.data;
    if (beat_take && cur_sten) sten_stage_q[cur_j] <= mem_rd_i.data;
    if (stage_write) begin
      stage_err_q[dat_buf_q][cur_s][cur_k] <= mem_rd_i.err || hold_err_q;
    end
    if (stage_done) begin
      stage_info_q[dat_buf_q] <= '{
          slot: dat_job.slot,
          blocks: dat_job.read_blocks,
          states: dat_job.states,
          err_order: depth_order(dat_job.err_value, surface_i.fmt)
      };
    end
  end

  // Chunks are written with decoded enables, so the buffers stay flops with
  // one write port and a read multiplexer
  for (genvar stage = 0; stage < NumStages; stage++) begin : g_stage
    for (genvar block = 0; block < MaxBlocks; block++) begin : g_block
      for (genvar row = 0; row < 4; row++) begin : g_row
        always_ff @(posedge clk_i) begin
          if (stage_write && (dat_buf_q == 1'(stage)) && (cur_s == 2'(block)) && (cur_k == 2'(row)))
            stage_q[stage][block][row] <= {mem_rd_i.data, hold_q};
        end
      end
    end
  end

  // ===========================================================================
  // DECODE
  // ===========================================================================
  typedef struct packed {
    slot_t slot;
    logic [1:0] block;
    logic last;
  } dec_user_t;

  logic dec_fill_ready;
  logic dec_ext_busy;

  logic dec_buf_q;
  logic dec_fresh_q;
  block_mask_t dec_left_q;
  block_mask_t dec_left;
  logic [1:0] dec_s;
  logic dec_last;
  stage_info_t dec_info;
  logic dec_in_valid;
  blk_state_e dec_state;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_data;
  dec_user_t dec_in_user;
  logic [3:0] dec_fail;  // failed chunks of the block
  logic dec_push;
  logic [4:0] dec_count_q;  // up to the decoder's latency plus its skid buffer

  logic dec_out_valid;
  logic dec_out_ready;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_out_block;
  dec_user_t dec_out_user;

  assign dec_info = stage_info_q[dec_buf_q];
  assign dec_left = dec_fresh_q ? dec_info.blocks : dec_left_q;
  assign dec_s = low_block(dec_left);
  assign dec_last = ((dec_left & ~(block_mask_t'(1) << dec_s)) == '0);
  assign dec_in_valid = stage_full_q[dec_buf_q];
  assign dec_push = dec_in_valid && dec_fill_ready;

  // A RAW chunk that failed takes the in-bounds value. A compressed block
  // with a failed chunk cannot be decoded, so the whole block takes it.
  always_comb begin
    logic [2:0] chunks;
    chunks = state_chunks(dec_info.states[dec_s]);
    for (int unsigned k = 0; k < 4; k++) begin
      dec_fail[k] = stage_err_q[dec_buf_q][dec_s][k] && (3'(k) < chunks);
    end
    dec_state = blk_state_e'(dec_info.states[dec_s]);
    dec_data = {
      stage_q[dec_buf_q][dec_s][3],
      stage_q[dec_buf_q][dec_s][2],
      stage_q[dec_buf_q][dec_s][1],
      stage_q[dec_buf_q][dec_s][0]
    };
    if (dec_state == BLK_RAW) begin
      for (int unsigned i = 0; i < BlockSamples; i++) begin
        dec_data[i] = dec_fail[i/ChunkSamples] ? dec_info.err_order :
            depth_order(dec_data[i], surface_i.fmt);
      end
    end else if (dec_fail != '0) begin
      dec_state = BLK_RAW;
      dec_data  = {BlockSamples{dec_info.err_order}};
    end
    dec_in_user = '{slot: dec_info.slot, block: dec_s, last: dec_last};
  end

  always_comb begin
    stage_full_d = stage_full_q;
    if (stage_done) stage_full_d[dat_buf_q] = 1'b1;
    if (dec_push && dec_last) stage_full_d[dec_buf_q] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_buf_q   <= 1'b0;
      dec_fresh_q <= 1'b1;
      dec_left_q  <= '0;
      dec_count_q <= '0;
    end else begin
      if (dec_push) begin
        dec_left_q  <= dec_left & ~(block_mask_t'(1) << dec_s);
        dec_fresh_q <= dec_last;
        if (dec_last) dec_buf_q <= !dec_buf_q;
      end
      dec_count_q <= dec_count_q + 5'(dec_push) - 5'(dec_out_valid && dec_out_ready);
    end
  end

  // Failed chunks dirty their block
  assign ferr_valid_o  = (dec_push && (dec_fail != '0)) || (sten_load && sten_fail_q);
  assign ferr_slot_o   = sten_load ? sten_slot_q : dec_info.slot;
  assign ferr_blocks_o = (dec_push && (dec_fail != '0)) ? (block_mask_t'(1) << dec_s) : '0;
  assign ferr_sten_o   = sten_load && sten_fail_q;

  cz_tile_decoder #(
      .FillUserWidth($bits(dec_user_t))
  ) u_decoder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fill_valid_i    (dec_in_valid),
      .fill_ready_o    (dec_fill_ready),
      .fill_state_i    (dec_state),
      .fill_data_i     (dec_data),
      .fill_user_i     (dec_in_user),
      .fill_out_valid_o(dec_out_valid),
      .fill_out_ready_i(dec_out_ready),
      .fill_out_block_o(dec_out_block),
      .fill_out_user_o (dec_out_user),
      .dec_req_valid_i (dec_req_valid_i),
      .dec_req_ready_o (dec_req_ready_o),
      .dec_req_state_i (dec_req_state_i),
      .dec_req_data_i  (dec_req_data_i),
      .dec_req_tag_i   (dec_req_tag_i),
      .dec_res_valid_o (dec_res_valid_o),
      .dec_res_ready_i (dec_res_ready_i),
      .dec_res_block_o (dec_res_block_o),
      .dec_res_min_o   (dec_res_min_o),
      .dec_res_max_o   (dec_res_max_o),
      .dec_res_tag_o   (dec_res_tag_o),
      .ext_busy_o      (dec_ext_busy)
  );

  // ===========================================================================
  // SCATTER PORT
  // ===========================================================================
  // One operation writes a decoded block or a stencil plane into the slot
  logic op_valid_d, op_valid_q;
  logic op_sten_q;
  slot_t op_slot_q;
  logic [1:0] op_s_q;
  logic op_err_q;
  logic op_last_q;
  bank_mask_t op_banks_d, op_banks_q;
  logic [BlockSamples-1:0][DepthWidth-1:0] op_block_q;
  logic op_done;
  logic op_free;
  logic depth_load;

  assign op_done = op_valid_q && ((op_banks_q & ~fdw_grant_i) == '0);
  assign op_free = !op_valid_q || op_done;
  assign sten_load = sten_pend_q && op_free;
  assign depth_load = dec_out_valid && op_free && !sten_pend_q;
  assign dec_out_ready = op_free && !sten_pend_q;
  assign sten_busy = sten_pend_q || (op_valid_q && op_sten_q);

  always_comb begin
    op_valid_d = (op_valid_q && !op_done) || sten_load || depth_load;
    op_banks_d = op_banks_q & ~fdw_grant_i;
    if (sten_load) op_banks_d = slot_banks(msaa, sten_slot_q);
    else if (depth_load) op_banks_d = slot_banks(msaa, dec_out_user.slot);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_sten_q <= 1'b0;
      op_slot_q <= '0;
      op_s_q <= '0;
      op_err_q <= 1'b0;
      op_last_q <= 1'b0;
      op_banks_q <= '0;
    end else begin
      op_valid_q <= op_valid_d;
      op_banks_q <= op_banks_d;
      if (sten_load) begin
        op_sten_q <= 1'b1;
        op_slot_q <= sten_slot_q;
        op_err_q  <= sten_fail_q;
        op_last_q <= 1'b1;
      end else if (depth_load) begin
        op_sten_q <= 1'b0;
        op_slot_q <= dec_out_user.slot;
        op_s_q    <= dec_out_user.block;
        op_err_q  <= 1'b0;
        op_last_q <= dec_out_user.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (depth_load) begin
      for (int unsigned i = 0; i < BlockSamples; i++) begin
        op_block_q[i] <= depth_from_order(dec_out_block[i], surface_i.fmt);
      end
    end
  end

  logic [StencilTileBytes-1:0][StencilWidth-1:0] sten_bytes;
  bank_t op_base;

  assign sten_bytes = sten_stage_q;
  assign op_base = slot_base(msaa, op_slot_q);

  assign fdw_req_o = (op_valid_q && !gather_pending_i[op_slot_q]) ? op_banks_q : '0;
  assign fdw_row_o = slot_row(msaa, op_slot_q);
  assign fdw_sten_we_o = op_sten_q;
  assign fdw_slices_o = op_sten_q ? '0 : block_slices(msaa, op_s_q);

  // Each bank takes its rows of the block, repeated over the slices
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic [2:0] pb;
      pb = 3'(b) - 3'(op_base);
      for (int unsigned j = 0; j < PktSamples; j++) begin
        fdw_depth_o[b][DepthWidth*j+:DepthWidth] =
            op_block_q[block_sample(msaa, pb, 5'(j)&5'(block_lanes(msaa)-1))];
      end
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        fdw_sten_o[b][StencilWidth*lane+:StencilWidth] =
            op_err_q ? surface_i.stencil_clear :
            sten_bytes[sten_byte(msaa, pb, 5'(lane))];
      end
    end
  end

  assign done_a_valid_o = op_done && (op_sten_q || op_last_q);
  assign done_a_slot_o  = op_slot_q;

  // ===========================================================================
  // CLEAR-VALUE FILLS
  // ===========================================================================
  // Each stage reads only its own fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  fill_job_t clr_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic clr_has;
  logic clr_parts;
  logic cop_active_d, cop_active_q;
  bank_mask_t cop_banks_d, cop_banks_q;
  logic cop_done;

  assign clr_job   = queue_q[clr_ptr_q[PtrWidth-2:0]];
  assign clr_has   = (clr_ptr_q != wr_ptr_q);
  assign clr_parts = (clr_job.clear_blocks != '0) || clr_job.sten_clear;
  assign cop_done  = cop_active_q && ((cop_banks_q & ~cdw_grant_i) == '0);

  always_comb begin
    clr_ptr_d = clr_ptr_q;
    cop_active_d = cop_active_q;
    cop_banks_d = cop_banks_q & ~cdw_grant_i;
    if (cop_done) begin
      cop_active_d = 1'b0;
      clr_ptr_d = clr_ptr_q + 1'b1;
    end else if (!cop_active_q && clr_has) begin
      if (!clr_parts) begin
        clr_ptr_d = clr_ptr_q + 1'b1;
      end else begin
        cop_active_d = 1'b1;
        cop_banks_d  = slot_banks(msaa, clr_job.slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cop_active_q <= 1'b0;
      cop_banks_q  <= '0;
    end else begin
      cop_active_q <= cop_active_d;
      cop_banks_q  <= cop_banks_d;
    end
  end

  always_comb begin
    cdw_slices_o = '0;
    for (int unsigned s = 0; s < MaxBlocks; s++) begin
      if (clr_job.clear_blocks[s]) cdw_slices_o = cdw_slices_o | block_slices(msaa, 2'(s));
    end
  end

  assign cdw_req_o = (cop_active_q && !gather_pending_i[clr_job.slot]) ? cop_banks_q : '0;
  assign cdw_row_o = slot_row(msaa, clr_job.slot);
  assign cdw_sten_we_o = clr_job.sten_clear;
  assign cdw_value_o = surface_i.depth_clear;
  assign cdw_sten_value_o = surface_i.stencil_clear;
  assign done_b_valid_o = cop_done;
  assign done_b_slot_o = clr_job.slot;

  assign empty_o = (wr_ptr_q == iss_ptr_q) && (wr_ptr_q == dat_ptr_q) &&
      (wr_ptr_q == clr_ptr_q) && !op_valid_q && !cop_active_q && !rq_valid_q &&
      (stage_full_q == '0) && (dec_count_q == '0) && !sten_pend_q && !dec_ext_busy;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(rd_req_hs, mem_rd_req_valid_o, mem_rd_req_ready_i, mem_rd_req_o)
  `CZ_ASSERT_KNOWN(rd_req_valid_known, mem_rd_req_valid_o)
  `CZ_ASSERT_KNOWN(rd_ready_known, mem_rd_ready_o)
  `CZ_ASSERT(
      rd_req_no_4k_cross,
      mem_rd_req_valid_o |-> ({1'b0, mem_rd_req_o.addr[11:0]} + ({5'd0, mem_rd_req_o.len} + 13'd1) * 13'd32) <= 13'h1000)
  `CZ_ASSERT(rd_req_aligned, mem_rd_req_valid_o |-> mem_rd_req_o.addr[4:0] == '0)
  `CZ_ASSERT(rd_beat_last, beat_take && beat_last |-> mem_rd_i.last)
  `CZ_ASSERT(rd_beat_in_row, beat_take && !cur_sten |-> cur_row[cur_s])
  `CZ_ASSERT(op_banks_nonzero, op_valid_q |-> op_banks_q != '0)
  `CZ_ASSERT(stage_write_free, stage_write |-> !stage_full_q[dat_buf_q])
  `CZ_COVER(fill_read_error, ferr_valid_o)
  `CZ_COVER(fill_partial_span, rq_load && iss_depth && !iss_in_full)
  `CZ_COVER(fill_split_row, rq_load && iss_depth && iss_pos_q.part)
  `CZ_COVER(fill_row_gap, beat_take && !cur_sten && cur_h && !row_end && row_next != cur_s + 2'd1)
  `CZ_COVER(fill_compressed_block, dec_push && dec_state != BLK_RAW)
  `CZ_COVER(fill_stage_wait, mem_rd_valid_i && dat_has && !cur_sten && stage_full_q[dat_buf_q])
  `CZ_COVER(fill_wait_gather, op_valid_q && gather_pending_i[op_slot_q])

endmodule
