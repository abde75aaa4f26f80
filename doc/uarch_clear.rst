Clear engine microarchitecture
==============================

The clear engine (``cz_clear``) runs the whole-surface commands. A small
sequencer takes one command, runs the cache maintenance the command needs,
then runs one of three workers and pulses ``done_o`` when the worker and every
write response are finished. DECOMPRESS and RESUMMARIZE share the layer walk,
which hands every tile whose stored blocks must be read to a tile worker. The
worker decodes through the tile cache's DDPCM decoder.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cz_clear``
     - sequencer, tile counts, clear-both fill, plane-clear updates
   * - ``cz_clear_walk``
     - layer walk: metadata reads, beat buffer, per-beat tile and write work
   * - ``cz_clear_tile``
     - tile worker: chunk reads, staging, decode requests, RAW chunk writes, bounds
   * - ``cz_clear_wr``
     - write requests, data beats from a pattern, response count
   * - ``cz_clear_mul``
     - shift-and-add multiplier, one bit per clock
   * - ``cz_clear_pkg``
     - write command with its data recipe, tile work and bounds

Commands
--------

.. list-table::
   :header-rows: 1

   * - Command
     - Tile cache
     - Metadata cache
     - Work
   * - FLUSH
     - FLUSH, both planes
     - FLUSH
     - none
   * - SURFACE
     - FLUSH_INV, both planes
     - FLUSH_INV
     - none
   * - CLEAR, both planes
     - INVALIDATE, both planes
     - INVALIDATE
     - fill every entry in memory
   * - CLEAR, one plane
     - INVALIDATE of that plane
     - none
     - one update per tile
   * - DECOMPRESS
     - FLUSH_INV, both planes
     - FLUSH_INV
     - walk the layer
   * - RESUMMARIZE
     - FLUSH_INV, both planes
     - FLUSH_INV
     - walk the layer

Maintenance requests are issued one after the other, and each waits for its
done pulse. A done pulse in the same clock as the handshake is accepted.

Before CLEAR, DECOMPRESS and RESUMMARIZE two multiplies run by shift and add:
tiles per layer (``tiles_x * tiles_y``), then that count times the layer count
or times the layer to walk. They take at most 20 clocks and are off the
throughput path. The second operand is 10 bits wide, because a surface 4,096
pixels high has 512 tile rows.

Workers
-------

The clear-both fill writes the entry (every block CLEARED, stencil cleared,
both bounds at the bound of the clear value) four to a beat, in bursts of 16
beats from the metadata base. The bases are 4 KiB aligned, so 512-byte bursts
never cross a page. In the final beat, entries past the last tile are masked
off by strobes and keep their bytes.

A plane clear sends ``MUPD_CLR_DEPTH`` or ``MUPD_CLR_STENC`` for tile indices
0 to N-1, one per clock, and finishes when the last one is accepted. We fill
the unused update fields (bounds valid and a full block mask for depth, zero
for stencil) so the updates look like their names.

The layer walk reads the layer's metadata in bursts that stop at 512-byte
boundaries. Reads are issued against 32 credits of a beat buffer, so up to 32
beats are in flight and read data is always taken. The head beat (four
entries) is decoded in one clock. A beat with nothing to do leaves at once,
otherwise it moves to a work register. The register first sends each entry
that needs stored blocks to the tile worker and waits for its result, and
then emits one write command per clock:

* one two-beat chunk for each CLEARED block in each of the four chunk rows
  of an entry (DECOMPRESS),
* the stencil plane of each entry with stencil cleared (DECOMPRESS),
* the whole metadata beat.

DECOMPRESS gives the worker the QUARTER and HALF blocks of an entry and marks
them RAW in the entry. RESUMMARIZE gives it every stored block and takes the
bounds it returns. An entry of RESUMMARIZE whose blocks are all CLEARED takes
the bound of the clear value without a read, and RESUMMARIZE writes only
metadata beats.

The port rules allow partial strobes only on the last metadata line of a
surface, so every beat is written whole. A row is therefore split into one
chunk per cleared block rather than masked, and chunks of neighbouring cleared
blocks are contiguous, so the AXI manager merges them again. Depth chunks go
first, then stencil, then metadata, so consecutive commands are contiguous and
merge into long bursts. Because the
bases are 4 KiB aligned, every tile, row and stencil address is the beat's
base ORed with a shifted entry or row number, and only the per-beat bases need
an adder.

The tile worker takes one tile at a time. It reads the chunks of the blocks
it is given with the burst plan of the tile cache fills (leading full rows as
one run, then one burst per run of adjacent blocks in each further row), so
it reads no chunk of a block it is not given, such as a CLEARED block or a
RAW block in a DECOMPRESS. It stages the chunks in a buffer of one tile, and
sends the blocks to the decoder port of the tile cache in block order, RAW
blocks as orders. A decoded block that must become RAW is converted to stored words and written
as four two-beat chunk commands. The minimum and maximum orders of the
decoded blocks, and the clear value when the entry has a CLEARED block, give
the tile's bounds, rounded as the metadata surface requires. The worker's
reads share the CLEAR read stream with the metadata reads. A one-bit FIFO of
32 entries records the owner of every burst, and beats return in request
order, so each beat goes to its owner. The worker's requests go first unless
a walk request is already on the port.

Decoder port
------------

The clear engine has no decoder of its own. ``cz_clear`` passes the tile
worker's decoder port through to ``cz_tile_cache``, where the fill engine's
decoder serves it between fill blocks (tile cache notes, Decoder sharing).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Content
   * - ``dec_req_valid_o``, ``dec_req_ready_i``
     - out, in
     - request handshake
   * - ``dec_req_state_o``, ``dec_req_data_o``
     - out
     - block state and chunk image, RAW blocks as orders
   * - ``dec_req_tag_o``
     - out
     - block number and last flag
   * - ``dec_res_valid_i``, ``dec_res_ready_o``
     - in, out
     - result handshake
   * - ``dec_res_block_i``, ``dec_res_min_i``, ``dec_res_max_i``
     - in
     - decoded orders with their exact minimum and maximum
   * - ``dec_res_tag_i``
     - in
     - tag of the request

The worker keeps the request valid and stable until it is taken. Results
return in request order, and the worker takes one only when its RAW write
register is free. It records the blocks whose results have returned, and an
assertion checks that each result is the lowest block still owed and that the
last flag comes with the final one. A result that arrives while the worker is
not decoding is taken and dropped, because it can only be left from before a
reset of the clear engine alone.

The write engine queues commands and pushes a job per accepted request. A
command carries 512 bits of data, which is a repeated pattern for the clear
writes and a whole chunk for the worker, with even beats taking the low half
and odd beats the high half. Data
beats are generated from the job: every beat carries the pattern with full
strobes, and the final beat takes the job's last-beat mask instead. Write responses are counted, and their error
bit is dropped because the AXI manager already reports it.

Decisions
---------

* A metadata beat read with an error is taken as a failed metadata fill
  would be: every block CLEARED, stencil cleared, bounds 000000 to FFFFFF.
  The walk then writes the clear values and stores the entries as RAW with
  those bounds, so memory and metadata agree.
* A metadata beat is written only when one of its entries in the layer
  changes. Its other entries, including those of a neighbouring layer, are
  written back as they were read. This is safe because both caches were
  flushed and invalidated first and nothing else writes metadata during the
  walk.
* Entries of a neighbouring layer in a failed beat are written with the
  failed-fill state too. Every tile covered by a failed decompress read is
  undefined afterwards (interface specification, Errors), and the state is
  consistent (CLEARED blocks, so no depth is read back).
* In the last beat of the surface, entries past the last tile are masked off
  by strobes, as in the clear-both fill.
* A worker read that fails leaves the tile undefined (interface
  specification, Errors). Its entry gets the bounds 000000 to FFFFFF, in
  DECOMPRESS too, so the bounds still bracket whatever was written.
* The tile worker runs one tile at a time, so a layer of compressed tiles
  takes about one read latency per tile. The tile cache accepts at most two
  of its blocks at a time, which adds about one decoder latency for a tile of
  four blocks. A result buffer of four entries in the tile cache would remove
  that, at about 4,200 more flip-flops. No rate is required for DECOMPRESS
  or RESUMMARIZE, and overlapping the reads of consecutive tiles needs a
  second staging buffer.

Verification
------------

``tb_cz_clear`` models both caches' maintenance and update ports and the
CLEAR stream memory with random latency and backpressure. For five surfaces
(1x, 2x and 4x, D24 and D32F, tile counts that are not multiples of four, and
one of 512 tile rows) it
runs FLUSH, SURFACE, RESUMMARIZE, RESUMMARIZE again with every beat of one
tile read failing, DECOMPRESS with one failed metadata beat and one failed beat
of a tile read, CLEAR of both planes, DECOMPRESS of the cleared layer and both
plane clears.
The surfaces start with random entries, so every block state occurs, and the
expected RAW words and bounds of QUARTER and HALF blocks come from the decoder
of the DDPCM reference model. The testbench places a ``cz_ddpcm_dec`` behind
the decoder port, with random gaps on its input and output that keep an
offered block or result offered until it is taken.

It checks the maintenance sequence, the update stream, and every byte of the
metadata, depth and stencil surfaces against its own model of the layouts.
A tile whose read failed must have the bounds 000000 to FFFFFF. After
RESUMMARIZE its surfaces must be unchanged, and after DECOMPRESS its depth and
stencil are not compared.
It also checks that every write beat has full strobes except the one holding
the surface's last metadata entry. Every tile read beat must fall in a chunk
that the command needs, taken from the metadata as the command found it (a
chunk of a QUARTER or HALF block in DECOMPRESS, of any stored block in
RESUMMARIZE), and the tile beats of each such command must number exactly two
per needed chunk.

Neither cache pulses done in the clock of the maintenance handshake (the
metadata cache is one clock later at the earliest, the tile cache several), so
two entries of ``dv/regress.list`` run the first surface above (37x21, three
layers, 4x, D32F) alone by ``+PHASE`` with a cache model that does.
``clear_tile_done_at_once`` gives every tile cache done in the handshake clock
and ``clear_meta_done_at_once`` every metadata cache done. A command without
done_o within 20,000 clocks fails the run. Both phases pass. The metadata
request states share one arm, so a done in the handshake clock of
``CLR_MC_REQ`` ends the wait as one in ``CLR_MC_WAIT`` does.

Beside the random entries, ``clear_chunk_reads`` runs RESUMMARIZE of layer 0
and DECOMPRESS of layer 1 of a 64x64 4x surface (D24, then D32F) whose tiles
hold, in turn, blocks 0, 1 and 3 QUARTER with block 2 CLEARED, blocks 0 and 2
RAW with blocks 1 and 3 QUARTER, blocks 0 and 2 RAW with blocks 1 and 3 HALF,
and random states.

The layer walk and the tile worker have four states in two bits, so their case
statements have no default arm. The sequencer keeps its default for an
operation outside ``clr_op_e``, which goes straight to done, and that arm is
waived in coverage because the decoder builds only the five named operations.

On a free-running memory and decoder (latency up to 60 clocks, ``make test``,
unit ``clear``) the decompress of a cleared 256x256 4x layer wrote 41,216
beats in 41,326 clocks, and the clear of 2,048 entries took 551 clocks
including maintenance. The resummarize of that layer with random block states
read 16,392 tile beats in 77,145 clocks, about one read latency and one
decoder latency per tile, as expected from a worker that takes one tile at a
time and two blocks in the decoder at a time.
