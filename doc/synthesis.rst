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
other modules less than a minute. ``cz_tile_slots`` was the exception until
its slots were split into groups.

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
- whether recovery and removal checks were on (``recovery removal checks
  off``), which the summary repeats,
- per instance of the top module, the worst slack, TNS and number of
  violating endpoints of its registers and ports.

No section cuts a cell or a net, so the summary's figures time every data
pin of the netlist.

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

The synchronized reset drives asynchronous reset pins only. Logic that must
know whether the block is out of reset reads a flag register that the reset
clears and that is set one cycle after the release, so no data pin is
reached from the reset net. OpenSTA does not time through the reset-to-output
arcs of the flops (``sta_preset_clear_arcs_enabled`` keeps its default of
off), so the reset net's delay reaches no data path.

The timing script turns off recovery and removal checks. Before placement
the synchronized reset is one unbuffered net that reaches every flop, so
these checks would only report the missing buffer tree. They are timed again
after placement. This is a setting of the synthesis report and not part of
the SDC, and the summary prints it as ``recovery and removal checks off``.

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
   * - ``u_tile_cache.u_banks.g_bank[0..7].u_bank.u_depth``
     - 64 x 1,024 in four slices
     - 4 x ``fakeram7_64x256``
   * - ``u_tile_cache.u_banks.g_bank[0..7].u_bank.u_sten``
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

Gate-level checks
-----------------

``make gate`` (outside CI) runs two checks on the chip netlist of ``make
synth`` (``build/syn/cz_top_chip.v``) and fails if that netlist is missing.
Both read our own macro models in ``rtl/common/macros``.

- ``make gate-reset`` builds ``dv/gate/tb_gate_reset.sv`` around the netlist
  with Icarus (``iverilog -g2012``) and the platform's cell models, which are
  the five ``*RVT*.v`` files of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``
  (AO, INVBUF, OA, SEQ and SIMPLE) and ``empty.v``. Every flop starts at X.
  The testbench holds every input known and idle, holds ``rst_ni`` low for
  four cycles, releases it and fails if any valid or ready output, ``irq_o``,
  ``qaccept_no``, ``qdeny_o``, ``qactive_o``, ``apb_pready_o`` or
  ``apb_pslverr_o`` is X or Z in any of the 32 cycles after the release.
- ``make gate-smoke`` builds ``tb_top`` with the netlist in place of the
  RTL, with Verilator (C++ at ``-O1``, ``--x-assign unique --x-initial
  unique``, flops started at random values), and runs the top-level test
  ``GATE_TEST`` (``smoke`` by default) with its reference model. It uses our
  own cell models, described below, and starts only after ``make
  gate-cells`` has checked them. The build needs ``--timing`` for the
  testbench, whose clock and classes wait on delays and events, while the
  netlist has none. The build fails when the netlist leaves a port of an RTL
  unit open (``PINMISSING``), which is how a netlist older than the RTL
  shows.

The netlist's sequential cells are ``DFFHQx4``, ``DFFASRHQNx1`` and
``ICGx1``. The flow's ``dff.v`` replacement is not used, because it models
none of these three cells.

Two variables take units out, and every run names them in its last line.

- ``GATE_STUB_UNITS`` replaces a unit in ``gate-reset`` by a stand-in that
  ``dv/gate/stub_unit.py`` writes from the unit's netlist. Its valids,
  readies, strobes and bank enables are low, its idle is high and its other
  outputs are X, so the check covers everything else with the unit quiet.
- ``GATE_RTL_UNITS`` takes a unit from the RTL in ``gate-smoke``, with the
  rest of the chip as gates. The checkers that ``dv/tb/tb.f`` binds into the
  RTL of ``sb``, ``tile`` and ``axi`` read struct ports and inner modules
  that a netlist does not have, so a unit taken as gates is built without
  its bound checker. The top-level test and its reference model are the same.

Cell models for Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~

The platform's cell models build flops from UDPs with timing checks and
most cells from several primitives. With them Verilator needed 14 GB for
the top level and the scoreboard (156,035 cells). ``make gate-cells``
therefore writes plain models into ``build/gate/cells`` at build time with
``dv/gate/cell_models.py``, one module for every cell the netlist uses, from
the liberty files the flow reads (the RVT libraries at the slow corner, as
listed by the flow's ``LIB_FILES``). They are not committed, because they are
derived from the PDK.

- A combinational cell is one continuous assignment of its output pin's
  ``function``. The liberty files give the OA, AOI, XOR and XNOR cells as
  sums of products, which read some pins more than once, so the script
  writes every function in a form that reads each pin once where there is
  one (``(A1 | A2) & B`` for ``OA21x2``, ``A ^ ~B`` for ``XNOR2x2``).
  ``MAJx2`` has no such form and keeps its sum of products.
- A flop is an ``always_ff`` on the edge of ``clocked_on`` that loads
  ``next_state``, with ``clear`` and ``preset`` as asynchronous inputs.
  ``DFFASRHQNx1`` has both and gets two ``always`` processes instead. While
  both are held the state takes the value of ``clear_preset_var1``, and the
  second process gives the state the value of the one still held when the
  other is released, as the platform's model does.
- ``ICGx1`` is a latch that is open while ``CLK`` is low and loads
  ``ENA | SE``, taken from its ``statetable``, and ``GCLK`` is ``CLK & IQ``
  from its ``state_function``.

The netlist that Verilator reads is rewritten as well
(``build/gate/smoke_netlist.v``). The script replaces every cell instance by
its model, with the pins replaced by the connected nets and the state named
after the instance. Verilator inlines module instances one at a time, and on
the scoreboard's netlist that step took 490 of the 653 seconds of
verilation. Verilator's memory grows with the nets it declares and the
statements and tokens it reads, so the rewrite also folds the netlist where
that is exact.

- A net that exactly one combinational or data input reads is written into
  that input's expression and is not declared, up to 24 cells deep. A net
  that only copies another net or a flop's state is written as that net.
  Nets read by a clock, reset or latch pin, port nets and nets read by unit
  or macro instances stay declared nets, so every process is still
  sensitive to a net.
- The flops of one cell type on the same clock and reset nets share
  processes of at most 64 flops.
- Only the parentheses that precedence needs are written, and the
  netlist's attributes are left out.

On the whole chip 1,384,145 of the 1,700,673 cell outputs are folded. The
module form of the models is kept for the clock gates of the units taken
from the RTL.

``make gate-cells`` checks every used cell in Icarus against the platform's
model, independently of the design. Each cell's platform model, our module
and a rewritten single instance run side by side. The single instance is a
small netlist of the cell on escaped, indexed nets (as the netlists have
them) joined to the ports by plain assignments, and it goes through the same
rewrite, so its nets are folded as the nets between cells are.

- A combinational cell gets every input combination. All three outputs must
  be equal and known.
- A sequential cell gets 4,000 steps from a fixed seed, each of which flips
  one random input, and the outputs are compared after every step. It passes
  only if every pair of input values and flipped input occurred and its
  output changed.

A cell fails on any mismatch, and a cell with no result fails as well, so
``gate-smoke`` does not start. Only the values 0 and 1 are compared. The
models need no X behavior in Verilator, which has none, and the check from
X stays with ``gate-reset`` and the platform's models. To see that the
comparison can fail we ran it on altered copies of the models written for
the whole chip, and once with a copy of the script.

.. list-table::
   :header-rows: 1

   * - Altered copy
     - Result
   * - ``AO21x1`` module with an OR in place of its AND
     - failed 2 of 8 combinations
   * - ``ICGx1`` module with its latch open while ``CLK`` is high
     - 587 mismatches
   * - ``DFFASRHQNx1`` module without its second process
     - 497 mismatches
   * - rewritten ``XOR2x2`` instance with its output inverted
     - failed 4 of 4 combinations
   * - rewritten ``DFFASRHQNx1`` instance without its second process
     - 497 mismatches
   * - rewritten ``OA21x2`` instance without its parentheses
     - failed 2 of 8 combinations
   * - rewritten ``XNOR2x2`` instance written as an XOR
     - failed 4 of 4 combinations
   * - the script writing no parentheses at all, on the 64 cells of the
       build with ``hiz`` as gates
     - 11 of 64 cells failed

The folding between cells was also checked by simulation. We built the
``hiz`` netlist rewritten one statement per cell (the previous rewrite) and
rewritten as above side by side in Verilator (flops started at 0), held
reset for four cycles and drove random inputs for 20,000 cycles. Every
output agreed in every cycle, and so did those of the scoreboard's netlist
in the same run. With one term of an output flop's folded input inverted in
the second copy, ``rsv_o`` differed first in cycle 5. A first altered copy,
with a term of a FIFO storage flop's input changed, was not caught in the
20,000 cycles, so the random run samples the folding and does not prove it.

Verilator time and memory
~~~~~~~~~~~~~~~~~~~~~~~~~

We measured where Verilator's memory goes on single units' netlists of the
current chip netlist, each verilated on its own with ``verilator --cc
--stats`` and the Verilator flags of ``gate-smoke``. Memory is the peak
resident size. With one statement per cell, the scoreboard's netlist held
0.71 GB once it was read, of a 1.09 GB peak, and linking, scoping and the
DFG passes took most of the rest. Heaptrack on the ``hiz`` netlist showed
one 48-byte allocation for about every token read and 160 to 184 bytes for
every syntax-tree node, and the linking and scoping passes grow with the
declared nets. We therefore cut the declared nets, the processes and the
tokens, one step at a time. The intermediate steps were tried with scripts
on the rewritten netlist, which were not kept, and the last row is
``cell_models.py``.

.. list-table::
   :header-rows: 1

   * - Scoreboard netlist (143,788 cells)
     - Verilator
     - Read only (``--debug-exit-parse``)
   * - one statement per cell
     - 110 s, 1.09 GB
     - 0.71 GB
   * - the same with ``-fno-dfg``
     - 102 s, 1.06 GB
     -
   * - the same with ``-O0``
     - 85 s, 1.34 GB
     -
   * - attributes left out
     -
     - 0.70 GB
   * - escaped names replaced by short ones
     -
     - 0.68 GB
   * - single-reader nets and copies folded
     - 82 s, 0.79 GB
     - 0.55 GB
   * - folded, and all flops on a clock in one process
     - 70 s, 1.21 GB
     - 0.48 GB
   * - folded, processes of 1,024 flops
     - 73 s, 0.91 GB
     -
   * - folded, processes of 64 flops (16 flops gave the same)
     - 68 s, 0.71 GB
     -
   * - ``cell_models.py``, also with read-once functions and no
       unneeded parentheses
     - 44 s, 0.56 GB
     - 0.32 GB

One process for all flops on a clock made Verilator's expand step grow by
0.49 GB, which processes of 64 flops avoid. On the ``hiz`` netlist (23,253
cells) the cells as module instances took 21 s at 0.38 GB, 23 s at 0.49 GB
with Verilator's ``no_inline_module`` metacomment in every cell model and
the same 0.38 GB with ``--inline-mult 1``. One statement per cell took 11 s
at 0.18 GB and ``cell_models.py`` 4.6 s at 0.10 GB. The tile cache's bank
module (183,688 cells with its RAM wrappers) took 102 s at 0.73 GB, or
3.9 kB per cell.

In ``gate-smoke`` the testbench and the units taken from the RTL are built
as well. The first two rows ran the Verilator command of ``gate-smoke`` with
``--stats`` added, and the last is ``make gate-smoke``, whose figures for one
statement per cell are those of its earlier run.

.. list-table::
   :header-rows: 1

   * - ``GATE_RTL_UNITS``
     - Cells as gates
     - One statement per cell
     - ``cell_models.py``
   * - all nine units
     - 11,306
     - 40 s, 0.46 GB
     - 37 s, 0.43 GB
   * - every unit but ``sb``
     - 155,094
     - 146 s, 1.55 GB
     - 99 s, 0.83 GB
   * - ``tile``
     - 617,601
     - 13.3 min, 4.9 GB
     - 4.5 min, 2.28 GB

The build with every unit but ``sb`` reached 0.93 GB with ``-fno-dfg``, so
the DFG passes stay on. With ``--hierarchical`` and a ``hier_block``
metacomment in the netlist's ``cz_sb`` module, Verilator stopped with
"Unsupported: --lib-create with --timing and delays", because each block is
built as a library with the testbench's options. Its first run, which reads
and links the whole design, peaked at 0.61 GB before that. Verilator gives
every block's run all the source files, so each of them reads the whole
netlist again, and hierarchical verilation cannot bring the peak below that
of reading it.

The C++ compile of the build with every unit but ``sb`` (``make -f
Vtb_top.mk -j 2 OPT_FAST=-O1 OPT_SLOW=-O0``) took 813 s of processor time at
0.60 GB with Verilator's default functions, and 649 s at 0.43 GB with
``--output-split-cfuncs 1000``, which ``gate-smoke`` now passes. The two
compiles overlapped for part of the time, so their wall times (7.4 and 6.0
minutes) compare less well. Both binaries passed ``smoke`` in 0.48 s. On
the ``tile`` build the compile took 1,677 s at 0.97 GB with the default
functions and 1,146 s at 0.70 GB with the smaller ones, in runs at
different loads. ``--output-split`` stays at its default.

Taking the scoreboard from its netlist instead of its RTL added 2.8 kB per
cell with ``cell_models.py``, against 7.5 kB with one statement per cell.
Between the builds with every unit but ``sb`` and with ``tile`` the peak
grew by 1.45 GB for 462,507 cells, or 3.1 kB per cell.

Runs
~~~~

The last runs gave these results. The current chip netlist is that of
``make synth`` (1,700,789 cells) on the RTL before three later changes: the
scoreboard table's link write, the tile cache bank as its own module and
the tag pipeline's victim choice. These checks were not run again after
them. The previous netlist (1,714,215
cells) was built from the RTL before its last two changes, and a
gate-level build reads it only with that RTL, because the current RTL has
ports that its top level does not connect. The 393,000-cell build used the
rewrite with one statement per cell.

.. list-table::
   :header-rows: 1

   * - Command
     - Netlist and gates
     - Result
     - Build, run
   * - ``make gate-cells``
     - current, whole chip, 76 cell types in 1,700,673 instances
     - all 76 models match the platform's models
     - 1.8 min, 0.47 GB
   * - ``make gate-smoke GATE_BUILD_JOBS=4``
     - current, whole chip, 1,700,673 cells
     - ``smoke`` passed, 3 checks, 4,367 cycles
     - Verilator 19.6 min, 6.24 GB; C++ 39.3 min (four jobs), 3.86 GB;
       run 11.3 s
   * - ``make gate-smoke GATE_RTL_UNITS=tile``
     - current, top level and every unit but the tile cache, 617,669 cells
     - ``smoke`` passed, 3 checks, 4,367 cycles
     - Verilator 4.5 min, 2.28 GB; C++ 9.6 min (1,146 s processor time,
       two jobs), 0.70 GB; run 0.8 s
   * - ``make gate-smoke GATE_RTL_UNITS="tile clear meta"``, with the RTL
       of the previous netlist
     - previous, top level, ``sb``, ``ds``, ``axi``, ``cmd``, ``hiz`` and
       ``export``, about 393,000 cells
     - ``smoke`` passed, 3 checks, 4,267 cycles
     - Verilator 16.5 min, 3.3 GB; C++ by hand, 19.5 min (1,788 s
       processor time, two jobs), 0.93 GB; run 1.3 s
   * - ``make gate-reset``
     - current, whole chip, platform's models
     - passed, no X on any control output in 32 cycles
     - iverilog 2.9 min, 18.2 GB; vvp 2.1 min, 6.5 GB
   * - ``make gate-reset``
     - previous, whole chip, platform's models
     - passed, no X on any control output in 32 cycles
     - iverilog 3 min, 18.3 GB; vvp 2.5 min, 6.6 GB
   * - ``make gate-reset GATE_STUB_UNITS=tile``
     - previous, 617,579 cells, tile cache as stand-in
     - passed
     - iverilog 1.3 min, 6.6 GB; vvp 1 min, 2.4 GB

The ``gate-smoke`` builds ran on a machine shared with layout runs and
loaded to about ten jobs on eight cores, so their times are long. The
whole-chip build ran beside the CI script and two layout runs. Its
Verilator peak of 6.24 GB is 3.7 kB per gate cell, within the 5.7 to
6.5 GB estimated from the ``tile`` build and the bank module. The
393,000-cell build ran with ``--build-jobs 2``, which puts the generated C++
into two files. We stopped its compile after 11 minutes at 2.5 GB, compiled
the generated files one by one with ``make -f Vtb_top.mk -j 2 OPT_FAST=-O1
OPT_SLOW=-O0`` and ran the test with the plusargs of ``gate-smoke``.
``gate-smoke`` now compiles file by file after Verilator has exited.

After the release the control outputs of both netlists read ``axi_r_ready_o``,
``axi_b_ready_o``, ``sh_ret_ready_o``, ``qaccept_no`` and ``apb_pready_o``
high and the others low. To see that the reset check can fail we ran it
once on a copy of the tile stand-in with ``idle_o`` X, and ``qactive_o`` was
X from the fourth cycle after the release on (29 of 32 cycles failed).

What was not run
~~~~~~~~~~~~~~~~

- ``gate-smoke`` on a netlist with a planted fault, so the test's
  sensitivity on gates rests on the cell comparison and on the RTL
  mutation runs.

Results
-------

Chip run
~~~~~~~~

One run of ``make synth SYN_JOBS=2 SYN_CORES=1`` on this RTL, on a machine
shared with tests, simulations and layout runs, took 110 minutes from the first
unit to the top's netlist and 116 minutes with the joined netlist and its
timing report. The tile cache's unit run (107 minutes, of which Yosys took
105) was the longest part, and the other eight units ran beside it. The
largest process of the run held 5.4 GB, and the largest Yosys process 2.8 GB
(the tile cache).

.. list-table::
   :header-rows: 1

   * - Figure (``make synth``)
     - Chip
   * - Cells
     - 1,700,789
   * - Area (um2, macros included)
     - 304,786
   * - Register bits
     - 222,133
   * - Macros
     - 40 ``fakeram7_64x256``, 66 ``fakeregfile_128x64``, 8 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``
   * - Worst setup slack, slow corner
     - +90.5 ps
   * - TNS (violating endpoints)
     - 0.0 ps (0)
   * - Worst hold slack
     - +49.8 ps
   * - Recovery and removal checks
     - off before placement

Per instance of ``cz_top``, the slack is that of the instance's registers
and outputs in the chip run.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Register bits
     - Macros
     - Worst slack (ps)
     - Violating endpoints
   * - top level
     - 137
     - 11
     - 1
     - 0
     - +90.5
     - 0
   * - ``u_axi_mst``
     - 48,500
     - 7,138
     - 5,211
     - 2
     - +827.9
     - 0
   * - ``u_clear``
     - 95,528
     - 13,537
     - 16,169
     - 6
     - +765.6
     - 0
   * - ``u_cmd``
     - 36,745
     - 5,337
     - 6,258
     - 1
     - +942.4
     - 0
   * - ``u_ds``
     - 104,600
     - 15,105
     - 17,488
     - 0
     - +302.5
     - 0
   * - ``u_ds_export``
     - 24,036
     - 3,241
     - 3,290
     - 0
     - +1024.0
     - 0
   * - ``u_hiz``
     - 23,253
     - 3,231
     - 3,632
     - 0
     - +379.3
     - 0
   * - ``u_meta_cache``
     - 129,888
     - 25,695
     - 16,612
     - 34
     - +314.7
     - 0
   * - ``u_pkt_join``
     - 10,968
     - 1,908
     - 2,444
     - 1
     - +1174.6
     - 0
   * - ``u_pwr``
     - 205
     - 28
     - 32
     - 0
     - +877.1
     - 0
   * - ``u_reset_sync``
     - 6
     - 1
     - 2
     - 0
     - +2092.8
     - 0
   * - ``u_sb``
     - 143,812
     - 26,897
     - 25,193
     - 24
     - +676.3
     - 0
   * - ``u_tile_cache``
     - 1,083,120
     - 202,658
     - 125,801
     - 48
     - +309.6
     - 0

The chip meets the 2,222 ps clock with every data pin timed. The worst path
runs from the fill engine's clear pointer (``u_tile_cache/u_fill/clr_ptr_q``)
through the bank enables and the APB read multiplexer to ``apb_prdata_o[3]``
(+90.5 ps). The next endpoints are the other bits of ``apb_prdata_o``
(+91.5 to +198.0 ps) and the depth stage's lane stencil registers
(``u_ds/g_lane[*].u_lane/stencil_o``, +302.5 ps), which are also the worst
register endpoints. Their paths start at ``test_fwd_depth_o`` of
``u_ds/u_fwd``, whose inverter drives 152 loads (778.6 ps of the path).

The synchronized reset drives reset pins only, so its unbuffered net (one
driver for every flop of the chip) reaches no data path. In the run before
this change the port gating, the clock-gate enables, ``qactive_o`` and 363
scoreboard registers took the reset as data, and all 385 violating endpoints
(worst -114,324.8 ps) ran through that net. The three flag registers that
replace it are the top level's one register, one of the 32 in ``u_pwr`` and
one of the 25,193 in ``u_sb``. Recovery and removal checks of the reset pins
are left to placement, which buffers the net.

Unit runs
~~~~~~~~~

Each unit run of the chip run above is the same run as ``make synth UNIT=<unit>``
and is timed against the unit's own SDC, so its ports carry the budgets of
the chip's ports. The codec rows are an earlier run of ``make synth
UNIT=codec``, which was not repeated. No codec file has changed since, and
the codec uses none of the package types that the history stamp added. The ``join`` and ``pwr`` rows are ``make synth UNIT=join`` and ``make
synth UNIT=pwr``, run alone on the same RTL for ``make power``. In the chip
run both units are synthesized inside the top's run.

.. list-table::
   :header-rows: 1

   * - Run
     - Run time
     - Cells
     - Area (um2)
     - Register bits
     - Macros
     - Worst slack (ps)
     - TNS (ps)
   * - ``tile``
     - 107 min
     - 1,083,120
     - 202,658
     - 125,801
     - 40 ``fakeram7_64x256``, 6 ``fakeregfile_128x64``, 2 ``fakeregfile_32x46``
     - +141.7
     - 0.0 (0)
   * - ``clear``
     - 2 min
     - 95,528
     - 13,537
     - 16,169
     - 6 ``fakeregfile_32x46``
     - +121.5
     - 0.0 (0)
   * - ``sb``
     - 14 min
     - 143,812
     - 26,897
     - 25,193
     - 24 ``fakeregfile_128x64``
     - +438.0
     - 0.0 (0)
   * - ``meta``
     - 36 min
     - 129,888
     - 25,695
     - 16,612
     - 34 ``fakeregfile_128x64``
     - +386.9
     - 0.0 (0)
   * - ``ds``
     - 5 min
     - 104,600
     - 15,105
     - 17,488
     - none
     - +302.5
     - 0.0 (0)
   * - ``axi``
     - 4 min
     - 48,500
     - 7,138
     - 5,211
     - 2 ``fakeregfile_128x64``
     - +656.7
     - 0.0 (0)
   * - ``cmd``
     - 3 min
     - 36,745
     - 5,337
     - 6,258
     - 1 ``fakeregfile_64x64``
     - +476.3
     - 0.0 (0)
   * - ``hiz``
     - 1 min
     - 23,253
     - 3,231
     - 3,632
     - none
     - +585.1
     - 0.0 (0)
   * - ``export``
     - 2 min
     - 24,036
     - 3,241
     - 3,290
     - none
     - +694.1
     - 0.0 (0)
   * - ``codec``, encoder
     - 29 min
     - 269,272
     - not recorded
     - 20,383
     - none
     - +536.0
     - 0.0 (0)
   * - ``codec``, decoder
     - 19 min
     - 170,882
     - not recorded
     - 22,132
     - none
     - +744.0
     - 0.0 (0)
   * - ``join``
     - 1 min
     - 11,474
     - 1,935
     - 2,444
     - 1 ``fakeregfile_64x64``
     - +1191.9
     - 0.0 (0)
   * - ``pwr``
     - under 1 min
     - 213
     - 29
     - 32
     - none
     - +404.2
     - 0.0 (0)

The tile cache's worst path in its unit run starts at ``surface_i[40]``,
which the SDC gives 666.6 ps of input delay, and runs through the fill
engine's address logic into ``u_fill/mem_rd_req_o[41]`` (+141.7 ps). The
unit run before the lookup limit had its worst path at +47.3 ps.

Register bits before and after
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table compares unit runs of the RTL before and after the changes listed
below it, all with ``make synth UNIT=<unit>``. Both columns were taken before
the state history's lookup limit and the scoreboard's pass limit were added,
so the ``tile``, ``meta``, ``sb`` and ``hiz`` figures after these changes
differ from the table above. The tile
cache had no finished run before, so its row gives the flop bits of a
generic Yosys count (``read_slang``, ``proc``, ``stat``), which counts the
flop-model RAMs as memories and not as flops.

.. list-table::
   :header-rows: 1

   * - Unit (``make synth UNIT=...``)
     - Register bits before
     - Register bits after
     - Cells before
     - Cells after
   * - ``clear``
     - 78,989
     - 16,169
     - 419,110
     - 95,528
   * - ``codec``, encoder
     - 47,125
     - 20,383
     - 329,064
     - 269,272
   * - ``codec``, decoder
     - 55,723
     - 22,132
     - 289,622
     - 170,882
   * - ``tile``
     - 196,061 (generic count)
     - 126,394
     - no finished run
     - 1,096,636
   * - ``cmd``
     - 8,163
     - 6,258
     - 46,959
     - 36,745
   * - ``meta``, ``sb``, ``ds``, ``axi``, ``hiz``, ``export``
     - 16,363, 25,189, 17,481, 5,211, 3,584, 3,290
     - 16,363, 25,189, 17,488, 5,211, 3,584, 3,290
     - 130,112, 145,285, 106,776, 48,550, 22,922, 24,036
     - 129,067, 144,783, 104,600, 48,500, 23,077, 24,036


- The clear engine decodes through the tile cache's decoder
  (``cz_tile_decoder``) instead of holding a decoder of its own, and its
  walk buffer is a FIFO in register files.
- The decoder holds 7 stages instead of 15 and the encoder 4 instead of 8
  (see the codec microarchitecture note).
- The write-back engine keeps its encoded tile images, job bounds and history
  indices in register files, and the slot table is split into eight groups of
  32 slots, each a module of its own, so that it maps in minutes.
- The command FIFO and the packet join's job FIFO keep their words in
  register files.

Some tables stay in flops because their access needs it, and one change was
measured and not taken:

- The metadata miss queue's line data (8 lines of 512 bits) and write-back
  lines (4 lines) were moved behind ``cz_ram_1r1w`` on a side branch. The
  arrays hold 8 or 4 words, too shallow for the 16-word minimum of the
  register-file tiling, so they stayed flops, and the RAM's read register
  added 1,013 register bits to the unit (``make synth UNIT=meta``, 17,376
  against 16,363). The change was not merged.
- The metadata cache's slot queue compares every queued update's tile index
  every clock, and its result queue patches every waiting result in parallel.
- ``cz_ds_fwd`` compares its five addresses every clock and keeps a 5 x 1,280
  bit delay line of data, shallower than any register file.
- The slot table's 256 tags are searched by a 256-way compare.
- The tile banks' write buffers are searched for forwarding every clock, and
  the write-back engine's stencil buffers are written by bank and read by
  beat; a 2,048-bit RAM read register would add more flops than it saves.

Findings
~~~~~~~~

The metadata cache missed the clock at its update and lookup ports, whose
ready went through the tag pipeline's check stage and back. A two-entry
buffer in flops now sits ahead of the tag read, and the ports are ready while
it has a free entry. This adds one clock of lookup latency and keeps one
lookup and one update per clock.

The tile cache's write-back requests missed the clock in the unit run by
35.5 ps on a path from ``surface_i`` (the surface's sample mode) through the
burst count and address into the request register. The write-back engine now
takes the mode and the two bases from a registered copy. The surface changes
only after SET_DEPTH_SURFACE has flushed and invalidated the cache, and the
assertion ``surface_copy_current`` checks that the copy equals the port
whenever a job is offered or held.



Layout
------

The layout runs take units of the design through the stock OpenROAD flow on
ASAP7, from the synthesized netlist to a routed layout. A unit below about
40,000 cells is laid out whole. Every run reads ``syn/config.mk``, the same
configuration that ``make synth`` uses, so synthesis inside a layout run is a
unit run of ``make synth`` (slang front end, ``-noabc``, hierarchical, WC
mapping, the fakeram7 and fakeregfile macros). The SDC is
``syn/constraints.sdc`` with the unit as the current design and the unit's
reset timed as described below.

Running make pnr
~~~~~~~~~~~~~~~~

``make pnr RUN=<run>`` runs one row of the table below into
``build/pnr/<run>`` (``PNR_WORK``) on four cores (``PNR_CORES``), and
``make pnr`` runs every row in turn. A run has three steps:

- The flow runs to its ``finish`` target, with the unit's top module, core
  utilization and placement density from the table.
- ``syn/pnr_timing.tcl`` loads the final layout with its extracted
  parasitics and writes ``6_final_corners.rpt``. It counts signal nets with
  two or more pins and no wire, and sorts the worst path of every endpoint
  by its check (setup, hold, recovery, removal) and corner. It also prints
  the port clock from the final SDC and the registers' clock arrival range
  at each corner. The worst paths of each check follow.
- ``syn/pnr_check.py`` prints the run's table and fails on an unrouted net, a
  router DRC violation (the route metrics and ``5_route_drc.rpt``), a
  negative slack of any check at WC or BC, a corner without recovery and
  removal checks where the netlist has reset pins, a report without the
  port clock and the registers' arrival ranges, and any report, metric or
  line it cannot read.

Per-run settings sit in the Makefile (``PNR_TOP_<run>``, ``PNR_UTIL_<run>``,
``PNR_DENSITY_<run>``, ``PNR_PARAMS_<run>`` for top parameters, and
``PNR_HOLD_BUFFERS_<run>`` and ``PNR_HOLD_MARGIN_<run>`` for hold repair),
and the configuration maps them to the flow's ``CORE_UTILIZATION``,
``PLACE_DENSITY_LB_ADDON``, ``VERILOG_TOP_PARAMS``, the buffer limit of
``repair_timing`` and ``HOLD_SLACK_MARGIN``. Everything else is the flow's
default for the platform (routing layers M2 to M7, timing repair to 100
percent of TNS, hold repair after CTS and after global routing, OpenRCX
extraction for the final timing), except for the port clock and the CTS
option below.

Reset timing
~~~~~~~~~~~~

In the chip, ``rst_ni`` of every unit is the output of ``cz_reset_sync``,
so a unit's reset is a register output and not an asynchronous pin. The
layout SDC therefore drops the chip's false path on ``rst_ni`` and gives the
port the delay of the synchronizer's last flop (``DFFASRHQNx1``) and its
output AND gate, 150 ps maximum (SS) and 30 ps minimum (FF). The flow's
repair_design and CTS steps then buffer the reset net like any other high
fanout net. Recovery and removal checks are enabled in OpenSTA
(``sta_recovery_removal_checks_enabled``) by ``syn/pnr_platform.tcl``, which
the flow sources wherever it loads the design, so timing repair sees them
too. The check script fails a run whose corner report has no recovery or no
removal endpoints, unless the layout has no asynchronous reset or set pin.

Some modules have no reset at all, for example a sample lane of the depth
stage (``cz_ds_lane``). The check
script counts the connected asynchronous pins in the final netlist
(``6_final.v``), taking the pins of each cell from the ``clear`` and
``preset`` functions of the liberty files that the flow read. With a count of
zero it prints ``none, asynchronous reset pins 0`` in place of the recovery
and removal figures. A layout with such pins must still have recovery and
removal endpoints at both corners, and a layout without them must have none.
The run fails if the netlist is missing or holds a cell that no liberty file
describes, and the recovery and removal checks must be enabled in either
case.

Port clock
~~~~~~~~~~

A register of a neighbouring block that launches an input or captures an
output sits on the chip's clock tree, as ours do. The port delays therefore
count from ``clk_port``, a clock of the same period as ``clk_i``, and keep
the budgets of synthesis (30 percent of the cycle for the maximum and 5
percent for the minimum). In synthesis and in the layout flow up to CTS,
``clk_port`` is a virtual clock and both clocks are ideal, so it times the
ports exactly as ``clk_i`` did. Once CTS has built the tree and before its
timing repair, ``syn/pnr_platform.tcl`` reads the clock arrival at every
register of the run at both corners and then

- redefines ``clk_port`` as a clock generated from ``clk_i`` at the clock
  pin of the register that the tree reaches last at WC, so that it arrives
  with the tree's insertion delay,
- sets the uncertainty between ``clk_port`` and ``clk_i``, both ways, to
  the larger of the two corners' skews over the registers (latest less
  earliest arrival).

A neighbour's register can sit anywhere between the earliest and the latest
register, and the uncertainty covers that range on either side of the last
one. Macro clock pins are left out of both figures, because CTS balances
them against the macro's own insertion delay (on ``tile_bank`` the SRAM
clock pins were reached between 414 and 715 ps at WC with the flow's
insertion delay handling). The flow writes the clock into the SDC of the
CTS step, so hold repair after CTS and after global routing and the final
timing all read the same one, and the corner report prints it beside the
registers' arrival range at each corner of the finished tree. The reset
input is timed from ``clk_port`` as well, because the chip's reset
synchronizer sits on the same tree. CTS refuses a generated clock that
overlaps the tree's own, so the clock is generated only after CTS. The
register whose clock pin defines ``clk_port`` is clocked by ``clk_port``
itself, so that register's own paths to and from the rest carry the
uncertainty too.

The clock was generated at a register so that each corner would see its own
insertion delay, which a virtual clock with a set latency cannot give: one
SDC serves both corners, and the tree at BC is about 40 percent faster than
at WC. The corner reports of the finished runs show that OpenSTA does not
do this either. It takes the generated clock's early latency from BC and its
late latency from WC in both corners (on ``join`` the port clock's network
delay is 109.4 ps in a hold path at WC and 206.3 ps in a setup path at BC,
the latest register's arrival at BC and at WC). The port clock therefore
acts as a virtual clock whose early and late latencies are the last
register's arrival at BC and at WC. That is safe in every check and
pessimistic by the difference between the corners (about 100 ps on
``join``) in four of them: hold of an input and setup of an output at WC,
and setup of an input and hold of an output at BC. The uncertainty adds one
skew of pessimism to setup of an input and hold of an output. Exact figures
need the port clock's latency per corner, which in OpenSTA needs one mode
per corner, and the flow defines its corners in one mode.

The pessimism grows with the die. On ``sb_lookup`` (10 percent utilization)
the registers were reached over 211.2 ps, and an output driven straight by
a register missed hold at BC by 382.0 ps after CTS, because its required
time counted the port clock's WC latency and the whole skew as
uncertainty. We propose two changes, which would have every run laid out
again: an uncertainty of its own per direction (setup 0 and hold the skew at
an input, setup the skew and hold 0 at an output), and a latency per corner,
either from one OpenSTA mode per corner or from a virtual clock per corner
with that corner's measured latency.

The runs before this change took the port delays from the ideal edge of
``clk_i``, so every input that reaches a register through little logic
missed hold by about the tree's latency less the 111.1 ps minimum delay.
``join``, ``export`` and ``axi`` then needed hold repair of up to 80 percent
of their instances. On ``join`` after placement, CTS with the port clock
(uncertainty 18.5 ps) found 18 endpoints with hold violations and inserted
3 hold buffers at the flow's 20 percent limit and no margin. Its last run
before the change, with a margin of 20 ps, had inserted 5,390.

Macro clock pins
~~~~~~~~~~~~~~~~

CTS builds one tree for the macros' clock pins and one for the registers
and balances the two. With the flow's handling of macro insertion delay,
the first run of ``tile_bank`` reached its five SRAM clock pins at up to
715 ps at WC, about 220 ps after its registers (435.6 to 495.1 ps), and
hold repair stopped at its buffer limit with the SRAMs' data inputs up to
259 ps short. The macros' liberty arcs count from the clock pin itself, so
``syn/config.mk`` passes ``-no_insertion_delay`` to CTS
(``CTS_ARGS``, otherwise the flow's own arguments), which balances the
macro pins as plain sinks. In a CTS run of the same placement with the
option, the SRAM clock pins were reached at up to 460 ps and the registers
at 393.9 to 453.6 ps.

As plain sinks, the register files' clock pins (25 fF each in their
liberty, against under 1 fF for a flop) are left out of the tree's leaf
clusters and hang on its last level. In ``sb_release``, whose 20
``fakeregfile_128x64`` sit along the die edge, one last-level buffer drove
the clock pins of four register files 67 to 104 um away with no other
load, and at BC they were reached at 509.8 to 598.1 ps while the registers
were reached at 203.1 to 278.3 ps. A run with ``PNR_MACRO_TREE_<run>`` set
passes ``-macro_clustering_size 2 -macro_clustering_max_diameter 10`` to
CTS in place of ``-no_insertion_delay``, so the macros get a tree of their
own in clusters of at most two pins, balanced with the registers' tree. In
a CTS run of the same placement this put a leaf buffer beside 19 of the 20
register files, and at BC their clock pins were reached at 195.9 to
300.8 ps and the registers at 231.3 to 274.8 ps. Only ``sb_release`` sets
it so far.

We ran CTS alone with the option on the placements of other rows, without a
layout. It moved the register file pins of ``join`` into its registers'
range and cut its port clock uncertainty from 45.3 to 19.2 ps. ``pwr``
changed little, because its eight clock gates join the macro tree, and
``clear_mul``, which has neither macros nor clock gates, got the same tree.
In ``tile_bank`` the SRAM pins were reached at 367.4 to 409.4 ps at WC,
against 398.6 to 507.1 ps for the registers, so no longer after them. We propose the option for every
run. The rows with macros or clock gates (``join``, ``pwr``,
``clear_walk``, ``meta_tag``, ``axi``, ``sb_table``, ``cmd`` and
``tile_bank``) would then be laid out again.

Hold repair
~~~~~~~~~~~

Two settings give hold repair more room:

- ``PNR_HOLD_BUFFERS_<run>`` is the largest number of buffers that one hold
  repair may add, in percent of the instances (``-max_buffer_percent`` of
  ``repair_timing``, 20 by default). The flow has no variable for it, so
  ``syn/pnr_platform.tcl`` wraps the flow's ``repair_timing_helper`` to pass
  it on.
- ``PNR_HOLD_MARGIN_<run>`` is the slack in ps that hold repair aims at
  (``HOLD_SLACK_MARGIN``, 0 by default). Repair after CTS and after global
  routing works on estimated wires, and the extracted wires of the final
  layout can take some of that slack back. The check still fails any slack
  below zero.

Every run takes the 20 percent limit. Four rows have a margin, each after a
run that missed without one:

- ``join``, 20 ps. Its job FIFO's register file pins lost up to 14.6 ps of
  hold slack at BC from the global routing database to the final layout in
  an earlier run, which left the register file's address and write data
  pins short by up to 5.7 ps.
- ``ds_count``, 10 ps. It missed hold at BC by 2.4 ps at the register that
  defines the port clock, whose paths from the other registers carry the
  port clock's uncertainty.
- ``clear_walk``, 20 ps. In its first run the outputs missed hold at BC by
  up to 4.9 ps (13 endpoints) in the final layout. The check at an output
  counts the port clock's late latency from WC and its uncertainty.
- ``sb_release``, 30 ps. Its second run lost 21.4 ps of hold at WC at
  register file inputs from CTS to global routing.

Runs
~~~~

.. list-table::
   :header-rows: 1

   * - Run (``make pnr RUN=...``)
     - Top module
     - Cells in synthesis
     - Parameters
     - Core utilization
     - Hold buffer limit and margin
   * - ``hiz``
     - ``cz_hiz``
     - 23,253
     - defaults
     - 45 percent
     - 20 percent, 0 ps
   * - ``export``
     - ``cz_ds_export``
     - 24,036
     - defaults
     - 25 percent
     - 20 percent, 0 ps
   * - ``cmd``
     - ``cz_cmd``
     - 36,745
     - defaults
     - 45 percent
     - 20 percent, 0 ps
   * - ``axi``
     - ``cz_axi_mst``
     - 48,500
     - defaults
     - 45 percent
     - 20 percent, 0 ps
   * - ``join``
     - ``cz_pkt_join``
     - 11,474
     - defaults
     - 45 percent
     - 20 percent, 20 ps
   * - ``pwr``
     - ``cz_pwr``
     - 211
     - defaults
     - 45 percent
     - 20 percent, 0 ps

The export unit has 4,224 ports. At 45 percent its die edge had 3,556 pin
positions, so pin placement stopped, and at 25 percent the edge is about a
third longer.

Every run in this table is a whole unit at its shipped parameters, so a run
leaves out only the rest of the chip: the wires between units, the reset
synchronizer and its buffer tree up to the unit's pin, and the clock tree
above the unit. A unit's ports keep the chip's port budgets. The tile cache
(1.1 M cells), the clear engine, the scoreboard, the metadata cache, the
depth stage and the codecs (96,000 to 270,000 cells) are laid out only in
pieces, described under "Reduced and submodule runs" below.

Layout results
~~~~~~~~~~~~~~

The runs of this section are on the constraints and flow settings above:
the port clock that CTS generates at the tree's last register, macro clock
pins balanced as plain sinks except in ``sb_release``, whose macros get a
tree of their own (``PNR_MACRO_TREE_sb_release``), and hold repair at the
flow's 20 percent buffer limit, with the margins listed under "Hold
repair". The figures are those printed by ``syn/pnr_check.py`` for each
run that reached a routed layout and passed its check. Slacks are the worst
slack and the total negative slack over all endpoints of the check at the
corner, from the final layout with extracted parasitics. The registers'
arrival range is that of the finished tree. Run time is the sum of the
flow's steps and peak memory the largest step. Up to eight runs shared the
machine's 8 cores, and runs were stopped for memory for a while, so the run
times are only a rough guide.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``join``
     - ``pwr``
     - ``dec``
     - ``enc``
     - ``ds_lane``
     - ``ds_fwd``
     - ``ds_count``
   * - Standard cells after layout
     - 14,139
     - 344
     - 40,634
     - 36,478
     - 1,197
     - 37,836
     - 3,341
   * - Cell area (um2)
     - 2,140
     - 35
     - 5,544
     - 4,565
     - 126
     - 5,766
     - 385
   * - Utilization
     - 49.9 percent
     - 56.7 percent
     - 45.2 percent
     - 45.9 percent
     - 52.6 percent
     - 38.1 percent
     - 53.6 percent
   * - Macros
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Asynchronous reset pins
     - 76
     - 64
     - 22
     - 18
     - 0
     - 36
     - 670
   * - Port clock uncertainty (ps)
     - 45.3
     - 4.4
     - 38.8
     - 36.8
     - 1.4
     - 33.6
     - 5.4
   * - Registers reached at WC (ps)
     - 160.9 to 206.3
     - 93.2 to 99.1
     - 216.9 to 235.8
     - 195.2 to 213.5
     - 83.3 to 85.3
     - 234.3 to 261.9
     - 129.8 to 134.7
   * - Registers reached at BC (ps)
     - 83.7 to 109.4
     - 38.4 to 39.4
     - 121.2 to 133.1
     - 110.9 to 125.0
     - 39.7 to 40.8
     - 130.5 to 149.9
     - 60.3 to 63.8
   * - WC setup WNS and TNS (ps)
     - +528.0, 0.0
     - +322.0, 0.0
     - +488.9, 0.0
     - +759.0, 0.0
     - +460.0, 0.0
     - +166.4, 0.0
     - +737.4, 0.0
   * - WC hold WNS and TNS (ps)
     - +22.3, 0.0
     - +55.3, 0.0
     - +24.2, 0.0
     - +22.9, 0.0
     - +104.9, 0.0
     - +16.0, 0.0
     - +57.2, 0.0
   * - WC recovery WNS and TNS (ps)
     - +1,820.2, 0.0
     - +1,892.1, 0.0
     - +1,803.0, 0.0
     - +1,895.6, 0.0
     - none, asynchronous reset pins 0
     - +1,850.8, 0.0
     - +1,572.9, 0.0
   * - WC removal WNS and TNS (ps)
     - +14.3, 0.0
     - +13.9, 0.0
     - +6.1, 0.0
     - +4.8, 0.0
     - none, asynchronous reset pins 0
     - +12.2, 0.0
     - +28.9, 0.0
   * - BC setup WNS and TNS (ps)
     - +960.8, 0.0
     - +406.7, 0.0
     - +1,055.5, 0.0
     - +1,194.7, 0.0
     - +1,013.4, 0.0
     - +465.5, 0.0
     - +1,107.8, 0.0
   * - BC hold WNS and TNS (ps)
     - +19.5, 0.0
     - +1.9, 0.0
     - +18.0, 0.0
     - +25.6, 0.0
     - +51.8, 0.0
     - +17.5, 0.0
     - +9.1, 0.0
   * - BC recovery WNS and TNS (ps)
     - +1,837.6, 0.0
     - +1,935.7, 0.0
     - +1,827.9, 0.0
     - +1,882.9, 0.0
     - none, asynchronous reset pins 0
     - +1,845.3, 0.0
     - +1,763.9, 0.0
   * - BC removal WNS and TNS (ps)
     - +43.4, 0.0
     - +43.4, 0.0
     - +38.5, 0.0
     - +34.6, 0.0
     - none, asynchronous reset pins 0
     - +46.4, 0.0
     - +60.5, 0.0
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Routed and unrouted nets
     - 14,455 and 0
     - 308 and 0
     - 39,275 and 0
     - 35,294 and 0
     - 1,264 and 0
     - 38,251 and 0
     - 3,163 and 0
   * - Run time (steps)
     - 36 min (19)
     - 2 min (19)
     - 73 min (19)
     - 63 min (19)
     - 3 min (19)
     - 122 min (19)
     - 6 min (19)
   * - Peak memory
     - 4.38 GB
     - 0.99 GB
     - 11.86 GB
     - 10.39 GB
     - 1.20 GB
     - 12.64 GB
     - 1.65 GB
   * - Check
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass

.. list-table::
   :header-rows: 1

   * - Figure
     - ``clear_mul``
     - ``sb_release``
     - ``clear_wr``
     - ``clear_walk``
     - ``tile_group``
     - ``meta_maint``
     - ``tile_hist``
   * - Standard cells after layout
     - 704
     - 25,047
     - 18,446
     - 14,647
     - 14,809
     - 4,032
     - 12,049
   * - Cell area (um2)
     - 77
     - 8,555
     - 2,578
     - 2,506
     - 1,859
     - 313
     - 1,830
   * - Utilization
     - 51.4 percent
     - 48.2 percent
     - 46.9 percent
     - 48.5 percent
     - 46.8 percent
     - 11.0 percent
     - 46.5 percent
   * - Macros
     - 0
     - 20
     - 0
     - 6
     - 0
     - 0
     - 0
   * - Asynchronous reset pins
     - 130
     - 24
     - 48
     - 654
     - 1,484
     - 46
     - 176
   * - Port clock uncertainty (ps)
     - 1.4
     - 61.3
     - 20.9
     - 63.3
     - 17.9
     - 0.8
     - 16.6
   * - Registers reached at WC (ps)
     - 89.5 to 90.9
     - 282.7 to 316.8
     - 174.6 to 188.1
     - 144.6 to 209.1
     - 167.9 to 182.5
     - 52.1 to 53.1
     - 170.7 to 187.7
   * - Registers reached at BC (ps)
     - 41.2 to 42.2
     - 163.3 to 182.1
     - 90.4 to 99.4
     - 77.6 to 110.7
     - 87.3 to 97.1
     - 27.4 to 27.9
     - 88.5 to 98.2
   * - WC setup WNS and TNS (ps)
     - +1,166.4, 0.0
     - +18.9, 0.0
     - +444.0, 0.0
     - +276.6, 0.0
     - +140.0, 0.0
     - +253.4, 0.0
     - +19.7, 0.0
   * - WC hold WNS and TNS (ps)
     - +85.5, 0.0
     - +0.7, 0.0
     - +37.6, 0.0
     - +19.5, 0.0
     - +75.9, 0.0
     - +111.5, 0.0
     - +34.5, 0.0
   * - WC recovery WNS and TNS (ps)
     - +1,872.8, 0.0
     - +1,754.9, 0.0
     - +1,852.2, 0.0
     - +1,424.1, 0.0
     - +1,620.5, 0.0
     - +2,006.9, 0.0
     - +1,778.0, 0.0
   * - WC removal WNS and TNS (ps)
     - +13.0, 0.0
     - +32.5, 0.0
     - +20.9, 0.0
     - +27.2, 0.0
     - +4.6, 0.0
     - +31.8, 0.0
     - +18.8, 0.0
   * - BC setup WNS and TNS (ps)
     - +1,320.9, 0.0
     - +352.3, 0.0
     - +922.6, 0.0
     - +579.1, 0.0
     - +457.9, 0.0
     - +583.1, 0.0
     - +419.6, 0.0
   * - BC hold WNS and TNS (ps)
     - +17.5, 0.0
     - +6.4, 0.0
     - +41.5, 0.0
     - +16.0, 0.0
     - +38.8, 0.0
     - +50.7, 0.0
     - +26.4, 0.0
   * - BC recovery WNS and TNS (ps)
     - +1,942.3, 0.0
     - +1,763.8, 0.0
     - +1,875.4, 0.0
     - +1,629.2, 0.0
     - +1,751.9, 0.0
     - +2,021.8, 0.0
     - +1,844.9, 0.0
   * - BC removal WNS and TNS (ps)
     - +36.4, 0.0
     - +51.3, 0.0
     - +47.3, 0.0
     - +36.4, 0.0
     - +42.2, 0.0
     - +35.3, 0.0
     - +47.1, 0.0
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Routed and unrouted nets
     - 647 and 0
     - 25,210 and 0
     - 18,059 and 0
     - 14,579 and 0
     - 14,163 and 0
     - 5,086 and 0
     - 11,341 and 0
   * - Run time (steps)
     - 3 min (19)
     - 47 min (19)
     - 52 min (19)
     - 81 min (19)
     - 44 min (19)
     - 8 min (19)
     - 27 min (19)
   * - Peak memory
     - 1.12 GB
     - 9.97 GB
     - 5.60 GB
     - 4.65 GB
     - 4.52 GB
     - 2.78 GB
     - 4.31 GB
   * - Check
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass

- ``join``, ``tile_bank`` and the first run of ``meta_tag`` were started
  before the last changes to the port clock and to CTS, which act from the
  CTS step on. Their synthesis, floorplan and placement are from that start,
  and every step from CTS on was run again after the changes.
- ``dec`` ran its CTS step before the last two of those changes. The port
  clock then took the tree's sinks from OpenSTA's clock latency report
  instead of the registers' clock arrivals, and CTS had no
  ``-no_insertion_delay``. ``dec`` has no macro or clock gate, so the report
  lists the same register clock pins and the option has nothing to act on,
  but its CTS step was not run again.
- ``enc`` passed. Its detailed routing was stopped once for time and started
  again from the global routing result, with the same flow and settings.
- ``ds_fwd`` passed at 37,836 cells and 12.64 GB, the largest routing of the
  table so far.
- ``ds_count`` passed at its second run. The first, with no hold margin,
  missed hold at BC by 2.4 ps at the register that defines the port clock,
  whose paths from the other registers carry the port clock's uncertainty.
- ``clear_walk`` (the layer walk with its six ``fakeregfile_32x46``) passed
  at its second run. The first, with no hold margin, met setup at both
  corners (+278.0 ps at WC) and missed hold at BC by up to 4.9 ps at 13
  outputs (``mem_rd_req_o`` among them). The second ran from CTS on with a
  margin of 20 ps, from the synthesis, floorplan and placement of the first.
- ``ds_lane`` has no asynchronous reset pin, so the check prints that count
  in place of the recovery and removal figures.
- ``hiz`` missed removal at WC by 3.3 ps at two asynchronous reset pins
  (TNS -5.3 ps) and passed every other check (WC setup +411.6 ps, WC hold
  +30.3 ps, BC hold +20.6 ps, 24,921 cells, 8.24 GB). The removal check of
  ``rst_ni`` counts the port clock's BC latency at WC and its uncertainty
  (44.1 ps), and hold repair had put three buffers on that path. Its first
  run on the current settings was ended by the kernel for lack of memory in
  detailed routing. For this second run CTS and every later step were run
  again, because the first run's CTS step was older than the last port clock
  change, and its detailed routing was stopped once for memory and started
  again from global routing on six cores. These are its two runs, and the
  miss is listed in the README. A hold repair margin, as ``join`` has, would
  be the next step.
- ``tile_bank`` (one tile cache bank with its five ``fakeram7_64x256``) has
  not passed. Its first run, with the flow's macro insertion delay, stopped
  in CTS at the 20 percent buffer limit with the SRAMs' data inputs up to
  259 ps short of hold. On the current settings, at 35 percent utilization
  hold repair in CTS fixed every hold violation with 3,223 buffers and
  detailed placement then found no site for one of them, a buffer on
  ``rst_ni``. At 30 percent the registers were reached between 360.9 and
  467.3 ps at WC, the uncertainty rose to 106.4 ps, and hold repair stopped
  at the 20 percent limit with 5,565 buffers (worst hold slack -154.4 ps,
  at the output ``gat_rvalid_o``). These are its two runs on the current
  settings, and the miss is listed in the README. The SRAM macro was placed
  and timed through CTS in both, but has no passing layout.
- ``sb_release`` (the scoreboard's release datapath with 20
  ``fakeregfile_128x64``) passed at its third run. The first
  stopped in CTS at the 20 percent buffer limit (4,532 hold buffers, worst
  hold slack -364.7 ps at a register file's write data pin), because the
  register files' clock pins were reached up to 320 ps after the latest
  register at BC (see "Macro clock pins"). The second, with the macro tree
  and no margin, had 143 hold endpoints after CTS (302 buffers) and came
  out of global routing at +16.4 ps of setup and -21.4 ps of hold at WC, at
  register file inputs. Its detailed routing was stopped in the first pass
  at 6.89 GB, to keep the machine's memory for the other runs. The third ran
  from CTS on with the macro tree and a margin of 30 ps, on the same
  placement. After global routing it had no setup or hold violation (worst
  setup slack +17.4 ps at WC, worst hold slack +14.5 ps at BC, at a
  register file's data input), with 1,509 hold buffers from CTS and 753
  from global routing. Its detailed routing was stopped once for time,
  after the first pass, and run again from the global routing result on
  four cores. The final layout has +0.7 ps of hold at WC and +6.4 ps at BC,
  so the extracted wires took most of the margin.
- ``meta_tag`` (the metadata cache's tag pipeline) missed setup in its first
  run at the output ``alloc_o``: 84.8 ps short at WC after CTS and 90.6 ps
  after global routing, at 26 endpoints. The victim choice then ran after
  the choice of the allocating operation, so a 128-way select of the set's
  line state came after the tag compare. The tag pipeline now picks one
  victim per operation from the set's rows, beside the tag compare, and
  selects between the two at the end, with the same registers and the same
  value at every port in every cycle (proved with Yosys ``equiv_simple``
  against the earlier module, 25,085 of 25,085 points). Synthesis of the
  module alone (``make synth-one SYN_TOP=cz_meta_tag``) moved the slack at
  ``alloc_o`` from -7.2 to +420.7 ps. The second run, on that RTL, had no
  setup violation after CTS (2,053 hold buffers) and came out of global
  routing at +1.5 ps of setup at WC at ``alloc_o`` and -0.3 ps of hold at
  BC at the output ``valid_o``. Its detailed routing was stopped once for
  time, after the first pass, and run again from the global routing result
  on four cores. The final layout (33,498 cells, 9.48 GB) misses setup at WC
  by 45.7 ps at 17 endpoints (``alloc_o`` the worst, TNS -607.3 ps) and hold
  at BC by 0.9 ps at 2, and meets every other check. These are its two runs,
  and the miss is listed in the README. The output still leaves a register
  through the tag compare, the victim pick and the final select, so the
  next step is to register the allocation towards the miss queue.
- ``sb_lookup`` (the scoreboard's key lookup, 41,431 cells in synthesis, at
  10 percent utilization for its 8,853 port bits) missed hold in CTS in its
  first run. On the wide die the tree reached the registers over 211.2 ps,
  which became the port clock's uncertainty, and at BC the port clock took
  its late latency from WC (698 ps). Hold repair stopped with 361 buffers
  and -382.0 ps at BC at the output ``early_o``, which a register drives
  straight, and -26.1 ps between two registers. The run was stopped in
  global routing. A neighbour's register on the same tree would see the BC
  latency, so most of the miss is the port clock's pessimism (see "Port
  clock").
- ``axi`` (the whole AXI manager, 48,500 cells in synthesis) came through
  CTS in its third run with 778 hold buffers, where its first run (on the
  earlier constraints) had stopped at the buffer limit with 10,405. Global
  routing had no overflow (28 percent of the routing resource used), where
  the second run had stopped with congestion, and after it 137 more hold buffers left no setup
  or hold violation (worst setup slack +210.9 ps at WC). Its detailed
  routing was stopped in the first pass to keep memory for other runs, so
  it has no result. ``axi_rd`` and ``axi_wr`` are given below.
- ``export`` (``make pnr RUN=export``, 24,036 cells in synthesis, no
  hold margin) finished: 35,330 cells, no router DRC violation or unrouted
  net, 130 minutes and 10.22 GB. It misses hold at WC by 20.7 ps at 98
  endpoints (TNS -515.3 ps) and at BC by 1.1 ps at one, and meets every
  other check (WC setup +397.6 ps, WC removal +12.5 ps, port clock
  uncertainty 87.5 ps). An earlier run on these constraints had come out of
  global routing with +0.2 ps of hold at WC. A hold repair margin, as
  ``join`` has, is the next step.
- ``axi_rd`` (``make pnr RUN=axi_rd``, no hold margin) finished: 19,736
  cells with its two register files, no router DRC violation or unrouted
  net, 134 minutes and 6.80 GB. It misses removal at WC by 2.8 ps at two
  asynchronous reset pins (TNS -4.3 ps) and meets every other check (WC
  setup +75.7 ps, WC hold +3.4 ps, BC hold +3.0 ps). So ``axi_rd`` and
  ``axi_wr`` do not yet stand for ``axi``.
- ``axi_wr``, ``cmd`` and ``sb_table`` came through CTS and global routing
  on the current constraints and were stopped unfinished in detailed
  routing, so they have no result.

Results before the port clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs of this section and of "Reduced and submodule results before the
port clock" took the port delays from the ideal edge of ``clk_i``, with the
flow's handling of macro insertion delay and, for ``join``, ``export`` and
``axi``, a hold repair limit of 80 percent and a margin of 20 ps. They are
kept as a record of those runs and do not stand for the current
constraints. The figures are those printed by ``syn/pnr_check.py`` for each
run that reached a routed layout. Slacks are the worst slack and the total
negative slack over all endpoints of the check at the corner, from the
final layout with extracted parasitics. Run time is the sum of the flow's
steps, and peak memory is the largest step. The machine was shared with
other jobs (a load of 10 to 45 on 8 cores), so the run times are long for
the size of the units.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``hiz``
     - ``pwr``
     - ``join``
     - ``cmd``
     - ``export``
   * - Standard cells after layout
     - 26,034
     - 348
     - 19,357
     - 48,162
     - 35,668
   * - Cell area (um2)
     - 3,467
     - 35
     - 2,523
     - 6,116
     - 4,122
   * - Utilization
     - 48.5 percent
     - 55.9 percent
     - 58.9 percent
     - 51.6 percent
     - 31.9 percent
   * - Macros
     - 0
     - 0
     - 1
     - 1
     - 0
   * - Setup WNS and TNS, WC (ps)
     - +517.2, 0.0
     - +309.2, 0.0
     - +509.5, 0.0
     - +181.6, 0.0
     - +455.4, 0.0
   * - Hold WNS and TNS, WC (ps)
     - +48.1, 0.0
     - +35.3, 0.0
     - +31.2, 0.0
     - +25.0, 0.0
     - +98.5, 0.0
   * - Recovery WNS and TNS, WC (ps)
     - +1,779.4, 0.0
     - +1,968.9, 0.0
     - +1,829.3, 0.0
     - +1,167.8, 0.0
     - +1,860.0, 0.0
   * - Removal WNS and TNS, WC (ps)
     - +101.0, 0.0
     - +20.3, 0.0
     - +105.7, 0.0
     - +189.0, 0.0
     - +201.0, 0.0
   * - Setup WNS and TNS, BC (ps)
     - +708.9, 0.0
     - +381.9, 0.0
     - +997.2, 0.0
     - +539.1, 0.0
     - +684.7, 0.0
   * - Hold WNS and TNS, BC (ps)
     - +44.7, 0.0
     - +28.0, 0.0
     - +9.6, 0.0
     - +0.6, 0.0
     - +45.6, 0.0
   * - Recovery WNS and TNS, BC (ps)
     - +1,945.2, 0.0
     - +2,025.3, 0.0
     - +1,976.6, 0.0
     - +1,653.5, 0.0
     - +1,990.5, 0.0
   * - Removal WNS and TNS, BC (ps)
     - +47.7, 0.0
     - +26.0, 0.0
     - +49.1, 0.0
     - +71.7, 0.0
     - +85.1, 0.0
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Routed and unrouted nets
     - 25,903 and 0
     - 313 and 0
     - 19,677 and 0
     - 46,907 and 0
     - 34,907 and 0
   * - Run time
     - 88 min
     - 2 min
     - 49 min
     - 83 min
     - 116 min
   * - Peak memory
     - 8.01 GB
     - 0.99 GB
     - 5.42 GB
     - 12.73 GB
     - 9.95 GB
   * - Check
     - pass
     - pass
     - pass
     - pass
     - pass

The ``hiz`` column is a run of ``make pnr RUN=hiz`` on the current RTL,
from the tree with the hold repair buffer limit and before the hold margin
setting existed, whose default of 0 ps is the flow's own. An earlier run on
the RTL before the lookup stamp was carried through HiZ also passed (25,775
cells, WC setup +488.5 ps, BC hold +44.6 ps). The ``pwr``
column is a run of ``make pnr RUN=pwr PNR_CORES=2`` on the current RTL, with
the hold repair wrapper passing the default limit of 20 percent. Its
figures differ slightly from an earlier run on the RTL before the
out-of-reset flag (347 cells, WC removal +2.5 ps), and we cannot separate
the effect of that flop from that of the core count. The ``join`` column is
its third run, the first with both hold repair settings of the table.
The ``cmd`` column is its second run, ``make pnr RUN=cmd PNR_CORES=5``
on the current RTL. The first run came through CTS and global routing, and
the kernel stopped its detailed routing for lack of memory at 12.8 GB while
other jobs ran. The second run had the machine to itself during detailed
routing, whose 10,220 violations after the first iteration were down to 0
after the last, and its largest process held 13.3 GB.
The ``export`` column is its third run, at 25 percent utilization with the
hold repair settings of ``join``. Its second run, the first at 25 percent,
placed its 4,224 pins and stopped in CTS at the 20 percent buffer limit
(5,350 hold buffers, worst hold slack -45.5 ps on the output registers
``split_q`` and ``round_d``, which its inputs feed through little logic). The
third run added 8,938 hold buffers in CTS.

The ``join`` run passed at its third attempt. The first run stopped in
CTS. After the clock tree was built, 2,400 endpoints missed hold or removal,
at worst by 173.7 ps on a reset pin of the job FIFO and by about 110 ps at
the register file's write data. Hold repair inserted 2,792 buffers, reached
its buffer limit (``RSZ-0060``) and stopped at a worst hold slack of
-59.2 ps on the output FIFO's data registers, whose write data comes from
``pkt_i`` and the job FIFO's read data. The second run, with a limit of 80
percent, fixed every hold path in CTS with 4,003 buffers and routed without
DRC violations. It missed hold at three pins of the job FIFO's register
file (``fakeregfile_64x64``), whose hold time is 50 ps: write data bit 37
by 0.2 ps at WC, from ``job_i``, and read and write address bit 5 by 5.7
and 2.0 ps at BC, from the FIFO's pointer registers. The third run added
the 20 ps hold margin.

The worst removal paths of every run go through the hold buffers that the
flow put on the reset net. In ``hiz`` the recovery paths arrive about
700 ps after the clock edge at WC (earlier run).

The worst setup path of ``pwr`` is a gated clock. The SDC gives the
``unit_clk_o`` ports the output budget of every port, so the falling edge of
``clk_i`` through the unit's clock gates is timed as data to those ports, and
it meets the budget by 309 ps at WC. In the chip these clocks stay inside.

Runs before the port clock that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``axi`` (``make pnr RUN=axi``) has not passed. The first run stopped in
  CTS at the 20 percent buffer limit (10,405 hold buffers, worst hold slack
  -25.1 ps at the read channel FIFO's registers, which ``rdata`` and the
  other R channel inputs feed directly). The second run, with a limit of 80
  percent and a margin of 20 ps, fixed hold in CTS with 12,724 buffers and
  then stopped in global routing with congestion (``GRT-0116``, 1,180
  overflowing edges on M2 to M7, 33 percent of the routing resource used).
  These are the two attempts of the run, and its miss is listed in the
  README. The next run would lower ``PNR_UTIL_axi`` from 45 percent, so the
  hold buffers get room around the R channel FIFO.
- The runs of pieces of the units above 40,000 cells that did not finish
  or were not run are listed under "Reduced and submodule runs".

Reduced and submodule runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The units above 40,000 cells are laid out at reduced parameters or as one of
their submodules. Routing memory grows quickly with size (7.73 GB for the
23,077 cells of ``hiz``), so the first eight runs were kept below 15,000
cells in synthesis, and every finished run peaked below 5 GB. The later runs
(from ``tile_group`` on) go up to 45,000 cells, so that the long pipelines of
these units are laid out at the chip's widths where they fit. ``tile_bank``
(16,348 cells) is the one run that places ``fakeram7_64x256``. The runs are
rows of the same Makefile table (``PNR_RUNS_REDUCED``), with the same
configuration, SDC and check as the whole units, and ``make pnr`` runs them
after the whole units.

.. list-table::
   :header-rows: 1

   * - Run (``make pnr RUN=...``)
     - Unit
     - Top module
     - Parameters
     - Cells in synthesis
     - Core utilization
   * - ``sb_table``
     - scoreboard
     - ``cz_sb_table``
     - ``NumEntries`` 64 (256 in the chip), others at their defaults
     - 11,451, with 8 ``fakeregfile_32x46``
     - 45 percent
   * - ``meta_maint``
     - metadata cache
     - ``cz_meta_maint``
     - none
     - 2,902
     - 9 percent
   * - ``ds_count``
     - depth stage
     - ``cz_ds_count``
     - none
     - 2,341
     - 45 percent
   * - ``tile_hist``
     - tile cache
     - ``cz_tile_hist``
     - none
     - 11,533
     - 45 percent
   * - ``clear_mul``
     - clear engine
     - ``cz_clear_mul``
     - ``AWidth`` 27, ``BWidth`` 10, ``PWidth`` 27, as instantiated in
       ``cz_clear``
     - 505
     - 45 percent
   * - ``clear_walk``
     - clear engine
     - ``cz_clear_walk``
     - none
     - 12,253, with 6 ``fakeregfile_32x46``
     - 45 percent
   * - ``axi_rd``
     - AXI manager
     - ``cz_axi_rd``
     - none
     - 16,124
     - 35 percent
   * - ``axi_wr``
     - AXI manager
     - ``cz_axi_wr``
     - none
     - 31,922
     - 35 percent
   * - ``tile_group``
     - tile cache
     - ``cz_tile_slot_group``
     - none (32 slots, as in the chip)
     - 13,911
     - 45 percent
   * - ``meta_tag``
     - metadata cache
     - ``cz_meta_tag``
     - none
     - 24,056, with 2 ``fakeregfile_128x64``
     - 45 percent
   * - ``sb_lookup``
     - scoreboard
     - ``cz_sb_lookup``
     - none (256 entries and visit records, as in the chip)
     - 41,431
     - 10 percent
   * - ``sb_release``
     - scoreboard
     - ``cz_sb_release``
     - none (256 tags, as in the chip)
     - 17,955, with 20 ``fakeregfile_128x64``
     - 45 percent
   * - ``enc``
     - codec
     - ``cz_ddpcm_enc``
     - ``Side`` 4, ``Width`` 16, ``UserWidth`` 5 (8, 32 and 5 in the chip)
     - 35,948
     - 45 percent
   * - ``dec``
     - codec
     - ``cz_ddpcm_dec``
     - ``Side`` 4, ``Width`` 32, ``UserWidth`` 12 (8, 32 and 12 in the chip)
     - 41,214
     - 45 percent
   * - ``ds_fwd``
     - depth stage
     - ``cz_ds_fwd``
     - none
     - 33,366
     - 35 percent
   * - ``ds_lane``
     - depth stage
     - ``cz_ds_lane``
     - none
     - 897
     - 45 percent
   * - ``clear_wr``
     - clear engine
     - ``cz_clear_wr``
     - none
     - 17,603
     - 45 percent
   * - ``tile_bank``
     - tile cache
     - ``cz_tile_bank``
     - none
     - 16,348, with 5 ``fakeram7_64x256``
     - 30 percent

The cells of the rows from ``tile_group`` on are the design hierarchy total
of ``synth_stat.txt``, macros included, from the flow's ``synth`` target run
alone with the variables that ``make pnr RUN=<run>`` passes. The macros and
the asynchronous reset pins given below for these rows are counted in the
netlist of the same step (``1_2_yosys.v``). Their layout results are under
"Layout results" above.

A submodule's ports get the chip's port budgets (30 percent of the cycle on
each side for setup, 5 percent for hold). Inside the unit a port meets a
neighbouring submodule and not a register of another SoC block, so the
budget is only an approximation of the real paths. A path that crosses the
boundary through logic on both sides can be longer in the unit than either
half checked here, and such paths are not timed by these runs. For example,
the worst setup path of ``sb_table`` runs from ``rel_credit_i`` to
``rel_fire_o`` through the table alone, while in the unit both ports connect
to the release logic. The worst setup path of ``tile_hist`` (+80.9 ps at WC)
is likewise a port-to-port path, from ``lk_tile_i`` through the history's
tile compare to ``lk_ovr_states_o``.

What each run leaves out, besides the rest of the chip:

- ``sb_table`` is the scoreboard's entry table and its free and ready
  queues at 64 entries. The per-entry state, the entry vectors on its ports
  and the queues scale with the entry count, so the selects and encoders
  over all entries are shorter than at 256. The queues are tiled from 32-word
  register files at this size, where the chip uses 128-word ones. The key
  lookup, the visit records, the release logic with its payload and return
  RAMs, and the early and output FIFOs are left out.
- ``meta_maint`` is the flush and invalidate walk of the metadata cache. The
  tag array, the execute pipeline with its register files, the miss handling
  and the write-back FIFO are left out. The walk reads the valid and dirty
  bits of every line, and its 2,237 ports did not fit around the die at 45
  percent utilization (``PPL-0024`` in I/O placement, first attempt), so the
  run uses 9 percent to widen the die.
- ``ds_count`` is the depth stage's passed-sample counters, performance
  strobes and tile release. The forward stage with its read data register,
  the sample lanes, the result FIFO and the stage control are left out.
- ``tile_hist`` is the tile cache's state history: the write-back records,
  the reservation overrides and the lookup limit. The slots and slot groups,
  the fill path with its decoder, the evict path with its encoder, the banks
  and every macro of the unit are left out.
- ``clear_mul`` is the clear engine's shift-and-add multiplier. The walk
  with its buffer register files, the tile engine and the write path are
  left out, which is nearly all of the unit.
- ``clear_walk`` is the clear engine's layer walk with its buffer. The tile
  engine, the write path with its FIFOs and the multiplier are left out.
- ``axi_rd`` and ``axi_wr`` are the AXI manager's read and write sides,
  which together hold the whole unit but the error port's select and the
  idle output in ``cz_axi_mst``. Each leaves out the other, so the paths between them (the
  write table and write queues that the read side's guard reads, and the
  read queue the write side sees) meet port budgets instead. They run at 35
  percent utilization, after the whole unit's second run stopped in global
  routing. Their first runs, on the earlier constraints with the hold
  repair settings of ``join``, were stopped unfinished: ``axi_rd`` after
  CTS (2,316 hold buffers), global routing and two detailed routing passes
  (1,061 violations left), ``axi_wr`` after CTS (5,143 hold buffers) and
  global routing, in its first detailed routing pass. On the current
  constraints they run with the table's default hold repair settings, and
  their results are under "Layout results" above.
- ``tile_bank`` is one of the eight banks of the tile cache: a depth RAM
  of four ``fakeram7_64x256`` slices, a stencil RAM of one, the two-entry
  write buffer, the forwarding match and the port selection. The other seven
  banks and the stages that ``cz_tile_banks`` shares between them (lane
  permutation, read request and forwarding registers, read data register and
  the selects over the banks) are left out, with the rest of the unit. Its
  5,217 ports would take about 84 percent of the die edge at 45 percent
  utilization, scaled from the pin positions of the export unit's first run,
  so it ran at 35 percent, and at 30 percent after detailed placement found
  no site for a hold buffer at 35. Its cells were counted in the flow's synthesis
  step alone (``make pnr-sdc RUN=tile_bank``, then the flow's ``synth``
  target with the settings of ``make pnr`` on one core). Its runs are under
  "Layout results" above.

- ``tile_group`` is one of the eight slot groups of the tile cache's slot
  table: the state of 32 slots, their tag match and the indexed reads. The other seven groups, the 256-way hit select
  and request pipeline of ``cz_tile_slots``, the LRU with its register files
  and the rest of the unit are left out.
- ``meta_tag`` is the metadata cache's tag pipeline with its input buffer,
  the two tag register files, the hit check, line allocation and the line
  state. The execute pipeline with its 32 register files, the miss queue and
  memory stream, the maintenance walk and the update arbiter and credits of
  ``cz_meta_cache`` are left out.
- ``sb_lookup`` is the scoreboard's key lookup through its stages C
  (compare), R (route), S and W, over all 256 entries. The entry table with its
  queues, the visit records, the release datapath and the early and output
  FIFOs are left out. The entry views reach it through 8,853 port bits, so
  the run uses 10 percent utilization to give the pins enough die edge (at
  45 percent the edge would have about 4,800 pin positions, scaled from the
  ``export`` unit).
- ``sb_release`` is the scoreboard's release datapath with its payload and
  return RAMs (20 ``fakeregfile_128x64`` at 256 tags) and the release queue.
  The entry table, the lookup, the visit records and the FIFOs of
  ``cz_sb`` are left out.
- ``enc`` and ``dec`` are the codec's encoder and decoder at the smallest
  block of the format, 4 by 4 samples where the chip has 8 by 8. The
  decoder keeps the chip's 32-bit samples. The encoder has 70,874 cells at
  32 bits and runs at 16 bits, so its adders, compares and bounds trees are
  half the chip's width, and at that size both residuals are 1 bit. At 4 by
  4 the bounds trees have one level less, the decoder's pipeline is one
  stage shorter and its correction sums have fewer operands (see the codec
  microarchitecture note), so the chip's longest codec paths may be longer
  than those of these runs. The tile cache's decoder and evict logic around
  them are left out.
- ``ds_fwd`` is the depth stage's forward stage: the read data register,
  the history of recent results and the address compares that select a
  forwarded word. The 32 sample lanes with their compares, bounds, clamp and
  stencil sides, the request and test stage registers, the result FIFO and
  the counters are left out. The depth stage has no lane-count parameter and
  no module for a group of lanes, and the forward stage with all 32 lanes
  would be about 62,000 cells (32 lanes of 897 cells in the unit run). The
  depth stage's worst chip path starts at the forward flags of this stage
  and ends in the lanes, so this run times only its first part, up to the
  output budget of ``test_fwd_depth_o``. Its 3,895 ports would take 86 percent of the
  die edge at 45 percent utilization, so it runs at 35 percent.
- ``ds_lane`` is one of the 32 sample lanes of the depth stage: the D32F
  and D24 compares, the depth bounds, the clamp, both stencil sides and the
  lane's result register. Its inputs come from ports with the chip's input
  budget, where in the chip they come from the test stage registers and the
  forward flags of ``cz_ds_fwd`` (152 loads in the chip netlist). The lane
  has no reset.
- ``clear_wr`` is the clear engine's write path: its request and beat FIFOs
  and the count of outstanding writes. The tile engine, the layer walk, the
  multiplier and the route FIFO are left out.

We checked the reduced parameters of ``sb_table`` by elaborating the table
at 64 entries in Verilator and running its elaboration checks, which passed.
The scoreboard's formal proofs run with tables of 4 and 8 entries. The
parameters of ``enc`` and ``dec`` were checked the same way, each module
built alone with ``verilator --binary --assert``, the macro define and those
parameters, and run to the end of its initial blocks, where the elaboration
checks passed.

Every run from ``tile_group`` on but ``ds_lane`` has asynchronous reset pins
in its synthesized netlist (18 in ``enc`` and 22 in ``dec``, from the flow
control around the codec's stages), so each of them still needs recovery and
removal endpoints to pass the check. The synthesized netlist of ``ds_lane``
has none, so its check prints ``none, asynchronous reset pins 0`` in place
of the recovery and removal figures (see "Reset timing").

The RAM macros of the chip are placed in these runs:

.. list-table::
   :header-rows: 1

   * - Macro
     - Runs (macros in synthesis)
   * - ``fakeram7_64x256``
     - ``tile_bank`` (5)
   * - ``fakeregfile_32x46``
     - ``sb_table`` (8), ``clear_walk`` (6)
   * - ``fakeregfile_64x64``
     - ``cmd`` (1), ``join`` (1)
   * - ``fakeregfile_128x64``
     - ``sb_release`` (20), ``meta_tag`` (2), ``axi`` and ``axi_rd`` (2)

The tile cache's banks hold every ``fakeram7_64x256`` of the chip. The
bank array has 183,688 cells with its RAM wrappers and no size parameter,
and one bank is the ``tile_bank`` row.

Reduced and submodule results before the port clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures are those printed by ``syn/pnr_check.py`` for each run, on two
cores each, with the constraints of "Results before the port clock".
``meta_maint`` ran alongside ``ds_count`` and then ``clear_mul``, and every
run shared the machine with other jobs, so the run times are only a rough
guide.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``sb_table``
     - ``meta_maint``
     - ``ds_count``
     - ``tile_hist``
     - ``clear_mul``
   * - Standard cells after layout
     - 14,008
     - 4,033
     - 3,346
     - 12,074
     - 705
   * - Cell area (um2)
     - 2,680
     - 313
     - 385
     - 1,831
     - 77
   * - Utilization
     - 48.8 percent
     - 11.0 percent
     - 53.6 percent
     - 46.5 percent
     - 51.4 percent
   * - Macros
     - 8
     - 0
     - 0
     - 0
     - 0
   * - Setup WNS and TNS, WC (ps)
     - +540.2, 0.0
     - +278.5, 0.0
     - +877.1, 0.0
     - +80.9, 0.0
     - +1,202.1, 0.0
   * - Hold WNS and TNS, WC (ps)
     - +33.7, 0.0
     - +93.8, 0.0
     - +18.8, 0.0
     - +24.8, 0.0
     - +44.7, 0.0
   * - Recovery WNS and TNS, WC (ps)
     - +1,682.9, 0.0
     - +2,060.9, 0.0
     - +1,732.9, 0.0
     - +1,780.4, 0.0
     - +2,023.1, 0.0
   * - Removal WNS and TNS, WC (ps)
     - +67.1, 0.0
     - +6.8, 0.0
     - +8.6, 0.0
     - +47.8, 0.0
     - +1.0, 0.0
   * - Setup WNS and TNS, BC (ps)
     - +730.2, 0.0
     - +606.6, 0.0
     - +1,247.5, 0.0
     - +495.9, 0.0
     - +1,397.2, 0.0
   * - Hold WNS and TNS, BC (ps)
     - +6.4, 0.0
     - +51.8, 0.0
     - +44.3, 0.0
     - +35.2, 0.0
     - +49.2, 0.0
   * - Recovery WNS and TNS, BC (ps)
     - +1,886.0, 0.0
     - +2,076.2, 0.0
     - +1,911.4, 0.0
     - +1,956.4, 0.0
     - +2,055.7, 0.0
   * - Removal WNS and TNS, BC (ps)
     - +30.0, 0.0
     - +9.4, 0.0
     - +16.1, 0.0
     - +21.5, 0.0
     - +12.2, 0.0
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Routed and unrouted nets
     - 13,239 and 0
     - 5,087 and 0
     - 3,168 and 0
     - 11,366 and 0
     - 648 and 0
   * - Run time
     - 59 min
     - 14 min
     - 9 min
     - 44 min
     - 6 min
   * - Peak memory
     - 4.59 GB
     - 2.87 GB
     - 1.62 GB
     - 4.25 GB
     - 1.13 GB
   * - Check
     - pass
     - pass
     - pass
     - pass
     - pass

The worst BC hold path of ``sb_table`` ends at a register-file macro of the
free queue, from the queue's read pointer, with 6.4 ps to spare.

Pieces not laid out
~~~~~~~~~~~~~~~~~~~

We sized the candidates below by running the flow's ``synth`` target alone,
with the variables that ``make pnr`` passes for a run of that top module and
those parameters. Figures marked as the unit run are per-module lines of
the unit's ``synth_stat.txt`` from ``make synth``.

The budget was 15,000 cells for the first eight rows of the table and is
45,000 cells for the later ones.

- Scoreboard, whole. At 16 entries and 16 visit records ``cz_sb`` still has
  127,180 cells, and at 32 and 32 it has 80,958 (the flow's ``synth``
  target alone). Its four FIFOs (early packets, output, shader requests,
  release queue) do not scale with the entry count and hold 44,600 cells,
  and below 16 words the release return RAM no longer maps to register
  files and becomes 45,973 cells of flops. The key lookup and the release
  datapath are the ``sb_lookup`` and ``sb_release`` rows. The visit records
  (``cz_sb_visit``, 15,636 cells at their shipped 256) were not run for
  lack of time.
- Metadata cache. It has no set-count parameter. The tag pipeline is the
  ``meta_tag`` row (24,056 cells in its own run, 24,750 in the unit run
  before its victim choice was restructured).
  The execute pipeline (``cz_meta_exec``, 61,256 cells in the unit run) is
  above the budget and has no size parameter. The miss queue
  (``cz_meta_miss``, 26,861 cells plus 11,857 in its write-back FIFO in the
  unit run) would fit and is not a row.
- Tile cache. The banks (``cz_tile_banks``, 183,688 cells with their RAM
  wrappers in the chip netlist) have no parameter, because the bank count
  and widths are constants of the tile cache's package. One bank is its own
  module (``cz_tile_bank``) and the ``tile_bank`` row. The fill engine
  (``cz_tile_fill``) holds the tile cache's decoder, whose codec decoder
  alone has 170,882 cells at 8 by 8 samples (codec unit run), so it was not
  run. A slot group is the ``tile_group`` row.
- Codec. The smallest block the format functions accept is 4 by 4 samples
  of 16 bits (8 bits leave no bits for a QUARTER residual), as in the
  formal proofs. At that block the encoder has 35,948 cells at 16 bits and
  70,874 at 32 bits, and the decoder 41,214 at 32 bits (with the user widths
  of the ``enc`` and ``dec`` rows). The encoder's QUARTER, HALF and corner
  stages and the decoder's correction have no reset, but both tops have
  reset flops in their flow control.
- Depth stage. ``cz_ds`` has 32 lanes and no lane-count parameter (104,600
  cells in the unit run). The forward stage is the ``ds_fwd`` row and one
  sample lane the ``ds_lane`` row. A group of lanes with the forward stage
  would need a module that the design does not have.
- Clear engine. The layer walk (``cz_clear_walk``, 12,253 cells with 6
  ``fakeregfile_32x46``) is the ``clear_walk`` row of the table, under
  "Layout results". The
  tile engine (``cz_clear_tile``) has 59,634 cells in its own run, above the
  budget, and no parameter. The write path is the ``clear_wr`` row.
