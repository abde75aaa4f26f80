// AXI4 manager shared by the tile, metadata, clear and query streams.
module cz_axi_mst
  import cz_pkg::*;
  import cz_axi_pkg::*;
#(
    parameter int unsigned MaxReads  = AxiMaxReads,
    parameter int unsigned MaxWrites = AxiMaxWrites
) (
    input logic clk_i,
    input logic rst_ni,

    // Stream reads
    input  logic       [NumStreams-1:0] rd_req_valid_i,
    output logic       [NumStreams-1:0] rd_req_ready_o,
    input  mem_req_t   [NumStreams-1:0] rd_req_i,
    output logic       [NumStreams-1:0] rd_valid_o,
    input  logic       [NumStreams-1:0] rd_ready_i,
    output mem_rdata_t [NumStreams-1:0] rd_o,

    // Stream writes
    input  logic       [NumStreams-1:0] wr_req_valid_i,
    output logic       [NumStreams-1:0] wr_req_ready_o,
    input  mem_req_t   [NumStreams-1:0] wr_req_i,
    input  logic       [NumStreams-1:0] wr_valid_i,
    output logic       [NumStreams-1:0] wr_ready_o,
    input  mem_wdata_t [NumStreams-1:0] wr_i,
    output logic       [NumStreams-1:0] wr_rsp_valid_o,
    input  logic       [NumStreams-1:0] wr_rsp_ready_i,
    output mem_wrsp_t  [NumStreams-1:0] wr_rsp_o,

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

    // Error capture and traffic
    output logic                      axi_err_valid_o,
    output axi_err_t                  axi_err_o,
    output logic     [NumStreams-1:0] rd_beat_o,
    output logic     [NumStreams-1:0] wr_beat_o,
    output logic                      idle_o
);
  `include "cz_assert.svh"

  logic [MaxWrites-1:0] wtab_valid;
  wr_entry_t [MaxWrites-1:0] wtab;
  logic [NumStreams-1:0][ReqQueueDepth-1:0] wq_valid;
  burst_req_t [NumStreams-1:0][ReqQueueDepth-1:0] wq;
  logic [ReqQueueDepth-1:0] arq_valid;
  ar_burst_t [ReqQueueDepth-1:0] arq;
  logic rd_err_valid, wr_err_valid;
  axi_err_t rd_err, wr_err;
  logic rd_idle, wr_idle;

  // READ SIDE
  cz_axi_rd #(
      .MaxReads (MaxReads),
      .MaxWrites(MaxWrites)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i      (rd_req_i),
      .rd_valid_o    (rd_valid_o),
      .rd_ready_i    (rd_ready_i),
      .rd_o          (rd_o),
      .ar_valid_o    (axi_ar_valid_o),
      .ar_ready_i    (axi_ar_ready_i),
      .ar_o          (axi_ar_o),
      .r_valid_i     (axi_r_valid_i),
      .r_ready_o     (axi_r_ready_o),
      .r_i           (axi_r_i),
      .wtab_valid_i  (wtab_valid),
      .wtab_i        (wtab),
      .wq_valid_i    (wq_valid),
      .wq_i          (wq),
      .arq_valid_o   (arq_valid),
      .arq_o         (arq),
      .err_valid_o   (rd_err_valid),
      .err_o         (rd_err),
      .rd_beat_o     (rd_beat_o),
      .idle_o        (rd_idle)
  );

  // WRITE SIDE
  cz_axi_wr #(
      .MaxWrites(MaxWrites)
  ) u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .wr_req_i      (wr_req_i),
      .wr_valid_i    (wr_valid_i),
      .wr_ready_o    (wr_ready_o),
      .wr_i          (wr_i),
      .wr_rsp_valid_o(wr_rsp_valid_o),
      .wr_rsp_ready_i(wr_rsp_ready_i),
      .wr_rsp_o      (wr_rsp_o),
      .aw_valid_o    (axi_aw_valid_o),
      .aw_ready_i    (axi_aw_ready_i),
      .aw_o          (axi_aw_o),
      .w_valid_o     (axi_w_valid_o),
      .w_ready_i     (axi_w_ready_i),
      .w_o           (axi_w_o),
      .b_valid_i     (axi_b_valid_i),
      .b_ready_o     (axi_b_ready_o),
      .b_i           (axi_b_i),
      .arq_valid_i   (arq_valid),
      .arq_i         (arq),
      .wtab_valid_o  (wtab_valid),
      .wtab_o        (wtab),
      .wq_valid_o    (wq_valid),
      .wq_o          (wq),
      .err_valid_o   (wr_err_valid),
      .err_ready_i   (!rd_err_valid),
      .err_o         (wr_err),
      .wr_beat_o     (wr_beat_o),
      .idle_o        (wr_idle)
  );

  // ERROR PORT
  // A read failure goes out at once because its address sits in a RAM output
  // register, so a write failure waits a cycle when both meet.
  assign axi_err_valid_o = rd_err_valid || wr_err_valid;
  assign axi_err_o = rd_err_valid ? rd_err : wr_err;

  assign idle_o = rd_idle && wr_idle;

  // CHECKS
  `CZ_ASSERT_KNOWN(mst_err_valid_known, axi_err_valid_o)
  `CZ_ASSERT_KNOWN(mst_idle_known, idle_o)
  `CZ_ASSERT(mst_err_resp_failed, axi_err_valid_o |-> axi_err_o.resp != AxiRespOkay)

endmodule
