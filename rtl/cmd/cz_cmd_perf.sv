// Performance counters of the command front end.
module cz_cmd_perf
  import cz_pkg::*;
#(
    localparam int unsigned CounterWidth = ApbDataWidth
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  perf_evt_t                                    perf_evt_i,
    input  logic                                         busy_i,
    input  logic      [NumStreams-1:0]                   axi_rd_beat_i,
    input  logic      [NumStreams-1:0]                   axi_wr_beat_i,
    input  logic                                         clear_i,
    output logic      [   NumPerf-1:0][CounterWidth-1:0] count_o
);
  `include "cz_assert.svh"

  localparam int unsigned SampleCountWidth = 6;
  localparam int unsigned TileStream = int'(STR_TILE);
  localparam int unsigned MetaStream = int'(STR_META);
  localparam int unsigned ClearStream = int'(STR_CLEAR);
  localparam int unsigned QueryStream = int'(STR_QUERY);
  localparam logic [CounterWidth-1:0] BeatBytes = CounterWidth'(AxiBeatBytes);

  perf_evt_t evt_q;
  logic busy_q;
  logic [NumStreams-1:0] rd_beat_q;
  logic [NumStreams-1:0] wr_beat_q;
  logic [NumPerf-1:0][CounterWidth-1:0] step;
  logic [NumPerf-1:0][CounterWidth-1:0] count_d, count_q;

  // INPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
      busy_q <= 1'b0;
      rd_beat_q <= '0;
      wr_beat_q <= '0;
    end else begin
      evt_q <= perf_evt_i;
      busy_q <= busy_i;
      rd_beat_q <= axi_rd_beat_i;
      wr_beat_q <= axi_wr_beat_i;
    end
  end

  // INCREMENTS
  always_comb begin
    step = '0;
    step[PERF_TILES_IN] = CounterWidth'(evt_q.tile_in);
    step[PERF_TILES_REJECT] = CounterWidth'(evt_q.tile_reject);
    step[PERF_TILES_ACCEPT] = CounterWidth'(evt_q.tile_accept);
    step[PERF_TILES_FINE] = CounterWidth'(evt_q.tile_fine);
    step[PERF_PACKETS] = CounterWidth'(evt_q.packet);
    step[PERF_SAMPLES_TEST] = CounterWidth'(evt_q.samples_tested);
    step[PERF_SAMPLES_PASS] = CounterWidth'(evt_q.samples_passed);
    step[PERF_QUADS_LATE] = CounterWidth'(evt_q.quad_late);
    step[PERF_BUSY_CYCLES] = CounterWidth'(busy_q);
    step[PERF_STALL_CYCLES] = CounterWidth'(evt_q.stall);
    step[PERF_RD_BYTES_TILE] = rd_beat_q[TileStream] ? BeatBytes : '0;
    step[PERF_WR_BYTES_TILE] = wr_beat_q[TileStream] ? BeatBytes : '0;
    step[PERF_RD_BYTES_META] = rd_beat_q[MetaStream] ? BeatBytes : '0;
    step[PERF_WR_BYTES_META] = wr_beat_q[MetaStream] ? BeatBytes : '0;
    step[PERF_RD_BYTES_CLR] = rd_beat_q[ClearStream] ? BeatBytes : '0;
    step[PERF_WR_BYTES_CLR] = wr_beat_q[ClearStream] ? BeatBytes : '0;
    step[PERF_WR_BYTES_QRY] = wr_beat_q[QueryStream] ? BeatBytes : '0;
  end

  // COUNTERS
  // An event in the clock of the clear is dropped together with the old count.
  always_comb begin
    for (int i = 0; i < NumPerf; i++) begin
      count_d[i] = clear_i ? '0 : count_q[i] + step[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_d;
  end

  assign count_o = count_q;

  // The query stream never reads.
  logic unused_query_read;
  assign unused_query_read = rd_beat_q[QueryStream];

  // CHECKS
  `CZ_ASSERT(perf_clear_empties, $past(clear_i) |-> (count_q == '0))
  `CZ_ASSERT_KNOWN(perf_count_known, count_q)
  `CZ_COVER(perf_cover_clear, clear_i && (count_q[PERF_BUSY_CYCLES] != '0))
  `CZ_ASSERT_INIT(perf_sample_width, $bits(evt_q.samples_tested) == SampleCountWidth)

endmodule
