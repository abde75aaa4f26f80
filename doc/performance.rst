Performance
===========

We measure two figures of the requirements on the generated scene: the
DRAM depth traffic per fine-tested sample, with a target of at most 1.0 byte,
and the power of the block reported by OpenSTA with activity from the scene,
which is printed and not gated. ``make perf`` and ``make power`` are outside
CI, and ``make test`` prints the traffic of ``scene_window`` and
``scene_small``.

Scene
-----

The scene is built by ``cz_scene`` from a fixed seed (1313 above the run's
seed). It has two layers at 4x MSAA in D32F, cleared to 1.0 and drawn with
LESS and depth writes, stencil off. Each layer gets triangles whose vertices
are uniform in a square at a uniform position, with vertex depths uniform in
0.05 to 0.95, until the covered samples reach three times the layer's
samples. The triangles of both layers are shuffled into one order, sent in
draws of 64, and the frame ends with FLUSH.

.. list-table::
   :header-rows: 1

   * - Test
     - Layer size
     - Square side
     - Stimulus
   * - ``scene_full``
     - 1,920 x 1,920
     - 64 to 1,024
     - The scene of the traffic target
   * - ``scene_window``
     - 512 x 512, the window at (704, 704) of the full scene
     - 64 to 1,024
     - CI test of the target's scene. The full scene's triangles, clipped to
       the window
   * - ``scene_1024``
     - 1,024 x 1,024
     - 64 to 1,024
     - Not the scene of the target. Same triangle sizes on a smaller surface
   * - ``scene_small``
     - 256 x 256
     - 8.5 to 136.5, scaled with the width
     - CI test with every input and output under random backpressure

``scene_window`` generates the full 1,920 x 1,920 scene from the same seed as
``scene_full`` and keeps the triangles whose bounding box reaches the window,
in their shuffled order. Both tests print a checksum of the full triangle
list, and on seed 1 both print 36ae870e. The rasterizer then works with its
origin at the window's corner. The origin is subtracted after the vertices
snap to the 1/256 pixel grid, so every edge function and depth is exactly that
of the full scene, and the rasterizer's clip to the surface clips each
triangle to the window. The corner is a multiple of 8, so the window's tiles
are tiles of the full scene with the same coverage, edges and bounds. Of the
842 triangles, 150 reach the window. The test also runs two occlusion
queries, slot 0 over every draw and slot 1 over the first half of the draws,
and compares both results with the model. Slot 0 is ended after the frame's
figures are taken, and slot 1 adds one 8-byte write to the query stream of
the frame.

``scene_full``, ``scene_window`` and ``scene_1024`` run with every rasterizer and consumer
handshake at full speed and the AXI memory model at its default settings
(latency 4 to 40 cycles, 80 % ready), because they measure rates as well as
bytes. ``scene_small`` keeps the random backpressure of the CI tests.

The traffic figure is every byte the block moves on AXI from the CLEAR to the
end of the FLUSH, divided by the covered samples of the packets that reached
the datapath (tiles answered ACCEPT or FINE). The reference model checks every
HiZ answer and every pass mask of the frame. After the figure, DECOMPRESS of
both layers and the image check compare every depth word and metadata entry
of the surface with the model. ``+SCENE_TILE_STRIDE=n`` limits the image check
to one tile in ``n``, and the runs below did not use it.

Running
-------

``make perf`` builds the testbench with Verilator ``-O3`` and ``-CFLAGS -O2``
in ``build/perf`` and runs ``scene_full``. ``PERF_SCENE=window``,
``PERF_SCENE=1024`` and ``PERF_SCENE=small`` select the other tests.
``scene_window`` and ``scene_small`` also run in ``make test``, on a build
without coverage, and their METRIC lines go to ``build/metrics.txt``. The test writes a trace of
every AXI burst, tile beat and HiZ answer of the frame, and
``scripts/perf_traffic.py`` splits the traffic by cause from it. A failed
functional check fails the target, a missed figure does not.

The full-size run peaks at 2.4 GB of host memory, most of it the reference
model's buffer of one entry per written sample. The AXI memory model keeps
64-byte lines, because one entry per byte would have needed several more
gigabytes. In ``make perf`` the full-size run took 741 s of CPU time and
753 s of wall time, DECOMPRESS and the image check included, and its largest
resident set was 2,445,560 kB. Its trace split took about 13 s more. The
1,024 run took 194 s of CPU time and ``scene_small`` 34 s, both with
DECOMPRESS and the image check. In ``make test`` the whole ``scene_window``
run, image check included, took 80 to 89 s of CPU time.

Results
-------

Each figure below was measured by ``make perf`` with the ``PERF_SCENE`` given
in the column head, on seed 1, on the RTL before fills read only the chunks
that each block's state holds (tile cache notes, "Fills"). ``make test`` also
prints the ``window`` and ``small`` figures for the RTL it runs, and on the
later RTL they are lower than these columns. Bytes are per fine-tested sample. The written
block shares count the blocks of the final metadata. The split of the tile
writes by format counts every block of every write-back by the chunks that
strobed beats wrote for it (one for QUARTER, two for HALF, four for RAW). A
write-back burst that spans several blocks of a row carries beats with no
strobes for the blocks whose format holds fewer chunks than the row's index.
Those beats write no chunk, and they have a row of their own, so the tile
write figures add up to the tile stream writes. In every column the last
written format of each block equals the state in its final metadata entry
(see Floor of the traffic).

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - ``full``
     - ``window``
     - ``1024``
     - ``small``
   * - Bytes per sample, all streams
     - at most 1.0
     - 2.396
     - 2.314
     - 2.357
     - 11.278
   * - Tile stream reads
     -
     - 0.526
     - 0.506
     - 0.491
     - 5.146
   * - Tile stream writes
     -
     - 1.715
     - 1.700
     - 1.708
     - 6.093
   * - Metadata stream, reads and writes
     -
     - 0.139
     - 0.092
     - 0.141
     - 0.026
   * - Clear stream (CLEAR metadata writes)
     -
     - 0.017
     - 0.015
     - 0.018
     - 0.013
   * - Tile stream writes of QUARTER, HALF and RAW blocks
     -
     - 0.725, 0.622, 0.358
     - 0.725, 0.639, 0.325
     - 0.728, 0.638, 0.331
     - 0.159, 0.804, 5.087
   * - Tile stream write beats with no strobes
     -
     - 0.010
     - 0.011
     - 0.010
     - 0.044
   * - Written blocks QUARTER, HALF, RAW
     -
     - 69.1, 23.5, 7.4 %
     - 69.3, 24.0, 6.7 %
     - 69.3, 23.4, 7.3 %
     - 10.2, 14.5, 75.3 %
   * - HiZ REJECT, ACCEPT, FINE
     -
     - 38.4, 51.6, 10.0 %
     - 39.1, 51.1, 9.7 %
     - 41.1, 49.7, 9.2 %
     - 20.1, 29.7, 50.2 %
   * - Fine-tested samples
     -
     - 54,802,401
     - 4,269,990
     - 14,902,385
     - 1,277,697
   * - Frame cycles
     -
     - 3,982,012
     - 304,150
     - 1,087,808
     - 364,130
   * - Samples per clock over the frame
     -
     - 13.76
     - 14.04
     - 13.70
     - 3.51

The 1,024 frame has 278 triangles and ``scene_small`` 842. The
``scene_small`` figures equal those that ``make test`` printed on the same
RTL, because the test and its seed are unchanged. Its rate is low because
every port sees random backpressure.

The traffic target is missed at every size. At full size the frame moves
131,323,904 bytes for 54,802,401 fine-tested samples, 2.396 bytes per sample.
A fully covered 4x tile written once as four QUARTER blocks costs exactly 1.0
byte per sample, so the excess comes from partial visits, edge blocks, fills
and metadata, as split below. Both layers of the full scene
have 842 triangles, like ``scene_small``, because the generator scales the
square sides with the width.

The full-size run passed. The model checked every HiZ answer and pass mask
of the frame (90,943,074 checks without an error), and after DECOMPRESS of
both layers the image check compared 29,548,800 values per layer (every
depth word, stencil byte and metadata entry) without a mismatch. The whole
test ran 13,104,943 cycles, 3,982,012 of them the frame. The ``1024`` run
passed with an image check of 16,809,984 values without a mismatch (its
DECOMPRESS took 2.8 million cycles), and the ``small`` run passed.

Where the bytes go
------------------

``scripts/perf_traffic.py`` reads the trace of ``make perf`` and prints its
split as METRIC lines in ``build/perf/scene_<scene>_traffic.txt``. It groups
the bursts to one tile that are less than 256 cycles apart into one fill or
one write-back, and it classifies each 64-byte line of a depth read by what
memory held when the read was issued.

- A line of a block whose chunk 0 was never written since the CLEAR belongs
  to a CLEARED block, because every stored format writes chunk 0.
- A line of a chunk never written, or written before the block's latest chunk
  0, lies beyond the block's stored format. This assumes that a write-back
  writes chunk 0 of a block no later than its other chunks.
- A read of block ``s`` is counted as wholly overwritten when every tile beat
  of that tile since its last fill or write-back was answered ACCEPT with
  ``full_cover`` bit ``s`` set.

A write beat counts as unchanged when every byte it writes already holds that
value in memory. A beat with no strobes writes no byte, so it counts as
unchanged too, and ``traffic_write_depth_unstrobed`` gives those beats alone.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``full``
     - ``1024``
     - ``small``
   * - Tile beats not rejected
     - 243,694
     - 66,524
     - 10,411
   * - Tile write-backs, bytes and bursts per write-back
     - 240,872, 390.2, 1.14
     - 65,758, 387.0, 1.13
     - 9,145, 851.3, 1.85
   * - Tile fills, bytes and bursts per fill
     - 61,066, 471.9, 1.29
     - 15,846, 461.8, 1.26
     - 7,695, 854.5, 1.91
   * - Depth reads after an ACCEPT, after a FINE (bytes per sample)
     - 0.131, 0.394
     - 0.125, 0.366
     - 0.793, 4.350
   * - Reads of CLEARED blocks or beyond the stored format
     - 0
     - 0
     - 0
   * - Reads of wholly overwritten blocks
     - 0.0006
     - 0.0005
     - 0.0022
   * - Unchanged write beats, write-backs of unchanged tiles
     - 0.089, none
     - 0.082, none
     - 1.698, none
   * - Write beats with no strobes
     - 0.010
     - 0.010
     - 0.044
   * - Stencil surface reads and writes
     - none
     - none
     - none
   * - Metadata line reads, of lines in the surface
     - 69,873 of 14,400
     - 19,377 of 4,096
     - 256 of 256

These numbers point at the following levers, largest first.

- Nearly every tile visit ends in its own write-back. At full size there
  are 240,872 write-backs for 243,694 tiles that were not rejected, because
  with triangles in random order the 64 tiles of the cache are evicted before
  a later triangle comes back to them. A visit carries 225 samples on average
  and its write-back costs 390 bytes, which is 1.72 bytes per sample on its
  own.
  Only reuse (a larger cache, or stimulus with locality) would remove it, and
  the specification does not constrain either.
- HALF and RAW blocks at triangle edges raise the mean write-back from the
  256 bytes of four QUARTER blocks to 390 bytes.
- Fills follow 15 % of the tile beats at full size and average 472 bytes
  (0.53 bytes per sample). They serve FINE tiles and ACCEPT tiles that do
  not cover the whole block, and both need the stored samples.
- The metadata stream costs 0.14 bytes per sample, because each of the
  14,400 metadata lines of the surface is read about 4.9 times.
- Beats that rewrite unchanged bytes inside a changed tile are 0.09 bytes per
  sample, so writing back only the changed blocks would save at most that
  much.

We found no traffic that the interface specification rules out. No read
touched a CLEARED block or a chunk beyond a block's stored format, no tile was
written back unchanged, and the stencil surface saw no traffic with stencil
off. In the 1,024 trace no tile was filled after ACCEPT beats that
covered all four blocks. The reads of wholly overwritten blocks all come from fills of
tiles whose ACCEPT beats covered only some blocks (260 fills), where the other
blocks have to be read anyway.

Floor of the traffic
--------------------

The floor is what the three block formats and the 64 KiB tile cache allow on
this scene, for the tile visits the run made, with a perfect encoder and no
wasted read. ``scripts/perf_traffic.py`` computes it from the trace of
``make perf``. For every write-back the trace has one line with, per block,
the format it was written in, the best format its contents allow and whether
any of its bytes changed. The written format comes from the chunks that the
write-back's strobed beats wrote. The testbench reads the block back from
memory as the write-back left it and decodes it with the codec model. The
best format is QUARTER when the QUARTER residuals fit, which is exact because
the format leaves no choice. Otherwise it is HALF when the block was written
HALF or when two planes hold every sample, and RAW otherwise. The search for
two planes tries the plane of every L of three neighbouring samples, paired
with another such plane or with a plane through three spread samples of the
rest. A pair it finds is a valid HALF image, and a pair it misses may still
exist, so the floor can be slightly high.

Every write burst has a line of its own with the number of its beats that
left memory unchanged and of its beats with no strobes. The script checks
that the chunks of the write-back lines and the beats with no strobes add up
to the depth write bytes of the burst lines, and it stops otherwise.

Two more checks hold the split by format against counts that do not come
from the depth write strobes. At the end of the frame the trace has one line
per tile with the block states of its metadata entry, as the metadata stream
left it. The format of each block's last write-back must be that state, and
a block with no write-back since the CLEAR must be CLEARED. The split must
also equal the one that the test prints, which the testbench takes from the
memory model's burst log and a monitor of the write strobes. The script stops
on any difference. It also stops on a line it cannot parse, on a block whose
strobed chunks form no format, on an unknown HiZ answer code and on a burst
outside the surfaces that its stream may touch. The tile stream may touch the
depth and stencil surfaces, the metadata and clear streams the metadata
surface, and the query stream only addresses outside the three surfaces.

With ``size`` 64 bytes for QUARTER, 128 for HALF, 256 for RAW and 0 for
CLEARED, and ``N`` the fine-tested samples, the floor is

``floor = (R + W) / N + M``

- ``W`` is the sum, over every write-back and every block it wrote, of
  ``size(best format)``. Beats with no strobes write no block, so they are
  not in ``W``.
- ``R`` is the sum, over every fill and every block it read that the visit
  needs, of ``size`` of the best format of what memory held, which is the
  best format of the block's last write-back, or CLEARED when it has none
  since the CLEAR. A block is not needed when every tile beat since the
  tile's last fill or write-back was answered ACCEPT and covered the block.
- ``M`` is the measured metadata, clear and query streams per sample, which
  the formats and the tile cache do not change.

A second figure leaves out the blocks of a write-back whose bytes all stayed
the same (``floor_bytes_per_sample_changed_blocks``).

.. list-table::
   :header-rows: 1

   * - Bytes per fine-tested sample
     - ``window`` measured
     - ``window`` floor
     - ``full`` measured
     - ``full`` floor
   * - Tile stream reads
     - 0.506
     - 0.493
     - 0.526
     - 0.512
   * - Tile stream writes
     - 1.700
     - 1.666 (1.651 without unchanged blocks)
     - 1.715
     - 1.679 (1.662 without unchanged blocks)
   * - Metadata, clear and query streams
     - 0.107
     - 0.107
     - 0.155
     - 0.155
   * - All streams (target at most 1.0)
     - 2.314
     - 2.266 (2.252 without unchanged blocks)
     - 2.396
     - 2.346 (2.329 without unchanged blocks)

The ``window`` figures were measured by ``make perf PERF_SCENE=window`` and
the ``full`` ones by ``make perf``, both on seed 1.

.. list-table::
   :header-rows: 1

   * - Blocks written back
     - ``window``
     - ``full``
   * - QUARTER, HALF, RAW
     - 48,369, 21,320, 5,427
     - 620,478, 266,394, 76,620
   * - RAW blocks for which the search found two planes
     - 792
     - 11,193
   * - Write beats with no strobes
     - 1,478 (47,296 bytes)
     - 17,706 (566,592 bytes)
   * - Blocks of the final metadata, CLEARED, QUARTER, HALF, RAW
     - 592, 22,294, 7,730, 2,152
     - 11,764, 310,398, 105,479, 33,159
   * - Blocks last written in a format other than their metadata state
     - none of 32,768
     - none of 460,800

On both scenes every QUARTER block is best QUARTER, and no HALF or RAW block
holds a block that the QUARTER rule accepts. The beats with no strobes (0.011
bytes per sample on the window and 0.010 at full size) are in the measured
figure and not in the floor.
The design is 2.1 % above the floor on both scenes, so the encoder and the
fills leave little to gain. The floor itself is 2.3 times the target, because
it keeps the visits of the run, and nearly every visit ends in its own
write-back. The target of at most 1.0 stays, and it stays a listed miss.

On the other scenes ``make perf PERF_SCENE=1024`` gives a floor of 2.309
against 2.357 measured, and ``make perf PERF_SCENE=small`` a floor of 10.859
against 11.278. Both pass the checks against the metadata, with 131,072 and
8,192 blocks.

Power
-----

``make power`` builds the testbench with SAIF output in ``build/power``
(``--trace-saif --trace-underscore``, with ``--trace-max-array`` and
``--trace-max-width`` raised, because arrays deeper than 32 words are
otherwise not traced) and runs ``scene_window`` once on seed 1. That run
checks every answer, pass mask and both query results but skips DECOMPRESS
and the image, so the activity ends with the frame's FLUSH. The SAIF covers
the run from time zero, 304,251 cycles of which the frame is 304,154. The run
with SAIF output took 131 s.

``scripts/power_units.py`` turns the SAIF, which names RTL signals, into a
SAIF in the names of each unit's netlist. The flow's hierarchical netlists
keep the larger submodules as modules, and inside a module the flattened
instance path and generate blocks are joined with dots.

- A flop is named after the RTL register bit it holds, followed by its flop
  type after a ``$`` (``u_ref_fifo.g_flop.mem_q[100]$_DFFE_PP_``). Its
  output takes the toggle counts of that bit in the unit's scope of the
  simulation, with the high and low times swapped for a QN output. Packed
  arrays and structs are flat bit vectors in both, and a register that drives
  an output port directly is named after the port.
- A clock gate cell (``u_icg`` of the clock gate wrapper) takes the wrapper's
  ``clk_o``.
- A macro output (the register files of the two-port RAM wrapper and the
  SRAMs of the single-port one) takes the bit of the wrapper's ``rdata_o``
  that its slice drives. With more than one bank, each bank gets the counts
  of the selected word, which is an upper bound.
- The unit's ports take the counts of the instance's ports.

``syn/power.tcl`` reads the unit's netlist with the worst-case (slow corner)
libraries and the unit's SDC, reads this SAIF scoped to the unit, lists the
annotated pins and reports power. OpenSTA propagates the activity from these
pins through the combinational cells. The script counts the sequential
outputs (flop, latch and clock gate outputs and macro data outputs) that
OpenSTA lists as annotated, and the run fails when a unit has less than 90 %.
The pins it could not map are written to ``build/power/<unit>_unmapped.txt``.

OpenSTA gives every clock pin the activity of the SDC clock and ignores the
toggle count of ``clk_i``. We checked this on ``cz_hiz``, where a SAIF that
gave ``clk_i`` a tenth of its toggles left the report unchanged. The gated
clock of each unit is therefore modelled by a second report, with the clock
stretched to the gated clock's mean period (the unit's ``clk_i`` toggles over
those of the free-running clock, printed as "clock on") and the SAIF read
again. The first report is kept as the figure with the clock always on. The
macros' liberty views carry no power tables, so the macro group reads zero,
and the netlists have no clock tree, so the clock group reads zero too.

The figures below were measured by ``make power`` with every unit. The
netlists of the nine units that the chip run synthesizes on their own
(``tile`` with the encoder and decoder inside it, ``clear``, ``sb``,
``meta``, ``ds``, ``axi``, ``cmd``, ``hiz`` and ``export``) are the unit runs
of one ``make synth`` on the current RTL, read through ``POWER_SYN_BUILD``.
The chip run synthesizes ``join`` and ``pwr`` inside the top, so their netlists
come from ``make synth UNIT=join`` and ``make synth UNIT=pwr`` on the same
RTL, read through ``POWER_SYN_BUILD_join`` and ``POWER_SYN_BUILD_pwr``.
Power is in mW at the slow corner and 450 MHz, with the gated clock. The
power step took about 6 minutes after the activity run.

.. list-table::
   :header-rows: 1

   * - Unit (instance)
     - Internal
     - Switching
     - Leakage
     - Total
     - Sequential outputs annotated
     - Clock on
   * - ``cmd`` (``u_cmd``)
     - 4.237
     - 0.091
     - 0.197
     - 4.524
     - 99.5 % of 6,322
     - 100.0 %
   * - ``meta`` (``u_meta_cache``)
     - 89.178
     - 1.220
     - 4.638
     - 95.037
     - 100.0 % of 18,906
     - 98.9 %
   * - ``hiz`` (``u_hiz``)
     - 1.539
     - 0.069
     - 0.054
     - 1.662
     - 100.0 % of 3,632
     - 95.3 %
   * - ``tile`` (``u_tile_cache``)
     - 133.333
     - 12.104
     - 8.409
     - 153.846
     - 99.9 % of 146,812
     - 97.9 %
   * - ``join`` (``u_pkt_join``)
     - 3.681
     - 0.212
     - 0.157
     - 4.051
     - 99.1 % of 2,508
     - 95.7 %
   * - ``ds`` (``u_ds``)
     - 10.326
     - 1.205
     - 0.240
     - 11.772
     - 100.0 % of 17,488
     - 95.6 %
   * - ``export`` (``u_ds_export``)
     - 1.955
     - 0.246
     - 0.047
     - 2.247
     - 100.0 % of 3,290
     - 95.7 %
   * - ``sb`` (``u_sb``)
     - 66.819
     - 0.808
     - 3.446
     - 71.072
     - 100.0 % of 26,729
     - 95.7 %
   * - ``clear`` (``u_clear``)
     - 0.389
     - 0.036
     - 1.018
     - 1.443
     - 99.8 % of 16,446
     - 1.8 %
   * - ``axi`` (``u_axi_mst``)
     - 7.280
     - 0.190
     - 0.366
     - 7.837
     - 100.0 % of 5,339
     - 99.7 %
   * - ``pwr`` (``u_pwr``)
     - 0.016
     - 0.001
     - 0.000
     - 0.017
     - 100.0 % of 40
     - 100.0 %
   * - Total
     - 318.753
     - 16.182
     - 18.572
     - 353.507
     -
     -

With the clock always on the units take 381.525 mW. Most of the difference
(21.1 of 28.0 mW) is the clear engine, whose clock ran in 1.8 % of the
cycles. Internal power, mostly of the flops, is 90 % of the total, and
switching power 5 %, because OpenSTA propagates the scene's low data
activity from the annotated pins. The sequential outputs not annotated
are unused data bits of register file macros past the width of their RAM
(32 in ``cmd``, 23 in ``join``, 19 in ``clear`` and 156 in ``tile``), 11
bits of two state registers of the clear engine and 1 of the query state
register in ``cmd``, which synthesis re-encoded with more bits than the RTL
enum has, and the bank register of a two-bank RAM wrapper in ``tile``, which
the flop model of the simulation does not have. The bits that such a
register has in both take the RTL bits' counts, which is only an
approximation. The same five
units that the earlier ``scene_small`` run reported take 96.9 mW here against
its 142.4 mW, which had 96 to 99 % of the pins at OpenSTA's default activity.

Not run
-------

- Power with the clock tree, wires and placement, which the synthesized
  netlists do not have, and of the macros, whose liberty views carry no
  power.
- The DRAM energy per frame, which needs a DRAM model that the project does
  not have.
