Synthesis
=========

The full design is synthesized with the stock OpenROAD flow on the ASAP7
platform, and the netlist is timed by OpenSTA at the slow corner. The flow
reads ``syn/config.mk`` and ``syn/constraints.sdc``, which are written so that
the layout runs can use them too. Platform files are referenced in place
through ``$FLOW_HOME`` and are never copied into the repository.

Flow
----

Yosys reads the RTL through its slang frontend from the same file lists as
lint and simulation (``rtl/cz_top.f`` and the lists it includes), so the flow
keeps no file list of its own. The flow adds two defines:

- ``CZ_ASAP7_MACROS`` maps large RAMs to the platform's macros (see below).
- ``CZ_ASAP7_CELLS`` selects the ASAP7 clock-gate cell in ``cz_clock_gate``.

The generic synthesis script runs with ``-noabc`` and without the adder map
file, so that technology mapping happens once, in the flow's own ABC step
against the slow-corner libraries and at the 2,222 ps clock. Synthesis uses
the WC corner (SS, 0.63 V, 100 C), and the layout stages analyse WC and BC.

Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``). Every module above the
platform's keep size of 1,000 gate equivalents stays a module of its own, the
smaller ones are flattened into their parents, and ABC maps each kept module
on its own. The netlist is therefore hierarchical, and optimization does not
cross the kept boundaries.

Why the flat run did not finish
-------------------------------

The flat run spent its time in ABC's choice computation (``dch`` and the
``&synch2``/``&dch`` steps of the flow's speed script). We measured the steps
of the area script on the AXI manager alone, flattened to 69,309 gates with
16,061 register outputs: ``dch`` took 342 s and ``map`` 119 s, while reading,
structural hashing and sizing took a few seconds. The speed script runs
choice computation six times (``&dch`` once and ``&synch2`` five times).

Two structures are large in this design, and we take them to be what makes
choice computation slow (we have not profiled ABC itself):

- tables of wide entries searched by equality compares in one cycle (the 256
  slot tags and the 64-entry history of the tile cache, the 32-entry write
  table of the AXI manager checked by eight guards, the 16-entry result queue
  of the metadata cache matched against every update). Random simulation
  almost never sets a wide compare, so it leaves many candidate
  equivalences for SAT to disprove.
- small RAMs kept in flops with their read multiplexers and write decoders,
  for example the four 64-entry address rings of the AXI manager, which were
  47,000 of its 96,000 cells.

The work grows faster than linearly with the size of the network, so the flat
chip does not finish, while the same logic cut into modules maps module by
module. In the hierarchical runs ``cz_tile_banks`` took 7 to 15 minutes,
``cz_meta_exec`` and ``cz_tile_evict`` about 4 to 6 minutes each, and most
other modules less than a minute. ``cz_tile_slots`` is the exception (see
Results).

Running make synth
------------------

``make synth UNIT=<unit>`` runs the flow's synthesis step for one unit as the
top into ``build/syn`` on two cores (``SYN_CORES``) and then times the netlist
with ``syn/synth_timing.tcl`` against the unit's SDC.

``make synth`` without ``UNIT`` builds the chip from its units, because one
Yosys process for the whole chip maps module after module on one core and
held about 10 GB. The steps are:

- Every unit of the table below except ``codec`` is synthesized as a unit
  run, ``SYN_JOBS`` runs at a time (two by default). Each one leaves its own
  netlist, statistics and unit timing report.
- ``cz_top`` is synthesized with those units as black boxes, so its run maps
  only the reset synchronizer, the packet join, the power controller and the
  wiring. The keep-size pass cannot size a black box, so this run keeps every
  module. It stops at the netlist, because OpenROAD has no view of the black
  boxes.
- ``syn/join_netlists.py`` joins the top's netlist and the unit netlists into
  ``build/syn/cz_top_chip.v``. It fails if two files define the same module.
  The front end names every submodule after its instance path below the run's
  top, so the units never share a module name. The black-box instances carry
  the units' default parameters, which the timer does not read, and the script
  drops them. Every unit is instantiated with its defaults, so nothing is lost.
- The joined netlist is timed against ``syn/constraints.sdc``, and the summary
  adds the units' statistics to the top's.

A unit run inside the chip run is the same run as ``make synth UNIT=<unit>``,
and its summary is written too. Optimization never crosses a unit boundary in
either case, because synthesis is hierarchical.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - Top module
   * - ``cmd``
     - ``cz_cmd``
   * - ``meta``
     - ``cz_meta_cache``
   * - ``hiz``
     - ``cz_hiz``
   * - ``tile``
     - ``cz_tile_cache``
   * - ``ds``
     - ``cz_ds``
   * - ``export``
     - ``cz_ds_export``
   * - ``axi``
     - ``cz_axi_mst``
   * - ``clear``
     - ``cz_clear``
   * - ``sb``
     - ``cz_sb``
   * - ``codec``
     - ``cz_ddpcm_enc``, then ``cz_ddpcm_dec``

A unit run reads the same file lists, so a unit whose module is not in them
fails in the frontend. The
timing script reads the WC libraries and the macro libraries, the netlist
and the SDC, and writes ``build/syn/<top>_timing.rpt`` with these sections:

- the worst setup path with fanout, capacitance and slew,
- the 20 worst setup endpoints,
- the worst setup path and the 20 worst setup endpoints that end at a
  register,
- the worst hold path,
- TNS, WNS, the worst slack and the number of violating endpoints,
- per instance of the top module, the worst slack, TNS and number of
  violating endpoints of its registers and ports.

At the end ``syn/synth_summary.py`` prints the run time, cells, area,
register bits, macros and slack, and the same figures per instance of the top
module, into ``build/syn/<top>_summary.txt``. Register bits are the flip-flop
cells of the netlist.

The target fails if synthesis fails, if the netlist or the statistics are
missing, or if the timing report lacks one of its sections. Note that the
flow itself stops on any inferred memory above 4,096 bits, so an unmapped RAM
also fails the target. Negative slack does not fail it, because timing is
reported but not gated at this stage.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``build/syn/results/asap7/<top>/base/1_2_yosys.v``
     - synthesized netlist (for ``cz_top``, without its units)
   * - ``build/syn/cz_top_chip.v``
     - joined netlist of the chip
   * - ``build/syn/reports/asap7/<top>/base/synth_stat.txt``
     - cell count and area by module and cell type
   * - ``build/syn/logs/asap7/<top>/base/1_2_yosys.log``
     - synthesis log
   * - ``build/syn/<top>_timing.rpt``
     - OpenSTA report at the slow corner
   * - ``build/syn/<top>_summary.txt``
     - figures of the run
   * - ``build/syn/<top>.sdc``
     - SDC of a unit run

``make lint-macros`` runs Verilator ``-Wall`` and slang on the macro build,
that is ``rtl/cz_top.f`` with ``CZ_ASAP7_MACROS`` and the four macro models.

Constraints
-----------

Every port is assumed to meet a register of a neighbouring SoC block on
``clk_i``. The neighbour gets 30 percent of the cycle on each side, and the
remaining 70 percent is left for our logic between the port and the first or
last register. The minimum delays stand for a fast flop's clock-to-output and
a short wire, which is what the hold checks need.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - ``clk_i`` period
     - 2,222 ps (450 MHz)
   * - Input delay, maximum and minimum
     - 666.6 ps and 111.1 ps (30 and 5 percent of the period)
   * - Output delay, maximum and minimum
     - 666.6 ps and 111.1 ps (30 and 5 percent of the period)

There are two exceptions, both false paths from a port.

- ``rst_ni`` asserts asynchronously, and its release reaches the flops only
  through the last stage of ``cz_reset_sync``, two clocks after the pin rises.
  No path from the pin itself needs timing.
- ``qreq_ni`` is asynchronous under the Q-channel protocol and is sampled
  only by a two-flop synchronizer.

A unit run uses ``constraints.sdc`` with the unit's module as the current
design. Its ports get the same budgets as the chip's, so a path from a unit
input to a unit output has 40 percent of the cycle (889 ps). A unit has no
``qreq_ni``, and the SDC skips that exception when the port is absent. In a
unit run ``rst_ni`` is the synchronized reset, which drives asynchronous reset
pins only, and their recovery checks are off before placement. We add no
exception of our own.

The timing script turns off recovery and removal checks. Before placement
the synchronized reset is one unbuffered net that reaches every flop, so
these checks would only report the missing buffer tree. They are timed again
after placement. This is a setting of the synthesis report and not part of
the SDC.

RAM macros
----------

RAMs sit behind ``cz_ram_sp`` and ``cz_ram_1r1w``. Without
``CZ_ASAP7_MACROS`` both wrappers keep their flop model. With it, the
wrappers place the platform's macros:

- ``cz_ram_sp`` with 64-row, 256-bit slices above 4,096 bits places one
  ``fakeram7_64x256`` per slice. Any other shape above 4,096 bits stops
  elaboration with an ``$error`` that names the wrapper and the shape, and
  smaller arrays stay in flops.
- ``cz_ram_1r1w`` of at least 1,024 bits and at least 16 words becomes a
  tiling of register-file macros. Smaller arrays stay in flops.

Register-file tiling
~~~~~~~~~~~~~~~~~~~~

The tile is the shallowest register file whose depth covers the array, and
arrays deeper than 128 words are split into banks of 128 words.

.. list-table::
   :header-rows: 1

   * - Words
     - Tile
     - Banks
   * - 16 to 32
     - ``fakeregfile_32x46``
     - 1
   * - 33 to 64
     - ``fakeregfile_64x64``
     - 1
   * - 65 to 128
     - ``fakeregfile_128x64``
     - 1
   * - above 128
     - ``fakeregfile_128x64``
     - words / 128, rounded up

Each bank has as many tiles side by side as the width needs, and the last
tile is partly used. Write data is padded with zeros to the tiles' width, and
read bits past the array's width are left unconnected. The write port enables
the bank named by the upper address bits. The read port enables only the
addressed bank and registers the bank number on every read, and in the next
cycle the registered number selects the bank's output. An unread macro holds
its output and the bank register changes only on a read, so the output is
held between reads as in the flop model. The bank register has no reset,
because the output is undefined before the first read in both models.

We chose the 1,024-bit threshold by area. At that size the flops alone take
about 300 um2 (0.29 um2 per ``DFFHQNx1``), before the read multiplexer and
the write decoder, while a ``fakeregfile_32x46`` takes 82 um2, a
``fakeregfile_64x64`` 229 um2 and a ``fakeregfile_128x64`` 275 um2. The
16-word minimum keeps shallow, wide arrays in flops, because they would leave
at least half the rows of every tile unused (a 2 x 512 array would take
twelve ``fakeregfile_32x46``, 989 um2). Narrow arrays deeper than 128 words
gain the least, since every bank is a whole ``fakeregfile_128x64``.

.. list-table::
   :header-rows: 1

   * - Macro pin
     - Connection
   * - ``fakeram7_64x256`` ``clk``
     - ``clk_i``
   * - ``ce_in``
     - ``ce_i`` in a read, or in a write of this slice
   * - ``we_in``, ``addr_in``
     - ``we_i``, ``addr_i``
   * - ``wd_in``, ``rd_out``
     - the slice of ``wdata_i`` and ``rdata_o``
   * - ``fakeregfile_*`` ``rclk``, ``wclk``
     - ``clk_i``
   * - ``ren_in``
     - ``re_i`` and the read bank
   * - ``wen_in``
     - ``we_i`` and the write bank
   * - ``raddr_in``, ``waddr_in``
     - the row bits of ``raddr_i`` and ``waddr_i``
   * - ``wdata_in``, ``rdata_out``
     - the slice of the padded ``wdata_i`` and ``rdata_o``
   * - ``wmask_in``
     - all ones

The single-port macro has no write mask, so a slice that is not written stays
disabled in a write cycle. Its output then holds the last read, exactly as
the wrapper's flop model does.

FIFOs in register files
~~~~~~~~~~~~~~~~~~~~~~~

A ``cz_fifo`` of at least 1,024 bits and at least 16 words keeps its words in
a ``cz_ram_1r1w`` in both builds, with a head queue of four words in flops.
It uses the wrapper's rule, so every such FIFO gets macros in the macro build.
Ready, valid and the count come from the same counter as in the flop FIFO,
and ``pop_data_o`` is always read from the head queue.

- A push goes straight to the head queue when the RAM is empty and the head
  queue and the read in flight hold fewer than four words. A word pushed into
  an empty FIFO is therefore visible in the next cycle.
- Any other push is written to the RAM. The RAM is read under the same room
  condition, and the word lands in the head queue in the next cycle, ahead of
  a direct push of that cycle.
- While the RAM holds words, the head queue and the read in flight hold at
  least three, so the head queue is never empty while the count is not zero,
  and pops at one per clock find a word every cycle.
- A flush clears the RAM pointers, the read in flight and the head queue.

The head queue alone holds four words, so a FIFO of fewer than 16 words
would keep a large share of its bits in flops and stays a flop FIFO.

Instances
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Instances
     - Shape
     - Build with macros
   * - ``u_tile_cache.u_banks.g_bank[0..7].u_depth``
     - 64 x 1,024 in four slices
     - 4 x ``fakeram7_64x256``
   * - ``u_tile_cache.u_banks.g_bank[0..7].u_sten``
     - 64 x 256
     - ``fakeram7_64x256``
   * - ``u_meta_cache.u_exec.g_way[0..3].g_pos[0..7].u_entry_ram``
     - 128 x 64
     - ``fakeregfile_128x64``
   * - ``u_meta_cache.u_tag.g_copy[0..1].u_tag_ram``
     - 128 x 64
     - ``fakeregfile_128x64``
   * - ``u_axi_mst.u_rd.g_ring[0..1].u_ring``
     - 128 x 64
     - ``fakeregfile_128x64``
   * - ``u_sb`` tag-indexed RAMs (``u_release.u_payload``,
       ``u_release.u_return``, ``u_table.u_freed``, ``u_table.u_ready``)
     - 256 words in 128 x 64 tiles
     - 24 x ``fakeregfile_128x64``
   * - ``u_tile_cache.u_slots.u_lru.u_ram``
     - 256 x 8
     - 2 x ``fakeregfile_128x64`` (two banks)
   * - ``u_clear.u_walk.u_buffer`` (FIFO)
     - 32 x 257
     - 6 x ``fakeregfile_32x46``
   * - ``u_cmd.u_fifo`` (FIFO)
     - 64 x 32
     - ``fakeregfile_64x64``
   * - ``u_pkt_join.u_job_fifo`` (FIFO)
     - 64 x 41
     - ``fakeregfile_64x64``

This gives 40 ``fakeram7_64x256``, 62 ``fakeregfile_128x64``, 2
``fakeregfile_64x64`` and 6 ``fakeregfile_32x46``. The other FIFOs of the
design are below 1,024 bits or hold at most 8 words, and stay in flops.

Simulation models
~~~~~~~~~~~~~~~~~

Our own simulation models of the four macros are in ``rtl/common/macros``.
They are written from the pin lists and memory groups of the platform's LIB
files. All have one cycle of read latency, and all outputs change only on a
read. The LIB files do not say what the outputs do in a write cycle or when
a register file reads the word written on the same edge. The models assume
the wrappers' rules (output held, old word returned), and any other macro
used later must be checked against these two rules. A unit testbench runs on
the mapped build when ``-DCZ_ASAP7_MACROS`` and the model files are added to
its Verilator command.

The flow takes the macros from their LIB views as black boxes, and the model
files stay out of its file list. Their local parameters would otherwise reach
the black-box instances and stop Yosys.

Results
-------

Unit runs
~~~~~~~~~

Each row is one run of ``make synth UNIT=<unit>`` on two cores of a shared
machine. The run time covers the whole flow step, from reading the RTL to the
written netlist. Slack is the worst setup slack at the slow corner, TNS is
given with the number of violating endpoints in brackets, and area includes
the macros.

.. list-table::
   :header-rows: 1

   * - Run (``make synth UNIT=...``)
     - Run time
     - Cells
     - Area (um2)
     - Register bits
     - Macros
     - Worst slack (ps)
     - TNS (ps)
   * - ``axi``, rings in flops
     - 12 min
     - 95,743
     - 13,227
     - 14,311
     - none
     - +653.4
     - 0.0 (0)
   * - ``meta``, tag rows
     - 12 min
     - 127,777
     - 25,261
     - 15,907
     - 34 ``fakeregfile_128x64``
     - -2.9
     - -5.3 (2)
   * - ``meta``, tag rows and tag buffer
     - 11 min
     - 130,112
     - 25,584
     - 16,363
     - 34 ``fakeregfile_128x64``
     - +346.9
     - 0.0 (0)
   * - ``axi``, rings in register files
     - 5 min
     - 48,550
     - 7,143
     - 5,211
     - 2 ``fakeregfile_128x64``
     - +668.5
     - 0.0 (0)
   * - ``ds``
     - 5 min
     - 106,776
     - 15,314
     - 17,481
     - none
     - +565.2
     - 0.0 (0)
   * - ``hiz``
     - 2 min
     - 22,922
     - 3,162
     - 3,584
     - none
     - +495.9
     - 0.0 (0)
   * - ``cmd``
     - 2 min
     - 46,959
     - 6,518
     - 8,163
     - none
     - +398.9
     - 0.0 (0)
   * - ``clear``, own decoder
     - 18 min
     - 419,110
     - 61,451
     - 78,989
     - none
     - +121.5
     - 0.0 (0)
   * - ``clear``, decoding in the tile cache
     - 9 min
     - 130,968
     - 18,128
     - 23,351
     - none
     - +121.5
     - 0.0 (0)
   * - ``codec``, encoder
     - 32 min
     - 329,064
     - 46,097
     - 47,125
     - none
     - +964.3
     - 0.0 (0)
   * - ``codec``, decoder
     - 21 min
     - 289,622
     - 43,509
     - 55,723
     - none
     - +910.0
     - 0.0 (0)

The first AXI row is the RTL before its address rings moved to register files,
the second the RTL after.
The first metadata row has the tag rows but not yet the tag input buffer, and
its two failing endpoints are ``evict_ready_o`` and ``widen_ready_o``.
The codec rows are the encoder and the decoder of ``make synth UNIT=codec``,
which runs them in turn. The first clear row includes the clear engine's own
DDPCM decoder, and the second is the RTL in which the clear engine sends its
blocks to the tile cache's decoder instead. These three ran with ``SYN_CORES=1`` on a loaded machine, which
is why their run times are long.

Every unit run meets the clock. The worst paths are listed below. Paths
that start at a port and end at a port have 889 ps for logic under the port
budgets, and most worst paths are of that kind.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path
     - Slack (ps)
   * - ``axi``
     - ``rd_ready_i`` to ``rd_beat_o``, port to port
     - +669
   * - ``axi``, registers
     - head of a write queue through the write guard into a write table entry
     - +900
   * - ``meta``
     - check stage (``u_tag.out_o``) to the pseudo-LRU bits
     - +347
   * - ``ds``
     - ``surface_i`` to ``tc_wr_data_o``, port to port
     - +565
   * - ``ds``, lane loop
     - forward select (``u_fwd.test_fwd_depth_o``) through a lane to its result register
     - +916
   * - ``hiz``
     - ``rsv_ready_i`` to ``lk_ready_o``, port to port
     - +496
   * - ``cmd``
     - ``tile_i`` to ``tile_ready_o``, port to port
     - +399
   * - ``clear``
     - ``surface_i`` to ``mem_rd_req_o``, port to port
     - +122
   * - ``codec``, encoder
     - row and column products of a corner predictor into its residual
       register
     - +964
   * - ``codec``, decoder
     - taken image bits into a row product register
     - +910

The tile cache has no figures yet (see Tile cache below). The ordering
scoreboard and the export stage are given in the next section. Note that
passing unit runs do not show the paths that cross units at the top.
Several ready signals pass
through two or three units without a register (for example the tile cache's
``rd_ready_o`` through ``cz_ds`` into ``cz_pkt_join``, and the tile cache's
``rsv_ready_o`` through ``cz_hiz`` into the metadata cache), and each unit
run only charges them the port budget.

Ordering scoreboard and export stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs used one core (``SYN_CORES=1``). The first ``sb`` row is the RTL
with the scoreboard's free list and ready queue as 256-entry queues in flops,
and the second the RTL with both in register files behind a short queue in
flops (see the scoreboard's microarchitecture note). The export stage
``cz_ds_export`` sits between the scoreboard and ``cz_ds`` at the top level
and is in no other unit run, so it has a unit of its own.

.. list-table::
   :header-rows: 1

   * - Run (``make synth UNIT=...``)
     - Run time
     - Cells
     - Area (um2)
     - Register bits
     - Macros
     - Worst slack (ps)
     - TNS (ps)
   * - ``sb``, tag queues in flops
     - 20 min
     - 176,887
     - 30,318
     - 31,219
     - 20 ``fakeregfile_128x64``
     - +376.2
     - 0.0 (0)
   * - ``sb``, tag queues in register files
     - 17 min
     - 145,285
     - 27,042
     - 25,189
     - 24 ``fakeregfile_128x64``
     - +320.1
     - 0.0 (0)
   * - ``export``
     - 4 min
     - 24,036
     - 3,241
     - 3,290
     - none
     - +694.1
     - 0.0 (0)

Both units meet the clock, and neither needed a timing fix.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path
     - Slack (ps)
   * - ``sb``
     - ``chain_valid_q`` through the release pick, the successor read and the
       successor's visit read into the chain register
     - +320
   * - ``sb``, ports
     - ``surface_i`` to ``in_ready_o``, port to port
     - +376
   * - ``export``
     - ``out_ready_i`` to ``in_ready_o``, port to port
     - +694
   * - ``export``, registers
     - ``in_i`` to the split stage
     - +1,072

The worst ``sb`` path spends about 770 ps on one unbuffered select net with
37 loads, which synthesis leaves to placement. The register bits of the
scoreboard fell by 6,030 and its cells by 31,602. The rest of its register
bits are the entry table, the visit records and the pipeline and queue
registers of packets and quads, whose access needs flops.

Tile cache
~~~~~~~~~~

The slot table was restructured for mapping and timing (see the Reservation
section of the tile cache microarchitecture):

- Every port that names a slot is decoded once into a one-hot vector, and each
  slot computes its next reference count, fill count, dirty bits and marks
  from its own registers and those vectors. No update reads the result of
  another through a 256-way multiplexer.
- The tag compare registers 256 match bits. The next clock takes the hit as
  their OR, the slot number as an OR of the matching indices and the slot's
  stencil bit by AND-OR with the match vector.
- The read port selects one registered readable bit per slot instead of the
  fill count and the gather flag.
- The replacement FIFO sits behind ``cz_ram_1r1w`` (256 x 8), with its head at
  the read data. The second-chance decision reads the head's count from the
  registers, corrected for a release or pin of the head in the same clock.

The behaviour at the ports is unchanged. The unit testbench reports the same
reservation, read, fill, write-back and update counts before and after, and
the top-level rate tests give the same figures (tiles rejected per clock
1.000, fine-tested samples per clock 32.00, ``dr8_miss_stream`` 0.133
packets per clock, ``miss_stream_4x`` 30.09 samples per clock).

Two other structures stopped the unit run before mapping:

- The fill engine's two staging buffers and the write-back engine's two
  encoded image buffers (8,192 bits each) were inferred as memories of 16,384
  bits, above the flow's limit of 4,096. They are written a block or a chunk
  at a time and read by block or by beat, a shape that no macro of the
  platform has, so they stay flops. They are now written through decoded
  enables, and the flow no longer infers a memory.
- Declared as packed arrays and written through dynamic indices, the same
  buffers kept coarse synthesis in its check pass for over 20 minutes before
  we stopped the run. With decoded enables the pass took a few minutes.

The run of ``make synth UNIT=tile`` on this RTL (one core, on a machine
loaded with about 25 runnable jobs) passed the memory check and began
technology mapping after 41 minutes of coarse synthesis. It had not finished
mapping when these notes were written, so the tile cache still has no cell
count, area, register bits or slack, and its paths have not been timed. ABC
maps the modules in name order. In the first eleven minutes it mapped the
decoder (3 minutes), its correction stage (under a minute), the four delay
lines (under a minute together) and the encoder's top (1 minute), and the
first of the encoder's corner predictors took 3 minutes. The tile modules
themselves, ``cz_tile_slots`` among them, come after the codec modules.

Full design
~~~~~~~~~~~

``make synth`` on the full design has not produced a netlist yet, so there is
no chip cell count, area or timing. With hierarchical mapping every module
except ``cz_tile_slots`` was mapped in two runs, one on the RTL of commit
``aa086a8`` and one on the RTL with the changes below. In the second run
coarse synthesis took 23 minutes and ABC mapped all other modules in 35
minutes (63 minutes in the first run, on a busier machine). ABC then works on
``cz_tile_slots`` alone. In the first run it stopped with an error after 40
minutes on it, and the second run was stopped after five minutes on it to
free the machine for the unit runs.

``cz_tile_slots`` reaches ABC as 102,176 gates with 13,199 register outputs,
which become 245,309 AND nodes in 347 levels. We read the depth as coming
from the slot table's next-state logic, in which several ports update the
same 256-entry arrays through dynamic indices one after another in one block
(the fill count, the reference count and the dirty mask), so every later
write reads the result of the earlier ones through a 256-way multiplexer.
Together with the 256-way tag compare and the 257-entry replacement FIFO in
flops, this is the structure that keeps the full run from finishing. A
lighter mapping does not help. We ran the flow's area script (``ABC_AREA``, one choice computation
and one mapping pass) by hand on the same netlist of ``cz_tile_slots``. Its
choice computation alone took 12 minutes, and the mapping pass had not ended
18 minutes later, when we stopped it. The slot table has to be restructured
(per-entry next state from decoded port indices, the replacement FIFO in a
register file), and until then the full design has no netlist. The slot
table has since been restructured (see Tile cache above), and the full
design has not been run again.

Findings
--------

The metadata cache missed the clock at its update and lookup ports. The
ready of these ports went through the tag pipeline's check stage (hit check,
victim choice, allocation), through the stage advance and back to the ports.
A two-entry buffer in flops now sits ahead of the tag read, and the ports are
ready while it has a free entry. This adds one clock of lookup latency and
keeps one lookup and one update per clock. Updates in the buffer count as
pending for the result queue, so the bounds a result shows still cover every
update accepted before it.

The last metadata row shows the unit after this change, with 347 ps of slack
on its worst register path and 646 ps at its outputs.

Register bits
~~~~~~~~~~~~~

Two tables moved from flops into register-file macros. Each was already a
RAM with one read and one write per clock, but of a shape below the 4,096-bit
macro limit, so it had stayed in flops.

.. list-table::
   :header-rows: 1

   * - Table
     - Before
     - After
   * - Metadata tags, two copies
     - 8 RAMs of 128 x 16 in flops (16,384 bits)
     - 2 ``fakeregfile_128x64``, a row per set with the four ways' tags
   * - AXI read address rings
     - 4 RAMs of 64 x 35 in flops (8,960 bits)
     - 2 ``fakeregfile_128x64``, two streams to a macro

The AXI manager went from 14,311 register bits (first ``axi`` row) to
5,211 (second ``axi`` row), and its cells from 95,743 to 48,550. The metadata cache was not run on its own with
the tags in flops. Its eight tag RAMs held 16,384 bits plus 128 bits of output
registers, all of which are now in the two macros, and the unit ends at 16,363
register bits with the 456 bits of the new tag buffer included.

The metadata miss queue stays in flops. Its line data (8 lines of 512 bits,
4,096 bits) is written one 256-bit beat per clock and read as a whole line in
one clock, and its write-back queue holds four lines that are pushed whole
and sent in beats. Neither fits a macro of the platform without leaving most
of its rows unused.

The other units have larger candidates, which we have not changed:

- ``cz_tile_slots``: the 256 slot tags (6,656 bits) are searched by a
  256-way compare, and would fit a RAM only as a set-associative table. The
  replacement FIFO now sits behind ``cz_ram_1r1w`` (256 x 8), which keeps
  its 2,048 bits in flops because they are below the macro limit.
- ``cz_tile_evict``: the staging buffer of a gathered line (8 banks of 1,024
  depth bits and 256 stencil bits) is written by bank and read by beat.
- ``cz_clear_walk``: the 32-beat metadata buffer (``u_buffer``, a ``cz_fifo``
  in flops) is a FIFO and fits a register file.
- ``cz_tile_banks``: the write buffers in front of the banks are searched for
  forwarding every clock and stay in flops.
- ``cz_ds_fwd`` and the HiZ forwarding table are compared in full every
  clock and stay in flops.
