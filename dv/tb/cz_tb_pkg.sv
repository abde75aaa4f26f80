// Testbench classes for the top level of Cangzhou-HiZ.
package cz_tb_pkg;
  import cz_pkg::*;

  // A process that waits again within the same time step can be woken twice by
  // one clocking event in this simulator, so every wait checks that time moved on.
  `define CZ_NEXT_EDGE(CB) \
    begin \
      realtime entry_time; \
      entry_time = $realtime; \
      do @(CB); while ($realtime == entry_time); \
    end

  typedef bit [31:0] cz_words_t[$];
  typedef bit [AddrWidth-1:0] cz_addr_t;

  localparam int unsigned NumAxiIds = 1 << AxiIdWidth;

  // ===========================================================================
  // ERROR COUNT AND CLOCK EDGE
  // ===========================================================================
  int unsigned error_count;
  realtime last_edge_time = -1.0;  // set by the clock generator before each rise

  function automatic void tb_error(string message);
    error_count++;
    $error("%s", message);
  endfunction

  function automatic bit at_clock_edge();
    return $realtime == last_edge_time;
  endfunction

  // ===========================================================================
  // RANDOM SOURCE
  // ===========================================================================
  // Each component draws from its own xorshift stream so a seed replays the
  // same traffic whatever order the simulator runs the processes in.
  class cz_random;
    local bit [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {seed, stream ^ 32'h9E37_79B9} ^ 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      if (percent >= 100) return 1'b1;
      return (next() % 100) < percent;
    endfunction

    function bit chance_per_mille(int unsigned per_mille);
      if (per_mille >= 1000) return 1'b1;
      return (next() % 1000) < per_mille;
    endfunction
  endclass

  // ===========================================================================
  // KNOBS
  // ===========================================================================
  // Components read these every cycle, so a test can change them at any time.
  class cz_env_cfg;
    int unsigned seed = 1;
    int unsigned axi_min_latency = 4;
    int unsigned axi_max_latency = 40;
    int unsigned axi_ready_pct = 80;  // per channel per cycle, also R and B valid
    int unsigned result_ready_pct = 80;
    int unsigned hiz_ready_pct = 80;
    int unsigned input_valid_pct = 80;  // tile and packet valid after a gap
    longint unsigned watchdog_cycles = 200_000;
    int unsigned slverr_per_mille = 0;  // read bursts answered with SLVERR
    bit axi_write_latency_own = 1'b0;  // write responses use the two knobs below
    int unsigned axi_write_min_latency = 4;
    int unsigned axi_write_max_latency = 40;
    bit axi_write_ready_own = 1'b0;  // AW and W ready use the knob below
    int unsigned axi_write_ready_pct = 80;

    // Shader
    int unsigned shader_ready_pct = 80;  // sh_req_ready_i high in a cycle
    int unsigned shader_min_latency = 1;  // cycles from request to return
    int unsigned shader_max_latency = 40;
    bit shader_hold_returns = 1'b0;  // keep every quad, return nothing
    int unsigned shader_discard_pct = 10;  // whole quad discarded, late Z draws only
    int unsigned shader_sample_discard_pct = 15;  // per sample, late Z draws only
    int unsigned shader_extra_bits_pct = 20;  // return sets bits the request had clear
    int unsigned export_special_pct = 30;  // NaN, signed zeros, infinities, out of range
  endclass

  `include "cz_work_record.svh"
  `include "cz_qchannel_model.svh"
  `include "cz_apb_driver.svh"
  `include "cz_axi_mem.svh"
  `include "cz_irq_monitor.svh"
  `include "cz_tile_driver.svh"
  `include "cz_result_monitor.svh"
  `include "cz_packet_registry.svh"
  `include "cz_shader_model.svh"
  `include "cz_env.svh"

endpackage
