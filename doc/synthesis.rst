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
against the slow-corner libraries and at the 2,222 ps clock. The design is
flattened before mapping. Synthesis uses the WC corner (SS, 0.63 V, 100 C),
and the layout stages analyse WC and BC.

Running make synth
------------------

``make synth`` runs the flow's synthesis step into ``build/syn`` on two cores
(``SYN_CORES``) and then times the netlist with ``syn/synth_timing.tcl``. The
script reads the WC libraries and the two macro libraries, the netlist and the
SDC, and writes ``build/syn/timing.rpt`` with these sections:

- the worst setup path with fanout, capacitance and slew,
- the 20 worst setup endpoints,
- the worst hold path,
- TNS, WNS and the number of violating endpoints.

At the end the target prints the cell count and area from the synthesis
statistics, the number of macros in the netlist, and the TNS and WNS.

The target fails if synthesis fails, if the netlist or the statistics are
missing, or if the timing report lacks one of its sections. Note that the
flow itself stops on any inferred memory above 4,096 bits, so an unmapped RAM
also fails the target. Negative slack does not fail it, because timing is
reported but not gated at this stage.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``build/syn/results/asap7/cz_top/base/1_2_yosys.v``
     - synthesized netlist
   * - ``build/syn/reports/asap7/cz_top/base/synth_stat.txt``
     - cell count and area by cell type
   * - ``build/syn/logs/asap7/cz_top/base/1_2_yosys.log``
     - synthesis log with run time
   * - ``build/syn/timing.rpt``
     - OpenSTA report at the slow corner

``make lint-macros`` runs Verilator ``-Wall`` and slang on the macro build,
that is ``rtl/cz_top.f`` with ``CZ_ASAP7_MACROS`` and the two macro models.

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

The timing script turns off recovery and removal checks. Before placement
the synchronized reset is one unbuffered net that reaches every flop, so
these checks would only report the missing buffer tree. They are timed again
after placement. This is a setting of the synthesis report and not part of
the SDC.

RAM macros
----------

RAMs sit behind ``cz_ram_sp`` and ``cz_ram_1r1w``. Without
``CZ_ASAP7_MACROS`` both wrappers keep their flop model. With it, an array
above 4,096 bits becomes a macro:

- ``cz_ram_sp`` with 64-row, 256-bit slices places one ``fakeram7_64x256``
  per slice.
- ``cz_ram_1r1w`` of 128 x 64 places one ``fakeregfile_128x64``.
- Any other shape above 4,096 bits stops elaboration with an ``$error`` that
  names the wrapper and the shape.

Arrays of 4,096 bits or fewer stay in flops in both builds.

.. list-table::
   :header-rows: 1

   * - Instances
     - Shape
     - Bits each
     - Build with macros
   * - ``u_tile_cache.u_banks.g_bank[0..7].u_depth``
     - 64 x 1,024 in four slices
     - 65,536
     - 4 x ``fakeram7_64x256``
   * - ``u_tile_cache.u_banks.g_bank[0..7].u_sten``
     - 64 x 256
     - 16,384
     - ``fakeram7_64x256``
   * - ``u_meta_cache.u_exec.g_way[0..3].g_pos[0..7].u_entry_ram``
     - 128 x 64
     - 8,192
     - ``fakeregfile_128x64``
   * - ``u_meta_cache.u_tag.g_copy[0..1].g_way[0..3].u_tag_ram``
     - 128 x 16
     - 2,048
     - flops
   * - ``u_axi_mst.u_rd.g_ring[0..3].u_ring``
     - 64 x 35
     - 2,240
     - flops

This gives 40 ``fakeram7_64x256`` and 32 ``fakeregfile_128x64``. The pins
are connected as follows.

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
   * - ``fakeregfile_128x64`` ``rclk``, ``wclk``
     - ``clk_i``
   * - ``ren_in``, ``raddr_in``, ``rdata_out``
     - ``re_i``, ``raddr_i``, ``rdata_o``
   * - ``wen_in``, ``waddr_in``, ``wdata_in``
     - ``we_i``, ``waddr_i``, ``wdata_i``
   * - ``wmask_in``
     - all ones

The single-port macro has no write mask, so a slice that is not written stays
disabled in a write cycle. Its output then holds the last read, exactly as
the wrapper's flop model does.

Our own simulation models of the two macros are in ``rtl/common/macros``.
They are written from the pin lists and memory groups of the platform's LIB
files. Both have one cycle of read latency, and both outputs change only on a
read. The LIB files do not say what the outputs do in a write cycle or when
the register file reads the word written on the same edge. The models assume
the wrappers' rules (output held, old word returned), and any other macro
used later must be checked against these two rules. A unit testbench runs on
the mapped build when ``-DCZ_ASAP7_MACROS`` and the two model files are added
to its Verilator command.

The flow takes the macros from their LIB views as black boxes, and the model
files stay out of its file list. Their local parameters would otherwise reach
the black-box instances and stop Yosys.

Results
-------

The table holds the results of one ``make synth`` run on the RTL of commit
``f665ff1`` with the RAM mapping above, on two cores of a shared machine.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Run time (``make synth``)
     - stopped after 40 minutes, still in ABC mapping
   * - Coarse synthesis (``make synth``)
     - finished after 5 minutes
   * - Macros (``make synth``, coarse netlist)
     - 40 ``fakeram7_64x256`` and 32 ``fakeregfile_128x64``
   * - Inferred memories (``make synth``, coarse netlist)
     - 15, the largest 32 x 76 (2,432 bits)
   * - Register bits (``make synth``, coarse netlist)
     - 114,934
   * - Cell count, area, WNS and TNS (``make synth``)
     - not reached, no netlist was written

The flow's memory check passed, so every RAM above 4,096 bits is mapped. The
run was stopped at 40 minutes, when ABC had been mapping the flat netlist for
24 minutes.

Findings
--------

We have no timing paths yet, because no netlist was written. What the run
shows is the size of the design. The coarse netlist holds 114,934 register
bits, and the small memories add 28,480 bits that are mapped to flops later.
The register bits per unit, counted in the elaborated RTL before
optimization, are as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register bits
   * - ``u_tile_cache.u_banks``
     - 23,201
   * - ``u_tile_cache.u_slots``
     - 14,930
   * - ``u_tile_cache.u_evict``
     - 10,656
   * - ``u_clear.u_walk``
     - 8,922
   * - ``u_ds.u_fwd``
     - 7,747
   * - ``u_ds``
     - 7,609
   * - ``u_meta_cache.u_miss``
     - 7,141
   * - ``u_axi_mst.u_wr``
     - 4,172
   * - ``u_meta_cache.u_exec``
     - 3,733
   * - ``u_hiz.u_test``
     - 3,079

The tile cache alone holds about 52,000 register bits outside its macros.
Two ways forward are open. Hierarchical synthesis (``SYNTH_HIERARCHICAL = 1``)
lets ABC map each kept module on its own, and the units above can move wide
buffers and tables into the RAM wrappers.
