// Read data register and forwarding of recent datapath results.
module cz_ds_fwd
  import cz_pkg::*;
#(
    // Results kept after the write stage
    parameter int unsigned HistDepth = TcReadLatency + 2
) (
    input logic clk_i,
    input logic rst_ni,
    input fmt_e fmt_i,

    // Request whose read data arrives this cycle
    input logic     data_valid_i,
    input tc_addr_t data_addr_i,
    input tc_word_t data_i,

    // Request in the forward stage
    input logic     fwd_valid_i,
    input tc_addr_t fwd_addr_i,

    // Request in the test stage
    input logic     test_valid_i,
    input tc_addr_t test_addr_i,
    input logic     test_stencil_i,

    // Request in the write stage, depth in order
    input logic         wb_valid_i,
    input tc_addr_t     wb_addr_i,
    input logic         wb_stencil_i,
    input pkt_depth_t   wb_depth_i,
    input pkt_stencil_t wb_stencil_data_i,

    // Stored word of the request in the forward stage, depth in order
    output pkt_depth_t   depth_o,
    output pkt_stencil_t stencil_o,

    // Take the word from the write stage in the test stage next cycle
    output logic test_fwd_depth_o,
    output logic test_fwd_stencil_o
);
  `include "cz_assert.svh"

  // Source 0 is the write stage, source k the result written k cycles ago.
  localparam int unsigned NumSources = HistDepth + 1;

  typedef struct packed {
    tc_addr_t addr;
    logic stencil;
  } hist_tag_t;

  // HISTORY
  logic [HistDepth:1] hist_valid_q;
  hist_tag_t [HistDepth:1] hist_tag_q;
  pkt_depth_t [HistDepth:1] hist_depth_q;
  pkt_stencil_t [HistDepth:1] hist_stencil_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[HistDepth-1:1], wb_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_valid_i) begin
      hist_tag_q[1]     <= '{addr: wb_addr_i, stencil: wb_stencil_i};
      hist_depth_q[1]   <= wb_depth_i;
      hist_stencil_q[1] <= wb_stencil_data_i;
    end
    for (int k = 2; k <= HistDepth; k++) begin
      if (hist_valid_q[k-1]) begin
        hist_tag_q[k]     <= hist_tag_q[k-1];
        hist_depth_q[k]   <= hist_depth_q[k-1];
        hist_stencil_q[k] <= hist_stencil_q[k-1];
      end
    end
  end

  // SOURCE SELECT
  // Matched one cycle early against the stages that become the sources, so
  // the forward stage only muxes. The youngest match wins.
  logic [NumSources-1:0] next_valid;
  hist_tag_t [NumSources-1:0] next_tag;
  logic [NumSources-1:0] depth_match;
  logic [NumSources-1:0] stencil_match;
  logic [NumSources-1:0] depth_sel_d, depth_sel_q;
  logic [NumSources-1:0] stencil_sel_d, stencil_sel_q;

  always_comb begin
    next_valid[0] = test_valid_i;
    next_tag[0]   = '{addr: test_addr_i, stencil: test_stencil_i};
    next_valid[1] = wb_valid_i;
    next_tag[1]   = '{addr: wb_addr_i, stencil: wb_stencil_i};
    for (int k = 2; k < NumSources; k++) begin
      next_valid[k] = hist_valid_q[k-1];
      next_tag[k]   = hist_tag_q[k-1];
    end

    for (int k = 0; k < NumSources; k++) begin
      depth_match[k]   = data_valid_i && next_valid[k] && (next_tag[k].addr == data_addr_i);
      stencil_match[k] = depth_match[k] && next_tag[k].stencil;
    end

    depth_sel_d   = depth_match & ~(depth_match - 1'b1);
    stencil_sel_d = stencil_match & ~(stencil_match - 1'b1);
  end

  logic test_fwd_depth_d, test_fwd_depth_q;
  logic test_fwd_stencil_d, test_fwd_stencil_q;

  assign test_fwd_depth_d   = fwd_valid_i && test_valid_i && (fwd_addr_i == test_addr_i);
  assign test_fwd_stencil_d = test_fwd_depth_d && test_stencil_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_sel_q        <= '0;
      stencil_sel_q      <= '0;
      test_fwd_depth_q   <= 1'b0;
      test_fwd_stencil_q <= 1'b0;
    end else begin
      depth_sel_q        <= depth_sel_d;
      stencil_sel_q      <= stencil_sel_d;
      test_fwd_depth_q   <= test_fwd_depth_d;
      test_fwd_stencil_q <= test_fwd_stencil_d;
    end
  end

  assign test_fwd_depth_o   = test_fwd_depth_q;
  assign test_fwd_stencil_o = test_fwd_stencil_q;

  // READ DATA REGISTER
  tc_word_t data_q;

  always_ff @(posedge clk_i) begin
    if (data_valid_i) data_q <= data_i;
  end

  // FORWARD MUX
  pkt_depth_t   [NumSources-1:0] source_depth;
  pkt_stencil_t [NumSources-1:0] source_stencil;

  always_comb begin
    source_depth[0]   = wb_depth_i;
    source_stencil[0] = wb_stencil_data_i;
    for (int k = 1; k < NumSources; k++) begin
      source_depth[k]   = hist_depth_q[k];
      source_stencil[k] = hist_stencil_q[k];
    end

    if (depth_sel_q == '0) begin
      for (int i = 0; i < PktSamples; i++) depth_o[i] = depth_order(data_q.depth[i], fmt_i);
    end else begin
      depth_o = '0;
      for (int k = 0; k < NumSources; k++) begin
        if (depth_sel_q[k]) depth_o = depth_o | source_depth[k];
      end
    end

    if (stencil_sel_q == '0) begin
      stencil_o = data_q.stencil;
    end else begin
      stencil_o = '0;
      for (int k = 0; k < NumSources; k++) begin
        if (stencil_sel_q[k]) stencil_o = stencil_o | source_stencil[k];
      end
    end
  end

  // CHECKS
  `CZ_ASSERT(fwd_depth_sel_onehot, $onehot0(depth_sel_q))
  `CZ_ASSERT(fwd_stencil_sel_onehot, $onehot0(stencil_sel_q))
  `CZ_ASSERT(fwd_stencil_needs_depth, (stencil_sel_q != '0) |-> (depth_sel_q != '0))
  `CZ_ASSERT(fwd_test_source_valid, test_fwd_depth_q |-> wb_valid_i)
  `CZ_ASSERT_INIT(fwd_hist_depth, HistDepth >= 2)
  `CZ_COVER(fwd_from_history, fwd_valid_i && (depth_sel_q[NumSources-1:1] != '0))
  `CZ_COVER(fwd_from_oldest, fwd_valid_i && depth_sel_q[NumSources-1])
  `CZ_COVER(fwd_back_to_back, test_fwd_depth_d)

endmodule
