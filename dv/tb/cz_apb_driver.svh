class cz_apb_driver;
  virtual cz_apb_if vif;
  local semaphore bus;
  int unsigned max_wait_cycles = 64;  // PREADY is expected at once
  longint unsigned transfers;
  longint unsigned error_responses;

  function new(virtual cz_apb_if vif);
    this.vif = vif;
    bus = new(1);
  endfunction

  task idle();
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pstrb <= 4'hF;
    vif.cb.pprot <= 3'b000;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

  // Setup phase starts on the clock edge the caller is at, so a task called
  // right after a reset release lands in the first cycle out of reset.
  task transfer(bit is_write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int unsigned waited;
    bus.get();
    if (!at_clock_edge()) @(vif.cb);

    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= is_write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= is_write ? wdata : '0;
    vif.cb.pstrb <= 4'hF;
    vif.cb.pprot <= 3'b000;
    `CZ_NEXT_EDGE(vif.cb)

    vif.cb.penable <= 1'b1;
    `CZ_NEXT_EDGE(vif.cb)
    waited = 0;
    while (!vif.cb.pready) begin
      waited++;
      if (waited > max_wait_cycles) begin
        tb_error($sformatf(
                 "APB %s at 0x%03h: no PREADY after %0d cycles",
                 is_write ? "write" : "read",
                 addr,
                 waited
                 ));
        break;
      end
      `CZ_NEXT_EDGE(vif.cb)
    end
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    idle();
    transfers++;
    if (slverr) error_responses++;
    bus.put();
  endtask
endclass
