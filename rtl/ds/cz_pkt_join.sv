// Pairs sample packets with the queue of reserved tile jobs.
module cz_pkt_join
  import cz_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input surface_t surface_i,

    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  tile_job_t job_i,

    input  logic    pkt_valid_i,
    output logic    pkt_ready_o,
    input  packet_t pkt_i,

    output logic     req_valid_o,
    input  logic     req_ready_i,
    output pkt_req_t req_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned OutDepth = 2;

  // JOB QUEUE
  logic job_head_valid;
  logic job_pop;
  tile_job_t job_head;
  logic [$clog2(JobQueueDepth+1)-1:0] job_count;

  cz_fifo #(
      .Width($bits(tile_job_t)),
      .Depth(JobQueueDepth)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(job_valid_i),
      .push_ready_o(job_ready_o),
      .push_data_i (job_i),
      .pop_valid_o (job_head_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job_head),
      .count_o     (job_count)
  );

  // JOIN
  logic out_push_ready;
  logic pkt_take;
  pkt_req_t req_d;

  assign pkt_ready_o = job_head_valid && out_push_ready;
  assign pkt_take = pkt_valid_i && pkt_ready_o;
  assign job_pop = pkt_take && pkt_i.last;

  assign req_d = '{
          req: '{
              is_quad: 1'b0,
              quad_index: '0,
              slot: job_head.slot,
              pkt_slot: pkt_i.pkt_slot,
              ctx: job_head.ctx,
              force_pass: (job_head.answer == HIZ_ACCEPT),
              back_facing: job_head.back_facing,
              use_stencil: job_head.use_stencil,
              coverage: pkt_i.coverage,
              depth: pkt_i.depth,
              tag: pkt_i.tag,
              release_tile: pkt_i.last,
              bubble: 1'b0
          },
          layer: job_head.layer,
          tile_x: job_head.tile_x,
          tile_y: job_head.tile_y
      };

  // OUTPUT REGISTER
  // Two entries, so the packet port sees no combinational path from req_ready_i.
  logic [$clog2(OutDepth+1)-1:0] out_count;

  cz_fifo #(
      .Width($bits(pkt_req_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(pkt_take),
      .push_ready_o(out_push_ready),
      .push_data_i (req_d),
      .pop_valid_o (req_valid_o),
      .pop_ready_i (req_ready_i),
      .pop_data_o  (req_o),
      .count_o     (out_count)
  );

  assign idle_o = (job_count == '0) && (out_count == '0);

  // The surface is only used by the checks
  logic unused_inputs;
  assign unused_inputs = ^surface_i;

  // CHECKS
  `CZ_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o)
  `CZ_ASSERT_HANDSHAKE(pkt_hs, pkt_valid_i, pkt_ready_o, pkt_i)
  `CZ_ASSERT_HANDSHAKE(job_hs, job_valid_i, job_ready_o, job_i)
  `CZ_ASSERT(job_not_rejected, job_valid_i |-> (job_i.answer != HIZ_REJECT))
  `CZ_ASSERT(pkt_slot_in_tile, pkt_take |-> (4'(pkt_i.pkt_slot) < (4'd2 << surface_i.msaa)))
  `CZ_ASSERT_KNOWN(pkt_ready_known, pkt_ready_o)
  `CZ_ASSERT_KNOWN(req_valid_known, req_valid_o)
  `CZ_COVER(job_queue_full, job_valid_i && !job_ready_o)
  `CZ_COVER(packet_waits_for_job, pkt_valid_i && !job_head_valid)
  `CZ_COVER(last_packet_taken, job_pop)

endmodule
