// Every port offered a transfer from the first cycle after a reset in which
// the specification allows one, and the outcome checked by the model
class cz_port_window;
  typedef enum int unsigned {
    PORT_APB,
    PORT_TILE,
    PORT_HIZ,
    PORT_PACKET,
    PORT_RESULT,
    PORT_SH_REQ,
    PORT_SH_RET,
    PORT_AR,
    PORT_R,
    PORT_AW,
    PORT_W,
    PORT_B,
    NUM_PORTS
  } port_e;

  localparam int unsigned ClosedCycles = 3;  // cycles after the rst_ni rise with every port closed

  virtual cz_ctrl_if ctrl;
  virtual cz_apb_if apb;
  virtual cz_axi_if axi;
  virtual cz_tile_if tile;
  virtual cz_packet_if packet;
  virtual cz_shader_if shader;

  longint unsigned since_release;  // cycle 1 is the first one with rst_ni high
  longint unsigned first_offer[NUM_PORTS];  // 0 until seen
  longint unsigned first_transfer[NUM_PORTS];
  longint unsigned accept_cycle;  // first cycle with qaccept_no high, 0 until seen
  int unsigned reset_channel_high;  // reset cycles with qaccept_no or qdeny_o high
  int unsigned open_errors;

  function new(cz_env env);
    ctrl = env.ctrl;
    apb = env.apb.vif;
    axi = env.mem.vif;
    tile = env.driver.tile_vif;
    packet = env.driver.packet_vif;
    shader = env.shader;
    restart();
  endfunction

  function void restart();
    foreach (first_offer[i]) begin
      first_offer[i] = 0;
      first_transfer[i] = 0;
    end
    accept_cycle = 0;
  endfunction

  local function void note(port_e port, bit offered, bit taken);
    if (offered && first_offer[port] == 0) first_offer[port] = since_release;
    if (offered && taken && first_transfer[port] == 0) first_transfer[port] = since_release;
  endfunction

  // Sampled between edges, so every value is the one of the cycle that ends
  // at the next edge
  task run();
    fork
      forever begin
        @(negedge ctrl.clk);
        if (!ctrl.rst_n) begin
          if (since_release != 0) reset_channel_high = 0;
          since_release = 0;
          if (ctrl.qaccept_n !== 1'b0 || ctrl.qdeny !== 1'b0) reset_channel_high++;
          continue;
        end
        since_release++;
        if (ctrl.qaccept_n === 1'b1 && accept_cycle == 0) accept_cycle = since_release;
        if (since_release <= ClosedCycles) check_closed();
        note(PORT_APB, apb.psel, apb.penable && apb.pready);
        note(PORT_TILE, tile.tile_valid, tile.tile_ready);
        note(PORT_HIZ, tile.hiz_valid, tile.hiz_ready);
        note(PORT_PACKET, packet.packet_valid, packet.packet_ready);
        note(PORT_RESULT, packet.result_valid, packet.result_ready);
        note(PORT_SH_REQ, shader.request_valid, shader.request_ready);
        note(PORT_SH_RET, shader.return_valid, shader.return_ready);
        note(PORT_AR, axi.ar_valid, axi.ar_ready);
        note(PORT_R, axi.r_valid, axi.r_ready);
        note(PORT_AW, axi.aw_valid, axi.aw_ready);
        note(PORT_W, axi.w_valid, axi.w_ready);
        note(PORT_B, axi.b_valid, axi.b_ready);
      end
    join_none
  endtask

  local function void check_closed();
    bit [15:0] outputs;
    outputs = {
      apb.pready,
      ctrl.irq,
      ctrl.qactive,
      tile.tile_ready,
      tile.hiz_valid,
      packet.packet_ready,
      packet.result_valid,
      shader.request_valid,
      shader.return_ready,
      axi.ar_valid,
      axi.r_ready,
      axi.aw_valid,
      axi.w_valid,
      axi.b_ready,
      2'b00
    };
    if (outputs != '0) begin
      open_errors++;
      tb_error($sformatf(
               "cycle %0d after the rst_ni rise: outputs %016b not all low (pready irq qactive tile_ready hiz_valid pkt_ready res_valid sh_req_valid sh_ret_ready ar_valid r_ready aw_valid w_valid b_ready)",
               since_release,
               outputs
               ));
    end
  endfunction
endclass

// Reset with traffic in flight, then commands, tiles, packets and returns at
// the earliest cycle each is allowed, and a checked image
task automatic first_cycle_round(cz_env env, cz_model_flow flow, cz_port_window window,
                                 int unsigned round, int unsigned draw_id, depth_t values[$]);
  longint unsigned draw_pushed;
  bit [31:0] words[$];
  bit slverr;
  string what;
  what = $sformatf("reset_first_cycle round %0d", round);

  // Every ready high, no gaps, and memory and shader answering as soon as they may
  flow.full_speed();
  env.cfg.axi_min_latency = 0;
  env.cfg.axi_max_latency = 0;
  env.cfg.axi_write_ready_pct = 100;
  env.cfg.shader_ready_pct = 100;
  shader_knobs(env, 0, 0, 0, 0);

  env.reset($urandom_range(2, 12));
  window.restart();
  flow.model.reset();
  flow.model.name = what;

  // The surface words are pushed without a CMD_SPACE read, because the FIFO
  // is empty after reset, so the first access is a CMD_PUSH write set up on
  // the edge where rst_ni rises
  cz_ref_model::encode_surface(words, 1, MSAA_4X, FMT_D24, cz_model_flow::DepthBase,
                               cz_model_flow::StencilBase, cz_model_flow::MetaBase, 64, 32);
  flow.raster.set_surface(FMT_D24, MSAA_4X, 64, 32);
  flow.model.add_command(words);
  env.registry.take_command(words);
  foreach (words[i]) begin
    env.apb.write(RegCmdPush, words[i], slverr);
    env.check(!slverr, $sformatf("%s: CMD_PUSH %0d after reset refused", what, i));
  end
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h3C);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(draw_id[7:0], 1'b1);
  draw_pushed = window.since_release;

  // The draw's tiles go to the driver right after the DRAW_BEGIN push
  for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
      flow.raster.value_tile(draw_id[7:0], 0, tile_x, tile_y, values, 80);
  flow.raster.end_draw(draw_id[7:0]);
  flow.send();
  late_settle(env, flow, what);
  flow.decompress_and_check(0, 1);

  $display(
      "%s: first offer and transfer by cycle after the rst_ni rise: APB %0d/%0d, tile %0d/%0d (DRAW_BEGIN pushed in %0d), HiZ %0d/%0d, packet %0d/%0d, result %0d/%0d, shader request %0d/%0d, return %0d/%0d, AR %0d/%0d, R %0d/%0d, AW %0d/%0d, W %0d/%0d, B %0d/%0d",
      what, window.first_offer[cz_port_window::PORT_APB],
      window.first_transfer[cz_port_window::PORT_APB],
      window.first_offer[cz_port_window::PORT_TILE],
      window.first_transfer[cz_port_window::PORT_TILE], draw_pushed,
      window.first_offer[cz_port_window::PORT_HIZ], window.first_transfer[cz_port_window::PORT_HIZ],
      window.first_offer[cz_port_window::PORT_PACKET],
      window.first_transfer[cz_port_window::PORT_PACKET],
      window.first_offer[cz_port_window::PORT_RESULT],
      window.first_transfer[cz_port_window::PORT_RESULT],
      window.first_offer[cz_port_window::PORT_SH_REQ],
      window.first_transfer[cz_port_window::PORT_SH_REQ],
      window.first_offer[cz_port_window::PORT_SH_RET],
      window.first_transfer[cz_port_window::PORT_SH_RET],
      window.first_offer[cz_port_window::PORT_AR], window.first_transfer[cz_port_window::PORT_AR],
      window.first_offer[cz_port_window::PORT_R], window.first_transfer[cz_port_window::PORT_R],
      window.first_offer[cz_port_window::PORT_AW], window.first_transfer[cz_port_window::PORT_AW],
      window.first_offer[cz_port_window::PORT_W], window.first_transfer[cz_port_window::PORT_W],
      window.first_offer[cz_port_window::PORT_B], window.first_transfer[cz_port_window::PORT_B]);

  // The access set up on the release edge completes in the first open cycle
  env.check(window.first_offer[cz_port_window::PORT_APB] == 1, $sformatf(
            "%s: first APB setup phase in cycle %0d, not 1",
            what,
            window.first_offer[cz_port_window::PORT_APB]
            ));
  env.check(window.first_transfer[cz_port_window::PORT_APB] == cz_port_window::ClosedCycles + 1,
            $sformatf(
            "%s: first APB access completed in cycle %0d, not %0d",
            what,
            window.first_transfer[cz_port_window::PORT_APB],
            cz_port_window::ClosedCycles + 1
            ));

  // Q-channel as the AMBA Low Power Interface resets it: both outputs low in
  // reset, Q_EXIT with qreq_ni high, and Q_RUN in the exit cycle. No tile and no
  // AXI address is taken before qaccept_no is high.
  env.check(
      window.reset_channel_high == 0, $sformatf(
      "%s: qaccept_no or qdeny_o high in %0d cycles of the reset", what, window.reset_channel_high
      ));
  env.check(window.accept_cycle == cz_qchannel_model::ResetAcceptCycle, $sformatf(
            "%s: qaccept_no high first in cycle %0d after the rst_ni rise, expected cycle %0d",
            what,
            window.accept_cycle,
            cz_qchannel_model::ResetAcceptCycle
            ));
  foreach (window.first_transfer[port])
    if (port == cz_port_window::PORT_TILE || port == cz_port_window::PORT_AR ||
      port == cz_port_window::PORT_AW)
      env.check(window.first_transfer[port] >= window.accept_cycle, $sformatf(
                "%s: port %s took a transfer in cycle %0d, before qaccept_no rose in cycle %0d",
                what,
                cz_port_window::port_e'(port),
                window.first_transfer[port],
                window.accept_cycle
                ));

  // A tile may be offered once its DRAW_BEGIN has been pushed. The driver
  // puts a beat out on the next edge or, when it ran first in that time
  // step, the one after.
  env.check(
      window.first_offer[cz_port_window::PORT_TILE] > draw_pushed &&
            window.first_offer[cz_port_window::PORT_TILE] <= draw_pushed + 2,
      $sformatf(
      "%s: first tile offered in cycle %0d, DRAW_BEGIN pushed in cycle %0d",
      what,
      window.first_offer[cz_port_window::PORT_TILE],
      draw_pushed
      ));

  // Each return is offered in the cycle after the request that allows it
  env.check(
      window.first_offer[cz_port_window::PORT_R] == window.first_transfer[cz_port_window::PORT_AR] + 1,
      $sformatf(
      "%s: first R beat offered in cycle %0d, first AR in cycle %0d",
      what,
      window.first_offer[cz_port_window::PORT_R],
      window.first_transfer[cz_port_window::PORT_AR]
      ));
  env.check(
      window.first_offer[cz_port_window::PORT_SH_RET] ==
                window.first_transfer[cz_port_window::PORT_SH_REQ] + 1,
      $sformatf(
      "%s: first shader return offered in cycle %0d, first request in cycle %0d",
      what,
      window.first_offer[cz_port_window::PORT_SH_RET],
      window.first_transfer[cz_port_window::PORT_SH_REQ]
      ));

  for (int port = 0; port < cz_port_window::NUM_PORTS; port++) begin
    env.check(window.first_transfer[port] > cz_port_window::ClosedCycles, $sformatf(
              "%s: port %s had no transfer after the reset, or one in cycle %0d",
              what,
              cz_port_window::port_e'(port),
              window.first_transfer[port]
              ));
  end
endtask

task automatic test_reset_first_cycle(cz_env env);
  cz_model_flow flow;
  cz_port_window window;
  depth_t values[$];
  flow = new(env, "reset_first_cycle");
  env.cfg.watchdog_cycles = 2_000_000;
  void'($urandom(env.cfg.seed + 4242));
  flow.start_checker();
  window = new(env);
  window.run();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // Reset of an idle block
  first_cycle_round(env, flow, window, 0, 1, values);

  // Resets in mid-traffic with late quads at the shader and fills on AXI
  for (int unsigned round = 1; round < 3; round++) begin
    flow.stress();
    shader_knobs(env, 20, 200, 10, 10);
    flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LEQUAL));
    flow.draw_begin(8'(10 + round), 1'b1);
    for (int unsigned tile_y = 0; tile_y < 4; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 8; tile_x++)
    flow.raster.value_tile(8'(10 + round), 0, tile_x, tile_y, values, 80);
    flow.raster.end_draw(8'(10 + round));
    flow.send();
    wait_held(env, 8, 50_000);
    env.wait_cycles($urandom_range(0, 100));
    $display(
        "reset_first_cycle: reset with %0d quads at the shader, %0d reads and %0d writes outstanding",
        env.shader_model.held_count(), env.mem.outstanding_reads(), env.mem.outstanding_writes());
    first_cycle_round(env, flow, window, round, 20 + round, values);
  end
  env.check(window.open_errors == 0, $sformatf(
            "reset_first_cycle: %0d cycles with a port open too early", window.open_errors));
  flow.finish();
endtask
`CZ_TEST(reset_first_cycle)
