Ordering scoreboard microarchitecture
=====================================

The ordering scoreboard (``cz_sb``) sits between the packet join and the
datapath. It sends every packet that needs no shader straight on as one early
request, splits every late or converted packet into quads, keeps each quad in
one of 256 entries from its shader request until it is released, and merges
released quads with early packets into the single in-order request stream of
``cz_ds``. Quads at one quad position are released in primitive order, and
every tile visit drops its tile reference exactly once, after its last packet
and its last quad.

We build it from five parts:

- the lookup pipeline ``cz_sb_lookup`` (stages C, R, S and W), which routes
  packets, splits quads, allocates tags and links each new entry behind the
  youngest older entry on its position;
- the entry table ``cz_sb_table``, which holds the entry state, the free list,
  the ready queue and the release pick (stage P);
- the visit records ``cz_sb_visit``;
- the release datapath ``cz_sb_release`` (stages M and F), with the entry
  payload RAM and the return buffer behind ``cz_sb_ram``;
- the merge and output queue in ``cz_sb`` itself.

Every state element below is a register that is read at the start of a cycle
and written at its end. "Same cycle" therefore means that a reader sees the old
value and needs a bypass.

Positions and keys
------------------

A quad position is fixed by the tile-cache slot, the packet slot and the quad
index, because a tile's slot stays reserved while any of its quads is
outstanding and two visits of one tile share the slot. The entry key is the
11-bit ``{slot, pkt_slot}`` and the entry also keeps its 3-bit quad index. The
packet lookup compares keys only. The quad lookup then narrows the packet match
to one quad index.

An early packet is converted when an entry with its key is valid, or one is
about to be written, which means that some quad of its packet slot is
outstanding. Its coverage does not enter the test, so a packet can be converted
by a late quad on a quad it does not cover. A packet with zero coverage is
never split, whatever its draw, and leaves as one early request with an empty
mask.

Lookup pipeline
---------------

Stages C and R move one packet per clock and stage S one quad per clock.
Stage W never stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Holds
     - Work
   * - C (compare)
     - the packet taken from ``in_i``
     - key compared with all 256 entry keys, ANDed with valid. The 256-bit
       match vector is corrected for this cycle's release and allocation and
       registered into R. The late flag is taken from ``ctx_i``
   * - R (route)
     - the packet and its match vector ``V_R``
     - conflict = OR of ``V_R``, or the entry in W has the key, or the packet in
       S has the key. The packet goes to the early queue, or to S when it has
       a covered quad and is late or in conflict. Visit records are updated
   * - S (split)
     - one packet being split, its vector ``V_S``, the mask of quads left
     - lowest quad left is chosen. Tail = ``V_S AND tail AND (quad == q)``,
       encoded to a tag, replaced by the W entry when it has the same key and
       quad. A tag is allocated. Lanes are picked and canonicalized
   * - W (write)
     - one new entry with its tail
     - entry written, old tail unmarked and linked, payload RAM written,
       shader request pushed

C holds while R holds. R holds when its target cannot take the packet: the
early queue is full, or S is busy with a packet whose last quad does not leave
this cycle, or the packet opens a visit record and none is free. S holds when
no tag is free or when the shader request queue might overflow, that is when
its count plus a valid W reaches its depth of four. A packet moves from R into
S in the cycle in which the last quad of the previous packet leaves S, so a
stream of late packets keeps S busy every clock.

The held match vectors (``V_R``, ``V_S`` and the vector being loaded into R)
always equal the set of valid entries with their key. Every cycle the entry
released in P is cleared in all of them, and the entry written in W is set in
each one whose key equals the W key. The compare in C reads the table as it was
at the start of the cycle and gets the same two corrections on its way into R.

Conflict is decided in R from ``V_R`` and two bypasses. The W entry is not yet in
``V_R``, and the quads still waiting in S are not yet in the table. An early
packet can therefore never pass a quad that was allocated or is still to be
allocated before it.

Shader requests
~~~~~~~~~~~~~~~

W pushes one ``shader_req_t`` per quad into a four-entry queue toward the
port. ``quad_x`` is ``4 tile_x`` plus the quad column and ``quad_y`` is
``4 tile_y`` plus the quad row in the tile.

==== ========================== ========================
MSAA Quad column                Quad row
==== ========================== ========================
1x   ``q mod 4``                ``2 pkt_slot + q div 4``
2x   ``q``                      ``pkt_slot``
4x   ``2 (pkt_slot mod 2) + q`` ``pkt_slot div 2``
==== ========================== ========================

The request carries lanes ``4mq`` to ``4mq+4m-1`` as elements 0 to ``4m-1``,
with depths canonicalized in S, and zeros above. ``draw_id`` comes from
``ctx_i`` in C.

Tail lookup and linking
~~~~~~~~~~~~~~~~~~~~~~~

The tail of a position is the youngest valid entry on it, and it carries the
tail bit. S picks the tail from ``V_S`` and the tail bits. The only allocation
S cannot see in the table is the one in W, so the W entry wins when its key and
quad index match. W writes the new entry with its tail bit set and clears the
tail bit of its predecessor ``T``.

W links ``T`` only if ``T`` is still valid and is not released by P in the same
cycle. It then sets ``T``'s successor pointer to the new tag and marks the new
entry waiting. Otherwise the new entry starts with its predecessor done.

The successor pointer is written only together with an entry write, although
the W registers keep the last tag and predecessor between writes. A pointer
therefore changes only when a new entry is linked behind it (assertion
``link_only_on_write``).

Tag reuse
~~~~~~~~~

A tag released in cycle ``t`` enters the freed-tag queue at the end of ``t``.
S can allocate it in ``t+1`` at the earliest and W writes it in ``t+2``. Every
place that can name a tag from an earlier lookup is cleared or finished before
that:

- the match vectors lose the tag at the end of ``t``;
- a tail found by S in ``t`` is used by W in ``t+1``, where the released tag
  reads as not valid, so no link is made;
- the ready queue and the chain register hold only returned entries that are
  not released, and P removes a tag when it releases it;
- both RAM reads of a released tag are issued in ``t``.

A freed tag is therefore never matched, linked or read as its new use.

Entry table
-----------

.. list-table:: Entry state, 256 entries in flops, indexed by tag
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Allocated in W, cleared in P
   * - ``key``
     - 11
     - ``{slot, pkt_slot}``
   * - ``quad``
     - 3
     - Quad index in the packet
   * - ``tail``
     - 1
     - Youngest valid entry on its position
   * - ``returned``
     - 1
     - The shader return is in the return buffer
   * - ``waiting``
     - 1
     - The predecessor is not yet released
   * - ``has_succ``, ``succ``
     - 1, 8
     - Successor linked behind this entry
   * - ``visit``
     - 8
     - Visit record of the quad

.. list-table:: Other tables
   :header-rows: 1

   * - Table
     - Size
     - Contents
   * - Free list
     - counter of 9 bits and a 256 x 8 tag queue
     - Tags never used since reset are handed out by the counter, freed tags
       by the queue. Only the pointers and the counter are reset
   * - Ready queue
     - 256 x 16 tag queue and a head register
     - Returned entries that were not waiting at their return, each tag with
       its visit record. P takes the registered head
   * - Chain register
     - 1 + 8 + 8
     - The returned successor of the entry released last cycle, with its visit
       record
   * - Visit records
     - 256 x (busy, count of 5 bits, last seen)
     - One per visit that has had a late quad. The lowest free record is
       found by a balanced tree (``cz_sb_pick``)
   * - Payload RAM
     - 256 x 64 (52 used), two banks of 128 x 64
     - Packet tag, quad index, slot, packet slot, context, ACCEPT, facing,
       stencil use and the request coverage, written in W
   * - Return buffer
     - 256 x 576 (528 used), two banks of nine 128 x 64 slices
     - Return coverage and 16 depths, written at the return

Both RAMs are read once at release and written once per use of a tag. The
banks are selected by tag bit 7 and each bank is a ``cz_ram_1r1w``, so a write
and a read can happen in every cycle.

Tag queues
~~~~~~~~~~

The free list and the ready queue are tag queues (``cz_sb_queue``). Each one
keeps its words in a 256-entry RAM of the same banked build as the payload
RAM and puts a four-entry queue in flops at its head. The head queue is what
the pop side sees, so the pop data always comes from flops.

- A pushed word goes straight into the head queue when the RAM holds nothing
  and the head queue has room for it next to the word landing from a RAM read
  in this cycle. Otherwise it is written to the RAM. The head queue takes two
  words in one cycle in that case, the landing word first.
- A RAM read is issued whenever the RAM holds a word and the head queue has
  room for it, counting the read in flight. The word lands in the head queue
  one cycle later.

A push is therefore visible at the pop side in the next cycle whenever the
queue holds fewer than four words. A word written to the RAM takes two more
cycles to reach the head queue, but a word is written to the RAM only behind
at least four older words, and the head queue refills at one word per clock.
The head queue is thus never empty while the RAM holds a word (assertion
``queue_ram_behind_head``). The order of the words and the cycle of every pop
are those of a plain queue, and neither the stalls nor the bypasses of the
pipeline change.

Returns and release
-------------------

``sh_ret_ready_o`` comes from a flop that is cleared by ``rst_ni`` and set
in the first cycle after its release. It stays high from then on, because
each tag has its own place in the return buffer. A return with tag
``Y`` writes the buffer, sets ``returned`` and, when ``Y`` is not waiting,
pushes ``Y`` into the ready queue. When P releases ``Y``'s predecessor in the
same cycle, ``Y`` still reads as waiting on the return side, and P takes ``Y``
into the chain register instead. We put this bypass on the P side so that the
release pick does not feed the ready-queue push.

Stage P releases at most one entry per clock. It takes the chain register if it
is valid, else the registered head of the ready queue. Both hold the visit
record next to the tag, so P reads no 256-entry array before it updates the
visit count. The head register adds a cycle from a return to its release but
refills every clock. P fires only when the release queue has room for the new
entry and for those in M and F (depth four). When P releases ``X`` it:

- clears ``valid`` and ``tail`` of ``X`` and clears ``X`` in every match vector;
- clears ``waiting`` of ``X``'s successor and loads it into the chain register
  when it has returned or returns in this cycle;
- pushes ``X`` into the freed-tag queue;
- counts the release in the release counter ``RL`` and in the visit record;
- reads both RAMs at ``X``.

The chain register goes first, so a position whose successors keep returning
in time can release from the chain in every clock. Without a limit such a
chain passes the ready-queue head forever. The table therefore counts the
releases that pass an entry waiting in the head register. After four of them
(``ChainPassLimit``) it reports no free tag to S until the head is released.
No entry can then be linked behind the chain, so the chain ends after the
entries already linked, at most ``ChainPassLimit + NumEntries - 1`` releases
after the head entry arrived, and the head goes next. The hold acts only while
a chain passes a waiting head, and the rates that ``unit/sb`` measures stay at
one per clock with it.

M receives the RAM outputs and registers them, and F pushes the two words into
the four-entry release queue, which keeps 581 bits per entry rather than a
whole request. The ``ds_req_t`` is built at the queue head. It has ``is_quad``
set, the return coverage ANDed with the request coverage, and the coverage and
16 depths placed on lanes ``4mq`` to ``4mq+4m-1``. A fully discarded quad is
released in its turn like any other and gives a request with an empty mask.

Visits and tile release
-----------------------

Packets arrive in tile order, so the open visit is the one whose last packet has
not yet passed R. A visit gets a record only when its first quad-producing
packet reaches R. The record counts the visit's quads from R (all covered quads
of the packet) to P and remembers that the last packet was seen. A tile has at
most 16 quads, so five bits hold the count.

Every busy record other than the open one has a quad outstanding, so 256
records never hold up the split before the tags run out. With 32 records a
stream of small late visits stops at about 220 quads in flight.

- A last packet that leaves early carries ``release_tile`` when its visit has
  no record or a count of zero, with this cycle's release in P taken off. Its
  record, if any, is freed in R.
- Otherwise the last packet sets ``last seen``, and the release in P that takes
  the count to zero carries ``release_tile`` and frees the record.

Every visit thus releases exactly once. The release is never earlier in the
output than the visit's last packet or last quad, because of the merge rule
below. We never need a bubble request, so ``bubble`` is always zero.

Merge
-----

Early packets wait in a two-entry early queue and released quads in the
release queue. Both feed a two-entry output queue that drives ``out_o``. The
order between the two queues follows the order of two events, the push into the
early queue and the release in P. Each early entry stores ``rl``, the value of
``RL`` including a release in P in the same cycle. ``RO`` counts the quads that
have left the release queue. The early head leaves when ``RO`` equals its
``rl``. Otherwise the release head leaves. Both counters have four bits, which
is enough because the release credit keeps at most four releases between P
and the merge.

This order is the one the position rules need. A quad released before an early
packet's R cycle leaves first, even though the packet saw no conflict. A quad
allocated after an early packet left R is released later and leaves after it.
An early packet waits only for quads already released, never for a shader
return.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``surface_i``
     - in
     - ``msaa`` selects the quad layout
   * - ``ctx_i``
     - in
     - ``late_z``, ``depth_export`` and ``draw_id`` per context
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in
     - Packets with their tile job, ``pkt_req_t``
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out
     - Early packets and released quads, ``ds_req_t``
   * - ``sh_req_valid_o``, ``sh_req_ready_i``, ``sh_req_o``
     - out
     - Shader requests
   * - ``sh_ret_valid_i``, ``sh_ret_ready_o``, ``sh_ret_i``
     - in
     - Shader returns
   * - ``idle_o``
     - out
     - No packet in a stage or queue and no valid entry

Assertions
----------

``cz_sb`` checks that a tag is allocated only when it is not valid and released
only when it is valid, returned and not waiting, that a release never overtakes
its predecessor (with a shadow predecessor pointer and a generation count per
tag), that a return hits a valid entry that has not returned, and valid and
ready stability on all four streaming ports. ``cz_sb_release`` checks that a
return never writes a return-buffer word that has not been read since its
last write, and that every release reads a written word. ``cz_sb_table`` checks
that at most ``PassLimit + NumEntries - 1`` releases pass an entry in the head
register (``head_pass_bound``).

The simulation checker ``cz_sb_check`` is bound into every ``cz_sb`` of the unit
and top-level builds. It keeps, for every quad position, the packet tags of
the packets that touch it in arrival order, and asserts that every request on
``out_o`` is the oldest packet on each position it touches (``position_order``).
An early request touches the positions of its covered quads and a released
quad touches its own.

Synthesis
---------

We synthesize the scoreboard on its own with ``make synth UNIT=sb`` (ASAP7,
slow corner, 2,222 ps). The table compares the RTL with the free list and the
ready queue as 256-entry queues in flops with the RTL that keeps them in tag
queues. Area includes the macros.

.. list-table:: Figures measured by ``make synth UNIT=sb``
   :header-rows: 1

   * - Figure
     - Tag queues in flops
     - Tag queues in register files
   * - Cells
     - 176,887
     - 145,285
   * - Area (um2)
     - 30,317.9
     - 27,041.9
   * - Register bits
     - 31,219
     - 25,189
   * - ``fakeregfile_128x64``
     - 20
     - 24
   * - Worst setup slack (ps)
     - +376.2
     - +320.1
   * - TNS (ps)
     - 0.0
     - 0.0

No path fails in either run, so the RTL needed no timing fix. The worst path
in the second run starts at ``chain_valid_q``, selects the release candidate
and goes through the successor and visit reads into the chain register. About
770 ps of it is one unbuffered select net with 37 loads, which is left for
placement to buffer. The worst port path is ``surface_i`` to ``in_ready_o``
with +376.2 ps.

The two tag queues took 33,504 cells and 6,194 register bits as queues in
flops. As tag queues they take 1,213 cells, 164 register bits and four
``fakeregfile_128x64``. The other state stays in flops because of how it is
read.

- The entry keys, quad indices, tail and valid bits are compared with a key
  in every clock.
- P reads the successor pointer of the released entry and, in the same
  cycle, the visit number and the returned bit of that successor. A RAM with
  a cycle of read latency does not fit two reads in a row within one clock.
- The visit records are searched for the lowest free record in every clock.
- The early queue, the output queue, the release queue and the shader request
  queue hold two to four words of 581 to 1,108 bits. In macros of 64 bits and
  128 rows each of them would need up to 18 macros with almost every row
  unused.

The scoreboard is budgeted at about 100,000 cells. The mapped netlist of
``make synth UNIT=sb`` has 145,285, so the block is still above its budget.
Most of the cells are in the entry table (47,013 with the tag queues) and the
lookup pipeline (41,603).

Parameters
----------

``cz_sb`` takes three parameters, whose defaults are the shipped sizes. The
formal proofs set them smaller.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NumEntries``
     - 256 (``NumSbEntries``)
     - Entries and tags, a power of two of at least 4
   * - ``NumVisits``
     - 256 (``NumVisitRecords``)
     - Visit records, a power of two
   * - ``PassLimit``
     - 4 (``ChainPassLimit``)
     - Chain releases past a waiting ready-queue head before S is held

The RAMs keep two banks at any size, with banks of at most 128 words. Tags on
the shader ports stay 8 bits wide, and a smaller build uses their low bits.

Formal proofs
-------------

``dv/formal/sb`` proves the scoreboard at reduced sizes with SymbiYosys. The
harness ``cz_sb_formal`` drives ``cz_sb`` at 4x MSAA from tile slot 0, with two
packet slots and one lane in each quad, so there are four quad positions. Each
packet is late (context 0) or early (context 1), may end its visit, and holds
under backpressure, and a visit uses each packet slot once. The shader is free:
it takes requests under any backpressure and returns any quad it holds, in any
order, after any delay, with lane 0 kept or discarded. The output ready is free
as well. The harness keeps its own shadow state rather than a copy of the RTL:

- Two packets A and B, marked by the solver in arrival order, carry bits 0 and
  1 of the packet tag, and one quad position is chosen by the solver at reset.
  ``order`` asserts that when both touch that position, B's request on it
  never leaves before A's and neither leaves twice, that A's early request
  never leaves after B's, and that a released quad of A or B carries the
  returned lane ANDed with its request lane. A and B can each be late, early or
  converted, so the property covers conversions and the early packet that
  waits behind a late packet in S.
- ``tags`` keeps a live and a returned bit per tag from the entry write in W,
  the shader return and the release in P. It asserts that W writes only a tag
  that is not live, that P releases only a live tag that has returned, that a
  shader request names a live tag that the shader does not hold, and that
  ``idle_o`` means no live tag.
- ``buffer`` keeps an unread bit per return-buffer word from the RAM's write
  and read ports and asserts that a write never hits an unread word and that
  every read hits one.
- ``progress`` tracks a tag chosen by the solver while it waits in the
  ready-queue head register, which it reaches only after it has returned and
  its predecessor has been released. It asserts that at most
  ``PassLimit + NumEntries - 1`` other releases pass it (11 at 8 tags).
- ``links`` keeps a copy of the table's successor pointers from the cycle
  before and asserts that they are unchanged after a cycle without an entry
  write.

``links`` is proved by k-induction, because the property follows from one
step of the table. The other properties are bounded, because pdr did not
close at these sizes (see below) and k-induction would need invariants we
have not written. The depths are set by the CI budget. In the ``cover`` run
at 4 tags every tag is in use with a packet waiting behind S by step 8, a
freed tag is allocated again and
the chain register releases by step 10, and B leaves the tracked position
after A by step 14 in each of the three cases (A late and B converted, A late
and B early, A early and B late). ``order`` at depth 16 therefore covers the
first use of every tag and the reuse of freed tags in S and W, but not the
output of a tag's second use. ``tags`` and ``buffer`` at depth 19 leave room
for a tag allocated again at step 10 to return and be released a second time,
which takes about six cycles. ``progress`` at depth 26 covers a head entry
that arrives by step 14 and is passed by a full chain. The same task without
the allocation hold fails at step 22.

.. list-table:: Tasks of ``make formal`` (``dv/formal/sb/cz_sb.sby``)
   :header-rows: 1

   * - Task
     - Size
     - Engine
     - Result
     - Process time
   * - ``order``
     - 4 tags, 2 visit records
     - smtbmc bitwuzla
     - bounded, depth 16
     - 110 s
   * - ``tags``
     - 4 tags, 2 visit records
     - smtbmc bitwuzla
     - bounded, depth 19
     - 113 s
   * - ``buffer``
     - 4 tags, 2 visit records
     - smtbmc bitwuzla
     - bounded, depth 19
     - 104 s
   * - ``progress``
     - 8 tags, 8 visit records, ``PassLimit`` 4
     - smtbmc bitwuzla
     - bounded, depth 26
     - 58 s
   * - ``links``
     - 8 tags, 8 visit records
     - smtbmc bitwuzla
     - proved, k-induction
     - 3 s
   * - ``cover``
     - 4 tags, 2 visit records
     - smtbmc bitwuzla
     - all six reached by step 14, depth 15
     - 99 s

The process times come from ``make formal`` runs of these tasks three at a
time on the shared machine under load, and for ``links`` from a run of that
task alone. Depth 17 for ``order`` and depth 20 for
``tags`` and ``buffer`` also passed, but took 297 to 442 s each, too close to
the budget of a task.

An earlier form of the ``progress`` check, which counted the cycles a tag
spends in the head register with the output always ready, found the
starvation of row 24 of the Design review before the allocation hold existed. At 8
tags a tag waited 14 cycles of a 24-cycle trace while 13 releases of recycled
tags passed it. The pass count is the bound we prove. In cycles, the wait of a
head entry with the output always ready is its passes plus the cycles in
which P has no release credit. The credit returns as the release queue drains
past the early packets that are due, of which the early queue holds at most
two, so we estimate at most about three cycles per pass. We have not proved
this cycle bound. An entry deeper in the ready queue waits for the entries
ahead of it in turn.

We ran ``abc pdr`` on ``order``, ``tags`` and ``buffer`` at 4 tags, and on all
three together at 8 tags, and stopped each run after one to three minutes of
process time on the loaded machine. None had closed (``tags`` at 4 tags had
proved one of its five assertions at frame 15), so they are not in
``make formal``. An unbounded proof would need the invariant that every tag is
in exactly one of the fresh range, the freed-tag queue, W and the valid
entries, stated over the queue RAMs.

The full-size twins run in ``make test``: ``position_order`` in
``cz_sb_check``, ``tag_alloc_once``, ``tag_release_once``,
``tag_release_returned``, ``return_outstanding``, ``request_outstanding`` and
``idle_no_tag`` in ``cz_sb``, ``return_no_overwrite`` and
``release_reads_return`` in ``cz_sb_release``, and ``head_pass_bound`` and
``link_only_on_write`` in ``cz_sb_table``.

Decisions where the contract is silent
--------------------------------------

- We route a packet before any quad of it is allocated. A converted packet is
  then split like a late one and never re-enters the pipeline, which keeps
  every younger packet behind it in order.
- Request depths are canonicalized, as the shader port requires. Quad requests
  carry the returned depths, so the export conversion sees the shader's
  float32 values, and early packets keep their raw lane depths for the
  datapath to canonicalize.
- The return coverage is cut by the request coverage at the release-queue
  head rather than at the return write. Both give the same mask.
- ``sh_ret_ready_o`` is a register of its own rather than ``rst_ni``, so the
  reset reaches reset pins only. It rises in the cycle in which the top level
  opens its ports, one cycle after the synchronized reset is released.
- Packets are taken in arrival order. An early packet behind a late or
  converted packet therefore waits until that packet has entered S, which
  needs a free tag and room in the shader request queue. With all 256 tags in
  use this is a wait for a shader return. While the chain holds the
  allocation it is also a wait for the chain to end, which needs no return.
  We propose that the specification name this exception in its ordering
  rules.

Verification
------------

The unit testbench (``tb_cz_sb``, run by ``make test`` as ``unit/sb``) drives
random visits on a few hot tiles in every MSAA mode and both formats, with an
out-of-order shader of random latency and backpressure, random discards,
backpressure on the output, a full scoreboard with the shader stalled, 256
visits of one late quad each with the shader stalled, so that every visit
record is in use and later visits wait for one, and a reset in mid-traffic
followed by traffic from the first cycle. Its checker is written from the
specification and checks:

- per quad position, the packet order of everything that leaves on ``out_o``,
  and the packet order of early requests;
- every covered quad of a split packet exactly once, with its returned depths
  and the cut coverage on its own lanes, and nothing else of that packet;
- a conversion only while an older quad of the packet slot has not left;
- shader request fields, including ``quad_x``, ``quad_y`` and canonical depths;
- ``release_tile`` exactly once per visit, after every packet and quad of it;
- ``idle_o`` only without work.

Two targeted phases alternate a late quad with a converted visit on one tile,
so that an early last packet leaves R in the cycle in which P releases the
visit's last quad. A chain phase streams late quads on one position, each
back from the shader at once and in order, next to one quad on another
position, which must leave before the stream does.

The cycle model of this pipeline (``make model``) found four hazards, each
with one of the same-cycle rules above taken out: a link behind a tail that P
releases, a return in the cycle its predecessor is released, an early last
packet in R while P releases its visit's last quad (for the visit count and for
``rl``). The testbench replays each one as a directed case at 4x and 1x, with
the deciding return swept from 0 to 12 cycles after its request.

.. list-table:: Figures measured by ``make test`` (``unit/sb``)
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Late quads per clock, zero-latency shader, 4x and 1x
     - 1
     - 1.000
   * - Early packets per clock without conflict, 4x and 1x
     - 1
     - 1.000
   * - Quads held with the shader stalled
     - 256
     - 256
