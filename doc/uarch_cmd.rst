Command front end microarchitecture
===================================

The command front end (``cz_cmd``) owns the APB register file, the command FIFO,
the surface and pending depth state, the eight draw contexts, the tile context
map, the occlusion query slots and the performance counters. It is split into
six modules below a thin wrapper.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cz_cmd_apb``
     - APB decode, PSLVERR, CMD_PUSH into the FIFO, interrupt status and
       enable, fence, command and AXI error capture, read mux
   * - ``cz_cmd_decode``
     - FIFO pop, command length, field checks, execution sequencing, surface
       and pending depth state, requests to ``cz_clear``
   * - ``cz_cmd_ctx``
     - eight shadowed contexts, commit and release counting, retire
   * - ``cz_cmd_tile``
     - draw id match at the tile port, tile index pipeline, output FIFO
   * - ``cz_cmd_query``
     - query slots, 64-bit accumulators, result writes on the QUERY stream
   * - ``cz_cmd_perf``
     - seventeen 32-bit counters

Command path
------------

The 64-word FIFO is a ``cz_fifo``. The decoder looks at the head word, takes
the length from the opcode and starts only when the FIFO count covers the whole
command. It then pops one word per clock into a nine-word buffer, spends one
clock on the field checks and one on execution. A one-word command therefore
takes four clocks when nothing waits, which is far above any command rate the
driver produces.

Execution waits in one of three places:

- whole-surface commands wait until no context is valid, send the request to
  ``cz_clear`` and wait for ``clr_done_i`` before the next command;
- DRAW_BEGIN waits for a free context, and also while a context with the same
  draw id is still open at the tile port;
- QUERY_BEGIN waits while the previous result of its slot is not yet written.

SET_DEPTH_STATE, NOP and QUERY_END never wait. Errors are reported in the
execution clock, so the error of a command comes after every effect of the
commands before it.

DRAW_BEGIN copies the ``late_z`` and ``depth_export`` bits of its header into
the new context beside the pending state. The front end does nothing else with
them. The scoreboard, the HiZ tester and the export stage read them from
``ctx_o``.

Tile path
---------

A tile is taken when exactly one valid, open context carries its draw id, the
port is not quiesced and the output FIFO has a credit. The ready is built from
registered context state and a credit counter, so it never depends on
``tile_ready_i`` in the same clock. It does depend on ``tile_i.draw_id`` in the
same clock (eight 8-bit compares), because a tile of a draw that has not begun
must see a low ready. Behind the port the tile passes three
register stages (port, multiply, sum) into an eight-entry FIFO. The multiply
stage forms ``layer * (tiles_x * tiles_y)`` and ``tile_y * tiles_x``, with the
layer stride registered from the surface. The sum stage adds them and
``tile_x``. The credit counter covers the three stages and the FIFO, so the
port takes one tile per clock as long as the downstream ready is high.

Contexts and retire
-------------------

Each context keeps an open flag (cleared when its end-of-draw beat is taken at
the port), an end-of-draw-committed flag and a count of committed minus
released tiles. A context whose end-of-draw beat has committed and whose count
is zero is picked for retire, one per clock, lowest index first. In the next
clock ``ctx_count_clear_o`` pulses, the count of ``ctx_count_i`` is sampled and
the context becomes free. The sample is taken at least two clocks after the
last release pulse, so ``cz_ds`` must have counted a released tile's samples
by the clock after its release.

The retired count goes to the query slots of the context's ``query_mask``.
The 64-bit accumulators are added in two clocks, the low 32 bits with their
carry first.

Queries
-------

QUERY_END marks its slot as ending and records the address. A slot is written
once no valid context and no add in flight holds it. Writes go out one at a
time, lowest slot first, as a single 32-byte beat at the address rounded down
to 32 bytes with the strobes of the eight count bytes. After the write
response the QUERY_DONE bit and IRQ_STATUS[3] are set.

Decisions
---------

Where the contract leaves a choice we took the following.

- Error priority is unknown opcode, then reserved bits, then missing surface,
  then field ranges. A range check against no surface has no meaning, so the
  missing surface is reported first. CERR_UNSUPPORTED is reserved and no
  command is refused with it, so the decoder has no check for it.
- An overflow records opcode 0. A decoder error comes two clocks after the
  pop of its command's last word and APB pushes are two clocks apart, so an
  overflow never falls in the clock of a decoder error (``apb_errors_apart``,
  proved in the test plan's "Command error proofs").
- Clearing IRQ_STATUS[2] clears CMD_ERR_INFO to zero. An event in the clock of
  a clear of its status bit is kept.
- Depth values of SET_DEPTH_STATE are stored raw and canonicalized when
  DRAW_BEGIN copies them, under the surface format at that time. Until the
  first SET_DEPTH_STATE the bounds and clamp ranges are 0 to 0x00FFFFFF for
  D24 and 0 to 0x7F800000 (+inf) for D32F.
- The lowest free context is allocated.
- A context retires on its count of committed minus released tiles alone. The
  scoreboard holds a tile's release until its last late quad has been tested,
  so late quads need no count of their own here.
- A query result is written and QUERY_DONE set even when the write response
  carries an error. The error itself is reported by the AXI error capture.
- STATUS[0] and PERF_BUSY_CYCLES follow ``block_idle_i``, the block idle
  built by the power controller. It is registered once before use, so
  STATUS[0] lags the block by one clock. The unit's own ``idle_o`` (FIFO,
  decoder, contexts, tile pipeline and queries) feeds that idle and Q-channel
  activity.
- Performance inputs are registered before counting, so a counter adds an
  event one cycle after it. An event registered in the clock of a PERF_CLEAR
  write is lost, which is an event of the cycle before its access phase.
- While ``quiesce_i`` is high no word is popped, including the remaining words
  of a command being loaded, and ``idle_o`` does not count words waiting in
  the FIFO, so the unit can be gated with commands held. The power
  controller raises ``quiesce_i`` only with the decoder idle.
- PSTRB and PPROT are ignored.

Verification
------------

The unit testbench (``tb_cz_cmd``) drives APB and the tile port with
fixed-seed random traffic and random backpressure on every output. It predicts
every command's outcome from the command encoding alone: the expected error
code, the order of clear requests, surface changes and context allocations,
the context contents, the query results and the register values at each sync
point. A quarter of the draws set ``late_z``, ``depth_export`` or both, and
the context contents are compared whole. Models of ``cz_clear`` (random done delay), the commit and release
pipeline (random rejects, out-of-order releases) and the query memory (random
response delay and errors) surround the unit, and the same models drive
``block_idle_i``.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Check
   * - every command and error code, one command at a time
     - CMD_ERR_INFO and CMD_ERR_COUNT after each command
   * - random command batches
     - event order, clear requests, surface, contexts, tile index, query
       counts, registers at sync points
   * - FLUSH held by a long clear ahead of a DRAW_BEGIN
     - tiles of that draw are not taken before the context exists
   * - eleven draws with slow releases
     - DRAW_BEGIN waits for a free context, every context in use
   * - QUERY_BEGIN right after QUERY_END of the same slot
     - waits for the result write
   * - four pairs of draws, the last release of one in the clock of the
       other's end of draw
     - both contexts retire, each count reaches a query slot of its own, the
       FLUSH behind them waits for both
   * - 65 pushes with the decoder quiesced
     - CMD_SPACE, STATUS full, PSLVERR, CERR_OVERFLOW, no tile taken
   * - quiesce raised 0 to 9 clocks after the last word of a 7- or 9-word
       command, ten times
     - two reads of CMD_SPACE while quiesced agree, the command completes
       after the release, and at least one quiesce falls inside the load
   * - reset in mid-traffic, twice
     - ID read in the first clock after reset, reset values
   * - another unit busy for 40 clocks while the front end is idle
     - STATUS[0] set, then clear, and PERF_BUSY_CYCLES advances by exactly 40

With the fixed seed the test (``unit/cmd`` of ``make test-unit``) runs about
79,000 clocks and passes. It sends 1,431 random commands, of which 289 are
malformed, 1,758 tiles, 300 clear requests and 81 query writes, with two
resets, and performs 15,669 checks. Eight of the ten quiesces fall inside a
command's load. Two contexts become free to retire in the same clock four
times, and its coverage file counts four hits of ``ctx_cover_two_done``. It
was run with Verilator 5.052 only.

The decoder's state register has eight states in three bits, so its case
statement has no default arm.
