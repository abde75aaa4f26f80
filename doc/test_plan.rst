Top-level test plan
===================

The top-level tests drive ``cz_top`` through the testbench environment and
check it against one transaction-level reference model. The model and the
tests are written from the interface specification alone.

Checking
--------

The reference model (``cz_ref_model``) keeps an exact uncompressed buffer of
every sample of every layer, edge pixels included, with depth and stencil per
sample. It takes the same command words that are pushed over APB and the same
tiles and packets that the drivers send, in program order, and it applies them
as the answers and results come back.

- Every HiZ answer is checked for safety against the exact buffer. A REJECT is
  wrong when a covered lane of the tile's packets would pass or a stencil value
  would change. An ACCEPT is wrong when a covered lane fails the depth compare.
  FINE is always safe. The answer must also echo the tile's draw, layer and
  coordinates.
- Every result is matched to its packet by tag and compared with the
  predicted pass mask once both are known. Results of early packets must
  leave in packet order. A late packet must give one result per quad with a
  covered lane, with no lane outside the quad, or one empty packet result when
  nothing is covered. A packet of a draw without late Z may instead be
  converted, and then its quad results together must equal the early mask.
  Quad results of one quad position must leave in primitive order, and a quad
  result must follow the shader's return of that quad. A second result for a
  packet or quad, or a result for no open packet, is an error.
- After DECOMPRESS and FLUSH the depth surface, stencil surface and metadata
  entries of each layer are read from the AXI memory model. Every depth word
  and stencil byte must equal the model, every block below the sample count
  must be RAW and the others CLEARED, ``stencil_cleared`` and the spare bits
  must be zero, and the bounds must bracket the tile.
- The model also checks the stimulus: every lane of a tile with a usable range
  must lie inside ``[zmin, zmax]``.
- Every strobed byte of an AXI write must lie in a surface or query result
  that its stream may write, as the SET_DEPTH_SURFACE and QUERY_END commands
  pushed in the run name them (TILE the depth and stencil surfaces, META the
  metadata, CLEAR all three, QUERY the query results). The AXI memory checks
  this in every test.
- A test that writes a depth surface itself arms a read window in the AXI
  memory with the chunks that the block states of its metadata hold, so any
  depth read outside them is an error.

The model applies work in program order. A late packet is applied once the
shader has returned every covered quad, so everything behind it waits in the
model, not in the block. Each quad uses the returned coverage AND the request
coverage. An exported depth is canonicalized for D32F. For D24 it is clamped
to [0, 1] with NaN and negative zero taken as 0 and rounded half to even from
``f x 16777215``, computed in real arithmetic. The result then goes through the
clamp and the fine test like any incoming depth. A depth-exporting draw must be
answered FINE, and the HiZ safety check of other late draws uses the packets'
own coverage and depths. Query counts include the late quads.

A test that keeps its surfaces apart in memory can have the model keep the
image of every surface it leaves. A SET_DEPTH_SURFACE with the same fields and
clear values as a surface left earlier then brings that image back, because
the block flushes a surface before it switches and takes memory as it stands.

Samples of a block whose fill returned an error are undefined. The model marks
them, masks their lanes in the pass masks and in the image, and defines them
again once a lane overwrites them with a known outcome.

Late quads go to the shader model of the testbench, which returns them out of
order after a random latency, discards quads and samples of late Z draws and
writes random float32 depths for exporting draws.

Stimulus comes from the rasterizer model (``cz_raster``), which turns triangles
into tiles and packets with the standard sample positions, the top-left fill
rule and planar depth, or builds hand-made tiles with chosen depths, coverage,
ranges and flags. The scene generator (``cz_scene``) builds the two-layer frame
of the performance notes (section "Scene") at a reduced size.

Every test runs on a fixed seed under the cycle watchdog with assertions on.
Unless a test measures throughput, every output sees random backpressure
(70 % ready), inputs have random gaps and the AXI memory has random latency of
2 to 60 cycles. Throughput windows run with every ready high.

Every test runs with the power controller model of the testbench watching the
Q-channel, whether or not it requests. The Q-channel tests also check memory
at every accept, while the block is quiesced and before any DECOMPRESS. The
surface must then equal the model as a write-back leaves it, with RAW blocks
holding the exact samples, CLEARED blocks standing for the clear value and
bounds that bracket each tile, and no AXI transaction may be outstanding. The
testbench notes give the handshake rules the model checks.

Tests
-----

The register test
``regs`` and the command error test ``cmd_errors`` are described in the
Top-level testbench notes, section "Tests".

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``smoke``
     - One D24 surface at 1x, clear, one triangle, DECOMPRESS and image
     - Whole path from tile port to memory
   * - ``compare_funcs``
     - Every depth function with depth write on and off, D24 and D32F at 1x,
       2x and 4x, lanes with signed zeros, NaN, infinities, denormals and D24
       values with bits [31:24] set, a D32F clear to negative zero
     - Fine test order and canonicalization
   * - ``compare_funcs_stencil``
     - The same loops with stencil on, whose depth-fail operation writes, so
       HiZ cannot reject and NEVER reaches the fine test in every format and
       MSAA mode
     - Depth functions behind a stencil side effect, NEVER in the fine test
   * - ``stencil_ops``
     - Random stencil functions, operations, references and masks on front and
       back faces, every fourth draw stencil-only with depth write off, clears
       to 0x01, 0xFE and 0x80
     - Stencil test and update, corner case: stencil-only writes with depth
       writes off
   * - ``bounds_clamp``
     - Random depth bounds and clamp ranges per draw, D24 at 1x and D32F at 4x,
       negative zero and infinity as range ends, seeds 1 and 12
     - Bounds test, clamp
   * - ``random_draws``
     - Random triangles and random state per draw on 4,096 x 8 (1x, D24, two
       layers), 1,000 x 37 (4x, D32F, three layers) and 333 x 61 (2x, D24, two
       layers), image of every layer
     - Surface size limit, partial edge tiles, layers
   * - ``cleared_partial_evict``
     - A cleared tile partly drawn, 511 other tiles drawn to evict it, then a
       full fine draw on it, at 1x and 4x
     - Corner case: a cleared block partly drawn, then evicted
   * - ``clear_inflight``
     - Every tile written and flushed, then partial draws over tiles that miss
       with a CLEAR (both planes, depth only, stencil only) pushed right behind
       each draw, AXI latency 80 to 200 cycles
     - Corner case: CLEAR while reads to the block are in flight
   * - ``dr1_accept_writeoff``
     - Varied contents on one tile, eviction, a write-off LESS draw in front of
       every sample, then a fine draw and an eviction
     - Design review row 1
   * - ``dr2_empty_draws``
     - Nine draws with only their end-of-draw beats, then FLUSH, whose fence
       must arrive within 2,000 cycles, then a normal draw
     - Design review row 2
   * - ``dr3_one_plane_clear``
     - Dirty depth and stencil over twice the cache, stencil-only clear and
       image, then stencil-only draws and a depth-only clear and image
     - Design review row 3
   * - ``dr5_clamp_direction``
     - Clamped LESS write above the clamp range followed by GREATER, and a
       clamped GREATER write below the range followed by LESS
     - Design review row 5
   * - ``dr6_hiz_rate``
     - Mixed stream under backpressure, then all-reject and alternating
       reject and pass streams at full speed, at 1x and 4x
     - Design review row 6, one tile rejected per clock
   * - ``dr7_fine_rate``
     - 32 resident 4x tiles, full packets spread over every tile with unusable
       ranges, stencil off and on
     - Design review row 7, 32 samples per clock
   * - ``dr8_miss_stream``
     - One partial packet per tile over 2,048 written tiles at full speed with
       a fixed 135-cycle (300 ns) memory latency, outstanding reads and writes
       sampled every cycle
     - Design review row 8, AXI outstanding limits
   * - ``miss_stream_4x``
     - 1,024 tiles at 4x D24 (16 times the cache's 4x slots) drawn as one
       plane each and flushed, so every block is stored QUARTER, then full
       packets over every tile once with depth writes off (every tile FINE
       and a miss, every victim clean, metadata resident) at full speed with a
       fixed 135-cycle memory latency, and the image after DECOMPRESS
     - Fine test rate on compressed misses
   * - ``reset_mid_traffic``
     - Reset 1,500 cycles into a draw over 512 tiles, APB read in the first
       cycle after reset, then a new frame checked by the model
     - Reset under traffic
   * - ``unusable_range``
     - ALWAYS at 0.9 with an unusable range that claims 0.1 over a tile
       cleared to 0.5, then LESS at 0.7, which must not be rejected
     - Unusable range
   * - ``fill_error``
     - SLVERR on the next depth fill of a clean, evicted 4x tile, eviction and
       read back, image with the failed blocks masked, AXI error registers
     - Read errors, Design review row 12
   * - ``scene_small``
     - Two 256 x 256 layers at 4x in D32F, cleared to 1.0, LESS with depth
       write, triangles of side 8 to 128 pixels until three times the layer's
       samples, shuffled, FLUSH, images of both layers
     - Bytes per fine-tested sample
   * - ``scene_window``
     - The 512 x 512 window at (704, 704) of the full 1,920 x 1,920 scene of
       the traffic target: the full scene's triangles from the same seed, those
       that reach the window clipped to it, every rasterizer and consumer
       handshake at full speed, occlusion queries over the frame and its first
       half, FLUSH, images of both layers
     - Bytes per fine-tested sample on the target's scene
   * - ``queries``
     - Query slots begun and ended around random draws with depth and stencil
       on, a slot ended and begun again while its draws are still queued, the
       result of every query read from memory and compared with the model
       together with the bytes around it, QUERY_DONE, IRQ_STATUS[3] and
       ``irq_o``, and the three query errors (end of an idle slot, begin of an
       active slot, result address not 8-byte aligned)
     - Occlusion queries
   * - ``qchannel_accept_dirty``
     - Random draws with depth, stencil and metadata lines left dirty, then a
       request, four times per surface (72 x 40, 4x D32F and 1x D24, two
       layers), and a second request with clean caches. Every request must be
       accepted, FENCE and IRQ_STATUS[0] must not change, STATUS[3] must be
       clear after exit, and memory is checked at each accept and after
       DECOMPRESS
     - Corner case: a Q-channel request arriving with dirty lines
   * - ``qchannel_accept_late``
     - Four rounds of early draws that leave dirty lines, then a late Z draw
       (every other one exporting depth) whose quads the shader holds. The
       request must be neither denied nor accepted for 500 cycles while the
       shader holds quads, and must be accepted once they return. Memory is
       checked at each accept and after DECOMPRESS
     - Corner case: a Q-channel request arriving with dirty lines and shader
       quads outstanding
   * - ``qchannel_deny``
     - Requests with four words of a nine-word command in the FIFO, with an
       open draw that has no tile yet, with an open draw whose tiles run while
       the deny is held (STATUS[3] clear), with an open draw whose tiles are
       done and no command behind it, and with FLUSH and CLEAR queued behind
       that draw. Each must be denied, and the request after the draws retire
       must be accepted
     - Deny rule, normal work while denied
   * - ``qchannel_during_ops``
     - CLEAR (both planes and each alone), FLUSH and DECOMPRESS with 40 to
       160 cycles of memory latency, each followed by a request after 0 to
       about 800 cycles, the delay growing threefold per round, and once after
       a FLUSH has completed. Each kind must see at least one deny and one
       accept
     - Requests during CLEAR, FLUSH and DECOMPRESS
   * - ``qchannel_reset``
     - Reset while quiesced and while denied with ``qreq_ni`` kept low, reset
       with ``qreq_ni`` lowered during the reset, and reset during a drain with
       300 to 400 cycles of memory latency. A STATUS read starts on the edge
       where ``rst_ni`` rises and must return 0x0000000A, because it
       completes before ``qaccept_no`` rises. ``qaccept_no`` and ``qdeny_o``
       must be low in every reset cycle. With ``qreq_ni`` low at the release
       the block must stay in Q_STOPPED without AXI traffic until ``qreq_ni``
       rises, and after the reset of the drain ``qaccept_no`` must be high
       from the sixth cycle after the rise of ``rst_ni`` and not before. A
       checked frame follows each reset
     - Reset in every Q-channel state, access in the first cycle after reset
   * - ``qchannel_reset_stopped``
     - Four rounds on 56 x 40 (2x D32F) of a checked frame, a request accepted
       with memory checked, and a reset with ``qreq_ni`` low throughout. In
       round 2 a second reset follows in Q_STOPPED, and in rounds 1 and 3 a NOP
       is held in the FIFO at the reset. After the reset CMD_SPACE must read 64
       and STATUS 0x0000000A. A surface, a clear, a draw with its tiles and a
       FLUSH are then pushed and offered for 40 to 300 cycles, in which the
       block must stay in Q_STOPPED with ``qactive_o`` high, no AXI data may
       move, no tile may be answered and FENCE must read 0. Once ``qreq_ni``
       rises the block must exit within four cycles and finish the held work,
       and the image is checked after DECOMPRESS. A request after the last
       round must be accepted
     - Reset in Q_STOPPED with ``qreq_ni`` held low, work held until exit
   * - ``qchannel_raise_first_cycle``
     - Six resets on 56 x 40 (2x D32F) with ``qreq_ni`` low through the reset
       and raised 1 % to 99 % of a period after ``rst_ni`` rises, once before
       and once after the falling edge of that cycle. Odd rounds reset in
       Q_STOPPED after an accepted request, even rounds from Q_RUN. A STATUS
       read set up on the release edge must return 0x0000000A, and
       ``qaccept_no`` must be high from the sixth cycle after the rise of
       ``rst_ni`` and not before. STATUS must then read 0x00000002, and a
       checked frame follows each reset
     - Reset, ``qreq_ni`` raised in the first cycle after reset
   * - ``qchannel_exit_traffic``
     - Six rounds of an accept followed by FLUSH, state, a draw and its tiles
       pushed while quiesced. FENCE must not move, no tile may be answered and
       ``qactive_o`` must be high until exit. The tile is already offered when
       ``qaccept_no`` rises, and everything held must then complete. Two
       requests in a row end the test
     - Traffic offered in the first cycle after leaving quiescence, commands
       held while quiesced
   * - ``qchannel_random``
     - Random draws, clears, FLUSH and DECOMPRESS on 96 x 40 (2x D24) and
       72 x 56 (4x D32F), two layers each, with requests from the power
       controller model every 10 to 900 cycles, answers held 1 to 80 cycles,
       and gaps of every length between 40 pushes per surface, seeds 1 to 6
       and 13. Both accepts and denies must occur, and every accept is checked
     - Random requests during random traffic
   * - ``qchannel_tile_ahead``
     - Every tile and end-of-draw beat of one or two draws taken and answered
       while the rasterizer holds all or half of the packets. The request must
       not be denied and must not be accepted while packets are missing, and
       must be accepted once they are sent (64 x 48, 4x D32F, four rounds)
     - Design review row 14, quiesce with the tile channel ahead of the packet
       channel
   * - ``qchannel_lookup_miss``
     - Rounds that start with a CLEAR of both planes and 300 to 400 cycles of
       memory latency. A draw of one or two small triangles is sent with its
       packets held, and the request comes in the clock after the end-of-draw
       beat, while the tiles wait on metadata fills. No tile may be answered
       in the next 20 cycles, the drain must wait while packets are held, and
       at each accept memory must match the model with nothing outstanding
     - Quiesce while work sits upstream of HiZ, the packet path and the
       datapath
   * - ``clock_enable_idle``
     - Twelve bursts of random draws, clears and DECOMPRESS ending in a FLUSH
       on 80 x 48 (4x D24, two layers), with PWR_STATUS read back to back from
       the end of the pushes until the block has been idle for 64 cycles. The
       block is idle from the cycle after ``qactive_o`` was last high with the
       AXI memory quiet. Every unit's enable must be seen high during traffic
       and low within 16 cycles of idle
     - Clock enables after idle, in steps of two cycles
   * - ``axi_errors``
     - SLVERR and DECERR injected one at a time on reads and writes of every
       stream during random draws, clears of each plane, DECOMPRESS, FLUSH and
       queries. Every fence must arrive within 100,000 cycles. The failed
       bursts are taken from the AXI port, and the tiles they touch are marked
       undefined in the model. AXI_ERR_INFO, the address and AXI_ERR_COUNT are
       checked against the first failure and the burst count at each quiet
       point, and the image is checked after DECOMPRESS. Seeds 1 and 12
     - AXI errors on every stream, corner case: errors never hang the block
   * - ``backpressure``
     - Random draws on two 96 x 40 layers at 4x in D32F, alternating phases
       with HiZ, result and AXI ready between 5 and 20 % and 100 to 400 cycles
       of memory latency, and phases with every ready high and one-cycle
       latency, image after each phase
     - Extreme and no backpressure
   * - ``resets``
     - Reset during a draw with fills outstanding, during a depth-only CLEAR
       that writes back dirty stencil, during DECOMPRESS, during FLUSH and with
       the command FIFO full. Each reset is followed by an APB read on the
       edge where ``rst_ni`` rises, every register at its reset value except
       STATUS, which is read after the reset exit (0x00000002), an idle AXI
       memory, ``qaccept_no`` and ``qdeny_o`` low in every reset cycle,
       ``qaccept_no`` high from the sixth cycle after the rise of ``rst_ni``
       and not before,
       and a checked frame
     - Reset in every kind of work
   * - ``late_discard_then_early``
     - Four rounds of a late Z draw over 32 tiles with 35 % of quads and 30 %
       of samples discarded by a shader of 20 to 300 cycles, each followed at
       once by an early LESS draw on the same pixels, at 1x D24 and 4x D32F,
       image after each format
     - Corner case: a late-Z discard followed by early-Z quads on the same
       pixels
   * - ``converted_behind_late``
     - Late quads on eight tiles held by the shader, then an early draw over
       those tiles and eight others. Every packet on the free tiles must get
       its result while the shader holds, and every packet on the held tiles
       must be converted (quad results). At 2x D24, 4x D32F and 1x D32F
     - Conversion, early packets never wait for a late return
   * - ``depth_export``
     - Exporting draws with and without late Z under LESS and GREATER, clamp
       off, on (0.25 to 0.75) and inverted (0.75 to 0.25), D24 at 2x and D32F
       at 4x, 40 % special
       values (NaN, signed zeros, infinities, negative, above 1.0, the D24
       tie), each followed by an early draw reading the stored values. Each
       format starts with an exporting draw under an inverted clamp range on
       freshly cleared bounds, followed by an unclamped GREATER draw just
       above clamp_max that must not be rejected
     - Exported depth conversion and clamp, HiZ FINE for exporting draws,
       bounds after export
   * - ``sb_full``
     - 1,024 late quads with returns held until the shader holds 256, then
       every quad returned with the result port stalled, then late and early
       draws with the shader request port stalled for 3,000 cycles
     - Full scoreboard, full return buffer, ``sh_ret_ready_o`` always high
   * - ``sb_visit_records``
     - Late Z draws in which every tile visit is one packet covering part of
       one quad, with the shader holding every return: 256 distinct tiles in
       one draw at 1x D24 (128 x 128), then 64 tiles in four draws at 4x D32F
       (64 x 64), each followed by 16 more visits. The shader must hold 256
       quads of 256 tile visits with 256 requests taken, and after the
       returns (1 to 200 cycles, discards) the pass masks, the quad order and
       the image after DECOMPRESS are checked
     - Every scoreboard visit record in use (``visit_records_full``), visits
       waiting for a record
   * - ``reset_with_quads``
     - Three resets with late quads in a slow shader (one with results backed
       up, one exporting), each followed by an APB read on the edge where
       ``rst_ni`` rises and a checked frame of early, late and exporting draws
     - Reset with shader quads outstanding, access in the first cycle after
       reset
   * - ``random_late_mix``
     - Random draws (40 % early, 30 % late Z, 15 % export, 15 % both) with
       random state, shader latency, discards, readiness and special values,
       two query slots, on 160 x 48 (2x D24, two layers) and 96 x 40 (4x
       D32F), seeds 1 to 6
     - Late and early traffic mixed, query counts with late quads
   * - ``late_rate``
     - 32 resident 4x D32F tiles, eight rounds of full late Z packets at full
       speed, shader latency 1 to 64 cycles out of order
     - Late-Z quads per clock through request, return and release
   * - ``late_rate_zero_latency``
     - As ``late_rate`` with a shader that returns in the cycle after the
       request
     - Design review row 9, late Z throughput with a return buffer written
       once and read once
   * - ``late_rate_zero_latency_write``
     - 512 x 256 D24 at 1x, 2x and 4x in turn. 100 tiles (48 at 4x) are drawn
       by one early LESS draw and written back by FLUSH, so they stay
       resident and clean. Then a late Z ALWAYS draw with depth writes sends
       2,000 tile beats over those tiles in turn with every sample covered,
       every ready high and a shader that returns each quad unchanged in the
       cycle after its request. Pass masks and the image after DECOMPRESS are
       checked in each mode
     - Design review row 9 with depth writes, one late quad per clock in every
       MSAA mode
   * - ``late_rate_random_resident``
     - As ``late_rate_zero_latency_write``, repeated in each mode on sets of
       resident tiles drawn at random over the surface, where a position may
       come up twice. There are six sets of 100 tiles at 1x, three of 100 at
       2x and three of 48 at 4x. The early draw takes the tiles of a set in
       raster order, and the late draw visits them in the order they were
       drawn, over and over, for 2,000 tile beats, with each tile's packets in
       random slot order. Pass masks and the image after DECOMPRESS are
       checked after each set
     - One late quad per clock with depth writes when consecutive packets of
       two tiles use one tile cache bank at different rows
   * - ``shader_req_fields``
     - Late Z draws on 4,096 x 16 (1x D24, two layers), 200 x 40 (2x D32F,
       three layers) and 64 x 64 (4x D24), corner, edge and random tiles with
       40 % coverage and non-canonical lane depths, a packet with no covered
       lane, and two overlapping late Z triangles of draws 17 and 18 on one
       quad. Every request field is checked, and the request count must equal
       the covered late quads
     - Design review row 15, shader request fields, results of late quads
   * - ``compress_formats``
     - One 64 x 64 layer at 1x D24 and at 4x D32F with tiles of one plane,
       an edge between two planes, a plane with an edge over it, noise, no
       draw and a plane across 0.5, FLUSH. Every block's state and chunks in
       memory must equal the codec model's encoding of the exact contents, a
       CLEARED block must hold the clear value, every block state must occur,
       and the image is checked after DECOMPRESS
     - Compressed image of every block state
   * - ``compress_occluders``
     - 128 x 64 at 4x D24 (twice the cache). Four draws each cover one
       quarter of one tile at 0.3 and then evict it by drawing every other
       tile. A tile at 0.5 on it must then be rejected exactly once, its
       ``zmax`` after FLUSH must be the exact maximum, and the compressed
       image and the image after DECOMPRESS are checked
     - Bounds tightened to the exact contents at eviction
   * - ``compress_clear_inflight``
     - 128 x 64 at 4x D32F (twice the cache) with AXI latency 80 to 200
       cycles, three rounds of planes over every tile and FLUSH, then partial
       draws that fill every tile with a CLEAR (both planes, depth only,
       stencil only) pushed right behind them and edge tiles drawn after it.
       The compressed image is checked after every round and at the end, and
       the image after DECOMPRESS
     - CLEAR while fills of compressed blocks are in flight
   * - ``compress_errors``
     - Two layers of 128 x 64 at 2x D32F, four rounds of random triangles with
       AXI errors injected on write-backs and fills, then a quiet port for
       the AXI error registers, the compressed image of the blocks whose
       metadata is defined, DECOMPRESS and the image with failed tiles
       undefined in the model
     - AXI errors on compressed write-backs and fills
   * - ``compress_resummarize``
     - Two layers of 128 x 64 at 2x, D24 and then D32F, twelve draws of
       random triangles (every third GREATER, so the bounds widen), then
       RESUMMARIZE of both layers and FLUSH. The bounds of every tile must be
       those of its exact contents, and the compressed image and the image
       after DECOMPRESS are checked
     - RESUMMARIZE bounds on compressed tiles
   * - ``pwr_drain``
     - A quiescence request with a draw open (denied within four cycles), then
       requests during the draw until one is accepted with tiles, packets and
       dirty lines in flight. At the accept: no AXI transaction outstanding,
       ``qactive_o`` low, STATUS and PWR_STATUS, and every defined sample and
       stencil value in memory against the model under the stored block
       states. A command pushed while quiesced waits for the exit, a second
       draw follows, and the image is checked after DECOMPRESS
     - Q-channel deny and drain, corner case: a request with dirty lines
       outstanding
   * - ``tile_history_window``
     - Streams of tiles at 1x D24 (10 layers of 4,096 x 8) and 4x D32F (four
       layers of 1,024 x 8) in which every new tile evicts a dirty tile and
       40 % of the draws revisit a tile, half of them between six tiles before
       and 42 tiles after the point of its eviction, and half 28 to 56 tiles
       after it, where 31 younger write-back jobs and the tiles ahead of the
       revisit's lookup all evict dirty tiles. Contents are planes (QUARTER),
       edges (HALF), noise (RAW) and, at 4x, single blocks (others keep their
       state), under LESS with depth writes, stencil increments or both.
       Write responses take 200 to 700 cycles, AXI ready is 60 %, and HiZ
       answers alternate between free running and 10 % ready. At 1x the fresh
       tiles go round 32 metadata sets with five lines each, so metadata lines
       are filled again. Pass masks, the compressed image against the codec
       model after FLUSH, and the image after DECOMPRESS are checked. The test
       fails when no tile is read back within 64 cycles of the last write
       response of its own write-back
     - State history of the tile cache (refills whose lookup can predate the
       eviction update), metadata conflict misses, stencil flag on refills
   * - ``tile_history_interlock``
     - Streams of tiles at 1x D24 (12 layers of 4,096 x 8) and 2x D32F (six
       layers of 1,024 x 8) in which every new tile evicts a dirty tile and a
       third of the visits return to a tile evicted one to 40 tiles before.
       Write responses take 400 to 1,200 cycles while write data and reads
       see 90 % ready, so the write-back table stays full of jobs that write,
       and HiZ answers alternate between free running and 10 % ready. At 1x
       the fresh tiles go round 32 metadata sets with six lines each, so
       lookups miss and wait for fills. Pass masks, the compressed image
       against the codec model after FLUSH, and the image after DECOMPRESS
       are checked. The test fails when no tile is read back within 64 cycles
       of the last write response of its own write-back. Seeds 1 and 2
     - Lookup limit of the tile cache state history
       (``tile_history_lookup_held``), refills whose lookup predates the
       eviction update
   * - ``tile_random_ops``
     - Random steps on 96 x 48 (4x D32F) and 128 x 64 (2x D24), two layers
       each, more tiles than slots: draws of tiles in every block state and
       random triangles under random depth and stencil state (55 %), CLEAR of
       depth, stencil or both (10 %), DECOMPRESS (12 %), RESUMMARIZE (15 %,
       three in four followed by FLUSH and the bounds of every tile of the
       layer against the exact buffer) and FLUSH with the compressed image
       (8 %). Pass masks throughout, the compressed image and the image after
       DECOMPRESS at the end. Seeds 1 to 6
     - Commands between draws on cached, compressed tiles, RESUMMARIZE bounds
   * - ``decompress_interleaved``
     - Three layers at 2x D24 (128 x 64) and 4x D32F (96 x 48), every tile
       drawn with planes (QUARTER), edges (HALF), noise (RAW) and single
       blocks, under random AXI latency and backpressure. DECOMPRESS of one
       layer and RESUMMARIZE of another, then the exact image of the first,
       the exact bounds of the second and the compressed image of the rest.
       Then three rounds of a draw in flight, DECOMPRESS and RESUMMARIZE of
       two other layers and three draws behind them on random tiles of every
       layer (far tiles among them for HiZ to reject), which miss in the
       emptied tile cache. Whole-layer commands wait for earlier draws and
       hold later commands, so fills cannot overlap the layer walk. The test
       checks that order from the AXI log: no tile-stream burst may be
       addressed between the first and last clear-stream burst of a round, and
       tile fills must follow. Pass masks, HiZ answers, one query count per
       pass, the compressed image after every round and the image after
       DECOMPRESS are checked
     - Decoder shared by the layer walk and tile fills, fills right behind
       DECOMPRESS and RESUMMARIZE
   * - ``meta_thrash``
     - 12 layers of 256 x 256 at 1x D24 and six layers of 512 x 128 at 2x
       D32F. A layer is 1,024 tiles, so one tile position falls into the same
       metadata set in every layer. Rounds draw 32 (24) positions in every
       layer, layers in a new order each round, so each used set cycles more
       lines than it has ways and every visit finds its line evicted, followed
       by random tiles over the whole surface. Write responses take 50 to 300
       cycles and AW and W ready stall for 100 to 800 cycles at a time. Pass
       masks, HiZ answers, the compressed image of every layer, the exact
       bounds after RESUMMARIZE and the image of two layers after DECOMPRESS
       are checked, and at least one metadata line must be filled twice
     - Metadata misses and dirty line write-backs under write backpressure
   * - ``writeback_backpressure``
     - Two layers of 256 x 64 at 4x D32F and of 1,024 x 16 at 1x D24, two
       sweeps each over every tile in random order, mostly planes and edges,
       so nearly every new tile evicts a dirty compressible tile. Reads take
       150 to 400 cycles, write responses 100 to 400, and AW and W ready stall
       for 300 to 1,200 cycles between phases of 200 to 600 cycles at 40 %.
       Pass masks, more than 200 write-back jobs, the compressed image with
       QUARTER and HALF blocks present, and the image after DECOMPRESS are
       checked
     - Write-back staging with the write channel throttled
   * - ``decompress_reset``
     - The setup of ``decompress_interleaved``, then DECOMPRESS, RESUMMARIZE and
       FLUSH, and a reset after the twelfth clear-stream burst while the fence
       is not yet posted and AXI transactions are outstanding. An APB read
       starts on the edge where reset ends, registers read their reset values
       (STATUS as after the reset exit), and a checked frame and the whole
       command sequence on a new surface follow, with the image after
       DECOMPRESS
     - Reset in the layer walk
   * - ``writeback_reset``
     - One sweep of the ``writeback_backpressure`` storm at 4x D32F, reset
       once 40 tile writes are through and a write is outstanding, with tiles
       still owed. Then the same first access and register checks, a checked
       frame, and a full 1x D24 storm with the compressed image and the image
       after DECOMPRESS
     - Reset with the write-back path full
   * - ``reset_first_cycle``
     - Three resets (idle, then twice with late quads at the shader and fills
       on AXI), each followed by CMD_PUSH writes set up on the edge where
       ``rst_ni`` rises with no CMD_SPACE read, the draw's tiles offered in the
       cycle after its DRAW_BEGIN push, every ready of the testbench high, and
       memory and shader answering in the cycle after each request. A monitor
       checks that every ready and valid output, ``apb_pready_o``, ``irq_o``
       and ``qactive_o`` stay low for three cycles after the rise, that the
       first access completes in the fourth, and that every port moves data.
       It also checks that ``qaccept_no`` and ``qdeny_o`` are low in every
       reset cycle, that ``qaccept_no`` is high from the sixth cycle after the
       rise and not before, and that no tile and no AXI address is taken before it is high.
       The model checks the results and the image after DECOMPRESS
     - First transfer on every port after reset, at the earliest cycle the
       specification allows
   * - ``decompress_read_error``
     - Two layers of 64 x 32 at 2x D24 and 4x D32F with tiles in every block
       state. During RESUMMARIZE one read of a tile with a stored block gets
       SLVERR, and during DECOMPRESS one read of a tile with a QUARTER or HALF
       block gets DECERR. After each, exactly one failed CLEAR-stream read of
       that tile must be seen at the port, AXI_ERR_INFO, the address,
       AXI_ERR_COUNT, IRQ_STATUS[1] and ``irq_o`` must report it, and
       clearing IRQ_STATUS[1] must clear the information and ``irq_o``. After
       RESUMMARIZE the tile's bounds must be 0x000000 to 0xFFFFFF with its
       block states, stencil flag and compressed image unchanged, and every
       other tile must have its exact bounds. After DECOMPRESS the tile is
       undefined in the model and its bounds must be 0x000000 to 0xFFFFFF,
       and the rest of the layer must be the exact image. The tile is then
       drawn over with ALWAYS and both layers are checked after DECOMPRESS
     - Failed reads of the layer walk's tile worker (``tw_failed_read``)
   * - ``surface_switch_inflight``
     - Two surfaces far apart in memory, 64 x 48 (2x D24) and 72 x 40 (4x
       D32F), two layers each, memory latency 40 to 160 cycles. 24 rounds of a
       random draw with stencil on, each followed at once by SET_DEPTH_SURFACE,
       to the same surface with its clear values in about one round in three
       and to the other surface otherwise, and the next draw behind it. The
       test fails unless at least half of the switches are pushed while the
       model still owes results of the draw ahead. At the end each surface is
       set once more, decompressed and compared with the model, which keeps the
       image of a surface it leaves
     - SET_DEPTH_SURFACE behind draws in flight with dirty lines, a surface
       set again, memory taken as it stands
   * - ``hiz_same_tile_stream``
     - 1,024 x 64 at 1x D24, cleared and flushed. Four rounds of one draw (LESS,
       then GREATER, with depth writes) over 24 fresh tile addresses, each
       visited 12 times in turn at full speed with memory latency 250 to 400
       cycles, so the first visits miss in both caches. Visits are uniform
       tiles or 40 % covered tiles at random depths, so an answer that missed
       an earlier widening of its tile would be unsafe. HiZ safety, pass masks
       and the image after DECOMPRESS are checked
     - Consecutive HiZ commits on one tile while its metadata line is filled
       (protocol model case C9)
   * - ``status_idle_quiesced``
     - 64 x 32 (1x D24) set, cleared and flushed, then a request on the idle
       block. STATUS must read 0x0000001A once quiesced, 0x00000018 30 cycles
       after three NOPs are pushed (CMD_SPACE 61) and again after a state and a
       DRAW_BEGIN are pushed, and 0x00000019 once a tile of that draw is
       offered at the tile port. After exit the held commands and the tile
       must complete, STATUS must return to 0x00000012 and CMD_SPACE to 64,
       and the image is checked after DECOMPRESS
     - Idle rule of Power and quiescence: commands held while quiesced do
       not make the block busy, an offered input valid does
   * - ``qchannel_drain_write_error``
     - Six rounds of three random draws on 64 x 48 (2x D24, two layers), then a
       quiescence request with the next depth, stencil or metadata write armed
       to fail (SLVERR, then DECERR) once the AXI port has been quiet. At each
       accept exactly one write fault must have fired, no transaction may be
       outstanding, STATUS[3] must be set, ``irq_o`` must be high with
       IRQ_ENABLE[1] set, the AXI error registers must name the failed burst,
       and clearing IRQ_STATUS[1] while quiesced must clear them and
       ``irq_o``. A draw follows the last exit, and both layers are compared
       after DECOMPRESS with the failed tiles masked
     - AXI error of a drain write-back, registers and ``irq_o`` while
       quiesced
   * - ``meta_partial_line_strobe``
     - Seven 1x D24 surfaces of one layer, each at its own bases, whose
       metadata ends 32, 8, 16, 24, 40, 48 and 56 bytes into its last line
       (8 x 32, 24 x 24, 16 x 8, 8 x 88, 40 x 8, 80 x 56 and 56 x 72). Each is
       cleared and flushed, and a LESS draw then covers every sample of the
       last tile at 0x100000 inside query slot 0, whose result address is the
       first byte after the metadata. The result must equal the model's count
       once QUERY_DONE[0] is set, after FLUSH and after DECOMPRESS, the 64
       bytes past the line must keep the pattern software wrote, no write beat
       may strobe a byte its stream may not write, and the image is checked
       after DECOMPRESS
     - Write strobes of the partial last metadata line
       (``meta_last_line_*``), a query result next to the metadata
   * - ``fill_chunk_reads``
     - Three 64 x 64 surfaces at 4x D24 written by software with exact bounds
       and the stencil flag set: block 2 of every tile CLEARED and the others
       QUARTER, blocks 0 and 2 RAW with 1 and 3 QUARTER, and every state,
       turned by one block from tile to tile. Blocks hold planes, two planes
       across an edge and noise that the codec model stores in the wanted
       state, the chunks a state does not hold carry random bytes, and the
       chunk 0 of a CLEARED block holds a stale plane. One LEQUAL draw covers
       half of the lanes of tiles (0,0) to (3,0) with depths from 0x100000 to
       0xF00000, and every tile must be answered FINE. The depth fills are
       watched against the chunks of the written states and the chunks each
       fill read are printed. Pass masks, the compressed image after FLUSH
       and the image after DECOMPRESS are checked
     - Fills that read only the chunks of each block's state
       (``fill_of_block_*``), a surface taken from memory as software wrote
       it
   * - ``walk_chunk_reads``
     - The three surfaces of ``fill_chunk_reads`` with bounds 0x000000 to
       0xFFFFFF in the metadata. RESUMMARIZE and FLUSH, then DECOMPRESS and
       FLUSH, with every depth read watched against the written states. After
       RESUMMARIZE every tile must have the exact bounds of its contents with
       its block states and stencil flag unchanged, and the compressed image
       is checked. The image is checked after DECOMPRESS
     - Layer walk reads under CLEARED, QUARTER, HALF and RAW blocks,
       RESUMMARIZE counting a CLEARED block as the clear value
   * - unit ``model_selftest`` (``tb_model_selftest``)
     - Lane numbering at 1x, 2x and 4x, float and D24 export encodings, two
       4x triangles that share an edge, and a 256 x 256 two-layer scene at 4x
       recounted and checked tile by tile. The reference model is fed a safe
       and an unsafe ACCEPT, and a late draw with one discarded quad followed
       by an early draw with one converted packet and a repeated quad result
     - Rasterizer sample positions and fill rule, HiZ safety check, late and
       converted results in the model

The arbitration between fill blocks and clear-engine requests at the tile
cache's decoder cannot be reached at the top level. DECOMPRESS and
RESUMMARIZE wait for every earlier draw and hold every later command, so no
fill runs during a layer walk (``decompress_interleaved`` checks this order).
Two entries of ``dv/regress.list`` therefore run one phase of the tile cache
unit test alone, chosen by ``+PHASE`` on the same build:

- ``tile_shared_decoder`` sweeps 4x tiles with four compressed blocks each
  while the clear-engine port requests in every free clock, with the write
  channel and the clear-engine results stalled in short stretches. It fails
  unless some request is taken while a fill block is offered
  (``ext_beside_fill``) and some request is passed over eight times
  (``ext_passed_over``), and it fails a request passed over more than eight
  times while it has a result place.
- ``tile_partial_writeback`` fails 40 % of the fill bursts at 4x and 2x while
  the datapath reads most packets and writes none, so write-backs write only
  the blocks with a failed chunk (``evict_partial``). It fails unless some
  update writes part of a tile.

Both keep every check of the unit test, that is every read word, update and
clear-engine result against the reference, and the image after maintenance.
The clear engine unit test also fails one tile read in a RESUMMARIZE and one
in a DECOMPRESS of every surface (``tw_failed_read``).

Requests that meet
------------------

The interface specification must give the outcome, or say that the order is
free, wherever two requests can meet on one address or resource. The table
maps each such meeting to the section that gives its outcome and to the
top-level tests that drive it with checks from the reference model. The last
column gives what shows that the meeting is reached, from the cover points and
RTL cover properties of the last ``make coverage`` data (84 top-level runs),
or from the test's own checks.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Interface section
     - Tests
     - Reached
   * - Two tiles of one tile address in flight, the second seeing the first's
       widening
     - Ordering and conflicts, Hierarchical Z test
     - ``hiz_same_tile_stream``, ``random_draws``, ``tile_random_ops``,
       ``meta_thrash``, HiZ safety check in every test
     - ``fwd_prev_used`` in 30 runs, ``fwd_snoop`` in 50.
       ``hiz_same_tile_stream`` hits ``forward_from_previous`` 476 times but
       neither of those. ``fwd_table_full`` is hit only in the HiZ unit test
   * - Two early packets on the same samples
     - Ordering and conflicts
     - Every draw test (pass masks and image)
     - ``fwd_back_to_back`` in 29 runs, ``fwd_from_history`` in 43
   * - Late quads at one quad position returned out of order
     - Ordering and conflicts, Result port
     - ``shader_req_fields``, ``random_late_mix``, ``late_discard_then_early``
     - Quad order checked on every late result. ``link_meets_release`` in 4
       runs, ``return_meets_release`` in 2
   * - Early packet behind late quads of its tile and slot (conversion), and
       early results passing held late quads
     - Result port, Ordering and conflicts
     - ``converted_behind_late``, ``late_discard_then_early``, ``depth_export``,
       ``random_late_mix``
     - ``packet_converted`` 520, ``early_past_held_late`` 172
   * - Depth export followed by writes and HiZ tests on the same tiles
     - Hierarchical Z test, Depth values
     - ``depth_export``, ``random_late_mix``
     - ``export_*`` cover points, ``packet_converted`` in ``depth_export``
   * - HiZ commit, eviction update and lookup on one metadata entry
     - Ordering and conflicts
     - ``tile_history_window``, ``tile_history_interlock``, ``meta_thrash``
     - ``lookup_and_update`` in 78 runs, ``tile_history_lookup_held``
   * - Evicted tile and a new use of it
     - Ordering and conflicts
     - ``tile_history_window``, ``tile_history_interlock``,
       ``cleared_partial_evict``
     - ``rsv_wait_evicting`` in 31 runs, refills within 64 cycles of their
       write-back required by both history tests
   * - CLEAR_DEPTH behind draws with fills in flight and dirty lines
     - Command effects, Ordering and conflicts
     - ``clear_inflight``, ``compress_clear_inflight``,
       ``dr3_one_plane_clear``
     - ``clear_depth_only``, ``clear_stencil_only``, ``clear_both``
   * - DECOMPRESS and RESUMMARIZE between draws
     - Command effects, Ordering and conflicts
     - ``decompress_interleaved``, ``tile_random_ops``, ``decompress_reset``
     - Burst order checked from the AXI log in ``decompress_interleaved``
   * - SET_DEPTH_SURFACE behind draws in flight
     - Command effects, Ordering and conflicts
     - ``surface_switch_inflight``
     - 24 of 24 switches pushed with results owed (seed 1)
   * - SET_DEPTH_STATE and DRAW_BEGIN while earlier draws run
     - Command effects
     - ``random_draws``, ``queries``, ``random_late_mix``
     - ``ctx_cover_all_busy`` in 26 runs. A state change ahead of an earlier
       draw's last tile is not measured
   * - QUERY_BEGIN on a slot whose result is not written, QUERY_END with
       draws in flight
     - Command effects
     - ``queries``
     - ``dec_cover_query_wait`` 2,274
   * - AXI read to a line with a write outstanding, writes to one line from
       two streams
     - AXI4 manager port, Ordering and conflicts
     - Hazard check of the testbench AXI memory in every test
     - Not reached at the top level. ``rd_hazard_wait`` and
       ``wr_hazard_wait`` are hit only in the AXI manager unit test, and
       ``surface_switch_inflight`` did not reach them either
   * - Quiescence request against queued commands, open draws and
       whole-surface commands
     - Deny or drain
     - ``qchannel_deny``, ``qchannel_during_ops``, ``qchannel_random``
     - ``q_deny_queued_command``, ``q_deny_open_draw``,
       ``q_request_during_*``
   * - Drain against tiles ahead of their packets and quads at the shader
     - Deny or drain
     - ``qchannel_tile_ahead``, ``qchannel_accept_late``,
       ``qchannel_lookup_miss``
     - Checked by each test (no accept while work is owed)
   * - Traffic while quiesced and at exit
     - Quiesced, Exit
     - ``qchannel_exit_traffic``, ``pwr_drain``
     - ``pwr_cover_push_quiesced`` in 3 runs
   * - AXI error of a drain write-back
     - Quiesced, Errors
     - ``qchannel_drain_write_error``
     - One failed write in each of six drains (seed 1)
   * - Reset against traffic on every port and in every Q-channel state
     - Reset
     - ``resets``, ``reset_mid_traffic``, ``reset_with_quads``,
       ``reset_first_cycle``, ``qchannel_reset``, ``qchannel_reset_stopped``,
       ``qchannel_raise_first_cycle``
     - ``reset_with_traffic_all_ports``, ``q_reset_*``
   * - Write of 1 to an IRQ_STATUS bit in the clock in which its source sets
       it. The set wins
     - Registers
     - Unit ``cmd``, with an AXI error and with a FLUSH fence in the access
       phase of the write
     - Placed by the bench, which checks IRQ_STATUS, AXI_ERR_INFO, the address,
       AXI_ERR_COUNT and FENCE. Query done and command error sources are not
       driven into the clear
   * - AXI error in the clock in which IRQ_STATUS[1] is cleared. The new error
       is kept as the first
     - Registers
     - Unit ``cmd``
     - Same step as the row above
   * - Command error in the clock in which IRQ_STATUS[2] is cleared. The new
       error is kept as the first
     - Registers
     - None
     - An overflow cannot meet the clear, which is an APB write itself. A
       decoder error in that clock is not placed by any test
   * - Two failed bursts in one clock, a read and a write. Both are recorded,
       either can be first
     - Errors
     - ``axi_errors`` accepts either as the first
     - Not measured
   * - Two command errors in one clock. Cannot occur
     - Commands
     - ``errors`` task of the command error proofs
     - The proof shows that an overflow never falls in the clock of a decoder
       error, and the decoder reports one error at a time
   * - PERF_CLEAR in a clock in which a counter adds. Events before the access
       phase are dropped, events from it on are counted
     - Registers
     - Unit ``cmd``, eight clears with random events on every counter in
       every clock
     - Placed by the bench, which reads all counters except the busy counter
   * - CMD_PUSH into a full FIFO in the clock in which a word leaves it. The
       push is refused as an overflow
     - Commands
     - Unit ``cmd``
     - The bench checks that the decoder took a word in the clock of the push
   * - CMD_PUSH in the clock of the deny or drain decision. The word does not
       cause a deny and is held through the drain
     - Deny or drain
     - None
     - Not reached. The power controller model keeps pushes and requests apart
   * - FLUSH after QUERY_END. FENCE does not imply that the result is written
     - Command effects
     - None
     - The order is free, so there is nothing to check
   * - Two query slots with one result address. Memory holds the result whose
       QUERY_DONE bit was set last
     - Command effects
     - None
     - Not reached
   * - Query result inside a surface, and surfaces that overlap. Undefined,
       software must avoid it
     - Memory layout
     - None
     - Not applicable

Metrics
-------

Throughput tests print lines of the form ``METRIC name value``. A figure below
its target does not fail the test unless the table says so, and every
functional check in the same test still applies.

.. list-table::
   :header-rows: 1

   * - Metric
     - Test
     - Target
   * - ``tiles_rejected_per_clock``
     - ``dr6_hiz_rate`` (1x), also ``_1x`` and ``_4x``
     - 1.0
   * - ``samples_per_clock``, ``samples_per_clock_stencil``
     - ``dr7_fine_rate``
     - 32
   * - ``miss_packets_per_clock``
     - ``dr8_miss_stream``
     - none stated (recorded)
   * - ``miss_samples_per_clock_4x``
     - ``miss_stream_4x``
     - at least 14
   * - ``clock_enable_off_cycles_<unit>``
     - ``clock_enable_idle``, worst of twelve bursts for ``cmd``, ``meta``,
       ``hiz``, ``tile``, ``join``, ``ds``, ``clear`` and ``axi``, and
       ``chip_enable_off_cycles_banks``. A figure above the target fails the
       test, because the specification makes it a rule
     - at most 16
   * - ``bytes_per_sample``
     - ``scene_small``, with a read and write figure per stream
     - at most 1.0
   * - ``bytes_per_sample``
     - ``scene_window``, with a read and write figure per stream and the tile
       writes split by the format of each written block
       (``bytes_per_sample_tile_write_quarter``, ``_half``, ``_raw``)
     - at most 1.0
   * - ``late_quads_per_clock``
     - ``late_rate``
     - 1.0
   * - ``late_quads_per_clock_zero_latency``
     - ``late_rate_zero_latency``
     - 1.0
   * - ``late_quads_per_clock_write_1x``, ``_2x``, ``_4x``
     - ``late_rate_zero_latency_write``. A figure below the target fails the
       test
     - 1.0
   * - ``late_quads_per_clock_random_1x``, ``_2x``, ``_4x``
     - ``late_rate_random_resident``, worst set of each mode. A figure below
       the target in any set fails the test
     - 1.0

``late_rate`` and ``late_rate_zero_latency`` count the late Z rate from the
256th result to the last shader request, so the shader's own latency at the
start and end of the stream stays out of the window. Both tests also print,
without a target, the rate from the first to the last result
(``late_quads_per_clock_end_to_end``), the shader's return
rate in the same window (``late_returns_per_clock_steady``), because results
cannot leave faster than the shader returns, and the request and return rates
over their own first and last transfers.

``late_rate_zero_latency_write`` and ``late_rate_random_resident`` take the
cycle of every quad result handshake at the result port and count from the
200th quad result to the one 200 before the last. They check the figure as
printed, to three decimals, against the target. ``late_rate_random_resident``
prints each set's rate to four decimals, because a loss of up to 15 cycles in
the window of 31,600 results still prints 1.000, and checks every set after
the last one has run.

Cover points
------------

- Every depth function with depth write on and off, in both formats and every
  MSAA mode.
- Every stencil operation as fail, depth-fail and pass operation, on both faces.
- Answers REJECT, ACCEPT and FINE each seen at least once per format.
- A lane with negative zero, NaN, and each infinity in D32F.
- A tile with ``range_unusable``.
- An edge tile with pixels outside the surface.
- A CLEAR of each plane alone and of both.
- An eviction of a partly drawn cleared tile.
- A tile fill answered with SLVERR.
- Q-channel requests accepted with dirty lines, denied for a queued command
  and for an open draw, during each of CLEAR, FLUSH and DECOMPRESS, with
  ``qreq_ni`` changing on an edge and mid-cycle, a reset in Q_STOPPED and
  Q_DENIED and during a drain, and ``qreq_ni`` low at reset release.
- A reset with traffic on every port.
- A late quad fully discarded, a sample discarded, and a return with coverage
  bits the request had clear.
- A converted packet, and an early packet passing held late quads.
- Exported NaN, negative zero, negative, above 1.0 and infinite depths in both
  formats, and the D24 tie at 0.5.
- 256 quads held by the shader, and 256 returns with the result port stalled.
- A late packet with no covered lane.
- A write of the last metadata line of a surface whose entries end 8, 16, 24,
  32, 40, 48 and 56 bytes into it.
- A tile fill of a tile with a CLEARED, a QUARTER, a HALF and a RAW block
  while the depth reads are watched.

Each cover point has one or more names in ``dv/cover_points.list``. The
reference model, the Q-channel model, the AXI memory model and ``tb_top``
count them, and every top-level test prints ``COVER <name> <count>`` lines at
its end. ``cleared_partial_evict`` counts the eviction of a partly drawn
cleared tile when the memory sees the tile's write-back before the tile is
drawn again, and fails if that write never comes. Depth functions are counted per
format with depth write off and on, and separately per MSAA mode.

The Q-channel deny and request points are sampled from the power controller
model's record of the work sent to the block (Top-level testbench, section
"Power controller model"). A command stays in the record from its push until a FENCE
read or a tile taken shows that it has completed, and a draw is open from the
first beat of it taken until its end-of-draw beat is taken.

- ``q_request_during_clear``, ``q_request_during_flush`` and
  ``q_request_during_decompress`` count each fall of ``qreq_ni`` while a
  CLEAR_DEPTH, FLUSH or DECOMPRESS is in the record.
- ``q_deny_queued_command`` counts a rise of ``qdeny_o`` when, both at the
  fall of ``qreq_ni`` and at the deny, a command is in the record and no
  DRAW_BEGIN waits for its end-of-draw beat. An open draw cannot have caused
  that deny.
- ``q_deny_open_draw`` counts a rise of ``qdeny_o`` when, both at the fall of
  ``qreq_ni`` and at the deny, a draw is open and no command is in the record,
  so the open draw is the only cause left.

A reset empties the record, and a request pending at reset release samples
none of these points.

Coverage
--------

``make test`` builds every bench with Verilator line and user coverage and
writes one coverage file per test. ``make coverage`` merges them with
``verilator_coverage`` and counts the RTL under ``rtl/`` only, unit and
top-level tests together. A line is covered when a block that holds it ran,
and a branch is one arm of an ``if``, ``else``, ``case`` item or ``?:``. The
target fails when any of the following holds:

- lines or branches stay below 90 %
- a test of the list left no coverage file, or the merged data has a line
  that cannot be read
- a cover point of ``dv/cover_points.list`` was not hit and has no waiver
- a cover property of the RTL (``CZ_COVER``) was hit in no bench and has no waiver
- the data or the RTL sources hold no cover property at all

A cover property is counted once per source file and line, with the hits of
every instance in every bench added, so a module placed eight times is hit
when any one of its instances is. The RTL sources are searched for
``CZ_COVER`` as well, so a property that no bench builds counts as not hit.
Every property left unhit is listed with its file and line.

Exclusions are kept in ``dv/coverage_waivers.txt``, one line, line range,
cover point or cover property per entry with its reason. An excluded line
leaves both counts, and a cover property is named by its file and name
(``property rtl/cmd/cz_cmd_ctx.sv:ctx_cover_all_busy``).
The uncovered lines and branches of the last run are written to
``build/coverage/uncovered.txt``, and an annotated merge to
``build/coverage/merged.info``.

Verilator puts line points on the statement blocks of procedural code and on
the arms of ``?:``, so the line figure counts the lines of those blocks, not
every source line. Continuous assignments without ``?:`` have no point.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - RTL lines covered, every test of ``dv/regress.list`` merged
     - at least 90 %
     - 100.0 % (2,083 of 2,083, 11 waived)
     - ``make coverage``
   * - RTL branches covered
     - at least 90 %
     - 100.0 % (1,810 of 1,810, 9 waived)
     - ``make coverage``
   * - Test plan cover points hit
     - every one, or waived with a reason
     - 166 of 166 hit, none waived, none missed
     - ``make coverage``
   * - RTL cover properties hit, every instance in every bench merged
     - every one, or waived with a reason
     - 118 of 118 hit (248 instances), none waived
     - ``make coverage``

The figures come from one ``.ci/run`` on a clean checkout, in which all 129
entries of the list passed. ``scene_small`` and ``scene_window`` run on a
build without coverage (they are marked ``nocoverage`` in the list), because
the codec traffic of ``scene_small`` makes a coverage build much slower, so
their lines are not in the figures. Their test plan cover points are still
counted. The waived lines and branches are listed in
``dv/coverage_waivers.txt`` with their reasons, and no cover point or cover
property is waived.

Four cover properties are reached only in unit testbenches. The tile
decoder's ``ext_beside_fill`` and ``ext_passed_over`` need a clear engine
request beside a fill, which the block never issues, because DECOMPRESS and
RESUMMARIZE wait until every earlier draw has retired
(``tile_shared_decoder``). ``evict_partial``, a write-back of part of a
tile's blocks in three or more requests, is reached by
``tile_partial_writeback``. ``third_entry_taken``, a write taking a bank's
third write-buffer entry while a read holds the bank, is reached by the
bank-pair streams of ``tile_banks``. At the top level a packet's entry waits
behind the next packet's reads as a second entry, and the third stays free
in every test of the list.

The tile cache history had a cover property for a closed fence with a lookup
still in flight, which no bench reached. It needs a maintenance request
while a lookup is between the metadata cache and the reservation stage. The
whole-surface commands and the Q-channel drain request maintenance only after
every context has retired, and no tile is taken until the command is done, so
no lookup is in flight at the top level, and ``own_maint_alone`` forbids it
in the unit testbench. A copy of that testbench that requested maintenance
while a reservation waited in the stage reached the state for 10 cycles, and
when the reservation left the stage the maintenance was taken with the slot
pinned (``own_maint_alone`` and ``maint_unpinned`` failed). The wait on
lookups in flight therefore never changed an outcome and did not make
maintenance safe, so it was removed with the property, and the assertion
``fence_no_lookup`` now states the rule.

Status
------

In the last run of ``.ci/run`` on a clean clone every entry of
``dv/regress.list`` passed (129 of 129, 1,261 s for ``make test``), all 71
proofs of ``make formal`` passed, and ``make mutants`` printed 37 killed,
4 proved equivalent and 2 waived of 43 rows. The whole run took 1,779 s.

The model self-test (``tb_model_selftest``) is the unit entry
``model_selftest``. It instantiates no RTL module and
takes only the package from the RTL. The tags of the shader returns and
results it feeds the model are read from the packets it sent, because the
rasterizer's tag counter has no initial value and is randomized under
``+verilator+rand+reset+2``. Two copies
that were not committed, one with the pass mask of the converted quad changed
and one with an expected D24 export value changed, printed ``TEST FAILED``.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Status
   * - unit ``regs`` (``tb_cz_regs``)
     - 1
     - Pass
   * - unit ``cmd`` (``tb_cz_cmd``)
     - 1
     - Pass
   * - unit ``axi`` (``tb_cz_axi_mst``)
     - 1
     - Pass
   * - unit ``clear`` (``tb_cz_clear``)
     - 1
     - Pass
   * - unit ``clear_tile_done_at_once`` (``tb_cz_clear``)
     - 1 (``+PHASE=tile_done_at_once``)
     - Pass
   * - unit ``clear_meta_done_at_once`` (``tb_cz_clear``)
     - 1 (``+PHASE=meta_done_at_once``)
     - Pass
   * - unit ``clear_chunk_reads`` (``tb_cz_clear``)
     - 1 (``+PHASE=chunk_reads``)
     - Pass
   * - unit ``meta`` (``tb_cz_meta_cache``)
     - 1
     - Pass
   * - unit ``meta_zero`` (``tb_cz_meta_cache``)
     - 1
     - Pass
   * - unit ``meta_seed11`` (``tb_cz_meta_cache``)
     - 11 (``+SEED``)
     - Pass
   * - unit ``meta_seed12`` (``tb_cz_meta_cache``)
     - 12 (``+SEED``)
     - Pass
   * - unit ``meta_seed13`` (``tb_cz_meta_cache``)
     - 13 (``+SEED``)
     - Pass
   * - unit ``meta_seed14`` (``tb_cz_meta_cache``)
     - 14 (``+SEED``)
     - Pass
   * - unit ``meta_seed15`` (``tb_cz_meta_cache``)
     - 15 (``+SEED``)
     - Pass
   * - unit ``meta_surface_end`` (``tb_cz_meta_cache``)
     - 1 (``+PHASE=surface_end``)
     - Pass
   * - unit ``hiz`` (``tb_cz_hiz``)
     - 1
     - Pass
   * - unit ``tile`` (``tb_cz_tile_cache``)
     - 1
     - Pass
   * - unit ``tile_shared_decoder`` (``tb_cz_tile_cache``)
     - 1 (``+PHASE=shared_decoder``)
     - Pass
   * - unit ``tile_partial_writeback`` (``tb_cz_tile_cache``)
     - 1 (``+PHASE=partial_writeback``)
     - Pass
   * - unit ``tile_banks`` (``tb_cz_tile_banks``)
     - 1
     - Pass
   * - unit ``tile_fill_chunks`` (``tb_cz_tile_cache``)
     - 1 (``+PHASE=fill_chunks``)
     - Pass
   * - unit ``ds`` (``tb_cz_ds``)
     - 1
     - Pass
   * - unit ``ds_join`` (``tb_cz_pkt_join``)
     - 1
     - Pass
   * - unit ``ds_export`` (``tb_cz_ds_export``)
     - 1
     - Pass
   * - unit ``sb`` (``tb_cz_sb``)
     - 1
     - Pass
   * - unit ``model_selftest`` (``tb_model_selftest``)
     - 1
     - Pass
   * - ``regs``
     - 1
     - Pass
   * - ``cmd_errors``
     - 1
     - Pass
   * - ``smoke``
     - 1
     - Pass
   * - ``compare_funcs``
     - 1
     - Pass
   * - ``compare_funcs_stencil``
     - 1
     - Pass
   * - ``stencil_ops``
     - 1
     - Pass
   * - ``bounds_clamp``
     - 1
     - Pass
   * - ``bounds_clamp``
     - 12
     - Pass
   * - ``random_draws``
     - 1
     - Pass
   * - ``random_draws``
     - 2
     - Pass
   * - ``random_draws``
     - 3
     - Pass
   * - ``random_draws``
     - 4
     - Pass
   * - ``random_draws``
     - 5
     - Pass
   * - ``random_draws``
     - 6
     - Pass
   * - ``cleared_partial_evict``
     - 1
     - Pass
   * - ``clear_inflight``
     - 1
     - Pass
   * - ``dr1_accept_writeoff``
     - 1
     - Pass
   * - ``dr2_empty_draws``
     - 1
     - Pass
   * - ``dr3_one_plane_clear``
     - 1
     - Pass
   * - ``dr5_clamp_direction``
     - 1
     - Pass
   * - ``dr6_hiz_rate``
     - 1
     - Pass
   * - ``dr7_fine_rate``
     - 1
     - Pass
   * - ``dr8_miss_stream``
     - 1
     - Pass
   * - ``miss_stream_4x``
     - 1
     - Pass
   * - ``reset_mid_traffic``
     - 1
     - Pass
   * - ``unusable_range``
     - 1
     - Pass
   * - ``fill_error``
     - 1
     - Pass
   * - ``scene_small``
     - 1
     - Pass
   * - ``scene_window``
     - 1
     - Pass
   * - ``qchannel_accept_dirty``
     - 1
     - Pass
   * - ``qchannel_accept_late``
     - 1
     - Pass
   * - ``qchannel_deny``
     - 1
     - Pass
   * - ``qchannel_during_ops``
     - 1
     - Pass
   * - ``qchannel_reset``
     - 1
     - Pass
   * - ``qchannel_exit_traffic``
     - 1
     - Pass
   * - ``qchannel_random``
     - 1
     - Pass
   * - ``qchannel_random``
     - 2
     - Pass
   * - ``qchannel_random``
     - 3
     - Pass
   * - ``qchannel_random``
     - 4
     - Pass
   * - ``qchannel_random``
     - 5
     - Pass
   * - ``qchannel_random``
     - 6
     - Pass
   * - ``qchannel_random``
     - 13
     - Pass
   * - ``qchannel_tile_ahead``
     - 1
     - Pass
   * - ``qchannel_lookup_miss``
     - 1
     - Pass
   * - ``clock_enable_idle``
     - 1
     - Pass
   * - ``queries``
     - 1
     - Pass
   * - ``axi_errors``
     - 1
     - Pass
   * - ``axi_errors``
     - 12
     - Pass
   * - ``backpressure``
     - 1
     - Pass
   * - ``resets``
     - 1
     - Pass
   * - ``late_discard_then_early``
     - 1
     - Pass
   * - ``converted_behind_late``
     - 1
     - Pass
   * - ``depth_export``
     - 1
     - Pass
   * - ``sb_full``
     - 1
     - Pass
   * - ``sb_visit_records``
     - 1
     - Pass
   * - ``reset_with_quads``
     - 1
     - Pass
   * - ``random_late_mix``
     - 1
     - Pass
   * - ``random_late_mix``
     - 2
     - Pass
   * - ``random_late_mix``
     - 3
     - Pass
   * - ``random_late_mix``
     - 4
     - Pass
   * - ``random_late_mix``
     - 5
     - Pass
   * - ``random_late_mix``
     - 6
     - Pass
   * - ``late_rate``
     - 1
     - Pass
   * - ``late_rate_zero_latency``
     - 1
     - Pass
   * - ``shader_req_fields``
     - 1
     - Pass
   * - unit ``ddpcm_study`` (``tb_cz_ddpcm_study``)
     - 1
     - Pass
   * - unit ``ddpcm_enc`` (``tb_cz_ddpcm_enc``)
     - 1
     - Pass
   * - unit ``ddpcm_dec`` (``tb_cz_ddpcm_dec``)
     - 1
     - Pass
   * - ``compress_formats``
     - 1
     - Pass
   * - ``compress_occluders``
     - 1
     - Pass
   * - ``compress_clear_inflight``
     - 1
     - Pass
   * - ``compress_resummarize``
     - 1
     - Pass
   * - ``compress_errors``
     - 1
     - Pass
   * - ``pwr_drain``
     - 1
     - Pass
   * - ``pwr_drain``
     - 2
     - Pass
   * - ``tile_history_window``
     - 1
     - Pass
   * - ``tile_history_window``
     - 2
     - Pass
   * - ``tile_history_interlock``
     - 1
     - Pass
   * - ``tile_history_interlock``
     - 2
     - Pass
   * - ``tile_random_ops``
     - 1
     - Pass
   * - ``tile_random_ops``
     - 2
     - Pass
   * - ``tile_random_ops``
     - 3
     - Pass
   * - ``tile_random_ops``
     - 4
     - Pass
   * - ``tile_random_ops``
     - 5
     - Pass
   * - ``tile_random_ops``
     - 6
     - Pass
   * - ``decompress_interleaved``
     - 1
     - Pass
   * - ``decompress_read_error``
     - 1
     - Pass
   * - ``meta_thrash``
     - 1
     - Pass
   * - ``writeback_backpressure``
     - 1
     - Pass
   * - ``decompress_reset``
     - 1
     - Pass
   * - ``writeback_reset``
     - 1
     - Pass
   * - ``reset_first_cycle``
     - 1
     - Pass
   * - ``surface_switch_inflight``
     - 1
     - Pass
   * - ``qchannel_drain_write_error``
     - 1
     - Pass
   * - ``hiz_same_tile_stream``
     - 1
     - Pass
   * - ``meta_partial_line_strobe``
     - 1
     - Pass
   * - ``fill_chunk_reads``
     - 1
     - Pass
   * - ``walk_chunk_reads``
     - 1
     - Pass
   * - ``qchannel_reset_stopped``
     - 1
     - Pass
   * - ``qchannel_raise_first_cycle``
     - 1
     - Pass
   * - ``late_rate_zero_latency_write``
     - 1
     - Pass
   * - ``late_rate_random_resident``
     - 1
     - Pass
   * - ``status_idle_quiesced``
     - 1
     - Pass

At commit 7fbe809 ``tile_history_window`` (seeds 1 and 2) passed with
``scripts/regress.py``. On the same build ``tile_random_ops`` (seeds 1, 2 and
3), ``compress_formats``, ``compress_resummarize`` and ``random_draws`` (seed
1) were run with the arguments that ``scripts/regress.py`` gives, and all
passed. No other entry was run at that commit.

``tile_history_window`` of ``make test`` prints figures taken from the AXI
log. A write-back job is a run of depth write bursts of one tile, and a
refill is the next depth read of that tile. In each seed and pass at most 24
to 29 younger jobs issued their addresses before a job's last response, so
the write-back table was close to full, and 25 to 53 refills followed the
last response of their own write-back within 64 cycles. For those close refills at most 17 to 24
younger jobs had issued an address before the refill read. That count is a
lower bound of the history records pushed between the eviction and the
refill, because jobs still being encoded have no address yet, and the exact
count cannot be seen at the ports. At 1x about 80 % of the metadata fill reads
were of lines filled before.

``tile_history_interlock`` (seeds 1 and 2) passed with ``scripts/regress.py``
with coverage at the commit that added it, in 370,292 and 365,452 cycles.
The metadata cache held a lookup back by the lookup limit in 4,457 and 5,881
cycles, and the oldest lookup at a reservation needed 39 and 42 of the 48
records. On a copy with a ring of eight records, the limit ignored by the
metadata cache and ``history_covers_lookup`` removed, seed 1 failed with
compressed image mismatches in layers 0, 2 and 4 and a depth mismatch
against the model after DECOMPRESS.

With the RTL and testbench of commit 26181e0 the random top-level tests were
run at further seeds with ``scripts/regress.py`` on a build without coverage,
one at a time: ``random_draws`` 3 to 10, ``qchannel_random``,
``random_late_mix`` and ``tile_random_ops`` 4 to 10, and
``tile_history_window``, ``tile_history_interlock`` and ``pwr_drain`` 3 to 6.
All 41 runs passed, with no data mismatch, assertion or watchdog. Seeds 3 to
6 of ``random_draws`` and 4 to 6 of the other three took at most 21 s of
processor time each, so they are in ``dv/regress.list``.

With the RTL and testbench of commit c00b4e6 the top-level tests were run at
further seeds on one build with coverage, two at a time, with the command
lines of ``scripts/regress.py``: ``random_draws``, ``random_late_mix``,
``tile_random_ops``, ``qchannel_random``, ``meta_thrash``, ``backpressure``,
``reset_mid_traffic`` and ``scene_small`` at seeds 11 to 20, and every other
top-level test of ``dv/regress.list`` at seeds 11 to 16. All 410 runs passed,
with no data mismatch, assertion or watchdog. Three of those seeds reach cover
points more often than the fixed seeds, so they are in ``dv/regress.list``.
``axi_errors`` seed 12 takes four tile fills answered with SLVERR
(``tile_fill_slverr``, hit once by the fixed seeds, in ``fill_error``).
``qchannel_random`` seed 13 has three denies that only an open draw could
cause (``q_deny_open_draw``, at most two in any fixed seed). ``bounds_clamp``
seed 12 retires two contexts in one clock (``ctx_cover_two_done``), which no
fixed top-level seed does. The three runs take 15 s of processor time.

``surface_switch_inflight``, ``qchannel_drain_write_error`` and
``hiz_same_tile_stream`` passed with ``scripts/regress.py`` (seed 1, build
without coverage) at the commits that added them, in 2.5 s, 0.7 s and 0.9 s,
and again on a coverage build, whose cover property counts appear under
"Requests that meet". After the model change that came with
``surface_switch_inflight``, ``smoke``, ``tile_random_ops`` (seed 1),
``decompress_interleaved``, ``axi_errors``, ``queries``, ``cmd_errors``,
``compress_resummarize`` and ``reset_mid_traffic`` passed on the same build.
No other entry was run at those commits, and the model self-test was not run.

``qchannel_raise_first_cycle`` passed with ``scripts/regress.py`` (seed 1,
build without coverage) at the commit that added it, in 3.1 s, and in the
``.ci/run`` result above. It came with the power controller
model's rule for ``qreq_ni`` raised in the first cycle after reset. Copies
that were not committed failed with the exit cycle expected one later, in
the model or in the test, and with STATUS 0x0000000B expected before the
exit. A copy without the new rule failed as well, because the model then
holds a rise late in cycle 1 to the four-cycle exit bound of Q_STOPPED and
reports ``qaccept_no`` rising five cycles after ``qreq_ni``.
With that model and the STATUS expectations of the reset tests stated
against the reset exit, ``smoke``, ``qchannel_raise_first_cycle``,
``qchannel_reset``, ``qchannel_reset_stopped``, ``qchannel_random`` (all
seven seeds), ``resets``, ``reset_mid_traffic``, ``reset_with_quads``,
``regs``, ``decompress_reset``, ``writeback_reset`` and ``reset_first_cycle``
passed with ``scripts/regress.py`` on one build without coverage.

``late_rate_random_resident`` passed in the ``.ci/run`` result above in
208 s, with all twelve sets at 1.0000 quads per clock. On the RTL with a
two-entry bank write buffer it failed at 1x, with the six sets at 0.9942,
0.9917, 0.9917, 0.9939, 0.9896 and 0.9927 quads per clock, while every set at
2x and 4x gave 1.0000. The bank-pair streams of ``tile_banks`` failed there
as well (0.941 of the reads granted at 1x with the write four clocks after
the read), and pass with every read granted in every mode.

The write strobe check, the read window of the AXI memory and the Q-channel
reset rules of the power controller model are on in every top-level test.

Protocol model counterexamples
------------------------------

Each counterexample of the protocol models (see the protocol model notes) is
tied to the tests that can exercise the same sequence on the RTL. Where no
directed top-level test exists, the table says so, and the random tests named
for that case are not shown to reach the sequence.

.. list-table::
   :header-rows: 1

   * - Case
     - Tests that can reach it
     - Directed top-level test
   * - C1 eviction update overtaken by a new reservation
     - Tile cache unit test (reservations waiting on an evicting tag, refills
       with the written states), ``random_draws``, ``scene_small``
     - none
   * - C2 metadata fill before the CLEAR write
     - AXI manager unit test (no read issued to a line with a write
       outstanding), hazard check of the testbench AXI memory in every test
     - none
   * - C3, C4, C5 failed fill value outside the bounds
     - ``fill_error``, tile cache unit test (failed fills)
     - ``fill_error``
   * - C6 failed fill left clean
     - ``fill_error`` (eviction and re-read), tile cache unit test
     - ``fill_error``
   * - C7 failed metadata fill left clean
     - Metadata cache unit test (fills with errors, image after flush),
       ``axi_errors``
     - none for a metadata fill alone
   * - C8 unusable range merged into the bounds
     - ``unusable_range``, HiZ unit test
     - ``unusable_range``
   * - C9 widening lost between consecutive commits
     - HiZ and metadata cache unit tests (forwarding, atomic merge),
       ``random_draws``
     - ``hiz_same_tile_stream``
   * - C10 clamped write outside unclamped bounds
     - ``dr5_clamp_direction``
     - ``dr5_clamp_direction``
   * - C11 rejected tile that changes stencil
     - HiZ unit test (stencil guard), REJECT safety check in ``stencil_ops``
     - ``stencil_ops``

Design review with a built part
-------------------------------

Two Design review rows needed a built part before they could be tested.

- Quiescence drain: a draw's end-of-draw beat taken, its last tile answered
  FINE, its packets not yet sent, the command FIFO empty. A quiescence request
  must keep taking that tile's packets and the shader returns until every
  context retires, and then accept. Test ``qchannel_tile_ahead``.
- Edge block in HALF: a block crossed by an edge between two planes must store
  as HALF and decode exactly. Edge and corner-edge blocks in ``unit/ddpcm_enc``
  and the written blocks of ``compress_formats``.

Formal proofs
-------------

``make formal`` runs the codec proofs listed below and the state history
proof after them. The DDPCM codec microarchitecture note, section "Formal
proofs", gives each codec property, engine and run time, and how the parts
combine into decode of encode.

.. list-table::
   :header-rows: 1

   * - Tasks
     - Size
     - Kind
   * - ``flow``
     - flow module, latency 3
     - full proof
   * - ``bounds``
     - 16 values of 16 bits
     - full proof (k-induction, depth 8)
   * - ``order``
     - ``N = 4``, ``W = 16``
     - bounded, depth 31
   * - ``identity_raw``
     - ``N = 4``, ``W = 16``, RAW blocks
     - bounded, depth 26
   * - ``cover``
     - ``N = 4``, ``W = 16``
     - cover, depth 30
   * - ``format_quarter``, ``format_closed``, ``format_raw``
     - ``N = 4``, ``W = 36``
     - combinational
   * - ``format_half_0`` to ``format_half_5``
     - ``N = 4``, ``W = 36``
     - combinational, depth 16 (one sample per step)
   * - ``encode_quarter``
     - ``N = 4``, ``W = 36``, one block
     - bounded, depth 32
   * - ``decode_quarter``, ``decode_half``
     - ``N = 4``, ``W = 36``, one image
     - bounded, depth 31
   * - ``half_corner_0`` to ``half_corner_3``, ``half_quarter_fits``,
       ``half_bridge``, ``half_pair_0`` to ``half_pair_5``
     - ``N = 4``, ``W = 36``, one block, assume-guarantee
     - bounded, depth 25
   * - ``decode_half_staged``, ``decode_half_bridge``, ``decode_half_rules``
     - ``N = 4``, ``W = 36``, one HALF image, assume-guarantee
     - bounded, depth 16 and 32
   * - ``identity_half_0`` to ``identity_half_5``
     - ``N = 4``, ``W = 36``, one HALF block, join of the encoder, decoder
       and format guarantees
     - bounded, depth 32
   * - ``quarter_fields``, ``quarter_bridge``, ``quarter_choice``,
       ``quarter_format_fields``, ``quarter_format``
     - ``N = 4``, ``W = 32``, one QUARTER block, assume-guarantee
     - bounded, depth 25
   * - ``decode_quarter_staged``, ``decode_quarter_rules``
     - ``N = 4``, ``W = 32``, one QUARTER image, assume-guarantee
     - bounded, depth 16 and 31
   * - ``identity_quarter``
     - ``N = 4``, ``W = 32``, one QUARTER block, join of the encoder, decoder
       and format guarantees
     - bounded, depth 32

``encode_half`` (one HALF block through the encoder at ``N = 4``,
``W = 36``, as one task) is in the sby file but not decided and not in
``make formal``. It is in the known-issues list. The ``half_*`` tasks prove
the same property in stages, each assuming what another proves.
``identity_half_0`` to ``identity_half_5`` prove decode of encode for every
HALF block by assuming the encoder, decoder and format guarantees in the
cycles where their tasks assert them. ``identity_quarter`` does the same for
every QUARTER block at ``W = 32``, the smallest width with 2-bit QUARTER
residuals at ``N = 4``, on its own chain of QUARTER tasks in one harness.
``identity`` (end to end at ``N = 4``, ``W = 16``)
is not decided either and stays outside ``make formal``. The simulation
checker ``cz_ddpcm_check`` compares every encoder image and every decoded
block of the encoder unit test with the same format rules at both sizes.

State history proof
~~~~~~~~~~~~~~~~~~~

``dv/formal/tilehist`` proves the lookup limit of the tile cache state
history on ``cz_tile_hist`` at ``Depth = 4`` and ``StampWidth = 4``. The
harness (``cz_tile_hist_formal``) is the environment, with every choice a
free input each clock. It holds the metadata entries of two tiles, write-back
jobs that write (up to three waiting for their update, states set and updates
accepted in push order), lookups taken by the metadata cache's rule (the
count plus two within the limit, registered), up to four lookups in flight
whose entry may be refreshed while they wait, and a reservation stage that
compares only while no job of its tile waits (as for an evicting tag) and
pushes at most one victim job when it leaves. Maintenance is requested, taken
when the history reports quiet and every lookup has left the stage (the
design relies on its environment for the second condition), walks with any
number of pushes, may drop the ring, and ends when every update is accepted.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine, result
   * - ``limit``
     - every reservation compare finds the ring holding every record from its
       lookup's stamp on, and no lookup is taken between a maintenance accept
       and its end
     - smtbmc bitwuzla, full proof by k-induction (depth 2), 1 s
   * - ``refill``
     - at every reservation compare, the lookup's entry with the history
       applied equals the metadata entry after the tile's last write-back, in
       every block state and in the stencil flag
     - smtbmc bitwuzla, full proof by k-induction (depth 2), 22 s
   * - ``cover``
     - a lookup held by the limit with lookups and jobs in flight, and a
       compare whose lookup entry was stale and which the history corrected
     - smtbmc yices, both reached (depth 24), 1 s

Both proofs rest on invariants stated as further assertions in the harness:
the counts agree with the environment, every lookup in flight has room for
the records that the requests ahead of it can push, the limit and the
registered credit lag the counts by one clock each, and, for ``refill``, the
ring holds exactly the newest record of each tile and block with the states
of the job that wrote it. The harness leaves out the metadata cache and HiZ
pipelines (any order-keeping pipeline with refreshed entries is allowed),
the slot table, fills and the write-back datapath, clean victims, which
write no record, and the same-clock ordering of a lookup and an update in
the metadata cache, which the stamp covers by taking the count before the
clock's update. The tile index is one bit wide in the environment. The
times are wall clock of one ``make formal FORMAL_JOBS=2`` run, two tasks at a
time on a machine loaded with other runs. The simulation counterparts at full
size are ``history_covers_lookup`` (the ``limit`` rule) in the unit and
top-level benches, the metadata cache unit bench's check that no lookup is
taken beyond the limit, and, for ``refill``, the reference images of the
tile cache unit bench and the top-level model. On a copy with a ring of eight
records and the limit ignored by the metadata cache, ``history_covers_lookup``
fails in ``tile_history_interlock`` (seed 1).

Scoreboard proofs
~~~~~~~~~~~~~~~~~

``make formal`` also runs the scoreboard tasks of ``dv/formal/sb``. The
scoreboard microarchitecture note, section "Formal proofs", gives each
property, the harness and the run times. All of them are bounded except
``links``, which is proved by k-induction.

.. list-table::
   :header-rows: 1

   * - Tasks
     - Size
     - Kind
   * - ``order``
     - 4 tags, 2 visit records, 4 quad positions
     - bounded, depth 16
   * - ``tags``, ``buffer``
     - 4 tags, 2 visit records
     - bounded, depth 19
   * - ``progress``
     - 8 tags, 8 visit records
     - bounded, depth 26
   * - ``links``
     - 8 tags, 8 visit records
     - proved, k-induction
   * - ``cover``
     - 4 tags, 2 visit records
     - cover, depth 15

Tile cache ownership proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` also runs the tile cache ownership proofs of
``dv/formal/tile``. The tile cache microarchitecture note, section
"Ownership proofs", gives each property, the environment and the simulation
checkers that carry the same properties at full size.

.. list-table::
   :header-rows: 1

   * - Tasks
     - Size
     - Kind
   * - ``slots``
     - slot table, two groups of two slots
     - full proof (k-induction, depth 3)
   * - ``slots8``
     - slot table, two groups of four slots
     - full proof (k-induction, depth 3)
   * - ``fill``
     - fill engine, miss queue of two jobs, two slots, decoder cut out
     - full proof (k-induction, depth 1)

Each simulation checker of these properties has failed on a planted fault in
a copy of the repository, in ``unit/tile`` and, for ``own_release_held``, in
``smoke`` and ``random_draws``. The tile cache microarchitecture note
(section "Ownership proofs") lists the faults and the first failures.

AXI manager proofs
~~~~~~~~~~~~~~~~~~

``dv/formal/axi/cz_axi.sby`` runs ``cz_axi_mst`` with two read and two write
bursts outstanding (``MaxReads = 2``, ``MaxWrites = 2``), or four writes in the
tasks named ``four``, between free streams and a free AXI subordinate. Reset
is held for the first cycle only. The rules are written once, in
``cz_axi_mst_check``, as one expression each. The proof harness assumes the
environment rules and asserts the manager rules.

The environment rules are the stream request contract (length below 16,
32-byte aligned, inside one 4 KiB page) and the subordinate's side of AXI:
R and B held with their payload until ready, R only for an ID with an open
AR and with RLAST on the beat its AR length gives, and B only for an ID with
a burst whose AW and WLAST have both been taken. B may therefore come in the
cycle after the later of its AW and WLAST handshakes, which is the earliest
AXI allows. The harness tracks one write request, one of its data beats with
one byte lane, one read request, one AW burst and one R beat, each chosen by
the solver.

A configuration narrows the stimulus with harness parameters: the streams
that may send requests (``Streams``), the largest length field (``MaxLen``),
the pages (``PageBits``) and the lines within a page (``LineBits``) that
addresses may use, and the free data bits (``DataBits``, or none with
``ZeroData``). The bits outside a configuration are tied to zero in the
harness instead of being assumed zero, so they become constants before the
solver runs. This admits the same traces. In one run of
``make formal FORMAL_JOBS=2 FORMAL_RUNS="axi/cz_axi.sby:guard axi/cz_axi.sby:coalesce hiz/cz_hiz.sby:answer hiz/cz_hiz.sby:cover"``,
``guard`` and ``coalesce`` took 13 s and 9 s of process time as sby reports
it (12 s and 8 s of wall clock).

.. list-table::
   :header-rows: 1

   * - Rule
     - Checked as
   * - Read requests
     - The tracked request is the AR whose turn it is on its ID, with its
       address and length, and no AR is shown for an ID that has no request
       waiting.
   * - Read data
     - The tracked R beat reaches the stream named by its ID, in R order, with
       its data, ``last`` and error, and no stream beat is shown without an R
       beat behind it, nor to two streams at once.
   * - Write responses
     - No response is shown to a stream that has none owed, and the
       response whose turn is the tracked request's comes after the B of the
       burst holding that request, with that B's error.
   * - Idle
     - With ``idle_o`` high every request has had its AR or response, every
       AR its last beat, every AW its B and every data beat its W.
   * - Read after write
     - The tracked read, accepted in the cycle of the tracked write or later,
       is not shown on AR while the two share a 64-byte line and the write's
       B has not been taken.
   * - Port guard
     - From the first cycle of the tracked AW burst on AW until its B, AR
       shows no burst that shares a line with it, and AW shows no burst of
       another ID that does.
   * - Coalescing
     - The AW that covers the tracked request holds it whole at the right
       offset, and the tracked byte and strobe leave on W unchanged, in the
       W burst of that AW, at the request's beat plus its offset, with WLAST
       on the AW's last beat.
   * - Handshakes
     - AR, AW and W hold valid and payload until ready.

Reachability
^^^^^^^^^^^^

A bounded proof only counts where its depth reaches the case it is about.
The ``cover`` task states the hard cases as one-expression ``cover``
statements and finds the shortest trace to each. It runs with one stream, one
beat per request, one page, two lines and no data, and the reset cycle is
step 0.

.. list-table::
   :header-rows: 1

   * - Case
     - First step
   * - Tracked write answered, no stall
     - 9
   * - Tracked write answered after its AW waited for ready
     - 9
   * - Tracked write answered after a W beat waited for ready
     - 10
   * - Tracked write answered after its stream held the response ready low
     - 10
   * - Tracked write answered with an error response
     - 9
   * - Overlapping read held while the tracked write had no B, then taken on
       AR after that B
     - 10
   * - Tracked write answered after B was back-pressured (four writes, two
       streams)
     - 11

The last row is ``cover_four``, which also reaches every other row at the same
step. The covers, run once by hand at the ``guard`` configuration (two streams,
lengths up to 3, two pages), gave the same steps. An AW stall costs no step
because W leaves one cycle after AW. An assertion checked at step 10 needs
depth 11, so a depth of 11 reaches both hard cases and 12 adds one step of
margin.

Tasks
^^^^^

Every AXI task in ``make formal`` is bounded. The rule tasks run on
``abc bmc3``, and the ``cover`` and ``cover_four`` tasks run on ``smtbmc``
with yices. ``responses`` went from depth 10 to 11 in its own configuration. The tasks named ``small``
and ``four`` run deeper in smaller configurations and are added beside the
shallow ones, which stay. The times are wall clock of one
``make formal FORMAL_JOBS=2`` run, two tasks at a time on a machine loaded
with two layout runs and other jobs, and include the AIG conversion. The nine
AXI tasks ran first and took 2.6 minutes of wall clock and 248 s summed.

.. list-table::
   :header-rows: 1

   * - Task
     - Configuration
     - Depth
     - Time
   * - ``responses``
     - streams 0 and 1, lengths up to 3, two pages
     - 11
     - 30 s
   * - ``responses_small``
     - streams 0 and 1, one beat, one page, two lines, one data bit
     - 12
     - 16 s
   * - ``responses_four``
     - as ``responses_small``, with four writes
     - 13
     - 85 s
   * - ``guard``
     - streams 0 and 1, lengths up to 3, two pages, no data
     - 8
     - 13 s
   * - ``guard_small``
     - stream 0, one beat, one page, two lines, no data
     - 12
     - 43 s
   * - ``coalesce``
     - streams 0 and 1, lengths up to 3, two pages
     - 9
     - 9 s
   * - ``handshake``
     - four streams, full lengths, two pages
     - 12
     - 29 s
   * - ``cover``
     - stream 0, one beat, one page, two lines, no data
     - 12
     - 6 s
   * - ``cover_four``
     - as ``cover``, with four writes and streams 0 and 1
     - 13
     - 17 s

``responses`` at depth 11 and ``responses_small`` at depth 12 reach a write
answered after a W or response stall, and ``responses_four`` at depth 13
reaches one answered after B back-pressure. ``guard_small`` at depth 12
reaches a read that waits for the B of an overlapping write and is then
issued. With one stream, the rule that an AW of another ID shows no line of
the tracked burst is vacuous there, so that rule is checked by ``guard``
alone, to depth 8. To show the guard rules fire, a throwaway copy of the
read side that ignored the write table failed both ``guard`` and
``guard_small`` at step 5 on the read-after-write rule.

Not covered
^^^^^^^^^^^

* No proof is unbounded. ``abc pdr`` on the guard and response rules in the
  small configuration (``guard_pdr``, ``responses_pdr``) had reached frames 6
  and 9 without an invariant when stopped after about 5 minutes each. An
  induction would need invariants that tie the checker's counts to the
  request queues, the AR queue and the write table, and those are not
  written.
* ``guard`` at two streams stops at depth 8, below the read that waits for a
  B. ``guard_deep`` (depth 12) had passed depth 8 in 20 s and not depth 9
  after 4 minutes when it was stopped.
* ``abc bmc3`` passed depth 12 of the ``responses`` configuration
  (``responses_deep``) once, after 492 s. That is over the per-task budget,
  so it is not in ``make formal``.
* With two writes outstanding B is never back-pressured, because the B
  buffer holds two responses and a third B needs a third burst. A cover of B
  back-pressure at two writes stayed unreached to step 19. Only
  ``responses_four`` reaches it, and none of the guard tasks runs with four
  writes.

``responses_deep``, ``guard_deep``, ``guard_pdr`` and ``responses_pdr`` are in
the sby file and in the known-issues list.

The same rules run at full size as concurrent assertions in every simulation
of the manager. ``dv/unit/axi/cz_axi_mst_sva.sv`` is bound into
``cz_axi_mst`` in ``unit/axi`` and in the top bench, and picks the tracked
transfers with its own generator, a new one whenever the last is done. The
environment rules are asserted there, so the AXI memory models are checked
too.

HiZ test proofs
~~~~~~~~~~~~~~~

``dv/formal/hiz/cz_hiz.sby`` drives ``cz_hiz_test`` with one tile after reset
at full value width (32-bit depths, 24-bit bounds). The forwarding table is cut
to two entries, which one tile cannot fill. The surface and the draw contexts
are free and held while the tile is in the pipeline, and the tile, its entry
and the reservation ready are free. The harness keeps its own copy of the
canonical value, the D32F order, the clamp and the answer table, written from
the Depth values and Hierarchical Z test sections of the interface
specification (``cz_hiz_spec.svh``), and checks the answer when it leaves.

* The answer equals the table's answer for all eight functions, D24 and D32F,
  with FINE for an unusable or inverted range and for an exporting draw, and
  FINE instead of REJECT under the stencil guard. An end-of-draw beat leaves as
  REJECT.
* REJECT: no lane depth of the tile's range (canonicalized, then clamped when
  clamp is on) passes the compare against any storable order inside the bounds.
  Both are free solver variables, so a counterexample names them.
* ACCEPT: every such pair passes.
* The answer leaves within 9 clocks of reset.

The tile goes in at the first clock after reset and its answer leaves at step
8, so ``answer`` is bounded at depth 12 with ``smtbmc bitwuzla``, and
``cover`` reaches REJECT and ACCEPT in both formats, with clamp, with a
negative zero and a NaN in the range, and under an inverted clamp (depth 12,
every cover at step 8). In the run of the four tasks named under "AXI manager
proofs", ``answer`` took 14 s and ``cover`` 3 s, both as process time and as
wall clock reported by sby. Forwarding, the widening of earlier tiles of the same index and the
merge are not in this proof.

The simulation twin ``dv/unit/hiz/cz_hiz_test_sva.sv`` is bound into every
``cz_hiz_test`` of ``unit/hiz``. It keeps the accepted tiles with their
context and checks each request that leaves: tile order, REJECT and ACCEPT
against the four pairs of range ends and bound ends and one pair drawn
inside them, and REJECT and ACCEPT only where the answer table gives them
with the looked-up bounds. Widenings of earlier tiles only widen the bounds,
so this holds for every tile. The end-of-draw rule is the RTL's own
``eod_passes_as_reject``.

The HiZ unit test ends with a boundary phase in D24 at 2x and D32F at 4x.
Context k tests with function k, and every tile has an index of its own and
a chosen entry, so its bounds are exactly that entry. The tile ranges start
at ``hi``, end at ``lo``, equal the bounds or are a single order at either
end, and each of these is also run one order off on both sides. The D32F
cases add ends of -0.0 and +0.0 against bounds that end just below +0.0 or
start at it. Every answer is checked against the testbench's model. With the
fixed seed these cases are 440 D24 and 672 D32F tiles, 144 of them with
``rmin`` equal to ``hi`` and 224 with ``rmax`` equal to ``lo``, after
canonicalization (``make test-unit``). On a copy with the LEQUAL reject
compare of ``cz_hiz_test`` made non-strict, ``unit/hiz`` without the phase
passed. With it, ``hiz_sva_reject_table`` of the simulation twin failed, and
the model's answer check failed in the same clock on a D24 tile whose ``rmin``
equals ``hi``. The phase then runs a tie table with the answers of all eight
functions written out from the answer table: ranges whose ``rmin`` or ``rmax``
lies at ``lo`` or ``hi`` or one order beside it, points at either bound, a
range equal to the bounds and a single value against a single-value entry.
Each of these tiles must get the row's answer from both the RTL and the model,
26 rows in D24 and 57 in D32F under every function (208 and 456 tiles,
``make test-unit``).

Command error proofs
~~~~~~~~~~~~~~~~~~~~

``dv/formal/cmd/cz_cmd_errors.sby`` connects the register file, the command
FIFO and the decoder of the command front end as ``cz_cmd`` does, with every
other input free. The APB requester is free except for the protocol rule that
an access phase follows a setup phase, so CMD_PUSH writes are at least two
clocks apart.

* The FIFO never holds more than 64 words.
* A push into a full FIFO never falls in the clock of a decoder error.

The decoder reports an error two clocks after it pops the last word of the
command. A push that finds the FIFO full in that clock needs another push in
the clock before it to refill the popped word, and that clock is its own setup
phase. ``errors`` proves both properties by k-induction at depth 4 with
``smtbmc bitwuzla``, and ``cover`` reaches a push taken in the clock of a
decoder error at step 5. The two tasks took 1 s and 2 s. On a copy without
the setup-phase assumption the induction step failed on the second property.
The register file carries the second property as the assertion
``apb_errors_apart``, and counts one command error per clock.


Mutants
-------

We keep a table of deliberate test bugs in ``dv/mutants.tsv``. Every row is a
one-line fault in the RTL. ``scripts/mutants.py draw`` picks the lines of one
unit with a fixed seed, half on control lines and half on data lines, and
applies the first operator of a fixed list that matches. The row names the
unit test that must catch it.

``scripts/mutants.py run`` plants each row in its own copy of the repository
and runs that test. The row passes when the test fails. A build error, a
missing test or a wall-clock time-out is not a kill.

A row that survives gets a new test, or it is proved equivalent with eqy. For a
proof the waiver column reads ``eqy:dv/formal/mutants/<ID>.eqy``. The run then
links ``gold`` to the repository and ``gate`` to the mutant copy inside the
work folder and runs eqy there, with a limit of 600 s. Only an eqy PASS makes
the row ``equivalent``, which counts as passed and not as one of the two
waivers. Any other end, a time-out included, is reported as ``proof-failed``.

A row may instead name an sby miter, ``sby:dv/formal/mutants/<ID>.sby``. The
run then writes the mutated file with its module renamed to ``<name>_gate``
into the work folder, next to ``gold``, and runs sby there with the same limit.
A PASS of the miter counts like an eqy PASS.

Every proof in the table is now an sby config. A config reads the module and
its submodules with ``SYNTHESIS`` or ``CZ_NO_ASSERT`` defined, so the RTL
assertions stay out of the proof. Flops without reset start at zero in both
copies. The miters of M04 and M09 assume reset in the first cycle and leave it
free afterwards, the M34 miter leaves it free throughout, and the M26 config
writes the state after one reset cycle back as initial values (``sim -w``).
Note that a multiplier behind an unmatched register (for example the tile
index products in ``cz_cmd_tile``) keeps the solver from finishing, because
its two copies see different operands.

Row M04 (reset value of the port tile ``in_tile_q`` in ``cz_cmd_tile``)
is proved equivalent by the miter ``dv/formal/mutants/M04.sby``, and its
waiver column reads ``sby:dv/formal/mutants/M04.sby``. The runner renames the
mutated module to ``cz_cmd_tile_gate``, and the miter
``cz_cmd_tile_miter`` drives both copies from the same inputs and reset. It
asserts that the outputs and every register except the port tile agree, and
that the port tiles agree while ``in_valid_q`` is set. These hold by 1-step
induction, because every take loads the port tile in both copies and sets
``in_valid_q`` for the next clock only. With the real multipliers, bitwuzla,
yices and boolector were still on the first induction step after 3 to 5
minutes (the earlier eqy config stopped on the same two products). The
script therefore cuts the multiply-stage inputs ``layer_part_d`` and
``row_part_d`` in both copies, and the miter assumes what any function of
the operands gives: each copy holds its product registers while
``in_valid_q`` is low, and equal operands give equal products. After the cut
only the shared stride multiplier is left, and bitwuzla proves the miter in
about 3 s of process time. Without the equal-products assumption the
induction step fails, and with ``in_valid_q`` also reset to one in the copy
the base case fails.

Row M09 (reset value of ``open_stream_q`` in ``cz_axi_wr``) is proved that way
by ``M09.sby`` and ``cz_axi_wr_miter.sv``, at full table sizes. The miter
asserts that every output of the two copies is equal, that every flop of the
write side is equal except ``open_stream_q``, and that ``open_stream_q`` is
equal while ``open_valid_q`` is set. Storage without reset (FIFO and table
contents) starts with the same contents in both copies, and the first cycle
is in reset, after which reset is free. These assertions together are
inductive, so ``smtbmc bitwuzla`` closes the proof by k-induction at depth 3.
``scripts/mutants.py run --only M09`` took 371 s with the ``unit/axi`` run in
front of it. The same miter fails in induction when the gate instead changes
the reset value of ``open_valid_q``. The eqy config of the row, with the
request queues cut out, had proved 43 of 67 pieces and left the piece of
``err_q`` undecided, because that piece held the response queues and the
write table without the relation between the copies.

Row M26 (reset value of ``it_s_q`` in ``cz_tile_fill``) is proved equivalent
by ``dv/formal/mutants/M26.sby`` at the default queue depth of 32, which the
tile cache uses. No test can kill the row, because the register is loaded
with the fresh value in the first clock after reset and read only once
``it_fresh_q`` is clear.

The config reads the fill engine and the renamed copy as two tops and turns
the ``cz_tile_decoder`` instance of each into ports (``expose -evert``). The
decoder outputs become inputs that both copies share, and its inputs become
outputs. ``equiv_make`` then matches every signal by name except ``it_s_q``.
Each matched bit is mapped to an assertion that the two copies agree, and the
logic that reads it is given the gold value. This loses nothing, because at
the first clock and signal where the copies differ, every input of that
signal still agrees, so its own assertion fails. The script checks that all
31 outputs, the 12 decoder inputs and the 70 registers other than ``it_s_q``
are compared. With a blacklist of ``it_s_qx``, or one that also names ``cur_s``,
``it_fresh_q`` or ``fdw_depth_o``, the script stopped on these checks. Logic
that is the same in both copies then merges, and only the two bits of
``cur_s`` are left for ``smtbmc bitwuzla``, which proves them by k-induction
at depth 2. The guard flag ``it_fresh_q`` is matched too. In an eqy
partition a matched flag would become a free cut point and let the old value
through, but here every matched signal stays driven by the gold logic in the
same model.

Cutting the decoder out is sound. It is the same module with the same reset
in both copies, and its inputs are asserted equal on every clock, so its state
and outputs are equal as well. Its inputs come from registers and ports of the
fill engine only, never from its own outputs in the same clock.

``scripts/mutants.py run --only M26 --jobs 2`` reported the row
``equivalent`` after 190 s on a loaded machine, of which the ``unit/tile``
build and run took 105 s and sby 84 s. The same config was run on two copies
that are not equivalent, and both failed:

- With ``it_fresh_q`` also reset to zero, the base case failed in step 0 on
  the assertion for ``it_fresh_q``, and sby printed ``DONE (FAIL, rc=2)``.
- With ``cur_s`` also reading ``it_s_q`` unconditionally, the base case failed
  in step 1 on ``cur_s`` and ``it_s_d``, with ``DONE (FAIL, rc=2)``.

A third copy, which loads zero into ``op_err_q`` instead of ``sten_fail_q``
when a stencil operation starts, passed the base case and failed induction
on ``op_err_q``, so sby ended with ``DONE (UNKNOWN, rc=4)``. A fault that needs more than two clocks to show
therefore ends undecided rather than failed, and the runner reports it as
``proof-failed``.

The eqy config used before proved 41 of 79 pieces in 15 minutes, and a miter
of both copies on ``abc scorr`` and pdr took 19 minutes to prepare its model,
so neither fitted the 600 s limit. Both were removed.

Rows M10, M23 and M36 were taken out of the table when their lines changed
and are back with their original faults, each on the line that now does its
job. The table listed none of them as a survivor or a waiver when it left.

- M10 inverts the walk-state term of the clear engine's write request in
  ``cz_clear``. The line now also takes the tile worker's writes.
- M23 inverts the hit condition of the slot number reduction in
  ``cz_tile_slots``. It first stood on the per-slot match of the slot table
  and followed the slot number to the group reduction when the slots moved
  into groups. Row M43 puts the same fault on the per-slot reduction inside
  ``cz_tile_slot_group``, where the original line's job is done now.
- M36 negates the lane comparison that decides which residuals of row 0
  enter the QUARTER decoder's prefix sums in ``cz_ddpcm_dec_corr``. It first
  stood on the add-or-pass choice of the Kogge-Stone levels in
  ``cz_ddpcm_prefix``, which the correction no longer uses.

``scripts/mutants.py run --only M10,M23,M36,M43`` killed all four (78 to
99 s each). Two further rows were rewritten in place. M41 keeps its fault
(``||`` to ``&&`` between the enable and the APB select) on the gate enable
of ``cz_pwr``, whose last term changed from the reset to ``run_q``. M25
keeps its fault (the depth RAM's enable on a datapath read set to zero) on
the line that does that job now, in the port selection of ``cz_tile_bank``,
and ``make mutants`` killed it in 28 s. No row was
redrawn. The scoreboard, codec and power controller rows (M31 to M42)
were drawn when their own tests first passed.

Rows M14 and M17 were rewritten in place when the tag pipeline's victim choice
moved to one candidate per operation. M14 keeps its fault (``&&`` to ``||`` in
the hit check) on the hit line, which now reads the set's valid row. M17 keeps
its fault (the update copy as the allocating operation when neither copy
misses) on the line that now chooses the operation, and its waiver stands,
because the allocation payload still differs only while its valid is low.
``scripts/mutants.py run --only M14,M15,M17`` killed M14 and M15 and reported
M17 as waived.

Row M34 (reset value of the returned flags in ``cz_sb_table``) is proved
equivalent by ``dv/formal/mutants/M34.sby``. The config first checks that
``cz_sb`` reads no returned flag of the table. The miter
``cz_sb_table_miter`` then runs the table and the mutated copy side by side at
4 tags and 2 visit records, with free inputs and a free reset, and compares
every output the scoreboard reads where it reads it (keys and quads of valid
entries, the tag when one can be allocated, the release tag and visit on a
release). The write payload is free between writes as well, because the
table writes a successor pointer only with an entry write. ``abc pdr`` proves
the miter in 24 s of process time (``make mutants``, run as
``scripts/mutants.py run --only M34``). The same miter fails in four cycles
when the allocation leaves a tag's flag set instead of clearing it.
