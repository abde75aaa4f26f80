`timescale 1ns / 1ps

module tb_top;
  import cz_pkg::*;
  import cz_tb_pkg::*;

  localparam realtime ClockHalfPeriod = 1.111;  // 450 MHz

  logic clk;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever begin
      #(ClockHalfPeriod);
      last_edge_time = $realtime;
      clk = 1'b1;
      #(ClockHalfPeriod);
      clk = 1'b0;
    end
  end

  // INTERFACES
  cz_ctrl_if ctrl_if (.clk(clk));
  cz_apb_if apb_if (
      .clk  (clk),
      .rst_n(ctrl_if.rst_n)
  );
  cz_axi_if axi_if (
      .clk  (clk),
      .rst_n(ctrl_if.rst_n)
  );
  cz_tile_if tile_if (
      .clk  (clk),
      .rst_n(ctrl_if.rst_n)
  );
  cz_packet_if packet_if (
      .clk  (clk),
      .rst_n(ctrl_if.rst_n)
  );
  cz_shader_if shader_if (
      .clk  (clk),
      .rst_n(ctrl_if.rst_n)
  );

  // DESIGN
  cz_top dut (
      .clk_i         (clk),
      .rst_ni        (ctrl_if.rst_n),
      .apb_psel_i    (apb_if.psel),
      .apb_penable_i (apb_if.penable),
      .apb_pwrite_i  (apb_if.pwrite),
      .apb_paddr_i   (apb_if.paddr),
      .apb_pwdata_i  (apb_if.pwdata),
      .apb_pstrb_i   (apb_if.pstrb),
      .apb_pprot_i   (apb_if.pprot),
      .apb_pready_o  (apb_if.pready),
      .apb_prdata_o  (apb_if.prdata),
      .apb_pslverr_o (apb_if.pslverr),
      .irq_o         (ctrl_if.irq),
      .axi_ar_valid_o(axi_if.ar_valid),
      .axi_ar_ready_i(axi_if.ar_ready),
      .axi_ar_o      (axi_if.ar),
      .axi_r_valid_i (axi_if.r_valid),
      .axi_r_ready_o (axi_if.r_ready),
      .axi_r_i       (axi_if.r),
      .axi_aw_valid_o(axi_if.aw_valid),
      .axi_aw_ready_i(axi_if.aw_ready),
      .axi_aw_o      (axi_if.aw),
      .axi_w_valid_o (axi_if.w_valid),
      .axi_w_ready_i (axi_if.w_ready),
      .axi_w_o       (axi_if.w),
      .axi_b_valid_i (axi_if.b_valid),
      .axi_b_ready_o (axi_if.b_ready),
      .axi_b_i       (axi_if.b),
      .tile_valid_i  (tile_if.tile_valid),
      .tile_ready_o  (tile_if.tile_ready),
      .tile_i        (tile_if.tile),
      .hiz_valid_o   (tile_if.hiz_valid),
      .hiz_ready_i   (tile_if.hiz_ready),
      .hiz_o         (tile_if.hiz),
      .pkt_valid_i   (packet_if.packet_valid),
      .pkt_ready_o   (packet_if.packet_ready),
      .pkt_i         (packet_if.packet),
      .res_valid_o   (packet_if.result_valid),
      .res_ready_i   (packet_if.result_ready),
      .res_o         (packet_if.result),
      .sh_req_valid_o(shader_if.request_valid),
      .sh_req_ready_i(shader_if.request_ready),
      .sh_req_o      (shader_if.request),
      .sh_ret_valid_i(shader_if.return_valid),
      .sh_ret_ready_o(shader_if.return_ready),
      .sh_ret_i      (shader_if.return_data),
      .qreq_ni       (ctrl_if.qreq_n),
      .qaccept_no    (ctrl_if.qaccept_n),
      .qdeny_o       (ctrl_if.qdeny),
      .qactive_o     (ctrl_if.qactive)
  );

  // TESTS
  cz_env env;
  string test_name;
  string test_names[$];
  bit test_start;
  bit test_done;
  longint unsigned cycle_count;

  // Each test file ends with CZ_TEST(name), which waits for the start and runs
  // test_<name> when +TEST matches.
  `define CZ_TEST(name) \
  initial begin \
    test_names.push_back(`"name`"); \
    wait (test_start); \
    if (test_name == `"name`") begin \
      test_``name(env); \
      test_done = 1'b1; \
    end \
  end

  `include "tests.svh"

  // WATCHDOG
  always @(posedge clk) begin
    cycle_count++;
    if (env != null && cycle_count > env.cfg.watchdog_cycles)
      $fatal(
          1, "watchdog: test %s still running after %0d cycles", test_name, env.cfg.watchdog_cycles
      );
  end

  // OUTPUTS QUIET IN RESET
  // Checked while rst_ni is low and for two cycles after it rises
  bit reset_checks_on;
  logic [13:0] reset_outputs;
  assign reset_outputs = {
    tile_if.tile_ready,
    packet_if.packet_ready,
    shader_if.return_ready,
    axi_if.r_ready,
    axi_if.b_ready,
    tile_if.hiz_valid,
    packet_if.result_valid,
    shader_if.request_valid,
    axi_if.ar_valid,
    axi_if.aw_valid,
    axi_if.w_valid,
    apb_if.pready,
    ctrl_if.irq,
    ctrl_if.qactive
  };

  function automatic string high_outputs(logic [13:0] outputs);
    string names[14] = '{
        "tile_ready_o",
        "pkt_ready_o",
        "sh_ret_ready_o",
        "axi_r_ready_o",
        "axi_b_ready_o",
        "hiz_valid_o",
        "res_valid_o",
        "sh_req_valid_o",
        "axi_ar_valid_o",
        "axi_aw_valid_o",
        "axi_w_valid_o",
        "apb_pready_o",
        "irq_o",
        "qactive_o"
    };
    string list = "";
    for (int i = 0; i < 14; i++) if (outputs[13-i]) list = {list, " ", names[i]};
    return list;
  endfunction

  // One report per reset to keep the log short
  bit reset_quiet_reported;
  always @(negedge ctrl_if.rst_n) reset_quiet_reported = 1'b0;

  reset_quiet :
  assert property (@(posedge clk) disable iff (!reset_checks_on) (!ctrl_if.rst_n || !$past(
      ctrl_if.rst_n
  ) || !$past(
      ctrl_if.rst_n, 2
  )) |-> reset_outputs == '0)
  else if (!reset_quiet_reported) begin
    reset_quiet_reported = 1'b1;
    tb_error($sformatf("high in reset or in the two cycles after it:%s", high_outputs(reset_outputs)
             ));
  end

  // PORT COVER POINTS
  // Sampled on the falling edge, where every input and output has settled for
  // the coming rising edge.
  localparam int unsigned TrafficWindow = 64;
  int unsigned held_quads;  // shader requests taken and not yet returned
  int unsigned returns_unanswered;  // shader returns taken since the last result taken
  longint unsigned last_traffic[6];
  bit was_in_reset = 1'b1;

  always @(negedge clk) begin
    logic [5:0] active;
    active = {
      apb_if.psel,
      axi_if.ar_valid || axi_if.aw_valid || axi_if.w_valid || axi_if.r_valid || axi_if.b_valid,
      tile_if.tile_valid || tile_if.hiz_valid,
      packet_if.packet_valid,
      packet_if.result_valid,
      shader_if.request_valid || shader_if.return_valid
    };
    if (ctrl_if.rst_n !== 1'b1) begin
      if (!was_in_reset) begin
        bit all_ports;
        all_ports = 1'b1;
        foreach (last_traffic[i])
        if (last_traffic[i] + TrafficWindow < cycle_count) all_ports = 1'b0;
        if (all_ports) cz_cover_pkg::cz_cover::hit("reset_with_traffic_all_ports");
      end
      was_in_reset = 1'b1;
      held_quads = 0;
      returns_unanswered = 0;
    end else begin
      was_in_reset = 1'b0;
      foreach (active[i]) if (active[i]) last_traffic[i] = cycle_count;
      if (shader_if.request_valid && shader_if.request_ready) begin
        held_quads++;
        if (held_quads == 256) cz_cover_pkg::cz_cover::hit("shader_holds_256_quads");
      end
      if (shader_if.return_valid && shader_if.return_ready) begin
        if (held_quads > 0) held_quads--;
        returns_unanswered++;
        if (returns_unanswered == 256) cz_cover_pkg::cz_cover::hit("returns_256_results_stalled");
      end
      if (packet_if.result_valid && packet_if.result_ready) returns_unanswered = 0;
    end
  end

  // RUN
  int unsigned seed = 1;
  bit known_test;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no test given, run with +TEST=<name>");
    void'($value$plusargs("SEED=%d", seed));
    env = new(ctrl_if, apb_if, axi_if, tile_if, packet_if, shader_if, seed);
    env.start();
    fork
      begin
        repeat (4) @(posedge clk);
        reset_checks_on = 1'b1;
      end
    join_none
    env.reset(16);

    foreach (test_names[i]) if (test_names[i] == test_name) known_test = 1'b1;
    if (!known_test) $fatal(1, "unknown test %s", test_name);
    $display("TEST %s seed %0d", test_name, seed);
    test_start = 1'b1;
    wait (test_done);

    cz_cover_pkg::cz_cover::report();
    $display("TEST %s: %0d checks passed, %0d errors, %0d cycles", test_name, env.checks_passed,
             error_count, cycle_count);
    if (error_count == 0 && env.checks_passed != 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
