// Port rules of the AXI manager checked in simulation, bound into cz_axi_mst.
module cz_axi_mst_sva
  import cz_pkg::*;
#(
    parameter int unsigned MaxReads  = AxiMaxReads,
    parameter int unsigned MaxWrites = AxiMaxWrites
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic       [NumStreams-1:0] rd_req_valid_i,
    input logic       [NumStreams-1:0] rd_req_ready_o,
    input mem_req_t   [NumStreams-1:0] rd_req_i,
    input logic       [NumStreams-1:0] rd_valid_o,
    input logic       [NumStreams-1:0] rd_ready_i,
    input mem_rdata_t [NumStreams-1:0] rd_o,
    input logic       [NumStreams-1:0] wr_req_valid_i,
    input logic       [NumStreams-1:0] wr_req_ready_o,
    input mem_req_t   [NumStreams-1:0] wr_req_i,
    input logic       [NumStreams-1:0] wr_valid_i,
    input logic       [NumStreams-1:0] wr_ready_o,
    input mem_wdata_t [NumStreams-1:0] wr_i,
    input logic       [NumStreams-1:0] wr_rsp_valid_o,
    input logic       [NumStreams-1:0] wr_rsp_ready_i,
    input mem_wrsp_t  [NumStreams-1:0] wr_rsp_o,
    input logic                        axi_ar_valid_o,
    input logic                        axi_ar_ready_i,
    input axi_ax_t                     axi_ar_o,
    input logic                        axi_r_valid_i,
    input logic                        axi_r_ready_o,
    input axi_r_t                      axi_r_i,
    input logic                        axi_aw_valid_o,
    input logic                        axi_aw_ready_i,
    input axi_ax_t                     axi_aw_o,
    input logic                        axi_w_valid_o,
    input logic                        axi_w_ready_i,
    input axi_w_t                      axi_w_o,
    input logic                        axi_b_valid_i,
    input logic                        axi_b_ready_o,
    input axi_b_t                      axi_b_i,
    input logic                        idle_o
);

  // Own generator for the tracked transfers, so that the bench's random
  // sequence is not disturbed. A new transfer is tracked when the last one
  // is done.
  function automatic logic [31:0] xorshift(logic [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  logic [31:0] rand_q = 32'h2545_F491;

  always_ff @(posedge clk_i) rand_q <= xorshift(rand_q);

  cz_axi_mst_check #(
      .MaxReads (MaxReads),
      .MaxWrites(MaxWrites),
      .Formal   (1'b0)
  ) u_check (
      .clk_i,
      .rst_ni,
      .rd_req_valid_i,
      .rd_req_ready_o,
      .rd_req_i,
      .rd_valid_o,
      .rd_ready_i,
      .rd_o,
      .wr_req_valid_i,
      .wr_req_ready_o,
      .wr_req_i,
      .wr_valid_i,
      .wr_ready_o,
      .wr_i,
      .wr_rsp_valid_o,
      .wr_rsp_ready_i,
      .wr_rsp_o,
      .axi_ar_valid_o,
      .axi_ar_ready_i,
      .axi_ar_o,
      .axi_r_valid_i,
      .axi_r_ready_o,
      .axi_r_i,
      .axi_aw_valid_o,
      .axi_aw_ready_i,
      .axi_aw_o,
      .axi_w_valid_o,
      .axi_w_ready_i,
      .axi_w_o,
      .axi_b_valid_i,
      .axi_b_ready_o,
      .axi_b_i,
      .idle_o,
      .pick_write_i(rand_q[1:0] == 2'd0),
      .pick_read_i (rand_q[3:2] == 2'd0),
      .pick_aw_i   (rand_q[5:4] == 2'd0),
      .pick_r_i    (rand_q[7:6] == 2'd0),
      .pick_beat_i (rand_q[11:8]),
      .pick_lane_i (rand_q[16:12])
  );

endmodule

bind cz_axi_mst cz_axi_mst_sva #(
    .MaxReads (MaxReads),
    .MaxWrites(MaxWrites)
) u_port_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rd_req_valid_i(rd_req_valid_i),
    .rd_req_ready_o(rd_req_ready_o),
    .rd_req_i      (rd_req_i),
    .rd_valid_o    (rd_valid_o),
    .rd_ready_i    (rd_ready_i),
    .rd_o          (rd_o),
    .wr_req_valid_i(wr_req_valid_i),
    .wr_req_ready_o(wr_req_ready_o),
    .wr_req_i      (wr_req_i),
    .wr_valid_i    (wr_valid_i),
    .wr_ready_o    (wr_ready_o),
    .wr_i          (wr_i),
    .wr_rsp_valid_o(wr_rsp_valid_o),
    .wr_rsp_ready_i(wr_rsp_ready_i),
    .wr_rsp_o      (wr_rsp_o),
    .axi_ar_valid_o(axi_ar_valid_o),
    .axi_ar_ready_i(axi_ar_ready_i),
    .axi_ar_o      (axi_ar_o),
    .axi_r_valid_i (axi_r_valid_i),
    .axi_r_ready_o (axi_r_ready_o),
    .axi_r_i       (axi_r_i),
    .axi_aw_valid_o(axi_aw_valid_o),
    .axi_aw_ready_i(axi_aw_ready_i),
    .axi_aw_o      (axi_aw_o),
    .axi_w_valid_o (axi_w_valid_o),
    .axi_w_ready_i (axi_w_ready_i),
    .axi_w_o       (axi_w_o),
    .axi_b_valid_i (axi_b_valid_i),
    .axi_b_ready_o (axi_b_ready_o),
    .axi_b_i       (axi_b_i),
    .idle_o        (idle_o)
);
