// One burst that got SLVERR or DECERR
typedef struct {
  bit [3:0] id;
  bit write;
  bit [1:0] resp;
  cz_addr_t addr;
  int unsigned beats;
  longint unsigned cycle;
} cz_axi_failure_t;

// Watches the AXI port at the falling edge, where every signal has settled,
// and lists the failed bursts with their addresses
class cz_axi_watch;
  virtual cz_axi_if vif;
  cz_env env;
  axi_ax_t reads[NumAxiIds][$];
  axi_ax_t writes[NumAxiIds][$];
  bit read_failed[NumAxiIds];
  cz_axi_failure_t failures[$];
  longint unsigned bursts[NumAxiIds][2];  // per ID, read and write
  longint unsigned cycle;

  function new(cz_env env);
    this.env = env;
    vif = env.mem.vif;
  endfunction

  task run();
    fork
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          for (int id = 0; id < NumAxiIds; id++) begin
            reads[id].delete();
            writes[id].delete();
            read_failed[id] = 0;
          end
          continue;
        end
        sample();
      end
    join_none
  endtask

  function void sample();
    axi_ax_t ax;
    if (vif.ar_valid && vif.ar_ready) reads[vif.ar.id].push_back(vif.ar);
    if (vif.aw_valid && vif.aw_ready) writes[vif.aw.id].push_back(vif.aw);
    if (vif.r_valid && vif.r_ready) begin
      if (reads[vif.r.id].size() == 0) begin
        tb_error($sformatf("AXI R beat on id %0d with no read outstanding", vif.r.id));
        return;
      end
      if (vif.r.resp[1]) read_failed[vif.r.id] = 1;
      if (vif.r.last) begin
        ax = reads[vif.r.id].pop_front();
        bursts[vif.r.id][0]++;
        if (read_failed[vif.r.id]) record(ax, 0, vif.r.resp);
        read_failed[vif.r.id] = 0;
      end
    end
    if (vif.b_valid && vif.b_ready) begin
      if (writes[vif.b.id].size() == 0) begin
        tb_error($sformatf("AXI B on id %0d with no write outstanding", vif.b.id));
        return;
      end
      ax = writes[vif.b.id].pop_front();
      bursts[vif.b.id][1]++;
      if (vif.b.resp[1]) record(ax, 1, vif.b.resp);
    end
  endfunction

  function void record(axi_ax_t ax, bit write, bit [1:0] resp);
    cz_axi_failure_t failure;
    failure.id = ax.id;
    failure.write = write;
    failure.resp = resp;
    failure.addr = ax.addr;
    failure.beats = ax.len + 1;
    failure.cycle = cycle;
    failures.push_back(failure);
  endfunction
endclass

class cz_axi_error_check;
  cz_env env;
  cz_model_flow flow;
  cz_axi_watch watch;
  int unsigned applied;  // failures already marked in the model
  int unsigned first_since_clear;  // index of the first failure since IRQ_STATUS[1] was cleared
  bit meta_unknown[int unsigned];  // tiles whose metadata entry memory is undefined
  bit inject;
  int unsigned armed;
  int unsigned per_stream[NumAxiIds][2];
  cz_addr_t query_base;

  function new(cz_env env, cz_model_flow flow);
    this.env = env;
    this.flow = flow;
    watch = new(env);
  endfunction

  // A fault is armed only when the last one has fired, to keep the rate low
  task run_injector();
    fork
      forever begin
        env.wait_cycles($urandom_range(150, 600));
        if (!inject) continue;
        if (env.mem.read_errors_injected + env.mem.write_errors_injected < armed) continue;
        arm();
      end
      forever begin
        env.wait_cycles(1);
        apply_failures();
      end
    join_none
  endtask

  function void arm();
    cz_addr_t low;
    cz_addr_t high;
    bit [1:0] resp;
    resp = $urandom_range(1) ? AxiRespSlverr : AxiRespDecerr;
    case ($urandom_range(3))
      0: low = flow.model.surface.depth_base;
      1: low = flow.model.surface.stencil_base;
      2: low = flow.model.surface.meta_base;
      default: low = query_base;
    endcase
    high = low + 40'h1000_0000;
    if (low != query_base && $urandom_range(1)) env.mem.fail_next_read(low, high, resp);
    else env.mem.fail_next_write(low, high, resp);
    armed++;
  endfunction

  // Which tiles a failed burst touches, from its surface and address range
  function void tiles_of(cz_axi_failure_t failure, output int unsigned first, output int unsigned last,
                         output int kind);
    surface_t surface;
    longint unsigned offset;
    longint unsigned bytes;
    int unsigned m;
    surface = flow.model.surface;
    m = msaa_samples(surface.msaa);
    bytes = failure.beats * AxiBeatBytes;
    kind = -1;
    if (failure.addr >= surface.meta_base && failure.addr < surface.meta_base + 40'h1000_0000) begin
      offset = failure.addr - surface.meta_base;
      offset = offset & ~longint'(MetaLineBytes - 1);  // a whole line is filled or written
      first = offset / 8;
      last = (failure.addr - surface.meta_base + bytes - 1) / 8;
      last = last | (MetaEntriesPerLine - 1);
      kind = 2;
    end else if (failure.addr >= surface.stencil_base &&
                 failure.addr < surface.stencil_base + 40'h1000_0000) begin
      offset = failure.addr - surface.stencil_base;
      first = offset / (m * 64);
      last = (offset + bytes - 1) / (m * 64);
      kind = 1;
    end else if (failure.addr >= surface.depth_base &&
                 failure.addr < surface.depth_base + 40'h1000_0000) begin
      offset = failure.addr - surface.depth_base;
      first = offset / (m * 256);
      last = (offset + bytes - 1) / (m * 256);
      kind = 0;
    end
  endfunction

  // Undefined samples after each failure, from the Errors section of the
  // interface. Every result still owed may depend on them, so those are
  // masked whole.
  function void apply_failures();
    cz_axi_failure_t failure;
    int unsigned first;
    int unsigned last;
    int kind;
    int unsigned tiles;
    tiles = flow.model.layer_tiles() * flow.model.surface.layers;
    if (applied == watch.failures.size()) return;

    // The model runs commands only when it reaches them, so it catches up
    // first, or a later CLEAR would define the samples again.
    flow.model.run_commands();
    while (applied < watch.failures.size()) begin
      failure = watch.failures[applied];
      applied++;
      per_stream[failure.id][failure.write]++;
      $display("%t axi_errors: %s %s id %0d at %010h len %0d", $realtime,
               failure.write ? "write" : "read", failure.resp == AxiRespSlverr ? "SLVERR" : "DECERR",
               failure.id, failure.addr, failure.beats);
      if (failure.id == STR_QUERY) continue;
      tiles_of(failure, first, last, kind);
      if (kind < 0) begin
        tb_error($sformatf("failed burst at %010h outside every surface", failure.addr));
        continue;
      end
      for (int unsigned index = first; index <= last && index < tiles; index++) begin
        for (int unsigned sample = 0; sample < msaa_samples(flow.model.surface.msaa); sample++) begin
          // A fill or write of one plane leaves the other alone, but metadata
          // and clear traffic decide both
          if (kind != 1 || failure.id != STR_TILE) flow.model.mark_depth_undefined(index, sample);
          if (kind != 0 || failure.id != STR_TILE) flow.model.mark_stencil_undefined(index, sample);
        end
        if (kind == 2 && (failure.write || failure.id == STR_CLEAR)) meta_unknown[index] = 1;
      end
      flow.model.unknown_outstanding();
    end
  endfunction

  // Registers against the failures seen, on a quiet port
  task check_registers(string where);
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] count;
    bit [31:0] irq;
    cz_axi_failure_t first;
    bit matched;
    env.wait_cycles(64);
    apply_failures();
    env.read_reg(RegAxiErrCount, count);
    env.check(count == 32'(watch.failures.size()), $sformatf(
              "%s: AXI_ERR_COUNT %0d, %0d failed bursts seen", where, count, watch.failures.size()));
    env.read_reg(RegAxiErrInfo, info);
    env.read_reg(RegAxiErrAddrLo, low);
    env.read_reg(RegAxiErrAddrHi, high);
    env.read_reg(RegIrqStatus, irq);
    if (first_since_clear == watch.failures.size()) begin
      env.check(info == 0 && low == 0 && high == 0 && !irq[1], $sformatf(
                "%s: no failure since the clear, AXI_ERR_INFO %08h address %02h%08h IRQ_STATUS %08h",
                where, info, high[7:0], low, irq));
      return;
    end

    // Failures that reached the block in one cycle are equally first
    matched = 0;
    for (int i = first_since_clear; i < watch.failures.size(); i++) begin
      first = watch.failures[i];
      if (first.cycle != watch.failures[first_since_clear].cycle) break;
      if (info == {1'b1, 24'h0, first.resp, first.write, first.id} &&
          {high[7:0], low} == first.addr && high[31:8] == 0)
        matched = 1;
    end
    first = watch.failures[first_since_clear];
    env.check(matched, $sformatf(
              "%s: AXI_ERR_INFO %08h address %02h%08h, first failure was %s id %0d resp %0d at %010h",
              where, info, high[7:0], low, first.write ? "write" : "read", first.id, first.resp,
              first.addr));
    env.check(irq[1], $sformatf("%s: IRQ_STATUS %08h without the AXI error bit", where, irq));
    env.write_reg(RegIrqStatus, 32'h2);
    env.expect_reg(RegAxiErrInfo, 0, '1, {where, ": AXI_ERR_INFO after clearing"});
    env.expect_reg(RegAxiErrAddrLo, 0, '1, {where, ": AXI_ERR_ADDR_LO after clearing"});
    env.expect_reg(RegAxiErrAddrHi, 0, '1, {where, ": AXI_ERR_ADDR_HI after clearing"});
    env.expect_reg(RegIrqStatus, 0, 32'h2, {where, ": IRQ_STATUS[1] after clearing"});
    env.expect_reg(RegAxiErrCount, count, '1, {where, ": AXI_ERR_COUNT after clearing"});
    first_since_clear = watch.failures.size();
  endtask

  // Image of one layer, skipping undefined samples and undefined metadata
  function void check_image(int unsigned layer);
    depth_t wanted;
    stencil_t wanted_stencil;
    int unsigned index;
    int unsigned mismatches;
    longint key;
    longint unsigned compared;
    string problem;
    int unsigned m;
    m = msaa_samples(flow.model.surface.msaa);
    mismatches = 0;
    compared = 0;
    for (int unsigned tile = 0; tile < flow.model.layer_tiles(); tile++) begin
      index = layer * flow.model.layer_tiles() + tile;
      for (int unsigned sample = 0; sample < m; sample++) begin
        for (int unsigned pixel = 0; pixel < BlockSamples; pixel++) begin
          key = cz_ref_model::sample_key(index, sample, pixel % 8, pixel / 8);
          if (flow.model.read_depth(key, wanted)) begin
            compared++;
            if (env.mem.read_word32(flow.model.depth_address(index, sample, pixel % 8, pixel / 8)
                ) != wanted) begin
              mismatches++;
              if (mismatches <= 8)
                tb_error($sformatf("axi_errors: layer %0d tile %0d sample %0d pixel %0d depth %08h, expected %08h",
                         layer, tile, sample, pixel, env.mem.read_word32(
                         flow.model.depth_address(index, sample, pixel % 8, pixel / 8)), wanted));
            end
          end
          if (flow.model.read_stencil(key, wanted_stencil)) begin
            compared++;
            if (env.mem.read_byte(flow.model.stencil_address(index, sample, pixel % 8, pixel / 8)
                ) != wanted_stencil) begin
              mismatches++;
              if (mismatches <= 8)
                tb_error($sformatf("axi_errors: layer %0d tile %0d sample %0d pixel %0d stencil %02h, expected %02h",
                         layer, tile, sample, pixel, env.mem.read_byte(
                         flow.model.stencil_address(index, sample, pixel % 8, pixel / 8)),
                         wanted_stencil));
            end
          end
        end
      end
      if (meta_unknown.exists(index)) continue;
      problem = flow.model.check_meta(index, env.mem.read_word64(flow.model.meta_address(index)));
      compared++;
      if (problem != "") begin
        mismatches++;
        if (mismatches <= 8)
          tb_error($sformatf("axi_errors: layer %0d tile %0d metadata %016h: %s", layer, tile,
                             env.mem.read_word64(flow.model.meta_address(index)), problem));
      end
    end
    env.check(mismatches == 0, $sformatf("axi_errors: layer %0d image has %0d mismatches", layer,
                                         mismatches));
    $display("axi_errors: layer %0d image checked, %0d values compared, %0d mismatches", layer,
             compared, mismatches);
  endfunction
endclass

task automatic test_axi_errors(cz_env env);
  localparam cz_addr_t QueryBase = 40'h06_0000_0000;
  cz_model_flow flow;
  cz_scene shapes;
  cz_axi_error_check errors;
  bit [31:0] words[$];
  int unsigned draw_id;
  flow = new(env, "axi_errors");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 1414));
  flow.start_checker();
  errors = new(env, flow);
  errors.query_base = QueryBase;
  errors.watch.run();
  draw_id = 0;

  // 128 tiles of 512 bytes at 2x over two layers, more than the tile cache holds
  flow.set_surface(128, 64, 2, MSAA_2X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h40);
  shapes = new(128, 64, 2, MSAA_2X, FMT_D24);
  shapes.min_side = 8.0;
  shapes.max_side = 96.0;
  shapes.min_depth = 0.0;
  shapes.max_depth = 1.0;
  flow.flush_and_wait(100_000);
  errors.run_injector();

  for (int round = 0; round < 6; round++) begin
    errors.inject = 1;
    cz_ref_model::encode_query_begin(words, round % NumQuerySlots);
    flow.command(words);
    for (int draw = 0; draw < 8; draw++) begin
      draw_id = (draw_id + 1) % 256;
      queue_random_draw(flow, shapes, draw_id, 2, 6);
      if (draw == 3) begin
        case (round % 3)
          0: flow.clear(1, 0, flow.raster.encode_depth(0.9), 0);
          1: flow.clear(0, 1, 0, 8'h11 * round);
          default: flow.clear(1, 1, flow.raster.encode_depth(0.8), 8'h22);
        endcase
      end
      if (draw == 5) begin
        flow.fence_value++;
        cz_ref_model::encode_flush(words, flow.fence_value);
        flow.command(words);
      end
    end
    cz_ref_model::encode_query_end(words, round % NumQuerySlots, QueryBase + round * 64);
    flow.command(words);
    for (int layer = 0; layer < 2; layer++) flow.decompress(layer);
    flow.flush_and_wait(100_000);

    // Quiet port for the image and the registers
    errors.inject = 0;
    flow.flush_and_wait(100_000);
    errors.check_registers($sformatf("round %0d", round));
    for (int layer = 0; layer < 2; layer++) errors.check_image(layer);
  end

  for (int id = 0; id < NumStreams; id++)
    $display("axi_errors: stream %0d failed reads %0d writes %0d of %0d reads %0d writes", id,
             errors.per_stream[id][0], errors.per_stream[id][1], errors.watch.bursts[id][0],
             errors.watch.bursts[id][1]);
  env.check(errors.watch.failures.size() != 0, "no AXI error was injected");
  flow.finish();
endtask
`CZ_TEST(axi_errors)
