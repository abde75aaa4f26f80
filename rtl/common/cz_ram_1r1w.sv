// Register file with one read and one write port and one cycle of read latency.
module cz_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);
  `include "cz_assert.svh"

  // ===========================================================================
  // ASAP7 MACROS
  // ===========================================================================
  // An array of at least MinMacroBits bits and MinMacroDepth words becomes a
  // tiling of register-file macros. cz_fifo applies the same rule to decide
  // which FIFOs keep their words here, so the two must change together.
`ifdef CZ_ASAP7_MACROS
  localparam int unsigned MinMacroBits = 1024;
  localparam int unsigned MinMacroDepth = 16;
  localparam bit UseMacro = (Depth * Width >= MinMacroBits) && (Depth >= MinMacroDepth);

  // Tile shape
  localparam int unsigned TileDepth = (Depth <= 32) ? 32 : ((Depth <= 64) ? 64 : 128);
  localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
  localparam int unsigned RowWidth = $clog2(TileDepth);
  localparam int unsigned NumBanks = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned NumSlices = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PadWidth = NumSlices * TileWidth;

  if (UseMacro) begin : g_macro
    typedef logic [RowWidth-1:0] row_t;
    typedef logic [PadWidth-1:0] word_t;

    row_t rrow;
    row_t wrow;
    word_t wdata_pad;
    word_t rdata_pad;
    word_t [NumBanks-1:0] bank_rdata;
    logic [NumBanks-1:0] bank_re;
    logic [NumBanks-1:0] bank_we;

    // Unused write bits are tied low
    assign rrow = row_t'(raddr_i);
    assign wrow = row_t'(waddr_i);
    assign wdata_pad = word_t'(wdata_i);

    // BANK SELECT
    if (NumBanks == 1) begin : g_one_bank
      assign bank_re   = re_i;
      assign bank_we   = we_i;
      assign rdata_pad = bank_rdata[0];
    end else begin : g_banks
      localparam int unsigned BankWidth = $clog2(NumBanks);

      logic [BankWidth-1:0] rbank;
      logic [BankWidth-1:0] wbank;
      logic [BankWidth-1:0] rbank_q;

      assign rbank = BankWidth'(raddr_i >> RowWidth);
      assign wbank = BankWidth'(waddr_i >> RowWidth);

      for (genvar b = 0; b < NumBanks; b++) begin : g_bank_enable
        assign bank_re[b] = re_i && (32'(rbank) == b);
        assign bank_we[b] = we_i && (32'(wbank) == b);
      end

      // The bank register has no reset. It changes only on a read, like the
      // macro outputs it selects, and the output is undefined before the first
      // read in the flop model too.
      always_ff @(posedge clk_i) begin
        if (re_i) rbank_q <= rbank;
      end

      assign rdata_pad = bank_rdata[rbank_q];
    end

    // TILES
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      for (genvar s = 0; s < NumSlices; s++) begin : g_slice
        if (TileDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_ram (
              .rclk     (clk_i),
              .ren_in   (bank_re[b]),
              .raddr_in (rrow),
              .rdata_out(bank_rdata[b][s*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_we[b]),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[s*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_ram (
              .rclk     (clk_i),
              .ren_in   (bank_re[b]),
              .raddr_in (rrow),
              .rdata_out(bank_rdata[b][s*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_we[b]),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[s*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_ram (
              .rclk     (clk_i),
              .ren_in   (bank_re[b]),
              .raddr_in (rrow),
              .rdata_out(bank_rdata[b][s*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_we[b]),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[s*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

    assign rdata_o = rdata_pad[Width-1:0];

    // Read bits past Width are left unconnected
    if (PadWidth > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_pad[PadWidth-1:Width];
    end
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ===========================================================================
  // FLOP MODEL
  // ===========================================================================
  if (!UseMacro) begin : g_flop
    logic [Width-1:0] array_q [Depth];
    logic [Width-1:0] rdata_q;

    // A read of the address written in the same cycle returns the old data.
    always_ff @(posedge clk_i) begin
      if (we_i) array_q[waddr_i] <= wdata_i;
      if (re_i) rdata_q <= array_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

  `CZ_ASSERT_CR(ram_1r1w_ctrl_known, !$isunknown({re_i, we_i}), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_1r1w_raddr_known, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_1r1w_waddr_known, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_1r1w_raddr_range, re_i |-> 32'(raddr_i) < Depth, clk_i, 1'b1)
  `CZ_ASSERT_CR(ram_1r1w_waddr_range, we_i |-> 32'(waddr_i) < Depth, clk_i, 1'b1)

endmodule
