// State history with free lookup, reservation and write-back streams: refills take the last written states.
module cz_tile_hist_formal
  import cz_pkg::*;
  import cz_tile_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned StampWidth = 4,
    parameter int unsigned Jobs = 3,  // write-back jobs that write, waiting for their update
    parameter int unsigned Lookups = 4,  // lookups between the metadata cache and the stage
    parameter int unsigned Blocks = 4,  // blocks of a tile that are written
    parameter int unsigned Check = 0  // 0 refill states, 1 records held for the stamp
) (
    input logic clk_i,

    // Free choices of the environment
    input logic                      lk_offer_i,
    input logic                      lk_tile_i,
    input logic [  Lookups-1:0]      refresh_i,
    input logic                      enter_i,
    input logic                      check_i,
    input logic                      leave_i,
    input logic                      victim_i,
    input logic                      job_tile_i,
    input logic [MaxBlocks-1:0]      job_blocks_i,
    input logic                      job_sten_i,
    input logic                      set_i,
    input logic [MaxBlocks-1:0][1:0] set_states_i,
    input logic                      retire_i,
    input logic                      maint_i,
    input logic                      walk_push_i,
    input logic                      drop_i
);
  localparam int unsigned IdxWidth = $clog2(Depth);
  localparam int unsigned JobWidth = $clog2(Jobs + 1);
  localparam int unsigned LkWidth = $clog2(Lookups + 1);

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [MaxBlocks-1:0][1:0] states_t;

  localparam logic [MaxBlocks-1:0] BlockMask = MaxBlocks'((1 << Blocks) - 1);

  logic [MaxBlocks-1:0] job_blocks;
  states_t job_states;

  assign job_blocks = job_blocks_i & BlockMask;
  always_comb begin
    for (int unsigned s = 0; s < MaxBlocks; s++)
    job_states[s] = BlockMask[s] ? set_states_i[s] : 2'd0;
  end

  logic rst_ni;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ===========================================================================
  // METADATA ENTRIES OF TWO TILES
  // ===========================================================================
  states_t entry_states_q[2];
  logic entry_cleared_q[2];

  // ===========================================================================
  // WRITE-BACK JOBS THAT WRITE, IN PUSH ORDER
  // ===========================================================================
  typedef struct packed {
    logic tile;
    logic [MaxBlocks-1:0] blocks;
    logic sten;
    logic set;
    states_t states;
    logic [IdxWidth-1:0] record;
  } job_t;

  job_t job_q[Jobs];
  logic [JobWidth-1:0] jobs_q;
  logic [JobWidth-1:0] set_count_q;  // jobs whose states are known, a prefix
  logic push;
  logic set;
  logic retire;
  logic [IdxWidth-1:0] push_index;
  logic [IdxWidth-1:0] set_index;

  // Pending jobs of a tile, so a reservation of it waits as for an evicting tag
  logic [1:0] tile_pending;
  always_comb begin
    tile_pending = '0;
    for (int unsigned j = 0; j < Jobs; j++) begin
      if (j < jobs_q) tile_pending[job_q[j].tile] = 1'b1;
    end
  end

  // ===========================================================================
  // MAINTENANCE
  // ===========================================================================
  typedef enum logic [1:0] {
    M_IDLE,
    M_REQ,
    M_WALK,
    M_WAIT
  } maint_e;

  maint_e m_q;
  logic   fence;
  logic   quiet;

  assign fence = (m_q != M_IDLE) || maint_i;

  // ===========================================================================
  // LOOKUPS IN FLIGHT AND THE RESERVATION STAGE
  // ===========================================================================
  typedef struct packed {
    logic tile;
    states_t states;
    logic cleared;
    stamp_t stamp;
  } lookup_t;

  lookup_t lk_q[Lookups];
  logic [LkWidth-1:0] lks_q;
  stamp_t lookups_q;
  logic credit_q;
  logic lk_take;
  stamp_t stamp;
  stamp_t limit;

  logic stage_q;
  lookup_t stage_lk_q;
  logic stage_enter;
  logic stage_check;
  logic stage_leave;

  // Metadata cache acceptance, as in the metadata cache
  assign lk_take = lk_offer_i && credit_q && (lks_q != LkWidth'(Lookups));
  assign stage_enter = enter_i && !stage_q && (lks_q != '0) && (m_q == M_IDLE || m_q == M_REQ);
  assign stage_check = check_i && stage_q && !tile_pending[stage_lk_q.tile];
  assign stage_leave = leave_i && stage_q;

  // A leaving reservation may push one victim job, a walk pushes any number
  assign push = (stage_leave && victim_i || (m_q == M_WALK) && walk_push_i) &&
      (jobs_q != JobWidth'(Jobs)) && ((job_blocks != '0) || job_sten_i);
  assign set = set_i && (set_count_q < jobs_q);
  assign retire = retire_i && (set_count_q != '0) && !set;

  // ===========================================================================
  // DESIGN
  // ===========================================================================
  block_mask_t ovr_blocks;
  block_states_t ovr_states;
  logic ovr_sten;
  logic hist_idle;

  assign set_index = job_q[set_count_q[JobWidth-1:0]].record;

  cz_tile_hist #(
      .Depth     (Depth),
      .StampWidth(StampWidth)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_tile_i    (tile_index_t'(job_tile_i)),
      .push_blocks_i  (job_blocks),
      .push_sten_i    (job_sten_i),
      .push_index_o   (push_index),
      .set_i          (set),
      .set_index_i    (set_index),
      .set_states_i   (job_states),
      .retire_i       (retire),
      .drop_i         (drop_i && (m_q == M_WAIT)),
      .lk_check_i     (stage_check),
      .lk_tile_i      (tile_index_t'(stage_lk_q.tile)),
      .lk_stamp_i     (stage_lk_q.stamp),
      .lk_ovr_blocks_o(ovr_blocks),
      .lk_ovr_states_o(ovr_states),
      .lk_ovr_sten_o  (ovr_sten),
      .leave_i        (stage_leave),
      .fence_i        (fence),
      .lookups_i      (lookups_q),
      .stamp_o        (stamp),
      .limit_o        (limit),
      .quiet_o        (quiet),
      .idle_o         (hist_idle)
  );

  // ===========================================================================
  // ENVIRONMENT STATE
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jobs_q <= '0;
      set_count_q <= '0;
      lks_q <= '0;
      lookups_q <= '0;
      credit_q <= 1'b0;
      stage_q <= 1'b0;
      m_q <= M_IDLE;
      for (int unsigned t = 0; t < 2; t++) begin
        entry_states_q[t]  <= '0;
        entry_cleared_q[t] <= 1'b1;
      end
    end else begin
      // Metadata cache: stamp and count at the accept, check registered
      credit_q <= before_eq(lookups_q + stamp_t'(2), limit);
      if (lk_take) lookups_q <= lookups_q + 1'b1;

      // Lookup queue, the stage takes its head. A waiting lookup may show a
      // later entry, as results in the metadata cache follow their entry.
      for (int unsigned k = 0; k < Lookups; k++) begin
        if (refresh_i[k]) begin
          lk_q[k].states  <= entry_states_q[lk_q[k].tile];
          lk_q[k].cleared <= entry_cleared_q[lk_q[k].tile];
        end
      end
      if (stage_enter) begin
        stage_lk_q <= lk_q[0];
        for (int unsigned k = 0; k + 1 < Lookups; k++) lk_q[k] <= lk_q[k+1];
      end
      if (lk_take) begin
        lk_q[lks_q-LkWidth'(stage_enter)] <= '{
            tile: lk_tile_i,
            states: entry_states_q[lk_tile_i],
            cleared: entry_cleared_q[lk_tile_i],
            stamp: stamp
        };
      end
      lks_q <= lks_q + LkWidth'(lk_take) - LkWidth'(stage_enter);
      if (stage_enter) stage_q <= 1'b1;
      if (stage_leave) stage_q <= 1'b0;

      // Jobs: pushed at the back, states set in order, updates in order
      if (retire) begin
        for (int unsigned s = 0; s < MaxBlocks; s++) begin
          if (job_q[0].blocks[s]) entry_states_q[job_q[0].tile][s] <= job_q[0].states[s];
        end
        if (job_q[0].sten) entry_cleared_q[job_q[0].tile] <= 1'b0;
        for (int unsigned j = 0; j + 1 < Jobs; j++) job_q[j] <= job_q[j+1];
      end
      if (set) begin
        job_q[set_count_q-JobWidth'(retire)].states <= job_states;
        job_q[set_count_q-JobWidth'(retire)].set <= 1'b1;
      end
      if (push) begin
        job_q[jobs_q-JobWidth'(retire)] <= '{
            tile: job_tile_i,
            blocks: job_blocks,
            sten: job_sten_i,
            set: 1'b0,
            states: '0,
            record: push_index
        };
      end
      jobs_q <= jobs_q + JobWidth'(push) - JobWidth'(retire);
      set_count_q <= set_count_q + JobWidth'(set) - JobWidth'(retire);

      // Maintenance: requested, taken when the history reports quiet, walk,
      // optional drop, then wait for every update. The design relies on its
      // environment to have no lookup in flight by then, so the walk here
      // also waits for every lookup to leave the stage.
      case (m_q)
        M_IDLE:  if (maint_i) m_q <= M_REQ;
        M_REQ:   if (quiet && (lks_q == '0) && !stage_q) m_q <= M_WALK;
        M_WALK:  if (!walk_push_i) m_q <= M_WAIT;
        default: if (jobs_q == '0) m_q <= M_IDLE;
      endcase
    end
  end

  function automatic logic before_eq(stamp_t a, stamp_t b);
    stamp_t diff;
    diff = b - a;
    return !diff[StampWidth-1];
  endfunction

  // ===========================================================================
  // PROPERTY
  // ===========================================================================
  // A reservation compares only with no write-back of its tile pending, so
  // the metadata entry now holds the states of the last write-back. The
  // lookup's entry with the history applied must match it.
  states_t installed;
  logic installed_cleared;

  always_comb begin
    for (int unsigned s = 0; s < MaxBlocks; s++)
    installed[s] = ovr_blocks[s] ? ovr_states[s] : stage_lk_q.states[s];
    installed_cleared = stage_lk_q.cleared && !ovr_sten;
  end

  // The ring holds the records numbered from base on: a push into a full
  // ring loses the oldest, a drop loses all
  stamp_t pushed_q;
  stamp_t base_q;
  stamp_t left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      base_q   <= '0;
      left_q   <= '0;
    end else begin
      if (push) pushed_q <= pushed_q + 1'b1;
      if (stage_leave) left_q <= left_q + 1'b1;
      if (drop_i && (m_q == M_WAIT)) base_q <= pushed_q;
      else if (push && (pushed_q - base_q == stamp_t'(Depth))) base_q <= base_q + 1'b1;
    end
  end

  // Distance of the newest job of each tile and block from the push count,
  // saturating, and the states it wrote once they are known
  localparam int unsigned Far = 15;

  stamp_t dist_q[2][MaxBlocks];
  logic [1:0] newest_q[2][MaxBlocks];
  logic newest_set_q[2][MaxBlocks];
  stamp_t sten_dist_q[2];
  logic sten_ever_q[2];

  function automatic stamp_t older(stamp_t d);
    return (d == stamp_t'(Far)) ? d : d + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned b = 0; b < MaxBlocks; b++) begin
          dist_q[t][b] <= stamp_t'(Far);
          newest_q[t][b] <= 2'd0;
          newest_set_q[t][b] <= 1'b1;
        end
        sten_dist_q[t] <= stamp_t'(Far);
        sten_ever_q[t] <= 1'b0;
      end
    end else begin
      if (set) begin
        for (int unsigned b = 0; b < MaxBlocks; b++) begin
          if (job_q[set_count_q].blocks[b] &&
              dist_q[job_q[set_count_q].tile][b] == stamp_t'(jobs_q - set_count_q)) begin
            newest_q[job_q[set_count_q].tile][b] <= job_states[b];
            newest_set_q[job_q[set_count_q].tile][b] <= 1'b1;
          end
        end
      end
      if (push) begin
        for (int unsigned t = 0; t < 2; t++) begin
          for (int unsigned b = 0; b < MaxBlocks; b++) begin
            dist_q[t][b] <= older(dist_q[t][b]);
            if (t == 32'(job_tile_i) && job_blocks[b]) begin
              dist_q[t][b] <= stamp_t'(1);
              newest_set_q[t][b] <= 1'b0;
            end
          end
          sten_dist_q[t] <= older(sten_dist_q[t]);
          if (t == 32'(job_tile_i) && job_sten_i) begin
            sten_dist_q[t] <= stamp_t'(1);
            sten_ever_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  stamp_t held;  // records the ring holds
  stamp_t pending;  // jobs whose update is not accepted

  assign held = pushed_q - base_q;
  assign pending = stamp_t'(jobs_q);

  // Distance from the push count of the record in ring slot h
  function automatic stamp_t slot_dist(int unsigned h);
    logic [IdxWidth-1:0] offset;
    offset = IdxWidth'(h) - base_q[IdxWidth-1:0];
    return held - stamp_t'(offset);
  endfunction

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (Check == 0) begin
        if (stage_check) begin
          assert (installed == entry_states_q[stage_lk_q.tile]);
          assert (installed_cleared == entry_cleared_q[stage_lk_q.tile]);
        end
      end else begin
        if (stage_check) assert (before_eq(base_q, stage_lk_q.stamp));
        // No lookup is taken between the maintenance accept and its end
        assert (!(lk_take && (m_q == M_WALK || m_q == M_WAIT)));
      end

      // Invariants that make the rules inductive. The counts agree with the
      // environment, every lookup in flight has room for the records the
      // requests ahead of it can push, and maintenance runs with the limit
      // closed and nothing in flight.
      assert (jobs_q <= JobWidth'(Jobs) && set_count_q <= jobs_q && lks_q <= LkWidth'(Lookups));
      assert (dut.pushed_q == pushed_q && dut.left_q == left_q);
      assert (pending == pushed_q - stamp);
      assert (stamp_t'(lks_q) + stamp_t'(stage_q) == lookups_q - left_q);
      assert (before_eq(base_q, pushed_q) && (held <= stamp_t'(Depth)));
      if (m_q == M_IDLE || m_q == M_REQ) assert (before_eq(base_q, stamp));
      if (stage_q) begin
        assert (pushed_q - stage_lk_q.stamp <= stamp_t'(Depth));
        assert (before_eq(base_q, stage_lk_q.stamp) && before_eq(stage_lk_q.stamp, stamp));
      end
      for (int unsigned k = 0; k < Lookups; k++) begin
        if (k < lks_q) begin
          assert (pushed_q - lk_q[k].stamp + stamp_t'(stage_q) + stamp_t'(k) <= stamp_t'(Depth));
          assert (before_eq(base_q, lk_q[k].stamp) && before_eq(lk_q[k].stamp, stamp));
        end
      end
      if (m_q == M_WALK || m_q == M_WAIT) begin
        assert (lks_q == '0 && !stage_q && !credit_q && limit == left_q && dut.fence_q == 2'b11);
      end
      // The limit and the registered credit lag the counts by a clock each
      if (dut.fence_q[0])
        assert (left_q - limit <= stamp_t'(1));
        else assert (left_q + stamp_t'(Depth) - (limit + pending) <= stamp_t'(Depth));
      if (dut.fence_q[1]) assert (!credit_q);
      if (credit_q) assert (lookups_q - left_q + pending <= stamp_t'(Depth));

      if (Check == 0) begin
        // The ring holds the newest records, and each covered block is the
        // newest write of its tile and block
        assert (dut.hist_ptr_q == pushed_q[IdxWidth-1:0]);
        for (int unsigned h = 0; h < Depth; h++) begin
          assert (dut.hist_valid_q[h] == (IdxWidth'(h - base_q[IdxWidth-1:0]) < held));
          if (dut.hist_valid_q[h]) begin
            assert (dut.hist_q[h].tile[TileIndexWidth-1:1] == '0);
            for (int unsigned t = 0; t < 2; t++) begin
              for (int unsigned b = 0; b < MaxBlocks; b++) begin
                assert ((dut.hist_q[h].tile[0] == t[0] && dut.hist_q[h].blocks[b]) ==
                        (dist_q[t][b] == slot_dist(
                    h
                )));
                if (dut.hist_q[h].tile[0] == t[0] && dut.hist_q[h].blocks[b] && newest_set_q[t][b])
                  assert (dut.hist_q[h].states[b] == newest_q[t][b]);
              end
              if (dut.hist_q[h].tile[0] == t[0] && dut.hist_q[h].sten)
                assert (sten_ever_q[t] && sten_dist_q[t] <= slot_dist(h));
              if (sten_dist_q[t] == slot_dist(h))
                assert (dut.hist_q[h].tile[0] == t[0] && dut.hist_q[h].sten);
            end
          end
        end
        for (int unsigned t = 0; t < 2; t++) begin
          for (int unsigned b = 0; b < MaxBlocks; b++) begin
            assert (dist_q[t][b] != '0);
            if (dist_q[t][b] <= held) assert (dut.hist_valid_q[IdxWidth'(pushed_q-dist_q[t][b])]);
            if (!newest_set_q[t][b])
              assert (dist_q[t][b] <= pending && pending - dist_q[t][b] >= stamp_t'(set_count_q));
            if (dist_q[t][b] > pending)
              assert (newest_set_q[t][b] && entry_states_q[t][b] == newest_q[t][b]);
            for (int unsigned j = 0; j < Jobs; j++) begin
              if (dist_q[t][b] <= pending && stamp_t'(j) == pending - dist_q[t][b])
                assert (job_q[j].tile == t[0] && job_q[j].blocks[b]);
            end
          end
          assert (sten_dist_q[t] != '0 && (sten_ever_q[t] || sten_dist_q[t] == stamp_t'(Far)));
          if (sten_dist_q[t] <= held) assert (dut.hist_valid_q[IdxWidth'(pushed_q-sten_dist_q[t])]);
          if (sten_dist_q[t] > pending) assert (entry_cleared_q[t] == !sten_ever_q[t]);
          for (int unsigned j = 0; j < Jobs; j++) begin
            if (sten_dist_q[t] <= pending && stamp_t'(j) == pending - sten_dist_q[t])
              assert (job_q[j].tile == t[0] && job_q[j].sten);
          end
        end

        // Jobs waiting for their update
        for (int unsigned j = 0; j < Jobs; j++) begin
          if (j < jobs_q) begin
            assert (job_q[j].record == IdxWidth'(stamp + stamp_t'(j)));
            assert (job_q[j].set == (j < set_count_q));
            for (int unsigned b = 0; b < MaxBlocks; b++) begin
              if (job_q[j].blocks[b]) begin
                assert (dist_q[job_q[j].tile][b] <= pending - stamp_t'(j));
                if (job_q[j].set && dist_q[job_q[j].tile][b] == pending - stamp_t'(j))
                  assert (newest_q[job_q[j].tile][b] == job_q[j].states[b]);
              end
            end
            if (job_q[j].sten) assert (sten_dist_q[job_q[j].tile] <= pending - stamp_t'(j));
          end
        end

        // A lookup older than the newest write of a block holds its states
        if (stage_q) begin
          for (int unsigned b = 0; b < MaxBlocks; b++) begin
            if (dist_q[stage_lk_q.tile][b] > pushed_q - stage_lk_q.stamp)
              assert (stage_lk_q.states[b] == newest_q[stage_lk_q.tile][b]);
          end
          if (sten_dist_q[stage_lk_q.tile] > pushed_q - stage_lk_q.stamp)
            assert (stage_lk_q.cleared == !sten_ever_q[stage_lk_q.tile]);
        end
        for (int unsigned k = 0; k < Lookups; k++) begin
          if (k < lks_q) begin
            for (int unsigned b = 0; b < MaxBlocks; b++) begin
              if (dist_q[lk_q[k].tile][b] > pushed_q - lk_q[k].stamp)
                assert (lk_q[k].states[b] == newest_q[lk_q[k].tile][b]);
            end
            if (sten_dist_q[lk_q[k].tile] > pushed_q - lk_q[k].stamp)
              assert (lk_q[k].cleared == !sten_ever_q[lk_q[k].tile]);
          end
        end
      end
    end
  end

  // Reachability of the limit holding lookups back with lookups in flight,
  // and of a compare that needs a record
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (lk_offer_i && !credit_q && m_q == M_IDLE && lks_q != '0 && jobs_q != '0);
      cover (stage_check && ovr_blocks != '0 && stage_lk_q.states != entry_states_q[stage_lk_q.tile]);
    end
  end

endmodule
