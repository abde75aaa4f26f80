// Quiescence drains whose write-back gets an error response
class cz_drain_error_check extends cz_quiesce_check;
  cz_model_flow flow;
  cz_axi_error_check errors;
  longint unsigned injected_before;  // write faults fired before the request
  string plane;
  int unsigned accepts;

  function new(cz_model_flow flow, cz_axi_error_check errors);
    this.flow   = flow;
    this.errors = errors;
  endfunction

  // The error registers and irq_o are read and cleared while quiesced
  virtual task at_accept(cz_qchannel_model qchannel);
    cz_env env;
    bit [31:0] status;
    string where;
    env   = flow.env;
    where = $sformatf("drain with a failed %s write-back", plane);
    accepts++;
    env.wait_cycles(2);
    env.check(env.mem.quiet(), $sformatf(
              "%s: accepted with %0d reads and %0d writes outstanding",
              where,
              env.mem.outstanding_reads(),
              env.mem.outstanding_writes()
              ));
    env.check(env.mem.write_errors_injected == injected_before + 1, $sformatf(
              "%s: %0d write faults fired during the drain, expected 1",
              where,
              env.mem.write_errors_injected - injected_before
              ));
    env.read_reg(RegStatus, status);
    env.check(status[3], $sformatf("%s: STATUS 0x%08h has bit 3 clear", where, status));
    env.check(env.irq.level, $sformatf("%s: irq_o low with IRQ_STATUS[1] enabled", where));
    errors.check_registers(where);
    env.wait_cycles(4);
    env.check(!env.irq.level, $sformatf("%s: irq_o high after clearing IRQ_STATUS[1]", where));
  endtask
endclass

task automatic test_qchannel_drain_write_error(cz_env env);
  localparam int unsigned Layers = 2;
  cz_model_flow flow;
  cz_scene shapes;
  cz_axi_error_check errors;
  cz_drain_error_check drain_check;
  cz_addr_t low;
  int unsigned draw_id;
  int unsigned quiet;
  string planes[3] = '{"depth", "stencil", "metadata"};
  flow = new(env, "qchannel_drain_write_error");
  flow.stress();
  env.cfg.watchdog_cycles = 3_000_000;
  void'($urandom(env.cfg.seed + 5151));
  flow.start_checker();
  errors = new(env, flow);
  errors.watch.run();
  drain_check = new(flow, errors);
  env.qchannel.accept_check = drain_check;
  draw_id = 0;

  flow.set_surface(64, 48, Layers, MSAA_2X, FMT_D24);
  flow.clear(1, 1, 32'h00FF_FFFF, 8'h10);
  shapes = new(64, 48, Layers, MSAA_2X, FMT_D24);
  shapes.min_side = 8.0;
  shapes.max_side = 48.0;
  env.write_reg(RegIrqEnable, 32'h2);

  // DIRTY LINES, THEN A REQUEST
  // The fault is armed once the port has been quiet, so the first write to
  // the plane after it is one of the drain's.
  for (int unsigned round = 0; round < 6; round++) begin
    repeat (3) begin
      draw_id = (draw_id + 1) % 256;
      queue_random_draw(flow, shapes, draw_id, Layers, 5);
    end
    flow.wait_model();
    quiet = 0;
    while (quiet < 32) begin
      env.wait_cycles(1);
      quiet = env.mem.quiet() ? quiet + 1 : 0;
    end
    case (round % 3)
      0: low = flow.model.surface.depth_base;
      1: low = flow.model.surface.stencil_base;
      default: low = flow.model.surface.meta_base;
    endcase
    drain_check.plane = planes[round%3];
    drain_check.injected_before = env.mem.write_errors_injected;
    env.mem.fail_next_write(low, low + 40'h1000_0000, round < 3 ? AxiRespSlverr : AxiRespDecerr);
    qchannel_expect(env, 1, {"drain with a failed ", planes[round%3], " write-back"});
  end
  env.check(drain_check.accepts == 6, $sformatf(
            "qchannel_drain_write_error: %0d drains checked, expected 6", drain_check.accepts));

  // WORK AFTER THE EXITS
  draw_id = (draw_id + 1) % 256;
  queue_random_draw(flow, shapes, draw_id, Layers, 5);
  flow.wait_model();
  for (int unsigned layer = 0; layer < Layers; layer++) flow.decompress(layer);
  flow.flush_and_wait();
  for (int unsigned layer = 0; layer < Layers; layer++) errors.check_image(layer);
  errors.check_registers("after the drains");
  flow.finish();
  qchannel_finish(env);
endtask
`CZ_TEST(qchannel_drain_write_error)
