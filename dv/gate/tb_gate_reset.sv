// Gate-level reset check: control outputs known after release from an all-X start.
`timescale 1ns / 1ps
module tb_gate_reset;
  import cz_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 32;  // cycles after the rst_ni rise

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // INPUTS
  // Held idle and known, so only the netlist's own state can be unknown
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] apb_paddr = '0;
  logic [ApbDataWidth-1:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = 4'hF;
  logic [2:0] apb_pprot = '0;
  logic axi_ar_ready = 1'b1;
  logic axi_r_valid = 1'b0;
  axi_r_t axi_r = '0;
  logic axi_aw_ready = 1'b1;
  logic axi_w_ready = 1'b1;
  logic axi_b_valid = 1'b0;
  axi_b_t axi_b = '0;
  logic tile_valid = 1'b0;
  tile_t tile = '0;
  logic hiz_ready = 1'b1;
  logic pkt_valid = 1'b0;
  packet_t pkt = '0;
  logic res_ready = 1'b1;
  logic sh_req_ready = 1'b1;
  logic sh_ret_valid = 1'b0;
  shader_ret_t sh_ret = '0;
  logic qreq_n = 1'b1;

  // OUTPUTS
  logic apb_pready, apb_pslverr, irq;
  logic [ApbDataWidth-1:0] apb_prdata;
  logic axi_ar_valid, axi_r_ready, axi_aw_valid, axi_w_valid, axi_b_ready;
  axi_ax_t axi_ar, axi_aw;
  axi_w_t axi_w;
  logic tile_ready, hiz_valid, pkt_ready, res_valid;
  hiz_out_t hiz;
  result_t  res;
  logic sh_req_valid, sh_ret_ready;
  shader_req_t sh_req;
  logic qaccept_n, qdeny, qactive;

  cz_top dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (apb_pwrite),
      .apb_paddr_i   (apb_paddr),
      .apb_pwdata_i  (apb_pwdata),
      .apb_pstrb_i   (apb_pstrb),
      .apb_pprot_i   (apb_pprot),
      .apb_pready_o  (apb_pready),
      .apb_prdata_o  (apb_prdata),
      .apb_pslverr_o (apb_pslverr),
      .irq_o         (irq),
      .axi_ar_valid_o(axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready),
      .axi_ar_o      (axi_ar),
      .axi_r_valid_i (axi_r_valid),
      .axi_r_ready_o (axi_r_ready),
      .axi_r_i       (axi_r),
      .axi_aw_valid_o(axi_aw_valid),
      .axi_aw_ready_i(axi_aw_ready),
      .axi_aw_o      (axi_aw),
      .axi_w_valid_o (axi_w_valid),
      .axi_w_ready_i (axi_w_ready),
      .axi_w_o       (axi_w),
      .axi_b_valid_i (axi_b_valid),
      .axi_b_ready_o (axi_b_ready),
      .axi_b_i       (axi_b),
      .tile_valid_i  (tile_valid),
      .tile_ready_o  (tile_ready),
      .tile_i        (tile),
      .hiz_valid_o   (hiz_valid),
      .hiz_ready_i   (hiz_ready),
      .hiz_o         (hiz),
      .pkt_valid_i   (pkt_valid),
      .pkt_ready_o   (pkt_ready),
      .pkt_i         (pkt),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready),
      .res_o         (res),
      .sh_req_valid_o(sh_req_valid),
      .sh_req_ready_i(sh_req_ready),
      .sh_req_o      (sh_req),
      .sh_ret_valid_i(sh_ret_valid),
      .sh_ret_ready_o(sh_ret_ready),
      .sh_ret_i      (sh_ret),
      .qreq_ni       (qreq_n),
      .qaccept_no    (qaccept_n),
      .qdeny_o       (qdeny),
      .qactive_o     (qactive)
  );

  always #1.111 clk = ~clk;

  // CONTROL OUTPUTS
  logic [15:0] control;
  assign control = {
    axi_ar_valid,
    axi_r_ready,
    axi_aw_valid,
    axi_w_valid,
    axi_b_ready,
    tile_ready,
    hiz_valid,
    pkt_ready,
    res_valid,
    sh_req_valid,
    sh_ret_ready,
    irq,
    qaccept_n,
    qdeny,
    qactive,
    apb_pready
  };

  int unsigned errors = 0;
  int unsigned checks = 0;

  initial begin
    $display("tb_gate_reset: rst_ni low for %0d cycles, then %0d cycles checked", ResetCycles,
             CheckCycles);
    $display("tb_gate_reset: control bits, most significant first: %s%s%s",
             "axi_ar_valid_o axi_r_ready_o axi_aw_valid_o axi_w_valid_o axi_b_ready_o ",
             "tile_ready_o hiz_valid_o pkt_ready_o res_valid_o sh_req_valid_o sh_ret_ready_o ",
             "irq_o qaccept_no qdeny_o qactive_o apb_pready_o");
    repeat (ResetCycles) @(posedge clk);
    $display("tb_gate_reset: in reset, control %b, apb_pslverr_o %b", control, apb_pslverr);
    #0.2 rst_n = 1'b1;
    for (int unsigned cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      checks++;
      if ($isunknown(control) || $isunknown(apb_pslverr)) begin
        errors++;
        $display("tb_gate_reset: cycle %0d after release: control %b, apb_pslverr_o %b", cycle,
                 control, apb_pslverr);
      end
    end
    $display("tb_gate_reset: after release, control %b, apb_pslverr_o %b", control, apb_pslverr);
    if (errors == 0 && checks == CheckCycles)
      $display("GATE RESET PASSED: %0d cycles checked", checks);
    else
      $display(
          "GATE RESET FAILED: %0d of %0d cycles with an unknown control output", errors, checks
      );
    $finish;
  end
endmodule
