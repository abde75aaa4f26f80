Tile cache microarchitecture
============================

The tile cache holds tile slots for reserved tiles in eight depth banks and
eight stencil banks. A depth bank is one ``cz_ram_sp`` of 64 rows by 1,024
bits built from four 64x256 slices that share the row address. A stencil bank
is one 64x256 ``cz_ram_sp``. The depth array is 64 KiB, and the stencil array
adds 16 KiB beside it.

A slot is one row in a group of banks. A 4x tile uses one row of all eight
banks (packet slot p in bank p), a 2x tile one row of four banks and a 1x tile
one row of two banks, so there are 64, 128 or 256 slots. The stencil of a slot
sits at the same row and banks of the stencil array, with lane i of the
256-bit word holding packet sample i.

The unit is split into five modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cz_tile_slots``
     - tags, reference counts, dirty bits, replacement order, reservation stage, maintenance walk
   * - ``cz_tile_fill``
     - miss queue (32 jobs), read requests, read data scatter, clear-value fills
   * - ``cz_tile_evict``
     - write-back table (16 jobs), bank gather, write bursts, responses, metadata updates
   * - ``cz_tile_banks``
     - depth and stencil banks, write buffers, read pipeline with forwarding, bank arbitration
   * - ``cz_tile_pkg``
     - job types, slot placement, lane order and burst planning helpers

Lane order in the depth banks
-----------------------------

Depth is not stored in packet lane order. Each block (sample plane) is kept
in its own slices: at 4x block s is slice s of every bank, at 2x it is slices
2s and 2s+1, and at 1x the whole word. Within those slices the samples are in
pixel row order. A 64-byte chunk of a RAW block (two pixel rows) then lands in
exactly two whole slices, so fills and clear-value fills never need a byte
mask and a block at 4x is written in one cycle across all eight banks. The
datapath never sees this order because the read and write ports permute lanes
by wiring, selected by the MSAA mode. Stencil stays in packet lane order
because a stencil word is always written whole.

Reservation
-----------

Reservations are taken in order. A rejected tile or an end-of-draw beat passes
straight to the output register, one per clock. A tile that needs a slot
spends two cycles in the stage: the first compares its tile index against
every slot tag and against the write-back table, the second pins a hit or
allocates a slot on a miss and pushes the fill job. Two cycles are enough
because the smallest tile (1x) carries two packets, so one reservation every
second clock keeps the datapath at one packet per clock.

On a miss the slot comes first from the never-used slots and then from the
replacement queue. A dirty victim gets a write-back job and its slot is marked
as gathering. Fills of the new tile can be requested at once, but their bank
writes wait until the gather of the victim has read the old contents out. A
clean victim is dropped without an update. The reservation output does not
wait for the fill.

Replacement is least recently unpinned, approximated with second chance. A
slot enters a FIFO of 257 entries (one per slot and a spare for the requeue
below) when its reference count drops to zero. A slot
pinned again while in the FIFO is marked, and when it reaches the head it is
queued once more instead of being evicted. A head that is pinned at that time
is dropped from the FIFO and re-enters it when it is next unpinned. One victim
is kept ready in a register ahead of the next miss.

Evicting tags and state history
-------------------------------

A victim's write-back job stays in the write-back table until its metadata
update is accepted. While it is there, a reservation of the same tile waits.

Every job pushed also leaves a record of its tile, the blocks it writes and
its stencil flag in a 64-entry history ring. A reservation that matches any
record treats those blocks as RAW and its stencil as not cleared, whatever
the lookup entry says. This covers lookups that read the entry before the
update was accepted. Such a lookup can reach the reservation after up to 15
younger jobs already in the table and one more job for each of the 22 tiles
that can sit between the metadata cache input and the reservation stage (16
in the metadata cache, 6 in the HiZ test pipeline), so the ring must hold at
least 38 records. History is cleared whenever the cache drops its lines,
because a clear follows.

Fills
-----

The miss queue holds 32 jobs, which is the reservation window. Three pointers
walk it independently:

- The request pointer issues read bursts. When every block of the tile is
  read, the tile moves as whole bursts of 16 beats (two at 4x, one at 2x, one
  of eight beats at 1x). Otherwise each chunk row gets one burst spanning the
  lowest to the highest block read. A stencil plane is one burst of 2m beats.
- The data pointer takes read beats in request order. Two beats form a chunk,
  which is written to its two slices in the slot's banks. Beats of blocks that
  are not read (inside a span) are dropped. Stencil beats are collected for
  the whole tile and written as one word per bank.
- The clear pointer writes every CLEARED block and a cleared stencil plane of
  a job in one bank operation per bank, with the slices of all cleared blocks
  enabled at once.

Blocks with ``no_fill`` set are not filled at all. A slot counts its
outstanding fill parts (read part, clear part, and a stencil part when a hit
adds a stencil line) and datapath reads of that slot wait until the count is
zero.

A beat returned with ``err`` makes its whole chunk take the in-bounds value
and sets the block's dirty bit. For D24 the value is the entry's ``zmax``.
For D32F it is the stored value of order ``hiz_lo(zmax)``, clamped between
the orders of -inf and +inf. The upper clamp keeps a ``zmax`` of 24'hFFFFFF
(the whole range after a failed metadata fill) from producing a NaN. A
failed stencil fill installs the stencil clear value and marks the stencil
dirty.

Write-back
----------

The write-back table holds 16 jobs from victims and from maintenance walks.
The gather reads the slot's row from every bank of the slot into a staging
buffer of one tile (eight depth and eight stencil words). Write requests and
write beats follow in job order. Only dirty blocks are written. When every
block is dirty the tile moves as whole bursts, otherwise each chunk row gets a
burst spanning the dirty blocks with zero strobes on clean blocks. The
metadata update (MUPD_EVICT, written blocks RAW, ``bounds_valid`` = 0) is sent
after the last write response of the job, so a later fill of the same tile
can never overtake the data in memory.

A datapath write dirties every block of its slot, because a packet word holds
samples of every block. The update also carries ``stencil_cleared`` = 0 when
the stencil plane was written and 1 otherwise, and the metadata cache must
apply it as an AND.

Bank arbitration
----------------

Each bank serves one access per cycle, in this order:

1. a datapath read (registered one cycle after it is accepted);
2. a drain of the oldest write-buffer entry;
3. a write-back gather;
4. a fill data write (chunk or stencil word);
5. a clear-value write.

Gather and fill operations that touch several banks proceed bank by bank as
banks become free. Only a bank with an empty write buffer is given to them,
so a gather never misses a buffered write.

Each bank has a two-entry write buffer. A write to a row already in the
buffer merges into that entry, so a bank never holds two entries for one row.
A read checks its bank's buffer in the cycle it accesses the bank and takes
the buffered depth word, and the buffered stencil word when the entry has
one. A write presented in the same cycle as a read of the same word is seen
by that read. Because a read blocks the drain of its bank, a read is accepted
only when its bank could still take one more write after this cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read pipeline
   * - 0
     - read accepted
   * - 1
     - bank read, write-buffer match captured
   * - 2
     - bank output merged with the forwarded word and permuted to packet order
   * - 3
     - ``rd_data_valid_o`` and ``rd_data_o`` (``TcReadLatency`` = 3)

Maintenance
-----------

Maintenance is taken only with the reservation stage empty. The walk waits
for the miss queue to empty, then visits one slot per cycle and pushes a
write-back job for every slot with dirty data in the written plane: both
planes for FLUSH and FLUSH_INV, the other plane for an INVALIDATE of one
plane, none for an INVALIDATE of both. FLUSH clears the dirty bits and keeps
the lines. The other operations then drop every line, the replacement queue
and the history. ``maint_done_o`` pulses once the write-back table is empty,
that is after every write response and every metadata update.

Decisions where the contract is silent
--------------------------------------

- Reads see every write presented in the same or an earlier cycle.
- A failed stencil fill installs the stencil clear value.
- ``stencil_cleared`` in MUPD_EVICT is applied as an AND by the metadata cache.
- Stencil-only dirty slots are written back with an update whose
  ``block_mask`` is zero.
- The D32F in-bounds value is clamped to the order of +inf as well as -inf.

Limits
------

- A reservation that needs a slot takes two clocks, so tiles that are not
  rejected are reserved at most every second clock.
- The state history covers the last 16 write-backs. A lookup entry that is
  older than that (16 write-backs between the metadata lookup and the
  reservation) could refill with stale block states.
- The tag compare covers 256 tags in one stage, and ``rd_ready_o`` depends
  combinationally on the read address (slot fill count and bank buffer
  occupancy). Both are the first places to look when timing closes.

Verification
------------

The unit testbench (``dv/unit/tile``) drives random reservations over a small
set of tiles in each mode, with rejects, end-of-draw beats, ``no_fill``
blocks, stencil on and off, and injected read errors. A datapath model reads
and writes reserved slots and releases them. The memory model has random
latency, backpressure and errors, and the metadata model accepts updates with
random delays. Every read word is checked against a reference image, every
update against memory, and the whole image after every flush. A sample of a
failed fill is undefined until it is first read, and from then on it must
keep the value read, up to memory after the write-back. The testbench
also measures the read rate on resident slots and the miss streaming rate.
