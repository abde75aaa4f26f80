// AXI manager at reduced table sizes between free streams and a free AXI subordinate.
module cz_axi_mst_formal
  import cz_pkg::*;
#(
    parameter int unsigned MaxReads  = 2,
    parameter int unsigned MaxWrites = 2,
    parameter int unsigned Group     = 0,
    parameter int unsigned PageBits  = 1,     // request addresses in the lowest 2^PageBits pages
    parameter int unsigned LineBits  = 6,     // and in the lowest 2^LineBits lines of a page
    parameter int unsigned DataBits  = AxiDataWidth,  // data bits that are free, the rest zero
    parameter bit          ZeroData  = 1'b0,  // data and strobes held at zero
    parameter int unsigned Streams   = 4,     // streams that send requests
    parameter int unsigned MaxLen    = 15     // largest request length field
) (
    input logic                        clk_i,
    input logic       [NumStreams-1:0] rd_req_valid_i,
    input mem_req_t   [NumStreams-1:0] rd_req_i,
    input logic       [NumStreams-1:0] rd_ready_i,
    input logic       [NumStreams-1:0] wr_req_valid_i,
    input mem_req_t   [NumStreams-1:0] wr_req_i,
    input logic       [NumStreams-1:0] wr_valid_i,
    input mem_wdata_t [NumStreams-1:0] wr_i,
    input logic       [NumStreams-1:0] wr_rsp_ready_i,
    input logic                        axi_ar_ready_i,
    input logic                        axi_r_valid_i,
    input axi_r_t                      axi_r_i,
    input logic                        axi_aw_ready_i,
    input logic                        axi_w_ready_i,
    input logic                        axi_b_valid_i,
    input axi_b_t                      axi_b_i,
    input logic                        pick_write_i,
    input logic                        pick_read_i,
    input logic                        pick_aw_i,
    input logic                        pick_r_i,
    input logic       [           3:0] pick_beat_i,
    input logic       [           4:0] pick_lane_i
);

  logic rst_ni;
  logic init_q = 1'b1;

  logic [NumStreams-1:0] rd_req_ready, rd_valid, wr_req_ready, wr_ready, wr_rsp_valid;
  mem_rdata_t [NumStreams-1:0] rd;
  mem_wrsp_t  [NumStreams-1:0] wr_rsp;
  logic axi_ar_valid, axi_r_ready, axi_aw_valid, axi_w_valid, axi_b_ready;
  axi_ax_t axi_ar, axi_aw;
  axi_w_t axi_w;
  logic unused_err_valid;
  axi_err_t unused_err;
  logic [NumStreams-1:0] unused_rd_beat, unused_wr_beat;
  logic idle;

  // Field masks of the reduced configuration
  localparam addr_t PageMask = addr_t'((64'd1 << (12 + PageBits)) - 1) & ~addr_t'(12'hfff);
  localparam addr_t LineMask = addr_t'((64'd1 << (6 + LineBits)) - 1) & ~addr_t'(5'h1f);
  localparam logic [7:0] LenMask = 8'((1 << $clog2(MaxLen + 1)) - 1);
  localparam logic [AxiDataWidth-1:0] DataMask = ZeroData ? '0
      : {AxiDataWidth{1'b1}} >> (AxiDataWidth - DataBits);
  localparam logic [NumStreams-1:0] StreamMask = NumStreams'((1 << Streams) - 1);

  logic [NumStreams-1:0] rd_req_valid, wr_req_valid;
  mem_req_t [NumStreams-1:0] rd_req, wr_req;
  mem_wdata_t [NumStreams-1:0] wr;
  axi_r_t axi_r;
  axi_b_t axi_b;

  // Reset is held for the first cycle only
  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // Reduced address range, stream count, lengths and data. The bits outside
  // the configuration are tied to zero rather than assumed zero, so they fold
  // into constants before the solver sees them.
  always_comb begin
    rd_req_valid = rd_req_valid_i & StreamMask;
    wr_req_valid = wr_req_valid_i & StreamMask;
    for (int s = 0; s < NumStreams; s++) begin
      rd_req[s].addr = rd_req_i[s].addr & (PageMask | LineMask);
      rd_req[s].len = rd_req_i[s].len & LenMask;
      wr_req[s].addr = wr_req_i[s].addr & (PageMask | LineMask);
      wr_req[s].len = wr_req_i[s].len & LenMask;
      wr[s] = wr_i[s];
      wr[s].data = wr_i[s].data & DataMask;
      if (ZeroData) wr[s].strb = '0;
    end
    axi_r = axi_r_i;
    axi_r.id = AxiIdWidth'(axi_r_i.id[1:0]);
    axi_r.data = axi_r_i.data & DataMask;
    axi_b = axi_b_i;
    axi_b.id = AxiIdWidth'(axi_b_i.id[1:0]);
  end

  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        assume (rd_req[s].len <= 8'(MaxLen) && wr_req[s].len <= 8'(MaxLen));
      end
    end
  end

  cz_axi_mst #(
      .MaxReads (MaxReads),
      .MaxWrites(MaxWrites)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready_i),
      .rd_o           (rd),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_o     (wr_ready),
      .wr_i           (wr),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_ready_i (wr_rsp_ready_i),
      .wr_rsp_o       (wr_rsp),
      .axi_ar_valid_o (axi_ar_valid),
      .axi_ar_ready_i (axi_ar_ready_i),
      .axi_ar_o       (axi_ar),
      .axi_r_valid_i  (axi_r_valid_i),
      .axi_r_ready_o  (axi_r_ready),
      .axi_r_i        (axi_r),
      .axi_aw_valid_o (axi_aw_valid),
      .axi_aw_ready_i (axi_aw_ready_i),
      .axi_aw_o       (axi_aw),
      .axi_w_valid_o  (axi_w_valid),
      .axi_w_ready_i  (axi_w_ready_i),
      .axi_w_o        (axi_w),
      .axi_b_valid_i  (axi_b_valid_i),
      .axi_b_ready_o  (axi_b_ready),
      .axi_b_i        (axi_b),
      .axi_err_valid_o(unused_err_valid),
      .axi_err_o      (unused_err),
      .rd_beat_o      (unused_rd_beat),
      .wr_beat_o      (unused_wr_beat),
      .idle_o         (idle)
  );

  cz_axi_mst_check #(
      .MaxReads  (MaxReads),
      .MaxWrites (MaxWrites),
      .Formal    (1'b1),
      .Group     (Group),
      .CountWidth(8)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready_i),
      .rd_o          (rd),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i      (wr_req),
      .wr_valid_i    (wr_valid_i),
      .wr_ready_o    (wr_ready),
      .wr_i          (wr),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_ready_i(wr_rsp_ready_i),
      .wr_rsp_o      (wr_rsp),
      .axi_ar_valid_o(axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_ar_o      (axi_ar),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_ready_o (axi_r_ready),
      .axi_r_i       (axi_r),
      .axi_aw_valid_o(axi_aw_valid),
      .axi_aw_ready_i(axi_aw_ready_i),
      .axi_aw_o      (axi_aw),
      .axi_w_valid_o (axi_w_valid),
      .axi_w_ready_i (axi_w_ready_i),
      .axi_w_o       (axi_w),
      .axi_b_valid_i (axi_b_valid_i),
      .axi_b_ready_o (axi_b_ready),
      .axi_b_i       (axi_b),
      .idle_o        (idle),
      .pick_write_i  (pick_write_i),
      .pick_read_i   (pick_read_i),
      .pick_aw_i     (pick_aw_i),
      .pick_r_i      (pick_r_i),
      .pick_beat_i   (pick_beat_i),
      .pick_lane_i   (pick_lane_i)
  );

endmodule
