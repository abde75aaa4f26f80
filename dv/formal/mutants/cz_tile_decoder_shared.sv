// Decoder stand-in for the fill engine miter: both copies see the same free decoder outputs of the miter.
module cz_tile_decoder
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned FillUserWidth = 11
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                           fill_valid_i,
    output logic                                           fill_ready_o,
    input  blk_state_e                                     fill_state_i,
    input  logic       [ BlockSamples-1:0][DepthWidth-1:0] fill_data_i,
    input  logic       [FillUserWidth-1:0]                 fill_user_i,
    output logic                                           fill_out_valid_o,
    input  logic                                           fill_out_ready_i,
    output logic       [ BlockSamples-1:0][DepthWidth-1:0] fill_out_block_o,
    output logic       [FillUserWidth-1:0]                 fill_out_user_o,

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
    output dec_tag_t                                      dec_res_tag_o,

    output logic ext_busy_o
);

  assign fill_ready_o = cz_tile_fill_miter.dec_fill_ready_i;
  assign fill_out_valid_o = cz_tile_fill_miter.dec_out_valid_i;
  assign fill_out_block_o = cz_tile_fill_miter.dec_out_block_i;
  assign fill_out_user_o = cz_tile_fill_miter.dec_out_user_i;
  assign dec_req_ready_o = cz_tile_fill_miter.dec_req_ready_i;
  assign dec_res_valid_o = cz_tile_fill_miter.dec_res_valid_i;
  assign dec_res_block_o = cz_tile_fill_miter.dec_res_block_i;
  assign dec_res_min_o = cz_tile_fill_miter.dec_res_min_i;
  assign dec_res_max_o = cz_tile_fill_miter.dec_res_max_i;
  assign dec_res_tag_o = cz_tile_fill_miter.dec_res_tag_i;
  assign ext_busy_o = cz_tile_fill_miter.dec_ext_busy_i;

endmodule
