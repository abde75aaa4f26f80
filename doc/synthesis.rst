Synthesis
=========

The design is synthesized and laid out with the stock OpenROAD flow on the
ASAP7 platform at 450 MHz (a 2,222 ps clock). Synthesis maps at the WC corner
(SS, 0.63 V, 100 C), and layout times WC and BC. Both read
``syn/config.mk`` and ``syn/constraints.sdc``. Platform files are read in
place through ``$FLOW_HOME`` and are never copied into the repository.

Synthesis flow
--------------

Yosys reads the RTL through its slang frontend from the file lists of lint
and simulation (``rtl/cz_top.f`` and the lists it includes), so the flow keeps
no file list of its own. The flow adds two defines. ``CZ_ASAP7_MACROS`` maps
large RAMs to the platform's macros, and ``CZ_ASAP7_CELLS`` selects the ASAP7
clock-gate cell in ``cz_clock_gate``. The generic script runs with ``-noabc``
and without the adder map file, so technology mapping happens once, in the
flow's ABC step against the WC libraries at the 2,222 ps clock.

Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``). Modules above the
platform's keep size of 1,000 gate equivalents stay modules of their own and
are mapped one at a time, and smaller ones are flattened into their parents,
so optimization never crosses a kept boundary. A flat run of the chip does not
finish. ABC's choice computation (``dch``, ``&dch`` and ``&synch2``) grows
faster than linearly with the network, and the wide equality compares of the
tag and hazard tables leave it many candidate equivalences to disprove.

Running make synth
~~~~~~~~~~~~~~~~~~

``make synth UNIT=<unit>`` synthesizes one unit as the top into ``build/syn``
on ``SYN_CORES`` cores (two by default) and times the netlist with
``syn/synth_timing.tcl`` against the unit's SDC. The units are the rows of
the chip synthesis results, and ``codec`` runs the encoder and the decoder in
turn.

Without ``UNIT`` the chip is built from its units, because one Yosys process
for the whole chip held about 10 GB. The units of ``SYN_CHIP_UNITS`` (all but
``codec``, ``join`` and ``pwr``) run as unit runs, ``SYN_JOBS`` at a time.
``cz_top`` is then synthesized with them as black boxes, which keeps every
module because the keep-size pass cannot size a black box, and stops at the
netlist because OpenROAD has no view of the black boxes.
``syn/join_netlists.py`` joins the netlists into ``build/syn/cz_top_chip.v``,
which is timed against ``syn/constraints.sdc``. The frontend names every
submodule after its instance path below the run's top, so units never share a
module name, and the script fails if two files define the same one.

The timing report (``build/syn/<top>_timing.rpt``) holds the worst paths and
endpoints, TNS and WNS, also per instance of the top module, and cuts no cell
or net. ``syn/synth_summary.py`` writes the run time, cells, area, register
bits (the flip-flop cells), macros and slack to
``build/syn/<top>_summary.txt``. A kept submodule below a flattened instance
or a generate block is timed under its dotted netlist name (``u_wr.u_cmd_fifo``,
``g_lane[3].u_lane``), and the script folds it into the instance of the top
it belongs to. The target fails if synthesis fails, an output or report
section is missing or an instance has no timing line, and the flow itself
stops on any inferred memory above 4,096 bits. Negative slack does not fail the target.

Recovery and removal checks are off in the synthesis report, because before
placement the synchronized reset is one unbuffered net to every flop. Layout
times them. ``make lint-macros`` runs Verilator ``-Wall`` and slang on the
macro build (``rtl/cz_top.f`` with ``CZ_ASAP7_MACROS`` and the macro models).

RAM macros
----------

RAMs sit behind ``cz_ram_sp`` and ``cz_ram_1r1w``. Without
``CZ_ASAP7_MACROS`` both keep their flop model. With it:

- ``cz_ram_sp`` with 64-row, 256-bit slices above 4,096 bits places one
  ``fakeram7_64x256`` per slice. Any other shape above 4,096 bits stops
  elaboration with an ``$error`` that names the wrapper and the shape, and
  smaller arrays stay in flops.
- ``cz_ram_1r1w`` of at least 1,024 bits and at least 16 words becomes a
  tiling of register-file macros, and smaller arrays stay in flops.

The register-file tile is the shallowest one whose depth covers the array, and
arrays deeper than 128 words are split into banks of 128 words.

==========  =========================  ===========================
Words       Tile                       Banks
==========  =========================  ===========================
16 to 32    ``fakeregfile_32x46``      1
33 to 64    ``fakeregfile_64x64``      1
65 to 128   ``fakeregfile_128x64``     1
above 128   ``fakeregfile_128x64``     words / 128, rounded up
==========  =========================  ===========================

Each bank has as many tiles side by side as the width needs, with write data
padded with zeros. The upper address bits enable one bank for a write or a
read, and the read bank number is registered to select the output in the next
cycle. An unread macro holds its output and the bank register changes only on
a read, so the output is held between reads as in the flop model. The bank
register has no reset, because the output is undefined before the first read
in both models.

The 1,024-bit threshold was chosen by area. At that size the flops alone take
about 300 um2 (0.29 um2 per ``DFFHQNx1``) before the read multiplexer and the
write decoder, against 82 um2 for a ``fakeregfile_32x46``, 229 um2 for a
``fakeregfile_64x64`` and 275 um2 for a ``fakeregfile_128x64``. The 16-word
minimum keeps shallow, wide arrays in flops, because they would leave at least
half the rows of every tile unused.

=========================================  ===================================================
Macro pin                                  Connection
=========================================  ===================================================
``fakeram7_64x256`` ``clk``                ``clk_i``
``ce_in``                                  ``ce_i`` in a read, or in a write of this slice
``we_in``, ``addr_in``                     ``we_i``, ``addr_i``
``wd_in``, ``rd_out``                      the slice of ``wdata_i`` and ``rdata_o``
``fakeregfile_*`` ``rclk``, ``wclk``       ``clk_i``
``ren_in``                                 ``re_i`` and the read bank
``wen_in``                                 ``we_i`` and the write bank
``raddr_in``, ``waddr_in``                 the row bits of ``raddr_i`` and ``waddr_i``
``wdata_in``, ``rdata_out``                the slice of the padded ``wdata_i`` and ``rdata_o``
``wmask_in``                               all ones
=========================================  ===================================================

The single-port macro has no write mask, so a slice that is not written stays
disabled in a write cycle and its output holds the last read, as the flop
model does.

A ``cz_fifo`` of at least 1,024 bits and at least 16 words keeps its words in
a ``cz_ram_1r1w`` with a head queue of four words in flops, from which
``pop_data_o`` is always read. A push goes straight to the head queue when the
RAM is empty and the head queue has room, and otherwise to the RAM, which is
read into the head queue under the same room condition. While the RAM holds
words the head queue holds at least three, so pops at one per clock find a
word every cycle.

===========================================================  ==========  ===========================
Instances                                                    Shape       Macros
===========================================================  ==========  ===========================
``u_tile_cache.u_banks.g_bank[0..7].u_bank.u_depth``         64 x 1,024  4 x ``fakeram7_64x256``
``u_tile_cache.u_banks.g_bank[0..7].u_bank.u_sten``          64 x 256    ``fakeram7_64x256``
``u_tile_cache.u_evict.g_img_lane[0..3].u_img_buf``          128 x 64    ``fakeregfile_128x64``
``u_tile_cache.u_evict.u_bounds``                            32 x 48     2 x ``fakeregfile_32x46``
``u_tile_cache.u_slots.u_lru.u_ram``                         256 x 8     2 x ``fakeregfile_128x64``
``u_meta_cache.u_exec.g_way[0..3].g_pos[0..7].u_entry_ram``  128 x 64    ``fakeregfile_128x64``
``u_meta_cache.u_tag.g_copy[0..1].u_tag_ram``                128 x 64    ``fakeregfile_128x64``
``u_axi_mst.u_rd.g_ring[0..1].u_ring``                       128 x 64    ``fakeregfile_128x64``
``u_sb`` release payload and return, table freed and ready   256 words   24 x ``fakeregfile_128x64``
``u_clear.u_walk.u_buffer`` (FIFO)                           32 x 257    6 x ``fakeregfile_32x46``
``u_cmd.u_fifo`` (FIFO)                                      64 x 32     ``fakeregfile_64x64``
``u_pkt_join.u_job_fifo`` (FIFO)                             64 x 41     ``fakeregfile_64x64``
===========================================================  ==========  ===========================

This gives 40 ``fakeram7_64x256``, 66 ``fakeregfile_128x64``, 8
``fakeregfile_32x46`` and 2 ``fakeregfile_64x64``, as counted by ``make
synth``. The metadata miss queue (8 and 4 lines), the metadata cache's slot
and result queues, the depth stage's forwarding history and the tile banks'
write buffers stay in flops, because every entry is compared each clock or
the array is shallower than 16 words. The slot table's 256 tags are searched
by a 256-way compare and stay in flops too.

Our own simulation models of the four macros are in ``rtl/common/macros``,
written from the pin lists of the platform's liberty files, with one cycle of
read latency. The liberty files do not say what the outputs do in a write
cycle or when a register file reads the word written on the same edge, so the
models assume the wrappers' rules (output held, old word returned), and any
other macro used later must be checked against them. The flow reads the
macros from their liberty views as black boxes and never reads the models.

Constraints
-----------

Every port is assumed to meet a register of a neighbouring SoC block on the
same clock. That block gets 30 percent of the cycle on each side, and 70
percent is left for our logic between the port and the first or last register.
For hold the neighbour's flop is taken with no wire. An input is launched
with the clock-to-output of the platform's DFFHQNx1 at FF (32 ps into its
lightest load), taken as 30 ps. An output must meet that flop's hold
requirement at FF (up to 5.5 ps), taken as a minimum output delay of -6 ps.

====================================  ==================================================
Constraint                            Value
====================================  ==================================================
``clk_i`` period                      2,222 ps (450 MHz)
Input delay, maximum and minimum      666.6 ps and 30 ps from ``clk_port``
Output delay, maximum and minimum     666.6 ps and -6 ps to ``clk_port``
``rst_ni`` delay in a layout run      150 ps maximum and 30 ps minimum from ``clk_port``
====================================  ==================================================

``clk_port`` has the period of ``clk_i`` and stands for the neighbours'
registers. In synthesis and in layout up to CTS it is a virtual clock and both
clocks are ideal, so it times the ports as ``clk_i`` would.

``rst_ni`` and ``qreq_ni`` are false paths in the chip. ``rst_ni`` reaches the
flops only through the last stage of ``cz_reset_sync``, two clocks after the
pin rises, and ``qreq_ni`` is asynchronous under the Q-channel protocol and
sampled only by a two-flop synchronizer. A unit run uses the same SDC with the
unit as the current design, so a path from a unit input to a unit output has
40 percent of the cycle (889 ps). The exception on ``qreq_ni`` is skipped when
the port is absent. The power controller's gated clocks (``unit_clk_o``) are ports only
in its own unit run, where a false path keeps them out of the output delays,
because in the chip they are clock nets inside the block and their enables
are timed at the clock gate cells' own checks.

The synchronized reset drives asynchronous reset pins only. Logic that must
know whether the block is out of reset reads a flag register that is set one
cycle after the release, so no data pin is reached from the reset net. In the
chip a unit's ``rst_ni`` is a register output on the clock tree, so the layout
SDC (``make pnr-sdc``) drops the false path and adds ``syn/pnr_reset.sdc``,
which gives the port the delay of the synchronizer's last flop and its AND
gate. The flow then buffers the reset net like any other high-fanout net.
``syn/pnr_platform.tcl``, which the flow sources wherever it loads the design,
enables recovery and removal checks, so timing repair sees them too.

Port delays in layout
~~~~~~~~~~~~~~~~~~~~~

The neighbours' registers sit on the chip's clock tree, as ours do. Once CTS
has built the tree and before its timing repair, ``syn/pnr_platform.tcl``
reads the early and late clock arrival at every register of the run at both
corners. It then sets every port delay again with the budgets of the table
above, counted from ``clk_i`` at the clock pin of the register that the tree
reaches last at WC (the reference register, ``-reference_pin``). OpenSTA takes
that pin's arrival in each corner, so a corner is timed with its own insertion
delay. A clock generated at that pin would take its early latency from BC and
its late latency from WC in both corners, which at WC and BC differ by up to
150 ps on the wider rows.

A neighbour's register can sit anywhere between our earliest and our latest
register, so four margins widen the budgets. Each is the largest over the
corners of what separates the reference register from the worst placed
neighbour.

============  =========================================================  ====================
Check         Margin                                                     Applied to
============  =========================================================  ====================
Input setup   latest late arrival less the reference's late arrival      maximum input delay
Input hold    reference's early arrival less the earliest early arrival  minimum input delay
Output setup  reference's late arrival less the earliest early arrival   maximum output delay
Output hold   latest late arrival less the reference's early arrival     minimum output delay
============  =========================================================  ====================

The input hold margin is subtracted from the minimum input delay, and the
other three are added to their delays. Macro clock pins are left out of the
arrivals, because their liberty arcs count from the clock pin. The flow writes
the delays into the SDC of each step, so later steps read them too. The
budgets come from the layout SDC through ``build/pnr/<run>/port_budget.tcl``,
which ``make pnr-sdc`` copies from the ``set`` lines of
``syn/constraints.sdc`` and ``syn/pnr_reset.sdc``.

The tree changes after CTS, as repair resizes and moves cells and the clock
nets are routed. Global routing therefore sets the delays again from the tree
with its own parasitics before its hold repair, and the final timing
(``syn/pnr_timing.tcl``) sets them from the finished tree with the extracted
parasitics. ``syn/pnr_check.py`` reads the arrivals and margins that the final
timing printed, works out each margin again at each corner, and fails a run
whose margin is short of it.

Layout
------

``hiz``, ``export``, ``cmd``, ``axi``, ``join`` and ``pwr`` are laid out as
whole units, and the larger units in submodules or at reduced parameters. The
AXI manager is also laid out as its read and write sides. Every run reads
``syn/config.mk``, so synthesis inside a layout run is a unit run of ``make
synth``. The rest is the flow's default for the platform (routing layers M2 to
M7, timing repair to 100 percent of TNS, hold repair after CTS and after
global routing, OpenRCX extraction), except for the port delays, the CTS
options and the per-run settings below.

``make pnr RUN=<run>`` runs one row into ``build/pnr/<run>`` on ``PNR_CORES``
cores (four by default), and ``make pnr`` runs every row in turn. The flow
runs to its ``finish`` target. ``syn/pnr_timing.tcl`` then loads the final
layout with its extracted parasitics and writes ``6_final_corners.rpt`` with
the unrouted signal nets, the worst path of every endpoint by check and
corner, the port delays and the registers' arrivals at each corner.
``syn/pnr_check.py`` prints the run's table and fails on an unrouted net, a
router DRC violation, a negative slack of any check at WC or BC, a missing
port delay figure or margin and any report, metric or line it cannot read. It counts
the asynchronous reset and set pins of the final netlist from the liberty
files, and a layout with such pins must have recovery and removal endpoints at
both corners, while one without them must have none.

Per-run settings
~~~~~~~~~~~~~~~~

The settings sit in the Makefile (``PNR_TOP_<run>``, ``PNR_PARAMS_<run>``,
``PNR_UTIL_<run>``, ``PNR_DENSITY_<run>``, ``PNR_HOLD_BUFFERS_<run>``,
``PNR_HOLD_MARGIN_<run>``, ``PNR_MACRO_TREE_<run>``,
``PNR_MACRO_HALO_<run>``), and ``syn/config.mk``
maps them to the flow. Utilization is 45 percent, the density margin 0.20,
the hold buffer limit 20 percent and the hold margin 0 unless the table says
otherwise. Cells are those of ``make synth UNIT=<unit>`` for the whole units
and of the synthesis step of ``make pnr RUN=<run>`` for the others.

==============  ======================  ======================================  ======  ===========  ======
Run             Top module              Parameters (chip value)                 Cells   Utilization  Margin
==============  ======================  ======================================  ======  ===========  ======
``hiz``         ``cz_hiz``              defaults                                23,253  45 %         20 ps
``export``      ``cz_ds_export``        defaults                                24,036  25 %         20 ps
``cmd``         ``cz_cmd``              defaults                                37,222  45 %         10 ps
``axi``         ``cz_axi_mst``          defaults                                48,500  45 %         0
``join``        ``cz_pkt_join``         defaults                                11,474  35 %         20 ps
``pwr``         ``cz_pwr``              defaults                                210     45 %         10 ps
``sb_table``    ``cz_sb_table``         ``NumEntries`` 64 (256)                 11,358  35 %         10 ps
``meta_maint``  ``cz_meta_maint``       defaults                                2,902   9 %          10 ps
``ds_count``    ``cz_ds_count``         defaults                                2,341   45 %         10 ps
``tile_hist``   ``cz_tile_hist``        defaults                                11,533  45 %         0
``clear_mul``   ``cz_clear_mul``        ``AWidth`` 27, ``BWidth`` 10,           505     45 %         0
                                        ``PWidth`` 27 (as instantiated)
``clear_walk``  ``cz_clear_walk``       defaults                                12,253  45 %         20 ps
``axi_rd``      ``cz_axi_rd``           defaults                                16,124  35 %         20 ps
``axi_wr``      ``cz_axi_wr``           defaults                                31,922  35 %         0
``tile_group``  ``cz_tile_slot_group``  defaults (32 slots)                     13,911  45 %         0
``meta_tag``    ``cz_meta_tag``         defaults                                25,432  45 %         10 ps
``sb_lookup``   ``cz_sb_lookup``        ``NumEntries`` 64 (256)                 34,083  25 %         0
``sb_release``  ``cz_sb_release``       defaults (256 tags), macro tree         17,955  45 %         30 ps
``enc``         ``cz_ddpcm_enc``        ``Side`` 4 (8), ``Width`` 16 (32),      35,948  45 %         0
                                        ``UserWidth`` 5
``dec``         ``cz_ddpcm_dec``        ``Side`` 4 (8), ``Width`` 32,           41,214  45 %         0
                                        ``UserWidth`` 12
``ds_fwd``      ``cz_ds_fwd``           defaults                                33,366  35 %         0
``ds_lane``     ``cz_ds_lane``          defaults                                897     45 %         0
``clear_wr``    ``cz_clear_wr``         defaults                                17,603  45 %         0
``meta_miss``   ``cz_meta_miss``        defaults                                40,297  45 %         0
``tile_bank``   ``cz_tile_bank``        defaults, macro halo 10 um,             24,728  30 %         10 ps
                                        hold buffers 40 %
==============  ======================  ======================================  ======  ===========  ======

A lower utilization widens the die for the pins or for hold buffers.
``export`` has 4,224 ports, and at 45 percent its die edge had 3,556 pin
positions (``make pnr RUN=export``). ``meta_maint`` (2,237 ports) needs a
die about twice as wide, and ``sb_lookup`` at 64 entries (5,773 pins) one
about a third wider. ``ds_fwd`` (3,895 ports) and ``tile_bank``
(5,217 ports) would take 86 and 84 percent of the die edge at 45 percent, and
at 35 percent detailed placement of ``tile_bank`` found no site for a hold
buffer on ``rst_ni``. ``axi_rd`` and ``axi_wr`` run at 35 percent to leave
room for the hold buffers at their channel inputs. At 45 percent, detailed
placement in CTS found no site for some of ``sb_table``'s 2,232 hold buffers,
and global routing of ``join`` failed with congestion after 1,329 hold
buffers, so both run at 35 percent. ``tile_bank`` may use 40 percent of its
instances as hold buffers, because at the flow's 20 percent hold repair in
CTS stopped at the limit (6,146 buffers) on the earlier port clock.

The macros' halo is the platform's 2 um except for ``tile_bank``, whose four
depth RAMs the macro placer put in one row along the top edge, 4 um apart.
The RAMs block M1 to M4, and global routing could not take the edge pins'
nets across the row on M5 to M7, so its halo is 10 um.

The hold buffer limit (``-max_buffer_percent`` of ``repair_timing``) has no
flow variable, so ``syn/pnr_platform.tcl`` wraps the flow's
``repair_timing_helper`` to pass it on. The hold margin (``HOLD_SLACK_MARGIN``)
is the slack that hold repair aims at, while the check still fails any slack
below zero. Repair works on estimated wires, and the extracted wires of the
final layout can take some of that slack back. Hold repair also fixes removal
at the reset pins. Each margin was set after the row missed without one in
``make pnr RUN=<run>``.

- ``join``, 20 ps. Its job FIFO's register file pins lost up to 15 ps of hold
  slack at BC from the repair's wires to the extracted ones.
- ``ds_count``, 10 ps. It missed hold at BC by 2.4 ps at the register that
  then defined the port clock.
- ``clear_walk``, 20 ps. Its outputs missed hold at BC by up to 4.9 ps.
- ``sb_release``, 30 ps. It lost 21.4 ps of hold at WC at register file
  inputs from CTS to global routing.
- ``export``, 20 ps. It missed hold at WC by 20.7 ps at 98 endpoints.
- ``axi_rd`` and ``hiz``, 20 ps. They missed removal at WC by 2.8 and 3.3 ps
  at two reset pins each.
- ``meta_tag``, 10 ps. Its run before the tag pipeline change missed hold
  at BC by 0.9 ps at two endpoints.
- ``meta_maint``, 10 ps. It missed hold by 0.7 ps at 73 paths from inputs to
  outputs at both corners on the earlier port clock.
- ``pwr``, 10 ps. It missed hold at WC by 0.7 ps at one input on the earlier
  port clock.
- ``cmd``, 10 ps. It missed hold at BC by 1.3 ps at one endpoint on a path
  from the decoder, on the earlier port clock.
- ``sb_table``, 10 ps. It missed hold at BC by 6.7 ps at 11 register file
  inputs of its ready queue, on paths from its write pointer.
- ``tile_bank``, 10 ps. With a two-entry write buffer it missed hold at BC
  by 0.6 ps at one write data input of the buffer.

Macro clock tree
~~~~~~~~~~~~~~~~

``syn/config.mk`` passes ``-no_insertion_delay`` to CTS, so the macros' clock
pins are balanced with the registers' as plain sinks. The macros' liberty arcs
count from the clock pin itself, and with the flow's insertion delay handling
the SRAM clock pins of ``tile_bank`` were reached about 220 ps after its
registers and the SRAMs' data inputs missed hold by up to 259 ps (``make pnr
RUN=tile_bank``).

As plain sinks, the register files' clock pins (25 fF each, against under
1 fF for a flop) are left out of the tree's leaf clusters and hang on its last
level. In ``sb_release``, whose 20 ``fakeregfile_128x64`` sit along the die
edge, they were reached up to 320 ps after the latest register at BC (``make
pnr RUN=sb_release``). That row sets ``PNR_MACRO_TREE_sb_release``, which
passes ``-macro_clustering_size 2 -macro_clustering_max_diameter 10``
instead, so the macros get a tree of their own, balanced with the registers'
tree. No other row sets it.

What each run leaves out
~~~~~~~~~~~~~~~~~~~~~~~~

A whole unit's run leaves out the rest of the chip: the wires between units,
the reset synchronizer and its buffer tree, and the clock tree above the unit.
A submodule's ports get the chip's port budgets, although inside the unit they
meet a neighbouring submodule, so a path that crosses the boundary through
logic on both sides is not timed. Besides the rest of the chip:

- ``sb_table``, ``sb_lookup`` and ``sb_release`` each leave out the other two
  parts of the scoreboard, the visit records and the FIFOs. At 64 entries the
  table's selects and encoders and the lookup's entry compares are shorter
  than at 256.
- ``meta_maint``, ``meta_tag`` and ``meta_miss`` each leave out the other
  two, and the execute pipeline with its register files.
- ``tile_hist``, ``tile_group`` and ``tile_bank`` leave out the rest of the
  tile cache, including the other seven slot groups or banks and the stages
  that ``cz_tile_banks`` shares between its banks.
- ``ds_count``, ``ds_fwd`` and ``ds_lane`` leave out the rest of the depth
  stage. The chip's worst depth stage path starts at the forward stage's flags
  (152 loads) and ends in the lanes, so ``ds_fwd`` and ``ds_lane`` time it in
  two halves, each against a port budget.
- ``clear_mul``, ``clear_walk`` and ``clear_wr`` leave out the rest of the
  clear engine, which includes its tile engine.
- ``axi_rd`` and ``axi_wr`` leave out each other, so the write table and
  queues that the read side's guard reads meet port budgets instead.
- ``enc`` and ``dec`` leave out the tile cache around the codec. At a 4 x 4
  block the bounds trees have one level less and the decoder's pipeline one
  stage less, and the encoder runs at half the chip's sample width, so the
  chip's codec paths may be longer. Both parameter sets pass the modules'
  elaboration checks in Verilator.

Every macro type of the chip is placed by some row: ``fakeram7_64x256`` by
``tile_bank``, ``fakeregfile_32x46`` by ``clear_walk`` and ``sb_table``,
``fakeregfile_64x64`` by ``join`` and ``cmd``, and ``fakeregfile_128x64`` by
``sb_release``, ``meta_tag``, ``axi`` and ``axi_rd``.

Submodule and reduced rows are kept below 45,000 cells in synthesis, because
routing memory grows quickly with size (12.64 GB for the 37,836 cells of
``ds_fwd``, ``make pnr RUN=ds_fwd``). The clear engine's tile engine (59,634
cells, the flow's ``synth`` target with the variables of ``make pnr``) is
above it, and so are the metadata cache's execute pipeline (61,256 cells,
``make synth UNIT=meta``) and the tile cache's fill engine, whose decoder
alone has 170,882 cells (``make synth UNIT=codec``). The design has no module
for a group of depth stage lanes with the forward stage, and the scoreboard's
visit records have no row.

The scoreboard whole has no reduced row, because no size of its parameters
brings it below the limit. Its four FIFOs (early packets, output, shader
requests, release queue) hold packets and quads, whose widths do not depend
on the parameters, and have 44,600 cells at every size we ran. The lookup
pipeline's stage registers hold whole packets too, and it keeps about 20,000
cells at 32 entries or fewer. With the flow's ``synth`` target and the
variables of ``make pnr``, ``cz_sb`` has these cell counts:

- 77,925 cells (15,056 um2) at 32 entries and 2 visit records.
- 81,135 cells at 32 entries and 32 visit records.
- 88,056 cells at 4 entries and 2 visit records, where the release return
  RAM is below the register files' 16 words and is built from flops.

Gate-level checks and power
---------------------------

``make gate`` (outside CI) checks the chip netlist of ``make synth``
(``build/syn/cz_top_chip.v``) with our own macro models.

- ``make gate-reset`` starts the netlist from X in Icarus with the platform's
  cell models, holds every input idle and ``rst_ni`` low for four cycles, and
  fails if any valid or ready output, ``irq_o``, a Q-channel output or an APB
  response is X or Z in the 32 cycles after the release.
  ``GATE_STUB_UNITS`` replaces units by stand-ins with their valids low.
- ``make gate-cells`` writes plain Verilog models of every cell the netlist
  uses from the liberty files into ``build/gate/cells`` (derived from the PDK,
  so not committed). Each is compared in Icarus with the platform's model on
  every input combination, or on 4,000 random steps for a sequential cell.
  Altered copies of the models fail the comparison.
- ``make gate-smoke`` runs the top-level test ``GATE_TEST`` (``smoke`` by
  default) with its reference model on a Verilator build of the netlist with
  those models, in which every cell is inlined and single-reader nets are
  folded. The platform's models, with UDP flops and several primitives per
  cell, cost Verilator far more memory. ``GATE_RTL_UNITS`` takes units from
  the RTL, and a netlist older than the RTL fails the build at an open port.

``make power`` reports each unit's power with OpenSTA at the slow corner, on
the netlists of ``make synth`` with ``scene_window`` activity mapped onto
every netlist's flops and ports. The performance notes describe it in their
section "Power".

Results
-------

Layout
~~~~~~

Every figure of these two tables was printed by ``syn/pnr_check.py`` in
``make pnr RUN=<run>`` for the row's run, on the current constraints, from the
final layout with extracted parasitics. Every row had no router DRC violation
and no unrouted net. Pins are the asynchronous reset pins of the final
netlist. The margins are those of the finished tree, at input hold, output
setup and output hold (input setup is at most 0.1 ps in every row), and the
registers' arrivals run from the earliest early arrival to the latest late
arrival of the finished tree. Run times are a rough guide, because runs
shared the machine. Every row passed with a TNS of 0.

==============  ======  ======  ======  ======  =================  ===============  ===============  ======  ======  ========
Run             Cells   Util.   Macros  Pins    Margins ps         Registers WC ps  Registers BC ps  Nets    Time    Memory
==============  ======  ======  ======  ======  =================  ===============  ===============  ======  ======  ========
``pwr``         342     56.4 %  0       64      4.8, 22.3, 17.4    80.1 to 102.4    38.6 to 46.8     306     5 min   0.92 GB
``join``        14,627  39.4 %  1       76      48.2, 58.9, 10.7   157.4 to 216.3   89.5 to 125.1    14,836  45 min  5.40 GB
``ds_lane``     1,197   52.6 %  0       0       2.1, 6.7, 4.7      78.6 to 85.3     39.6 to 42.8     1,264   9 min   0.93 GB
``clear_mul``   703     51.3 %  0       130     1.4, 8.0, 6.6      82.9 to 90.9     41.3 to 45.1     646     7 min   0.92 GB
``ds_count``    3,335   53.5 %  0       670     3.5, 15.5, 12.0    118.8 to 134.3   60.3 to 69.3     3,157   21 min  1.21 GB
``meta_maint``  4,032   11.0 %  0       46      0.9, 3.5, 2.6      49.6 to 53.1     27.4 to 29.4     5,086   25 min  2.69 GB
``clear_walk``  15,344  49.3 %  6       654     68.4, 81.6, 13.1   153.7 to 235.2   87.1 to 141.0    15,311  67 min  5.04 GB
``tile_hist``   12,004  46.4 %  0       176     11.7, 26.2, 14.5   159.2 to 185.4   89.8 to 105.6    11,288  97 min  4.03 GB
``tile_group``  14,807  46.8 %  0       1,484   12.6, 26.5, 13.9   156.3 to 182.8   87.4 to 105.1    14,161  48 min  5.03 GB
``clear_wr``    18,443  46.9 %  0       48      11.4, 26.9, 15.5   161.1 to 187.9   90.0 to 107.9    18,056  48 min  5.95 GB
``hiz``         24,915  47.3 %  0       342     17.3, 33.8, 16.5   161.8 to 195.6   91.2 to 117.5    24,784  72 min  7.39 GB
``axi_rd``      19,748  38.3 %  2       176     65.8, 73.3, 7.5    153.6 to 227.0   88.4 to 144.2    20,696  76 min  7.10 GB
``sb_table``    14,676  38.6 %  8       832     102.7, 111.7, 8.9  159.3 to 271.0   90.2 to 131.4    13,707  28 min  5.73 GB
``cmd``         45,818  49.8 %  1       10,116  53.7, 67.5, 13.8   216.5 to 284.0   130.7 to 174.4   44,551  53 min  12.60 GB
``axi_wr``      36,091  37.9 %  0       534     27.8, 43.4, 15.6   207.4 to 250.8   121.0 to 156.3   35,633  52 min  12.30 GB
``tile_bank``   47,646  34.2 %  5       7,730   67.4, 79.1, 11.7   295.1 to 374.2   178.7 to 238.5   46,459  56 min  20.22 GB
``meta_miss``   41,620  46.9 %  0       354     21.9, 39.2, 17.3   209.8 to 249.0   123.7 to 151.4   40,549  49 min  12.39 GB
``export``      27,070  27.0 %  0       6       28.4, 45.7, 17.2   204.1 to 249.7   121.6 to 156.4   26,309  43 min  9.51 GB
``sb_release``  25,521  48.4 %  20      24      29.1, 49.5, 20.4   262.9 to 312.4   158.2 to 192.2   25,684  63 min  10.22 GB
``enc``         36,470  45.9 %  0       18      14.5, 28.8, 14.3   183.8 to 212.6   110.6 to 134.1   35,286  46 min  10.68 GB
``ds_fwd``      37,833  38.1 %  0       36      23.6, 42.2, 18.6   219.8 to 262.0   132.4 to 161.7   38,248  41 min  13.73 GB
``dec``         40,622  45.2 %  0       22      17.1, 32.5, 15.4   204.6 to 237.1   121.0 to 143.8   39,263  33 min  13.01 GB
``sb_lookup``   38,011  26.9 %  0       38      21.6, 39.4, 17.8   225.7 to 265.1   136.5 to 162.4   37,622  35 min  16.67 GB
==============  ======  ======  ======  ======  =================  ===============  ===============  ======  ======  ========

==============  ========  =====  ========  =======  ========  =====  ========  =======
Slack (ps)      WC setup  hold   recovery  removal  BC setup  hold   recovery  removal
==============  ========  =====  ========  =======  ========  =====  ========  =======
``pwr``         +577.4    +17.4  +1,886.5  +18.1    +736.7    +25.9  +1,991.1  +24.2
``join``        +570.7    +46.6  +1,900.1  +45.0    +1,048.0  +19.8  +1,986.6  +18.6
``ds_lane``     +461.2    +63.2  none      none     +1,057.1  +44.6  none      none
``clear_mul``   +1,160.0  +46.8  +1,897.2  +33.0    +1,359.5  +35.7  +2,001.6  +25.3
``ds_count``    +744.0    +37.3  +1,593.3  +21.8    +1,178.1  +31.8  +1,834.0  +24.0
``meta_maint``  +275.1    +25.8  +2,007.6  +54.3    +604.7    +25.8  +2,046.3  +35.2
``clear_walk``  +400.7    +62.4  +1,572.7  +62.7    +616.3    +13.6  +1,816.5  +25.4
``tile_hist``   +63.6     +42.6  +1,875.0  +20.2    +473.4    +27.5  +1,962.6  +15.8
``tile_group``  +200.1    +73.3  +1,622.7  +21.6    +515.7    +34.5  +1,840.0  +21.5
``clear_wr``    +467.5    +53.4  +1,921.4  +33.0    +1,028.0  +33.5  +1,999.5  +22.4
``hiz``         +453.9    +47.2  +1,714.0  +35.0    +689.5    +27.9  +1,883.2  +25.8
``axi_rd``      +134.4    +44.4  +1,790.6  +62.7    +668.2    +14.2  +1,919.7  +29.0
``sb_table``    +260.1    +31.2  +1,377.3  +161.5   +602.3    +7.1   +1,727.0  +35.6
``cmd``         +120.5    +40.4  +1,212.9  +93.3    +472.9    +8.8   +1,631.8  +45.4
``axi_wr``      +65.6     +36.3  +1,468.3  +12.5    +776.3    +16.4  +1,754.9  +12.0
``tile_bank``   +25.1     +37.9  +1,109.2  +68.4    +369.4    +11.9  +1,547.5  +44.2
``meta_miss``   +200.7    +50.3  +1,750.7  +4.0     +486.2    +27.5  +1,904.0  +7.7
``export``      +534.8    +29.9  +1,981.0  +47.0    +720.9    +25.5  +2,013.7  +26.9
``sb_release``  +84.9     +70.2  +1,867.8  +133.1   +412.7    +18.2  +1,972.8  +61.4
``enc``         +857.7    +37.9  +2,008.0  +28.1    +1,214.4  +26.9  +2,034.5  +21.3
``ds_fwd``      +232.2    +39.1  +1,922.2  +13.6    +532.2    +19.0  +1,995.1  +12.1
``dec``         +483.7    +53.8  +1,931.9  +24.6    +1,065.8  +29.0  +2,000.4  +15.9
``sb_lookup``   +70.9     +36.4  +1,879.2  +31.3    +486.1    +21.3  +1,978.6  +18.7
==============  ========  =====  ========  =======  ========  =====  ========  =======

``ds_lane`` has no asynchronous reset pin, so it has no recovery or removal
check. The minimum port delays of 30 ps and -6 ps ask for more hold buffers
than the earlier 111 ps did, most of them at inputs launched by a neighbour
as early as our earliest register and at outputs of early registers. With
the port delays counted from the reference register in each corner,
``ds_count`` has 3,335 cells, against 4,088 with the generated port clock
and 3,341 with the earlier minimum delays.

``meta_tag`` passed on the current minimum delays with the generated port
clock, which bounds every port check of the current delays from the
pessimistic side: an input's launch and an output's capture took the early
latency of BC and the late latency of WC with the tree's skew added, where
the current delays take each corner's own arrivals with margins no larger
than that skew plus the corners' difference. Its figures: 41,419 cells,
58.8 % utilization, 2 macros, 3,912 reset pins, 58.4 ps uncertainty, WC
registers 192.8 to 251.2 ps, BC 105.4 to 148.9 ps, 40,535 nets, 154 minutes,
10.46 GB, WC setup +39.1, hold +25.4, recovery +1,252.7, removal +25.0, BC
setup +647.4, hold +3.8, recovery +1,543.6, removal +49.4 ps. Its row
registers each operation's first and second victim choice a stage before the
tag check, so only the choice between the two victims and the allocating
operation follow the compare (metadata cache notes).

The first run of ``ds_fwd`` was stopped in detailed routing, where it ran on
two threads, and resumed from that step on six. The first run of
``meta_miss`` was stopped for memory in detailed routing, and its figures are
those of the same run resumed from that step. The first run of ``enc`` was
stopped in its final report, and the finishing steps (fill, final report and
corner timing) ran again from its routed layout.

``sb_lookup`` is laid out at 64 entries. At the chip's 256 entries and 10
percent utilization it came through CTS and global routing with a WC setup
slack of +7.1 ps and no hold violation, and detailed routing was killed for
memory when its own process held 24.2 GB, 20 percent into its first
iteration with four threads. ``axi`` came through CTS and global routing on
the earlier constraints and was stopped in detailed routing for memory, so it
has no result.

Chip synthesis
~~~~~~~~~~~~~~

These figures come from one run of ``make synth`` (``SYN_JOBS=2``,
``SYN_CORES=2``) on the current RTL. The run took 42 minutes on a machine
shared with layout runs, and its largest process held 5.55 GB.

=================================  ====================================================
Figure (``make synth``)            Chip
=================================  ====================================================
Cells                              1,798,901
Area (um2, macros included)        316,770
Register bits                      232,547
Macros                             40 ``fakeram7_64x256``, 66 ``fakeregfile_128x64``,
                                   8 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``
Worst setup slack, WC              +87.2 ps
TNS (violating endpoints)          0.0 ps (0)
=================================  ====================================================

The worst path runs from the fill engine's clear pointer
(``u_tile_cache/u_fill/clr_ptr_q``) through the bank enables and the APB read
multiplexer to ``apb_prdata_o[6]``. The worst register endpoints are the
slot groups' ``readable_q`` registers (+328.0 ps), on paths from the same
clear pointer.

Each unit row is the unit run inside the chip run, the same run as ``make
synth UNIT=<unit>``, timed against the unit's own SDC. Chip slack is that of
the instance's registers and outputs in the chip run. The codec rows are an
earlier ``make synth UNIT=codec``, and no codec file has changed since.
``join`` and ``pwr`` are ``make synth UNIT=join`` and ``UNIT=pwr`` on the
current RTL, while the chip run maps them inside the top (11,142 and 212
cells). The tile cache's worst unit path starts at ``surface_i`` and runs
through the fill engine's bank decode to ``bank_ce_o``. Its bank routing takes
the MSAA mode from a register (tile cache notes), because the combinational
path from ``surface_i`` through the bank read gate to ``rd_ready_o`` missed the
unit's 889 ps input-to-output budget by 49.3 ps.

==========  =========  ============  =============  ======  ===============  ===============  ===========
Unit        Cells      Area (um2)    Register bits  Macros  Unit slack (ps)  Chip slack (ps)  Run time
==========  =========  ============  =============  ======  ===============  ===============  ===========
``tile``    1,174,586  213,954       136,096        48      +86.1            +328.0           37 min
``sb``      144,283    26,921        25,193         24      +422.0           +720.3           5 min
``meta``    135,417    26,207        16,730         34      +346.4           +346.4           4 min
``ds``      106,104    15,269        17,488         0       +564.2           +781.8           3 min
``clear``   94,016     13,471        16,170         6       +368.8           +809.7           3 min
``axi``     48,500     7,138         5,211          2       +656.7           +784.4           2 min
``cmd``     37,222     5,385         6,258          1       +442.8           +933.0           1 min
``export``  24,036     3,241         3,290          0       +694.1           +811.7           1 min
``hiz``     23,253     3,231         3,632          0       +585.1           +486.7           1 min
``join``    11,474     1,935         2,444          1       +1,191.9         +1,139.0         under 1 min
``pwr``     210        28            32             0       +658.7           +1,138.6         under 1 min
encoder     269,272    not recorded  20,383         0       +536.0                            29 min
decoder     170,882    not recorded  22,132         0       +744.0                            19 min
==========  =========  ============  =============  ======  ===============  ===============  ===========

The gate-level checks and ``make power`` ran on the chip netlist of this
``make synth`` run. ``gate-reset`` built in 2.8 minutes at 18.55 GB in
Icarus and ran in 1.9 minutes. ``gate-smoke`` built in Verilator in 14.1
minutes (6.29 GB) beside a layout run. Its compile was killed for memory
after 24 minutes, when the layout beside it reached 19.3 GB, and finished
with the recipe's own compile and run commands, which rebuilt the remaining
objects in 2.1 minutes.

=======================================  ===============================  ========================================
Command                                  Netlist and gates                Result
=======================================  ===============================  ========================================
``make gate-cells``                      77 cell types, 1,798,785 cells   every model matches the platform's
``make gate-smoke GATE_BUILD_JOBS=2``    whole chip                       ``smoke`` passed (Verilator 6.29 GB),
                                                                          compile and run finished with the
                                                                          recipe's own commands (see above)
``make gate-reset``                      whole chip, platform's models    no X on a control output in 32 cycles
=======================================  ===============================  ========================================

``gate-smoke`` was not run on a netlist with a planted fault, so its
sensitivity on gates rests on the cell comparison and on the RTL mutant runs.
