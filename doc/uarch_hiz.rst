Hierarchical-Z tester microarchitecture
=======================================

The HiZ tester (``cz_hiz``) takes one looked-up tile per clock from the
metadata cache, answers REJECT, ACCEPT or FINE, sends every tile and
end-of-draw beat to the tile cache reservation in order, and commits the
answer, the widening and the tile job when the reservation comes back. The
test pipeline is ``cz_hiz_test`` and the commit stage ``cz_hiz_commit``.

Test pipeline
-------------

All stages advance together. The pipeline stops only when the reservation
request is not taken, when the window of reserved tiles is full, or when a
tile needs a forwarding entry and none is free.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Accept
     - context selected, stencil guard computed, forwarding table searched by tile index
   * - Order
     - range and clamp limits canonicalized and converted to order
   * - Clamp compare
     - range against both clamp limits, clamp limits against each other, rmin against rmax
   * - Range
     - clamp applied, widen range chosen
   * - Bound compare
     - clamped range against the looked-up bounds, the forwarding entry and the tile one stage ahead
   * - Answer
     - answer table, FINE and stencil rules, ``no_fill``, forwarding table merge
   * - Request
     - ``rsv_o`` registered

Each compare stage holds one 32-bit compare in depth. The bounds of the three
sources are not merged before the compare. Because ``rmin >= hiz_hi(max(a, b))``
equals ``rmin >= hiz_hi(a) && rmin >= hiz_hi(b)``, every source gets its own
compare flags, and the answer stage combines them with AND. The flags of the
tile one stage ahead count only when that tile is not rejected, which is known
in the same clock. A stream of tiles on one index is therefore tested at one
per clock.

An inverted clamp range clamps to ``clamp_max``, as the datapath does. The
clamped range gives the widening as ``hiz_of`` of both ends. An unusable range
or a depth-exporting draw widens to the clamp range when clamp is on, else to
000000..FFFFFF. The clamp range of an inverted clamp is ``clamp_max`` alone,
because widening from ``clamp_min`` would leave every stored sample below the
new ``zmin``. End-of-draw beats leave with answer REJECT, a zero ``no_fill``
and no stencil.

The answer stage forces FINE for an unusable range and for a depth-exporting
draw. A draw with late Z and no depth export keeps the answer of the table,
because discard and alpha-to-coverage only remove samples, so its tiles can be
rejected and accepted like any other. An accepted late-Z tile still gets no
``no_fill``. A block is allocated without a fill only on ACCEPT of a draw with
neither late Z nor depth export, with depth write on, stencil and bounds tests
off, and the block fully covered, because a discarded quad would leave samples
of such a block unwritten.

Forwarding table
----------------

The table has 16 entries, each a tile index, the merged widen range of the
tiles that entered it, and a reference count. A tile takes a reference when it
is accepted and its index is in the table, or when an older tile allocates an
entry for its index while it is in the pipeline. The answer stage merges a
tile that is not rejected into its entry, or allocates one, and keeps the
reference. A rejected tile drops its reference. The commit stage drops the
merged tile's reference when the metadata cache takes its widening. An entry
is free when its count is zero and no lookup of its index is waiting at the
input port.

We keep an entry that long because the metadata cache can hand over a lookup
that was read before a widening of the same tile reached it. The cache shows
such a lookup with the whole bound range when the widening is still inside
it, and this table covers the widenings taken while the lookup waits at our
port. Together the bounds a tile is tested against always bracket every
widening of an earlier tile that was not yet in memory.

Commit
------

``rsv_o`` leaves only with room in the 32-entry window that remembers each
tile's forwarding reference. A reservation result is committed when its
outputs have room in their two-entry queues: the answer for a tile, the
widening and the job for a tile that was not rejected. ``tile_commit`` and
``eod`` pulse one clock after the commit, as does the answer event.

Decisions where the contract is silent
--------------------------------------

- A range whose canonical order has rmin above rmax is treated as unusable.
- Crossed bounds that make a tile both rejected and accepted give FINE.
- End-of-draw beats leave with answer REJECT.
- The answer event for the performance counters pulses at commit.

Verification
------------

``dv/unit/hiz/tb_cz_hiz.sv`` checks every reservation request, answer,
widening, job and event against its own model of the answer table, with its
own compare code. It runs random ranges, entries and contexts for all eight
functions in D24 and D32F with clamp, stencil guard, late Z, exported depth and
unusable ranges, a modelled reservation stage with random latency, and random
backpressure on every output. The cache model presents each lookup with the
entry as it stood when the lookup was first presented, and applies each
widening to its own entries when it takes it. A sparse phase on two indices makes widenings arrive while a lookup
waits. The reject, accept and mixed streams must run at one tile per clock.
In the random phases a fifth of the contexts use late Z and a tenth export
depth, and in the accept stream every other context uses late Z. With the
fixed seed (``unit/hiz`` of ``make test-unit``) the late-Z draws got 163
REJECT, 744 ACCEPT and 4,469 FINE answers, 58 of the accepts on fully covered
tiles that had to keep their fill, and 8,202 tiles of exporting draws were
answered FINE with the wide widening. 207 wide widenings fell under an
inverted clamp range. The test fails when any of these counts is zero.

A boundary phase in D24 at 2x and in D32F at 4x tests every function on tile
ranges that start at the upper bound, end at the lower bound or equal the
bounds, each also one order off on either side, and in D32F with ends of +0.0
and -0.0. It fails when any of these ties is never drawn. On a copy with the
LEQUAL reject compare made non-strict (a deliberate test fault), the phase
fails on a D24 tile whose minimum equals the upper bound, which the random
phases under the fixed seed had missed.

.. list-table::
   :header-rows: 1

   * - Stream
     - Measured
   * - Rejects on 64 indices, D24
     - 1.000 answers per clock
   * - Rejects on one index, D32F
     - 1.000 answers per clock
   * - Accepts with widenings, D32F
     - 1.000 answers per clock
   * - Rejects and passes mixed on one index, D24 1x
     - 1.000 answers per clock
   * - Rejects and passes mixed on four indices, D32F 4x
     - 1.000 answers per clock
