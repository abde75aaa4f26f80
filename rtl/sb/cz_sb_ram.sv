// Tag-indexed RAM built from 128 x 64 register-file tiles.
module cz_sb_ram #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);
  `include "cz_assert.svh"

  localparam int unsigned MaxTileDepth = 128;
  localparam int unsigned TileDepth = (Depth < 2 * MaxTileDepth) ? Depth / 2 : MaxTileDepth;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned NumBanks = Depth / TileDepth;
  localparam int unsigned NumSlices = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PadWidth = NumSlices * TileWidth;
  localparam int unsigned RowWidth = $clog2(TileDepth);
  localparam int unsigned BankWidth = (NumBanks > 1) ? $clog2(NumBanks) : 1;

  typedef logic [PadWidth-1:0] word_t;

  word_t wdata_pad;
  word_t [NumBanks-1:0] bank_rdata;
  logic [BankWidth-1:0] rbank_q;

  assign wdata_pad = word_t'(wdata_i);

  // TILES
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic bank_re;
    logic bank_we;

    assign bank_re = re_i && (32'(raddr_i >> RowWidth) == b);
    assign bank_we = we_i && (32'(waddr_i >> RowWidth) == b);

    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      cz_ram_1r1w #(
          .Depth(TileDepth),
          .Width(TileWidth)
      ) u_tile (
          .clk_i  (clk_i),
          .re_i   (bank_re),
          .raddr_i(raddr_i[RowWidth-1:0]),
          .rdata_o(bank_rdata[b][s*TileWidth+:TileWidth]),
          .we_i   (bank_we),
          .waddr_i(waddr_i[RowWidth-1:0]),
          .wdata_i(wdata_pad[s*TileWidth+:TileWidth])
      );
    end
  end

  // READ BANK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rbank_q <= '0;
    else if (re_i) rbank_q <= BankWidth'(raddr_i >> RowWidth);
  end

  word_t rdata_pad;
  assign rdata_pad = bank_rdata[rbank_q];
  assign rdata_o   = rdata_pad[Width-1:0];

  if (PadWidth > Width) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata_pad[PadWidth-1:Width];
  end

  // CHECKS
  `CZ_ASSERT_INIT(ram_depth_tiles, (Depth % TileDepth == 0) && (NumBanks > 1))
  `CZ_ASSERT(ram_raddr_range, re_i |-> 32'(raddr_i) < Depth)
  `CZ_ASSERT(ram_waddr_range, we_i |-> 32'(waddr_i) < Depth)

endmodule
