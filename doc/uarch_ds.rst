Depth-stencil datapath
======================

The datapath (``cz_ds``) takes one request of 32 samples per clock, reads the
request's bank word from the tile cache, tests every lane, writes the merged
word back and returns the pass mask on the result port. Requests are handled
strictly in arrival order and never overtake each other. Three units sit in
front of it. The packet join (``cz_pkt_join``) pairs each packet with the tile
job at the head of its queue. The ordering scoreboard (``cz_sb``, described in
its own note) sends late packets through the shader and merges early packets
and released late quads into one stream. The export stage (``cz_ds_export``)
converts exported depths of D24 surfaces to integers.

A request is an early packet, a late quad or a bubble. A late quad carries
``is_quad``, its ``quad_index`` and coverage on its own ``4m`` lanes only, and
is tested like a packet. A bubble carries only a tile release. The scoreboard
always finds a packet or quad to carry a release and sends no bubble in this
release, but the datapath handles one as described below.

Pipeline
--------

A request moves through six stages after the cycle in which its read is
accepted. Nothing after the read stalls, because the tile cache returns read
data exactly ``TcReadLatency`` cycles after the accept and cannot hold it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - Issue
     - 0
     - Read accepted, context state selected by ``ctx`` and facing, request captured
   * - Read 1
     - 1
     - Lane depths canonicalized and converted to order, bounds and clamp values too
   * - Read 2
     - 2
     - Lane depths compared with both clamp limits, clamp limits compared with each other
   * - Read 3
     - 3
     - Read data arrives and is registered, clamp applied, forwarding sources matched
   * - Forward
     - 4
     - Stored word chosen from the read data or a recent result, converted to order
   * - Test
     - 5
     - Lane test with the older request's result fed back when both address one word
   * - Write
     - 6
     - Word written to the tile cache, result queued, pass count taken
   * - Count
     - 7
     - Context counter updated
   * - Release
     - 8
     - ``release_valid_o`` pulsed

Depths are kept in order form (``depth_order``) from read 1 to the write stage,
so every compare is a plain unsigned 32-bit compare. The written word is
converted back to the surface format at the output. Each stage holds at most
one 32-bit compare in depth. The test stage has three of them side by side
(stored against both bounds, incoming against stored).

Issue and backpressure
----------------------

We issue a read only when the result queue has room for it. A credit counter
starts at the queue depth, drops by one for every accepted read and rises by
one for every result taken at the port. ``tc_rd_valid_o`` is the request valid
gated by a nonzero credit, and ``req_ready_o`` is ``tc_rd_ready_i`` gated the
same way, so no valid ever waits on a ready.

The result queue holds eight entries. With results taken every cycle one entry
is occupied and six requests are in flight, so the credit never runs out and
the datapath runs at one request per clock. With ``res_ready_i`` low the
pipeline drains into the queue and the request port closes.

Forwarding
----------

Two requests to the same bank word (same slot and packet slot) are common, and
we forward rather than stall. The younger request must see every older result
that the tile cache may not yet show in its read data. We assume a read
accepted in cycle c returns every write presented in cycle c-2 or earlier, so
the window to cover is from one cycle before the younger read to the cycle the
younger request reaches the test stage.

* The result register of the test stage (the write stage) is fed straight back
  into the test stage of the next request. This covers the request directly in
  front and is the only forwarding path in the test loop.
* Every result of the last five cycles is kept in a history shift register
  with its address and a stencil-valid flag. The forward stage takes the
  youngest match among the write stage and the history, else the read data.
* The matches are computed one stage early, against the stages that become the
  sources, so the forward stage is a one-hot mux.

The history stays in flops. Its five addresses are compared with the read
address in every clock, and its data is a five-deep delay line of 1,280-bit
words. No register file is that shallow, and a ``cz_ram_1r1w`` in its place
would add a read register as wide as an entry and a bypass for the result
written in the same clock, which is more than the history it replaces.

Depth and stencil are selected separately. A request without ``use_stencil``
does not write stencil, so its stencil is never a forwarding source, and the
stencil of a younger request comes from an older source or from the read data.
Every request enters the history, including those that skip the write, because
its word is still the current content of that address.

Bubbles and late quads
----------------------

A bubble (``bubble`` set) is issued like any request. Its coverage is cleared
at issue, so it reads its word, tests no lane and writes nothing, and it
leaves the write stage without a result. Its credit is returned at the write
stage instead of at the result port. Its ``release_tile`` reaches the counters
and the release pulse like that of a packet. A bubble costs one read slot,
which is cheaper than a separate release path that would have to be ordered
against the requests in flight.

Late quads need nothing special. Their result carries ``is_quad`` and
``quad_index`` from the request, their passing lanes are added to the context
counter and so to the query counts, and they count in ``samples_tested_o`` and
``samples_passed_o``. ``quad_late_o`` pulses with those counts for every late
quad tested, bubbles excluded, and drives PERF_QUADS_LATE.

Lane test
---------

Each of the 32 lanes is one ``cz_ds_lane``. A covered lane that fails the
bounds test changes nothing. Otherwise the stencil test (when ``use_stencil``)
and the depth test (forced to pass when ``force_pass``) select the fail,
depth-fail or pass operation. The stencil is merged under the write mask, and
the depth is written when both tests pass and depth write is on. The pass bit
is covered and bounds and stencil and depth.

Write-back policy
-----------------

A request writes its word only when some lane has a write enable, that is a
depth write or a stencil operation other than KEEP with a nonzero write mask.
A write enable whose value happens to equal the stored value still writes.
Requests with no write enable leave the tile cache untouched, so the slot
does not become dirty through them. ``tc_wr_stencil_o`` follows ``use_stencil``.

Counters and release
--------------------

The write stage counts covered and passing lanes. The counts appear on
``samples_tested_o`` and ``samples_passed_o`` one cycle later for exactly one
cycle, and the passing count is added to the request's context counter in the
same cycle. ``release_valid_o`` is pulsed one cycle after the add, so a
context freed on that release already sees its full count. A clear of one
context and an add to another in the same cycle both take effect. A clear of
the context being added to is a protocol error and is asserted against.

.. list-table::
   :header-rows: 1

   * - Output
     - Timing after the write stage
   * - ``tc_wr_valid_o``
     - 0
   * - ``samples_tested_o``, ``samples_passed_o``, ``quad_late_o``
     - 1
   * - ``ctx_count_o`` includes the request
     - 2
   * - ``release_valid_o``
     - 2

Packet join
-----------

The join keeps a 64-entry queue of tile jobs. A packet is taken only when a job
is at the head, and it leaves as a datapath request with the job's slot,
context, facing and ``use_stencil``, and ``force_pass`` set for an ACCEPT tile.
The packet with ``last`` set pops the job and carries ``release_tile``. The
request leaves as a ``pkt_req_t`` with the job's layer and tile coordinates
beside it, which the scoreboard needs for the quad positions of its shader
requests. The output is a two-entry queue, so ``pkt_ready_o`` does not depend
on the scoreboard's ready in the same cycle, and one packet passes per clock.

Export conversion
-----------------

``cz_ds_export`` sits between the scoreboard and the datapath. A request is
converted when it is a late quad (``is_quad`` set, not a bubble) of a context
with ``depth_export`` on a D24 surface. Every other request, and every request
on a D32F surface, passes unchanged, because the datapath canonicalizes every
lane anyway. All 32 lanes of a converted request are converted. Lanes outside
the quad are uncovered, so their values do not matter.

For a float ``f`` in [0, 1) with mantissa ``M`` (hidden bit included) and
biased exponent ``e``, ``f x 16777215`` is ``M x (2^24 - 1) / 2^s`` with
``s = 150 - e``, at least 24. The product splits without a carry into a high
half ``M - 1`` and a nonzero low half ``2^24 - M``. The integer part is
therefore ``(M - 1) >> (s - 24)``, and the round bit is bit ``s - 25`` of
``M - 1``. The low half makes the sticky bit set for every ``s`` above 24, so
a tie is only possible at ``s = 24`` and happens exactly at 0.5, which rounds
up to 8388608. Shifts above 24 give 0. Negative values, NaN, -0 and
denormals give 0, and values of 1.0 and above, +infinity included, give
0xFFFFFF.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Split
     - Conversion decided from the context and format. Per lane, zero and
       saturation classified, ``M - 1`` and the shift formed
   * - Round
     - Per lane, the barrel shift and the round bit
   * - Output
     - Per lane, the 24-bit increment, registered as the output

A converting request keeps its per-lane intermediates in its depth field, so
each stage holds one request. Each stage has its own valid, and a stage takes
a new request when it is empty or its successor takes its own. One request
passes per clock, and the ready chain to the scoreboard is three gates long.

Decisions
---------

* Forwarding instead of stalling for back-to-back requests to one word.
* A word is written back only when some lane has a write enable.
* An inverted clamp range (minimum above maximum in order) gives the clamp
  maximum for every lane, as ``min(max(z, lo), hi)`` does.
* The stencil test and update follow the request's ``use_stencil``, not the
  context's ``stencil_enable``. The two are equal when the HiZ unit sets them.
* The context's bounds and clamp values are canonicalized again in read 1.
  This costs nothing and keeps a D24 value with a nonzero top byte correct.
* The design checks ``TcReadLatency == 3`` at elaboration, because the three
  read stages carry the clamp work.

Verification
------------

The unit testbench (``tb_cz_ds``) drives random requests against a tile cache
model with a fixed read latency, random read refusals and writes that become
visible to reads only two cycles later. Requests often address the word of the
previous request or one of the five before it. The reference model computes
each lane from the fine test rules on numeric values (D32F decoded to real
numbers), independently of the RTL. It checks every pass mask, every written
word, every release and its order against the write, the context count at
each context's last release and after every phase, the perf sample sums, and
the whole tile cache contents after every phase.

.. list-table::
   :header-rows: 1

   * - Phase
     - Format, MSAA
     - Read ready, result ready, request rate, same word (percent)
   * - d24 random
     - D24, 4x
     - 80, 70, 85, 40
   * - d32f random
     - D32F, 2x
     - 80, 70, 85, 40
   * - d32f heavy backpressure
     - D32F, 1x
     - 40, 25, 95, 50
   * - d24 same word
     - D24, 4x
     - 100, 100, 100, 80
   * - d32f full rate
     - D32F, 4x
     - 100, 100, 100, 40
   * - reset in traffic
     - D32F, 4x
     - 80, 60, 90, 40
   * - rate
     - D32F, 4x
     - 100, 100, 100, 60

The rate phase must accept a request in every cycle that has one, that is 32
samples per clock. A fifteenth of the requests are bubbles, with random
coverage that must be ignored and usually with ``release_tile``, and a fifth
are late quads. The PERF_QUADS_LATE strobe is summed and checked against the
model.

The export stage has its own testbench (``tb_cz_ds_export``, ``unit/ds_export``
of ``make test-unit``). Its reference multiplies in double precision, where a
float32 times 16777215 is exact, and rounds the fraction half to even. Random
requests of all kinds pass with random valid and ready in D24 and D32F, and
converted lanes draw from zeros, negative values, NaN, infinities, 1.0, 0.5,
denormals, values near 1.0, values near steps of the D24 grid and values
where a float32 multiply would round differently from the exact product
(0x3E800002 gives 4194305). The reference is first checked against four
values worked out by hand. Two sweeps convert every float of exponent 126
(the range [0.5, 1), where the only tie lies) and of exponent 102 (where the
result turns from 0 to 1). With the fixed seed the test converts 16,959,776
lanes, 4,304 of them ties, and passes. A full-rate phase must pass one request
per clock.
