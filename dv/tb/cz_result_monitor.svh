class cz_result_monitor;
  virtual cz_tile_if tile_vif;
  virtual cz_packet_if packet_vif;
  cz_env_cfg cfg;
  cz_random rng;
  mailbox #(hiz_out_t) answers;  // read by the environment, which calls on_hiz
  mailbox #(result_t) results;
  longint unsigned answers_seen;
  longint unsigned results_seen;
  local bit hiz_ready_q;
  local bit result_ready_q;
  local bit hiz_pending_q;
  local hiz_out_t hiz_seen_q;
  local bit result_pending_q;
  local result_t result_seen_q;

  function new(virtual cz_tile_if tile_vif, virtual cz_packet_if packet_vif, cz_env_cfg cfg);
    this.tile_vif = tile_vif;
    this.packet_vif = packet_vif;
    this.cfg = cfg;
    rng = new(cfg.seed, 32'h0000_0C01);
    answers = new();
    results = new();
  endfunction

  task run();
    fork
      watch_answers();
      watch_results();
    join_none
  endtask

  function void flush();
    hiz_out_t answer;
    result_t  result;
    while (answers.try_get(
        answer
    )) begin
    end
    while (results.try_get(
        result
    )) begin
    end
  endfunction

  local task watch_answers();
    tile_vif.cb.hiz_ready <= 1'b0;
    forever begin
      `CZ_NEXT_EDGE(tile_vif.cb)
      if (!tile_vif.cb.rst_n) begin
        hiz_pending_q = 1'b0;
        hiz_ready_q   = 1'b0;
        tile_vif.cb.hiz_ready <= 1'b0;
        continue;
      end
      if (hiz_pending_q && (!tile_vif.cb.hiz_valid || tile_vif.cb.hiz != hiz_seen_q))
        tb_error("HiZ answer valid dropped or payload changed before it was taken");
      if (hiz_ready_q && tile_vif.cb.hiz_valid) begin
        if (tile_vif.cb.hiz.answer == 2'd3) tb_error("HiZ answer with undefined code 3");
        answers_seen++;
        void'(answers.try_put(tile_vif.cb.hiz));
      end
      hiz_pending_q = tile_vif.cb.hiz_valid && !hiz_ready_q;
      hiz_seen_q = tile_vif.cb.hiz;
      hiz_ready_q = rng.chance(cfg.hiz_ready_pct);
      tile_vif.cb.hiz_ready <= hiz_ready_q;
    end
  endtask

  local task watch_results();
    packet_vif.cb.result_ready <= 1'b0;
    forever begin
      `CZ_NEXT_EDGE(packet_vif.cb)
      if (!packet_vif.cb.rst_n) begin
        result_pending_q = 1'b0;
        result_ready_q   = 1'b0;
        packet_vif.cb.result_ready <= 1'b0;
        continue;
      end
      if (result_pending_q &&
          (!packet_vif.cb.result_valid || packet_vif.cb.result != result_seen_q))
        tb_error("Result valid dropped or payload changed before it was taken");
      if (result_ready_q && packet_vif.cb.result_valid) begin
        results_seen++;
        void'(results.try_put(packet_vif.cb.result));
      end
      result_pending_q = packet_vif.cb.result_valid && !result_ready_q;
      result_seen_q = packet_vif.cb.result;
      result_ready_q = rng.chance(cfg.result_ready_pct);
      packet_vif.cb.result_ready <= result_ready_q;
    end
  endtask
endclass
