Protocol models
===============

The HiZ bounds, the tile cache, the metadata cache and the ordering scoreboard
share one protocol. We check it with three Murphi models run by rumur. The
first model follows the messages between the units. The second follows the HiZ
pipeline cycle by cycle, because that pipeline reads the metadata entry at
lookup and writes it back at commit. The third follows the scoreboard's
position lookup cycle by cycle, because it reads the entry table in one stage
and links the new entry in a later one. ``make model`` builds and runs all
three. It is not part of CI.

Bounds protocol model
---------------------

``model/bounds_protocol.m`` holds two tiles that map to one tile-cache set
with one slot, so they evict each other, and whose entries share one metadata
line. Each tile has one depth sample and one stencil sample. Depths take the
values 0 to 2. At reset tile 0 is stored with value 1 and bounds [1, 1], tile
1 is cleared, and the surface clear value is 2.

The workload is three primitives in order:

- a late-Z quad of a LESS draw on tile 0, whose shader return keeps its depth,
  discards the quad, or exports any depth (exported depth gets a FINE answer)
- an early packet of a GREATER draw on the same tile and sample position
- an early packet of the GREATER draw on either tile

The late-Z draw writes stencil 1 when its samples pass. The GREATER draw has
stencil off, so an ACCEPT tile of that draw skips its depth fill. Every depth
value and tile choice is free. One command (CLEAR of depth, CLEAR of stencil,
CLEAR of both planes, or FLUSH) can be inserted anywhere in the stream, and it
blocks later tiles until it has finished.

The model contains:

- the HiZ test with the compare tables for LESS and GREATER and forwarding of
  the pending widenings of earlier tiles
- the in-order reservation that pins the slot, allocates a free slot, reads
  the block states at allocation, and fills from the clear value or from memory
- the widen commit after reservation
- the scoreboard with per-position links, conversion of an early packet that
  meets an occupied position, out-of-order shader returns, release after the
  predecessor, and one in-order queue to the datapath
- clean and dirty eviction at any time when the slot is unpinned, with the
  exact bounds and block states sent to the metadata cache as one update
- metadata line fills on a miss and one replacement of the line by another
  line of the set at any time
- AXI writes that land and respond at any time, reads that wait for an
  outstanding write to the same address, and one read error on a tile fill or
  a metadata line fill
- CLEAR of one or both planes and FLUSH with its fence

A reference keeps the exact sample values in primitive order, with no cache.
A message that meets a state which does not expect it stops the run with an
error. Examples are an update that reaches the datapath twice or out of
order, a compare against a block that was never filled, and a packet whose
tile is no longer resident.

HiZ pipeline model
------------------

``model/hiz_pipeline.m`` is a cycle model of four stages on one tile address:
lookup read, test, reservation and widen commit. The metadata array has one
read port and one write port. A commit writes in its commit cycle, and an
eviction update takes the write port in a cycle without a commit. The test
forwards the widenings of the tiles in the reservation and commit stages. The
reservation stalls while the slot of its tile is evicting, and a stall holds
the test and lookup stages. Tiles arrive at any cycle, packets land at any time
after reservation, and an unpinned slot can be evicted at any time.

The model has all eight compare tables, depth clamp (clamp range [1, 2]), the
FINE answer for an unusable or exported range, and the rule that a tile is
never rejected when failing samples would change stencil. The stream has two
tiles. The first tile takes any compare function, any range and any of the
modes plain, clamped, unusable or exported, and stencil-changing. The second
tile takes any compare function with a one-value range. Depths take the values
0 to 2, and the tile starts cleared (value 2) or stored with any value and
exact bounds.

Properties
----------

Both models check the following properties:

- The bounds, merged with the pending widenings, bracket the tile contents and
  the value of every write that passed HiZ and has not landed.
- A REJECT answer is given only when the rejected samples fail. The pipeline
  model requires that every stored and pending sample value fails, and an
  ACCEPT only when every such value passes. The message model checks a REJECT
  against the value the sample meets in primitive order, for as long as an
  earlier write to the tile is pending, and an ACCEPT when its packet lands.

The message model also checks these:

- Each update reaches the datapath exactly once, in primitive order per
  position, and the value it reads equals the reference.
- A resident slot holds the reference values.
- For a tile that is not resident, the metadata entry and memory give the
  reference values, so no update is lost.
- A fill never returns data older than the last write to its address.
- A reserved tile stays resident until its last packet or quad has landed.

The pipeline model checks that a fill from the carried block states gives the
reference value and that the entry state of a tile that is not resident
matches memory.

Deadlock detection runs in the ``stuck`` mode, so a state with no enabled
rule fails. The finished state has an idle rule. A liveness property in each
model requires that from every reachable state a state is reachable in which
all primitives, commands and packets have finished.

Results
-------

``make model`` gave the following result, with two verifier threads on a
shared 8-core machine. The wall time includes the liveness proof.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Wall time
   * - bounds_protocol
     - no error, liveness proved
     - 2,956,073
     - 7,797,848
     - 138 s
   * - hiz_pipeline
     - no error, liveness proved
     - 892,779
     - 1,692,566
     - 59 s

What the models leave out
-------------------------

The models were cut to finish within five minutes. The cuts leave out these
cases:

- more than one slot per set, more than two tiles, and more than one sample
  per tile, so partial coverage and the packet-to-bank mapping are not covered
- the compare functions other than LESS and GREATER in the message model (the
  pipeline model has all eight)
- an unusable range on an early tile in the message model (the exported depth
  of the late-Z quad takes the same FINE path, and the pipeline model has both)
- more than one command per run, CLEAR values other than 0, DECOMPRESS,
  RESUMMARIZE and SET_DEPTH_SURFACE
- separate allocation of the stencil line. Both planes are allocated together
- keeping the other plane resident after a one-plane CLEAR. The model writes
  it back and drops the slot
- write errors, more than one read error per run, and reset
- the shader request and return buffers as finite queues, and the
  end-of-draw beat and context release
- compressed block formats. QUARTER, HALF and RAW are one stored state
- a second tile address in the pipeline model, so the address compare of the
  forwarding path is not exercised. Forwarding from another address can only
  widen, so it does not affect the bracket

Rules for the specification
---------------------------

These rules decide points that the design left open. The models pass with them,
and the counterexamples below show why most of them are needed.

1. A tile fill whose depth read returns an error installs the clear value
   clamped into the tile's bounds as read from the metadata entry when the
   reservation allocated the slot. The bounds are not changed. Stencil
   installs the stencil clear value. The line is marked dirty.
2. A metadata line fill that returns an error installs every entry as
   CLEARED with bounds covering the whole format range and marks the line
   dirty, so memory follows what the block used.
3. A tile answered FINE because its range is unusable widens the bounds to the
   draw's clamp range, or to the whole format range when clamp is off, as a
   depth-exporting draw does. The range sent with the tile is never merged.
4. The reservation reads the block states from the metadata entry when it
   allocates the slot, after any eviction update for that tile has been
   applied.
5. The metadata update of a clean eviction carries the block states the slot
   was filled from, so a slot filled from the clear value and never written
   reports CLEARED. A written plane reports the encoded state, and a FLUSH
   write-back that keeps the slot resident also records that state in the
   slot.
6. A one-plane CLEAR first writes back the other plane's dirty line. The
   metadata update of that write-back carries only the other plane's fields,
   and the cleared plane's fields are rewritten after that update has been
   applied.
7. A metadata line is not replaced while one of its tiles is between lookup
   and widen commit.
8. Tiles of a draw that follows a CLEAR or FLUSH do not enter the metadata
   lookup until the command has finished.
9. The AXI read guard covers metadata line fills as well as tile fills,
   including the metadata writes of a two-plane CLEAR.
10. Every copy of a metadata entry carried in the HiZ pipeline (test,
    reservation and commit stages) takes the data of every write to that entry,
    whether a widen commit or an eviction update. The lookup register takes the
    data of a write in the same cycle as its read.
11. The widen commit writes the carried entry merged with its own widening. It
    does not read the array again, so it never takes a lookup cycle.
12. The widen commit has priority on the metadata write port. An eviction
    update waits for a cycle without a commit, and a reservation of that tile
    stalls until the update has been written.
13. The block states used for a fill come from the carried entry of the
    reserving tile.
14. A rejected tile passes the reservation stage in order without reserving
    and has no commit, so answers leave in tile order.
15. The test merges the forwarded widenings into the bounds as one interval
    before it looks up the compare table.
16. An early packet converted at the scoreboard takes an entry linked to the
    youngest older entry on its position, in the same way as a late-Z quad.

The specification and the RTL take these rules with the following choices.

- Rule 1: the specification picks the lower end of the carried ``zmax`` (at
  least -infinity for D32F) as the installed depth, which lies inside the
  bounds read at allocation, so the model's argument holds for it.
- Rules 5 and 11: every victim, clean or dirty, sends its exact bounds and
  keeps its tag visible until that update is applied, and the commit's
  widening is an atomic min and max merge inside the metadata cache instead
  of a write of a carried entry. A merge never drops an earlier widening,
  which is what rule 11 protects.
- Rule 8 follows from the command order: whole-surface commands wait for every
  earlier draw to retire, and a later draw's tiles are not taken before its
  DRAW_BEGIN executes, which is after the command has finished.
- Rule 16 belongs to the scoreboard. Its pipeline is checked by the
  ``sb_pipeline`` model below.

Counterexamples
---------------

Each case below was found by setting one protocol choice at the top of a model
to the value named, and each is to become a directed top-level test. The
counterexamples of the pipeline model need the cycle timing shown.

**C1. Eviction update overtaken by a new reservation.** Choice
``HOLD_EVICTED_TAG`` false. Tile A is cleared
with clear value 2. A LESS late-Z quad exports depth 0 and lands, and the
slot is evicted dirty. The write-back and the update (stored, bounds [0, 0])
are queued, and the tag is freed at once. A GREATER tile with depth 1 on A
reserves before the update is applied, reads the state CLEARED, and fills the
clear value 2, so the slot holds 2 where the reference holds 0 (invariant
"resident tile matches reference"). Rule 4 and the design's rule that the
evicted tag stays visible until the update is applied fix it. In the model
the cleared state came from a failed metadata fill. The directed test uses a
tile cleared by CLEAR.

**C2. Metadata fill before the CLEAR write.** Choice ``AXI_READ_GUARD``
false. CLEAR of both planes to 0 drops the metadata line and writes it as
cleared. The next tile misses and its fill reads the line before the write
has landed, so it gets the old stored entry of tile 0 ("metadata fill returned
data older than the last write"). Rule 9 fixes it.

**C3. Failed fill installs the clear value outside the bounds.** Choice
``FILL_ERROR_VALUE`` 0, the design as first written. Tile 0 is stored 1 with bounds
[1, 1] and the clear value is 2. A LESS tile with depth 0 is
answered ACCEPT and reserves, and its fill returns SLVERR. The slot now holds
2, outside the bounds [0, 1] that include the pending widening (invariant
"bounds bracket contents and pending writes"), so a later tile tested against
these bounds can be answered wrongly. Rule 1 fixes it.

**C4. Failed fill widens the bounds to the clear value.** Choice
``FILL_ERROR_VALUE`` 1. Tile 0 is stored 1 with bounds [1, 1], clear value 2.
A LESS late-Z quad (depth 0, discarded by the shader) is answered ACCEPT and
starts the fill. A GREATER tile with depth 2 is answered ACCEPT against
[1, 1]. The fill returns SLVERR, installs 2 and widens the bounds to [1, 2].
The GREATER packet then writes 2 as a proved pass, but 2 > 2 fails ("accepted
a sample that fails"). Widening cannot recall answers that have already
left, so the installed value must lie inside the bounds those answers used.

**C5. Failed fill clamps into the bounds of the moment.** Choice
``FILL_ERROR_VALUE`` 2. Tile 0 is stored 1 with bounds [1, 1], clear value 2.
A LESS late-Z tile with depth 0 is answered ACCEPT, allocates the slot and
starts the fill, and its commit widens the bounds to [0, 1]. The shader
discards the quad. A GREATER tile with depth 2 is answered ACCEPT against
[0, 1] and commits, so the bounds become [0, 2]. The fill returns SLVERR and
installs the clear value clamped into [0, 2], which is 2. The GREATER packet
then fails 2 > 2 although it was accepted ("accepted a sample that fails").
Clamping into the bounds read at allocation ([1, 1]) installs 1, and every
answer given so far holds for it (rule 1).

**C6. Failed fill left clean.** Choice ``FILL_ERROR_DIRTY``
false. A late-Z quad exports depth 0 on tile 0, which is written back, and
the bounds are [0, 2] after its widening. A GREATER tile with depth 2 (FINE)
allocates the slot, and its fill returns SLVERR and installs 2. The packet
fails 2 > 2, so the slot stays clean. The clean eviction reports stored with
bounds [2, 2] while memory still holds 0 (invariant "memory and metadata match
reference"). The design's rule that a failed fill marks the line dirty fixes it.

**C7. Failed metadata fill left clean.** Choice ``META_ERROR_DIRTY`` false.
A lookup of tile 0 misses and the line fill returns SLVERR. The entries become
cleared with bounds [0, 2], so tile 0 now reads as the clear value 2. The line
is then replaced without a write, and the next fill reads the stored entry
with bounds [1, 1] again, which does not bracket 2 (invariant "bounds bracket
contents and pending writes"). Rule 2 fixes it.

**C8. Unusable or exported range merged into the bounds.**
Choice ``WIDE_TO_FULL`` false in either model. In the message model a depth
CLEAR to 0 leaves tile 0 with bounds [0, 0]. A late-Z quad exports depth 1
while its tile carries range 0. Its widening is [0, 0], and the pending write
of 1 lies outside the bounds (invariant "bounds bracket contents and pending
writes"). In the pipeline model a cleared tile (value 2) gets a tile with an
unusable range [1, 1], answered FINE, whose samples can store 0. Rule 3 fixes
it.

**C9. Widening lost between consecutive commits.** Choice ``SNOOP_WRITES``
false, the design's forwarding only. The tile is cleared with bounds [2, 2].
Tile A (unusable range, FINE) enters lookup in cycle 1 and tile B (LESS, range
[1, 1]) in cycle 2, where B reads [2, 2]. In cycle 4 B is tested with A's
widening forwarded from the reservation stage, which is correct. In cycle 5 A
commits [0, 2]. In cycle 6 B commits its carried entry [2, 2] merged with
[1, 1], which writes [1, 2] and drops A's widening while A's packet has not
landed (invariant "bounds bracket contents and pending writes"). Rule 10 fixes
it, and with it a lookup read in the same cycle as a write also sees the new
data.

**C10. Clamped write outside unclamped bounds.** Choice
``CLAMP_BEFORE_TEST`` false. The tile holds 0 with bounds [0, 0]. An EQUAL
tile with clamp on and range [0, 0] is answered FINE and widens by [0, 0],
but the datapath stores the clamped value 1 (invariant "bounds bracket
contents and pending writes"). The design's rule to clamp before test and widen
fixes it.

**C11. Rejected tile that changes stencil.** Choice ``STENCIL_NO_REJECT``
false. A NEVER tile whose stencil fail operation writes stencil is rejected,
so its stencil writes are lost ("rejected a tile whose failing samples change
stencil"). The design's stencil rule fixes it.

Protocol choices
----------------

Each model begins with its protocol choices as constants. The values in the
repository are the rules above, and ``make model`` runs only those. To
reproduce a counterexample, set one constant to the value named in its case
and run the model. The verifier prints the trace.

.. list-table::
   :header-rows: 1

   * - Choice
     - Model
     - Rule value
     - Case
   * - ``HOLD_EVICTED_TAG``
     - bounds_protocol
     - true
     - C1
   * - ``AXI_READ_GUARD``
     - bounds_protocol
     - true
     - C2
   * - ``FILL_ERROR_VALUE``
     - bounds_protocol
     - 3
     - C3 (0), C4 (1), C5 (2)
   * - ``FILL_ERROR_DIRTY``
     - bounds_protocol
     - true
     - C6
   * - ``META_ERROR_DIRTY``
     - bounds_protocol
     - true
     - C7
   * - ``WIDE_TO_FULL``
     - both
     - true
     - C8
   * - ``SNOOP_WRITES``
     - hiz_pipeline
     - true
     - C9
   * - ``CLAMP_BEFORE_TEST``
     - hiz_pipeline
     - true
     - C10
   * - ``STENCIL_NO_REJECT``
     - hiz_pipeline
     - true
     - C11

Scoreboard pipeline model
-------------------------

``model/sb_pipeline.m`` is a cycle model of the ordering scoreboard as the
scoreboard microarchitecture note describes it. It holds the lookup stages C,
R, S and W with their match vectors, the entry table with its tail, waiting and
successor fields, the fresh-tag counter and the freed-tag queue, the ready
queue with its registered head, the chain register, release stage P with its
credit, stages M and F, the return buffer and the payload RAM, the visit
records, and the early, release and output queues with the ``RL`` and ``RO``
counters. Every register is read at the start of a cycle and written at its
end, and one firing of the clock rule is one cycle. The parameters of the clock
rule are the inputs of that cycle: a shader return of any tag the shader holds,
with its coverage kept or fully discarded, the shader request ready and the
datapath ready. The packet join offers the next packet at any time between
cycles.

The release path follows the note. A return reads only the registered
``waiting`` bit and pushes its tag, with the tag's visit record, into the ready
queue when that bit is clear. The queue head moves into the head register
whenever the register is empty or P releases from it, so a return is released
two cycles later at the earliest. When P releases an entry, it loads the
successor into the chain register if the successor has returned or returns in
this cycle, and P takes the chain register first in the next cycle. P counts
the release in the visit record carried beside the tag.

The workload is one tile-cache slot at 4x MSAA, so every packet has two
quads. Three packets arrive, and each belongs to a late-Z draw or to a draw
tested early. Each packet covers either quad, both or none, and may end its
visit. Late-Z packets use packet slot 0 only, so their quads meet on two quad
positions. Packets of the other draw use slot 0 or 1, and the packets of one
visit use distinct slots. For a draw without late Z the shader returns the
request coverage.

Sizes
~~~~~

The queues are cut down from the note's depths so that every one of them is
filled within three packets. The visit records are fewer than the tags, so
that the hold of R on a full record table is reached as well.

.. list-table::
   :header-rows: 1

   * - Table
     - Model
     - Scoreboard
   * - Tags
     - 3
     - 256
   * - Visit records
     - 2
     - 256
   * - Early queue
     - 1
     - 2
   * - Release credit (release queue, M and F)
     - 2
     - 4
   * - Output queue
     - 1
     - 2
   * - Shader request queue
     - 2
     - 4
   * - ``RL`` and ``RO`` modulus
     - 4
     - 16

A queue is full when its count at the start of the cycle equals its depth.
Tags come from the counter until it is exhausted and then from the head of the
freed-tag queue. The counters ``RL`` and ``RO`` wrap at 4, above the model's
release credit of 2, so every run with four releases wraps them. At a
modulus of 2 the two releases of the credit alias, and the invariant on
``RL`` minus ``RO`` fails at once, so the counters must count past the release
credit.

Checks
~~~~~~

The datapath side of the model keeps, for every packet, which quads have been
tested. It checks each request as it leaves the output queue.

- Each covered quad is tested exactly once, and no earlier packet with that
  quad covered on the same packet slot is still untested.
- Requests with ``is_quad`` clear leave in packet order, and a packet is never
  both split and sent early.
- A released quad carries the return buffer data and the payload of its own
  request, and its result mask follows its own return.
- A request with ``release_tile`` finds a finished visit of its draw that has
  not yet been released. At the end every visit has been released once.

The following invariants hold in every state.

- The held match vectors equal the valid entries with their key.
- Each tag is either never used, in the freed-tag queue, in W or valid, and
  only once. An allocated tag is never valid.
- Each position has at most one tail, and a waiting entry has a valid
  predecessor whose successor pointer names it.
- The chain register, the ready-queue head and the ready queue hold only
  valid, returned entries that are not waiting, each with the visit record of
  its entry, and no tag is held twice among them.
- ``RL`` minus ``RO`` equals the releases in M, F and the release queue, and
  the ``rl`` of every early entry lies between ``RO`` and ``RL``. An early
  packet therefore waits only for quads that have already been released, and
  those drain without a return.

Within the cycle the model also checks that a return hits a valid entry that
has not returned, that P releases only a valid, returned entry that is not
waiting and counts it in the entry's own visit record, that no queue overflows,
and that the shader never holds two requests with one tag. A tail that is still
valid when W links behind it must be the quad that S found, not a new use of
its tag.

The run fails unless it reaches each of the following conditions (rumur
cover statements).

- S held by no free tag, and S held by the shader request queue.
- R held by a full visit record table, and R held by a full early queue.
- P held by the release credit, and the merge held by a full output queue.
- An early head waiting for a released quad, and every tag returned and not
  yet released (a full return buffer).
- A freed tag allocated again, and the release counter wrapping.
- A conflict seen only through W, and one seen only through S.
- A tail taken from W, a tail released before W links it, and a tail released
  in the cycle in which W links it.
- A return in the cycle in which its predecessor is released, and a release
  from the chain register, also while the ready-queue head is full.
- A head refilled in the cycle in which P releases it, and a ready queue held
  behind a full head.
- An early last packet in R while P releases a quad of its visit.
- A fully discarded quad released.

We check progress without a liveness property. On a first version of this model
rumur's liveness proof settled about 1,300 states per second after the search,
so it would have needed about half an hour. Instead a cycle in which both
readies are high and the shader holds no quad must move something (a refill of
the ready-queue head counts), and a state with work left and no enabled rule
fails by deadlock detection. The workload is finite, so an entry that can never
be released ends in one of those two failures.

Results
~~~~~~~

``make model`` gave the following result with two verifier threads on a
shared 8-core machine.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Wall time
   * - sb_pipeline
     - no error
     - 3,284,884
     - 9,161,264
     - 162 s

The model follows the note exactly, and with the note's rules it finds no
error. Each rule below was checked by setting its choice to the other value,
and each such run gives the counterexample named.

.. list-table::
   :header-rows: 1

   * - Choice
     - Rule of the note
     - Case
   * - ``W_BYPASS``
     - R and S see the entry in W
     - S1
   * - ``S_BYPASS``
     - R sees the packet in S
     - S2
   * - ``LINK_RELEASE_CHECK``
     - W does not link a tail that P releases in the same cycle
     - S3
   * - ``RETURN_RELEASE_CHECK``
     - P chains a successor that returns in the cycle of the release
     - S4
   * - ``MERGE_RL_WITH_P``
     - ``rl`` counts the release in P of the same cycle
     - S5
   * - ``VISIT_RELEASE_IN_R``
     - An early last packet sees the release in P of the same cycle
     - S6
   * - ``EARLY_WAITS_FOR_TAG``
     - An early packet behind a late packet may wait for it
     - S7
   * - ``FREED_TAG_WAIT``
     - A released tag can be allocated from the next cycle
     - S8

Counterexamples
~~~~~~~~~~~~~~~

**S1. Tail lookup misses the entry in W.** A late-Z packet covers quad 1 of
slot 0, and an early packet on the same quad follows it at once. The early
packet is converted because S holds the late packet. In the cycle after the
late quad is split, the converted quad is split while the late quad is in W.
It finds no tail in the table, so two entries on one position carry the tail
bit ("one tail per position") and the second can be tested first if its
return comes first.

**S2. Early packet passes a packet in S.** The same two packets, with the
conflict test blind to S. The early packet is in R while the late packet
waits in S with its quad not yet allocated, so it finds no entry and leaves
early. It is tested before the late quad on the same samples ("position
updated out of primitive order").

**S3. Link to a tail released in the same cycle.** A late-Z packet covers
both quads of slot 0, and a converted packet covers quad 0 behind it. The
late quad 0 returns fully discarded, and P releases it in the cycle in which W
writes the converted quad linked behind it. The released entry's successor
pointer is lost with it, so the new entry waits forever ("a waiting entry has
a valid predecessor linked to it").

**S4. Return in the cycle its predecessor is released.** A late-Z quad and a
converted quad on the same position. The late quad returns and is released from
the ready-queue head two cycles later, and the converted quad returns in that
cycle. The return reads the registered waiting bit, which is still set, so it
does not push the quad, and P does not chain the quad because it had not
returned at the start of the cycle. The quad is in neither the ready queue nor
the chain register and is never released ("no progress"). With the note's rule
P loads the quad into the chain register and releases it in the next cycle.

**S5. Early release of the tile by a packet in R.** A late-Z quad is
outstanding on quad 1 of slot 0. The next visit, of the other draw, has a
converted packet on quad 0 of slot 0 and an early last packet on slot 1. P
releases the converted quad in the cycle in which the last packet is in R. R
takes that release off the record count and sends ``release_tile`` with the
last packet, but stores ``rl`` without it, so the last packet leaves before the
quad ("tile released before its visit was tested").

**S6. Tile release lost by a packet in R.** A visit like the one of S5, with
the converted packet linked behind the late-Z quad on quad 1 and a last packet
on slot 1 that has no coverage. R reads the record count without the release in
P of the same cycle, so it sets ``last seen`` instead of sending
``release_tile``. The record stays busy at a count of zero and the tile is
never released (deadlock at the end of the stream).

**S7. Early packet waits behind a late packet for a tag.** The note takes
packets in arrival order, so a late packet that S cannot take holds every
packet behind it. In the run with one visit record, a late-Z quad holds the
record, a converted packet of the next visit waits in R for a record, and an
early packet on slot 1 waits in C until the late quad returns. With all tags
in use the same happens in S. Neither the record table nor the tags can be
unbounded, so the specification has to allow this wait (rule 3 below). The
choice therefore ships as true. The run with one record sets ``RECORDS`` to 1,
and the run with the tags sets ``PACKETS`` to 4, ``TAGS`` to 2 and ``RECORDS``
to 4. With the shipped sizes neither wait is reached.

**S8. Tag allocated in the cycle of its release.** Three late-Z packets on
the quads of slot 0, with every tag in use and the second packet's quad 1
waiting in S. P releases the first packet's quad 1 in the cycle in which S
finds it as the tail of quad 1, and S allocates that same tag for the waiting
quad. W finds its predecessor not valid and makes no link, and clearing the
predecessor's tail bit removes the tail bit of the new entry, because the two
are one tag. The third packet's quad then finds no tail and is tested before
the second's ("position updated out of primitive order"). With the note's
timing the tag comes back one cycle later, W sees the old use as not valid,
and the check in W that a valid tail is still the quad S found never fails.

Rules for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following rules of the note can be seen at the ports.

1. An early packet is converted when any quad of its packet slot in that tile
   has a late quad that has not been tested, whether or not the packet covers
   that quad, and including late quads of earlier packets that have not yet
   been sent to the shader.
2. A packet with no covered lane is never split. Whether late, converted or
   early, it gets one result with ``is_quad`` clear and an empty mask.
3. An early packet that arrives behind a late or converted packet waits until
   that packet has been taken into the split stage, which can need a free
   scoreboard tag and so a shader return, or room in the shader request
   queue. Apart from this it never waits for a return.
4. Released quads and early results are ordered by the release and the
   routing of the early packet, so an early result can leave after the result
   of an earlier late quad on other samples, which the specification already
   allows.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- More than one tile-cache slot, more than two packet slots and the 1x and 2x
  quad layouts. Keys differ in the packet slot only, and late quads sit on
  slot 0 only, so the tail lookup never has to reject an entry of another
  slot.
- More than three packets and the note's queue depths. S7 with all tags in
  use needs four packets and was run with two tags and four records.
- Data. Depths, lane placement, canonical conversion, the shader request
  fields and partial discards are not modelled. A return keeps its coverage or
  discards all of it.
- More than one context of each kind of draw, so the tile release check
  counts visits per kind of draw.
- Reset, protocol errors of the shader, and the performance strobe.
