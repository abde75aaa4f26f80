DDPCM codec microarchitecture
=============================

The codec is two independent pipelines, the encoder ``cz_ddpcm_enc`` and the
decoder ``cz_ddpcm_dec``. Each takes one ``N x N`` block of ``W``-bit orders
per clock and implements the formats of the interface specification, section
"Compressed block formats". Both are parameterized in ``Side`` (``N``),
``Width`` (``W``) and ``UserWidth``. The product size is ``N = 8``,
``W = 32``, and the proofs run at ``N = 4`` with ``W = 16``, ``W = 32`` and
``W = 36``.
Every field width and position comes from functions of ``N`` and ``W`` in
``cz_ddpcm_pkg``, so all sizes are the same RTL.

The encoder evaluates QUARTER and HALF side by side on every block and writes
the first that fits in the order QUARTER, HALF, RAW. It also returns the exact
minimum and maximum order of the block. The decoder rebuilds the samples of a
QUARTER, HALF or RAW image and returns them with their exact minimum and
maximum. The user bits pass through both pipelines unchanged.

Flow control
------------

All stages of a pipeline move together on one enable (``advance``). The last
stage feeds a two-entry skid buffer (``cz_fifo``), and the pipeline moves
whenever that buffer has a free entry. The enable and ``in_ready_o`` depend
only on the buffer's registered count, so ``out_ready_i`` never reaches the
input side in the same cycle. Two entries are enough for one block per clock,
because the entry that is popped in a cycle is refilled in the next one.

A stall freezes every stage, so the pipelines carry one valid bit per stage and
no per-stage handshake. ``in_ready_o`` stays low in reset and for the first
cycle after it (``running_q``), so no block is taken while the logic behind
the port is in reset. The data registers have no reset.

``cz_ddpcm_flow`` holds the valid bits, the skid buffer and the flow
assertions. The encoder and the decoder each instantiate it. The enable
drives every data flip-flop of its pipeline, about 16,000 in the encoder. It
comes straight from the count register, so its buffer tree has the whole
cycle.

Encoder pipeline
----------------

Three branches start from the registered input block. The bounds trees and the
HALF branch both end in stage 4 at ``N = 8``, and the QUARTER branch is one
stage that reads the samples of stage 3. The samples travel beside the
branches, because the RAW image is formed at the output.

.. list-table::
   :header-rows: 1

   * - Stage
     - Bounds
     - HALF (per corner, four corners)
     - QUARTER
   * - 1
     - block and user registered
     -
     -
   * - 2
     - tree level, groups of four values
     - ``DX`` and ``DY`` of the corner, corner sample
     -
   * - 3
     - tree level
     - ``A = z(xc, yc) - xc DX - yc DY``, row bases
       ``z(xc, yc) + (y - yc) DY`` and column terms ``(x - xc) DX``
     -
   * - 4
     - tree level, bounds final
     - residual of every sample, its ``kH``-bit fit and low ``kH`` bits
     - first and second differences, ``kQ``-bit fit and low ``kQ`` bits
   * - out
     - format choice into the skid buffer
     - six pair covers, first covering pair, side mask, residual select
     - AND of the fits

A block leaves 5 cycles after it is taken at both sizes, and the encoder unit
test (``unit/ddpcm_enc`` in ``make test``) measures one block per clock at
both sizes. The register stages are ``max(1 + ceil(log4(N^2)), 4)``, which is
4 at both sizes. At ``N = 4`` the bounds are final in stage 3 and wait one
stage.

Every tree node takes four values and compares each pair at once. A value wins
when it is below every value on its left and not above any on its right, so
exactly one value wins and ties keep the lowest index. The first level feeds
the same values to the minimum and the maximum tree, so one compare and one
equality per pair serve both. The trees return the lowest index of the
minimum and maximum. The encoder does not use them, but the decoder's tree is
the same module.

Each stage holds one 32-bit add or compare in depth, led by a carry-save step
where there are more than two operands. Stage 3 sums up to three shifted copies
of a step with the corner sample. Stage 4 subtracts the row base and the
column term from the sample, or forms a second difference from up to four
samples, and tests the top ``W - k + 1`` bits for all equal. The pair choice
and the AND of the QUARTER fits are placed after the last register, in the
cycle that writes the skid buffer. They are an AND over ``N^2`` ORs, a
six-way priority pick and a two-way select per sample, with no adder.

Decoder pipeline
----------------

The decoder splits a sample into a plane term, shared by HALF and QUARTER, and
an addend per sample. The addend is the sign-extended HALF residual, the RAW
word (with a zero plane), or the QUARTER correction
``S(x) + y T(x) + C(x, y)``. The correction is built from sums of the stored
residuals in ``correction_width`` bits, which is
``kQ + ceil(log2((N-1)(2N-3))) + 1`` (14 bits at ``N = 8``).

.. list-table::
   :header-rows: 1

   * - Stage
     - Plane and addend
     - QUARTER correction
   * - 1
     - state and image registered
     -
   * - 2
     - row bases ``As + y DYs`` and ``x DXs`` for both sides, image moved on
     - first sums ``P(x)``, ``T(x)`` and the column sums, ``kQ + log2(N)`` bits
   * - 3
     - partial sample ``(As + y DYs) + x DXs`` plus the HALF residual, or the
       RAW word
     - ``S(x) + y T(x) + C(x, y)``
   * - 4
     - sample ``= partial + correction`` for QUARTER
     -
   * - 5 to 7
     - bounds trees over the samples, samples delayed
     -
   * - out
     - skid buffer
     -

A block leaves 8 cycles after it is taken at ``N = 8`` and 7 at ``N = 4``,
and the decoder unit test (``unit/ddpcm_dec`` in ``make test``) measures one
block per clock at both sizes. Every sum of a stage is one carry-save tree and
one adder. The widest is the correction in stage 3, up to 19 operands of 14
bits at ``N = 8``. The decoder never reads image bits that the state does not
use, so random bits in unused chunks or in the QUARTER slots 0, 1 and ``N``
do not change the result.

The callers (tile fill, clear engine and tile write-back) use only the
handshakes of the codec, so the shorter pipelines needed no change there.

Modules
-------

======================== ================================================================
Module                   Contents
======================== ================================================================
``cz_ddpcm_pkg``         widths, field positions and branch depths as functions of N and W
``cz_ddpcm_flow``        valid bits, stall, skid buffer, flow assertions
``cz_ddpcm_minmax``      minimum and maximum trees with lowest indices
``cz_ddpcm_delay``       enable-gated delay line
``cz_ddpcm_enc``         encoder top, sample delay, format choice
``cz_ddpcm_enc_quarter`` QUARTER residuals, fit and image
``cz_ddpcm_enc_corner``  plane, residuals and fit of one corner
``cz_ddpcm_enc_half``    four corners, pair choice and HALF image
``cz_ddpcm_dec``         decoder top, planes, addends, sum, bounds
``cz_ddpcm_dec_corr``    QUARTER correction
======================== ================================================================

Cost
----

We measure each pipeline with ``make synth UNIT=codec`` at ``N = 8``,
``W = 32``, ``UserWidth = 8`` (ASAP7, slow corner, 2,222 ps clock). The
register bits are also counted in the whole block by a generic Yosys run
(``read_slang`` of ``cz_top`` with ``--keep-hierarchy``, then ``proc``,
``opt_clean`` and ``stat``), per instance.

.. list-table::
   :header-rows: 1

   * - Pipeline
     - Stages
     - Cells
     - Register bits
     - Worst slack
     - Register bits, generic count
   * - Encoder
     - 4
     - 269,272
     - 20,383
     - +536 ps
     - 21,100 (tile write-back)
   * - Decoder
     - 7
     - 170,882
     - 22,132
     - +744 ps
     - 22,912 (tile fill), 22,840 (clear engine)

The same target on the 8-stage encoder and the 15-stage decoder gave 329,064
cells, 47,125 register bits and +964 ps for the encoder, and 289,622 cells,
55,723 register bits and +910 ps for the decoder. Their generic counts were
51,375, 57,596 and 57,460 bits, and the generic count of the whole block went
from about 361,000 to about 262,000 register bits. Every path of both runs
meets the clock. The decoder's worst path runs from the staged image state
through the lane select and the three-operand add into the partial samples.
The encoder's worst path runs from the samples of stage 3 through a QUARTER
second difference and its fit test into the fit register.

Most of the encoder's register bits are the samples, which wait 4 stages for
the RAW image (4 x 2,048 bits), and the skid buffer (2 x 2,122 bits). Most of
the decoder's are the samples of stage 4 and their 3 stages of delay beside
the bounds trees, the image in stages 1 and 2, the partial samples, and the
skid buffer. The corner residuals are registered only as their fit bit and
their low ``kH`` bits.

Assertions
----------

Every module includes ``cz_assert.svh``. ``cz_ddpcm_flow`` checks that no block
leaves that was not taken (a count of blocks in flight), that the count equals
the valid stages plus the skid entries, that nothing is taken in reset, and
that the output holds valid and payload until it is taken. The encoder checks
its input handshake, that it never outputs CLEARED, that ``min <= max``, and
that the chunks a QUARTER or HALF image does not use are zero. The decoder
checks its input handshake and that it is never given CLEARED.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``dv/formal/ddpcm/cz_ddpcm.sby``
side by side and fails unless every one reports PASS. The harnesses hold reset
in the first cycle and state every property as a one-expression immediate
assert.

The decode-of-encode identity is proved in three parts, because no solver here
decides it end to end at a size where the residuals carry. The encoder's image
is checked against the format rules, the decoder's samples are checked against
the decode formulas, and the format rules are shown to decode every image they
produce back to its block. The rules are written once, from the interface
specification, in ``cz_ddpcm_spec.svh``, and every harness and the simulation
checker use that file. For HALF and for QUARTER blocks the three parts are
also proved in stages inside one harness per format, each stage assuming what
another task proves, and a last task in that harness joins them into decode
of encode for every block of the format (sections "HALF by assume-guarantee"
and "QUARTER by assume-guarantee").

Proof size
~~~~~~~~~~

The identity tasks run at ``N = 4``, ``W = 36``. The width formulas give
``kQ = 2`` and ``kH = 3`` there, the QUARTER image has 4 unused bits and the
HALF image 8, and every plane field is 36 bits. ``N = 4`` needs ``W >= 32``
for ``kQ >= 2`` (``kQ = floor(W/16)``), and ``W = 32`` leaves no unused bits
in either format. At ``N = 4``, ``W = 16`` both residuals are 1 bit, so a
residual is its sign bit alone, and the older tasks at that size cannot tell a
wrong bit order or sign bit from a correct one. ``N = 8``, ``W = 10`` would
give ``kQ = 2`` and ``kH = 3`` as well, but has four times as many samples,
and the decoder check did not finish there in 11 minutes.

The QUARTER join runs at ``N = 4``, ``W = 32``, the smallest size at which
every QUARTER residual field is 2 bits. ``N = 4`` is the smallest side the
format allows (at ``N = 2`` the plane alone overfills the chunk), and
``W = 32`` is the smallest width with ``kQ >= 2`` at that side. The QUARTER
image then fills its chunk exactly (96 plane bits and 16 fields of 2 bits),
``kH = 3``, and the unused bits of a QUARTER image are the other three chunks.

Tasks
~~~~~

========================= ============================================ ============ ============== ================ ========
Task                      Property                                     Size         Engine         Kind             Time
========================= ============================================ ============ ============== ================ ========
``flow``                  blocks leave in order, none lost or          Latency 3    abc pdr        full proof       5 s
                          duplicated, none without input, at most
                          ``Latency + 2`` held, bounded gap between
                          outputs while ready, not ready in reset
``bounds``                minimum and maximum bracket the values,      16 values of smtbmc         full proof       185 s
                          are attained at their index, and that        16 bits      bitwuzla       (k-induction,
                          index is the lowest                                                      depth 8)
``order``                 encoder into decoder with free valid and     N=4, W=16    smtbmc         bounded,         176 s
                          ready: in order, none lost or duplicated,                 bitwuzla       depth 31
                          none without input, bounded gap between
                          outputs while ready
``identity_raw``          encoder into decoder: decoded block equals   N=4, W=16,   smtbmc         bounded,         74 s
                          the original, state never CLEARED, for       RAW blocks   bitwuzla       depth 26
                          blocks that encode as RAW
``cover``                 a QUARTER, a HALF and a RAW block each       N=4, W=16    smtbmc         cover,           13 s
                          reach the decoder's output                                bitwuzla       reached at
                                                                                                   step 15
``format_quarter``        every block built from a plane and 2-bit     N=4, W=36    smtbmc yices   combinational    4 s
                          residuals by the closed form encodes as                                  (depth 1)
                          QUARTER, with exactly those fields, and
                          decodes back to itself
``format_closed``         the closed form of any block's own plane     N=4, W=36    smtbmc yices   combinational    3 s
                          and full-width second differences is the
                          block
``format_half_0`` to      a block that corner pair 0 to 5 covers       N=4, W=36    smtbmc         combinational,   256 to
``format_half_5``         decodes back to itself from the pair's                    bitwuzla       one sample per   291 s
                          HALF image                                                               step (depth 16)  each
``format_raw``            a RAW image decodes to its block             N=4, W=36    smtbmc         combinational    9 s
                                                                                    bitwuzla
``encode_quarter``        one QUARTER block through the encoder:       N=4, W=36    smtbmc yices   bounded,         180 s
                          state and every image bit as the format                                  depth 32
                          rules give, output within 6 cycles
``encode_half``           the same for one HALF block, as one task     N=4, W=36    smtbmc         not decided,
                          (proved in stages by the ``half_*`` tasks                 bitwuzla       not in
                          below)                                                                   ``make formal``
``decode_quarter``        one QUARTER image with any bits through the  N=4, W=36    smtbmc         bounded,         432 s
                          decoder: every sample as the decode                       bitwuzla       depth 31
                          formulas give, output within 8 cycles
``decode_half``           the same for one HALF image                  N=4, W=36    smtbmc         bounded,         293 s
                                                                                    bitwuzla       depth 31
``identity``              decoded block equals the original for        N=4, W=16    smtbmc         not decided,
                          every block, end to end                                   bitwuzla       not in
                                                                                                   ``make formal``
========================= ============================================ ============ ============== ================ ========

The times are the process times that sby reports for each task in one
``make formal`` run, with every task side by side on a shared machine. That
run took 14 minutes, and its process times add up to about 50 minutes.

The bounded depths follow the pipeline depths at ``N = 4`` (4 register stages
in the encoder, 6 in the decoder). The one-block tasks bound the output at two
cycles past the last stage and keep 26 (encoder) and 23 (decoder) steps after
that bound for the checks. ``order`` runs to depth 31, which leaves the same
21 cycles past the two pipelines as depth 40 left past the earlier 19 stages.
At depth 40 the present RTL was not decided by bitwuzla within 54 minutes on
the loaded machine (it was checking step 33 of 40).

Every task in the table except ``identity`` and ``encode_half`` is part of
``make formal``. ``encode_half`` is not decided as one task: with the stall
logic pinned and the image checked field by field, bitwuzla did not decide the
first part (the state, which needs the QUARTER and HALF decisions of the
encoder to match the rules) in 5 minutes, and yices did not decide it in 15
minutes. With the corner pair also fixed to (0, 1) by an assumption, bitwuzla
did not decide it in 7 minutes. The same property is proved in stages by the
``half_*`` tasks (below), and ``encode_half`` stays in the sby file as the
undecided single task.

HALF by assume-guarantee
~~~~~~~~~~~~~~~~~~~~~~~~

``cz_ddpcm_enc_half_formal`` offers one block to an encoder whose output goes
on into a decoder, at ``N = 4``, ``W = 36``. The block is a register without
reset that holds its value, so it starts at any value and is one solver
variable per sample in every step. The ready is pinned as in the one-block
harnesses, and free samples enter both pipelines before and after the block.
The block is taken in cycle 2, enters the encoder's skid buffer in cycle 6
and the decoder in cycle 7, and leaves the decoder in cycle 14. The harness
asserts these cycles, and every check is tied to a fixed cycle, so each task's
depth is its last check plus one.

The HALF tasks form a chain inside SymbiYosys. A task either proves a
property, its guarantee, or cuts the logic behind that property out of the
design (Yosys ``cutpoint``, which leaves the signals free in every cycle) and
assumes the guarantee instead, written with the same expression in the same
cycle of the same harness. A cut only adds behaviour, so what a task proves
with the cut also holds for the real logic, whose guarantee another task
proves.

The candidates are proved against a staged form of the rules first. It forms
a residual as the RTL does (sample, minus row base, minus column term, or
differences of differences for QUARTER) with products as repeated sums. The
corner tasks also check the corner's step registers in cycle 4 and its
plane, row bases and column terms in cycle 5, so in the later cycles the
solver meets the same sums on both sides. ``half_bridge`` then proves the
staged form against the rules' form with yices, which normalizes sums of
samples. Proved directly against the rules, one corner took bitwuzla 1 to 2
minutes per sample, and yices did not decide the first sample in 3 minutes.

The decoder side has two staged forms. The first is the decoder's own sum
(row base, column term, residual), formed for both sides and picked by the
sample's side bit. The second picks between the two sides' plane values in
the order of the rules. yices proves the second from the first, because the
sums differ only in order under the same pick, and bitwuzla proves the rules'
form from the second, where only the pick moves into the plane. One staged
form that already moved the pick into the plane was not decided by bitwuzla
in 2 minutes for the partial samples, and both solvers needed about a minute
per sample to prove the rules' form from the first form directly.

.. list-table::
   :header-rows: 1

   * - Task
     - Proves
     - Assumes, with cut
     - Engine
     - Depth
     - Time
   * - ``half_corner_0`` to ``half_corner_3``
     - corner registers in the staged form: steps (cycle 4), plane, row bases
       and column terms (5), the fit bit and low ``kH`` bits of every
       residual and the plane (7 to 24, one sample per cycle, then all)
     - nothing
     - bitwuzla
     - 25
     - 13 to 19 s each
   * - ``half_quarter_fits``
     - the QUARTER fit bit of every sample in the staged form (7 to 24)
     - nothing
     - bitwuzla
     - 25
     - 16 s
   * - ``half_bridge``
     - every candidate in the rules' form (``spec_corner_plane``,
       ``spec_plane_at``, ``spec_quarter_residual``)
     - the staged form of the five tasks above, candidates cut
     - yices
     - 25
     - 21 s
   * - ``half_pair_0`` to ``half_pair_5``
     - state HALF and every image bit as ``spec_half_image`` gives for pair
       ``k``, for every block that is not QUARTER and whose first covering
       pair is ``k`` (cycle 24)
     - the rules' form of every candidate (``half_bridge``), candidates cut
     - bitwuzla
     - 25
     - 19 to 28 s each
   * - ``decode_half_staged``
     - for any HALF image, the decoder's row bases and column terms (cycle
       9), partial samples (10), samples (11) and output block (15) in the
       first staged form
     - nothing, encoder output cut so the image is free
     - bitwuzla
     - 16
     - 20 s
   * - ``decode_half_bridge``
     - the decoded block in the second staged form (15 to 30, one sample per
       cycle, then all in 31)
     - the first staged form (``decode_half_staged``), encoder output and
       decoded block cut
     - yices
     - 32
     - 14 s
   * - ``decode_half_rules``
     - the decoded block as ``spec_decode`` gives (15 to 31)
     - the second staged form (``decode_half_bridge``), same cuts
     - bitwuzla
     - 32
     - 36 s
   * - ``identity_half_0`` to ``identity_half_5``
     - the decoded block equals the block (cycle 31), for every block that
       is not QUARTER and whose first covering pair is ``k``
     - ``half_pair_k`` and ``format_half_k`` (cycle 24),
       ``decode_half_rules`` (31), with the encoder output, the decoded
       block and the rules' image of the block cut
     - bitwuzla, not incremental
     - 32
     - 73 to 92 s each

The times are the process times that sby reported in one ``make formal`` run
of the first fifteen tasks above, three at a time on the shared machine (9
minutes of wall clock, about 5 minutes of process time in all). The
``identity_half`` times come from one ``make formal`` run of those six
tasks, three at a time (about 4 minutes of wall clock, 8 minutes of process
time in all).

The six pairs together cover every block that the rules encode as HALF. For
those blocks the chain proves inside SymbiYosys that the encoder writes the
state and image ``spec_half_image`` gives for the block's first covering
pair, and that the decoder returns ``spec_decode`` of any HALF image. The
encoder's HALF images therefore no longer rest on simulation alone.

The last link, ``identity_half_k``, joins the three guarantees. It cuts the
encoder's state and image (``out_state``, ``out_data``), the decoder's output
(``dec_block``) and the rules' HALF image of the block (``expected``), so
only the two pipelines' valid logic, the rules' decode of the two images and
the block's cover and choice stay in its cone. It then
assumes, for blocks that are not QUARTER and whose first covering pair is
``k``, what the other tasks assert, with the same expression over the same
signals and in the same cycle.

.. list-table::
   :header-rows: 1

   * - Assumed
     - Cycle
     - Asserted by
   * - ``choice_ok``: state HALF, and the held image equals ``expected``
       (``spec_half_image`` of the block for pair ``k``)
     - 24
     - ``half_pair_k``, cycle 24
   * - ``format_ok``: every sample whose own cover and that of the samples
       before it hold decodes back, ``spec_decode(BLK_HALF, expected)``
     - 24
     - ``format_half_k``, for every block, sample ``p`` in step ``p``
   * - ``decoded_ok``: the held decoded block equals ``spec_decode`` of the
       taken image, all samples at once, when the taken state was HALF in
       every cycle from 8
     - 31
     - ``decode_half_rules``, cycle 31

It asserts in cycle 31 that the held decoded block equals the block.
``format_half_k`` runs in its own harness on free samples, and its statement
holds for every block, so it holds for this one in any cycle. It is assumed in
cycle 24 beside ``choice_ok``, because a cut signal is free in each cycle and
the two must read ``expected`` in the same cycle. ``half_pair_k`` and
``decode_half_rules`` stand on their own chains (corner tasks, QUARTER fits
and ``half_bridge``, and the two decoder stages), as listed above.

Two points decided the join. The cut is made before ``prep``, because
``opt`` folds the inverted side bit of ``spec_half_image`` into the select of
the rules' decode, and a cut after it left that select reading the rules' fit
bits of the block. The task then failed on a trace that the uncut logic
cannot produce. And bitwuzla runs without its incremental mode, where the final check of the
same task stayed open for more than 5 minutes. The check that the
assumptions can be met in every step is off (``--nopresat``). From cycle 24
on the solver must find an image that decodes to a covered block in every
step, and with that check ``identity_half_0`` also passed but took 268 s of
process time (8 minutes of wall clock) against 84 to 92 s without it, which
would take the six tasks past the CI budget. A copy of each task that compares the decoded block with the block plus one
fails at cycle 31 (70 to 103 s of process time). The failing trace meets
every assumption, so the assumptions can be met through cycle 31 and the
check can fail.

Earlier forms of the join, with the candidates, the encoder output and the
decoded block cut but the rules' image and decode left in, stayed open for
22 minutes (bitwuzla) and 17 minutes (yices) at the final check.

QUARTER by assume-guarantee
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cz_ddpcm_quarter_formal`` is the same one-block bench as the HALF one, at
``N = 4``, ``W = 32``: the block is taken in cycle 2, enters the encoder's skid
buffer in cycle 6 and the decoder in cycle 7, and the decoded block is held
from cycle 15. Each sample of the block is a register of its own without
reset, so every sample is one solver variable. The chain has an encoder
side, a format side and a decoder side, and a join.

The encoder's QUARTER registers (fit bits, fields, anchor and steps) are read
in cycle 6 and checked in cycles 7 to 24, one sample per cycle, then the
plane, then all at once. The staged form forms each residual as the QUARTER
module does, as a difference of first differences. The rules' form is
``spec_quarter_residual`` and ``spec_quarter_plane``.

The format side states the rules' QUARTER decode of ``spec_quarter_image`` as
the closed form of the image's plane words and widened residual fields, each
word a wire of its own. ``quarter_format_fields`` proves that for a block
that fits, those words equal the block's plane and second differences, and
``quarter_format`` cuts the words, assumes that, and proves that the closed
form is the block. Both check in every cycle with no condition on the check,
because yices substitutes the assumed words only when their equalities
stand at the top level. With the check tied to cycle 24, yices did not
decide ``quarter_format`` in 3 minutes, and the lemma in one task (the fit
and the closed form together) was not decided by yices or bitwuzla in 5
minutes.

The decoder's staged form is its own order: row base plus column term, then
the correction from prefix sums of the sign-extended fields at the decoder's
narrow widths (``PrefixWidth``, ``CorrWidth``), with products as repeated
sums. ``decode_quarter_staged`` checks the row bases, column terms and
prefix sums (cycle 9), partial samples and correction (10), samples (11)
and the held block (15) against it. ``decode_quarter_rules`` proves the
rules' decode from it, one sample per cycle. An intermediate form with the
same sums at full width did not help: bitwuzla took 173 s for the rules
step from it, and yices did not decide that step in 5 minutes.

.. list-table::
   :header-rows: 1

   * - Task
     - Proves
     - Assumes, with cut
     - Engine
     - Depth
     - Time
   * - ``quarter_fields``
     - the QUARTER registers in the staged form (cycles 7 to 24)
     - nothing
     - bitwuzla
     - 25
     - 4 s
   * - ``quarter_bridge``
     - the same registers in the rules' form (7 to 24)
     - the staged form, QUARTER registers cut
     - yices
     - 25
     - 4 s
   * - ``quarter_choice``
     - ``choice_ok``, state QUARTER and every image bit as
       ``spec_quarter_image`` gives (cycle 24), for blocks that fit
     - the rules' form of every register at once (24), same cut
     - bitwuzla
     - 25
     - 8 s
   * - ``quarter_format_fields``
     - the plane words and widened fields of the rules' image equal the
       block's plane and second differences (every cycle)
     - the block fits
     - bitwuzla
     - 25
     - 3 s
   * - ``quarter_format``
     - ``format_ok``, the closed form of those words is the block (every
       cycle)
     - ``quarter_format_fields``, the words cut
     - yices
     - 25
     - 2 s
   * - ``decode_quarter_staged``
     - for any QUARTER image, the decoder's stage registers (cycles 9 to
       11) and held block (15) in the staged form
     - nothing, encoder output cut so the image is free
     - bitwuzla
     - 16
     - 7 s
   * - ``decode_quarter_rules``
     - ``decoded_ok``, the held block as ``spec_decode`` gives, sample ``p``
       in cycle ``15 + p``
     - the staged form (15), encoder output and decoded block cut
     - bitwuzla
     - 31
     - 155 s
   * - ``identity_quarter``
     - the decoded block equals the block (cycle 31), for every block that
       fits
     - ``choice_ok``, ``format_ok`` (24) and ``decoded_ok`` (15 to 30),
       with ``out_state``, ``out_data``, ``dec_block`` and ``expected`` cut
     - bitwuzla, not incremental
     - 32
     - 23 s

The times are the process times that sby reported in one ``make formal`` run
of these eight tasks, two at a time (2 minutes 49 seconds of wall clock).
Every task of the chain reads the shared signals of one harness, and each
assumption is the expression its task asserts, in the same cycles.
``decoded_ok`` is assumed only while the taken state has been QUARTER in
every cycle from 8, as ``decode_quarter_rules`` assumes it. The join cuts
before ``prep``, as ``identity_half_<k>`` does, and runs bitwuzla without
the assumption pre-check. A copy of the bench that compares the decoded
block with the block plus one fails ``identity_quarter`` at cycle 31 (19 s),
so its assumptions can be met through cycle 31.

How the parts combine
~~~~~~~~~~~~~~~~~~~~~

For a block ``z`` that the rules encode as QUARTER, every second difference
``e`` fits ``kQ`` bits, so sign-extending its stored low bits gives ``e``
back. The decode formula applied to the stored fields is therefore the closed
form of the block's own plane and full-width differences, which is ``z`` by
``format_closed``. ``format_quarter`` checks the same chain directly on every
block of that shape. For a HALF block the rules take the first covering pair,
and ``format_half_<pair>`` shows that the pair's image decodes to the block.
``encode_quarter`` and the ``half_*`` tasks show that the encoder writes the
rules' state and image, and ``decode_*`` (and for HALF also the
``decode_half_*`` tasks) that the decoder returns the rules' decoded block for
any image, unused bits included. Together they give decode of encode for one
block in each format. For HALF blocks ``identity_half_0`` to
``identity_half_5`` make this join a proof inside SymbiYosys, by assuming
the encoder, decoder and format guarantees as the tasks above assert them.
For QUARTER blocks ``identity_quarter`` does the same at ``W = 32``, on its
own chain of encoder, format and decoder tasks, because ``encode_quarter``,
``decode_quarter`` and ``format_quarter`` run in separate harnesses with no
shared cycle or signal to join on. Every block passes through the same
registers, so the identity
for a stream of blocks with stalls rests on ``flow`` and ``order``, which
show that blocks move through the pipelines intact and in order. That step is
an argument, not a proof.

The one-block harnesses offer a single block from the first cycle after
reset, feed free samples to the input while no block is offered, and always
take the output. A misaligned stage would therefore read those free samples
and fail the check. The output is held in the harness and checked one field
(encoder) or one sample (decoder) per cycle, and each harness asserts that the
output appears and that every part has been checked before the last step, so
a run that never reaches its checks fails. The harnesses assume that
``in_ready_o`` has its value for an always-ready output (low in the first
cycle after reset, high after), which lets the solvers fold the stall logic
away. smtbmc checks at every step that the assumptions can be met, so a wrong
assumption would stop the task instead of passing it.

The samples of ``cz_ddpcm_format_formal`` are registers without reset that
hold their value, so each sample is a separate solver variable. The format
rules build small products as repeated sums. yices then keeps the arithmetic as
linear terms and proves ``format_quarter`` and ``format_closed`` in seconds,
where the same properties over one wide input word, or with products written
as shifts, were not decided within 1 to 2 minutes. The same effect decides
``encode_quarter``, whose RTL forms QUARTER residuals by subtraction only. It
is decided by yices even with the whole image checked at once (150 s). The
other one-block checks at ``W = 36`` were not decided without the pinned ready
(yices and bitwuzla 5 to 6 minutes, z3 3 minutes), and the decoder checks were not
decided with the whole block checked at once (bitwuzla, 10 minutes). At
``W = 16`` the QUARTER decoder check with the whole block at once is decided
in 199 s.

We checked that the proofs can fail. With the two bits of every QUARTER
residual field swapped in the rules, the encoder check with the whole image at
once fails in 62 s, and with ``y T(x)`` replaced by ``x T(x)`` in the closed
form, ``format_quarter`` and ``format_closed`` fail. Each HALF task fails on
a fault planted in a copy of the repository: ``half_corner_0`` with the row
base of corner 0 formed by subtraction (in cycle 5), ``half_quarter_fits``
with a QUARTER column difference formed by addition, ``half_bridge`` with
the rules' step ``DX`` of the left corners negated, ``half_pair_0`` with the
encoder's side mask inverted, ``half_pair_2`` when checked against the image
of the next pair, ``decode_half_staged`` with the decoder's side bit
inverted, ``decode_half_bridge`` with ``x`` and ``y`` swapped in the rules'
plane value, and ``decode_half_rules`` with the two sides swapped in the
rules' HALF decode. The QUARTER chain fails on faults planted in a copy of
the RTL: ``quarter_fields`` with the row residuals of the QUARTER encoder
formed with the wrong sign (``step[p-1] - step[p]``, at cycle 9, the field
of sample 2), ``quarter_choice`` with the anchor and the row step swapped in
the encoder's QUARTER image (at cycle 24), and ``decode_quarter_staged`` with
the decoder's row-1 prefix sums one term short (``k < i``, at cycle 9).

Earlier attempts
~~~~~~~~~~~~~~~~

The end-to-end identity for QUARTER and HALF blocks (``identity``, encoder
into decoder at ``N = 4``, ``W = 16``) is not decided. At depth 24 the first
check was not decided by bitwuzla on QUARTER blocks alone in 30 minutes, by
yices on HALF blocks alone in 16 minutes, or by bitwuzla and ABC ``bmc3`` on
every block in 6 and 4 minutes. At ``W = 36`` one QUARTER block built from its
fields through both pipelines was not decided by yices in 10 minutes. ABC
``iprove`` on the encoder check unrolled over 14 frames (110,000 AND nodes)
had not converged after 5 minutes. The bounds are proved on the tree module
instead of through the pipelines for the same reason.

``flow`` proves the flow module with an enable-driven payload at three stages.
At eight stages the same PDR run did not converge within 500 s. It has not
been tried at the present depths (4 stages in the encoder and 6 in the decoder
at ``N = 4``), so the pipelines at their real depths are covered by the
bounded ``order`` task only.

Simulation checker
------------------

``cz_ddpcm_check`` states the identity as concurrent SVA. It is bound to, or
instantiated beside, an encoder. It queues every block the encoder takes,
decodes every block it sends with its own ``cz_ddpcm_dec`` (whose output is
always taken, so it never stalls), and asserts that the decoded block equals
the queued one and that the bounds are exact and attained. It is simulation
only. We ran it bound into every encoder of the encoder unit testbench at both
sizes, where it passed, and it fails when a residual bit of the decoder is
flipped. The encoder unit testbench binds it into every encoder it builds.

The checker also asserts that every image the encoder sends has the state and
bits the format rules of ``cz_ddpcm_spec.svh`` give for the queued block, and
that every block its decoder returns is the rules' decode of that image. These
are the simulation forms of ``encode_*`` and ``decode_*`` at full size. The
encoder unit test passed with them (2,997 blocks at ``N = 8``, ``W = 32`` and
3,001 at ``N = 4``, ``W = 16``, of which 1,148 and 1,428 HALF). With every
QUARTER residual field of the rules inverted, in a copy built outside the
repository, ``check_encoding_specified`` fires and stops the test. With the
encoder's HALF side mask inverted in a copy, it fires in the ``N = 4``
encoder. With the decoder's HALF side bit inverted in a copy,
``check_bounds_exact`` stops the test first, and run on with an error limit
the test also reports ``check_decoding_specified`` and
``check_decode_identity``.
