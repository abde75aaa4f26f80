// Power controller: unit clock gates and the Q-channel quiesce sequence.
module cz_pwr
  import cz_pkg::*;
#(
    parameter int unsigned HoldCycles = 4  // clocked cycles after a unit's last work
) (
    input logic clk_i,
    input logic rst_ni,

    // Q-channel
    input  logic qreq_ni,
    output logic qaccept_no,
    output logic qdeny_o,
    output logic qactive_o,

    // Unit activity
    input logic [NumPwrUnits-1:0] idle_i,
    input logic [NumPwrUnits-1:0] wake_i,         // a valid or strobe toward the unit
    input logic                   apb_psel_i,
    input logic                   ext_valid_i,    // tile, packet or shader return offered
    input logic                   cmd_pending_i,
    input logic                   draw_open_i,

    // Drain
    output logic quiesce_o,
    output logic flush_valid_o,
    input  logic flush_ready_i,
    input  logic flush_done_i,

    // Gated clocks
    output logic [NumPwrUnits-1:0] unit_clk_o,
    output logic [NumPwrUnits-1:0] clk_en_o,     // as shown in PWR_STATUS
    output logic                   block_idle_o  // STATUS[0] inverted
);
  `include "cz_assert.svh"

  localparam int unsigned HoldWidth = $clog2(HoldCycles + 1);
  localparam int unsigned IdleRunWidth = 5;
  localparam int unsigned Cmd = 32'(PWR_CMD);

  typedef enum logic [2:0] {
    Q_RUN,
    Q_RETIRE,      // commands and tiles stopped, contexts retiring
    Q_FLUSH,       // flush request offered to the clear engine
    Q_FLUSH_WAIT,
    Q_SETTLE,      // last AXI responses
    Q_STOPPED,
    Q_DENIED
  } q_state_e;

  // ===========================================================================
  // REQUEST SYNCHRONIZER
  // ===========================================================================
  // Reset to a request, so that a low qreq_ni is never seen high in the first
  // cycles after reset and the channel stays in Q_STOPPED.
  logic qreq_n;

  cz_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_qreq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreq_ni),
      .q_o   (qreq_n)
  );

  // ===========================================================================
  // OUT OF RESET
  // ===========================================================================
  // Low in reset and for one cycle after it. The enables and qactive_o take
  // this flag, so the reset net reaches reset pins only.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ===========================================================================
  // CLOCK ENABLES
  // ===========================================================================
  // Every unit is clocked during reset and the cycle after it, so assertion
  // attempts and pipeline registers without reset see the reset edges as they
  // would ungated.
  //
  // The command front end receives strobes from every other unit, so it runs
  // whenever any of them runs. Its register access term is kept out of the
  // reported enable, because it would otherwise be set on every read.
  logic [NumPwrUnits-1:0] work;
  logic [NumPwrUnits-1:0] hold_busy;
  logic [NumPwrUnits-1:0] gate_en;
  logic [NumPwrUnits-1:0][HoldWidth-1:0] hold_d, hold_q;
  logic others_on;

  always_comb begin
    others_on = 1'b0;
    for (int unsigned u = 0; u < NumPwrUnits; u++) begin
      if (u != Cmd) others_on = others_on || work[u] || hold_busy[u];
    end
  end

  for (genvar u = 0; u < NumPwrUnits; u++) begin : g_unit
    if (u == Cmd) begin : g_cmd
      assign work[u] = !idle_i[u] || wake_i[u] || others_on;
      assign gate_en[u] = clk_en_o[u] || apb_psel_i || !run_q;
    end else begin : g_other
      assign work[u] = !idle_i[u] || wake_i[u];
      assign gate_en[u] = clk_en_o[u] || !run_q;
    end

    assign hold_busy[u] = (hold_q[u] != '0);
    assign hold_d[u] = work[u] ? HoldWidth'(HoldCycles) : hold_q[u] - HoldWidth'(hold_busy[u]);
    assign clk_en_o[u] = work[u] || hold_busy[u];

    cz_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (gate_en[u]),
        .test_en_i(1'b0),
        .clk_o    (unit_clk_o[u])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= '0;
    else hold_q <= hold_d;
  end

  // ===========================================================================
  // BLOCK IDLE
  // ===========================================================================
  // The wake terms include every tile, packet, shader return and AXI response
  // valid at the ports. Words held in the command FIFO while quiesced leave the
  // command front end idle, so they do not count.
  logic units_idle;

  assign units_idle   = &idle_i;
  assign block_idle_o = units_idle && !(|wake_i);

  // ===========================================================================
  // Q-CHANNEL
  // ===========================================================================
  q_state_e state_d, state_q;
  logic accept_n_q, deny_q;
  logic drained;

  // The command front end reports idle with commands held while quiesced, so
  // its idle means every context retired and every query result written.
  assign drained = idle_i[Cmd] && idle_i[32'(PWR_HIZ)] && idle_i[32'(PWR_JOIN)] &&
      idle_i[32'(PWR_DS)];

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      Q_RUN: begin
        if (!qreq_n) state_d = (cmd_pending_i || draw_open_i) ? Q_DENIED : Q_RETIRE;
      end
      Q_RETIRE: if (drained) state_d = Q_FLUSH;
      Q_FLUSH: if (flush_ready_i) state_d = Q_FLUSH_WAIT;
      Q_FLUSH_WAIT: if (flush_done_i) state_d = Q_SETTLE;
      Q_SETTLE: if (units_idle) state_d = Q_STOPPED;
      Q_STOPPED: if (qreq_n) state_d = Q_RUN;
      Q_DENIED: if (qreq_n) state_d = Q_RUN;
      default: state_d = Q_RUN;
    endcase
  end

  // Handshake outputs come straight from flops, because the controller
  // samples them asynchronously. Reset leaves the channel in Q_STOPPED with
  // both outputs low, as the low-power interface requires.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Q_STOPPED;
      accept_n_q <= 1'b0;
      deny_q <= 1'b0;
    end else begin
      state_q <= state_d;
      accept_n_q <= (state_d != Q_STOPPED);
      deny_q <= (state_d == Q_DENIED);
    end
  end

  assign qaccept_no = accept_n_q;
  assign qdeny_o = deny_q;
  assign qactive_o = run_q && (!units_idle || cmd_pending_i || draw_open_i || ext_valid_i);

  assign quiesce_o = (state_q != Q_RUN) && (state_q != Q_DENIED);
  assign flush_valid_o = (state_q == Q_FLUSH);

  // ===========================================================================
  // CHECKS
  // ===========================================================================
`ifndef SYNTHESIS
  // Cycles since the block went idle, saturating
  logic [IdleRunWidth-1:0] idle_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) idle_run_q <= '0;
    else if (!block_idle_o) idle_run_q <= '0;
    else if (idle_run_q != '1) idle_run_q <= idle_run_q + 1'b1;
  end

  // Worst delay from the block going idle to each enable falling, for the
  // testbench report
  logic [NumPwrUnits-1:0][IdleRunWidth-1:0] worst_off_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worst_off_q <= '0;
    end else begin
      for (int unsigned u = 0; u < NumPwrUnits; u++) begin
        if (block_idle_o && clk_en_o[u] && (idle_run_q >= worst_off_q[u]) && (idle_run_q != '1)) begin
          worst_off_q[u] <= idle_run_q + 1'b1;
        end
      end
    end
  end

  final begin
    $display(
        "cz_pwr: worst cycles from block idle to clock enable off (cmd meta hiz tile join ds clear axi): %0d %0d %0d %0d %0d %0d %0d %0d",
        worst_off_q[0], worst_off_q[1], worst_off_q[2], worst_off_q[3], worst_off_q[4],
        worst_off_q[5], worst_off_q[6], worst_off_q[7]);
  end
`endif

  for (genvar u = 0; u < NumPwrUnits; u++) begin : g_check
    `CZ_ASSERT(pwr_on_when_busy, !idle_i[u] |-> clk_en_o[u] && gate_en[u])
    `CZ_ASSERT(pwr_on_when_offered, wake_i[u] |-> clk_en_o[u] && gate_en[u])
    `CZ_ASSERT(pwr_off_after_idle,
               block_idle_o && (idle_run_q >= IdleRunWidth'(16)) |-> !clk_en_o[u])
  end
  `CZ_ASSERT(pwr_apb_clocked, apb_psel_i |-> gate_en[Cmd])
  `CZ_ASSERT(pwr_clocked_until_run, !run_q |-> (&gate_en))
  `CZ_ASSERT(pwr_inactive_until_run, !run_q |-> !qactive_o)
  `CZ_ASSERT(pwr_cmd_covers_units, (|(clk_en_o & ~(NumPwrUnits'(1) << Cmd))) |-> clk_en_o[Cmd])

  // Handshake outputs move only in response to the request
  `CZ_ASSERT(q_accept_falls_on_request, $fell(qaccept_no) |-> !qreq_n)
  `CZ_ASSERT(q_accept_rises_on_release, $rose(qaccept_no) |-> qreq_n)
  `CZ_ASSERT(q_deny_rises_on_request, $rose(qdeny_o) |-> !qreq_n)
  `CZ_ASSERT(q_deny_held, qdeny_o && !qreq_n |=> qdeny_o)
  `CZ_ASSERT(q_accept_held, !qaccept_no && !qreq_n |=> !qaccept_no)
  `CZ_ASSERT(q_not_both, !(qdeny_o && !qaccept_no))
  `CZ_ASSERT(q_one_change, !($changed(qaccept_no) && $changed(qdeny_o)))
  `CZ_ASSERT(q_stopped_quiet, !qaccept_no |-> units_idle && quiesce_o)
  `CZ_ASSERT(q_deny_from_decision, $rose(qdeny_o) |-> $past(state_q == Q_RUN))

  // Low-power interface rules at the pins. The controller holds qreq_ni until
  // it sees the answer, so the pin at the edge of a change is the level the
  // change answers.
  `CZ_ASSERT(q_pin_accept_falls, $fell(qaccept_no) |-> $past(!qreq_ni && !qdeny_o))
  `CZ_ASSERT(q_pin_accept_rises, $rose(qaccept_no) |-> $past(qreq_ni && !qdeny_o))
  `CZ_ASSERT(q_pin_deny_rises, $rose(qdeny_o) |-> $past(!qreq_ni && qaccept_no))
  `CZ_ASSERT(q_pin_deny_falls, $fell(qdeny_o) |-> $past(qreq_ni && qaccept_no))
  `CZ_ASSERT_CR(q_low_in_reset, !rst_ni |=> !qaccept_no && !qdeny_o, clk_i, 1'b1)

  // Controller side of the protocol
  `CZ_ASSERT(q_request_from_run, $fell(qreq_n) |-> $past(qaccept_no && !qdeny_o))
  `CZ_ASSERT(q_release_answered, $rose(qreq_n) |-> $past(!qaccept_no || qdeny_o))

  `CZ_ASSERT(pwr_flush_held, flush_valid_o && !flush_ready_i |=> flush_valid_o)
  `CZ_ASSERT(pwr_flush_done_expected, flush_done_i |-> (state_q == Q_FLUSH_WAIT))
  `CZ_ASSERT_KNOWN(pwr_idle_known, idle_i)
  `CZ_ASSERT_KNOWN(pwr_wake_known, wake_i)
  `CZ_COVER(pwr_cover_deny, $rose(qdeny_o))
  `CZ_COVER(pwr_cover_accept, $fell(qaccept_no))
  `CZ_COVER(pwr_cover_gated_all, clk_en_o == '0)
  `CZ_COVER(pwr_cover_push_quiesced, !qaccept_no && cmd_pending_i)

endmodule
