// Metadata cache maintenance walk: flush, invalidate or both.
module cz_meta_maint
  import cz_pkg::*;
  import cz_meta_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input addr_t meta_base_i,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  maint_op_e maint_i,
    output logic      maint_done_o,
    output logic      busy_o,

    input logic cache_idle_i,  // no slot, miss or write-back in flight
    input logic miss_idle_i,

    input logic [MetaSets-1:0][MetaWays-1:0] valid_i,
    input logic [MetaSets-1:0][MetaWays-1:0] dirty_i,

    output logic                tag_read_o,
    output set_t                tag_read_set_o,
    input  tag_t [MetaWays-1:0] tag_read_i,

    output logic       line_read_o,
    output set_t       line_read_set_o,
    output way_t       line_read_way_o,
    input  line_data_t line_read_data_i,

    output logic clean_valid_o,
    output set_t clean_set_o,
    output way_t clean_way_o,
    output logic invalidate_o,

    output logic wb_valid_o,
    output wb_t  wb_o,
    input  logic wb_credit_i
);
  `include "cz_assert.svh"

  localparam int unsigned LineCount = MetaSets * MetaWays;
  localparam int unsigned IndexWidth = $clog2(LineCount);

  typedef enum logic [1:0] {
    StIdle,
    StWalk,
    StDrain,
    StDone
  } state_e;

  state_e state_q, state_d;
  maint_op_e op_q, op_d;
  logic [IndexWidth-1:0] index_q, index_d;
  logic read_q;
  set_t read_set_q;
  way_t read_way_q;

  set_t walk_set;
  way_t walk_way;
  logic walk_dirty;
  logic walk_issue;

  assign walk_set = index_q[IndexWidth-1:WayWidth];
  assign walk_way = index_q[WayWidth-1:0];
  assign walk_dirty = valid_i[walk_set][walk_way] && dirty_i[walk_set][walk_way];
  assign walk_issue = (state_q == StWalk) && walk_dirty && wb_credit_i;

  assign maint_ready_o = (state_q == StIdle) && cache_idle_i;
  assign busy_o = (state_q != StIdle);

  // ===========================================================================
  // WALK
  // ===========================================================================
  always_comb begin
    state_d = state_q;
    op_d = op_q;
    index_d = index_q;
    invalidate_o = 1'b0;
    maint_done_o = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (maint_valid_i && maint_ready_o) begin
          op_d = maint_i;
          index_d = '0;
          if (maint_i == MAINT_INVALIDATE) begin
            invalidate_o = 1'b1;
            state_d = StDone;
          end else begin
            state_d = StWalk;
          end
        end
      end
      StWalk: begin
        if (!walk_dirty || walk_issue) begin
          index_d = index_q + 1'b1;
          if (index_q == IndexWidth'(LineCount - 1)) state_d = StDrain;
        end
      end
      StDrain: begin
        if (!read_q && miss_idle_i) begin
          invalidate_o = (op_q == MAINT_FLUSH_INV);
          state_d = StDone;
        end
      end
      default: begin
        maint_done_o = 1'b1;
        state_d = StIdle;
      end
    endcase
  end

  assign tag_read_o = walk_issue;
  assign tag_read_set_o = walk_set;
  assign line_read_o = walk_issue;
  assign line_read_set_o = walk_set;
  assign line_read_way_o = walk_way;
  assign clean_valid_o = walk_issue;
  assign clean_set_o = walk_set;
  assign clean_way_o = walk_way;

  // Tag and data arrive one cycle after the read
  always_comb begin
    wb_valid_o = read_q;
    wb_o.addr = line_addr(meta_base_i, {tag_read_i[read_way_q], read_set_q});
    wb_o.data = line_read_data_i;
    wb_o.is_miss = 1'b0;
    wb_o.miss_id = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      op_q <= MAINT_FLUSH;
      index_q <= '0;
      read_q <= 1'b0;
      read_set_q <= '0;
      read_way_q <= '0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      index_q <= index_d;
      read_q <= walk_issue;
      if (walk_issue) begin
        read_set_q <= walk_set;
        read_way_q <= walk_way;
      end
    end
  end

  // ===========================================================================
  // CHECKS
  // ===========================================================================
  `CZ_ASSERT(done_is_pulse, maint_done_o |=> !maint_done_o)
  `CZ_ASSERT(walk_only_when_busy, walk_issue |-> busy_o)
  `CZ_ASSERT_KNOWN(state_known, state_q)
  `CZ_COVER(walk_waits_for_credit, (state_q == StWalk) && walk_dirty && !wb_credit_i)
  `CZ_COVER(flush_inv_done, maint_done_o && op_q == MAINT_FLUSH_INV)

endmodule
