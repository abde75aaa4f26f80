// Port-compatible empty cz_top for compiling the testbench alone.
module cz_top
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o,

    // AXI4 manager
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ax_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,
    output logic    axi_aw_valid_o,
    input  logic    axi_aw_ready_i,
    output axi_ax_t axi_aw_o,
    output logic    axi_w_valid_o,
    input  logic    axi_w_ready_i,
    output axi_w_t  axi_w_o,
    input  logic    axi_b_valid_i,
    output logic    axi_b_ready_o,
    input  axi_b_t  axi_b_i,

    // Rasterizer tiles and HiZ answers
    input  logic     tile_valid_i,
    output logic     tile_ready_o,
    input  tile_t    tile_i,
    output logic     hiz_valid_o,
    input  logic     hiz_ready_i,
    output hiz_out_t hiz_o,

    // Sample packets and results
    input  logic    pkt_valid_i,
    output logic    pkt_ready_o,
    input  packet_t pkt_i,
    output logic    res_valid_o,
    input  logic    res_ready_i,
    output result_t res_o,

    // Shader
    output logic        sh_req_valid_o,
    input  logic        sh_req_ready_i,
    output shader_req_t sh_req_o,
    input  logic        sh_ret_valid_i,
    output logic        sh_ret_ready_o,
    input  shader_ret_t sh_ret_i,

    // Q-channel
    input  logic qreq_ni,
    output logic qaccept_no,
    output logic qdeny_o,
    output logic qactive_o
);

  assign apb_pready_o = 1'b1;
  assign apb_prdata_o = '0;
  assign apb_pslverr_o = '0;
  assign irq_o = '0;
  assign axi_ar_valid_o = '0;
  assign axi_ar_o = '0;
  assign axi_r_ready_o = '0;
  assign axi_aw_valid_o = '0;
  assign axi_aw_o = '0;
  assign axi_w_valid_o = '0;
  assign axi_w_o = '0;
  assign axi_b_ready_o = '0;
  assign tile_ready_o = '0;
  assign hiz_valid_o = '0;
  assign hiz_o = '0;
  assign pkt_ready_o = '0;
  assign res_valid_o = '0;
  assign res_o = '0;
  assign sh_req_valid_o = '0;
  assign sh_req_o = '0;
  assign sh_ret_ready_o = '0;
  assign qaccept_no = 1'b1;
  assign qdeny_o = '0;
  assign qactive_o = '0;

endmodule
