// Unit testbench of the tile cache banks: read grants and read data against a reference.
module tb_cz_tile_banks;
  import cz_pkg::*;
  import cz_tile_pkg::*;

  localparam int unsigned StreamReads = 400;
  localparam int unsigned RandomCycles = 6000;
  localparam int unsigned Watchdog = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  msaa_e msaa;
  logic rd_want, rd_space, rd_accept;
  tc_addr_t rd_addr;
  logic rd_data_valid;
  tc_word_t rd_data;
  logic wr_valid, wr_stencil;
  tc_addr_t wr_addr;
  tc_word_t wr_data;
  bank_mask_t gat_grant, gat_rvalid, fdw_grant, cdw_grant, bank_ce;
  logic [NumBanks-1:0][BankWidth-1:0] gat_depth;
  logic [NumBanks-1:0][StencilBankWidth-1:0] gat_sten;
  logic idle;

  assign rd_accept = rd_want && rd_space;

  cz_tile_banks dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .msaa_i          (msaa),
      .rd_accept_i     (rd_accept),
      .rd_addr_i       (rd_addr),
      .rd_space_o      (rd_space),
      .rd_data_valid_o (rd_data_valid),
      .rd_data_o       (rd_data),
      .wr_valid_i      (wr_valid),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .wr_stencil_i    (wr_stencil),
      .gat_req_i       ('0),
      .gat_row_i       ('0),
      .gat_grant_o     (gat_grant),
      .gat_rvalid_o    (gat_rvalid),
      .gat_depth_o     (gat_depth),
      .gat_sten_o      (gat_sten),
      .fdw_req_i       ('0),
      .fdw_row_i       ('0),
      .fdw_slices_i    ('0),
      .fdw_sten_we_i   (1'b0),
      .fdw_depth_i     ('0),
      .fdw_sten_i      ('0),
      .fdw_grant_o     (fdw_grant),
      .cdw_req_i       ('0),
      .cdw_row_i       ('0),
      .cdw_slices_i    ('0),
      .cdw_sten_we_i   (1'b0),
      .cdw_value_i     ('0),
      .cdw_sten_value_i('0),
      .cdw_grant_o     (cdw_grant),
      .bank_ce_o       (bank_ce),
      .idle_o          (idle)
  );

  // ===========================================================================
  // REFERENCE
  // ===========================================================================
  // Word contents by address. A read sees every write presented up to the
  // clock in which it is accepted.
  tc_word_t ref_word[int];

  typedef struct {
    longint   due;
    tc_addr_t addr;
    tc_word_t word;
  } exp_t;
  exp_t exp_q[$];

  // Write buffer of each bank at 4x, where packet slot p sits in bank p and
  // slot s in row s. Rows are held oldest first. A bank drains its oldest
  // entry in every clock without a datapath read, a write to a row still held
  // merges into it, and a read is accepted only if the bank holds at most two
  // entries after the clock.
  int buf_rows[NumBanks][$];
  logic prev_rd;
  int prev_rd_bank;
  logic model_on;

  function automatic int key(tc_addr_t a);
    return int'(a);
  endfunction

  function automatic tc_word_t random_word();
    tc_word_t w;
    for (int l = 0; l < PktSamples; l++) begin
      w.depth[l]   = $urandom();
      w.stencil[l] = 8'($urandom());
    end
    return w;
  endfunction

  // ===========================================================================
  // STIMULUS STATE
  // ===========================================================================
  typedef enum int {
    MODE_IDLE,
    MODE_STREAM,
    MODE_RANDOM
  } mode_e;

  function automatic logic holds(int rows[$], int row);
    foreach (rows[k]) if (rows[k] == row) return 1'b1;
    return 1'b0;
  endfunction

  mode_e mode;
  longint cycle, last_progress;
  tc_addr_t words[$];  // addresses written before the phase, read and written in it
  tc_addr_t load_q[$];  // first writes of the phase's words
  tc_addr_t stream_q[$];  // reads still to issue in a stream
  tc_addr_t wr_sched[longint];  // write of an accepted read, by clock
  int latency;  // clocks from a stream read's accept to its write
  int rd_pct, wr_pct;
  int wanted, granted, refused, merged_with_read, reads_done;

  task automatic fail(string msg);
    $display("[%0t] MISMATCH: %s", $time, msg);
    $fatal(1, "tb_cz_tile_banks failed");
  endtask

  // ===========================================================================
  // CLOCKED MODEL AND DRIVER
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      prev_rd <= 1'b0;
      prev_rd_bank <= 0;
    end else begin
      int rows[$];
      logic exp_space;
      int rd_bank, wr_bank;

      cycle <= cycle + 1;

      // Grant of the read presented in this clock
      if (model_on) begin
        rd_bank = int'(rd_addr.pkt_slot);
        wr_bank = int'(wr_addr.pkt_slot);
        rows = buf_rows[rd_bank];
        if (rows.size() != 0 && !(prev_rd && prev_rd_bank == rd_bank)) void'(rows.pop_front());
        if (wr_valid && wr_bank == rd_bank) begin
          if (!holds(rows, int'(wr_addr.slot))) rows.push_back(int'(wr_addr.slot));
          else if (prev_rd && prev_rd_bank == rd_bank) merged_with_read++;
        end
        exp_space = (rows.size() <= 2);
        if (rd_space !== exp_space)
          fail($sformatf(
               "bank %0d read space %b, expected %b (%0d entries after the clock)",
               rd_bank,
               rd_space,
               exp_space,
               rows.size()
               ));
      end

      // Write buffers after the clock
      if (model_on) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (buf_rows[b].size() != 0 && !(prev_rd && prev_rd_bank == b))
            void'(buf_rows[b].pop_front());
        end
        if (wr_valid) begin
          wr_bank = int'(wr_addr.pkt_slot);
          if (!holds(buf_rows[wr_bank], int'(wr_addr.slot)))
            buf_rows[wr_bank].push_back(int'(wr_addr.slot));
        end
        for (int b = 0; b < NumBanks; b++) begin
          if (buf_rows[b].size() > 3) fail($sformatf("bank %0d write buffer overflow", b));
        end
      end
      prev_rd <= rd_accept;
      prev_rd_bank <= int'(rd_addr.pkt_slot);

      // Reference: the write of this clock, then the read accepted in it
      if (wr_valid) begin
        tc_word_t w;
        w = ref_word[key(wr_addr)];
        w.depth = wr_data.depth;
        if (wr_stencil) w.stencil = wr_data.stencil;
        ref_word[key(wr_addr)] = w;
      end
      if (rd_want) begin
        wanted++;
        if (rd_accept) granted++;
        else refused++;
      end
      if (rd_accept) begin
        exp_t e;
        if (!ref_word.exists(key(rd_addr))) fail("read of a word never written");
        e.due  = cycle + TcReadLatency;
        e.addr = rd_addr;
        e.word = ref_word[key(rd_addr)];
        exp_q.push_back(e);
        if (mode == MODE_STREAM) wr_sched[cycle+longint'(latency)] = rd_addr;
        last_progress <= cycle;
      end

      // Read data
      if (rd_data_valid) begin
        exp_t e;
        if (exp_q.size() == 0) fail("read data without a read");
        e = exp_q.pop_front();
        if (e.due != cycle) fail($sformatf("read data after %0d clocks", cycle - e.due + 3));
        if (rd_data !== e.word)
          fail($sformatf(
               "read of slot %0d packet slot %0d returned other data", e.addr.slot, e.addr.pkt_slot
               ));
        reads_done++;
      end

      // Next clock
      rd_want  <= 1'b0;
      wr_valid <= 1'b0;
      if (load_q.size() != 0) begin
        wr_valid <= 1'b1;
        wr_addr <= load_q.pop_front();
        wr_data <= random_word();
        wr_stencil <= 1'b1;
      end else if (wr_sched.exists(cycle + 1)) begin
        wr_valid <= 1'b1;
        wr_addr <= wr_sched[cycle+1];
        wr_data <= random_word();
        wr_stencil <= 1'($urandom());
        wr_sched.delete(cycle + 1);
      end
      case (mode)
        MODE_STREAM: begin
          if (rd_accept) void'(stream_q.pop_front());
          if (stream_q.size() != 0) begin
            rd_want <= 1'b1;
            rd_addr <= stream_q[0];
          end
        end
        MODE_RANDOM: begin
          rd_want <= ($urandom_range(0, 99) < rd_pct);
          rd_addr <= words[$urandom_range(0, words.size()-1)];
          if ($urandom_range(0, 99) < wr_pct) begin
            wr_valid <= 1'b1;
            wr_addr <= words[$urandom_range(0, words.size()-1)];
            wr_data <= random_word();
            wr_stencil <= 1'($urandom());
          end
        end
        default: ;
      endcase

      if (mode != MODE_IDLE && cycle - last_progress > longint'(Watchdog))
        fail("watchdog: no read accepted");
    end
  end

  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  // Every word of the phase is written once and the buffers drain
  task automatic load_words();
    load_q = words;
    wait (load_q.size() == 0);
    repeat (3) @(posedge clk);
    wait (idle);
    @(posedge clk);
  endtask

  task automatic settle();
    mode = MODE_IDLE;
    wait (exp_q.size() == 0 && wr_sched.size() == 0);
    repeat (4) @(posedge clk);
    wait (idle);
    @(posedge clk);
    foreach (buf_rows[b]) begin
      if (buf_rows[b].size() != 0) fail($sformatf("bank %0d idle with entries in the model", b));
    end
    model_on = 1'b0;
  endtask

  // Every quad of the stream reads and writes one word, so each write after
  // the first merges while the next quad's read holds the bank
  task automatic one_word_stream(msaa_e m, int lat);
    tc_addr_t a;
    real rate;
    msaa = m;
    a.slot = 8'd5;
    a.pkt_slot = 3'd1;
    words.delete();
    words.push_back(a);
    load_words();
    stream_q.delete();
    repeat (StreamReads) stream_q.push_back(a);
    latency = lat;
    model_on = (m == MSAA_4X);
    wanted = 0;
    granted = 0;
    refused = 0;
    last_progress = cycle;
    mode = MODE_STREAM;
    wait (stream_q.size() == 0);
    settle();
    rate = real'(granted) / real'(wanted);
    $display("%0dx, write %0d clocks after the read: %0d of %0d read clocks granted (%.3f)",
             1 << m, lat, granted, wanted, rate);
    $display("METRIC bank_merge_stream_%0dx_lat%0d %.3f", 1 << m, lat, rate);
    if (refused != 0) fail("read refused beside a merging write");
  endtask

  // Two packets in a row on one bank with different rows, then two on
  // another bank. The first packet's entry waits behind the second packet's
  // reads, and drains while the other bank is read.
  task automatic bank_pair_stream(msaa_e m, int lat);
    tc_addr_t pick[NumBanks][$];
    int banks[$];
    real rate;
    msaa = m;
    for (int p = 0; p < (2 << m); p++) begin
      for (int s = 0; s < 64; s++) begin
        tc_addr_t a;
        int b;
        logic other_row;
        a.slot = 8'(s);
        a.pkt_slot = 3'(p);
        b = int'(word_bank(m, a));
        other_row = pick[b].size() == 1 && slot_row(m, pick[b][0].slot) != slot_row(m, a.slot);
        if (pick[b].size() == 0 || other_row) pick[b].push_back(a);
        if (pick[b].size() == 2 && banks.size() < 2 && !(b inside {banks})) banks.push_back(b);
      end
    end
    if (banks.size() < 2) fail("no two banks with two rows each");
    words.delete();
    foreach (banks[k]) words = {words, pick[banks[k]]};
    load_words();
    stream_q.delete();
    for (int n = 0; n < StreamReads / 32; n++) begin
      foreach (words[w]) repeat (8) stream_q.push_back(words[w]);
    end
    latency = lat;
    model_on = (m == MSAA_4X);
    wanted = 0;
    granted = 0;
    refused = 0;
    last_progress = cycle;
    mode = MODE_STREAM;
    wait (stream_q.size() == 0);
    settle();
    rate = real'(granted) / real'(wanted);
    $display(
        "%0dx, bank pairs, write %0d clocks after the read: %0d of %0d read clocks granted (%.3f)",
        1 << m, lat, granted, wanted, rate);
    $display("METRIC bank_pair_stream_%0dx_lat%0d %.3f", 1 << m, lat, rate);
    if (refused != 0) fail("read refused while a packet's entry waits behind the next packet");
  endtask

  task automatic random_phase(msaa_e m);
    msaa = m;
    words.delete();
    // Six rows on each of two banks, so that reads often hold a bank while
    // writes to three rows wait in its buffer
    for (int s = 0; s < 6; s++) begin
      for (int p = 0; p < 2; p++) begin
        tc_addr_t a;
        a.slot = 8'(s * 8 + (m == MSAA_4X ? 0 : 64));
        a.pkt_slot = 3'(p);
        words.push_back(a);
      end
    end
    load_words();
    rd_pct = 80;
    wr_pct = 60;
    model_on = (m == MSAA_4X);
    wanted = 0;
    granted = 0;
    refused = 0;
    last_progress = cycle;
    mode = MODE_RANDOM;
    repeat (RandomCycles) @(posedge clk);
    settle();
    $display("%0dx random: %0d of %0d read clocks granted", 1 << m, granted, wanted);
    if (refused == 0 || granted == 0) fail("random phase did not both grant and refuse reads");
  endtask

  initial begin
    msaa = MSAA_4X;
    rd_want = 1'b0;
    rd_addr = '0;
    wr_valid = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_stencil = 1'b0;
    mode = MODE_IDLE;
    model_on = 1'b0;
    latency = 4;
    merged_with_read = 0;
    reads_done = 0;
    last_progress = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    for (int m = 0; m < 3; m++) begin
      one_word_stream(msaa_e'(m), 4);
      one_word_stream(msaa_e'(m), 9);
      bank_pair_stream(msaa_e'(m), 4);
      bank_pair_stream(msaa_e'(m), 9);
    end
    for (int m = 0; m < 3; m++) random_phase(msaa_e'(m));

    $display("%0d reads checked, %0d writes merged beside a read at 4x", reads_done,
             merged_with_read);
    if (merged_with_read == 0) fail("no write merged beside a read");
    $display("TEST PASSED");
    $finish;
  end

endmodule
