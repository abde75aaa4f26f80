// Internal types of the AXI manager.
package cz_axi_pkg;
  import cz_pkg::*;

  localparam int unsigned PageLsb = 12;
  localparam int unsigned LineLsb = 6;
  localparam int unsigned BeatLsb = 5;
  localparam int unsigned PageWidth = AddrWidth - PageLsb;
  localparam int unsigned LineIdxWidth = PageLsb - LineLsb;
  localparam int unsigned BeatIdxWidth = PageLsb - BeatLsb;
  localparam int unsigned BurstLenWidth = 4;
  localparam int unsigned BurstCountWidth = BurstLenWidth + 1;  // 1 .. 16
  localparam int unsigned StreamIdxWidth = $clog2(NumStreams);
  localparam int unsigned ReqQueueDepth = 2;
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatLsb;

  typedef logic [StreamIdxWidth-1:0] stream_idx_t;

  // Lines touched by a burst inside its 4 KiB page
  typedef struct packed {
    logic [PageWidth-1:0] page;
    logic [BeatIdxWidth-1:0] first_beat;
    logic [LineIdxWidth-1:0] last_line;
  } line_range_t;

  // Stream request as queued
  typedef struct packed {
    line_range_t range;
    logic [BurstLenWidth-1:0] len;
  } burst_req_t;

  // Outstanding write burst
  typedef struct packed {
    stream_idx_t stream;
    line_range_t range;
  } wr_entry_t;

  // The beat bit of the last beat and the upper length bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  // Read decided by the guard and waiting for AR
  typedef struct packed {
    stream_idx_t stream;
    burst_req_t  burst;
  } ar_burst_t;

  function automatic burst_req_t burst_of(mem_req_t req);
    burst_req_t result;
    logic [BeatIdxWidth-1:0] last_beat;
    last_beat = req.addr[PageLsb-1:BeatLsb] + BeatIdxWidth'(req.len[BurstLenWidth-1:0]);
    result.range.page = req.addr[AddrWidth-1:PageLsb];
    result.range.first_beat = req.addr[PageLsb-1:BeatLsb];
    result.range.last_line = last_beat[BeatIdxWidth-1:1];
    result.len = req.len[BurstLenWidth-1:0];
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic range_overlap(line_range_t a, line_range_t b);
    return (a.page == b.page)
        && (a.first_beat[BeatIdxWidth-1:1] <= b.last_line)
        && (b.first_beat[BeatIdxWidth-1:1] <= a.last_line);
  endfunction

  // Start address of the burst; the last line is not part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t range_addr(line_range_t range);
    return {range.page, range.first_beat, BeatLsb'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
