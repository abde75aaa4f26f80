// Tile cache bank array with the shared read and write stages around eight banks.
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
  // WRITE ROUTING
  // ===========================================================================
  bank_mask_t wr_hit;
  bank_t wr_bank;
  row_t wr_row;
  bank_t rd_bank;
  bank_mask_t bank_space;

  assign wr_bank = word_bank(msaa_i, wr_addr_i);
  assign wr_row  = slot_row(msaa_i, wr_addr_i.slot);

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      wr_hit[b] = wr_valid_i && (wr_bank == bank_t'(b));
    end
  end

  assign rd_bank = word_bank(msaa_i, rd_addr_i);
  assign rd_space_o = bank_space[rd_bank];

  // ===========================================================================
  // BANKS
  // ===========================================================================
  bank_mask_t bank_fw_hit, bank_fw_sten, bank_pending;
  bank_word_t [NumBanks-1:0] bank_fw_depth, d_rdata;
  sten_word_t [NumBanks-1:0] bank_fw_sten_data, s_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    cz_tile_bank u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rd_i            (dp_read[b]),
        .rd_row_i        (rq_row_q),
        .rd_space_o      (bank_space[b]),
        .fw_hit_o        (bank_fw_hit[b]),
        .fw_sten_o       (bank_fw_sten[b]),
        .fw_depth_o      (bank_fw_depth[b]),
        .fw_sten_data_o  (bank_fw_sten_data[b]),
        .wr_i            (wr_hit[b]),
        .wr_row_i        (wr_row),
        .wr_depth_i      (wr_phys),
        .wr_sten_i       (wr_data_i.stencil),
        .wr_sten_we_i    (wr_stencil_i),
        .gat_req_i       (gat_req_i[b]),
        .gat_row_i       (gat_row_i),
        .gat_grant_o     (gat_grant_o[b]),
        .gat_rvalid_o    (gat_rvalid_o[b]),
        .fdw_req_i       (fdw_req_i[b]),
        .fdw_row_i       (fdw_row_i),
        .fdw_slices_i    (fdw_slices_i),
        .fdw_sten_we_i   (fdw_sten_we_i),
        .fdw_depth_i     (fdw_depth_i[b]),
        .fdw_sten_i      (fdw_sten_i[b]),
        .fdw_grant_o     (fdw_grant_o[b]),
        .cdw_req_i       (cdw_req_i[b]),
        .cdw_row_i       (cdw_row_i),
        .cdw_slices_i    (cdw_slices_i),
        .cdw_sten_we_i   (cdw_sten_we_i),
        .cdw_value_i     (cdw_value_i),
        .cdw_sten_value_i(cdw_sten_value_i),
        .cdw_grant_o     (cdw_grant_o[b]),
        .depth_o         (d_rdata[b]),
        .sten_o          (s_rdata[b]),
        .ce_o            (bank_ce_o[b]),
        .pending_o       (bank_pending[b])
    );
  end

  assign gat_depth_o = d_rdata;
  assign gat_sten_o  = s_rdata;

  // ===========================================================================
  // FORWARDING
  // ===========================================================================
  logic fw_valid_d, fw_valid_q;
  logic fw_depth_d, fw_depth_q;
  logic fw_sten_d, fw_sten_q;
  bank_t fw_bank_q;
  bank_word_t fw_data_d, fw_data_q;
  sten_word_t fw_sten_data_d, fw_sten_data_q;

  assign fw_valid_d = rq_valid_q;
  assign fw_depth_d = bank_fw_hit[rq_bank_q];
  assign fw_sten_d = bank_fw_sten[rq_bank_q];
  assign fw_data_d = bank_fw_depth[rq_bank_q];
  assign fw_sten_data_d = bank_fw_sten_data[rq_bank_q];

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

  assign idle_o = !rq_valid_q && !fw_valid_q && !out_valid_q && (bank_pending == '0);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(read_known, rd_accept_i |-> !$isunknown(rd_addr_i))
  `CZ_ASSERT(write_known, wr_valid_i |-> !$isunknown(wr_addr_i))
  `CZ_ASSERT_KNOWN(rd_data_valid_known, rd_data_valid_o)
  `CZ_ASSERT_KNOWN(bank_ce_known, bank_ce_o)
  `CZ_COVER(read_forwarded, fw_valid_q && fw_depth_q)

endmodule
