Top-level testbench
===================

The top-level testbench drives ``cz_top`` at its ports with behavioral models
of the devices around it. It is plain SystemVerilog for Verilator: classes,
mailboxes and tasks in package ``cz_tb_pkg``, interfaces with clocking blocks,
and one module ``tb_top`` that holds the clock, the interfaces, the design and
the test selection. The clock runs at 450 MHz (2.222 ns period). Every
component samples its inputs one step before the rising edge and drives on
the edge, so a value driven at edge ``n`` is seen by the design at edge
``n + 1``. ``rst_ni`` falls half a nanosecond after time zero, before the
first edge, so the asynchronous resets act on flops that start from random
values.

Tests must wait with ``env.wait_cycles`` or the environment's tasks, never on
``clk`` directly. A process that mixes a plain clock wait with a clocking
event can see the same edge twice in Verilator, and every wait in the
environment checks that simulation time has moved on for the same reason.

Components
----------

``tb_top`` creates one ``cz_env``, which holds every component below. A test
reaches them through the environment (``env.apb``, ``env.mem`` and so on).

.. list-table::
   :header-rows: 1

   * - Member
     - Class
     - Role
   * - ``cfg``
     - ``cz_env_cfg``
     - Knobs, read by the components every cycle
   * - ``apb``
     - ``cz_apb_driver``
     - APB4 requester, one transfer at a time, shared by every caller
   * - ``mem``
     - ``cz_axi_mem``
     - AXI4 subordinate with a sparse byte memory
   * - ``irq``
     - ``cz_irq_monitor``
     - Level and rising edges of ``irq_o``, and the cycle count
   * - ``driver``
     - ``cz_tile_driver``
     - Sends tile beats from ``env.tiles`` and packets from ``env.packets``
   * - ``monitor``
     - ``cz_result_monitor``
     - Takes HiZ answers and results with random ready
   * - ``shader_model``
     - ``cz_shader_model``
     - Takes shader requests, checks them and returns them out of order
   * - ``registry``
     - ``cz_packet_registry``
     - Every packet given to ``add_tile``, by packet tag, with the surface
       and draw mode it was sent under

The Q-channel input ``qreq_ni`` is high unless a test calls ``env.q_request``.

Knobs
-----

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``seed``
     - ``+SEED``
     - Seeds every component's own random stream, fixed at construction
   * - ``axi_min_latency``, ``axi_max_latency``
     - 4, 40
     - Cycles from address to first read beat or from last write beat to response
   * - ``axi_write_latency_own``
     - 0
     - Write responses take their latency from the two knobs below instead
   * - ``axi_write_min_latency``, ``axi_write_max_latency``
     - 4, 40
     - Cycles from last write beat to response when ``axi_write_latency_own``
       is set
   * - ``axi_ready_pct``
     - 80
     - Chance in percent that AR, AW and W ready are high in a cycle, and that
       a due R beat or B response is offered
   * - ``axi_write_ready_own``, ``axi_write_ready_pct``
     - 0, 80
     - When set, AW and W ready take their chance from ``axi_write_ready_pct``
       instead, so a test can stall the write channel alone
   * - ``hiz_ready_pct``, ``result_ready_pct``
     - 80, 80
     - Chance that ``hiz_ready_i`` and ``res_ready_i`` are high
   * - ``input_valid_pct``
     - 80
     - Chance that a queued tile or packet is offered in a cycle
   * - ``watchdog_cycles``
     - 200,000
     - The run stops with ``$fatal`` past this cycle count
   * - ``slverr_per_mille``
     - 0
     - Read bursts answered with SLVERR, per thousand
   * - ``shader_ready_pct``
     - 80
     - Chance that ``sh_req_ready_i`` is high
   * - ``shader_min_latency``, ``shader_max_latency``
     - 1, 40
     - Cycles from a request until its quad may be returned
   * - ``shader_hold_returns``
     - 0
     - The shader keeps every quad and returns none
   * - ``shader_discard_pct``, ``shader_sample_discard_pct``
     - 10, 15
     - Chance that a quad, or else each sample, is discarded (late Z draws only)
   * - ``shader_extra_bits_pct``
     - 20
     - Chance that a return sets a coverage bit the request had clear
       (late Z draws only)
   * - ``export_special_pct``
     - 30
     - Chance that an exported depth is a special value rather than a random
       float in [0, 1)

A beat, once offered, stays valid until it is taken, as the port rules
require.

AXI memory
----------

The memory is an associative array of 64-byte lines keyed by address, with a
written flag per byte, so that a full-size surface fits in host memory. A byte
never written reads as ``mem.fill_byte`` (zero), and such reads are counted in
``mem.unwritten_reads``. The backdoor is ``read_byte``, ``write_byte``,
``read_word32``, ``write_word32``, ``read_word64`` and ``write_word64``, and
``stored_byte`` reads a byte without counting it.
Read data is taken from memory when the read address is accepted. Write data
is stored as it is matched to its address, under its strobes.

Each burst gets a random latency. Beats of different IDs interleave, while
each ID keeps its order. Bytes moved are counted per ID and in total
(``read_bytes[id]``, ``write_bytes[id]``, ``read_bytes_total``,
``write_bytes_total``), 32 per beat, which is also how the byte performance
counters count.

With ``mem.log_bursts`` set, every burst is appended to ``mem.burst_log``
with its address, length, ID, the cycle its address was taken and the cycle of
its last read beat or its response.

Errors are injected in two ways. The per-mille knob fails random read bursts.
``fail_next_read(low, high, resp)`` and ``fail_next_write(low, high, resp)``
fail the next burst whose address lies in ``[low, high)``, with SLVERR unless
another response is given. A failed read returns random data on every beat,
and a failed write is not stored.

The memory reports as errors: a burst that is not INCR, not of 32-byte beats,
not 32-byte aligned, longer than 16 beats or crossing 4 KiB, a WLAST that does
not match AxLEN, valid or payload changing before ready, more than 64 reads or
32 writes outstanding, and a read or a write from another ID that meets a
64-byte line with a write whose response has not been sent. The last check
can be switched off with ``mem.hazard_check``.

The memory also keeps a map of the places the block may write. The
environment samples the APB port and hands every word that CMD_PUSH takes
without PSLVERR to ``mem.take_push``, which frames the words into commands as
the block does, so pushes through the APB driver directly are seen too. A
well-formed SET_DEPTH_SURFACE adds its depth, stencil and metadata surfaces,
and a QUERY_END with an 8-byte aligned address adds the eight bytes of its
result. Every strobed byte of a write beat must then lie where its stream may
write, following the stream table of the interface specification:

- TILE in a depth or stencil surface
- META in a metadata surface
- CLEAR in any of the three surfaces
- QUERY in a query result

A beat that strobes any other byte is an error and counts in
``mem.stray_write_beats``. The check is on in every test and can be switched
off with ``mem.strobe_check``. Nothing leaves the map before the end of the
run, because the block writes an old surface back after a new one has been
pushed. A smaller surface set later at the same base is therefore checked
against the larger one, and tests that vary the size give each surface its own
bases. A META or CLEAR write to the last line of a metadata surface whose
entries end inside that line counts the cover point ``meta_last_line_<n>``,
where ``n`` is the number of bytes of the line the surface holds.

A test can also watch the reads of one address range. ``watch_reads(low,
high)`` arms the window and forgets the ranges allowed before,
``allow_read(low, high)`` adds a range that may be read, and
``unwatch_reads()`` disarms the window. While it is armed, a read beat with a
byte inside the window that no allowed range holds is an error and counts in
``mem.stray_read_beats``. The tests that write a depth surface themselves
allow exactly the chunks that each block's state holds.

Shader model
------------

The shader model stands for the shader cluster. It never waits on the block's
other ports. In every cycle it raises ``sh_req_ready_i`` at random, and a
request it takes is held until a latency drawn from the knobs has passed. In
each cycle one due quad, picked at random among all due quads, is offered on
the return port, so returns leave out of order. While ``rst_ni`` is low the
model drops every quad it holds and drives both valids and readies low, because
the block forgets its quads in reset.

Every request is checked against the packet that the registry holds for its
``pkt_tag``. The request must name a quad of that packet with a covered lane
and carry the draw id and layer of the packet's tile, the quad position
(surface pixel coordinates divided by two), the quad's coverage bits and the
canonical depths of its lanes, with zeros above lane ``4m``. A quad must not be
requested twice, and ``sb_tag`` must not be one the model already holds, so
at most 256 quads are held. A request is an error when no draw with late Z or
depth export has begun since reset, and a request for a packet of a draw
without either is an error until a late quad has been requested (a converted
packet needs a late quad before it). Request valid and payload must stay
stable until taken. ``sh_ret_ready_o`` must be high in every cycle from the
third after ``rst_ni`` rises.

The return is decided when the quad is offered.

- For a draw with late Z the model discards the whole quad or single samples
  at random and sets random coverage bits that were clear in the request.
- For a draw that exports depth every depth is a random float32. Special
  values are NaN of both signs, both zeros, both infinities, -1.0, -0.25,
  denormals, 0.5 (the one value whose D24 conversion is a tie), 1.0 and values
  just below 0.5 and 1.0 and above 1.0, and the largest finite value.
- Any other return carries the request's coverage and depths.

Each return taken by the block is put into ``env.shader_returns`` with its
request, and the model flow hands it to the reference model. The shader model
also counts requests, returns, the cycles of the first and last of each, the
largest number of quads held, and the cycles in which a request waited on a
low ready. It can also count the tiles of distinct draws among the quads it
holds, which is the number of tile visits with a quad at the shader.

Environment API
---------------

.. list-table::
   :header-rows: 1

   * - Call
     - Effect
   * - ``reset(cycles)``
     - Holds ``rst_ni`` low, drops every queued input, pending packet list,
       registry entry and collected output, and returns on the edge where ``rst_ni`` rises.
       It can be called at any time, also with traffic in flight
   * - ``apb.write(addr, data, slverr)``, ``apb.read(addr, data, slverr)``
     - One APB transfer. The setup phase starts on the current edge when the
       caller is at one
   * - ``read_reg``, ``write_reg``, ``expect_reg(addr, expected, mask, what)``
     - Transfers that count PSLVERR or a mismatch as an error
   * - ``push_cmd(words)``
     - Pushes a whole command through CMD_PUSH, reading CMD_SPACE so the FIFO
       never overflows. SET_DEPTH_SURFACE and DRAW_BEGIN words also
       set the registry's format, MSAA mode and draw modes
   * - ``words_*`` and ``cmd_*``
     - Build and push one command each: ``nop``, ``set_surface``, ``clear``,
       ``set_state``, ``draw_begin``, ``decompress``, ``resummarize``,
       ``query_begin``, ``query_end``, ``flush``
   * - ``wait_fence(fence, max_cycles)``
     - Polls FENCE until it holds ``fence``
   * - ``add_tile(tile, packets)``, ``end_draw(draw_id)``
     - Queue a tile with its packets, or an end-of-draw beat. The packets
       are also entered in the registry
   * - ``wait_results(count, max_cycles)``
     - Waits until ``results`` holds ``count`` entries
   * - ``q_request(accepted, denied)``
     - Waits for Q_RUN, lowers ``qreq_ni`` until the block accepts or denies,
       then raises it and waits for the channel to return to run
   * - ``check(condition, message)``, ``wait_cycles(n)``
     - Counted check, and a wait on clock edges

Tiles and packets
-----------------

By default the environment keeps the packets of every tile given to
``add_tile`` until the tile's HiZ answer arrives. ``on_hiz`` then checks that
the answer names the tile at the head of the list and puts the packets into
``env.packets``, or drops them on REJECT. Every answer also goes to
``env.hiz_answers``, and every result to ``env.results``, in arrival order.
A test that wants to choose its packets itself clears ``env.auto_packets``,
reads ``env.hiz_answers`` and puts tiles and packets into ``env.tiles`` and
``env.packets`` directly.

Power controller model
----------------------

``env.qchannel`` (``cz_qchannel_model``) stands for the SoC power controller
on the Q-channel. It is created and started with the environment and stays
passive until a test asks for a request, so every test runs with its checks
on. The model drives ``qreq_ni`` directly rather than through a clocking
block. Each change waits for a rising edge and then, with a chance of 75 %,
for a random part of the period, so ``qreq_ni`` moves mid-cycle as often as on
an edge. It lowers ``qreq_ni`` only in Q_RUN and raises it only once the block
has accepted or denied.

The model samples every signal it checks on the falling clock edge, where
they have settled for the next rising edge. An answer seen in the cycle that
ends ``j`` rising edges after the first edge following a ``qreq_ni`` change
was given ``j`` cycles after it, so the edge that changed the output came at
most ``j`` periods after ``qreq_ni``. When the change fell exactly on an edge,
the count starts at the next edge, which the synchronizer is sure to see. A
change made by ``env.reset`` or ``env.q_request`` through the clocking block
is taken as a change on that edge. These rules are checked in every cycle:

- ``qaccept_no`` and ``qdeny_o`` are never both asserted and never change in
  the same cycle. Both are low in every cycle in which ``rst_ni`` is low, as
  the AMBA Low Power Interface requires of a device in reset.
- ``qaccept_no`` falls only while ``qreq_ni`` is low and ``qdeny_o`` is low,
  and rises only while ``qreq_ni`` is high. ``qdeny_o`` rises only while
  ``qreq_ni`` is low and ``qaccept_no`` is high, and falls only while
  ``qreq_ni`` is high, so a deny is held until ``qreq_ni`` returns.
- No output answers a ``qreq_ni`` change at fewer than two cycles (one when
  the change fell on an edge), the depth of the synchronizer.
- A deny rises, a deny falls and ``qaccept_no`` rises at four cycles
  (``answer_limit``) or fewer. An accept may take as long as the drain, up to
  ``accept_limit`` cycles (100,000).
- With ``qreq_ni`` high at the release of ``rst_ni`` the block is in Q_EXIT,
  and ``qaccept_no`` must be high from cycle ``ResetAcceptCycle`` (6) after
  the rise of ``rst_ni``, cycle 1 being the first with ``rst_ni`` high. This
  is the cycle the interface specification gives under "Reset", and a rise in
  any earlier or later cycle is an error.
- With ``qreq_ni`` low at the release the block is in Q_STOPPED. It must stay
  there, neither accepting nor denying, until ``qreq_ni`` rises, and then exit
  as from any Q_STOPPED.
- A rise of ``qreq_ni`` after the rise of ``rst_ni`` and before the rising
  edge that ends cycle 1 is held to the rule for ``qreq_ni`` high at the
  release, so ``qaccept_no`` must rise exactly in cycle ``ResetAcceptCycle``.
  The model times both rises as they happen, because its falling-edge samples
  cannot tell a rise late in cycle 1 from one in cycle 2.
- ``qreq_ni`` falls only in Q_RUN and rises only in Q_STOPPED or Q_DENIED,
  the power controller's side of the handshake. A change while ``rst_ni`` is
  low is not checked.
- In a request that ends in an accept, no tile is taken later than four
  cycles after ``qreq_ni`` falls.
- ``qactive_o`` is high in every cycle in which a tile, packet or shader
  return valid is offered. While quiesced it is high exactly when such a valid
  is offered or the command FIFO holds a word, counted as the CMD_PUSH writes
  taken since ``qreq_ni`` fell.
- While ``qaccept_no`` is low, from the cycle after it falls (or after the
  release of ``rst_ni``) until the cycle before it rises, ``tile_ready_o``,
  ``pkt_ready_o``, ``hiz_valid_o``, ``res_valid_o``, ``sh_req_valid_o`` and the
  AXI AR, AW and W valids are low, and the AXI memory has no transaction
  outstanding. Tiles and commands may be taken again in the cycle in which
  ``qaccept_no`` is high.
- A request pending at the release of ``rst_ni`` is never denied.

The model also keeps a record of the work sent to the block
(``cz_work_record``), built from the ports alone, for the Q-channel cover
points. It frames the CMD_PUSH words taken without PSLVERR into commands by
their opcode, an unknown opcode making a one-word command, and keeps every
command until it is seen to complete:

- a FENCE read that returns the value of a pending FLUSH completes that FLUSH
  and every command pushed before it, unless the value is that of the last
  FLUSH already known done, which FENCE may still hold;
- a beat of a draw taken on the tile port shows that its DRAW_BEGIN has
  executed, so it completes that DRAW_BEGIN and every command before it.
  Commands execute in FIFO order, and a whole-surface command finishes
  before the next one starts (Command front end microarchitecture, section
  "Command path").

A DRAW_BEGIN counts as begun from its push until the end-of-draw beat of its
draw id is taken, and its draw as open from the first beat taken until then.
A reset empties the record. The record errs toward work still pending, because
it never sees a command finish inside the block.

The controller is taken to be reset with the block, so the model raises
``qreq_ni`` as soon as it sees ``rst_ni`` low. A test that wants a request
pending at the release sets ``keep_request_in_reset``, and lowers ``qreq_ni``
during the reset with ``lower_in_reset`` when it is high. Called during such a
reset, ``raise_in_first_cycle(percent)`` raises ``qreq_ni`` that percentage of
a period after ``rst_ni`` rises.

Tests use ``lower``, ``wait_answer``, ``raise`` and ``wait_run`` for single
steps (``wait_run`` also waits out a reset and the exit from it), or
``request(accepted, denied, hold)`` for a whole handshake that holds the
answer for ``hold`` cycles. ``start_random`` makes the model request on its
own after random gaps of ``min_gap`` to ``max_gap`` cycles, holding each answer
for ``min_hold`` to ``max_hold`` cycles. A test that pushes work during random
requests brackets each push with ``traffic_begin`` and ``traffic_end``, so a
push and a request never overlap and the reference model holds exactly the
work the block has taken when it accepts.

A test hands the model a ``cz_quiesce_check`` in ``accept_check``, whose
``at_accept`` task runs while the block is quiesced, before ``qreq_ni`` rises.
The top-level tests use ``cz_quiesce_image_check``. It brings the reference
model up to date, requires that nothing is owed and that the AXI memory is
quiet, reads STATUS (bit 3 set, and not busy with no context in use when
nothing is held) and compares memory with the model without a DECOMPRESS.
Every metadata entry must have zero spare bits, CLEARED blocks beyond the
sample count and RAW or CLEARED blocks below it. A RAW block must hold the
model's depths, a CLEARED block must stand for samples that all equal the
clear value, the stencil must match or, with ``stencil_cleared`` set, equal
the stencil clear value, and the bounds must bracket the defined samples.
Twenty cycles later PWR_STATUS must read zero.

Checks in ``tb_top``
--------------------

While ``rst_ni`` is low and for two cycles after it rises, every ready and
valid output, ``apb_pready_o``, ``irq_o`` and ``qactive_o`` must be low. HiZ
answers and results must stay valid and stable until taken, and the answer
code must be defined. The shader ports are checked by the shader model.

Tests
-----

A test is a task ``test_<name>(cz_env env)`` in ``dv/tests/test_<name>.svh``
whose file ends with the line ```CZ_TEST(<name>)``. The file is listed in
``dv/tests/tests.svh`` with an ``include`` line. ``tb_top`` resets the block
for 16 cycles, runs the test named by ``+TEST``, and prints ``TEST PASSED``
when the test made at least one check and no error was raised. An unknown
name stops the run with ``$fatal``.

.. code-block:: sh

   dv/tb/run_test.sh regs          # seed 1
   dv/tb/run_test.sh cmd_errors 7

The script builds ``build/tb`` with Verilator when a source is newer than the
binary, runs with ``+verilator+rand+reset+2``, the seed and
``+verilator+error+limit+100``, and keeps the log in
``build/tb/logs/<test>_<seed>.log``. Its exit code is 0 only when the log
holds ``TEST PASSED`` and no error, assertion failure or fatal message. A run
of the script goes on until its hundredth error, so one log shows every
failing check up to that count. ``scripts/regress.py`` sets no error limit,
and Verilator's default of one stops each of its runs at the first ``$error``
or failed assertion. Parallel runs share one build, which a lock file
serializes.

.. list-table:: Directed tests
   :header-rows: 1

   * - Test
     - Covers
   * - ``regs``
     - Reset value and access type of every register (STATUS as it reads
       after the reset exit), PSLVERR on undefined offsets and read-only
       writes, IRQ enable, status and W1C for the fence,
       AXI error and command error sources, AXI error capture of a failed
       metadata write, byte counters against the memory model, PERF_CLEAR,
       reset of every register, accesses started on the edge where ``rst_ni``
       rises, and a Q-channel request on the idle block, which is accepted
   * - ``cmd_errors``
     - Every malformed-command case of the command error table with its code,
       opcode, count and IRQ_STATUS[2], an unknown opcode followed by a
       command that still executes, the query result of a slot with no draws,
       and FIFO overflow behind a FLUSH held by an open draw

Regression and CI
-----------------

``make test`` runs ``scripts/regress.py`` on ``dv/regress.list``. Every unit
bench has its own Verilator build, and all top-level tests share one build of
``tb_top``, so a full run makes one build per unit bench and one top build.
Every unit bench runs with ``+verilator+seed+1``. The metadata cache bench
seeds its own stimulus from ``+SEED`` (4711 by default), so its ``meta_seed``
rows run other stimulus with the same build. ``JOBS`` counts processors. A unit build takes two, the top build up to four
and a test run one, and a build that waits goes ahead of runs. Builds start longest first and each test
starts as soon as its own build is done, longest first among the tests that
are ready, from the processor times in ``dv/regress.times``. That file is
written by ``scripts/regress.py --save-times`` from a full run and only sets
the order. It is not in the repository, and without it the top build
starts first and tests start in list order.

Every build carries line and user coverage (``--coverage-line
--coverage-user``), and every run writes ``build/coverage/<test>.dat``, so
``make coverage`` needs no second run of the suite. Only the RTL carries
counters, because ``dv/coverage.vlt`` turns coverage off for every file under
``dv/``. The code that runs once
at construction is compiled with ``-O0`` and the rest with ``-O1``.

With Verilator 5.052 a ``case`` item or ``if`` arm that ends in ``return``
keeps a count of zero however often it runs, as the decoder's command lengths
and the lane's compare function did. RTL functions therefore assign their
result in each arm and return it once at the end.

Verilator rewrites every generated file, even one whose content did not
change. The script therefore gives each unchanged file its old time back
before it calls make, and only the files that a change touched are compiled
again. A changed makefile or make flag drops every object. ``make mutants``
uses the same mechanism with ``--seed-build``: each mutant copy starts from
the build folder of ``make test`` and compiles only the files its fault
changed.

The CI script ``.ci/run`` checks that every tool it needs is installed (a
missing tool fails the run), starts ``make formal`` in the background, then
runs ``make lint``, ``make elab``, ``make test``, ``make coverage`` and ``make
mutants`` in turn, and finally waits for the proofs. Every step runs even when
an earlier one failed, so one run reports every failure, and the script fails
at the end if any step failed. It prints the time of each step.

With coverage on, a change to the testbench or the models renumbers the
coverage points, so most of the top build is compiled again (586 processor
seconds after a change to the reference model, against 734 for a full top
build). A one-line RTL
fault keeps the numbering. A mutant of the AXI manager (row M06 on
``unit/axi``) compiled in 15 processor seconds from the seed build against 68
for a full build of its bench, and a mutant of the power controller (row M39
on ``top/pwr_drain``) recompiled three files of the top build in 33 processor
seconds against 734. Both were run with ``scripts/regress.py`` in a copy of
the repository, not through ``make mutants``, and both test runs failed on the
fault.

The last complete ``.ci/run`` on a clean clone took 1,779 s, beside a layout
run on four cores. Its steps took 25 s (lint), 48 s (elab), 1,261 s (test),
5 s (coverage) and 440 s (mutants), with ``make formal`` beside them in its
own process group. The test step took 4,235 processor seconds. All 129
entries passed, every one with
coverage except the two scene tests. Each log ends with the time of its
simulation as Verilator reports it at ``$finish``. The table below lists the
longest runs of an earlier complete run of 117 entries, which took 881
processor seconds in all.

.. list-table::
   :header-rows: 1

   * - Test
     - Wall clock
     - Processor
   * - ``scene_window``
     - 95 s
     - 69 s
   * - ``scene_small``
     - 65 s
     - 33 s
   * - ``meta_thrash``
     - 49 s
     - 46 s
   * - ``tile_history_interlock`` (seed 2)
     - 44 s
     - 37 s
   * - ``tile_history_interlock`` (seed 1)
     - 42 s
     - 35 s
