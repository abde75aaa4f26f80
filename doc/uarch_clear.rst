Clear engine microarchitecture
==============================

The clear engine (``cz_clear``) runs the whole-surface commands. A small
sequencer takes one command, runs the cache maintenance the command needs,
then runs one of three workers and pulses ``done_o`` when the worker and every
write response are finished.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``cz_clear``
     - sequencer, tile counts, clear-both fill, plane-clear updates
   * - ``cz_clear_walk``
     - decompress walk: metadata reads, beat buffer, per-beat write work
   * - ``cz_clear_wr``
     - write requests, data beats from a pattern, response count
   * - ``cz_clear_mul``
     - shift-and-add multiplier, one bit per clock
   * - ``cz_clear_pkg``
     - write command with its data recipe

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

Maintenance requests are issued one after the other, and each waits for its
done pulse. A done pulse in the same clock as the handshake is accepted.

Before CLEAR and DECOMPRESS two multiplies run by shift and add: tiles per
layer (``tiles_x * tiles_y``), then that count times the layer count or times
the layer to decompress. They take at most 20 clocks and are off the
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

The decompress walk reads the layer's metadata in bursts that stop at 512-byte
boundaries. Reads are issued against 32 credits of a beat buffer, so up to 32
beats are in flight and read data is always taken. The head beat (four
entries) is decoded in one clock. A beat with nothing to do leaves at once,
otherwise it moves to a work register that emits one write command per clock:

* one two-beat chunk for each CLEARED block in each of the four chunk rows
  of an entry,
* the stencil plane of each entry with stencil cleared,
* the whole metadata beat.

The port rules allow partial strobes only on the last metadata line of a
surface, so every beat is written whole. A row is therefore split into one
chunk per cleared block rather than masked, and chunks of neighbouring cleared
blocks are contiguous, so the AXI manager merges them again. Depth chunks go
first, then stencil, then metadata, so consecutive commands are contiguous and
merge into long bursts. Because the
bases are 4 KiB aligned, every tile, row and stencil address is the beat's
base ORed with a shifted entry or row number, and only the per-beat bases need
an adder.

The write engine queues commands and pushes a job per accepted request. Data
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
* RESUMMARIZE is refused upstream. If it arrives anyway the engine completes
  it without work, and an assertion fires.

Verification
------------

``tb_cz_clear`` models both caches' maintenance and update ports and the
CLEAR stream memory with random latency and backpressure. For five surfaces
(1x, 2x and 4x, D24 and D32F, tile counts that are not multiples of four, and
one of 512 tile rows) it
runs FLUSH, SURFACE, DECOMPRESS with one failed metadata beat, CLEAR of both
planes, DECOMPRESS of the cleared layer and both plane clears. It checks the
maintenance sequence, the update stream, and every byte of the metadata,
depth and stencil surfaces against its own model of the layouts. On a
free-running memory (latency up to 60 clocks) the decompress of a cleared
256x256 4x layer wrote 41,216 beats in 41,333 clocks, and the clear of 2,048
entries took 620 clocks including maintenance. The testbench also checks that
every write beat has full strobes except the one holding the surface's last
metadata entry.
