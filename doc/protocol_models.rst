Protocol models
===============

The HiZ bounds, the tile cache, the metadata cache and the ordering scoreboard
share one protocol. We check it with two Murphi models run by rumur. The first
model follows the messages between the units. The second follows the HiZ
pipeline cycle by cycle, because that pipeline reads the metadata entry at
lookup and writes it back at commit. ``make model`` builds and runs both. It
is not part of CI.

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

The plan was silent on the following points. The models pass with these rules,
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
- Rules 5 and 11: the bounds are not tightened in this release, so a clean
  victim sends no metadata update at all, and the commit's widening is an
  atomic min and max merge inside the metadata cache instead of a write of a
  carried entry. A merge never drops an earlier widening, which is what rule
  11 protects.
- Rule 8 follows from the command order: whole-surface commands wait for every
  earlier draw to retire, and a later draw's tiles are not taken before its
  DRAW_BEGIN executes, which is after the command has finished.
- Rule 16 belongs to the scoreboard, which is not built in this release.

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
"resident tile matches reference"). Rule 4 and the plan's rule that the
evicted tag stays visible until the update is applied fix it. In the model
the cleared state came from a failed metadata fill. The directed test uses a
tile cleared by CLEAR.

**C2. Metadata fill before the CLEAR write.** Choice ``AXI_READ_GUARD``
false. CLEAR of both planes to 0 drops the metadata line and writes it as
cleared. The next tile misses and its fill reads the line before the write
has landed, so it gets the old stored entry of tile 0 ("metadata fill returned
data older than the last write"). Rule 9 fixes it.

**C3. Failed fill installs the clear value outside the bounds.** Choice
``FILL_ERROR_VALUE`` 0, the plan as written. Tile 0 is stored 1 with bounds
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
reference"). The plan's rule that a failed fill marks the line dirty fixes it.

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
false, the plan's forwarding only. The tile is cleared with bounds [2, 2].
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
contents and pending writes"). The plan's rule to clamp before test and widen
fixes it.

**C11. Rejected tile that changes stencil.** Choice ``STENCIL_NO_REJECT``
false. A NEVER tile whose stencil fail operation writes stencil is rejected,
so its stencil writes are lost ("rejected a tile whose failing samples change
stencil"). The plan's stencil rule fixes it.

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
