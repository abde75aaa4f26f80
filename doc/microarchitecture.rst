Microarchitecture
=================

The block is a chain of in-order units on one clock. A tile enters the command
front end, which maps its draw id to one of eight draw contexts and computes
its tile index. The metadata cache looks up the tile's entry, and the HiZ
tester answers from the bounds. Every tile and end-of-draw beat then passes
the tile cache's reservation stage in order, where tiles that are not rejected
get a pinned slot and their fills start. Only after that does the HiZ commit
stage send the answer, merge the tile's range into the metadata entry and hand
a tile job to the packet side.

Packets are paired with tile jobs in arrival order by ``cz_pkt_join`` and pass
the ordering scoreboard ``cz_sb``. A packet of a draw without late Z or depth
export, with no late quad outstanding on its quad positions, goes straight on
as an early packet. Every other packet is split into quads, which go to the
shader and come back in any order. The scoreboard releases them in primitive
order per quad position and merges them with the early packets into one
stream. ``cz_ds_export`` converts exported float depths of D24 surfaces, and
``cz_ds`` reads one bank word of depth and stencil, tests 32 lanes, writes the
merged word back and sends the pass mask.

A tile's slot stays pinned until its last packet and its last late quad have
left ``cz_ds``. The scoreboard puts ``release_tile`` on the request that ends
a tile's visit, which is the packet flagged ``last`` when no late quad of the
tile is outstanding, otherwise the tile's last released quad. The release
unpins the slot and counts toward retiring the draw context, so a context, and
a query over it, retires only after its late quads.

::

   tile port -> cz_cmd -> cz_meta_cache -> cz_hiz (test) -> cz_tile_cache (reserve)
            -> cz_hiz (commit) -> HiZ answer, widen, tile job
   packet port -> cz_pkt_join -> cz_sb -> cz_ds_export -> cz_ds -> result port, tile release
   cz_sb <-> shader request and return ports
   cz_clear <- whole-surface commands, drives both caches
   cz_axi_mst <- streams TILE, META, CLEAR, QUERY
   cz_pwr -> one gated clock per unit, Q-channel, drain flush through cz_clear

Every unit runs on its own gated clock from ``cz_pwr``, which stays on the
free-running clock with the reset synchronizer. Each unit has a
microarchitecture note of its own: the command front end, the metadata cache,
the hierarchical-Z tester, the tile cache, the DDPCM codec, the ordering
scoreboard, the depth-stencil datapath (with the packet join and the export
stage), the AXI manager, the clear engine and the power controller.

Interfaces between units
------------------------

Every unit has ``clk_i``, its gated clock from ``cz_pwr``, and ``rst_ni``,
driven by ``cz_reset_sync`` in ``cz_top``, and an ``idle_o`` that is high when
it holds no work. The synchronized reset reaches asynchronous reset pins
only. Logic that has to know whether the block is out of reset (the port
gating of ``cz_top``, the clock enables and ``qactive_o`` of ``cz_pwr``, and
``sh_ret_ready_o`` of ``cz_sb``) reads a flag register instead, which the
reset clears and which is set one cycle after the release. A unit may be gated whenever ``idle_o`` is high and no valid
or strobe toward it is high, so ``idle_o`` must cover every state that still
has to move. Streams use
valid and ready with the usual rules. Strobes are one cycle long and have no
ready. The types are in ``cz_pkg``.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Content
   * - ``cz_cmd``
     - every unit
     - ``surface_o``, ``ctx_o``
     - Registered surface state and the eight draw contexts
   * - ``cz_cmd``
     - ``cz_meta_cache``
     - ``tile_*`` (``tile_ctx_t``)
     - Tile with its context and tile index, end-of-draw beats included
   * - ``cz_meta_cache``
     - ``cz_hiz``
     - ``lk_*`` (``tile_meta_t``)
     - Tile with its metadata entry, in order
   * - ``cz_hiz``
     - ``cz_tile_cache``
     - ``rsv_*`` (``rsv_req_t``)
     - Answer, entry, fill exemptions and stencil use. Rejects and end-of-draw
       beats pass through
   * - ``cz_tile_cache``
     - ``cz_hiz``
     - ``rsvd_*`` (``rsv_done_t``)
     - Reservation done with the slot, in order
   * - ``cz_hiz``
     - ``cz_meta_cache``
     - ``widen_*`` (``meta_upd_t``)
     - Atomic min and max merge at commit
   * - ``cz_hiz``
     - ``cz_pkt_join``
     - ``job_*`` (``tile_job_t``)
     - Reserved tile waiting for its packets
   * - ``cz_hiz``
     - ``cz_cmd``
     - ``tile_commit``, ``eod`` strobes
     - Context bookkeeping
   * - ``cz_pkt_join``
     - ``cz_sb``
     - ``req_*`` (``pkt_req_t``)
     - Packet with its slot, context and forced pass, and the tile's layer and
       coordinates
   * - ``cz_sb``
     - shader ports
     - ``sh_req_*`` (``shader_req_t``), ``sh_ret_*`` (``shader_ret_t``)
     - One request per late quad with a covered lane, returns in any order
   * - ``cz_sb``
     - ``cz_ds_export``
     - ``out_*`` (``ds_req_t``)
     - Early packets and released late quads, merged in order
   * - ``cz_ds_export``
     - ``cz_ds``
     - ``req_*`` (``ds_req_t``)
     - The same stream, exported D24 depths converted to integers
   * - ``cz_ds``
     - ``cz_tile_cache``
     - ``tc_rd_*``, ``tc_wr_*``
     - One word read and one written per request. Read data follows an
       accepted read by ``TcReadLatency`` cycles. Writes are always taken
   * - ``cz_ds``
     - ``cz_tile_cache``, ``cz_cmd``
     - ``release`` strobe
     - A tile's last request has left
   * - ``cz_ds``
     - ``cz_cmd``
     - ``samples_*``, ``quad_late`` strobes
     - Performance events of the fine test
   * - ``cz_tile_cache``
     - ``cz_meta_cache``
     - ``evict_*`` (``meta_upd_t``)
     - Block states after a write-back
   * - ``cz_cmd``
     - ``cz_clear``
     - ``clr_cmd_*``, ``clr_done``
     - Whole-surface commands, sent once every context has retired
   * - ``cz_clear``
     - both caches
     - ``*_maint_*``, ``mc_upd_*``
     - Flush, invalidate and metadata field rewrites
   * - ``cz_pwr``
     - ``cz_clear``, ``cz_cmd``
     - ``clr_cmd_*`` (muxed), ``quiesce_i``
     - Drain flush, stop of commands and tiles
   * - every unit
     - ``cz_pwr``
     - ``idle_o``
     - Idle for clock gating and the drain
   * - units
     - ``cz_axi_mst``
     - memory stream ports
     - Read and write bursts of up to 16 beats, responses in order per stream

Decisions
---------

- Stencil is held in its own array of eight 64x256 banks beside the 64 KiB
  depth array. A slot uses the same row and banks in both, so a packet's depth
  word and stencil slice are read and written together. This adds 16 KiB to
  the tile cache.
- The metadata update ports apply updates in acceptance order, and a lookup
  accepted after an update sees it. The HiZ commit merges ranges atomically
  in the metadata cache rather than writing values computed at test time.
- The eviction of a slot, clean or dirty, sends a metadata update with the
  exact bounds of its contents and, for a dirty slot, the new block states of
  the blocks it wrote.
- End-of-draw beats and rejected tiles travel the full tile path so that
  context retirement and answers stay in tile order.
- Tile releases stay on the datapath's request stream, also for late quads.
  The scoreboard moves a deferred release onto a later request of the visit
  instead of signalling the tile cache itself, so a release can never pass a
  request of its tile still in the datapath. ``cz_ds`` also takes a bubble
  request that carries only a release, which the scoreboard does not need in
  this release.
- ``cz_fifo`` has a flush input, and every instance in the block ties it
  low. ``cz_reset_sync`` has a scan bypass on ``test_mode_i``, which
  ``cz_top`` ties low. Their arms never run in simulation and are waived in
  coverage.
- Exported depths are converted in a stage of their own in front of the
  datapath, not in the scoreboard's return buffer, so the buffer stores the
  shader's values as returned and the datapath sees only surface-format
  depths.
