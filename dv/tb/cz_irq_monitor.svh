class cz_irq_monitor;
  virtual cz_ctrl_if vif;
  bit level;
  longint unsigned rises;
  longint unsigned last_rise_cycle;
  local longint unsigned cycle;

  function new(virtual cz_ctrl_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      `CZ_NEXT_EDGE(vif.cb)
      cycle++;
      if (vif.cb.irq && !level) begin
        rises++;
        last_rise_cycle = cycle;
      end
      level = vif.cb.irq;
    end
  endtask

  function longint unsigned cycles();
    return cycle;
  endfunction

  // Returns once irq_o is seen high, or after max_cycles with seen = 0
  task wait_high(longint unsigned max_cycles, output bit seen);
    longint unsigned waited = 0;
    seen = 1'b0;
    while (waited < max_cycles) begin
      `CZ_NEXT_EDGE(vif.cb)
      waited++;
      if (vif.cb.irq) begin
        seen = 1'b1;
        return;
      end
    end
  endtask
endclass
