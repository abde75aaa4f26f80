// Unit testbench of the packet join against a queue model.
module tb_cz_pkt_join;
  import cz_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned NumTiles = 3_000;

  logic clk;
  logic rst_n;
  surface_t surface;
  logic job_valid;
  logic job_ready;
  tile_job_t job;
  logic pkt_valid;
  logic pkt_ready;
  packet_t pkt;
  logic req_valid;
  logic req_ready;
  pkt_req_t req;
  logic idle;

  cz_pkt_join dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .surface_i  (surface),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i      (job),
      .pkt_valid_i(pkt_valid),
      .pkt_ready_o(pkt_ready),
      .pkt_i      (pkt),
      .req_valid_o(req_valid),
      .req_ready_i(req_ready),
      .req_o      (req),
      .idle_o     (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STATE
  tile_job_t jobs_sent[$];  // every job accepted, in order
  int packets_left[$];  // packets still to send per generated tile
  pkt_req_t exp_reqs[$];
  int job_head;
  int tiles_generated;
  int tiles_done;
  int packets_of_tile;
  int packet_index;
  longint cycle;
  longint total_packets;
  longint total_reqs;
  int job_pct;
  int pkt_pct;
  int req_pct;
  bit job_taken;
  bit pkt_taken;
  bit measuring;
  longint measure_cycles;
  longint measure_packets;

  function automatic void fail(string message);
    $fatal(1, "tb_cz_pkt_join [%0d]: %s", cycle, message);
  endfunction

  function automatic tile_job_t random_job();
    tile_job_t j;
    j.slot = 8'($urandom());
    j.ctx = ctx_t'($urandom());
    j.answer = ($urandom_range(0, 2) == 0) ? HIZ_ACCEPT : HIZ_FINE;
    j.back_facing = $urandom_range(0, 1);
    j.use_stencil = $urandom_range(0, 1);
    j.layer = 8'($urandom());
    j.tile_x = 9'($urandom());
    j.tile_y = 9'($urandom());
    return j;
  endfunction

  function automatic packet_t next_packet();
    packet_t p;
    p.pkt_slot = 3'(packet_index);
    p.coverage = $urandom();
    for (int i = 0; i < PktSamples; i++) p.depth[i] = $urandom();
    p.tag  = 16'($urandom());
    p.last = (packet_index == packets_of_tile - 1);
    return p;
  endfunction

  task automatic drive_inputs();
    if (job_taken || !job_valid) begin
      job_valid = 1'b0;
      if (tiles_generated < NumTiles && $urandom_range(0, 99) < job_pct) begin
        job = random_job();
        job_valid = 1'b1;
      end
    end
    job_taken = 1'b0;

    if (pkt_taken || !pkt_valid) begin
      pkt_valid = 1'b0;
      if (tiles_done < NumTiles && $urandom_range(0, 99) < pkt_pct) begin
        pkt = next_packet();
        pkt_valid = 1'b1;
      end
    end
    pkt_taken = 1'b0;

    req_ready = ($urandom_range(0, 99) < req_pct);
  endtask

  task automatic sample_outputs();
    pkt_req_t  exp;
    tile_job_t head;

    if (idle && (exp_reqs.size() != 0 || job_head < jobs_sent.size()))
      fail("idle while holding work");

    if (pkt_valid && !pkt_ready && job_head < jobs_sent.size() && exp_reqs.size() == 0)
      fail("packet refused with a job waiting and an empty output");

    if (job_valid && job_ready) begin
      jobs_sent.push_back(job);
      tiles_generated++;
      job_taken = 1'b1;
    end

    if (pkt_valid && pkt_ready) begin
      if (job_head >= jobs_sent.size()) fail("packet taken without a job");
      head = jobs_sent[job_head];
      exp = '0;
      exp.req.slot = head.slot;
      exp.req.pkt_slot = pkt.pkt_slot;
      exp.req.ctx = head.ctx;
      exp.req.force_pass = (head.answer == HIZ_ACCEPT);
      exp.req.back_facing = head.back_facing;
      exp.req.use_stencil = head.use_stencil;
      exp.req.coverage = pkt.coverage;
      exp.req.depth = pkt.depth;
      exp.req.tag = pkt.tag;
      exp.req.release_tile = pkt.last;
      exp.layer = head.layer;
      exp.tile_x = head.tile_x;
      exp.tile_y = head.tile_y;
      exp_reqs.push_back(exp);
      if (pkt.last) begin
        job_head++;
        tiles_done++;
        packet_index = 0;
        packets_of_tile = $urandom_range(1, 8);
      end else begin
        packet_index++;
      end
      pkt_taken = 1'b1;
      total_packets++;
      if (measuring) measure_packets++;
    end
    if (measuring) measure_cycles++;

    if (req_valid && req_ready) begin
      if (exp_reqs.size() == 0) fail("unexpected request");
      exp = exp_reqs.pop_front();
      if (req !== exp) begin
        fail($sformatf(
             "request tag %h slot %h ctx %0d release %0b tile %0d/%0d,%0d, expected %h %h %0d %0b %0d/%0d,%0d",
             req.req.tag,
             req.req.slot,
             req.req.ctx,
             req.req.release_tile,
             req.layer,
             req.tile_x,
             req.tile_y,
             exp.req.tag,
             exp.req.slot,
             exp.req.ctx,
             exp.req.release_tile,
             exp.layer,
             exp.tile_x,
             exp.tile_y
             ));
      end
      total_reqs++;
    end

    if (cycle > WatchdogCycles) fail("watchdog");
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    #1;
    drive_inputs();
    #3;
    sample_outputs();
  endtask

  initial begin
    real rate;
    rst_n = 1'b0;
    surface = '0;
    surface.msaa = MSAA_4X;
    job_valid = 1'b0;
    pkt_valid = 1'b0;
    req_ready = 1'b0;
    job = '0;
    pkt = '0;
    packet_index = 0;
    packets_of_tile = $urandom_range(1, 8);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Random traffic, packets often ahead of their jobs
    job_pct = 30;
    pkt_pct = 80;
    req_pct = 70;
    while (tiles_done < NumTiles / 2) step();

    // Jobs queue up while packets are slow, then the queue fills
    job_pct = 100;
    pkt_pct = 10;
    req_pct = 50;
    repeat (500) step();

    // Full rate
    pkt_pct   = 100;
    req_pct   = 100;
    measuring = 1'b1;
    repeat (1_000) step();
    measuring = 1'b0;
    rate = real'(measure_packets) / real'(measure_cycles);
    $display("packet rate: %.3f per clock over %0d cycles", rate, measure_cycles);
    if (measure_packets != measure_cycles) fail("packet rate below one per clock");

    while (tiles_done < NumTiles || exp_reqs.size() != 0) step();
    repeat (4) step();
    if (!idle) fail("not idle after the last packet");
    $display("tiles %0d, packets %0d, requests %0d", tiles_done, total_packets, total_reqs);
    $display("TEST PASSED");
    $finish;
  end

endmodule
