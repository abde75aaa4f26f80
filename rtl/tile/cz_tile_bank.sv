// One tile cache bank with its write buffer, forwarding match and port selection.
module cz_tile_bank
  import cz_pkg::*;
  import cz_tile_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       rd_i,           // datapath read of this bank
    input  row_t       rd_row_i,
    output logic       rd_space_o,
    output logic       fw_hit_o,
    output logic       fw_sten_o,
    output bank_word_t fw_depth_o,
    output sten_word_t fw_sten_data_o,

    input logic       wr_i,
    input row_t       wr_row_i,
    input bank_word_t wr_depth_i,
    input sten_word_t wr_sten_i,
    input logic       wr_sten_we_i,

    input  logic gat_req_i,
    input  row_t gat_row_i,
    output logic gat_grant_o,
    output logic gat_rvalid_o,

    input  logic        fdw_req_i,
    input  row_t        fdw_row_i,
    input  slice_mask_t fdw_slices_i,
    input  logic        fdw_sten_we_i,
    input  bank_word_t  fdw_depth_i,
    input  sten_word_t  fdw_sten_i,
    output logic        fdw_grant_o,

    input  logic        cdw_req_i,
    input  row_t        cdw_row_i,
    input  slice_mask_t cdw_slices_i,
    input  logic        cdw_sten_we_i,
    input  depth_t      cdw_value_i,
    input  stencil_t    cdw_sten_value_i,
    output logic        cdw_grant_o,

    output bank_word_t depth_o,
    output sten_word_t sten_o,
    output logic       ce_o,
    output logic       pending_o  // write buffer not empty
);
  `include "cz_assert.svh"

  localparam int unsigned WbDepth = 3;

  typedef struct packed {
    logic valid;
    row_t row;
    logic sten_valid;
    bank_word_t depth;
    sten_word_t sten;
  } wb_entry_t;

  typedef enum logic [1:0] {
    OWN_NONE   = 2'd0,
    OWN_READ   = 2'd1,
    OWN_GATHER = 2'd2
  } owner_e;

  // ===========================================================================
  // WRITE BUFFER
  // ===========================================================================
  wb_entry_t [WbDepth-1:0] wb_d, wb_q;
  logic [1:0] wb_count;
  logic [1:0] wb_kept;  // entries left after this cycle's drain
  logic drain;
  logic wr_merge;
  logic wr_placed;

  assign wb_count = 2'(wb_q[0].valid) + 2'(wb_q[1].valid) + 2'(wb_q[2].valid);
  assign drain = wb_q[0].valid && !rd_i;

  assign wb_kept = wb_count - 2'(drain);

  // Row of a write still buffered after the drain
  assign wr_merge = (wb_q[0].valid && rd_i && (wb_q[0].row == wr_row_i)) ||
      (wb_q[1].valid && (wb_q[1].row == wr_row_i)) || (wb_q[2].valid && (wb_q[2].row == wr_row_i));

  // Reads are held off while the buffer could not absorb one more write
  // without draining, because a read blocks the drain. A write takes an entry
  // unless it merges. The write and the row match enter last, so the match
  // stays off the path of the write valid. The third entry lets a packet's
  // row wait behind the next packet's reads of the same bank.
  assign rd_space_o = (wb_kept <= 2'd1) || ((wb_kept == 2'd2) && (!wr_i || wr_merge));

  always_comb begin
    wb_d = wb_q;
    wr_placed = 1'b0;

    // Pop
    if (drain) begin
      for (int unsigned e = 0; e < WbDepth - 1; e++) begin
        wb_d[e] = wb_q[e+1];
      end
      wb_d[WbDepth-1].valid = 1'b0;
    end

    // Merge
    if (wr_i) begin
      for (int unsigned e = 0; e < WbDepth; e++) begin
        if (!wr_placed && wb_d[e].valid && wb_d[e].row == wr_row_i) begin
          wb_d[e].depth = wr_depth_i;
          if (wr_sten_we_i) begin
            wb_d[e].sten = wr_sten_i;
            wb_d[e].sten_valid = 1'b1;
          end
          wr_placed = 1'b1;
        end
      end
    end

    // Append
    if (wr_i) begin
      for (int unsigned e = 0; e < WbDepth; e++) begin
        if (!wr_placed && !wb_d[e].valid) begin
          wb_d[e].valid = 1'b1;
          wb_d[e].row = wr_row_i;
          wb_d[e].depth = wr_depth_i;
          wb_d[e].sten = wr_sten_i;
          wb_d[e].sten_valid = wr_sten_we_i;
          wr_placed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < WbDepth; e++) begin
        wb_q[e] <= '0;
      end
    end else begin
      wb_q <= wb_d;
    end
  end

  assign pending_o = wb_q[0].valid;

  // ===========================================================================
  // FORWARDING
  // ===========================================================================
  always_comb begin
    fw_hit_o = 1'b0;
    fw_sten_o = 1'b0;
    fw_depth_o = wb_q[0].depth;
    fw_sten_data_o = wb_q[0].sten;
    for (int unsigned e = 0; e < WbDepth; e++) begin
      if (wb_q[e].valid && wb_q[e].row == rd_row_i) begin
        fw_hit_o = 1'b1;
        fw_sten_o = wb_q[e].sten_valid;
        fw_depth_o = wb_q[e].depth;
        fw_sten_data_o = wb_q[e].sten;
      end
    end
  end

  // ===========================================================================
  // PORT SELECTION
  // ===========================================================================
  logic free;

  assign free = !rd_i && !wb_q[0].valid;
  assign gat_grant_o = free && gat_req_i;
  assign fdw_grant_o = free && fdw_req_i && !gat_req_i;
  assign cdw_grant_o = free && cdw_req_i && !gat_req_i && !fdw_req_i;

  // ===========================================================================
  // RAMS
  // ===========================================================================
  logic d_ce, d_we;
  slice_mask_t d_wslice;
  row_t d_addr, s_addr;
  bank_word_t d_wdata;
  logic s_ce, s_we;
  sten_word_t s_wdata;
  owner_e owner_d, owner_q;

  always_comb begin
    d_ce = 1'b0;
    d_we = 1'b0;
    d_wslice = '0;
    d_addr = rd_row_i;
    d_wdata = wb_q[0].depth;
    s_ce = 1'b0;
    s_we = 1'b0;
    s_addr = rd_row_i;
    s_wdata = wb_q[0].sten;
    owner_d = OWN_NONE;

    if (rd_i) begin
      d_ce = 1'b1;
      s_ce = 1'b1;
      owner_d = OWN_READ;
    end else if (drain) begin
      d_ce = 1'b1;
      d_we = 1'b1;
      d_wslice = '1;
      d_addr = wb_q[0].row;
      s_ce = wb_q[0].sten_valid;
      s_we = 1'b1;
      s_addr = wb_q[0].row;
    end else if (gat_grant_o) begin
      d_ce = 1'b1;
      d_addr = gat_row_i;
      s_ce = 1'b1;
      s_addr = gat_row_i;
      owner_d = OWN_GATHER;
    end else if (fdw_grant_o) begin
      d_ce = (fdw_slices_i != '0);
      d_we = 1'b1;
      d_wslice = fdw_slices_i;
      d_addr = fdw_row_i;
      d_wdata = fdw_depth_i;
      s_ce = fdw_sten_we_i;
      s_we = 1'b1;
      s_addr = fdw_row_i;
      s_wdata = fdw_sten_i;
    end else if (cdw_grant_o) begin
      d_ce = (cdw_slices_i != '0);
      d_we = 1'b1;
      d_wslice = cdw_slices_i;
      d_addr = cdw_row_i;
      d_wdata = {PktSamples{cdw_value_i}};
      s_ce = cdw_sten_we_i;
      s_we = 1'b1;
      s_addr = cdw_row_i;
      s_wdata = {PktSamples{cdw_sten_value_i}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OWN_NONE;
    end else begin
      owner_q <= owner_d;
    end
  end

  cz_ram_sp #(
      .Depth     (BankRows),
      .Width     (BankWidth),
      .SliceWidth(SliceWidth)
  ) u_depth (
      .clk_i   (clk_i),
      .ce_i    (d_ce),
      .we_i    (d_we),
      .wslice_i(d_wslice),
      .addr_i  (d_addr),
      .wdata_i (d_wdata),
      .rdata_o (depth_o)
  );

  cz_ram_sp #(
      .Depth     (BankRows),
      .Width     (StencilBankWidth),
      .SliceWidth(StencilBankWidth)
  ) u_sten (
      .clk_i   (clk_i),
      .ce_i    (s_ce),
      .we_i    (s_we),
      .wslice_i(1'b1),
      .addr_i  (s_addr),
      .wdata_i (s_wdata),
      .rdata_o (sten_o)
  );

  assign ce_o = d_ce || s_ce;
  assign gat_rvalid_o = (owner_q == OWN_GATHER);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(wb_no_overflow, wr_i && wb_q[2].valid && !drain |-> wr_merge)
  `CZ_ASSERT(wr_taken, wr_i |-> wr_placed)
  `CZ_ASSERT(wb_ordered_1, wb_q[1].valid |-> wb_q[0].valid)
  `CZ_ASSERT(wb_ordered_2, wb_q[2].valid |-> wb_q[1].valid)
  `CZ_ASSERT(read_leaves_room, rd_i |-> wb_count <= 2'd2)
  `CZ_ASSERT(wb_rows_unique_1, wb_q[1].valid |-> wb_q[0].row != wb_q[1].row)
  `CZ_ASSERT(wb_rows_unique_2,
             wb_q[2].valid |-> (wb_q[0].row != wb_q[2].row) && (wb_q[1].row != wb_q[2].row))
  `CZ_ASSERT(bank_one_user, $onehot0({rd_i, drain, gat_grant_o, fdw_grant_o}))
  `CZ_COVER(write_merged, wr_i && wb_q[0].valid && wb_q[0].row == wr_row_i)
  `CZ_COVER(read_beside_merge, rd_i && wr_i && wr_merge && rd_space_o)
  `CZ_COVER(third_entry_taken, wr_i && !wr_merge && rd_i && wb_count == 2'd2)

endmodule
