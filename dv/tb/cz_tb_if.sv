// Testbench interfaces at the ports of cz_top.

interface cz_ctrl_if (
    input logic clk
);
  logic rst_n = 1'b0;  // low from time zero so no flop starts outside reset
  logic irq;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n, qreq_n;
    input irq, qaccept_n, qdeny, qactive;
  endclocking

  // Reset falls before the first clock edge, so asynchronous resets act on
  // flops that start from random values
  initial begin
    rst_n  = 1'b1;
    qreq_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
  end
endinterface

interface cz_apb_if (
    input logic clk,
    input logic rst_n
);
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [cz_pkg::ApbAddrWidth-1:0] paddr;
  logic [cz_pkg::ApbDataWidth-1:0] pwdata;
  logic [                     3:0] pstrb;
  logic [                     2:0] pprot;
  logic                            pready;
  logic [cz_pkg::ApbDataWidth-1:0] prdata;
  logic                            pslverr;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input pready, prdata, pslverr, rst_n;
  endclocking
endinterface

interface cz_axi_if (
    input logic clk,
    input logic rst_n
);
  logic            ar_valid;
  logic            ar_ready;
  cz_pkg::axi_ax_t ar;
  logic            r_valid;
  logic            r_ready;
  cz_pkg::axi_r_t  r;
  logic            aw_valid;
  logic            aw_ready;
  cz_pkg::axi_ax_t aw;
  logic            w_valid;
  logic            w_ready;
  cz_pkg::axi_w_t  w;
  logic            b_valid;
  logic            b_ready;
  cz_pkg::axi_b_t  b;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output ar_ready, r_valid, r, aw_ready, w_ready, b_valid, b;
    input ar_valid, ar, r_ready, aw_valid, aw, w_valid, w, b_ready, rst_n;
  endclocking
endinterface

interface cz_tile_if (
    input logic clk,
    input logic rst_n
);
  logic             tile_valid;
  logic             tile_ready;
  cz_pkg::tile_t    tile;
  logic             hiz_valid;
  logic             hiz_ready;
  cz_pkg::hiz_out_t hiz;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output tile_valid, tile, hiz_ready;
    input tile_ready, hiz_valid, hiz, rst_n;
  endclocking
endinterface

interface cz_packet_if (
    input logic clk,
    input logic rst_n
);
  logic            packet_valid;
  logic            packet_ready;
  cz_pkg::packet_t packet;
  logic            result_valid;
  logic            result_ready;
  cz_pkg::result_t result;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output packet_valid, packet, result_ready;
    input packet_ready, result_valid, result, rst_n;
  endclocking
endinterface

interface cz_shader_if (
    input logic clk,
    input logic rst_n
);
  logic                request_valid;
  logic                request_ready;
  cz_pkg::shader_req_t request;
  logic                return_valid;
  logic                return_ready;
  cz_pkg::shader_ret_t return_data;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output request_ready, return_valid, return_data;
    input request_valid, request, return_ready, rst_n;
  endclocking
endinterface
