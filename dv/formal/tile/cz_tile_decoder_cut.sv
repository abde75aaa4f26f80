// Decoder cut out of the fill engine for proofs: fill blocks return in order, each once, after a free delay.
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

  localparam int unsigned Depth = 3;  // blocks inside at most

  typedef logic [FillUserWidth-1:0] user_t;

  // Left undriven, so the proof script makes them free in every cycle
  logic free_ready;
  logic free_valid;
  logic [BlockSamples-1:0][DepthWidth-1:0] free_block;
  logic free_req_ready;
  logic free_res_valid;
  logic [BlockSamples-1:0][DepthWidth-1:0] free_res_block;
  depth_t free_res_min;
  depth_t free_res_max;
  dec_tag_t free_res_tag;
  logic free_busy;

  user_t [Depth-1:0] fifo_q;
  logic [1:0] count_q;
  logic push;
  logic pop;

  assign fill_ready_o = free_ready && (count_q < 2'(Depth));
  assign fill_out_valid_o = free_valid && (count_q != '0);
  assign fill_out_user_o = fifo_q[0];
  assign fill_out_block_o = free_block;
  assign push = fill_valid_i && fill_ready_o;
  assign pop = fill_out_valid_o && fill_out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(pop);
      if (pop) begin
        for (int unsigned i = 0; i + 1 < Depth; i++) fifo_q[i] <= fifo_q[i+1];
      end
      if (push) fifo_q[count_q-2'(pop)] <= fill_user_i;
    end
  end

  // The clear engine's side is free
  assign dec_req_ready_o = free_req_ready;
  assign dec_res_valid_o = free_res_valid;
  assign dec_res_block_o = free_res_block;
  assign dec_res_min_o = free_res_min;
  assign dec_res_max_o = free_res_max;
  assign dec_res_tag_o = free_res_tag;
  assign ext_busy_o = free_busy;

endmodule
