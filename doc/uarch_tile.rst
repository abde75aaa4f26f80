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

The unit is split into nine modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cz_tile_slots``
     - reservation stage, allocation, replacement choice, maintenance walk
   * - ``cz_tile_slot_group``
     - tags, reference counts, dirty bits and marks of 32 slots, with their tag match (eight instances)
   * - ``cz_tile_lru``
     - replacement order, a FIFO of slot numbers in a ``cz_ram_1r1w`` of 256 x 8
   * - ``cz_tile_fill``
     - miss queue (32 jobs), read requests, depth staging (two tiles), block and stencil scatter, clear-value fills
   * - ``cz_tile_decoder``
     - the DDPCM decoder, its arbiter between fills and the clear engine, the clear engine's result buffer
   * - ``cz_tile_evict``
     - write-back table (32 jobs), bank gather, encoder, image buffers, write bursts, responses, metadata updates
   * - ``cz_tile_hist``
     - state history (48 records), reservation overrides, lookup stamp and lookup limit
   * - ``cz_tile_banks``
     - lane permutation, read pipeline with the forwarding select, routing of datapath writes to the banks
   * - ``cz_tile_bank``
     - one depth bank and one stencil bank, with the bank's write buffer, forwarding match, port selection and chip enables (eight instances)
   * - ``cz_tile_pkg``
     - job types, slot placement, lane order and burst planning functions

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
spends two cycles in the stage. Two cycles are enough because the smallest
tile (1x) carries two packets, so one reservation every second clock keeps the
datapath at one packet per clock.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - 0 (compare)
     - tile index against the 256 slot tags, the write-back table and the state history; each group registers its 32 match bits, a group hit and the index of the match, and the stage registers the wait flag and the history states
   * - 1 (decide)
     - hit from the OR of the eight group hits, slot number from the group number and index of the hitting group; pin a hit or allocate on a miss, push the fill and victim jobs

The slot state is kept in eight ``cz_tile_slot_group`` instances of 32 slots
each, so synthesis maps eight copies of one small module instead of one
network over 256 slots. Every port that names a slot (pin, allocation,
release, datapath write, failed fill, the two fill-done ports, gather done,
replacement head, walk) is split into a group enable from the upper three
bits and an index from the lower five, which the group decodes into a
one-hot vector. Each slot computes its reference count, fill count, dirty
bits and marks from its own registers and these vectors, so no update reads
another update's result through a slot index. A slot's readable bit (no fill
part and no gather outstanding) is computed with the counts and registered.
Reads by slot number (victim, walk, release, replacement head and the read
port) select within each group by the index and then across the groups by
the group number.

On a miss the slot comes first from the never-used slots and then from the
replacement queue. Every victim, clean or dirty, gets a write-back job and its
slot is marked as gathering. A clean victim's job writes nothing and exists
only to send the exact bounds of the contents. Fills of the new tile can be
requested at once, but their bank writes wait until the gather of the victim
has read the old contents out. The reservation output does not wait for the
fill.

Replacement is least recently unpinned, approximated with second chance. A
slot enters a FIFO when its reference count drops to zero. A slot
pinned again while in the FIFO is marked, and when it reaches the head it is
queued once more instead of being evicted. A head that is pinned at that time
is dropped from the FIFO and re-enters it when it is next unpinned. One victim
is kept ready in a register ahead of the next miss.

The FIFO (``cz_tile_lru``) keeps its entries in a ``cz_ram_1r1w`` of 256 x 8
with one write and one read per clock. The head is the register file's read
data, which holds between reads, or a register that a push into an empty FIFO
loads directly. The next entry is read in the clock of a pop, so the head can
be popped every clock. The head and 256 entries make the 257 places that a
requeue needs when every slot is queued, and such a requeue writes and reads
the same address in one clock, which returns the old entry. The head's
second-chance decision uses its reference count and touched mark from the
registers, adjusted by a release or a pin of the head in the same clock. An
allocation never takes a queued slot.

Evicting tags and state history
-------------------------------

A victim's write-back job stays in the write-back table until its metadata
update is accepted. While it is there, a reservation of the same tile waits.
This holds for clean victims too, so a bounds update queued for a tile can
never land after the widening of a later use of that tile. A new use waits,
allocates again after the update and commits its widening after its own
reservation, so the metadata cache applies the merge on top of the exact
bounds.

Every job that writes also leaves a record of its tile, its blocks, their new
states and its stencil flag in a history ring of ``HistDepth`` = 48 records
(``cz_tile_hist``). A push removes its blocks from older records of the tile,
so each block of a tile has at most one record. The states are filled in when
the job's encoding ends, which is before its update and so before a waiting
reservation of that tile looks again. A reservation that matches a record
takes the recorded state of each recorded block, and a stencil that is not
cleared, whatever the lookup entry says. This covers lookups that read the
entry before the update was accepted. History is cleared whenever the cache
drops its lines, because a clear follows.

Lookup stamps and the lookup limit
----------------------------------

The ring must still hold every record that a lookup entry lacks when the
entry reaches the reservation stage. We keep this by construction with
counts, none of which depends on a pipeline depth.

Records are numbered in push order, which is also the order of their
updates. The history counts the records pushed, the updates of their jobs
accepted by the metadata cache (retired), and the requests that have left
the reservation stage. The metadata cache counts the lookups it has taken.
All four counts are eight bits wide and wrap, and every compare of two of
them is made on their difference, which stays below 128.

- Each lookup takes the retired count as its stamp when the metadata cache
  accepts it. The entry it reads holds every update accepted before that
  clock, so it can lack only the records numbered from its stamp on. The
  stamp travels with the lookup through the metadata cache and the HiZ
  tester (``tile_meta_t`` and ``rsv_req_t``).
- Until the lookup reaches the reservation stage, only the requests ahead of
  it can push records, one victim job each, when they leave the stage.
- Lookup n (counted from zero) therefore needs at most
  (pushed - retired) + (n - left) records when it is compared, and the
  history sends the largest n for which this is at most 48 as the lookup
  limit.

The limit is registered, so it is made one smaller to cover a push in the
clock it takes to arrive. The metadata cache takes a lookup only while its
lookup count plus two is within the limit, a compare that it also registers.
The check therefore stays out of the existing paths at the cost of three
records of slack. A lookup that waits for the limit waits in the command
front end's output FIFO, and nothing downstream waits for it.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Content
   * - ``hist_stamp_o``
     - tile cache, metadata cache
     - updates of jobs that write accepted, the stamp of a lookup taken now
   * - ``hist_limit_o``
     - tile cache, metadata cache
     - largest lookup count that may be taken
   * - ``hist_lookups_i``
     - metadata cache, tile cache
     - lookups taken

Maintenance walks push up to 256 records that no limit has counted. From the
clock after a maintenance request the limit is closed (set to the count of
requests that have left, which no lookup count is below). The history reports
quiet two clocks later, when the metadata cache can no longer take a lookup,
and the slot table takes the request then if the reservation stage is empty.
The limit opens again when the walk and its write-backs have ended, so every
lookup taken after it is stamped past the last record of the walk. The drop
of the ring at the end of an invalidating walk is safe for the same reason.

Quiet does not wait for lookups already between the metadata cache and the
reservation stage. We rely on the environment to have none in flight when
maintenance is requested:

- The commands that start a walk wait until every earlier draw has retired
  (interface specification, "Command effects"), and a context retires only
  after its end-of-draw beat has left the reservation stage (command front end
  microarchitecture, "Contexts and retire").
- Tiles are taken only for an open context, so no lookup follows.
- The Q-channel drain's flush waits for every context to retire and takes no
  tiles (power controller microarchitecture, "Drain").

The assertion ``fence_no_lookup`` checks this rule in every simulation. Once
the fence has been up for two clocks, the lookup count must equal the count
of requests that have left. A request for maintenance with a lookup in flight
breaks the rule, and quiet would then let the walk start with a reservation
still to come. The history has no cover property for a closed fence with
lookups in flight, because no legal stimulus reaches that state.

Every lookup becomes exactly one request, in order. End-of-draw beats and
rejected tiles take a place in the count like any other lookup and leave
the stage without pushing. A reservation that waits for an evicting tag
compares again, but no record is pushed while it is in the stage, so its
needs do not grow. Reset clears all four counts together, because the two
units share the same reset. The ring is larger than the write-back table (48
records against 32 jobs), so the record of a job that waits for its update is
never overwritten, and the proof relies on this.

With a ring of 48 records and a full write-back table of jobs that write, a
lookup is taken with up to 13 lookups ahead of it (48 less 32 less the three
of slack). Beyond that the limit holds lookups back. Such a stream is limited by
its write-backs, so the lookups that wait cost no rate (``dr8_miss_stream``
keeps 0.133 packets per clock).

Checks
~~~~~~

``cz_tile_hist`` keeps, in simulation only, the number of the oldest record
still held (it moves on with every push into a full ring and to the pushed
count at a drop). The assertion ``history_covers_lookup`` requires every
reservation compare to find its stamp between that number and the retired
count, and the end of the simulation prints the most records a compare
needed. Further assertions check that no update is retired before its push,
no request leaves without a lookup, that no push meets a drop and that no
lookup is in flight once the fence is closed. The
metadata cache covers ``history_credit_held`` for a lookup held back by the
limit. ``dv/formal/tilehist`` proves the rule end to end on a reduced ring
(see the test plan).

Fills
-----

The miss queue holds 32 jobs, which is the reservation window. A job carries
the stored state of each block it reads, from the lookup entry or the
history. Three pointers walk the queue independently:

- The request pointer issues read bursts. A block occupies chunk rows 0 (a
  QUARTER block), 0 and 1 (HALF) or 0 to 3 (RAW), and because the chunk rows
  of a tile are contiguous, the leading rows that hold every block of the
  tile are read as one run in bursts of up to 16 beats. An all-QUARTER tile is
  one burst of ``m x 64`` bytes and an all-RAW tile moves as before. Every
  further row is read in one burst per run of adjacent blocks that the job
  reads and whose state holds the row. A fill therefore never reads a chunk
  outside its block's state, nor any chunk of a CLEARED or ``no_fill``
  block. A stencil plane is one burst of 2m beats.
- The data pointer takes read beats in request order. Two beats form a chunk,
  which is written into a depth staging buffer of one tile. Within a row the
  pointer steps from each block to the next block that holds the row
  (``block_after``), so every depth beat belongs to a chunk that is staged.
  Stencil beats are collected for the whole tile and written as one word per
  bank.
- The clear pointer writes every CLEARED block and a cleared stencil plane of
  a job in one bank operation per bank, with the slices of all cleared blocks
  enabled at once.

Four blocks form at most two runs in a row, so a 4x tile takes at most eight
depth bursts (four rows of two runs) and the stencil burst. Two examples at
4x:

- Blocks 0, 1 and 3 QUARTER and block 2 CLEARED: row 0 is read as a burst of
  four beats at tile offset 0 and one of two beats at offset 192, three chunks
  in all.
- Blocks 0 and 2 RAW and blocks 1 and 3 QUARTER: row 0 is one burst of eight
  beats, and rows 1 to 3 each take two bursts of two beats, ten chunks in
  all.

The request pointer keeps a read position (``read_pos_t``): the chunk row and
whether the burst is the row's second run. A position inside the full rows
names the first row of a burst of up to 16 beats. Otherwise the burst is the
row's lowest run of adjacent blocks, or the rest of the row, which four
blocks leave as at most one more run. The request and the next position are
computed in the clock the burst is issued, from the job's states and the
position alone, so a burst can be issued every clock. Depth reads end at the
first row that no read block holds, and the stencil burst follows. The clear
engine's tile worker walks its reads with the same functions
(``read_burst``, ``read_next``, ``read_done``).

There are two staging buffers, so one tile is decoded while the next
arrives. A full buffer sends its blocks to ``cz_ddpcm_dec`` one per clock,
with RAW blocks converted to orders on the way in, and each decoded block is
converted back to stored words and written to its slices in every bank of
the slot in one scatter operation. A chunk takes at least two beats and the
decoder takes a block per clock, so the decoder never limits a fill. The
scatter port also takes the stencil words, which go first when both wait.

The decoder also serves the clear engine, which has none of its own (see
Decoder sharing below).

Blocks with ``no_fill`` set are not filled at all. A slot counts its
outstanding fill parts (depth read, stencil read and clear part, and a
stencil part when a hit adds a stencil line) and datapath reads of that slot
wait until the count is zero.

A beat returned with ``err`` makes its chunk of a RAW block take the
in-bounds value. A QUARTER or HALF block with a failed chunk cannot be
decoded, so the whole block takes it. Either way the block's dirty bit is
set. For D24 the value is the entry's ``zmax``. For D32F it is the stored
value of order ``hiz_lo(zmax)``, clamped between the orders of -inf and
+inf. The upper clamp keeps a ``zmax`` of 24'hFFFFFF (the whole range after a
failed metadata fill) from producing a NaN. A failed stencil fill installs
the stencil clear value and marks the stencil dirty.

Decoder sharing
---------------

DECOMPRESS and RESUMMARIZE decode stored blocks in the clear engine's tile
worker, which sends them to the fill decoder through a second input. The
decoder, its arbiter and the result buffer form ``cz_tile_decoder`` inside
``cz_tile_fill``. A request carries the block's state, its chunk image (RAW
blocks as orders) and a 3-bit tag, and the result carries the decoded orders,
their exact minimum and maximum and the same tag.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Content
   * - ``dec_req_valid_i``, ``dec_req_ready_o``
     - in, out
     - request handshake
   * - ``dec_req_state_i``
     - in
     - QUARTER, HALF or RAW
   * - ``dec_req_data_i``
     - in
     - chunk image, 64 x 32 bits
   * - ``dec_req_tag_i``
     - in
     - block number and last flag of the clear engine, returned unchanged
   * - ``dec_res_valid_o``, ``dec_res_ready_i``
     - out, in
     - result handshake
   * - ``dec_res_block_o``
     - out
     - decoded orders in raster order
   * - ``dec_res_min_o``, ``dec_res_max_o``
     - out
     - exact minimum and maximum order of the block
   * - ``dec_res_tag_o``
     - out
     - tag of the request

Fills go first, so the decoder still takes a fill block every clock. The
clear engine takes the clocks in which no staged fill block is waiting. A
fill stage holds at most four blocks and needs at least two beats per block
to fill again, so fills cannot offer more than eight blocks in a row. A
request that has been passed over eight times wins the next clock anyway,
so it waits a bounded time whatever the fill traffic. A block offered to a
stalled decoder stays offered until it is taken, because the decoder's input
must not change under a low ready. The decoder's user bits carry a client bit
beside the tag, so results leave in request order and each goes to the
client that sent it.

A request is accepted only with a free place in a result buffer of
``DecResultDepth`` = 2 entries (``cz_fifo``). A result of the clear engine
therefore never stalls the decoder output, and fill results never wait for
the clear engine to take one. The other way round, a clear result queued
behind a fill result waits for the scatter port, which depends only on the
banks and the write-back, never on the clear engine. Neither side can wait
for the other, so the sharing cannot deadlock. Two entries let the clear
engine have two blocks in the decoder, so a tile of four blocks takes about
two decoder latencies.

In the block the two clients never meet. DECOMPRESS and RESUMMARIZE wait
until every earlier draw has retired, flush and invalidate the tile cache
first, and hold back every later command, so no fill runs during a walk.

``cz_tile_decoder`` counts the clear engine's blocks from request to result
pop, and ``empty_o`` of ``cz_tile_fill`` is low while any is outstanding. The
tile cache is therefore not idle and keeps its clock until the last result has
been taken, and the request valid wakes it (see the power controller notes). A
maintenance operation waits for the same empty flag, so it also waits for
outstanding clear results.

Both units take the same synchronized reset in ``cz_top``. A reset of the
tile cache clears the decoder's valid bits and the result buffer, so no result
survives it. The clear engine drops any result that arrives while its worker
is not decoding, which is the only way a result from before a reset of the
clear engine alone could appear. Its next walk starts only after tile cache
maintenance, which waits for the result buffer to empty.

Assertions in ``cz_tile_decoder`` check the request and result handshakes,
that a clear result always finds room, and that the result count stays within
the buffer. A simulation shadow of the decoder contents checks that every
result leaves once, in request order, with the client and tag it entered with,
and that the clear engine's results pop in the order of its requests.

Write-back
----------

The write-back table holds 32 jobs from victims and from maintenance walks.
The gather reads the slot's row from every bank of the slot into a staging
buffer of one tile (eight depth and eight stencil words). Every block of the
tile then goes through ``cz_ddpcm_enc``, one per clock, the clean blocks for
the bounds only. The encoder returns the smallest exact state, the chunk
image and the exact minimum and maximum order of each block. The images of a
job that writes wait in one of four image buffers. A job takes a buffer with
its first encoder result, so its encoding overlaps the write beats of the
jobs before it. Jobs that write nothing need no buffer.

The image buffers are one register file of 128 beats (four buffers of four
blocks of eight beats), built as four ``cz_ram_1r1w`` lanes of 128 x 64. A
dirty block of a job that writes is held at the encoder output while its
live beats (two per chunk of its state) are written, one per clock. That is
the rate at which the write beats read them, so the buffers keep up with the
write channel. Clean blocks and blocks of jobs that write nothing leave the
encoder at one per clock. The beat stage reads the buffer in the clock it
chooses a beat, and the data joins the beat in a read stage ahead of the
output register, which adds one clock of latency and none of throughput. A
buffer is released when its last beat is read, because the read register
then holds the data.

Write requests and beats follow in job order once a job's encoding is done.
Only the chunks of the new state of each dirty block are written. The
leading rows that hold every block of the tile move as whole bursts,
otherwise each row gets a burst spanning its blocks with zero strobes on the
blocks it does not hold. Unlike the fill reads, such a row is not split into
runs. A beat without strobes writes no byte, and the interface specification
allows these beats on tile write-backs.

The metadata update (MUPD_EVICT) carries the new states of the written
blocks and, for every victim and every FLUSH write-back, ``bounds_valid`` = 1
with the minimum and maximum over the tile's ``m`` blocks converted to 24-bit
bounds (``hiz_of``, rounded down for D32F).
An INVALIDATE of the depth plane writes back the stencil with
``bounds_valid`` = 0, because a depth clear follows. The update is sent after
the last write response of the job, so a later fill of the same tile can
never overtake the data in memory. A job that writes nothing sends its update
once it has been encoded.

A datapath write dirties every block of its slot, because a packet word holds
samples of every block. The update also carries ``stencil_cleared`` = 0 when
the stencil plane was written and 1 otherwise, and the metadata cache must
apply it as an AND.

Storage
-------

Tables that are read at one index per clock and written whole sit behind
``cz_ram_1r1w``. The others stay in flops because of how they are accessed.

.. list-table::
   :header-rows: 1

   * - Table
     - Size
     - Kept in
     - Reason
   * - image buffers
     - 128 x 256
     - ``cz_ram_1r1w``, four lanes of 128 x 64
     - one beat written and one read per clock
   * - job bounds
     - 32 x 48
     - ``cz_ram_1r1w``
     - written when a job's encoding ends, read a clock ahead by the update pointer
   * - history record of each job
     - 32 x 6
     - ``cz_ram_1r1w``
     - written at the push, read a clock ahead by the encoding-done pointer
   * - write-back table
     - 32 x 41
     - flops
     - six pointers read it every clock and the lookup compares every entry
   * - job states
     - 32 x 8
     - flops
     - read by the beat, request, response and update pointers in one clock
   * - state history
     - 48 x 39
     - flops
     - every record is compared with the lookup tile and with every push
   * - gather staging
     - 8 x 1,280
     - flops
     - banks arrive in any order and a block is read across all banks of the slot in one clock
   * - stencil buffers
     - 2 x 2,048
     - flops
     - a beat takes bytes of four banks, and the array is too small for a macro
   * - bank write buffers
     - 8 x 3 x 1,288
     - flops
     - every write and read compares its row with all three entries, and a drain writes the bank in the clock it is chosen

The two tables read a clock ahead must not be written in the clock before
the read is used. A job's bounds are written at least two clocks before its
update is offered, and a job's history index is written at its push, long
before its encoding ends. The assertions ``bounds_settled`` and
``record_settled`` check both.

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

Each bank has a three-entry write buffer. A write to a row already in the
buffer merges into that entry, so a bank never holds two entries for one row.
A read checks its bank's buffer in the cycle it accesses the bank and takes
the buffered depth word, and the buffered stencil word when the entry has
one. A write presented in the same cycle as a read of the same word is seen
by that read. Because a read blocks the drain of its bank, a read is accepted
only when its bank will hold at most two entries after this cycle, so it could
still take one more write. A write to a row that is still buffered after this
cycle's drain merges and takes no entry, so it is not counted. The quads of a
packet read and write one bank word back to back, and each write after the
first merges. When the next packet reads another row of the same bank, the
first packet's entry cannot drain while those reads go on, and the next
packet's first write takes a second entry. The third entry keeps the read
after that write from being held off, and both entries drain once the reads
move to another bank. The row match compares the write's row with every entry
and enters the grant beside the write valid, in its last gate.

It follows that a bank never holds three entries in a clock with a read
(assertion ``read_leaves_room``), and without a read the oldest entry
drains. A write therefore never meets three entries without a drain, and the
merge into the third entry in ``cz_tile_bank`` is never taken. We keep it in
the loop over the entries, because without it such a write would find every
entry taken and be dropped (assertion ``wr_taken``).

The per-bank part of this is kept in ``cz_tile_bank``: the two RAMs, the
write buffer with its drain, the forwarding match of the buffer against the
read row, the priority above and the owner register that marks gather data.
``cz_tile_banks`` holds what the banks share. It registers the datapath read,
sends each datapath write to the bank of its word, and selects the forwarding
result and the RAM output of the bank being read. Its MSAA mode comes from a
register in ``cz_tile_cache`` that loads the surface's mode on every edge, so
that the surface port has no combinational path to ``rd_ready_o``. The surface
changes only after both caches are flushed and invalidated, and the assertion
``msaa_settled`` checks that the copy equals the surface whenever a bank access
is offered, taken or in flight. Every register of the
read pipeline below is in ``cz_tile_banks``, apart from the RAM read itself.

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

The walk's slot count is clamped to the size of the slot table. Only the
reduced tables of the proofs are smaller than a mode's slot count, so the
clamp is waived in coverage of the simulations, which run the full 256 slots.

Miss streaming
--------------

A stream of tile misses needs, for every tile, one reservation, one fill,
one victim job and one metadata lookup, and each of them has a window of work
in flight. At 135 cycles of read and write latency the windows are:

.. list-table::
   :header-rows: 1

   * - Resource
     - Window
     - Estimated tiles per clock at 135 cycles
   * - miss queue (reservation window)
     - 32 jobs, held until their read data has been staged
     - about 0.2
   * - depth staging
     - 2 tiles, held until decoded
     - one tile per 2 to 8 beats, never binding
   * - slots at 4x
     - 64, pinned from reservation to the last packet
     - about 0.3
   * - AXI reads
     - 64 bursts, one to nine per tile
     - above 0.4 at one burst per tile
   * - write-back table
     - 32 jobs, held until the update is accepted
     - about 0.2 when every victim is dirty

We ran ``dr8_miss_stream`` and ``miss_stream_4x`` of ``make test`` with
temporary probes in the top-level testbench (not kept in the repository).
In ``dr8_miss_stream`` (1x, every victim dirty and written RAW, eight beats,
while its fills are QUARTER, two beats) the binding window was none of the
ones above but the write-back pipeline ahead of the write requests:

- With one encoded tile buffer, a dirty victim entered the encoder only after
  the beats of the one before it had left, so each cost the encoder latency
  plus its beats, and the stream fell to 0.042 packets per clock.
- With two buffers taken at encoder entry it reached 0.081. The buffers were
  full in 87 percent of the cycles and the reservation waited for a
  write-back job in 78 percent. A table of 32 jobs gave the same 0.081.
- With the image buffer taken at the first encoder result instead, the
  encoder latency hides behind the beats of the job before, and the stream
  reached 0.101 with 16 write bursts outstanding, which was then the whole
  table of 16 jobs.
- With the table at 32 jobs the stream reached 0.133 packets per clock, with
  at most 19 write bursts outstanding. That is the rate of the write data
  (eight beats per RAW tile, 0.125 tiles per clock), measured over the
  results, which finish before the last write-backs.

The image buffers are now four register-file buffers written one beat per
clock (see Write-back). With them ``dr8_miss_stream`` of ``make test`` still
gives 0.133 packets per clock, with at most 18 write bursts outstanding.

The stencil words, which must leave the gather stage before the next gather,
have two buffers of their own taken at encoder entry.

On a stream of compressed 4x tiles (``miss_stream_4x``, 1,024 QUARTER tiles,
full packets, depth writes off so every victim is clean, metadata lines
resident) the cache reaches
30.10 fine-tested samples per clock against the target of 14. A tile there is
one read burst of eight beats and eight packets, so the packet port (one
packet per clock) and the read data (one beat per clock) bound it at 32.

Decisions where the contract is silent
--------------------------------------

- Reads see every write presented in the same or an earlier cycle.
- A failed stencil fill installs the stencil clear value.
- ``stencil_cleared`` in MUPD_EVICT is applied as an AND by the metadata cache.
- Stencil-only dirty slots are written back with an update whose
  ``block_mask`` is zero.
- The D32F in-bounds value is clamped to the order of +inf as well as -inf.
- A clean victim is queued like a dirty one, with nothing to write, so that
  its exact bounds reach the metadata entry and its tag stays visible until
  they do.
- A QUARTER or HALF block with a failed chunk takes the in-bounds value in
  every sample, because it cannot be decoded.
- The bounds of a tile with undefined samples (a failed fill) are taken from
  whatever the slot holds, which is what memory holds after the write-back.

Limits
------

- A reservation that needs a slot takes two clocks, so tiles that are not
  rejected are reserved at most every second clock.
- The state history holds 48 records. With a full write-back table of jobs
  that write, a lookup is taken only with at most 13 lookups ahead of it
  between the metadata cache and the reservation stage.
- The ring must hold more than the three records of slack, or no lookup is
  ever taken.
- The unit holds one DDPCM encoder and one decoder, which the clear engine
  shares. Each is a large block of logic (64 samples per clock).
- ``rd_ready_o`` still depends combinationally on the read address, through
  a one-bit select of the registered readable bits and the bank buffer
  occupancy. Removing it needs the slot a clock earlier from the datapath or
  a skid register, which would add a clock of read latency.

Verification
------------

The unit testbench (``dv/unit/tile``) drives random reservations over a small
set of tiles in each mode, with rejects, end-of-draw beats, ``no_fill``
blocks, stencil on and off, and injected read errors. Each request reads the
testbench's metadata model when it is made, takes the history stamp and is
counted as a lookup, and is made only within the lookup limit. Each stored block
starts as one plane, two planes split by an edge or random samples, and is
written to memory in the state that the DDPCM reference model picks, so fills
read QUARTER, HALF and RAW blocks. Written blocks are decoded with the same
model before they are compared, and every update's bounds are checked
against the exact minimum and maximum of the reference image (a bracket when
a failed fill left samples undefined). During the random and sweep
phases a clear-engine model offers random blocks of every state on the
decoder's second input and takes results with random backpressure. Each
result is compared with the reference decoder's samples and bounds and with
the tag of the request, and the run fails unless every request has returned
and some were accepted while fill blocks were in the decoder. A datapath model reads
and writes reserved slots and releases them. The memory model has random
latency, backpressure and errors, and the metadata model accepts updates with
random delays. Every read word is checked against a reference image, every
update against memory, and the whole image after every flush. A sample of a
failed fill is undefined until it is first read, and from then on it must
keep the value read, up to memory after the write-back. The testbench
also measures the read rate on resident slots and the miss streaming rate.

The memory model fails on any depth read of a chunk that its block's state
does not hold, taken from the testbench's metadata model, in every phase.

Three phases run alone when ``+PHASE`` names them. In ``shared_decoder`` the
clear-engine model requests in every free clock during a 4x sweep of tiles
with four compressed blocks each. The write channel slows and the clear
engine's results stall in stretches of 5 to 40 clocks, so fill blocks queue
behind the decoder while a request waits. The run fails when a request is
passed over more than eight times while it has a result place, and unless a
request was taken beside an offered fill block and one was passed over eight
times. In ``partial_writeback`` 40 % of the fill bursts fail at 4x and 2x and
the datapath reads most packets without writing, so write-backs carry only
the blocks with a failed chunk. That run fails unless some update writes part
of a tile. In ``fill_chunks`` every tile of a surface is reserved once, with
no evictions, so each tile is filled exactly once. The tiles hold blocks 0,
1 and 3 QUARTER and block 2 CLEARED (4x, D24), then blocks 0 and 2 RAW and
blocks 1 and 3 QUARTER (4x, D24), then random states with random sets of
``no_fill`` blocks at 4x, 2x and 1x. The run counts the beats read of every
chunk and fails unless each chunk that a read block's state holds was read
in exactly two beats and no other chunk was read. Every read word is still
checked against the reference image.

A second testbench (``tb_cz_tile_banks``) drives the bank array alone. In
each mode it first streams 400 reads of one word, each followed by a write
of that word four or nine clocks after the read, and fails if any of these
reads is refused. It then streams packets of eight reads of one word, two
packets in a row on one bank with different rows and then two on another
bank, with the same writes, and fails if any read is refused. A random phase
in each mode then reads and writes twelve words, six rows on each of two
banks. At 4x it keeps its own model of every write
buffer, built from the rules above, and checks the read grant in every
clock. Every read word is compared with a reference that takes every write
presented up to the clock of the read's accept.

Ownership proofs
----------------

The proofs in ``dv/formal/tile`` show that a slot holds one tile at a time and
that no work of an old allocation reaches a slot after it has been given to
another tile. Each harness takes the smallest set of modules that holds its
rules and leaves the neighbours as free inputs limited only by their
interface rules. The slot table is proved at two groups of two slots (task
``slots``) and two groups of four slots (task ``slots8``), with the module
parameters ``GroupSlots`` and ``NumGroups`` of ``cz_tile_slots``. A slot count
below the mode's count replaces it, and the replacement queue takes its depth
from the same count. The package values are the defaults, so the shipped build
is unchanged.

The slot table harness (``cz_tile_slots_formal``) proves these properties.

- No two valid slots hold the same tag.
- A valid slot's tag changes only in an allocation that takes it as the
  victim and queues its write-back job with the old tag, or when maintenance
  drops every line.
- An allocation takes a slot with no pin, no reservation held by the
  datapath or waiting in the output register, no fill part outstanding and no
  gather outstanding. The victim register never holds a pinned slot.
- The pin count of every slot equals the reservations the datapath holds on
  it plus one in the output register, and its count of fill parts equals the
  parts pushed for it minus the parts reported done. So every reservation's
  pin and every fill part is released exactly once.

The harness counts reservations and parts itself from the ports. The
environment follows the interfaces: the datapath releases and writes only
slots it holds, and releases a slot only when the slot is readable (no fill
part and no gather outstanding, which its reads wait for). The fill engine
reports only parts it was given and is empty only when none is outstanding.
The write-back engine reports only gathers that are pending and is empty only
with none pending. Maintenance is requested only when no reservation is held
or arriving, and the datapath holds at most six reservations at a time. The
harness leaves out the fill engine, the write-back engine, the banks and the
history lookup, whose outputs (wait, overrides) are free. The proof is
unbounded (k-induction, ``smtbmc yices``, depth 3). It carries the
invariants that make the properties inductive as assertions of their own: the
registered tag match is current while the stage decides, never-used slots are
invalid, the victim and every queued entry are distinct allocated slots with
their queue marks, maintenance runs only with nothing pinned, and a slot
without pins has no part or gather outstanding.

The same properties run at full size in every simulation that builds the tile
cache. ``cz_tile_slots_check`` is bound into ``cz_tile_slots`` and checks at
every allocation that the new tile is in no other valid slot, that a valid
victim's write-back carries its tag, and that the slot is unpinned and
settled. It also counts the reservations held by the datapath and compares
them with every slot's pin count each cycle. It checks the proof's
maintenance assumption too (``own_maint_alone``): a maintenance request comes
only with no reservation held, in the output register or offered.

The fill engine harness (``cz_tile_fill_formal``) holds ``cz_tile_fill`` with
a miss queue of two jobs (parameter ``QueueDepth``) and two slots. The
decoder is cut out. A stand-in (``cz_tile_decoder_cut``) returns the fill
blocks in order, each once, with free ready and valid and at most three blocks
inside, and leaves the clear engine's side free. The slot table is replaced by
a model that numbers the allocations in one sequence over all slots, as the
simulation checker below does. A slot may be reallocated at any time that no
part of it is outstanding, which is the slot table's rule above, and every
job carries the number of its slot's allocation at its push. The harness
carries that number beside the job through the queue, the staging buffers,
the decoder, the stencil register and the scatter register. Jobs take the
shapes the slot table forms, the banks grant only what is requested, and the
memory returns beats freely.

The allocation counter of the harness is two bits wide. When it wraps it
skips the numbers that slots still hold, so two slots never hold the same
number. At reset each slot holds an allocation numbered by its index, because
the harness accepts jobs for a slot that has not been reallocated.

The properties are these.

- Every bank write of the scatter port and of the clear-value port belongs to
  the current allocation of the slot whose row and bank it writes. The slot
  is found from the write's row and each granted bank through the slot
  placement of ``cz_tile_pkg``, so a write into another slot's row or banks
  fails even when the engine's own slot register is right. Writes wait for
  the gather of that slot's old contents.
- Every failed-fill mark and every part done belongs to the current
  allocation of the slot it names.
- Every part done was outstanding, and none is outstanding when the fill
  engine reports empty.

``cz_tile_fill_check``, bound into ``cz_tile_cache``, carries the allocation
number of every job in the same way at full size, with the real decoder and
slot table, and checks the same properties in every simulation. It numbers
the allocations in one sequence over all slots, so a write or a completion
that carries one slot's number and names another slot fails even when both
slots have been allocated equally often.

Like the harness, the checker finds the slot of every granted bank of the
scatter and clear-value ports from the row the port drives and the bank, at
the surface's sample count. It does not search the 256 slots for it. A slot
takes one row, and the bank bits that select its banks sit below the row in
the slot number, so the slot is the row with those bank bits appended (none
at 4x, bank bit 2 at 2x, bank bits 2 and 1 at 1x). Each granted bank is
checked as follows.

- The slot found maps back to the row and bank through ``slot_row`` and
  ``slot_banks`` and is below the mode's slot count (``own_fill_bank_placed``,
  ``own_clear_bank_placed``). At full size every row and bank belongs to a
  slot, so these two fail only when the inversion above and the package
  placement disagree.
- The slot carries the allocation number of the job being written
  (``own_fill_bank_current``, ``own_clear_bank_current``).
- The slot's gather is not pending (``own_fill_bank_gathered``,
  ``own_clear_bank_gathered``).

The checks at the slot of the scatter register and of the clear-value job
(``own_fill_write_current``, ``own_clear_write_current``) are kept.

Each simulation checker was run on copies of the repository with one
planted fault each, a deliberate test bug that is never part of the product.
The table gives the fault, the test that ran on the copy and the first
assertion to fail. A run stops at its first error, so each fault from the
eighth row on whose first failure is an assertion was also run on past it
(``+verilator+error+limit``), and where several assertions failed in that
first clock they are all named, in the order printed. The first seven rows were run before the fill checker
numbered allocations in one sequence.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Test
     - First failure
   * - the slot table's hit ignored, so every reservation allocates
     - ``unit/tile``
     - ``own_tile_unique``
   * - the victim's write-back job never pushed
     - ``unit/tile``
     - ``own_tag_evicted``
   * - a hit on the ready victim keeps it ready
     - ``unit/tile``
     - ``own_victim_ready_unpinned``
   * - a hit does not add a pin
     - ``unit/tile``
     - ``own_pins_counted``
   * - the scatter register takes the stencil register's slot
     - ``unit/tile``
     - ``own_part_once_a``
   * - the depth part reported done while its write still waits for banks
     - ``unit/tile``
     - ``own_part_once_a``
   * - the empty flag ignores the scatter register
     - ``unit/tile``
     - ``own_parts_drained``
   * - ``cz_tile_fill``: the scatter register keeps the slot of the operation
       before when it takes a decoded block (``op_slot_q <= dec_out_user.slot``
       removed), so the block is written with a stale slot number
     - ``unit/tile``
     - ``own_fill_bank_current``, ``own_fill_write_current``
   * - ``cz_tile_fill``: the clear-value port reads the job at the data
       pointer (``queue_q[dat_ptr_q]`` for ``queue_q[clr_ptr_q]``)
     - ``unit/tile``
     - ``own_clear_bank_current``, ``own_clear_write_current``,
       ``own_done_b_current``
   * - ``cz_tile_fill``: a failed stencil fill is marked on the slot of the
       decode stage (``ferr_slot_o = dec_info.slot``)
     - ``unit/tile``
     - ``own_fill_error_current``
   * - ``cz_tile_fill``: the scatter port's done carries the slot of the
       decode stage (``done_a_slot_o = dec_info.slot``)
     - ``unit/tile``
     - ``own_part_once_a``, ``own_done_a_current``,
       ``group_pend_no_underflow_a``
   * - ``cz_tile_fill``: the scatter port's done carries the slot at the
       decoder output (``done_a_slot_o = dec_out_user.slot``)
     - ``unit/tile``
     - ``own_part_once_a``, ``own_done_a_current``,
       ``group_pend_no_underflow_a``
   * - ``cz_tile_fill``: the scatter port's done carries the slot of the job
       taking read data (``done_a_slot_o = dat_job.slot``)
     - ``unit/tile``
     - ``own_done_a_current``
   * - ``cz_tile_fill``: the clear port's done carries the scatter register's
       slot (``done_b_slot_o = op_slot_q``)
     - ``unit/tile``
     - ``own_done_b_current``
   * - ``cz_tile_decoder``: the fill side takes clear-engine results too
       (``fill_out_valid_o = out_valid``)
     - ``unit/tile``
     - ``own_decoder_order``
   * - ``cz_tile_slots``: a hit on the replacement head in the clock it is
       taken is ignored (``hit_at_head = 1'b0``), so the victim is pinned
     - ``unit/tile``
     - ``own_victim_ready_unpinned``, ``group_victim_unpinned``,
       ``group_victim_settled``
   * - ``cz_tile_fill``: the clear part reported done at every bank grant
       (``done_b_valid_o = cop_active_q && (cdw_grant_i != '0)``)
     - ``unit/tile``
     - testbench read check (a depth sample read before its clear value)
   * - ``cz_tile_fill``: the clear stage starts an operation for every job,
       with or without clear parts (the skip of jobs without one removed)
     - ``unit/tile``
     - ``own_part_once_a``, ``group_pend_no_underflow_a``
   * - ``cz_tile_fill``: the clear pointer does not move on after an
       operation (``clr_ptr_d = clr_ptr_q + 1'b1`` removed), so it repeats
     - ``unit/tile``
     - ``own_part_once_b``, ``group_pend_no_underflow_b``
   * - ``cz_tile_fill``: every scatter done is also reported on the clear
       port with the scatter register's slot (``done_b_valid_o = cop_done ||
       done_a_valid_o``, ``done_b_slot_o = cop_done ? clr_job.slot :
       op_slot_q``)
     - ``unit/tile``
     - ``own_done_b_current``, ``own_part_once_ab``
   * - ``cz_ds_count``: the release is also pulsed one clock early, with the
       slot of the release before (``release_valid_o = release_valid_q ||
       release_valid_d``)
     - ``smoke``, ``random_draws`` (seed 1)
     - ``own_release_held`` (in ``smoke`` with ``group_release_valid``,
       ``group_release_pinned`` and ``ctx_release_needs_tile``)
   * - ``cz_tile_fill``: the scatter port writes the row of the other slot
       (``fdw_row_o = slot_row(msaa, op_slot_q ^ slot_t'(1))``), a wrong-slot
       write at 4x
     - ``unit/tile``, ``miss_stream_4x``
     - ``own_fill_bank_current``
   * - ``cz_tile_fill``: the clear-value port writes the row of the other slot
       (``cdw_row_o = slot_row(msaa, clr_job.slot ^ slot_t'(1))``)
     - ``unit/tile``
     - ``own_clear_bank_current``
   * - ``cz_tile_fill``: the scatter port writes without waiting for the
       slot's gather (``fdw_req_o = op_valid_q ? op_banks_q : '0``)
     - ``backpressure``, ``fill_error`` (seed 1)
     - ``own_fill_bank_gathered``

The last three rows were run with the bank checks at the slot of the row
and bank. The two wrong-row faults were also run with the checker as it was
before those checks, and no checker assertion failed. ``unit/tile`` then
failed at its read check in clock 88 on both, and ``miss_stream_4x`` passed
on both. With the bank checks the wrong-row clear fault still passes
``miss_stream_4x``. Neither ``unit/tile`` nor ``miss_stream_4x`` has a fill
write wait for a gather (the cover point ``fill_wait_gather`` is not hit in
them), so the gather fault ran in ``backpressure`` and ``fill_error``, where
it is hit. Run on past their first errors, the three faults failed no other
checker assertion. The testbench then failed its read check in ``unit/tile``
and found image mismatches in ``backpressure`` and ``fill_error``, while
``miss_stream_4x`` still reported a pass.

The stale scatter slot and the clear port at the data pointer were run again
with the bank checks. Before them, these two faults failed first at
``own_fill_write_current`` and at ``own_clear_write_current`` with
``own_done_b_current``. The other rows were not run again.

With the earlier numbering, in which each slot counted its own allocations,
the first five ``cz_tile_fill`` faults of the table failed elsewhere first:
the stale scatter slot and the decode-stage slot on the scatter done at
``own_part_once_a``, the scatter slot on the clear done and the clear port
at the data pointer in the testbench read check, and the decode-stage slot
on the stencil mark in the testbench check of the written stencil. No
allocation check had failed up to then, because the slot named and the slot
of the job had been allocated equally often. On the stale scatter slot,
run on past its first error, ``own_fill_write_current`` never failed.

``own_victim_unpinned`` is never the first to fail. An allocation takes the
victim register or a never-used slot. The victim register is checked in every
cycle by ``own_victim_ready_unpinned`` and by the slot group's own
``group_victim_unpinned`` and ``group_victim_settled``, and a never-used slot
has no pin, part or gather. Maintenance is requested only with nothing held
(``own_maint_alone``), and reservations resume after a walk only once the
fill engine and the write-back table are empty. On the pinned-victim fault,
run on past its first error, ``own_victim_unpinned`` failed one clock later,
at the allocation. ``own_release_held`` checks the datapath's side of
the interface, which the unit testbench models without faults, so its fault
is in the datapath and it ran in the top-level tests.

The fill harness leaves out the decoder's arithmetic, the slot table, the
banks and the clear engine. Its proof is unbounded (k-induction,
``smtbmc yices``, depth 1) with the accounting stated as invariants. For each
slot, the parts held in queue entries, staging buffers, decoder places, the
stencil register and the scatter register add up to the harness count, and
every holder carries its slot's current allocation number. No two slots hold
the same number, and the banks left in the scatter and clear-value operations
are banks of the operation's slot. At four jobs and four slots the
induction was stopped undecided after 8 minutes at depth 3 and after 1 to 5
minutes at depths 1 and 2, and abc pdr did not decide it within 15 minutes,
so ``make formal`` runs two jobs and two slots. Those runs were made with an
earlier harness that numbered each slot's allocations on their own. With the
present harness the induction at four jobs and four slots (depth 1) was
stopped undecided after 15 minutes.

.. list-table::
   :header-rows: 1

   * - Task
     - Size
     - Engine
     - Wall time on the shared machine
   * - ``slots``
     - two groups of two slots, six reservations held
     - k-induction, depth 3
     - 24 s
   * - ``slots8``
     - two groups of four slots, six reservations held
     - k-induction, depth 3
     - 185 s
   * - ``fill``
     - two jobs, two slots, three decoder places
     - k-induction, depth 1
     - 16 s

Each harness was run once on a copy with a planted fault, in bounded mode.
With the slot table's hit ignored (every reservation allocates), the tag
uniqueness assertion failed at step 7. With the scatter register taking the
stencil register's slot instead of the decoded block's, the part accounting
failed at step 6.

The fill harness was also run on copies of ``cz_tile_fill`` with the planted
faults below, in the ``fill`` task's prove mode and in bounded mode to 30
steps, next to the earlier harness that numbered each slot's allocations on
their own and checked the bank writes at the slot of the scatter register or
the clear-value job. A prove run that fails in its induction step ends
undecided, which ``make formal`` counts as a failure. The bounded runs give
the counterexample from reset.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Earlier harness, prove
     - This harness, prove
     - This harness, bounded
   * - the scatter port writes the row of the other slot
       (``slot_row(msaa, op_slot_q ^ slot_t'(1))``), a wrong-slot write at 4x
     - passes
     - induction fails
     - bank write allocation and gather checks fail at step 6, also with no
       reallocation
   * - the scatter port's done names the other slot
       (``done_a_slot_o = op_slot_q ^ slot_t'(1)``)
     - induction fails; bounded, the part count fails at step 5
     - induction fails
     - allocation check of the done fails at step 5
   * - the clear part reported done at every bank grant
       (``done_b_valid_o = cop_active_q && (cdw_grant_i != '0)``)
     - induction fails
     - induction fails
     - part accounting fails at step 4

To tell the numbering apart from the row check, the row fault was also run in
bounded mode on this harness with the per-slot numbering put back. With the
gather input tied low it failed at step 6 on a trace in which slot 0 had been
reallocated twice and slot 1 once. With reallocation also tied off, so that
both slots had been allocated equally often, it passed all 30 steps, while
this harness failed at step 6 under the same constraints.
