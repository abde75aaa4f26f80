// Tile cache bank array with write buffers, read forwarding and port arbitration.
module cz_tile_banks
  import cz_pkg::*;
  import cz_tile_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input msaa_e msaa_i,

    input  logic     rd_accept_i,
    input  tc_addr_t rd_addr_i,
    output logic     rd_space_o,
    output logic     rd_data_valid_o,
    output tc_word_t rd_data_o,

    input logic     wr_valid_i,
    input tc_addr_t wr_addr_i,
    input tc_word_t wr_data_i,
    input logic     wr_stencil_i,

    input  bank_mask_t                                      gat_req_i,
    input  row_t                                            gat_row_i,
    output bank_mask_t                                      gat_grant_o,
    output bank_mask_t                                      gat_rvalid_o,
    output logic       [NumBanks-1:0][       BankWidth-1:0] gat_depth_o,
    output logic       [NumBanks-1:0][StencilBankWidth-1:0] gat_sten_o,

    input  bank_mask_t                                       fdw_req_i,
    input  row_t                                             fdw_row_i,
    input  slice_mask_t                                      fdw_slices_i,
    input  logic                                             fdw_sten_we_i,
    input  logic        [NumBanks-1:0][       BankWidth-1:0] fdw_depth_i,
    input  logic        [NumBanks-1:0][StencilBankWidth-1:0] fdw_sten_i,
    output bank_mask_t                                       fdw_grant_o,

    input  bank_mask_t  cdw_req_i,
    input  row_t        cdw_row_i,
    input  slice_mask_t cdw_slices_i,
    input  logic        cdw_sten_we_i,
    input  depth_t      cdw_value_i,
    input  stencil_t    cdw_sten_value_i,
    output bank_mask_t  cdw_grant_o,

    output bank_mask_t bank_ce_o,
    output logic       idle_o
);
  `include "cz_assert.svh"

  localparam int unsigned WbDepth = 2;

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
  // LANE PERMUTATION
  // ===========================================================================
  bank_word_t wr_phys;
  bank_word_t rd_phys;
  pkt_depth_t rd_pkt;

  for (genvar lane = 0; lane < PktSamples; lane++) begin : g_lane
    assign wr_phys[32*lane+:32] = wr_data_i.depth[pkt_lane(msaa_i, 5'(lane))];
    assign rd_pkt[lane] = rd_phys[32*phys_lane(msaa_i, 5'(lane))+:32];
  end

  // ===========================================================================
  // READ REQUEST STAGE
  // ===========================================================================
  logic rq_valid_d, rq_valid_q;
  bank_t rq_bank_d, rq_bank_q;
  row_t rq_row_d, rq_row_q;
  bank_mask_t dp_read;

  assign rq_valid_d = rd_accept_i;
  assign rq_bank_d  = word_bank(msaa_i, rd_addr_i);
  assign rq_row_d   = slot_row(msaa_i, rd_addr_i.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
      rq_bank_q  <= '0;
      rq_row_q   <= '0;
    end else begin
      rq_valid_q <= rq_valid_d;
      rq_bank_q  <= rq_bank_d;
      rq_row_q   <= rq_row_d;
    end
  end

  always_comb begin
    dp_read = '0;
    if (rq_valid_q) dp_read[rq_bank_q] = 1'b1;
  end

  // ===========================================================================
  // WRITE BUFFERS
  // ===========================================================================
  wb_entry_t [NumBanks-1:0][WbDepth-1:0] wb_d, wb_q;
  logic [NumBanks-1:0][1:0] wb_count;
  bank_mask_t drain;
  bank_mask_t wr_hit;
  bank_t wr_bank;
  row_t wr_row;
  bank_t rd_bank;
  logic [1:0] occ_next;

  assign wr_bank = word_bank(msaa_i, wr_addr_i);
  assign wr_row  = slot_row(msaa_i, wr_addr_i.slot);

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      wb_count[b] = 2'(wb_q[b][0].valid) + 2'(wb_q[b][1].valid);
      drain[b] = wb_q[b][0].valid && !dp_read[b];
      wr_hit[b] = wr_valid_i && (wr_bank == bank_t'(b));
    end
  end

  // Reads to a bank are held off while the bank could not absorb one more
  // write without draining, because a read blocks the drain of its bank
  assign rd_bank = word_bank(msaa_i, rd_addr_i);
  assign occ_next = wb_count[rd_bank] - 2'(drain[rd_bank]) + 2'(wr_hit[rd_bank]);
  assign rd_space_o = (occ_next <= 2'd1);

  always_comb begin
    wb_d = wb_q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      // Pop
      if (drain[b]) begin
        wb_d[b][0] = wb_q[b][1];
        wb_d[b][1].valid = 1'b0;
      end

      // Merge or append
      if (wr_hit[b]) begin
        if (wb_d[b][0].valid && wb_d[b][0].row == wr_row) begin
          wb_d[b][0].depth = wr_phys;
          if (wr_stencil_i) begin
            wb_d[b][0].sten = wr_data_i.stencil;
            wb_d[b][0].sten_valid = 1'b1;
          end
        end else if (wb_d[b][1].valid && wb_d[b][1].row == wr_row) begin
          wb_d[b][1].depth = wr_phys;
          if (wr_stencil_i) begin
            wb_d[b][1].sten = wr_data_i.stencil;
            wb_d[b][1].sten_valid = 1'b1;
          end
        end else if (!wb_d[b][0].valid) begin
          wb_d[b][0].valid = 1'b1;
          wb_d[b][0].row = wr_row;
          wb_d[b][0].depth = wr_phys;
          wb_d[b][0].sten = wr_data_i.stencil;
          wb_d[b][0].sten_valid = wr_stencil_i;
        end else begin
          wb_d[b][1].valid = 1'b1;
          wb_d[b][1].row = wr_row;
          wb_d[b][1].depth = wr_phys;
          wb_d[b][1].sten = wr_data_i.stencil;
          wb_d[b][1].sten_valid = wr_stencil_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned e = 0; e < WbDepth; e++) begin
          wb_q[b][e] <= '0;
        end
      end
    end else begin
      wb_q <= wb_d;
    end
  end

  // ===========================================================================
  // FORWARDING
  // ===========================================================================
  logic fw_valid_d, fw_valid_q;
  logic fw_depth_d, fw_depth_q;
  logic fw_sten_d, fw_sten_q;
  bank_t fw_bank_q;
  bank_word_t fw_data_d, fw_data_q;
  sten_word_t fw_sten_data_d, fw_sten_data_q;

  always_comb begin
    fw_valid_d = rq_valid_q;
    fw_depth_d = 1'b0;
    fw_sten_d = 1'b0;
    fw_data_d = wb_q[rq_bank_q][0].depth;
    fw_sten_data_d = wb_q[rq_bank_q][0].sten;
    for (int unsigned e = 0; e < WbDepth; e++) begin
      if (wb_q[rq_bank_q][e].valid && wb_q[rq_bank_q][e].row == rq_row_q) begin
        fw_depth_d = 1'b1;
        fw_sten_d = wb_q[rq_bank_q][e].sten_valid;
        fw_data_d = wb_q[rq_bank_q][e].depth;
        fw_sten_data_d = wb_q[rq_bank_q][e].sten;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_valid_q <= 1'b0;
      fw_depth_q <= 1'b0;
      fw_sten_q  <= 1'b0;
      fw_bank_q  <= '0;
    end else begin
      fw_valid_q <= fw_valid_d;
      fw_depth_q <= fw_depth_d;
      fw_sten_q  <= fw_sten_d;
      fw_bank_q  <= rq_bank_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fw_data_q <= fw_data_d;
    fw_sten_data_q <= fw_sten_data_d;
  end

  // ===========================================================================
  // BANK ARBITRATION
  // ===========================================================================
  bank_mask_t bank_free;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_free[b] = !dp_read[b] && !wb_q[b][0].valid;
    end
  end

  assign gat_grant_o = bank_free & gat_req_i;
  assign fdw_grant_o = bank_free & fdw_req_i & ~gat_req_i;
  assign cdw_grant_o = bank_free & cdw_req_i & ~gat_req_i & ~fdw_req_i;

  // ===========================================================================
  // BANKS
  // ===========================================================================
  logic [NumBanks-1:0] d_ce, d_we;
  slice_mask_t [NumBanks-1:0] d_wslice;
  row_t [NumBanks-1:0] d_addr, s_addr;
  bank_word_t [NumBanks-1:0] d_wdata, d_rdata;
  logic [NumBanks-1:0] s_ce, s_we;
  sten_word_t [NumBanks-1:0] s_wdata, s_rdata;
  owner_e [NumBanks-1:0] owner_d, owner_q;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      d_ce[b] = 1'b0;
      d_we[b] = 1'b0;
      d_wslice[b] = '0;
      d_addr[b] = rq_row_q;
      d_wdata[b] = wb_q[b][0].depth;
      s_ce[b] = 1'b0;
      s_we[b] = 1'b0;
      s_addr[b] = rq_row_q;
      s_wdata[b] = wb_q[b][0].sten;
      owner_d[b] = OWN_NONE;

      if (dp_read[b]) begin
        d_ce[b] = 1'b1;
        s_ce[b] = 1'b1;
        owner_d[b] = OWN_READ;
      end else if (drain[b]) begin
        d_ce[b] = 1'b1;
        d_we[b] = 1'b1;
        d_wslice[b] = '1;
        d_addr[b] = wb_q[b][0].row;
        s_ce[b] = wb_q[b][0].sten_valid;
        s_we[b] = 1'b1;
        s_addr[b] = wb_q[b][0].row;
      end else if (gat_grant_o[b]) begin
        d_ce[b] = 1'b1;
        d_addr[b] = gat_row_i;
        s_ce[b] = 1'b1;
        s_addr[b] = gat_row_i;
        owner_d[b] = OWN_GATHER;
      end else if (fdw_grant_o[b]) begin
        d_ce[b] = (fdw_slices_i != '0);
        d_we[b] = 1'b1;
        d_wslice[b] = fdw_slices_i;
        d_addr[b] = fdw_row_i;
        d_wdata[b] = fdw_depth_i[b];
        s_ce[b] = fdw_sten_we_i;
        s_we[b] = 1'b1;
        s_addr[b] = fdw_row_i;
        s_wdata[b] = fdw_sten_i[b];
      end else if (cdw_grant_o[b]) begin
        d_ce[b] = (cdw_slices_i != '0);
        d_we[b] = 1'b1;
        d_wslice[b] = cdw_slices_i;
        d_addr[b] = cdw_row_i;
        d_wdata[b] = {PktSamples{cdw_value_i}};
        s_ce[b] = cdw_sten_we_i;
        s_we[b] = 1'b1;
        s_addr[b] = cdw_row_i;
        s_wdata[b] = {PktSamples{cdw_sten_value_i}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= {NumBanks{OWN_NONE}};
    end else begin
      owner_q <= owner_d;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    cz_ram_sp #(
        .Depth     (BankRows),
        .Width     (BankWidth),
        .SliceWidth(SliceWidth)
    ) u_depth (
        .clk_i   (clk_i),
        .ce_i    (d_ce[b]),
        .we_i    (d_we[b]),
        .wslice_i(d_wslice[b]),
        .addr_i  (d_addr[b]),
        .wdata_i (d_wdata[b]),
        .rdata_o (d_rdata[b])
    );

    cz_ram_sp #(
        .Depth     (BankRows),
        .Width     (StencilBankWidth),
        .SliceWidth(StencilBankWidth)
    ) u_sten (
        .clk_i   (clk_i),
        .ce_i    (s_ce[b]),
        .we_i    (s_we[b]),
        .wslice_i(1'b1),
        .addr_i  (s_addr[b]),
        .wdata_i (s_wdata[b]),
        .rdata_o (s_rdata[b])
    );

    assign bank_ce_o[b] = d_ce[b] || s_ce[b];
    assign gat_rvalid_o[b] = (owner_q[b] == OWN_GATHER);
  end

  assign gat_depth_o = d_rdata;
  assign gat_sten_o  = s_rdata;

  // ===========================================================================
  // READ DATA
  // ===========================================================================
  logic out_valid_q;
  tc_word_t out_data_d, out_data_q;

  assign rd_phys = fw_depth_q ? fw_data_q : d_rdata[fw_bank_q];

  always_comb begin
    out_data_d.depth   = rd_pkt;
    out_data_d.stencil = fw_sten_q ? fw_sten_data_q : s_rdata[fw_bank_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= fw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_valid_q) out_data_q <= out_data_d;
  end

  assign rd_data_valid_o = out_valid_q;
  assign rd_data_o = out_data_q;

  always_comb begin
    idle_o = !rq_valid_q && !fw_valid_q && !out_valid_q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (wb_q[b][0].valid) idle_o = 1'b0;
    end
  end

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    `CZ_ASSERT(wb_no_overflow,
               wr_hit[b] && wb_q[b][1].valid && !drain[b] |->
               (wb_q[b][0].row == wr_row) || (wb_q[b][1].row == wr_row))
    `CZ_ASSERT(wb_ordered, wb_q[b][1].valid |-> wb_q[b][0].valid)
    `CZ_ASSERT(wb_rows_unique, wb_q[b][1].valid |-> wb_q[b][0].row != wb_q[b][1].row)
    `CZ_ASSERT(bank_one_user, $onehot0({dp_read[b], drain[b], gat_grant_o[b], fdw_grant_o[b]}))
  end
  `CZ_ASSERT(read_known, rd_accept_i |-> !$isunknown(rd_addr_i))
  `CZ_ASSERT(write_known, wr_valid_i |-> !$isunknown(wr_addr_i))
  `CZ_ASSERT_KNOWN(rd_data_valid_known, rd_data_valid_o)
  `CZ_ASSERT_KNOWN(bank_ce_known, bank_ce_o)
  `CZ_COVER(read_forwarded, fw_valid_q && fw_depth_q)
  `CZ_COVER(write_merged, wr_hit[0] && wb_q[0][0].valid && wb_q[0][0].row == wr_row)

endmodule
