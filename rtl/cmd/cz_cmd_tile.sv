// Tile context map and tile index pipeline.
module cz_cmd_tile
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [TileCoordWidth:0] tiles_x_i,
    input logic      [TileCoordWidth:0] tiles_y_i,
    input draw_ctx_t [      NumCtx-1:0] ctx_i,
    input logic      [      NumCtx-1:0] open_i,
    input logic                         quiesce_i,

    // Rasterizer side
    input  logic  tile_valid_i,
    output logic  tile_ready_o,
    input  tile_t tile_i,

    // End-of-draw beat taken
    output logic close_valid_o,
    output ctx_t close_index_o,

    // Toward the metadata cache
    output logic      tile_valid_o,
    input  logic      tile_ready_i,
    output tile_ctx_t tile_o,

    output logic idle_o
);
  `include "cz_assert.svh"

  // Tiles are admitted against credits of the output FIFO, so the port ready
  // never depends on the downstream ready in the same clock.
  localparam int unsigned OutDepth = 8;
  localparam int unsigned CreditWidth = $clog2(OutDepth + 1);
  localparam int unsigned StrideWidth = 2 * (TileCoordWidth + 1);
  localparam int unsigned LayerProductWidth = LayerWidth + StrideWidth;
  localparam int unsigned RowProductWidth = TileCoordWidth + TileCoordWidth + 1;

  logic [NumCtx-1:0] hit;
  logic hit_valid;
  ctx_t hit_index;
  logic take;
  logic out_push;
  logic out_push_ready;
  logic out_pop;
  logic [CreditWidth-1:0] out_count;

  logic [StrideWidth-1:0] stride_d, stride_q;
  logic [CreditWidth-1:0] credit_d, credit_q;

  logic in_valid_d, in_valid_q;
  tile_t in_tile_d, in_tile_q;
  ctx_t in_ctx_d, in_ctx_q;

  logic mul_valid_d, mul_valid_q;
  tile_t mul_tile_d, mul_tile_q;
  ctx_t mul_ctx_d, mul_ctx_q;
  logic [LayerProductWidth-1:0] layer_part_d, layer_part_q;
  logic [RowProductWidth-1:0] row_part_d, row_part_q;

  logic sum_valid_d, sum_valid_q;
  tile_ctx_t sum_d, sum_q;

  // DRAW ID MATCH
  always_comb begin
    hit_valid = 1'b0;
    hit_index = '0;
    for (int c = 0; c < NumCtx; c++) begin
      hit[c] = ctx_i[c].valid && open_i[c] && (ctx_i[c].draw_id == tile_i.draw_id);
      if (hit[c]) begin
        hit_valid = 1'b1;
        hit_index = ctx_t'(c);
      end
    end
  end

  assign tile_ready_o = hit_valid && !quiesce_i && (credit_q != CreditWidth'(OutDepth));
  assign take = tile_valid_i && tile_ready_o;
  assign close_valid_o = take && tile_i.end_of_draw;
  assign close_index_o = hit_index;

  // CREDITS
  assign out_pop = tile_valid_o && tile_ready_i;
  assign credit_d = credit_q + CreditWidth'(take) - CreditWidth'(out_pop);

  // LAYER STRIDE
  assign stride_d = StrideWidth'(tiles_x_i) * StrideWidth'(tiles_y_i);

  // PORT STAGE
  assign in_valid_d = take;
  assign in_tile_d = take ? tile_i : in_tile_q;
  assign in_ctx_d = take ? hit_index : in_ctx_q;

  // MULTIPLY STAGE
  assign mul_valid_d = in_valid_q;
  assign mul_tile_d = in_valid_q ? in_tile_q : mul_tile_q;
  assign mul_ctx_d = in_valid_q ? in_ctx_q : mul_ctx_q;
  assign layer_part_d = in_valid_q ? in_tile_q.layer * stride_q : layer_part_q;
  assign row_part_d = in_valid_q ? in_tile_q.tile_y * tiles_x_i : row_part_q;

  // SUM STAGE
  assign sum_valid_d = mul_valid_q;
  always_comb begin
    sum_d = sum_q;
    if (mul_valid_q) begin
      sum_d.tile = mul_tile_q;
      sum_d.ctx = mul_ctx_q;
      sum_d.tile_index = tile_index_t'(layer_part_q + LayerProductWidth'(row_part_q)
          + LayerProductWidth'(mul_tile_q.tile_x));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stride_q <= '0;
      credit_q <= '0;
      in_valid_q <= 1'b0;
      in_tile_q <= '0;
      in_ctx_q <= '0;
      mul_valid_q <= 1'b0;
      mul_tile_q <= '0;
      mul_ctx_q <= '0;
      layer_part_q <= '0;
      row_part_q <= '0;
      sum_valid_q <= 1'b0;
      sum_q <= '0;
    end else begin
      stride_q <= stride_d;
      credit_q <= credit_d;
      in_valid_q <= in_valid_d;
      in_tile_q <= in_tile_d;
      in_ctx_q <= in_ctx_d;
      mul_valid_q <= mul_valid_d;
      mul_tile_q <= mul_tile_d;
      mul_ctx_q <= mul_ctx_d;
      layer_part_q <= layer_part_d;
      row_part_q <= row_part_d;
      sum_valid_q <= sum_valid_d;
      sum_q <= sum_d;
    end
  end

  // OUTPUT FIFO
  assign out_push = sum_valid_q;

  cz_fifo #(
      .Width($bits(tile_ctx_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i,
      .rst_ni,
      .flush_i(1'b0),
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i(sum_q),
      .pop_valid_o(tile_valid_o),
      .pop_ready_i(tile_ready_i),
      .pop_data_o(tile_o),
      .count_o(out_count)
  );

  assign idle_o = (credit_q == '0);

  // CHECKS
  `CZ_ASSERT(tile_one_hit, tile_valid_i |-> $onehot0(hit))
  `CZ_ASSERT(tile_push_has_room, out_push |-> out_push_ready)
  `CZ_ASSERT(tile_credit_range, credit_q <= CreditWidth'(OutDepth))
  `CZ_ASSERT(tile_credit_covers_fifo, CreditWidth'(out_count) <= credit_q)
  `CZ_ASSERT_HANDSHAKE(tile_out, tile_valid_o, tile_ready_i, tile_o)
  `CZ_ASSERT_KNOWN(tile_ready_known, tile_ready_o)
  `CZ_ASSERT(tile_ctx_valid_out, tile_valid_o |-> ctx_i[tile_o.ctx].valid)
  `CZ_COVER(tile_cover_wait_draw, tile_valid_i && !hit_valid)
  `CZ_COVER(tile_cover_full_credit,
            tile_valid_i && hit_valid && (credit_q == CreditWidth'(OutDepth)))

endmodule
