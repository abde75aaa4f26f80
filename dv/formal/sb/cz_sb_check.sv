// Simulation checker: requests leave each quad position in the arrival order of their packets.
module cz_sb_check
  import cz_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input msaa_e    msaa_i,
    input logic     in_valid_i,
    input logic     in_ready_i,
    input pkt_req_t in_i,
    input logic     out_valid_i,
    input logic     out_ready_i,
    input ds_req_t  out_i
);
  `include "cz_assert.svh"

  localparam int unsigned NumPositions = (1 << SlotWidth) * MaxPktSlots * MaxQuadsPerPkt;

  typedef logic [MaxQuadsPerPkt-1:0] quad_mask_t;

  // Quads of a packet with a covered lane
  function automatic quad_mask_t covered(smask_t coverage);
    quad_mask_t quads;
    quads = '0;
    for (int q = 0; q < MaxQuadsPerPkt; q++) begin
      case (msaa_i)
        MSAA_1X: quads[q] = |coverage[4*q+:4];
        MSAA_2X: if (q < 4) quads[q] = |coverage[8*q+:8];
        default: if (q < 2) quads[q] = |coverage[16*q+:16];
      endcase
    end
    return quads;
  endfunction

  function automatic int position(slot_t slot, logic [2:0] pkt_slot, int quad);
    return (int'(slot) * MaxPktSlots + int'(pkt_slot)) * MaxQuadsPerPkt + quad;
  endfunction

  // ===========================================================================
  // ARRIVAL ORDER
  // ===========================================================================
  // Each position keeps the packet tags of the packets that touch it, oldest first.
  pkt_tag_t order_q[NumPositions][$];
  quad_mask_t in_quads;
  quad_mask_t out_quads;
  logic in_fire;
  logic out_fire;
  logic out_in_order;

  assign in_fire = in_valid_i && in_ready_i;
  assign out_fire = out_valid_i && out_ready_i;
  assign in_quads = covered(in_i.req.coverage);
  assign out_quads = out_i.is_quad ? (quad_mask_t'(1) << out_i.quad_index) : covered(
      out_i.coverage
  );

  // Every position the request touches has this packet first
  always_comb begin
    out_in_order = 1'b1;
    for (int q = 0; q < MaxQuadsPerPkt; q++) begin
      if (out_quads[q]) begin
        if (order_q[position(out_i.slot, out_i.pkt_slot, q)].size() == 0) out_in_order = 1'b0;
        else if (order_q[position(out_i.slot, out_i.pkt_slot, q)][0] != out_i.tag)
          out_in_order = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPositions; p++) order_q[p].delete();
    end else begin
      if (out_fire) begin
        for (int q = 0; q < MaxQuadsPerPkt; q++) begin
          if (out_quads[q] && (order_q[position(out_i.slot, out_i.pkt_slot, q)].size() != 0))
            void'(order_q[position(out_i.slot, out_i.pkt_slot, q)].pop_front());
        end
      end
      if (in_fire) begin
        for (int q = 0; q < MaxQuadsPerPkt; q++) begin
          if (in_quads[q])
            order_q[position(in_i.req.slot, in_i.req.pkt_slot, q)].push_back(in_i.req.tag);
        end
      end
    end
  end

  `CZ_ASSERT(position_order, out_fire |-> out_in_order)

endmodule

// Every scoreboard of a simulation build
bind cz_sb cz_sb_check u_check (
    .clk_i,
    .rst_ni,
    .msaa_i     (surface_i.msaa),
    .in_valid_i,
    .in_ready_i (in_ready_o),
    .in_i,
    .out_valid_i(out_valid_o),
    .out_ready_i,
    .out_i      (out_o)
);
