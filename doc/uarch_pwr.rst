Power controller microarchitecture
==================================

The power controller (``cz_pwr``) sits in ``cz_top`` on the free-running
clock. It gives each of the eight units its own gated clock through
``cz_clock_gate``, and it runs the Q-channel: the deny decision, the drain and
the accept. The units themselves know nothing of gating. The only hook in a
unit is the command front end's ``quiesce_i``, which stops commands and tiles.

Clock enables
-------------

A unit's enable is the OR of its own work and a short hold.

- *Work* is the unit's ``idle_o`` low, or any valid or strobe toward the unit
  high. The wake terms are built in ``cz_top`` from the same wires that feed
  the unit, so a transfer offered to a gated unit enables the clock edge at
  which it is taken. No ready waits for a wake-up and no rate changes.
- The *hold* is a counter per unit, loaded with ``HoldCycles`` (4) while the
  unit works and counted down after. It covers single-cycle strobes that a
  unit registers at its last working edge and that its ``idle_o`` does not
  count, so they are cleared before the clock stops.
- The command front end receives strobes from every other unit (commit,
  end-of-draw, release, clear done, AXI errors and beats, performance events),
  so its work also includes every other unit's enable. Its gate also takes
  ``apb_psel_i``, so both phases of an APB access are clocked and the
  registers answer without wait states. That term is left out of the enable
  shown in PWR_STATUS, or every read of the register would see it set.

The block is idle when every unit reports idle and no wake term is high. The
wake terms hold every tile, packet, shader return and AXI response valid at
the ports, and the command front end reports idle with words held in its FIFO
while quiesced, so this is the idle of the specification. ``cz_pwr`` builds it
once as ``block_idle_o``. The command front end registers it for STATUS[0] and
PERF_BUSY_CYCLES, and the checks below use the same signal.

When the block goes idle, every unit but the command front end is off after
``HoldCycles`` cycles, and the command front end after twice that. The
assertion ``pwr_off_after_idle`` checks the 16-cycle bound in every test, and
a simulation-only monitor prints the worst delay per unit at the end of each
run (it restarts at each reset). The worst figures over the top-level tests
of ``make test-top`` are below, against the target of 16 cycles.

.. list-table:: Cycles from the block going idle to the clock enable falling
   :header-rows: 1

   * - Unit
     - Worst
   * - ``cz_cmd``
     - 8
   * - ``cz_meta_cache``
     - 3
   * - ``cz_hiz``
     - 1
   * - ``cz_tile_cache``
     - 1
   * - ``cz_pkt_join``
     - 0
   * - ``cz_ds``
     - 4
   * - ``cz_clear``
     - 4
   * - ``cz_axi_mst``
     - 4

A zero means the unit was never still on when the block went idle, because
its hold had run out while other units finished.

.. list-table:: Wake terms
   :header-rows: 1

   * - Unit
     - Woken by
   * - ``cz_cmd``
     - tile valid, APB select, any other unit enabled
   * - ``cz_meta_cache``
     - lookup, widen, eviction update, clear update, maintenance, META read
       data and write response
   * - ``cz_hiz``
     - lookup result, reservation done
   * - ``cz_tile_cache``
     - reservation, datapath read and write, release, maintenance, TILE read
       data and write response, decode request of the clear engine
   * - ``cz_pkt_join``, ``cz_sb``, ``cz_ds_export``
     - tile job, packet valid, shader return valid
   * - ``cz_ds``
     - request, tile-cache read data, context count clear
   * - ``cz_clear``
     - command, maintenance done from either cache, CLEAR read data and write
       response, decode result from the tile cache
   * - ``cz_axi_mst``
     - read and write requests and data of any stream, R and B valid

The clear engine decodes through the tile cache's decoder. Its request
wakes the tile cache, and the tile cache reports busy from the accepted
request until the clear engine has taken the result, so the clock stays on
for the whole decode. The clear engine is busy for its whole walk, and the
result valid is in its wake terms as well. ``top_decode_clocked`` asserts
that the tile cache's enable is high whenever a request or a result is
offered. The drain's flush is a FLUSH, which decodes nothing, so the drain is
unchanged.

Shared state (``surface_o``, ``ctx_o``) is a level from the command front end.
A unit copies it into a register outside a valid transfer only where the
register loads on every edge of the unit's clock and the surface changes only
with the unit's caches flushed and invalidated. These are the tile cache's MSAA
copy for the bank routing (one stage) and the metadata miss handler's surface
end address (three stages). A unit that is gated while the surface changes
takes the new value within those edges of its own clock, before any transfer
that uses it, and assertions in both units check it.

The tile-cache banks, the metadata tag and entry arrays and the AXI address
rings have their chip enables (``ce_i`` of ``cz_ram_sp``, ``re_i`` and
``we_i`` of ``cz_ram_1r1w``) high only for a read or a write. With the ASAP7
macros a bank slice is enabled only when it is read or one of its slices is
written. PWR_STATUS[7:0] shows the tile-cache bank enables.

Q-channel
---------

``qreq_ni`` passes through a two-flop ``cz_sync`` that resets low, that is to
a request. ``qaccept_no`` and ``qdeny_o`` are flops loaded from the next
state, so they never glitch.

.. list-table:: States of ``cz_pwr``
   :header-rows: 1

   * - State
     - Leaves when
     - To
   * - ``Q_RUN``
     - request seen, with a command pending or a draw open
     - ``Q_DENIED``
   * -
     - request seen otherwise
     - ``Q_RETIRE``
   * - ``Q_RETIRE``
     - command front end, HiZ tester, packet join and datapath idle
     - ``Q_FLUSH``
   * - ``Q_FLUSH``
     - clear engine takes the flush
     - ``Q_FLUSH_WAIT``
   * - ``Q_FLUSH_WAIT``
     - clear engine done
     - ``Q_SETTLE``
   * - ``Q_SETTLE``
     - every unit idle, the AXI manager included
     - ``Q_STOPPED``
   * - ``Q_STOPPED``
     - request released
     - ``Q_RUN``
   * - ``Q_DENIED``
     - request released
     - ``Q_RUN``

``quiesce`` is high in every state but ``Q_RUN`` and ``Q_DENIED``. It holds
``tile_ready_o`` low and keeps the decoder from popping the FIFO, and it reads
as STATUS[3].

Drain
-----

The deny rule leaves nothing to stop in the decoder: it is idle, the FIFO is
empty and no draw is open when the drain starts. Tiles already taken run on,
their packets are taken and their late quads return, and the contexts retire
in the usual way. While ``quiesce`` is high the command front end reports idle
with words in its FIFO, so its ``idle_o`` then means that every context has
retired, the tile pipeline is empty and no query result is pending.

The flush is the clear engine's FLUSH. ``cz_top`` muxes the drain's request
onto the clear engine's command port, and routes ``done`` to the drain while
``quiesce`` is high and to the decoder otherwise. The decoder cannot have a
command in the clear engine then, so the two never meet (``top_flush_alone``).
The decoder's FENCE and IRQ are untouched because it never sees the done.

The clear engine is always idle when the flush is offered. The drain offers
it only after the command front end reports idle, and the decoder leaves its
wait for a clear in the clock that the clear engine returns to idle. So
``Q_FLUSH`` never waits for ``flush_ready_i``, and that arm is waived in
coverage. The state type has seven states in three bits, and the default arm
that recovers from the unused encoding is waived too.

After the flush the drain waits for every unit to report idle. The AXI
manager is idle only when every burst has had its last response, so the
accept follows the last write response of the write-backs.

Reset
-----

``cz_pwr`` resets to ``Q_STOPPED`` with ``qaccept_no`` and ``qdeny_o`` low,
as the low-power interface requires of a device in reset, and with the hold
counters at zero. The block leaves reset quiesced and exits as from any other
stop once the synchronizer shows ``qreq_ni`` high. The synchronizer resets low
because a high reset value would show a low ``qreq_ni`` as high for two cycles
and take the block out of ``Q_STOPPED`` with the request still low. Its first
sample is loaded by the edge that opens the ports, so with ``qreq_ni`` high
the exit comes two edges later, on the fifth edge after ``rst_ni`` rises.
A flag register is cleared by the reset and set in the
first cycle after its release. Every gate is open while the flag is low, so
the units see clock edges in reset as they would ungated, and ``qactive_o``
is low for the same time. The gates and ``qactive_o`` take the flag and not
the reset, so the synchronized reset drives reset pins only. Assertion attempts
started before a reset in mid-traffic are cut off by those edges, and
registers without reset load their inputs as without gating. The reported enables
leave that term out, so PWR_STATUS reads zero from the first cycle after
reset on an idle block.

Checks
------

``cz_pwr`` asserts that a unit with work or an offered valid has its enable
high, that every enable is low 16 cycles after the block went idle, that the
command front end runs whenever another unit runs, and the handshake rules of
the Q-channel, on both sides. The rules of the low-power interface are also
checked against the pin ``qreq_ni``, at the edge that made each change,
because the controller holds the pin until it sees the answer:

- ``qaccept_no`` falls only while ``qreq_ni`` and ``qdeny_o`` are low, and
  rises only while ``qreq_ni`` is high and ``qdeny_o`` low.
- ``qdeny_o`` rises only while ``qreq_ni`` is low and ``qaccept_no`` high,
  only from the decision in ``Q_RUN``, and falls only while both are high.
- Both outputs are low from the first clock edge in reset.

``cz_top`` asserts that a gated unit shows no output valid, that no tile is
taken while quiesced and that the AXI port is quiet while quiesced.
