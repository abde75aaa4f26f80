// Tile cache miss queue and fill engine: read requests, chunk scatter and clear-value fills.
module cz_tile_fill
  import cz_pkg::*;
  import cz_tile_pkg::*;
(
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
    output logic        ferr_sten_o
);
  `include "cz_assert.svh"

  localparam int unsigned QueueDepth = 32;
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
  logic [2:0] iss_depth_bursts;
  logic [2:0] iss_burst_d, iss_burst_q;
  logic iss_last;
  logic rq_valid_d, rq_valid_q;
  mem_req_t rq_d, rq_q;
  logic rq_load;

  assign iss_job = queue_q[iss_ptr_q[PtrWidth-2:0]];
  assign iss_has = (iss_ptr_q != wr_ptr_q);
  assign iss_reads = (iss_job.read_blocks != '0) || iss_job.sten_read;
  assign iss_depth_bursts = depth_bursts(msaa, iss_job.read_blocks);
  assign iss_last = (iss_burst_q == iss_depth_bursts + 3'(iss_job.sten_read) - 3'd1);
  assign rq_load = iss_has && iss_reads && (!rq_valid_q || mem_rd_req_ready_i);

  always_comb begin
    iss_ptr_d = iss_ptr_q;
    iss_burst_d = iss_burst_q;
    rq_valid_d = rq_valid_q && !mem_rd_req_ready_i;
    rq_d = rq_q;
    if (iss_has && !iss_reads) begin
      iss_ptr_d = iss_ptr_q + 1'b1;
    end else if (rq_load) begin
      rq_valid_d = 1'b1;
      rq_d = tile_burst(
        surface_i.depth_base,
        surface_i.stencil_base,
        msaa,
        iss_job.tile,
        iss_job.read_blocks,
        iss_burst_q
      );
      if (iss_last) begin
        iss_ptr_d   = iss_ptr_q + 1'b1;
        iss_burst_d = '0;
      end else begin
        iss_burst_d = iss_burst_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_burst_q <= '0;
      rq_valid_q  <= 1'b0;
      rq_q        <= '0;
    end else begin
      iss_burst_q <= iss_burst_d;
      rq_valid_q  <= rq_valid_d;
      rq_q        <= rq_d;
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
  logic [1:0] low_s;
  logic [1:0] high_s;

  assign dat_job = queue_q[dat_ptr_q[PtrWidth-2:0]];
  assign dat_has = (dat_ptr_q != wr_ptr_q);
  assign dat_reads = (dat_job.read_blocks != '0) || dat_job.sten_read;
  assign low_s = low_block(dat_job.read_blocks);
  assign high_s = high_block(dat_job.read_blocks);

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

  assign cur_sten = it_fresh_q ? (dat_job.read_blocks == '0) : it_sten_q;
  assign cur_k = it_fresh_q ? 2'd0 : it_k_q;
  assign cur_s = it_fresh_q ? low_s : it_s_q;
  assign cur_h = it_fresh_q ? 1'b0 : it_h_q;
  assign cur_j = it_fresh_q ? 3'd0 : it_j_q;
  assign sten_last_j = 3'(sten_burst_len(msaa));

  // Chunk scatter operation
  logic op_valid_d, op_valid_q;
  logic op_sten_d, op_sten_q;
  slot_t op_slot_d, op_slot_q;
  logic [1:0] op_s_d, op_s_q;
  logic [1:0] op_k_d, op_k_q;
  chunk_t op_chunk_d, op_chunk_q;
  logic op_err_d, op_err_q;
  logic op_last_d, op_last_q;
  bank_mask_t op_banks_d, op_banks_q;
  logic op_done;
  logic op_free;

  assign op_done = op_valid_q && ((op_banks_q & ~fdw_grant_i) == '0);
  assign op_free = !op_valid_q || op_done;

  logic beat_in_mask;
  logic beat_ready;
  logic beat_take;
  logic beat_last;
  logic [BeatWidth-1:0] hold_d, hold_q;
  logic hold_err_d, hold_err_q;
  logic sten_err_d, sten_err_q;
  logic [StenBeats-1:0][BeatWidth-1:0] sten_stage_q;

  assign beat_in_mask = dat_job.read_blocks[cur_s];

  always_comb begin
    if (cur_sten) beat_ready = op_free;
    else if (cur_h && beat_in_mask) beat_ready = op_free;
    else beat_ready = 1'b1;
  end

  assign mem_rd_ready_o = dat_has && dat_reads && beat_ready;
  assign beat_take = mem_rd_valid_i && mem_rd_ready_o;
  assign beat_last = cur_sten ? (cur_j == sten_last_j) :
      ((cur_k == 2'd3) && (cur_s == high_s) && cur_h && !dat_job.sten_read);

  function automatic bank_mask_t chunk_banks(msaa_e mode, slot_t slot, logic [1:0] k);
    bank_t base;
    base = slot_base(mode, slot);
    case (mode)
      MSAA_4X: return bank_mask_t'(2'b11) << {k, 1'b0};
      MSAA_2X: return bank_mask_t'(1) << (base + bank_t'(k));
      default: return bank_mask_t'(1) << (base + bank_t'(k[1]));
    endcase
  endfunction

  always_comb begin
    dat_ptr_d = dat_ptr_q;
    it_fresh_d = it_fresh_q;
    it_sten_d = cur_sten;
    it_k_d = cur_k;
    it_s_d = cur_s;
    it_h_d = cur_h;
    it_j_d = cur_j;
    hold_d = hold_q;
    hold_err_d = hold_err_q;
    sten_err_d = sten_err_q;

    op_valid_d = op_valid_q && !op_done;
    op_sten_d = op_sten_q;
    op_slot_d = op_slot_q;
    op_s_d = op_s_q;
    op_k_d = op_k_q;
    op_chunk_d = op_chunk_q;
    op_err_d = op_err_q;
    op_last_d = op_last_q;
    op_banks_d = op_banks_q & ~fdw_grant_i;

    ferr_valid_o = 1'b0;
    ferr_slot_o = dat_job.slot;
    ferr_blocks_o = '0;
    ferr_sten_o = 1'b0;

    if (dat_has && !dat_reads) begin
      dat_ptr_d = dat_ptr_q + 1'b1;
    end else if (beat_take) begin
      it_fresh_d = 1'b0;
      if (!cur_sten) begin
        if (!cur_h) begin
          hold_d = mem_rd_i.data;
          hold_err_d = mem_rd_i.err;
          it_h_d = 1'b1;
        end else begin
          if (beat_in_mask) begin
            op_valid_d = 1'b1;
            op_sten_d = 1'b0;
            op_slot_d = dat_job.slot;
            op_s_d = cur_s;
            op_k_d = cur_k;
            op_err_d = 1'b0;
            op_last_d = beat_last;
            op_banks_d = chunk_banks(msaa, dat_job.slot, cur_k);
            op_chunk_d = {mem_rd_i.data, hold_q};
            // Failed chunks take the in-bounds value and dirty their block
            if (mem_rd_i.err || hold_err_q) begin
              op_chunk_d = {ChunkSamples{dat_job.err_value}};
              ferr_valid_o = 1'b1;
              ferr_blocks_o = block_mask_t'(1) << cur_s;
            end
          end
          it_h_d = 1'b0;
          if (cur_s == high_s) begin
            it_s_d = low_s;
            it_k_d = cur_k + 1'b1;
            if (cur_k == 2'd3) it_sten_d = 1'b1;
          end else begin
            it_s_d = cur_s + 1'b1;
          end
        end
      end else begin
        sten_err_d = (cur_j != '0 && sten_err_q) || mem_rd_i.err;
        it_j_d = cur_j + 1'b1;
        if (beat_last) begin
          op_valid_d = 1'b1;
          op_sten_d  = 1'b1;
          op_slot_d  = dat_job.slot;
          op_err_d   = sten_err_d;
          op_last_d  = 1'b1;
          op_banks_d = slot_banks(msaa, dat_job.slot);
          if (sten_err_d) begin
            ferr_valid_o = 1'b1;
            ferr_sten_o  = 1'b1;
          end
        end
      end
      if (beat_last) begin
        dat_ptr_d  = dat_ptr_q + 1'b1;
        it_fresh_d = 1'b1;
      end
    end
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
      op_valid_q <= 1'b0;
      op_sten_q <= 1'b0;
      op_slot_q <= '0;
      op_s_q <= '0;
      op_k_q <= '0;
      op_err_q <= 1'b0;
      op_last_q <= 1'b0;
      op_banks_q <= '0;
    end else begin
      it_fresh_q <= it_fresh_d;
      it_sten_q <= it_sten_d;
      it_k_q <= it_k_d;
      it_s_q <= it_s_d;
      it_h_q <= it_h_d;
      it_j_q <= it_j_d;
      hold_err_q <= hold_err_d;
      sten_err_q <= sten_err_d;
      op_valid_q <= op_valid_d;
      op_sten_q <= op_sten_d;
      op_slot_q <= op_slot_d;
      op_s_q <= op_s_d;
      op_k_q <= op_k_d;
      op_err_q <= op_err_d;
      op_last_q <= op_last_d;
      op_banks_q <= op_banks_d;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q <= hold_d;
    op_chunk_q <= op_chunk_d;
    if (beat_take && cur_sten) sten_stage_q[cur_j] <= mem_rd_i.data;
  end

  // ===========================================================================
  // SCATTER PORT
  // ===========================================================================
  logic [StencilTileBytes-1:0][StencilWidth-1:0] sten_bytes;
  bank_t op_base;
  logic [BeatSamples-1:0][DepthWidth-1:0] op_half;

  assign sten_bytes = sten_stage_q;
  assign op_base = slot_base(msaa, op_slot_q);

  assign fdw_req_o = (op_valid_q && !gather_pending_i[op_slot_q]) ? op_banks_q : '0;
  assign fdw_row_o = slot_row(msaa, op_slot_q);
  assign fdw_sten_we_o = op_sten_q;

  always_comb begin
    if (op_sten_q) fdw_slices_o = '0;
    else if (msaa == MSAA_1X) fdw_slices_o = slice_mask_t'(3) << {op_k_q[0], 1'b0};
    else fdw_slices_o = block_slices(msaa, op_s_q);
  end

  // At 4x the even bank of a chunk takes pixels 0..3 of both rows, the odd bank 4..7
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned j = 0; j < BeatSamples; j++) begin
        op_half[j] = op_chunk_q[DepthWidth*((j/4)*8+(b%2)*4+(j%4))+:DepthWidth];
      end
      if (msaa == MSAA_4X) fdw_depth_o[b] = {BankSlices{op_half}};
      else fdw_depth_o[b] = {2{op_chunk_q}};

      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        fdw_sten_o[b][StencilWidth*lane+:StencilWidth] =
            op_err_q ? surface_i.stencil_clear :
            sten_bytes[sten_byte(msaa, 3'(b)-3'(op_base), 5'(lane))];
      end
    end
  end

  assign done_a_valid_o = op_done && op_last_q;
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
      (wr_ptr_q == clr_ptr_q) && !op_valid_q && !cop_active_q && !rq_valid_q;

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
  `CZ_ASSERT(op_banks_nonzero, op_valid_q |-> op_banks_q != '0)
  `CZ_COVER(fill_read_error, ferr_valid_o)
  `CZ_COVER(fill_partial_span, iss_has && iss_reads && iss_depth_bursts == 3'd4)
  `CZ_COVER(fill_wait_gather, op_valid_q && gather_pending_i[op_slot_q])

endmodule
