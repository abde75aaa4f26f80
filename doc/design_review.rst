Design review
=============

Before design work we checked the plan against failing cases drawn from the
requirements and the plan alone, and a second set of cases was raised later
against the same plan. Rows 19 to 23 are cases against the compressed block
formats, drawn from the requirements and the format section of the
specification only. Row 24 was found by the scoreboard proofs. Every case of
rows 1 to 23 was worked through on the plan and held there. The table gives
the fix we adopted and the test or run that covers it. Every test named in the
table passed in the last run of ``make test``. The test plan describes each
top-level test.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A LESS draw with depth writes off fully covers a tile that is not
       resident. HiZ answers ACCEPT and the fill is skipped, so the clean slot
       keeps another tile's data. A later FINE draw compares against it and an
       eviction could tighten the bounds to it.
     - high
     - A block skips its fill only when the draw writes depth, so its packets
       overwrite all 64 samples.
     - ``dr1_accept_writeoff``
   * - 2
     - A draw whose triangles are all culled sends no tile. Its context never
       frees, so FLUSH and CLEAR wait forever and the ninth such draw blocks
       DRAW_BEGIN.
     - high
     - Every draw ends with an end-of-draw beat on the tile port that carries
       only the draw id.
     - ``dr2_empty_draws``
   * - 3
     - A stencil-only CLEAR after a depth draw drops every line without writing
       it, losing dirty depth and its block states. A depth-only clear loses
       dirty stencil the same way.
     - high
     - A two-plane clear drops everything. A one-plane clear writes back the
       other plane's dirty lines, drops the lines and rewrites the cleared
       plane's metadata fields in place.
     - ``dr3_one_plane_clear``
   * - 4
     - A clean victim's bounds are queued toward the metadata cache. A new tile
       on the same address reserves, fills and commits its widening, and then
       the queued tightening overwrites it.
     - high
     - An evicted slot's tag stays visible until its metadata update has been
       applied, and a reservation of that tile waits for it.
     - Protocol model ``bounds_protocol``, unit test of the tile cache
       (evict and re-reserve), ``cleared_partial_evict``
   * - 5
     - With depth clamp on, HiZ tests and widens with the unclamped range while
       the datapath stores clamped values, so a GREATER draw after a clamped
       write is rejected although it passes.
     - high
     - HiZ clamps the range to the clamp range before the test and before the
       widen commit.
     - ``dr5_clamp_direction``
   * - 6
     - Four single-port metadata macros need a lookup read and a widen write in
       the same macro for every passing tile, halving HiZ throughput.
     - high
     - The metadata data array is 32 register files of 128x64 with one read
       and one write port, one per way and entry position.
     - ``dr6_hiz_rate``, unit test of the metadata cache
   * - 7
     - A packet's read and an older packet's write meet in one single-port bank
       about one packet in eight, capping the fine test near 28 samples per
       clock, and a 4x block fill needs all eight banks at once.
     - high
     - Each bank has a three-word write buffer with read forwarding and read
       priority. Fills and evictions move whole blocks in the bank cycles the
       datapath leaves free.
     - ``dr7_fine_rate``, unit test of the tile cache
   * - 8
     - Each QUARTER block as its own 64-byte read needs 68 reads in flight for
       17 tiles against a limit of 64, and write-backs exceed 32 writes.
     - medium
     - Tiles are stored as chunk rows, so chunk ``k`` of every block of a tile
       is contiguous and an all-QUARTER tile moves as one burst.
     - ``dr8_miss_stream``, AXI outstanding assertions
   * - 9
     - A return buffer that holds depths written at send and updated at
       return needs two writes and a read per late-Z quad, so late Z runs at a
       third of a quad per clock.
     - medium
     - The shader return always carries 16 depths, and the return buffer is
       written once at return and read once at release.
     - ``late_rate_zero_latency`` (``METRIC late_quads_per_clock_zero_latency``),
       measured 1.000 by the ``make test`` runner,
       ``late_rate_zero_latency_write`` (1.000 at 1x, 2x and 4x with depth
       writes), ``late_rate_random_resident`` (1.000 at 1x, 2x and 4x with
       depth writes on resident tiles drawn at random, packets in random slot
       order), and ``late_rate`` (``METRIC late_quads_per_clock``), measured
       0.998 with the random-latency shader
   * - 10
     - A fully covered cleared or accepted 4x tile costs exactly 1.0 byte per
       sample written as QUARTER, and a random-order scene gets little reuse
       from a 64-tile cache, so the figure cannot reach 1.0 with the required
       formats.
     - high
     - No fix within the required formats. The target stands, every traffic
       lever is built, and the figure is measured and listed as a miss.
     - ``scene_window`` and ``scene_small`` (``METRIC bytes_per_sample``), 2.309
       and 11.24 in ``make test``, with the floor in ``make perf PERF_SCENE=window``,
       a listed miss
   * - 11
     - A QUERY_BEGIN that reuses a slot before its earlier draws retire picks
       up their counts.
     - medium
     - QUERY_BEGIN on a slot whose previous result is not yet written waits
       for it.
     - Unit test of the command front end
   * - 12
     - A fill that returns SLVERR installs clear values in a clean line, which
       is later dropped as clean, so memory and bounds disagree with what the
       block used.
     - medium
     - A failed fill marks the line dirty.
     - ``fill_error``
   * - 13
     - A tile flagged with an unusable range is answered FINE but its garbage
       range is still merged into the bounds, so a later visible tile is
       rejected (tile cleared to 0.5, ALWAYS draw writes 0.9 with range 0,
       then LESS at 0.7 is rejected).
     - high
     - An unusable range widens to the clamp range, or to the whole format
       range when clamp is off, like a depth-exporting draw. The same applies
       to forwarded pending widenings.
     - ``unusable_range``, unit test of the HiZ tester
   * - 14
     - With the tile channel ahead of the packet channel, a quiescence request
       that stops packets leaves the last answered tile pinned, so the drain
       never ends and the request is neither accepted nor denied.
     - high
     - A draw is open until its end-of-draw beat is taken. After a request the
       block stops only commands and new tiles, and keeps taking packets and
       shader returns until every context has retired.
     - ``qchannel_tile_ahead``
   * - 15
     - The shader request carries only a scoreboard tag, so the shader cannot
       tell which draw, program or primitive a late-Z quad belongs to, and the
       result port cannot name a late quad.
     - high
     - The shader request carries the packet tag, the quad index and the draw
       id, and a late quad's result carries the packet tag and quad index.
     - Ports in the specification, ``shader_req_fields``
   * - 16
     - Moving blocks slice by slice through one staging buffer limits miss
       traffic to about 4 samples per clock, well below the 14 per clock the
       rendering load needs at the fine test.
     - high
     - A block moves with all its slices in parallel across the banks, with
       separate fill and eviction staging.
     - ``miss_stream_4x`` (30.10 samples per clock on compressed 4x misses,
       metadata resident, at 135 cycles of latency), ``dr8_miss_stream`` (0.133 packets per clock on
       1x RAW misses with dirty victims, the rate of their write data) and the
       unit test of the tile cache (miss rate)
   * - 17
     - A D24 block crossed by an edge between two flat surfaces needs 24-bit
       second differences in every field, which overflows HALF, so edge blocks
       fall back to RAW and the traffic estimate fails.
     - high
     - HALF holds two planes, with a per-sample side mask and an anchor and
       steps per side, falling back to RAW.
     - ``unit/ddpcm_enc`` (edge blocks), ``unit/ddpcm_study``
   * - 18
     - After a failed tile fill installs the clear value, the bounds no longer
       bracket the cached depths while the slot is resident, so a later tile
       can be rejected or not depending on cache timing.
     - high
     - A failed fill installs a depth inside the tile's bounds (the lower end
       of ``zmax``, at least -infinity for D32F), marks the line dirty, and the
       block's contents are undefined until overwritten.
     - ``fill_error``, unit test of the tile cache
   * - 19
     - A block that two planes hold exactly is written RAW when no pair of
       corner planes covers it: a plane with one sample raised by 2,048, or a
       triangle vertex inside the block. The requirement asks for the smallest
       format that reconstructs every sample.
     - medium
     - None in the formats, because a search over every split is not possible
       in one clock. The specification defines the smallest format as the
       smallest of QUARTER, the six corner pairs of HALF and RAW, and the case
       is in the known-issues list.
     - ``unit/ddpcm_enc`` (outlier blocks at and one past the HALF range)
   * - 20
     - The D24 conversion of an exported depth could be read as a float32
       multiply or as the exact product. The two differ by one for about 8
       percent of values (0x3E800002 gives 4194305 or 4194304).
     - medium
     - The specification takes the exact product, rounded once to nearest with
       ties to even.
     - ``unit/ds_export`` (sweeps of two exponents, 0x3E800002),
       ``depth_export``
   * - 21
     - At the proof size N = 4, W = 16 both residual fields are one bit wide
       and no image bit is unused, so a decoder that reads a field reversed or
       takes the sign from the wrong bit still passes the proof.
     - medium
     - The proof runs at a size where both residual fields have at least two
       bits and unused bits exist.
     - ``make formal`` (sizes in the codec notes)
   * - 22
     - The layout formulas give an empty or reversed bit range for the QUARTER
       zero field and a fixed 512-bit chunk at small sizes.
     - low
     - Chunk ``k`` is written with the general chunk size, and the zero field
       exists only when it is not empty.
     - ``make formal``, ``unit/ddpcm_enc`` and ``unit/ddpcm_dec`` at the
       small size
   * - 23
     - The order definition said -0.0 and +0.0 are equal, which contradicts
       the bit rule given just before it.
     - low
     - The specification says a negative zero never reaches the order,
       because it is canonicalized first.
     - Specification text only
   * - 24
     - A returned quad waits in the ready-queue head register while late
       quads on another position arrive one per clock and come back from the
       shader one cycle after their requests. P takes the chain register first,
       each release chains the next quad of that position, and the freed tags
       feed new quads of the stream, so the waiting quad is passed in every
       clock for as long as the stream lasts. The scoreboard proof at 8 tags
       found it as 13 releases of recycled tags in 14 cycles, and the pattern
       has no end.
     - medium
     - The table counts the releases that pass an entry in the head register.
       After four of them S gets no tag until that entry is released, so the
       chain ends after the entries already linked, at most
       ``ChainPassLimit + NumEntries - 1`` releases after the entry arrived.
     - ``make formal`` (``sb_progress``), ``unit/sb`` (chain phase, assertion
       ``head_pass_bound``)
