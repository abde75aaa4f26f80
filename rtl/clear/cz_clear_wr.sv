// Write engine of the clear stream: requests, pattern data beats and responses.
module cz_clear_wr
  import cz_pkg::*;
  import cz_clear_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  wr_cmd_t cmd_i,

    output logic       mem_wr_req_valid_o,
    input  logic       mem_wr_req_ready_i,
    output mem_req_t   mem_wr_req_o,
    output logic       mem_wr_valid_o,
    input  logic       mem_wr_ready_i,
    output mem_wdata_t mem_wr_o,
    input  logic       mem_wr_rsp_valid_i,
    output logic       mem_wr_rsp_ready_o,
    input  mem_wrsp_t  mem_wr_rsp_i,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned JobDepth = 4;
  localparam int unsigned OutstandingWidth = 8;

  logic cmd_head_valid;
  wr_cmd_t cmd_head;
  logic job_push_ready;
  logic job_valid;
  wr_job_t job_push, job_head;
  logic req_fire;
  logic beat_fire;
  logic [BurstCountBits-1:0] beat_d, beat_q;
  logic beat_last;
  logic [OutstandingWidth-1:0] outstanding_d, outstanding_q;
  logic outstanding_full;
  // FIFO fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(3)-1:0] cmd_count;
  logic [$clog2(JobDepth+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUESTS
  cz_fifo #(
      .Width($bits(wr_cmd_t)),
      .Depth(2)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(cmd_valid_i),
      .push_ready_o(cmd_ready_o),
      .push_data_i (cmd_i),
      .pop_valid_o (cmd_head_valid),
      .pop_ready_i (req_fire),
      .pop_data_o  (cmd_head),
      .count_o     (cmd_count)
  );

  assign outstanding_full = (outstanding_q == '1);
  assign mem_wr_req_valid_o = cmd_head_valid && job_push_ready && !outstanding_full;
  assign mem_wr_req_o = cmd_head.req;
  assign req_fire = mem_wr_req_valid_o && mem_wr_req_ready_i;

  assign job_push.data = cmd_head.data;
  assign job_push.beats = BurstCountBits'(cmd_head.req.len[3:0]) + 1'b1;
  assign job_push.last_strb = cmd_head.last_strb;

  // DATA BEATS
  cz_fifo #(
      .Width($bits(wr_job_t)),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(req_fire),
      .push_ready_o(job_push_ready),
      .push_data_i (job_push),
      .pop_valid_o (job_valid),
      .pop_ready_i (beat_fire && beat_last),
      .pop_data_o  (job_head),
      .count_o     (job_count)
  );

  assign beat_last = (beat_q == job_head.beats - 1'b1);
  assign beat_fire = mem_wr_valid_o && mem_wr_ready_i;
  assign beat_d = !beat_fire ? beat_q : (beat_last ? '0 : beat_q + 1'b1);

  always_comb begin
    mem_wr_o.data = beat_q[0] ? job_head.data[AxiDataWidth+:AxiDataWidth] :
        job_head.data[AxiDataWidth-1:0];
    mem_wr_o.strb = beat_last ? job_head.last_strb : '1;
    mem_wr_o.last = beat_last;
  end
  assign mem_wr_valid_o = job_valid;

  // RESPONSES
  // Failed writes are reported by the AXI manager, so the error bit is dropped.
  assign mem_wr_rsp_ready_o = 1'b1;
  assign outstanding_d = outstanding_q + OutstandingWidth'(req_fire)
      - OutstandingWidth'(mem_wr_rsp_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      outstanding_q <= '0;
    end else begin
      beat_q <= beat_d;
      outstanding_q <= outstanding_d;
    end
  end

  assign idle_o = !cmd_head_valid && !job_valid && (outstanding_q == '0);

  // CHECKS
  /* verilator lint_off UNUSEDSIGNAL */
  mem_wrsp_t rsp_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_unused = mem_wr_rsp_i;

  `CZ_ASSERT_HANDSHAKE(clr_wr_req, mem_wr_req_valid_o, mem_wr_req_ready_i, mem_wr_req_o)
  `CZ_ASSERT_HANDSHAKE(clr_wr_data, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)
  `CZ_ASSERT(clr_wr_rsp_expected, mem_wr_rsp_valid_i |-> outstanding_q != '0)
  `CZ_ASSERT(clr_wr_len, cmd_head_valid |-> cmd_head.req.len < 8'(MaxBurstBeats))
  `CZ_ASSERT_KNOWN(clr_wr_valid_known, {mem_wr_req_valid_o, mem_wr_valid_o})

endmodule
