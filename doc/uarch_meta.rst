Metadata cache microarchitecture
================================

The metadata cache (``cz_meta_cache``) holds 32 KiB of metadata entries in 128
sets of four ways. A line is 64 bytes, the entries of eight consecutive tile
indices. The data array is 32 ``cz_ram_1r1w`` macros of 128x64, one per way
and entry position, so a lookup reads one macro and an update writes one macro
in the same clock, and an install writes the eight macros of one way at once.
Tags sit in ``cz_ram_1r1w`` macros of 128x64, a row holding the four tags of
a set. We keep two copies of the tags, one read by lookups and one by
updates, and every allocation writes the whole row of both. The row is the
check stage's copy of the set's tags with the new tag in the victim way,
because that copy already follows every earlier allocation. Valid, pending and dirty bits and a three-bit pseudo-LRU tree per
set are flops.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cz_meta_cache``
     - update arbiter, slot accept, wiring
   * - ``cz_meta_tag``
     - tag arrays, hit check, victim choice, line state flops
   * - ``cz_meta_exec``
     - slot queue, data array, install, read, forward, merge, result queue
   * - ``cz_meta_merge``
     - field update of one entry
   * - ``cz_meta_miss``
     - miss queue, fill requests and data, write-back queue, write responses
   * - ``cz_meta_maint``
     - flush and invalidate walk

Slots and ordering
------------------

Each clock the cache accepts at most one lookup and one update. The three
update ports are served round robin. What is accepted in one clock forms a
slot, and the lookup of a slot is ordered before its update. Slots run in
acceptance order through the whole unit, so an update is seen by every lookup
accepted in a later clock, and updates apply in handshake order. An
end-of-draw beat takes a slot but no tag check or read, and leaves with a zero
entry.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Accept
     - slot written to a two-entry buffer in flops
   * - Buffer
     - tag arrays read at the lookup set and the update set of the head slot
   * - Read
     - tag array output registered, allocations of this and later cycles kept as per-way overrides, line state rows and victim choices of the slot's two sets registered
   * - Check
     - hit check against the registered valid rows, one allocation per clock, slot pushed to the slot queue
   * - Issue
     - head slot installs its line or issues its entry reads
   * - E1
     - array output registered, forward matches computed
   * - E2
     - forward, merge, entry write, result pushed to the result queue

The input ports are ready while the buffer has a free entry, so their ready
comes from a register. Without the buffer the ready depended on the check
stage's hit and allocation logic and missed the 450 MHz clock at the ports.
Updates in the buffer count as accepted for the result rule below.

The check stage never selects a set's line state itself. In the cycle before,
the valid, pending and pseudo-LRU bits of the lookup set and of the update set
are registered, together with each operation's first and second victim
choice. The second choice is the victim with the first choice excluded as
well. These registers take every line state change of that cycle
(allocation, pseudo-LRU touch, install, invalidation), and while a slot waits
in the check stage they keep following them. After the tag compare only two
selects remain in front of the allocation request (``alloc_o`` and
``alloc_valid_o``). The second choice replaces the first when the other
operation of the slot hits the first choice's way, and then the allocating
operation is picked. The miss queue takes the request and returns its entry
id in the same clock. The location that the check stage hands to the slot
queue takes the victim when its operation claims the allocation, so the miss
queue's ready reaches only the slot's valid.

A slot whose lookup and update both miss on different lines stays in the check
stage for a second clock. The slot queue holds eight slots and the result queue
sixteen, both in flops. Issue waits unless the result queue has room for every
lookup in E1 and E2, so nothing after issue ever stalls. An entry written in E2
reaches the array one clock after a read could use it, so E2 forwards the
writes of the two previous clocks.

A lookup is accepted only while fewer than sixteen lookups are between accept
and the result port. Every lookup in the slot queue therefore has a place in
the result queue, and the head never waits for the HiZ tester to take a
result. Without this limit, untaken results would hold the slot queue and
block the updates behind them. The HiZ commit and the tile cache reservation
both wait for updates to be accepted before they let the HiZ tester take more
lookups, so the top level would deadlock. Sixteen places cover the longest
round trip, which includes a full slot queue of update-only slots, so lookups
still run at one per clock.

A lookup is also taken only within the tile cache's lookup limit. At the
accept it takes the tile cache's count of accepted write-back updates as its
stamp, which travels with the slot and leaves with the result
(``tile_meta_t.stamp``), and the cache counts the lookups it has taken
(``hist_lookups_o``). The compare of that count plus two with the limit is
registered, like the rest of the port ready. The tile cache notes describe
the rule, under Lookup stamps and the lookup limit.

The lookup and the update of one slot read different macros unless they use
the same way and position in different sets. That slot then issues its lookup
and its update in two clocks. It is the only case in which an update takes a
lookup cycle on resident lines. We measured 0.985 lookups plus 0.985 widenings
per clock on a random stream over eight resident lines in two sets.

Results
-------

A result waits in the result queue and takes every update that executes after
its own read, so it follows the entry until it is presented. An update of the
same slot and tile is included too. When the head result is first presented
while an update of its tile is still between accept and E2, its bounds are
shown as 000000..FFFFFF and its other fields as they stand. The shown payload
is then held until it is taken. The bounds a lookup shows therefore cover
every update accepted before the clock in which it is first presented, which
is more than the unit interface requires. HiZ needs it, because a widening
taken after a lookup was read but before that lookup is tested would
otherwise be in neither the entry nor the HiZ forwarding table. We measured 369 of 3,774
random-phase lookups shown with the whole range, on a tile set far smaller
than a real scene's.

Misses and fills
----------------

A miss allocates a way in the check stage. The victim is the first invalid
way, else the pseudo-LRU way, else any way that is neither pending nor used by
the other operation of the slot. The tag is written at once and the line is
marked valid and pending, so later slots hit on it and wait behind the slot
that allocated it. The miss queue has eight entries and sends fill reads in
order, with several outstanding. A lookup behind a missing line waits only
because results leave in order. Fills of later lines go on meanwhile.

The allocating slot installs the line when it reaches the head of the slot
queue, its fill data has arrived and E1 and E2 are empty. In that clock the
eight macros of the way are written with the fill, and, when the victim is
dirty, read for the write-back. Waiting for an empty pipe keeps a late update
of the victim from being lost and keeps the install write away from an update
write. Every slot that used the victim is older and has already read it.

A fill of a line waits while an older miss entry has that line as its victim
and the victim's write-back has not been answered. The fill therefore never
reads memory that is about to be replaced, independent of the AXI master's
own address check.

A fill whose data beat carries ``err`` installs eight error entries (every
block CLEARED, ``stencil_cleared`` = 1, bounds 000000..FFFFFF) and marks the
line dirty. Spare bits are cleared on every fill and every update.

Maintenance
-----------

Maintenance is accepted only when the cache holds no slot, miss or
write-back, and no lookup or update is accepted while a request is pending or
the walk runs. INVALIDATE clears every valid, pending and dirty bit in one
clock. FLUSH and FLUSH_INV visit the 512 lines one per clock and write back
each dirty one, then wait for every write response. FLUSH_INV then clears all
lines. ``maint_done_o`` pulses after that.

Write-backs
-----------

Install victims and the lines of the FLUSH walk share one queue of four
lines, and each line leaves as a burst of two beats on the META stream. A
beat strobes only the entries of tiles inside the surface. On the last line
of a surface whose tile count is not a multiple of eight, the entries past
the end therefore keep their bytes, and a beat that lies wholly past the end
carries no strobes. The end address (``meta_base`` plus eight bytes per tile)
is computed from the surface fields in three register stages, and each beat
compares its line with it. The clear engine strobes its metadata beats by the
same rule, with the shared function ``meta_beat_strb``. The surface changes
only after both caches have been flushed and invalidated, so the stages have
long settled when a line is written. The assertion ``surface_end_settled``
checks this for every beat.

Decisions where the contract is silent
--------------------------------------

- A lookup and an update accepted in the same clock are ordered lookup first
  in the array. The result shows the update too when both use one tile.
- MUPD_EVICT applies ``stencil_cleared`` as an AND, so a tile cache eviction
  that wrote the stencil plane clears the flag and one that did not keeps it.
- MUPD_WRITE takes ``stencil_cleared``, states and bounds from the update and
  clears the spare bits.
- Write response errors are ignored here. The AXI master reports them.

Verification
------------

``dv/unit/meta/tb_cz_meta_cache.sv`` drives lookups and all five update
operations on the three ports over 21 lines that fall into three sets, with
end-of-draw beats and random maintenance in between. The memory model has
random latency, backpressure, write response errors and read errors planned
for the first fill of a line after an invalidation. The second half of the
random phase takes results at a quarter of the cycles, so results wait in the
queue and take later updates. A reference array of
entries predicts every lookup result. A result must equal the reference as of
the clock it is first presented, or show the whole range with the other
fields of one of the values its tile took between its accept and that clock.
The memory image is compared with the reference after every FLUSH and
FLUSH_INV. The memory model writes only the strobed bytes, and every beat
must carry exactly the strobes of its entries inside the surface. The tile
cache's history stamp moves on at random, and outside the rate phase the
lookup limit closes in a tenth of the clocks. Every result
must carry the stamp of its accept, and no lookup may be taken beyond the
limit. A second phase streams one lookup and one
widening per clock on resident lines and measures the rate.

A last phase, which also runs alone with ``+PHASE=surface_end``, switches
through nine surfaces of 4 to 5,103 tiles whose last line holds one to eight
entries. It writes every entry of the last line, lets four other lines of the
set evict it, writes it once more and flushes, and every other surface fails
the line's first fill. The entries past the end of each surface must keep
their contents, and the run fails unless some last line was evicted, some
fill failed and some beats were partly strobed or carried no strobes.
