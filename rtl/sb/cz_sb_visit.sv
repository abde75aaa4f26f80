// Visit records: quads outstanding per tile visit and the deferred tile release.
module cz_sb_visit
  import cz_pkg::*;
  import cz_sb_pkg::*;
#(
    parameter  int unsigned NumVisits  = cz_sb_pkg::NumVisitRecords,
    localparam int unsigned VisitWidth = $clog2(NumVisits)
) (
    input logic clk_i,
    input logic rst_ni,

    // Packet leaving stage R
    input  logic                  split_i,        // toward the split stage
    input  logic                  early_i,        // toward the early queue
    input  logic                  last_i,         // last packet of its tile
    input  logic [QuadIdxWidth:0] quads_i,        // covered quads of a split packet
    output logic                  split_ok_o,     // a record is open or free
    output logic [VisitWidth-1:0] visit_o,        // record of a split packet
    output logic                  pass_release_o, // an early last packet releases the tile

    // Release in stage P
    input  logic                  rel_fire_i,
    input  logic [VisitWidth-1:0] rel_visit_i,
    output logic                  rel_tile_o    // this release carries the tile release
);
  `include "cz_assert.svh"

  typedef logic [VisitWidth-1:0] visit_t;
  typedef logic [VisitCountWidth-1:0] count_t;

  logic [NumVisits-1:0] busy_d, busy_q;
  logic [NumVisits-1:0] last_d, last_q;
  count_t [NumVisits-1:0] count_d, count_q;
  logic cur_valid_d, cur_valid_q;
  visit_t cur_d, cur_q;

  // FREE RECORD
  logic   free_any;
  visit_t free_index;

  cz_sb_pick #(
      .Width(NumVisits)
  ) u_free_pick (
      .bits_i (~busy_q),
      .any_o  (free_any),
      .index_o(free_index)
  );

  assign split_ok_o = cur_valid_q || free_any;
  assign visit_o = cur_valid_q ? cur_q : free_index;

  // OPEN VISIT
  logic   cur_dec;
  count_t cur_count;

  assign cur_dec = rel_fire_i && (rel_visit_i == cur_q);
  assign cur_count = count_q[cur_q] - count_t'(cur_dec);
  assign pass_release_o = !cur_valid_q || (cur_count == '0);

  // DEFERRED RELEASE
  assign rel_tile_o = rel_fire_i && last_q[rel_visit_i] && (count_q[rel_visit_i] == count_t'(1));

  // UPDATE
  always_comb begin
    busy_d = busy_q;
    last_d = last_q;
    count_d = count_q;
    cur_valid_d = cur_valid_q;
    cur_d = cur_q;

    if (rel_fire_i) begin
      count_d[rel_visit_i] = count_q[rel_visit_i] - 1'b1;
      if (rel_tile_o) begin
        busy_d[rel_visit_i] = 1'b0;
        last_d[rel_visit_i] = 1'b0;
      end
    end

    if (split_i) begin
      if (!cur_valid_q) begin
        busy_d[visit_o]  = 1'b1;
        last_d[visit_o]  = 1'b0;
        count_d[visit_o] = count_t'(quads_i);
      end else begin
        count_d[visit_o] = cur_count + count_t'(quads_i);
      end
      if (last_i) begin
        last_d[visit_o] = 1'b1;
        cur_valid_d = 1'b0;
      end else begin
        cur_valid_d = 1'b1;
        cur_d = visit_o;
      end
    end

    if (early_i && last_i) begin
      if (cur_valid_q) begin
        if (pass_release_o) busy_d[cur_q] = 1'b0;
        else last_d[cur_q] = 1'b1;
      end
      cur_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      last_q <= '0;
      count_q <= '0;
      cur_valid_q <= 1'b0;
      cur_q <= '0;
    end else begin
      busy_q <= busy_d;
      last_q <= last_d;
      count_q <= count_d;
      cur_valid_q <= cur_valid_d;
      cur_q <= cur_d;
    end
  end

  // CHECKS
  `CZ_ASSERT(visit_one_route, !(split_i && early_i))
  `CZ_ASSERT(visit_split_ok, split_i |-> split_ok_o)
  `CZ_ASSERT(visit_release_busy, rel_fire_i |-> busy_q[rel_visit_i] && (count_q[rel_visit_i] != '0))
  `CZ_ASSERT(visit_count_limit, split_i |-> 32'(count_d[visit_o]) <= 2 * MaxQuadsPerPkt)
  `CZ_ASSERT(visit_split_quads, split_i |-> (quads_i != '0))
  `CZ_ASSERT(visit_open_busy, cur_valid_q |-> busy_q[cur_q] && !last_q[cur_q])
  `CZ_ASSERT(visit_last_closed,
             rel_fire_i && last_q[rel_visit_i] |-> !cur_valid_q || (cur_q != rel_visit_i))
  `CZ_COVER(visit_deferred_release, rel_tile_o)
  `CZ_COVER(visit_records_full, !free_any)

endmodule
