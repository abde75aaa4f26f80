// Ordering scoreboard internal types and sizes.
package cz_sb_pkg;
  import cz_pkg::*;

  // ===========================================================================
  // SIZES
  // ===========================================================================
  localparam int unsigned QuadIdxWidth = 3;
  localparam int unsigned PktSlotWidth = 3;
  localparam int unsigned KeyWidth = SlotWidth + PktSlotWidth;  // 11
  localparam int unsigned NumVisitRecords = 256;  // one per outstanding quad
  localparam int unsigned VisitCountWidth = 5;  // up to 16 quads per visit
  localparam int unsigned ShReqDepth = 4;
  localparam int unsigned RelQueueDepth = 4;
  localparam int unsigned SeqWidth = 4;  // release order counters of the merge
  localparam int unsigned ChainPassLimit = 4;  // chain releases past a waiting ready head

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [QuadIdxWidth-1:0] quad_idx_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [MaxQuadsPerPkt-1:0] quad_mask_t;

  // ===========================================================================
  // RAM WORDS
  // ===========================================================================
  // Written in stage W, read at release
  typedef struct packed {
    pkt_tag_t tag;
    quad_idx_t quad_index;
    slot_t slot;
    logic [PktSlotWidth-1:0] pkt_slot;
    ctx_t ctx;
    logic force_pass;
    logic back_facing;
    logic use_stencil;
    logic [QuadSamples-1:0] coverage;  // request coverage
  } sb_payload_t;

  // Written at the shader return, read at release
  typedef struct packed {
    logic [QuadSamples-1:0] coverage;
    quad_depth_t depth;
  } sb_ret_word_t;

  // Release queue entry
  typedef struct packed {
    sb_payload_t payload;
    sb_ret_word_t ret;
    logic release_tile;
  } sb_release_t;

  // Early queue entry
  typedef struct packed {
    ds_req_t req;
    seq_t rl;  // releases that leave ahead of this packet
  } sb_early_t;

  // ===========================================================================
  // HELPERS
  // ===========================================================================
  function automatic key_t key_of(slot_t slot, logic [PktSlotWidth-1:0] pkt_slot);
    return {slot, pkt_slot};
  endfunction

  // Quads of a packet with a covered lane
  function automatic quad_mask_t covered_quads(smask_t coverage, msaa_e msaa);
    quad_mask_t quads;
    quads = '0;
    for (int q = 0; q < MaxQuadsPerPkt; q++) begin
      case (msaa)
        MSAA_1X: quads[q] = |coverage[4*q+:4];
        MSAA_2X: if (q < 4) quads[q] = |coverage[8*q+:8];
        default: if (q < 2) quads[q] = |coverage[16*q+:16];
      endcase
    end
    return quads;
  endfunction

  // Lane lies in quad q
  function automatic bit lane_in_quad(int unsigned lane, quad_idx_t quad, msaa_e msaa);
    case (msaa)
      MSAA_1X: return (lane / 4) == 32'(quad);
      MSAA_2X: return (lane / 8) == 32'(quad);
      default: return (lane / 16) == 32'(quad);
    endcase
  endfunction

  // Element of a lane inside its quad
  function automatic int unsigned lane_element(int unsigned lane, msaa_e msaa);
    case (msaa)
      MSAA_1X: return lane % 4;
      MSAA_2X: return lane % 8;
      default: return lane % 16;
    endcase
  endfunction

endpackage
