// DDPCM decoder shared by the fill engine and the clear engine.
module cz_tile_decoder
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned FillUserWidth = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill blocks
    input  logic                                           fill_valid_i,
    output logic                                           fill_ready_o,
    input  blk_state_e                                     fill_state_i,
    input  logic       [ BlockSamples-1:0][DepthWidth-1:0] fill_data_i,
    input  logic       [FillUserWidth-1:0]                 fill_user_i,
    output logic                                           fill_out_valid_o,
    input  logic                                           fill_out_ready_i,
    output logic       [ BlockSamples-1:0][DepthWidth-1:0] fill_out_block_o,
    output logic       [FillUserWidth-1:0]                 fill_out_user_o,

    // Clear-engine blocks
    input logic dec_req_valid_i,
    output logic dec_req_ready_o,
    input blk_state_e dec_req_state_i,
    input logic [BlockSamples-1:0][DepthWidth-1:0] dec_req_data_i,
    input dec_tag_t dec_req_tag_i,
    output logic dec_res_valid_o,
    input logic dec_res_ready_i,
    output logic [BlockSamples-1:0][DepthWidth-1:0] dec_res_block_o,
    output depth_t dec_res_min_o,
    output depth_t dec_res_max_o,
    output dec_tag_t dec_res_tag_o,

    // Clear-engine blocks not yet popped
    output logic ext_busy_o
);
  `include "cz_assert.svh"

  localparam int unsigned TagWidth = (FillUserWidth > DecTagWidth) ? FillUserWidth : DecTagWidth;
  localparam int unsigned WaitLimit = 8;
  localparam int unsigned WaitWidth = $clog2(WaitLimit + 1);
  localparam int unsigned CountWidth = $clog2(DecResultDepth + 1);

  typedef logic [BlockSamples-1:0][DepthWidth-1:0] block_t;

  typedef struct packed {
    logic ext;  // block of the clear engine
    logic [TagWidth-1:0] tag;
  } user_t;

  typedef struct packed {
    block_t   block;
    depth_t   min;
    depth_t   max;
    dec_tag_t tag;
  } result_t;

  // ===========================================================================
  // ARBITER
  // ===========================================================================
  // Fills go first, so they keep one block per clock. A fill stage holds at
  // most four blocks and is refilled at two beats per block, so fills never
  // offer more than eight blocks in a row. A clear-engine block passed over
  // WaitLimit times wins the next clock anyway.
  //
  // A clear-engine block enters only with a free place in the result buffer,
  // so its result never stalls the decoder output, and fills never wait for
  // the clear engine to take a result.
  logic in_valid;
  logic in_ready;
  logic ext_turn;
  logic ext_sel;
  logic lock_q;
  logic lock_ext_q;
  blk_state_e in_state;
  block_t in_data;
  user_t in_user;
  logic ext_push;
  logic ext_credit;
  logic ext_first;
  logic [WaitWidth-1:0] wait_q;
  logic [CountWidth-1:0] count_q;

  assign ext_credit = (count_q != CountWidth'(DecResultDepth));
  assign ext_first  = (wait_q == WaitWidth'(WaitLimit));

  // A block offered to a stalled decoder stays offered until it is taken
  always_comb begin
    if (lock_q) ext_turn = lock_ext_q;
    else ext_turn = ext_credit && (!fill_valid_i || ext_first);
  end

  assign ext_sel = ext_turn && dec_req_valid_i;
  assign in_valid = ext_sel || fill_valid_i;
  assign dec_req_ready_o = in_ready && ext_turn;
  assign fill_ready_o = in_ready && !ext_sel;
  assign ext_push = dec_req_valid_i && dec_req_ready_o;

  always_comb begin
    in_user = '0;
    if (ext_sel) begin
      in_state = dec_req_state_i;
      in_data = dec_req_data_i;
      in_user.ext = 1'b1;
      in_user.tag = TagWidth'(dec_req_tag_i);
    end else begin
      in_state = fill_state_i;
      in_data = fill_data_i;
      in_user.tag = TagWidth'(fill_user_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_ext_q <= 1'b0;
      wait_q <= '0;
      count_q <= '0;
    end else begin
      lock_q <= in_valid && !in_ready;
      lock_ext_q <= ext_sel;
      if (ext_push) wait_q <= '0;
      else if (dec_req_valid_i && ext_credit && fill_valid_i && fill_ready_o && !ext_first)
        wait_q <= wait_q + 1'b1;
      count_q <= count_q + CountWidth'(ext_push) - CountWidth'(dec_res_valid_o && dec_res_ready_i);
    end
  end

  assign ext_busy_o = (count_q != '0);

  // ===========================================================================
  // DECODER
  // ===========================================================================
  logic   out_valid;
  logic   out_ready;
  block_t out_block;
  depth_t out_min;
  depth_t out_max;
  user_t  out_user;

  cz_ddpcm_dec #(
      .Side     (TileDim),
      .Width    (DepthWidth),
      .UserWidth($bits(user_t))
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_state_i (in_state),
      .in_data_i  (in_data),
      .in_user_i  (in_user),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_block_o(out_block),
      .out_min_o  (out_min),
      .out_max_o  (out_max),
      .out_user_o (out_user)
  );

  // ===========================================================================
  // RESULTS
  // ===========================================================================
  logic res_push;
  logic res_push_ready;
  result_t res_in;
  result_t res_out;
  // The level is counted from the request side
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountWidth-1:0] res_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill_out_valid_o = out_valid && !out_user.ext;
  assign fill_out_block_o = out_block;
  assign fill_out_user_o = out_user.tag[FillUserWidth-1:0];
  assign res_push = out_valid && out_user.ext;
  assign out_ready = out_user.ext ? res_push_ready : fill_out_ready_i;
  assign res_in = '{
          block: out_block,
          min: out_min,
          max: out_max,
          tag: dec_tag_t'(out_user.tag[DecTagWidth-1:0])
      };

  cz_fifo #(
      .Width($bits(result_t)),
      .Depth(DecResultDepth)
  ) u_result (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(res_push),
      .push_ready_o(res_push_ready),
      .push_data_i (res_in),
      .pop_valid_o (dec_res_valid_o),
      .pop_ready_i (dec_res_ready_i),
      .pop_data_o  (res_out),
      .count_o     (res_count)
  );

  assign dec_res_block_o = res_out.block;
  assign dec_res_min_o   = res_out.min;
  assign dec_res_max_o   = res_out.max;
  assign dec_res_tag_o   = res_out.tag;

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT_HANDSHAKE(dec_req_hs, dec_req_valid_i, dec_req_ready_o, {
                       dec_req_state_i, dec_req_tag_i, dec_req_data_i})
  `CZ_ASSERT_HANDSHAKE(dec_res_hs, dec_res_valid_o, dec_res_ready_i, res_out)
  `CZ_ASSERT_HANDSHAKE(fill_in_hs, fill_valid_i, fill_ready_o, {fill_state_i, fill_user_i})
  `CZ_ASSERT_KNOWN(dec_req_ready_known, dec_req_ready_o)
  `CZ_ASSERT_KNOWN(dec_res_valid_known, dec_res_valid_o)
  `CZ_ASSERT(result_room, res_push |-> res_push_ready)
  `CZ_ASSERT(result_count, count_q <= CountWidth'(DecResultDepth))
  `CZ_ASSERT(one_client, !(ext_push && fill_valid_i && fill_ready_o))
  `CZ_COVER(ext_beside_fill, ext_push && fill_valid_i)
  `CZ_COVER(ext_passed_over, ext_first && dec_req_valid_i)
  `CZ_COVER(ext_result_waits, dec_res_valid_o && !dec_res_ready_i && fill_out_valid_o)

`ifndef SYNTHESIS
  // Shadow of the blocks in the decoder and of the clear engine's results:
  // each leaves exactly once, in request order, to the client that sent it
  localparam int unsigned ShadowDepth = 32;

  user_t shadow_q[ShadowDepth];
  dec_tag_t ext_shadow_q[ShadowDepth];
  int unsigned shadow_in_q, shadow_out_q;
  int unsigned ext_in_q, ext_out_q;
  logic take;
  logic give;
  logic pop;

  assign take = in_valid && in_ready;
  assign give = out_valid && out_ready;
  assign pop  = dec_res_valid_o && dec_res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_in_q <= 0;
      shadow_out_q <= 0;
      ext_in_q <= 0;
      ext_out_q <= 0;
    end else begin
      if (take) begin
        shadow_q[shadow_in_q%ShadowDepth] <= in_user;
        shadow_in_q <= shadow_in_q + 1;
      end
      if (give) shadow_out_q <= shadow_out_q + 1;
      if (ext_push) begin
        ext_shadow_q[ext_in_q%ShadowDepth] <= dec_req_tag_i;
        ext_in_q <= ext_in_q + 1;
      end
      if (pop) ext_out_q <= ext_out_q + 1;
    end
  end

  `CZ_ASSERT(result_expected, give |-> shadow_out_q < shadow_in_q)
  `CZ_ASSERT(result_in_order, give |-> out_user == shadow_q[shadow_out_q%ShadowDepth])
  `CZ_ASSERT(shadow_bound, shadow_in_q - shadow_out_q <= ShadowDepth)
  `CZ_ASSERT(ext_expected, pop |-> ext_out_q < ext_in_q)
  `CZ_ASSERT(ext_in_order, pop |-> dec_res_tag_o == ext_shadow_q[ext_out_q%ShadowDepth])
  `CZ_ASSERT(ext_count, count_q == CountWidth'(ext_in_q - ext_out_q))
`endif

endmodule
