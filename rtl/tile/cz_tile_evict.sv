// Tile cache write-back engine: bank gather, encode, write bursts, responses and metadata updates.
module cz_tile_evict
  import cz_pkg::*;
  import cz_tile_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the mode, format, bases and clear values are used
    /* verilator lint_off UNUSEDSIGNAL */
    input surface_t surface_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       job_valid_i,
    output logic       job_ready_o,
    input  evict_job_t job_i,
    output logic       empty_o,

    input  tile_index_t lk_tile_i,
    output logic        lk_wait_o,

    output logic                             hist_push_o,
    input  logic          [HistIdxWidth-1:0] hist_index_i,
    output logic                             hist_set_o,
    output logic          [HistIdxWidth-1:0] hist_set_index_o,
    output block_states_t                    hist_set_states_o,
    output logic                             hist_retire_o,

    output bank_mask_t                                      gat_req_o,
    output row_t                                            gat_row_o,
    input  bank_mask_t                                      gat_grant_i,
    input  bank_mask_t                                      gat_rvalid_i,
    input  logic       [NumBanks-1:0][       BankWidth-1:0] gat_depth_i,
    input  logic       [NumBanks-1:0][StencilBankWidth-1:0] gat_sten_i,
    output logic                                            gat_done_valid_o,
    output slot_t                                           gat_done_slot_o,

    output logic       mem_wr_req_valid_o,
    input  logic       mem_wr_req_ready_i,
    output mem_req_t   mem_wr_req_o,
    output logic       mem_wr_valid_o,
    input  logic       mem_wr_ready_i,
    output mem_wdata_t mem_wr_o,
    input  logic       mem_wr_rsp_valid_i,
    output logic       mem_wr_rsp_ready_o,
    // A failed write leaves memory undefined, so the error flag is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_wrsp_t  mem_wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      evict_valid_o,
    input  logic      evict_ready_i,
    output meta_upd_t evict_o
);
  `include "cz_assert.svh"

  localparam int unsigned TableDepth = EvictJobs;
  localparam int unsigned IdxWidth = $clog2(TableDepth);
  localparam int unsigned PtrWidth = IdxWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  // SURFACE COPY
  // The write addresses start from a registered copy of the mode and bases,
  // because the surface port arrives late. The surface changes only after
  // SET_DEPTH_SURFACE has flushed and invalidated the cache, so the copy is
  // current whenever a job is offered or held.
  msaa_e msaa_q;
  msaa_e msaa;
  addr_t depth_base_q;
  addr_t stencil_base_q;

  assign msaa = msaa_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msaa_q <= MSAA_1X;
      depth_base_q <= '0;
      stencil_base_q <= '0;
    end else begin
      msaa_q <= surface_i.msaa;
      depth_base_q <= surface_i.depth_base;
      stencil_base_q <= surface_i.stencil_base;
    end
  end

  // ===========================================================================
  // WRITE-BACK TABLE
  // ===========================================================================
  evict_job_t table_q[TableDepth];
  ptr_t wr_ptr_q, gat_ptr_q, enc_ptr_q, edn_ptr_q, req_ptr_q, beat_ptr_q, rsp_ptr_q, upd_ptr_q;
  ptr_t wr_ptr_d, gat_ptr_d, enc_ptr_d, edn_ptr_d, req_ptr_d, beat_ptr_d, rsp_ptr_d, upd_ptr_d;
  ptr_t used;
  logic job_push;

  // Encoder results of each job
  block_states_t res_states_q[TableDepth];
  typedef struct packed {
    hiz_t zmin;
    hiz_t zmax;
  } bounds_t;

  assign used = wr_ptr_q - upd_ptr_q;
  assign job_ready_o = (used != ptr_t'(TableDepth));
  assign job_push = job_valid_i && job_ready_o;
  assign empty_o = (used == '0);
  assign wr_ptr_d = wr_ptr_q + ptr_t'(job_push);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_writes(evict_job_t job);
    return (job.blocks != '0) || job.sten;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (job_push) table_q[wr_ptr_q[IdxWidth-1:0]] <= job_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      gat_ptr_q  <= '0;
      enc_ptr_q  <= '0;
      edn_ptr_q  <= '0;
      req_ptr_q  <= '0;
      beat_ptr_q <= '0;
      rsp_ptr_q  <= '0;
      upd_ptr_q  <= '0;
    end else begin
      wr_ptr_q   <= wr_ptr_d;
      gat_ptr_q  <= gat_ptr_d;
      enc_ptr_q  <= enc_ptr_d;
      edn_ptr_q  <= edn_ptr_d;
      req_ptr_q  <= req_ptr_d;
      beat_ptr_q <= beat_ptr_d;
      rsp_ptr_q  <= rsp_ptr_d;
      upd_ptr_q  <= upd_ptr_d;
    end
  end

  // ===========================================================================
  // STATE HISTORY
  // ===========================================================================
  // Every job that writes leaves a record in the history (cz_tile_hist). Its
  // states are filled in when its encoding ends, at the record index kept for
  // the job here.
  logic [HistIdxWidth-1:0] hist_set_rdata;
  logic [TableDepth-1:0] hist_has_q;
  logic hist_push;
  logic hist_set;

  assign hist_push = job_push && job_writes(job_i);
  assign hist_push_o = hist_push;
  assign hist_set_o = hist_set;
  assign hist_set_index_o = hist_set_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_has_q <= '0;
    end else begin
      if (job_push) hist_has_q[wr_ptr_q[IdxWidth-1:0]] <= hist_push;
    end
  end

  // History record of each job, read a clock ahead of its encoding end
  cz_ram_1r1w #(
      .Depth(TableDepth),
      .Width(HistIdxWidth)
  ) u_hist_idx (
      .clk_i  (clk_i),
      .re_i   (1'b1),
      .raddr_i(edn_ptr_d[IdxWidth-1:0]),
      .rdata_o(hist_set_rdata),
      .we_i   (job_push),
      .waddr_i(wr_ptr_q[IdxWidth-1:0]),
      .wdata_i(hist_index_i)
  );

  // ===========================================================================
  // EVICTING TAGS
  // ===========================================================================
  always_comb begin
    lk_wait_o = 1'b0;
    for (int unsigned e = 0; e < TableDepth; e++) begin
      logic [IdxWidth-1:0] offset;
      offset = IdxWidth'(e) - upd_ptr_q[IdxWidth-1:0];
      if (({1'b0, offset} < used) && table_q[e].victim && (table_q[e].tile == lk_tile_i))
        lk_wait_o = 1'b1;
    end

  end

  // ===========================================================================
  // GATHER
  // ===========================================================================
  // Each stage reads only its own fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  evict_job_t gat_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic g_active_d, g_active_q;
  bank_mask_t g_banks_d, g_banks_q;
  logic g_done;
  logic stage_busy_d, stage_busy_q;
  bank_word_t [NumBanks-1:0] stage_depth_q;
  sten_word_t [NumBanks-1:0] stage_sten_q;
  logic enc_job_end;

  assign gat_job = table_q[gat_ptr_q[IdxWidth-1:0]];
  assign g_done = g_active_q && (g_banks_q == '0);
  assign gat_req_o = g_active_q ? g_banks_q : '0;
  assign gat_row_o = slot_row(msaa, gat_job.slot);
  assign gat_done_valid_o = g_done;
  assign gat_done_slot_o = gat_job.slot;

  always_comb begin
    g_active_d = g_active_q;
    g_banks_d = g_banks_q & ~gat_grant_i;
    gat_ptr_d = gat_ptr_q;
    stage_busy_d = stage_busy_q;
    if (enc_job_end) stage_busy_d = 1'b0;
    if (g_done) begin
      g_active_d = 1'b0;
      gat_ptr_d = gat_ptr_q + 1'b1;
      stage_busy_d = 1'b1;
    end else if (!g_active_q && !stage_busy_q && (gat_ptr_q != wr_ptr_q)) begin
      g_active_d = 1'b1;
      g_banks_d  = slot_banks(msaa, gat_job.slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_active_q <= 1'b0;
      g_banks_q <= '0;
      stage_busy_q <= 1'b0;
    end else begin
      g_active_q <= g_active_d;
      g_banks_q <= g_banks_d;
      stage_busy_q <= stage_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (gat_rvalid_i[b]) begin
        stage_depth_q[b] <= gat_depth_i[b];
        stage_sten_q[b]  <= gat_sten_i[b];
      end
    end
  end

  // ===========================================================================
  // ENCODE
  // ===========================================================================
  // Every block of the tile is encoded, the clean ones for the bounds only.
  // Encoded chunks wait in one of four image buffers for the write beats. A
  // buffer is taken by the first result of a job that writes, so the encoder
  // latency overlaps the beats of earlier jobs. The stencil words leave the
  // gather stage when the job enters the encoder, into one of two stencil
  // buffers.
  typedef struct packed {
    logic [1:0] block;
    logic last;
    logic writes;
    logic dirty;
  } enc_user_t;

  /* verilator lint_off UNUSEDSIGNAL */
  evict_job_t enc_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] enc_s_q;
  logic enc_last;
  logic enc_writes;
  logic enc_in_valid;
  logic enc_in_ready;
  logic enc_push;
  logic [BlockSamples-1:0][DepthWidth-1:0] enc_block;
  enc_user_t enc_in_user;
  bank_t enc_base;
  logic enc_out_valid;
  blk_state_e enc_out_state;
  logic [BlockSamples*DepthWidth-1:0] enc_out_data;
  depth_t enc_out_min;
  depth_t enc_out_max;
  enc_user_t enc_out_user;
  logic enc_done;
  logic enc_out_ready;
  logic enc_take;

  localparam int unsigned NumImages = 4;
  localparam int unsigned NumStencils = 2;
  localparam int unsigned ImageWidth = $clog2(NumImages);
  localparam int unsigned BlockBeats = BlockSamples * DepthWidth / BeatWidth;  // 8
  localparam int unsigned BeatIdxWidth = $clog2(BlockBeats);
  localparam int unsigned ImageRows = NumImages * MaxBlocks * BlockBeats;  // 128
  localparam int unsigned ImageAddrWidth = $clog2(ImageRows);
  localparam int unsigned ImageLaneWidth = 64;
  localparam int unsigned ImageLanes = BeatWidth / ImageLaneWidth;

  typedef logic [ImageWidth-1:0] image_t;
  typedef logic [BeatIdxWidth-1:0] beat_idx_t;
  typedef logic [ImageAddrWidth-1:0] image_addr_t;

  logic [ImageWidth:0] e_used_q;  // image buffers taken
  image_t e_fill_q;  // image buffer that encoder results go to
  image_t e_read_q;  // image buffer of the write beats
  logic [1:0] s_used_q;  // stencil buffers taken
  logic s_alloc_q;
  logic s_read_q;
  logic e_take;
  logic s_take;
  logic e_release;
  logic s_release;

  assign enc_job = table_q[enc_ptr_q[IdxWidth-1:0]];
  assign enc_writes = job_writes(enc_job);
  assign enc_last = ({1'b0, enc_s_q} == 3'(all_blocks(
      msaa
  ) == 4'hF ? 3 : (msaa == MSAA_2X ? 1 : 0)));
  assign enc_in_valid = stage_busy_q &&
      ((enc_s_q != '0) || !enc_job.sten || (s_used_q != 2'(NumStencils)));
  assign s_take = enc_push && (enc_s_q == '0) && enc_job.sten;
  assign enc_push = enc_in_valid && enc_in_ready;
  assign enc_job_end = enc_push && enc_last;
  assign enc_base = slot_base(msaa, enc_job.slot);
  assign enc_in_user = '{
          block: enc_s_q,
          last: enc_last,
          writes: enc_writes,
          dirty: enc_job.blocks[enc_s_q]
      };
  assign enc_ptr_d = enc_ptr_q + ptr_t'(enc_job_end);

  always_comb begin
    for (int unsigned i = 0; i < BlockSamples; i++) begin
      bank_t b;
      logic [4:0] lane;
      b = enc_base + sample_bank(msaa, 6'(i));
      lane = sample_lane(msaa, enc_s_q, 6'(i));
      enc_block[i] = depth_order(stage_depth_q[b][DepthWidth*lane+:DepthWidth], surface_i.fmt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_s_q   <= '0;
      e_used_q  <= '0;
      e_fill_q  <= '0;
      e_read_q  <= '0;
      s_used_q  <= '0;
      s_alloc_q <= 1'b0;
      s_read_q  <= 1'b0;
    end else begin
      if (enc_push) enc_s_q <= enc_last ? 2'd0 : enc_s_q + 2'd1;
      e_used_q <= e_used_q + (ImageWidth + 1)'(e_take) - (ImageWidth + 1)'(e_release);
      if (enc_done && enc_out_user.writes) e_fill_q <= e_fill_q + 1'b1;
      if (e_release) e_read_q <= e_read_q + 1'b1;
      s_used_q <= s_used_q + 2'(s_take) - 2'(s_release);
      if (s_take) s_alloc_q <= !s_alloc_q;
      if (s_release) s_read_q <= !s_read_q;
    end
  end

  // The stencil buffers stay flops. A beat takes bytes of four banks, so a
  // register file would need a whole tile of read register, and at 4,096
  // bits the array is not a macro either.
  sten_word_t [NumBanks-1:0] e_sten_q[NumStencils];

  always_ff @(posedge clk_i) begin
    if (s_take) e_sten_q[s_alloc_q] <= stage_sten_q;
  end

  cz_ddpcm_enc #(
      .Side     (TileDim),
      .Width    (DepthWidth),
      .UserWidth($bits(enc_user_t))
  ) u_enc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enc_in_valid),
      .in_ready_o (enc_in_ready),
      .in_block_i (enc_block),
      .in_user_i  (enc_in_user),
      .out_valid_o(enc_out_valid),
      .out_ready_i(enc_out_ready),
      .out_state_o(enc_out_state),
      .out_data_o (enc_out_data),
      .out_min_o  (enc_out_min),
      .out_max_o  (enc_out_max),
      .out_user_o (enc_out_user)
  );

  // Results of the tile in order of its blocks
  depth_t acc_min_q, acc_max_q;
  depth_t acc_min, acc_max;
  block_states_t acc_states_q, acc_states;

  always_comb begin
    acc_min = enc_out_min;
    acc_max = enc_out_max;
    acc_states = acc_states_q;
    if (enc_out_user.block != '0) begin
      if (acc_min_q < enc_out_min) acc_min = acc_min_q;
      if (acc_max_q > enc_out_max) acc_max = acc_max_q;
    end
    acc_states[enc_out_user.block] = enc_out_state;
  end

  // The first result of a job that writes waits for a free image buffer. A
  // dirty block of such a job is held at the encoder output while its live
  // beats go into the buffer, one per clock, which is the rate of the write
  // beats that read them out.
  logic enc_out_room;
  logic img_block;
  logic [BeatIdxWidth:0] img_beats;
  beat_idx_t img_beat_q;
  logic img_last;
  logic img_we;
  image_addr_t img_waddr;
  logic [BeatWidth-1:0] img_wdata;

  assign enc_out_room = !(enc_out_user.writes && (enc_out_user.block == '0) &&
                          (e_used_q == (ImageWidth + 1)'(NumImages)));
  assign img_block = enc_out_user.writes && enc_out_user.dirty;
  assign img_beats = {state_chunks(enc_out_state), 1'b0};
  assign img_last = ({1'b0, img_beat_q} + 1'b1 == img_beats);
  assign img_we = enc_out_valid && enc_out_room && img_block;
  assign enc_out_ready = enc_out_room && (!img_block || img_last);
  assign enc_take = enc_out_valid && enc_out_ready;
  assign e_take = enc_take && enc_out_user.writes && (enc_out_user.block == '0);
  assign enc_done = enc_take && enc_out_user.last;
  assign edn_ptr_d = edn_ptr_q + ptr_t'(enc_done);
  assign hist_set = enc_done && hist_has_q[edn_ptr_q[IdxWidth-1:0]];
  assign hist_set_states_o = acc_states;

  always_ff @(posedge clk_i) begin
    if (enc_take) begin
      acc_min_q <= acc_min;
      acc_max_q <= acc_max;
      acc_states_q <= acc_states;
    end
    if (enc_done) res_states_q[edn_ptr_q[IdxWidth-1:0]] <= acc_states;
  end

  // Bounds of each job, read for the next update
  bounds_t res_bounds;
  bounds_t upd_bounds;

  assign res_bounds = '{
          zmin: hiz_of(acc_min, surface_i.fmt),
          zmax: hiz_of(acc_max, surface_i.fmt)
      };

  cz_ram_1r1w #(
      .Depth(TableDepth),
      .Width($bits(bounds_t))
  ) u_bounds (
      .clk_i  (clk_i),
      .re_i   (1'b1),
      .raddr_i(upd_ptr_d[IdxWidth-1:0]),
      .rdata_o(upd_bounds),
      .we_i   (enc_done),
      .waddr_i(edn_ptr_q[IdxWidth-1:0]),
      .wdata_i(res_bounds)
  );

  // The codec returns a RAW block as ordered samples
  logic [BlockSamples*DepthWidth-1:0] img_word;

  always_comb begin
    img_word = enc_out_data;
    if (enc_out_state == BLK_RAW) begin
      for (int unsigned i = 0; i < BlockSamples; i++) begin
        img_word[DepthWidth*i+:DepthWidth] =
            depth_from_order(enc_out_data[DepthWidth*i+:DepthWidth], surface_i.fmt);
      end
    end
  end

  assign img_waddr = {e_fill_q, enc_out_user.block, img_beat_q};
  assign img_wdata = img_word[BeatWidth*img_beat_q+:BeatWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      img_beat_q <= '0;
    end else if (img_we) begin
      img_beat_q <= img_last ? '0 : img_beat_q + 1'b1;
    end
  end

  // Image buffers, one row per beat, in four lanes of 64 bits
  logic img_re;
  image_addr_t img_raddr;
  logic [BeatWidth-1:0] img_rdata;

  for (genvar lane = 0; lane < ImageLanes; lane++) begin : g_img_lane
    cz_ram_1r1w #(
        .Depth(ImageRows),
        .Width(ImageLaneWidth)
    ) u_img_buf (
        .clk_i  (clk_i),
        .re_i   (img_re),
        .raddr_i(img_raddr),
        .rdata_o(img_rdata[ImageLaneWidth*lane+:ImageLaneWidth]),
        .we_i   (img_we),
        .waddr_i(img_waddr),
        .wdata_i(img_wdata[ImageLaneWidth*lane+:ImageLaneWidth])
    );
  end

  // ===========================================================================
  // WRITE DATA
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  evict_job_t beat_job;
  /* verilator lint_on UNUSEDSIGNAL */
  block_states_t beat_states;
  bank_t beat_base;
  logic beat_has;
  logic beat_writes;
  logic [2:0] beat_rows;
  logic [2:0] beat_full;

  assign beat_job = table_q[beat_ptr_q[IdxWidth-1:0]];
  assign beat_states = res_states_q[beat_ptr_q[IdxWidth-1:0]];
  assign beat_base = slot_base(msaa, beat_job.slot);
  assign beat_has = (beat_ptr_q != edn_ptr_q);
  assign beat_writes = job_writes(beat_job);
  assign beat_rows = live_rows(msaa, beat_job.blocks, beat_states);
  assign beat_full = full_rows(msaa, beat_job.blocks, beat_states);

  logic it_fresh_d, it_fresh_q;
  logic it_sten_d, it_sten_q;
  logic [1:0] it_k_d, it_k_q;
  logic [1:0] it_s_d, it_s_q;
  logic it_h_d, it_h_q;
  logic [2:0] it_j_d, it_j_q;
  logic [4:0] it_n_d, it_n_q;
  logic cur_sten;
  logic [1:0] cur_k;
  logic [1:0] cur_s;
  logic cur_h;
  logic [2:0] cur_j;
  logic [4:0] cur_n;
  block_mask_t cur_row;
  block_mask_t next_row;
  logic row_end;
  logic depth_end;
  logic in_full;
  logic beat_job_end;

  assign cur_sten = it_fresh_q ? (beat_rows == '0) : it_sten_q;
  assign cur_k = it_fresh_q ? 2'd0 : it_k_q;
  assign cur_row = row_blocks(msaa, beat_job.blocks, beat_states, cur_k);
  assign next_row = row_blocks(msaa, beat_job.blocks, beat_states, cur_k + 2'd1);
  assign cur_s = it_fresh_q ? low_block(cur_row) : it_s_q;
  assign cur_h = it_fresh_q ? 1'b0 : it_h_q;
  assign cur_j = it_fresh_q ? 3'd0 : it_j_q;
  assign cur_n = it_fresh_q ? 5'd0 : it_n_q;
  assign row_end = (cur_s == high_block(cur_row)) && cur_h;
  assign depth_end = row_end && ({1'b0, cur_k} + 3'd1 == beat_rows);
  assign in_full = ({1'b0, cur_k} < beat_full);

  // The beat stage issues buffer reads, and the data joins its beat one
  // clock later in the read stage ahead of the output register
  typedef struct packed {
    logic sten;
    logic strb;
    logic last;
    logic [BeatWidth-1:0] sten_data;
  } beat_info_t;

  logic wv_valid_d, wv_valid_q;
  mem_wdata_t wv_d, wv_q;
  logic rs_valid_d, rs_valid_q;
  beat_info_t rs_d, rs_q;
  logic rs_move;
  logic beat_load;
  logic beat_skip;
  beat_info_t beat;
  mem_wdata_t rs_beat;

  assign beat_skip = beat_has && !beat_writes;
  assign rs_move = rs_valid_q && (!wv_valid_q || mem_wr_ready_i);
  assign beat_load = beat_has && beat_writes && (!rs_valid_q || rs_move);
  assign img_re = beat_load && !cur_sten;
  assign img_raddr = {e_read_q, cur_s, cur_k, cur_h};

  always_comb begin
    beat.sten = cur_sten;
    beat.strb = 1'b1;
    beat.sten_data = '0;
    if (!cur_sten) begin
      beat.strb = cur_row[cur_s];
      if (in_full)
        beat.last = (cur_n[3:0] == 4'hF) || (row_end && ({1'b0, cur_k} + 3'd1 == beat_full));
      else beat.last = row_end;
    end else begin
      beat.last = (cur_j == 3'(sten_burst_len(msaa)));
      for (int unsigned b = 0; b < AxiBeatBytes; b++) begin
        logic [1:0] s;
        logic [2:0] y;
        logic [2:0] x;
        bank_t p;
        logic [4:0] lane;
        s = cur_j[2:1];
        y = {cur_j[0], 2'(b / 8)};
        x = 3'(b % 8);
        case (msaa)
          MSAA_4X: begin
            p = {y[2:1], x[2]};
            lane = {x[1], y[0], x[0], s};
          end
          MSAA_2X: begin
            p = {1'b0, y[2:1]};
            lane = {x[2:1], y[0], x[0], s[0]};
          end
          default: begin
            p = {2'b00, y[2]};
            lane = {y[1], x[2:1], y[0], x[0]};
          end
        endcase
        beat.sten_data[StencilWidth*b+:StencilWidth] =
            e_sten_q[s_read_q][beat_base+p][StencilWidth*lane+:StencilWidth];
      end
    end
  end

  // Depth beats take their data from the image buffer a clock after the read
  always_comb begin
    rs_beat.strb = rs_q.strb ? '1 : '0;
    rs_beat.last = rs_q.last;
    rs_beat.data = rs_q.sten ? rs_q.sten_data : img_rdata;
  end

  always_comb begin
    it_fresh_d = it_fresh_q;
    it_sten_d = cur_sten;
    it_k_d = cur_k;
    it_s_d = cur_s;
    it_h_d = cur_h;
    it_j_d = cur_j;
    it_n_d = cur_n;
    beat_ptr_d = beat_ptr_q;
    beat_job_end = 1'b0;
    rs_valid_d = rs_valid_q && !rs_move;
    rs_d = rs_q;
    wv_valid_d = wv_valid_q && !mem_wr_ready_i;
    wv_d = wv_q;
    if (rs_move) begin
      wv_valid_d = 1'b1;
      wv_d = rs_beat;
    end
    if (beat_skip) begin
      beat_ptr_d = beat_ptr_q + 1'b1;
    end else if (beat_load) begin
      rs_valid_d = 1'b1;
      rs_d = beat;
      it_fresh_d = 1'b0;
      if (!cur_sten) begin
        it_n_d = cur_n + 1'b1;
        it_h_d = !cur_h;
        if (cur_h) begin
          if (row_end) begin
            it_s_d = low_block(next_row);
            it_k_d = cur_k + 1'b1;
          end else begin
            it_s_d = cur_s + 1'b1;
          end
        end
        if (depth_end) begin
          it_sten_d = 1'b1;
          beat_job_end = !beat_job.sten;
        end
      end else begin
        it_j_d = cur_j + 1'b1;
        beat_job_end = beat.last;
      end
      if (beat_job_end) begin
        it_fresh_d = 1'b1;
        beat_ptr_d = beat_ptr_q + 1'b1;
      end
    end
  end

  assign e_release = beat_job_end;
  assign s_release = beat_job_end && beat_job.sten;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      it_fresh_q <= 1'b1;
      it_sten_q <= 1'b0;
      it_k_q <= '0;
      it_s_q <= '0;
      it_h_q <= 1'b0;
      it_j_q <= '0;
      it_n_q <= '0;
      rs_valid_q <= 1'b0;
      rs_q <= '0;
      wv_valid_q <= 1'b0;
      wv_q <= '0;
    end else begin
      it_fresh_q <= it_fresh_d;
      it_sten_q <= it_sten_d;
      it_k_q <= it_k_d;
      it_s_q <= it_s_d;
      it_h_q <= it_h_d;
      it_j_q <= it_j_d;
      it_n_q <= it_n_d;
      rs_valid_q <= rs_valid_d;
      rs_q <= rs_d;
      wv_valid_q <= wv_valid_d;
      wv_q <= wv_d;
    end
  end

  assign mem_wr_valid_o = wv_valid_q;
  assign mem_wr_o = wv_q;

  // ===========================================================================
  // WRITE REQUESTS
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  evict_job_t req_job;
  /* verilator lint_on UNUSEDSIGNAL */
  block_states_t req_states;
  logic req_has;
  logic [2:0] req_total;
  logic [2:0] req_burst_d, req_burst_q;
  logic req_last;
  logic wq_valid_d, wq_valid_q;
  mem_req_t wq_d, wq_q;
  logic wq_load;

  assign req_job = table_q[req_ptr_q[IdxWidth-1:0]];
  assign req_states = res_states_q[req_ptr_q[IdxWidth-1:0]];
  assign req_has = (req_ptr_q != edn_ptr_q);
  assign req_total = depth_bursts(msaa, req_job.blocks, req_states) + 3'(req_job.sten);
  assign req_last = (req_burst_q == req_total - 3'd1);
  assign wq_load = req_has && (req_total != '0) && (!wq_valid_q || mem_wr_req_ready_i);

  always_comb begin
    req_ptr_d = req_ptr_q;
    req_burst_d = req_burst_q;
    wq_valid_d = wq_valid_q && !mem_wr_req_ready_i;
    wq_d = wq_q;
    if (req_has && req_total == '0) begin
      req_ptr_d = req_ptr_q + 1'b1;
    end else if (wq_load) begin
      wq_valid_d = 1'b1;
      wq_d = tile_burst(depth_base_q, stencil_base_q, msaa, req_job.tile, req_job.blocks,
                        req_states, req_burst_q);
      if (req_last) begin
        req_ptr_d   = req_ptr_q + 1'b1;
        req_burst_d = '0;
      end else begin
        req_burst_d = req_burst_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_burst_q <= '0;
      wq_valid_q  <= 1'b0;
      wq_q        <= '0;
    end else begin
      req_burst_q <= req_burst_d;
      wq_valid_q  <= wq_valid_d;
      wq_q        <= wq_d;
    end
  end

  assign mem_wr_req_valid_o = wq_valid_q;
  assign mem_wr_req_o = wq_q;

  // ===========================================================================
  // RESPONSES AND METADATA UPDATES
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  evict_job_t rsp_job;
  evict_job_t upd_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] rsp_count_d, rsp_count_q;
  logic [2:0] rsp_total;
  logic rsp_take;
  logic rsp_skip;

  assign rsp_job = table_q[rsp_ptr_q[IdxWidth-1:0]];
  assign rsp_total = depth_bursts(
      msaa, rsp_job.blocks, res_states_q[rsp_ptr_q[IdxWidth-1:0]]
  ) + 3'(rsp_job.sten);
  // A job without writes leaves once its encoding has passed the beat stage
  assign rsp_skip = (rsp_ptr_q != beat_ptr_q) && (rsp_ptr_q != wr_ptr_q) && (rsp_total == '0);
  assign mem_wr_rsp_ready_o = !rsp_skip;
  assign rsp_take = mem_wr_rsp_valid_i && mem_wr_rsp_ready_o;

  always_comb begin
    rsp_ptr_d   = rsp_ptr_q;
    rsp_count_d = rsp_count_q;
    if (rsp_skip) begin
      rsp_ptr_d = rsp_ptr_q + 1'b1;
    end else if (rsp_take) begin
      if (rsp_count_q + 1'b1 == rsp_total) begin
        rsp_count_d = '0;
        rsp_ptr_d   = rsp_ptr_q + 1'b1;
      end else begin
        rsp_count_d = rsp_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_count_q <= '0;
    end else begin
      rsp_count_q <= rsp_count_d;
    end
  end

  assign upd_job = table_q[upd_ptr_q[IdxWidth-1:0]];
  assign evict_valid_o = (upd_ptr_q != rsp_ptr_q);
  assign upd_ptr_d = upd_ptr_q + ptr_t'(evict_valid_o && evict_ready_i);
  assign hist_retire_o = evict_valid_o && evict_ready_i && job_writes(upd_job);

  always_comb begin
    evict_o = '0;
    evict_o.op = MUPD_EVICT;
    evict_o.tile_index = upd_job.tile;
    evict_o.bounds_valid = upd_job.bounds;
    evict_o.zmin = upd_bounds.zmin;
    evict_o.zmax = upd_bounds.zmax;
    evict_o.block_mask = upd_job.blocks;
    evict_o.state = res_states_q[upd_ptr_q[IdxWidth-1:0]];
    evict_o.stencil_cleared = !upd_job.sten;
  end

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(wr_req_hs, mem_wr_req_valid_o, mem_wr_req_ready_i, mem_wr_req_o)
  `CZ_ASSERT_HANDSHAKE(wr_data_hs, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)
  `CZ_ASSERT_HANDSHAKE(evict_hs, evict_valid_o, evict_ready_i, evict_o)
  `CZ_ASSERT_KNOWN(wr_req_valid_known, mem_wr_req_valid_o)
  `CZ_ASSERT_KNOWN(wr_valid_known, mem_wr_valid_o)
  `CZ_ASSERT_KNOWN(evict_valid_known, evict_valid_o)
  `CZ_ASSERT(
      surface_copy_current,
      job_valid_i || !empty_o |-> msaa_q == surface_i.msaa &&
          depth_base_q == surface_i.depth_base && stencil_base_q == surface_i.stencil_base)
  `CZ_ASSERT(wr_req_aligned, mem_wr_req_valid_o |-> mem_wr_req_o.addr[4:0] == '0)
  `CZ_ASSERT(
      wr_req_no_4k_cross,
      mem_wr_req_valid_o |-> ({1'b0, mem_wr_req_o.addr[11:0]} + ({5'd0, mem_wr_req_o.len} + 13'd1) * 13'd32) <= 13'h1000)
  `CZ_ASSERT(rsp_after_req, rsp_take |-> rsp_ptr_q != req_ptr_q || rsp_count_q < req_burst_q)
  `CZ_ASSERT(job_has_purpose, job_push |-> job_writes(job_i) || job_i.bounds)
  `CZ_ASSERT(encode_in_order, enc_out_valid |-> edn_ptr_q != enc_ptr_q || enc_in_valid)
  `CZ_ASSERT(buffer_owner, enc_take && enc_out_user.writes |-> e_used_q != '0 || e_take)
  `CZ_ASSERT(buffer_count, e_used_q <= (ImageWidth + 1)'(NumImages) && s_used_q <= 2'(NumStencils))
  // Both tables are read a clock ahead, so an entry must not be written in
  // the clock before it is used
  `CZ_ASSERT(bounds_settled, enc_done |=> !(evict_valid_o && upd_ptr_q == $past(edn_ptr_q)))
  `CZ_ASSERT(record_settled, job_push |=> !(enc_done && edn_ptr_q == $past(wr_ptr_q)))
  `CZ_ASSERT(image_block_writes, img_we |-> img_beats != '0)
  `CZ_ASSERT(image_read_not_filling, img_we && img_re |-> e_fill_q != e_read_q)
  `CZ_ASSERT_HANDSHAKE(read_stage_hs, rs_valid_q, !wv_valid_q || mem_wr_ready_i, rs_q)
  `CZ_ASSERT(
      pointer_order,
      ptr_t'(wr_ptr_q - gat_ptr_q) <= used && ptr_t'(gat_ptr_q - enc_ptr_q) <= used && ptr_t'(enc_ptr_q - edn_ptr_q) <= used && ptr_t'(edn_ptr_q - rsp_ptr_q) <= used)
  `CZ_COVER(evict_partial, wq_load && req_total >= 3'd3 && req_job.blocks != all_blocks(msaa))
  `CZ_COVER(evict_stencil, wq_load && req_last && req_job.sten)
  `CZ_COVER(evict_clean_victim, enc_job_end && !enc_writes)
  `CZ_COVER(evict_compressed, enc_out_valid && enc_out_user.writes && enc_out_state != BLK_RAW)
  `CZ_COVER(evict_update_stall, evict_valid_o && !evict_ready_i)
  `CZ_COVER(evict_image_wait, enc_out_valid && !enc_out_ready)

endmodule
