// Fill engine beside a copy with a changed reset value, with the decoder shared, for an equivalence proof.
module cz_tile_fill_miter
  import cz_pkg::*;
  import cz_tile_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input surface_t                                      surface_i,
    input logic                                          job_valid_i,
    input fill_job_t                                     job_i,
    input logic       [    MaxSlots-1:0]                 gather_pending_i,
    input logic                                          mem_rd_req_ready_i,
    input logic                                          mem_rd_valid_i,
    input mem_rdata_t                                    mem_rd_i,
    input bank_mask_t                                    fdw_grant_i,
    input bank_mask_t                                    cdw_grant_i,
    input logic                                          dec_req_valid_i,
    input blk_state_e                                    dec_req_state_i,
    input logic       [BlockSamples-1:0][DepthWidth-1:0] dec_req_data_i,
    input dec_tag_t                                      dec_req_tag_i,
    input logic                                          dec_res_ready_i,
    input logic                                          dec_fill_ready_i,
    input logic                                          dec_out_valid_i,
    input logic       [BlockSamples-1:0][DepthWidth-1:0] dec_out_block_i,
    input logic       [   SlotWidth+2:0]                 dec_out_user_i,
    input logic                                          dec_res_valid_i,
    input logic                                          dec_req_ready_i,
    input logic       [BlockSamples-1:0][DepthWidth-1:0] dec_res_block_i,
    input depth_t                                        dec_res_min_i,
    input depth_t                                        dec_res_max_i,
    input dec_tag_t                                      dec_res_tag_i,
    input logic                                          dec_ext_busy_i
);

  logic gold_job_ready_o, gate_job_ready_o;
  logic gold_empty_o, gate_empty_o;
  logic gold_mem_rd_req_valid_o, gate_mem_rd_req_valid_o;
  mem_req_t gold_mem_rd_req_o, gate_mem_rd_req_o;
  logic gold_mem_rd_ready_o, gate_mem_rd_ready_o;
  bank_mask_t gold_fdw_req_o, gate_fdw_req_o;
  row_t gold_fdw_row_o, gate_fdw_row_o;
  slice_mask_t gold_fdw_slices_o, gate_fdw_slices_o;
  logic gold_fdw_sten_we_o, gate_fdw_sten_we_o;
  logic [NumBanks-1:0][BankWidth-1:0] gold_fdw_depth_o, gate_fdw_depth_o;
  logic [NumBanks-1:0][StencilBankWidth-1:0] gold_fdw_sten_o, gate_fdw_sten_o;
  bank_mask_t gold_cdw_req_o, gate_cdw_req_o;
  row_t gold_cdw_row_o, gate_cdw_row_o;
  slice_mask_t gold_cdw_slices_o, gate_cdw_slices_o;
  logic gold_cdw_sten_we_o, gate_cdw_sten_we_o;
  depth_t gold_cdw_value_o, gate_cdw_value_o;
  stencil_t gold_cdw_sten_value_o, gate_cdw_sten_value_o;
  logic gold_done_a_valid_o, gate_done_a_valid_o;
  slot_t gold_done_a_slot_o, gate_done_a_slot_o;
  logic gold_done_b_valid_o, gate_done_b_valid_o;
  slot_t gold_done_b_slot_o, gate_done_b_slot_o;
  logic gold_ferr_valid_o, gate_ferr_valid_o;
  slot_t gold_ferr_slot_o, gate_ferr_slot_o;
  block_mask_t gold_ferr_blocks_o, gate_ferr_blocks_o;
  logic gold_ferr_sten_o, gate_ferr_sten_o;
  logic gold_dec_req_ready_o, gate_dec_req_ready_o;
  logic gold_dec_res_valid_o, gate_dec_res_valid_o;
  logic [BlockSamples-1:0][DepthWidth-1:0] gold_dec_res_block_o, gate_dec_res_block_o;
  depth_t gold_dec_res_min_o, gate_dec_res_min_o;
  depth_t gold_dec_res_max_o, gate_dec_res_max_o;
  dec_tag_t gold_dec_res_tag_o, gate_dec_res_tag_o;

  cz_tile_fill u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .surface_i(surface_i),
      .job_valid_i(job_valid_i),
      .job_i(job_i),
      .gather_pending_i(gather_pending_i),
      .mem_rd_req_ready_i(mem_rd_req_ready_i),
      .mem_rd_valid_i(mem_rd_valid_i),
      .mem_rd_i(mem_rd_i),
      .fdw_grant_i(fdw_grant_i),
      .cdw_grant_i(cdw_grant_i),
      .dec_req_valid_i(dec_req_valid_i),
      .dec_req_state_i(dec_req_state_i),
      .dec_req_data_i(dec_req_data_i),
      .dec_req_tag_i(dec_req_tag_i),
      .dec_res_ready_i(dec_res_ready_i),
      .job_ready_o(gold_job_ready_o),
      .empty_o(gold_empty_o),
      .mem_rd_req_valid_o(gold_mem_rd_req_valid_o),
      .mem_rd_req_o(gold_mem_rd_req_o),
      .mem_rd_ready_o(gold_mem_rd_ready_o),
      .fdw_req_o(gold_fdw_req_o),
      .fdw_row_o(gold_fdw_row_o),
      .fdw_slices_o(gold_fdw_slices_o),
      .fdw_sten_we_o(gold_fdw_sten_we_o),
      .fdw_depth_o(gold_fdw_depth_o),
      .fdw_sten_o(gold_fdw_sten_o),
      .cdw_req_o(gold_cdw_req_o),
      .cdw_row_o(gold_cdw_row_o),
      .cdw_slices_o(gold_cdw_slices_o),
      .cdw_sten_we_o(gold_cdw_sten_we_o),
      .cdw_value_o(gold_cdw_value_o),
      .cdw_sten_value_o(gold_cdw_sten_value_o),
      .done_a_valid_o(gold_done_a_valid_o),
      .done_a_slot_o(gold_done_a_slot_o),
      .done_b_valid_o(gold_done_b_valid_o),
      .done_b_slot_o(gold_done_b_slot_o),
      .ferr_valid_o(gold_ferr_valid_o),
      .ferr_slot_o(gold_ferr_slot_o),
      .ferr_blocks_o(gold_ferr_blocks_o),
      .ferr_sten_o(gold_ferr_sten_o),
      .dec_req_ready_o(gold_dec_req_ready_o),
      .dec_res_valid_o(gold_dec_res_valid_o),
      .dec_res_block_o(gold_dec_res_block_o),
      .dec_res_min_o(gold_dec_res_min_o),
      .dec_res_max_o(gold_dec_res_max_o),
      .dec_res_tag_o(gold_dec_res_tag_o)
  );

  cz_tile_fill_gate u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .surface_i(surface_i),
      .job_valid_i(job_valid_i),
      .job_i(job_i),
      .gather_pending_i(gather_pending_i),
      .mem_rd_req_ready_i(mem_rd_req_ready_i),
      .mem_rd_valid_i(mem_rd_valid_i),
      .mem_rd_i(mem_rd_i),
      .fdw_grant_i(fdw_grant_i),
      .cdw_grant_i(cdw_grant_i),
      .dec_req_valid_i(dec_req_valid_i),
      .dec_req_state_i(dec_req_state_i),
      .dec_req_data_i(dec_req_data_i),
      .dec_req_tag_i(dec_req_tag_i),
      .dec_res_ready_i(dec_res_ready_i),
      .job_ready_o(gate_job_ready_o),
      .empty_o(gate_empty_o),
      .mem_rd_req_valid_o(gate_mem_rd_req_valid_o),
      .mem_rd_req_o(gate_mem_rd_req_o),
      .mem_rd_ready_o(gate_mem_rd_ready_o),
      .fdw_req_o(gate_fdw_req_o),
      .fdw_row_o(gate_fdw_row_o),
      .fdw_slices_o(gate_fdw_slices_o),
      .fdw_sten_we_o(gate_fdw_sten_we_o),
      .fdw_depth_o(gate_fdw_depth_o),
      .fdw_sten_o(gate_fdw_sten_o),
      .cdw_req_o(gate_cdw_req_o),
      .cdw_row_o(gate_cdw_row_o),
      .cdw_slices_o(gate_cdw_slices_o),
      .cdw_sten_we_o(gate_cdw_sten_we_o),
      .cdw_value_o(gate_cdw_value_o),
      .cdw_sten_value_o(gate_cdw_sten_value_o),
      .done_a_valid_o(gate_done_a_valid_o),
      .done_a_slot_o(gate_done_a_slot_o),
      .done_b_valid_o(gate_done_b_valid_o),
      .done_b_slot_o(gate_done_b_slot_o),
      .ferr_valid_o(gate_ferr_valid_o),
      .ferr_slot_o(gate_ferr_slot_o),
      .ferr_blocks_o(gate_ferr_blocks_o),
      .ferr_sten_o(gate_ferr_sten_o),
      .dec_req_ready_o(gate_dec_req_ready_o),
      .dec_res_valid_o(gate_dec_res_valid_o),
      .dec_res_block_o(gate_dec_res_block_o),
      .dec_res_min_o(gate_dec_res_min_o),
      .dec_res_max_o(gate_dec_res_max_o),
      .dec_res_tag_o(gate_dec_res_tag_o)
  );

  // Every output, and every input of the shared decoder, is the same in both
  always_comb begin
    assert (gold_job_ready_o == gate_job_ready_o);
    assert (gold_empty_o == gate_empty_o);
    assert (gold_mem_rd_req_valid_o == gate_mem_rd_req_valid_o);
    assert (gold_mem_rd_req_o == gate_mem_rd_req_o);
    assert (gold_mem_rd_ready_o == gate_mem_rd_ready_o);
    assert (gold_fdw_req_o == gate_fdw_req_o);
    assert (gold_fdw_row_o == gate_fdw_row_o);
    assert (gold_fdw_slices_o == gate_fdw_slices_o);
    assert (gold_fdw_sten_we_o == gate_fdw_sten_we_o);
    assert (gold_fdw_depth_o == gate_fdw_depth_o);
    assert (gold_fdw_sten_o == gate_fdw_sten_o);
    assert (gold_cdw_req_o == gate_cdw_req_o);
    assert (gold_cdw_row_o == gate_cdw_row_o);
    assert (gold_cdw_slices_o == gate_cdw_slices_o);
    assert (gold_cdw_sten_we_o == gate_cdw_sten_we_o);
    assert (gold_cdw_value_o == gate_cdw_value_o);
    assert (gold_cdw_sten_value_o == gate_cdw_sten_value_o);
    assert (gold_done_a_valid_o == gate_done_a_valid_o);
    assert (gold_done_a_slot_o == gate_done_a_slot_o);
    assert (gold_done_b_valid_o == gate_done_b_valid_o);
    assert (gold_done_b_slot_o == gate_done_b_slot_o);
    assert (gold_ferr_valid_o == gate_ferr_valid_o);
    assert (gold_ferr_slot_o == gate_ferr_slot_o);
    assert (gold_ferr_blocks_o == gate_ferr_blocks_o);
    assert (gold_ferr_sten_o == gate_ferr_sten_o);
    assert (gold_dec_req_ready_o == gate_dec_req_ready_o);
    assert (gold_dec_res_valid_o == gate_dec_res_valid_o);
    assert (gold_dec_res_block_o == gate_dec_res_block_o);
    assert (gold_dec_res_min_o == gate_dec_res_min_o);
    assert (gold_dec_res_max_o == gate_dec_res_max_o);
    assert (gold_dec_res_tag_o == gate_dec_res_tag_o);
    assert (u_gold.dec_in_valid == u_gate.dec_in_valid);
    assert (u_gold.dec_state == u_gate.dec_state);
    assert (u_gold.dec_data == u_gate.dec_data);
    assert (u_gold.dec_in_user == u_gate.dec_in_user);
    assert (u_gold.dec_out_ready == u_gate.dec_out_ready);
  end

endmodule
