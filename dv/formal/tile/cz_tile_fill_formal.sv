// Fill engine ownership at reduced size: every bank write, failed-fill mark and part done belongs to the slot's current allocation, and every part ends once.
module cz_tile_fill_formal
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned Slots      = 2
) (
    input logic clk_i,

    input surface_t surface_i,

    input logic      job_valid_i,
    input fill_job_t job_i,

    // Reallocation of a slot by the slot table
    input logic  realloc_i,
    input slot_t realloc_slot_i,

    input logic [MaxSlots-1:0] gather_pending_i,

    input logic       mem_rd_req_ready_i,
    input logic       mem_rd_valid_i,
    input mem_rdata_t mem_rd_i,

    input bank_mask_t fdw_grant_i,
    input bank_mask_t cdw_grant_i,

    input logic                                          dec_req_valid_i,
    input blk_state_e                                    dec_req_state_i,
    input logic       [BlockSamples-1:0][DepthWidth-1:0] dec_req_data_i,
    input dec_tag_t                                      dec_req_tag_i,
    input logic                                          dec_res_ready_i
);

  localparam int unsigned GenWidth = $clog2(Slots + 1);
  localparam int unsigned CountWidth = 6;
  localparam int unsigned IndexWidth = $clog2(QueueDepth);

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [CountWidth-1:0] count_t;

  logic rst_ni;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ===========================================================================
  // FILL ENGINE
  // ===========================================================================
  logic job_ready;
  logic empty;
  logic mem_rd_req_valid;
  mem_req_t mem_rd_req;
  logic mem_rd_ready;
  bank_mask_t fdw_req;
  row_t fdw_row;
  slice_mask_t fdw_slices;
  logic fdw_sten_we;
  logic [NumBanks-1:0][BankWidth-1:0] fdw_depth;
  logic [NumBanks-1:0][StencilBankWidth-1:0] fdw_sten;
  bank_mask_t cdw_req;
  row_t cdw_row;
  slice_mask_t cdw_slices;
  logic cdw_sten_we;
  depth_t cdw_value;
  stencil_t cdw_sten_value;
  logic done_a_valid;
  slot_t done_a_slot;
  logic done_b_valid;
  slot_t done_b_slot;
  logic ferr_valid;
  slot_t ferr_slot;
  block_mask_t ferr_blocks;
  logic ferr_sten;
  logic dec_req_ready;
  logic dec_res_valid;
  logic [BlockSamples-1:0][DepthWidth-1:0] dec_res_block;
  depth_t dec_res_min;
  depth_t dec_res_max;
  dec_tag_t dec_res_tag;

  cz_tile_fill #(
      .QueueDepth(QueueDepth)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .surface_i         (surface_i),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready),
      .job_i             (job_i),
      .empty_o           (empty),
      .gather_pending_i  (gather_pending_i),
      .mem_rd_req_valid_o(mem_rd_req_valid),
      .mem_rd_req_ready_i(mem_rd_req_ready_i),
      .mem_rd_req_o      (mem_rd_req),
      .mem_rd_valid_i    (mem_rd_valid_i),
      .mem_rd_ready_o    (mem_rd_ready),
      .mem_rd_i          (mem_rd_i),
      .fdw_req_o         (fdw_req),
      .fdw_row_o         (fdw_row),
      .fdw_slices_o      (fdw_slices),
      .fdw_sten_we_o     (fdw_sten_we),
      .fdw_depth_o       (fdw_depth),
      .fdw_sten_o        (fdw_sten),
      .fdw_grant_i       (fdw_grant_i),
      .cdw_req_o         (cdw_req),
      .cdw_row_o         (cdw_row),
      .cdw_slices_o      (cdw_slices),
      .cdw_sten_we_o     (cdw_sten_we),
      .cdw_value_o       (cdw_value),
      .cdw_sten_value_o  (cdw_sten_value),
      .cdw_grant_i       (cdw_grant_i),
      .done_a_valid_o    (done_a_valid),
      .done_a_slot_o     (done_a_slot),
      .done_b_valid_o    (done_b_valid),
      .done_b_slot_o     (done_b_slot),
      .ferr_valid_o      (ferr_valid),
      .ferr_slot_o       (ferr_slot),
      .ferr_blocks_o     (ferr_blocks),
      .ferr_sten_o       (ferr_sten),
      .dec_req_valid_i   (dec_req_valid_i),
      .dec_req_ready_o   (dec_req_ready),
      .dec_req_state_i   (dec_req_state_i),
      .dec_req_data_i    (dec_req_data_i),
      .dec_req_tag_i     (dec_req_tag_i),
      .dec_res_valid_o   (dec_res_valid),
      .dec_res_ready_i   (dec_res_ready_i),
      .dec_res_block_o   (dec_res_block),
      .dec_res_min_o     (dec_res_min),
      .dec_res_max_o     (dec_res_max),
      .dec_res_tag_o     (dec_res_tag)
  );

  // ===========================================================================
  // SLOT TABLE MODEL
  // ===========================================================================
  // A slot is reallocated only with no part outstanding, as the slot table
  // guarantees, and every job belongs to the slot's allocation at its push.
  // Allocations are numbered in one sequence over all slots, so a number
  // carried for one slot never matches the current number of another. The
  // counter is narrow, so it skips the numbers that slots still hold when it
  // wraps. At reset every slot holds an allocation numbered by its index.
  gen_t allocs_q;
  gen_t alloc_gen;
  gen_t [Slots-1:0] gen_q;
  gen_t [Slots-1:0] gen_now;
  count_t [Slots-1:0] parts_q;
  count_t parts_total;
  count_t job_parts;
  logic job_push;
  surface_t surface_q;

  assign job_push = job_valid_i && job_ready;
  assign job_parts = count_t'(job_i.read_blocks != '0) + count_t'(job_i.sten_read) +
      count_t'((job_i.clear_blocks != '0) || job_i.sten_clear);

  // Next number not held by any slot
  always_comb begin
    logic held_number;
    alloc_gen = allocs_q + gen_t'(1);
    for (int unsigned k = 0; k < Slots; k++) begin
      held_number = 1'b0;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (gen_q[s] == alloc_gen) held_number = 1'b1;
      end
      if (held_number) alloc_gen = alloc_gen + gen_t'(1);
    end
  end

  always_comb begin
    parts_total = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      parts_total = parts_total + parts_q[s];
      gen_now[s]  = (realloc_i && realloc_slot_i == slot_t'(s)) ? alloc_gen : gen_q[s];
    end
  end

  always_ff @(posedge clk_i) begin
    surface_q <= surface_i;
    if (!rst_ni) begin
      allocs_q <= gen_t'(Slots - 1);
      for (int unsigned s = 0; s < Slots; s++) gen_q[s] <= gen_t'(s);
      parts_q <= '0;
    end else begin
      if (realloc_i) allocs_q <= alloc_gen;
      gen_q <= gen_now;
      for (int unsigned s = 0; s < Slots; s++) begin
        parts_q[s] <= parts_q[s] + (job_push && job_i.slot == slot_t'(s) ? job_parts : '0) -
            count_t'(done_a_valid && done_a_slot == slot_t'(s)) -
            count_t'(done_b_valid && done_b_slot == slot_t'(s));
      end
    end
  end

  // Jobs as the slot table forms them
  function automatic logic job_shape(fill_job_t job, msaa_e msaa);
    logic ok;
    ok = job.slot < Slots && (job.read_blocks & ~all_blocks(msaa)) == '0 &&
        (job.clear_blocks & ~all_blocks(msaa)) == '0 &&
        (job.read_blocks & job.clear_blocks) == '0 && !(job.sten_read && job.sten_clear);
    for (int unsigned s = 0; s < MaxBlocks; s++) begin
      if (job.read_blocks[s] && job.states[s] == BLK_CLEARED) ok = 1'b0;
    end
    return ok;
  endfunction

  always_comb begin
    if (rst_ni) begin
      assume (surface_i.msaa != 2'd3);
      assume (surface_i == surface_q);
      assume (!realloc_i || (realloc_slot_i < Slots && parts_q[realloc_slot_i] == '0));
      if (job_valid_i) assume (job_shape(job_i, surface_i.msaa));
      // Banks grant only what is asked
      assume ((fdw_grant_i & ~fdw_req) == '0);
      assume ((cdw_grant_i & ~cdw_req) == '0);
    end
  end

  // ===========================================================================
  // CUT DECODER
  // ===========================================================================
  // The stand-in returns blocks in order; their generations follow alongside
  localparam int unsigned DecDepth = 3;

  gen_t [DecDepth-1:0] dec_fifo_q;
  logic [1:0] dec_count_q;
  logic dec_in;
  logic dec_out;

  assign dec_in  = dut.dec_in_valid && dut.dec_fill_ready;
  assign dec_out = dut.dec_out_valid && dut.dec_out_ready;

  // ===========================================================================
  // GENERATION OF EVERY HELD JOB
  // ===========================================================================
  gen_t [QueueDepth-1:0] queue_gen_q;
  gen_t [1:0] stage_gen_q;
  gen_t sten_gen_q;
  gen_t op_gen_q;
  gen_t dat_gen;
  gen_t clr_gen;
  gen_t dec_gen;

  assign dat_gen = queue_gen_q[dut.dat_ptr_q[IndexWidth-1:0]];
  assign clr_gen = queue_gen_q[dut.clr_ptr_q[IndexWidth-1:0]];
  assign dec_gen = stage_gen_q[dut.dec_buf_q];

  always_ff @(posedge clk_i) begin
    if (job_push) queue_gen_q[dut.wr_ptr_q[IndexWidth-1:0]] <= gen_now[job_i.slot];
    if (dut.stage_done) stage_gen_q[dut.dat_buf_q] <= dat_gen;
    if (dut.beat_take && dut.cur_sten && dut.beat_last) sten_gen_q <= dat_gen;
    if (dut.sten_load) op_gen_q <= sten_gen_q;
    else if (dut.depth_load) op_gen_q <= dec_fifo_q[0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dec_count_q <= '0;
    end else begin
      dec_count_q <= dec_count_q + 2'(dec_in) - 2'(dec_out);
      if (dec_out) begin
        for (int unsigned i = 0; i + 1 < DecDepth; i++) dec_fifo_q[i] <= dec_fifo_q[i+1];
      end
      if (dec_in) begin
        dec_fifo_q[dec_count_q-2'(dec_out)] <= dec_gen;
      end
    end
  end

  // ===========================================================================
  // PARTS IN FLIGHT
  // ===========================================================================
  // Where each outstanding part of a slot is held: a queue entry, a staging
  // buffer, the decoder, the scatter register or the stencil register
  localparam int unsigned PtrWidth = IndexWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  fill_job_t [QueueDepth-1:0] entry;
  logic [QueueDepth-1:0] live_dat;
  logic [QueueDepth-1:0] live_clr;
  logic [QueueDepth-1:0] live_iss;
  logic [QueueDepth-1:0] depth_queued;
  logic [QueueDepth-1:0] clear_part;
  logic [1:0][SlotWidth+2:0] dec_user;
  logic [SlotWidth+2:0] dec_tail;
  logic depth_staged;
  count_t [Slots-1:0] held;
  ptr_t dat_idx;

  for (genvar i = 0; i < QueueDepth; i++) begin : g_entry
    assign entry[i] = dut.queue_q[i];
  end
  for (genvar k = 0; k < 2; k++) begin : g_dec
    assign dec_user[k] = dut.u_decoder.fifo_q[k];
  end

  assign dec_tail = dut.u_decoder.fifo_q[dec_count_q-2'd1];
  assign depth_staged = !dut.it_fresh_q && dut.it_sten_q;

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      live_dat[i] = ptr_t'(IndexWidth'(i - dut.dat_ptr_q[IndexWidth-1:0])) <
          ptr_t'(dut.wr_ptr_q - dut.dat_ptr_q);
      live_clr[i] = ptr_t'(IndexWidth'(i - dut.clr_ptr_q[IndexWidth-1:0])) <
          ptr_t'(dut.wr_ptr_q - dut.clr_ptr_q);
      live_iss[i] = ptr_t'(IndexWidth'(i - dut.iss_ptr_q[IndexWidth-1:0])) <
          ptr_t'(dut.wr_ptr_q - dut.iss_ptr_q);
      depth_queued[i] = live_dat[i] && entry[i].read_blocks != '0 &&
          !(IndexWidth'(i) == dut.dat_ptr_q[IndexWidth-1:0] && depth_staged);
      clear_part[i] = live_clr[i] && (entry[i].clear_blocks != '0 || entry[i].sten_clear);
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      held[s] = '0;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (entry[i].slot == slot_t'(s)) begin
          held[s] = held[s] + count_t'(depth_queued[i]) + count_t'(clear_part[i]) +
              count_t'(live_dat[i] && entry[i].sten_read);
        end
      end
      for (int unsigned b = 0; b < 2; b++) begin
        held[s] = held[s] + count_t'(dut.stage_full_q[b] && dut.stage_info_q[b].slot == slot_t'(s));
      end
      for (int unsigned k = 0; k < 2; k++) begin
        held[s] = held[s] + count_t'(k < dec_count_q && dec_user[k][0] &&
                                     dec_user[k][SlotWidth+2:3] == slot_t'(s));
      end
      if (dec_count_q == 2'd3) begin
        held[s] = held[s] + count_t'(dut.u_decoder.fifo_q[2][0] &&
                                     dut.u_decoder.fifo_q[2][SlotWidth+2:3] == slot_t'(s));
      end
      held[s] = held[s] + count_t'(dut.sten_pend_q && dut.sten_slot_q == slot_t'(s)) +
          count_t'(dut.op_valid_q && (dut.op_sten_q || dut.op_last_q) &&
                   dut.op_slot_q == slot_t'(s));
    end
  end

  // ===========================================================================
  // SLOTS THE BANK WRITES NAME
  // ===========================================================================
  // The slot whose row and bank a write hits, from the slot placement, or
  // Slots when no slot of the harness lives there
  function automatic slot_t bank_slot(msaa_e msaa, row_t row, bank_t bank);
    slot_t named;
    bank_mask_t banks;
    named = slot_t'(Slots);
    for (int unsigned s = 0; s < Slots; s++) begin
      banks = slot_banks(msaa, slot_t'(s));
      if (slot_row(msaa, slot_t'(s)) == row && banks[bank]) named = slot_t'(s);
    end
    return named;
  endfunction

  slot_t [NumBanks-1:0] fdw_slot;
  slot_t [NumBanks-1:0] cdw_slot;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fdw_slot[b] = bank_slot(surface_i.msaa, fdw_row, bank_t'(b));
      cdw_slot[b] = bank_slot(surface_i.msaa, cdw_row, bank_t'(b));
    end
  end

  // ===========================================================================
  // PROPERTIES
  // ===========================================================================
  always_comb begin
    if (rst_ni) begin
      // Bank writes go to the allocation their job was pushed for, after the
      // gather of the slot's old contents
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fdw_req[b] && fdw_grant_i[b]) begin
          assert (fdw_slot[b] < Slots && op_gen_q == gen_q[fdw_slot[b]]);
          assert (!gather_pending_i[fdw_slot[b]]);
        end
        if (cdw_req[b] && cdw_grant_i[b]) begin
          assert (cdw_slot[b] < Slots && clr_gen == gen_q[cdw_slot[b]]);
          assert (!gather_pending_i[cdw_slot[b]]);
        end
      end

      // So do failed-fill marks and part completions
      if (ferr_valid) begin
        assert (ferr_slot < Slots && (dut.sten_load ? sten_gen_q : dec_gen) == gen_q[ferr_slot]);
      end
      if (done_a_valid) assert (done_a_slot < Slots && op_gen_q == gen_q[done_a_slot]);
      if (done_b_valid) assert (done_b_slot < Slots && clr_gen == gen_q[done_b_slot]);

      // Each part ends once, and none is left when the engine is empty
      if (done_a_valid) assert (parts_q[done_a_slot] != '0);
      if (done_b_valid) assert (parts_q[done_b_slot] != '0);
      if (done_a_valid && done_b_valid && done_a_slot == done_b_slot) begin
        assert (parts_q[done_a_slot] > count_t'(1));
      end
      if (empty) assert (parts_total == '0);

      // -----------------------------------------------------------------------
      // Invariants that make the properties inductive
      // -----------------------------------------------------------------------
      assert (ptr_t'(dut.wr_ptr_q - dut.dat_ptr_q) <= QueueDepth);
      assert (ptr_t'(dut.wr_ptr_q - dut.clr_ptr_q) <= QueueDepth);
      assert (ptr_t'(dut.wr_ptr_q - dut.iss_ptr_q) <= QueueDepth);
      assert (dec_count_q <= 2'(DecDepth) && dut.u_decoder.count_q == dec_count_q);
      assert (dut.dec_count_q == 5'(dec_count_q));
      for (int unsigned s = 0; s < Slots; s++) assert (held[s] == parts_q[s]);
      for (int unsigned s = 0; s < Slots; s++) begin
        for (int unsigned t = s + 1; t < Slots; t++) assert (gen_q[s] != gen_q[t]);
      end
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (live_dat[i] || live_clr[i] || live_iss[i]) assert (job_shape(entry[i], surface_i.msaa));
      end

      // Every holder of a part carries its slot's allocation
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (depth_queued[i] || clear_part[i] || (live_dat[i] && entry[i].sten_read)) begin
          assert (entry[i].slot < Slots && queue_gen_q[i] == gen_q[entry[i].slot]);
        end
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (dut.stage_full_q[b]) begin
          assert (dut.stage_info_q[b].slot < Slots &&
                  stage_gen_q[b] == gen_q[dut.stage_info_q[b].slot]);
        end
      end
      for (int unsigned k = 0; k < DecDepth; k++) begin
        if (k < dec_count_q) begin
          assert (dut.u_decoder.fifo_q[k][SlotWidth+2:3] < Slots &&
                  dec_fifo_q[k] == gen_q[dut.u_decoder.fifo_q[k][SlotWidth+2:3]]);
          // A block that is not its tile's last is followed by the next one
          if (!dut.u_decoder.fifo_q[k][0]) begin
            if (k + 1 < dec_count_q) begin
              assert (dut.u_decoder.fifo_q[k+1][SlotWidth+2:3] ==
                      dut.u_decoder.fifo_q[k][SlotWidth+2:3] && dec_fifo_q[k+1] == dec_fifo_q[k]);
            end else begin
              assert (!dut.dec_fresh_q && dut.stage_full_q[dut.dec_buf_q] &&
                      dut.stage_info_q[dut.dec_buf_q].slot == dut.u_decoder.fifo_q[k][SlotWidth+2:3] &&
                      dec_gen == dec_fifo_q[k]);
            end
          end
        end
      end
      if (dut.sten_pend_q) assert (dut.sten_slot_q < Slots && sten_gen_q == gen_q[dut.sten_slot_q]);
      if (dut.op_valid_q) begin
        assert (dut.op_slot_q < Slots && op_gen_q == gen_q[dut.op_slot_q]);
        assert ((dut.op_banks_q & ~slot_banks(surface_i.msaa, dut.op_slot_q)) == '0);
        if (!dut.op_sten_q && !dut.op_last_q) begin
          if (dec_count_q != '0) begin
            assert (dut.u_decoder.fifo_q[0][SlotWidth+2:3] == dut.op_slot_q && dec_fifo_q[0] == op_gen_q);
          end else begin
            assert (!dut.dec_fresh_q && dut.stage_full_q[dut.dec_buf_q] &&
                    dut.stage_info_q[dut.dec_buf_q].slot == dut.op_slot_q && dec_gen == op_gen_q);
          end
        end
      end
      if (!dut.dec_fresh_q) assert (dut.stage_full_q[dut.dec_buf_q]);
      if (dut.cop_active_q) begin
        assert (clear_part[dut.clr_ptr_q[IndexWidth-1:0]]);
        assert ((dut.cop_banks_q & ~slot_banks(surface_i.msaa, dut.clr_job.slot)) == '0);
      end
      if (!dut.it_fresh_q) begin
        assert (dut.dat_ptr_q != dut.wr_ptr_q);
        assert (dut.it_sten_q ? entry[dut.dat_ptr_q[IndexWidth-1:0]].sten_read :
                                entry[dut.dat_ptr_q[IndexWidth-1:0]].read_blocks != '0);
      end
    end
  end

endmodule
