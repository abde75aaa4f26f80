// Tile index pipeline beside a copy with a changed reset value, for an induction proof of equivalence.
module cz_cmd_tile_miter
  import cz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [TileCoordWidth:0] tiles_x_i,
    input logic      [TileCoordWidth:0] tiles_y_i,
    input draw_ctx_t [      NumCtx-1:0] ctx_i,
    input logic      [      NumCtx-1:0] open_i,
    input logic                         quiesce_i,
    input logic                         tile_valid_i,
    input tile_t                        tile_i,
    input logic                         tile_ready_i
);

  typedef struct packed {
    logic      tile_ready;
    logic      close_valid;
    ctx_t      close_index;
    logic      tile_valid;
    tile_ctx_t tile;
    logic      idle;
  } view_t;

  view_t gold_view, gate_view;

  // Inputs, including reset, are free in every cycle and shared by both copies
  cz_cmd_tile u_gold (
      .clk_i,
      .rst_ni,
      .tiles_x_i,
      .tiles_y_i,
      .ctx_i,
      .open_i,
      .quiesce_i,
      .tile_valid_i,
      .tile_ready_o (gold_view.tile_ready),
      .tile_i,
      .close_valid_o(gold_view.close_valid),
      .close_index_o(gold_view.close_index),
      .tile_valid_o (gold_view.tile_valid),
      .tile_ready_i,
      .tile_o       (gold_view.tile),
      .idle_o       (gold_view.idle)
  );

  cz_cmd_tile_gate u_gate (
      .clk_i,
      .rst_ni,
      .tiles_x_i,
      .tiles_y_i,
      .ctx_i,
      .open_i,
      .quiesce_i,
      .tile_valid_i,
      .tile_ready_o (gate_view.tile_ready),
      .tile_i,
      .close_valid_o(gate_view.close_valid),
      .close_index_o(gate_view.close_index),
      .tile_valid_o (gate_view.tile_valid),
      .tile_ready_i,
      .tile_o       (gate_view.tile),
      .idle_o       (gate_view.idle)
  );

  // STATE OUTSIDE THE PORT TILE
  logic same_state;

  assign same_state =
      (u_gold.stride_q == u_gate.stride_q) && (u_gold.credit_q == u_gate.credit_q) &&
      (u_gold.in_valid_q == u_gate.in_valid_q) && (u_gold.in_ctx_q == u_gate.in_ctx_q) &&
      (u_gold.mul_valid_q == u_gate.mul_valid_q) && (u_gold.mul_tile_q == u_gate.mul_tile_q) &&
      (u_gold.mul_ctx_q == u_gate.mul_ctx_q) && (u_gold.layer_part_q == u_gate.layer_part_q) &&
      (u_gold.row_part_q == u_gate.row_part_q) && (u_gold.sum_valid_q == u_gate.sum_valid_q) &&
      (u_gold.sum_q == u_gate.sum_q) &&
      (u_gold.u_out_fifo.count_q == u_gate.u_out_fifo.count_q) &&
      (u_gold.u_out_fifo.g_flop.mem_q == u_gate.u_out_fifo.g_flop.mem_q) &&
      (u_gold.u_out_fifo.g_flop.rd_ptr_q == u_gate.u_out_fifo.g_flop.rd_ptr_q) &&
      (u_gold.u_out_fifo.g_flop.wr_ptr_q == u_gate.u_out_fifo.g_flop.wr_ptr_q);

  // PORT TILE
  // The port tile is loaded with every take, and in_valid_q is set only in the
  // clock after a take, so while it is set both copies hold the same tile.
  logic same_port_tile;

  assign same_port_tile = !u_gold.in_valid_q || (u_gold.in_tile_q == u_gate.in_tile_q);

  // PRODUCTS
  // The script cuts the multiply-stage inputs of both copies, so the products
  // are free values tied only by these assumptions. Each copy holds its
  // product registers while in_valid_q is low, and both copies give equal
  // products for equal operands, as any function of the operands would. The
  // proof then holds for the real multipliers too.
  always_comb begin
    if (!u_gold.in_valid_q) begin
      assume (u_gold.layer_part_d == u_gold.layer_part_q);
      assume (u_gold.row_part_d == u_gold.row_part_q);
    end
    if (!u_gate.in_valid_q) begin
      assume (u_gate.layer_part_d == u_gate.layer_part_q);
      assume (u_gate.row_part_d == u_gate.row_part_q);
    end
    if (u_gold.in_valid_q && u_gate.in_valid_q) begin
      if (u_gold.in_tile_q.layer == u_gate.in_tile_q.layer && u_gold.stride_q == u_gate.stride_q)
        assume (u_gold.layer_part_d == u_gate.layer_part_d);
      if (u_gold.in_tile_q.tile_y == u_gate.in_tile_q.tile_y)
        assume (u_gold.row_part_d == u_gate.row_part_d);
    end
  end

  // The FIFO storage has no reset and powers up alike in both copies
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
      assume (u_gold.u_out_fifo.g_flop.mem_q == u_gate.u_out_fifo.g_flop.mem_q);
    end
  end

  // CHECKS
  always_comb begin
    assert (gold_view == gate_view);
    assert (same_state);
    assert (same_port_tile);
  end

endmodule
