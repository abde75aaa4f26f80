DDPCM codec microarchitecture
=============================

The codec is two independent pipelines, the encoder ``cz_ddpcm_enc`` and the
decoder ``cz_ddpcm_dec``. Each takes one ``N x N`` block of ``W``-bit orders
per clock and implements the formats of the interface specification, section
"Compressed block formats". Both are parameterized in ``Side`` (``N``),
``Width`` (``W``) and ``UserWidth``. The product size is ``N = 8``,
``W = 32``, and the proofs run at ``N = 4`` with ``W = 16`` and ``W = 36``.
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
drives every data flip-flop of its pipeline. It comes straight from the count
register, so its buffer tree has the whole cycle.

Neither pipeline registers its input. The first stage of every branch works
on the input port, which the port budgets of the interface allow (see the
synthesis notes, section "Constraints").

Encoder pipeline
----------------

Three branches start from the input port and end in the same stage. The
bounds trees are the longest at ``N = 8`` and HALF is the longest at
``N = 4``. The samples travel beside the branches, because the RAW image is
formed in the last stage. In the first stage they are held by the pair
registers of the bounds trees, which keep both values of every pair and one
swap bit (``value_o`` of ``cz_ddpcm_minmax``).

.. list-table::
   :header-rows: 1

   * - Stage
     - Bounds
     - HALF (per corner, four corners)
     - QUARTER
   * - 1
     - pair compare, one compare per pair for both trees
     -
     -
   * - 2
     - tree level
     - corner value, steps into the block ``DXin``, ``DYin`` and the image
       steps ``DX``, ``DY``
     -
   * - 3
     - tree level
     - ``|x - xc| DXin`` and ``|y - yc| DYin`` for every column and row
     -
   * - 4
     - tree level
     - row bases ``z(xc, yc) + |y - yc| DYin``
     -
   * - 5
     - tree level
     - residual of every sample with its ``kH``-bit fit, only the fit bit and
       the low ``kH`` bits kept, ``A`` from row base 0 and column 0
     - first differences
   * - 6
     - tree level, bounds final
     - six pair covers, first covering pair, side mask, residual select, HALF image
     - second differences with their ``kQ``-bit fit, QUARTER image
   * - out
     - format choice QUARTER, HALF, RAW into the skid buffer
     -
     -

At ``N = 4`` the corners start at the input port and the HALF image is ready
in stage 5, together with the bounds, which are delayed by one stage. A block
leaves ``Latency + 1`` cycles after it is taken, 7 cycles at ``N = 8`` and 6
at ``N = 4``. The register stages are ``max(log2(N^2), 5)``. The encoder unit
test (``unit/ddpcm_enc`` in ``make test``) measures one block per clock at
both sizes. The trees keep the lowest index of the minimum and maximum. The
encoder does not use them, and synthesis removes them.

The corner planes are built from the corner with steps that point into the
block, so every multiple has a factor from 0 to ``N - 1`` and no negative
factor. The plane ``z(xc, yc) + |x - xc| DXin + |y - yc| DYin`` equals
``A + x DX + y DY`` modulo ``2^W``, so the residuals and the stored ``A``,
``DX`` and ``DY`` are those of the specification.

Each stage holds one ``W``-bit add, subtract or compare in depth. A multiple
by a constant factor is written in non-adjacent form (``plus_digits`` and
``minus_digits`` in ``cz_ddpcm_pkg``), so factors up to 7 take one add or
subtract. The residual subtracts have three operands, which is a carry-save
step in front of the adder. The fit tests are an all-equal test of the top
``W - k + 1`` bits behind the subtract of the same stage, followed by a
64-input AND. The pair stage is an AND over ``N^2`` ORs, a six-way priority
pick and a two-way select per sample.

Decoder pipeline
----------------

The decoder splits a sample into a plane term, shared by HALF and QUARTER, and
an addend per sample. The addend is the sign-extended HALF residual, the RAW
word (with a zero plane), or the QUARTER correction
``S(x) + y T(x) + C(x, y)``. The correction is built from prefix sums in
``correction_width`` bits, which is ``kQ + ceil(log2((N-1)(2N-3))) + 1``
(14 bits at ``N = 8``).

The correction starts at the input port. The compressed image (state and
``N^2 W`` bits) waits beside it, and the planes and addends are unpacked from
the delayed image at the end. This carries ``N^2 W + 2`` bits per stage
instead of the ``N^2 (W + 1)`` bits of unpacked addends and the plane bases.

.. list-table::
   :header-rows: 1

   * - Stage
     - Plane and addend
     - QUARTER correction
   * - 1
     - image registered
     - prefix level 1 of row 0, row 1 and every column
   * - 2, 3
     - image delayed
     - prefix levels 2 and 3, giving ``P(x)``, ``T(x)`` and column sums
   * - 4
     - image delayed
     - second prefix level 1 of row 0 and columns, ``y T(x)``
   * - 5
     - image delayed
     - second prefix level 2
   * - 6
     - ``x DXs`` and ``y DYs`` for both sides, image delayed
     - second prefix level 3, giving ``S(x)`` and ``C(x, y)``
   * - 7
     - row bases ``As + y DYs``, image delayed
     - ``S(x) + y T(x) + C(x, y)``
   * - 8
     - sample ``= (As + y DYs) + x DXs + addend``, addend unpacked from the image
     -
   * - 9
     - pair compare, the pair registers hold the samples
     -
   * - 10 to 14
     - tree levels, samples delayed
     -
   * - out
     - skid buffer
     -

A block leaves 15 cycles after it is taken at ``N = 8`` and 11 at ``N = 4``,
and the decoder unit test (``unit/ddpcm_dec`` in ``make test``) measures one
block per clock at both sizes.
The prefix sums are Kogge-Stone trees with one add level per stage
(``cz_ddpcm_prefix``). The decoder never reads image bits that the state does
not use, so random bits in unused chunks or in the QUARTER slots 0, 1 and
``N`` do not change the result.

Modules
-------

======================== ================================================================
Module                   Contents
======================== ================================================================
``cz_ddpcm_pkg``         widths, field positions and branch depths as functions of N and W
``cz_ddpcm_flow``        valid bits, stall, skid buffer, flow assertions
``cz_ddpcm_minmax``      minimum and maximum trees with lowest indices, values after the pair stage
``cz_ddpcm_prefix``      pipelined prefix sum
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

``make synth UNIT=codec`` synthesizes the encoder and then the decoder alone at
``N = 8``, ``W = 32``, ``UserWidth = 8`` with the flow of the synthesis notes
and times them at 2,222 ps at the slow corner. The first row of each pipeline
is the RTL before the changes below, the second the RTL as it is now. Both
were run with ``SYN_CORES=1`` on a shared, loaded machine.

.. list-table::
   :header-rows: 1

   * - Pipeline (``make synth UNIT=codec``)
     - Cells
     - Area (um2)
     - Register bits
     - Worst slack (ps)
     - WNS, TNS (ps)
   * - Encoder, before
     - 329,064
     - 46,097
     - 47,125
     - +964.3
     - 0.0, 0.0
   * - Encoder
     - 292,739
     - 38,155
     - 29,483
     - +782.7
     - 0.0, 0.0
   * - Decoder, before
     - 289,622
     - 43,509
     - 55,723
     - +910.0
     - 0.0, 0.0
   * - Decoder
     - 262,099
     - 38,308
     - 46,055
     - +927.5
     - 0.0, 0.0

Register bits by instance, from the same runs:

.. list-table::
   :header-rows: 1

   * - Part (``make synth UNIT=codec``)
     - Before
     - After
   * - Encoder top (samples, bounds and user delays)
     - 16,521
     - 10,295
   * - Encoder HALF (``u_half``, four corners and the pair choice)
     - 17,525
     - 8,157
   * - Encoder QUARTER (``u_quarter``)
     - 4,559
     - 2,511
   * - Encoder bounds trees (``u_minmax``)
     - 4,272
     - 4,272
   * - Encoder flow and skid buffer (``u_flow``)
     - 4,248
     - 4,248
   * - Decoder top
     - 5,528
     - 3,469
   * - Decoder addend and plane delays (``u_lane_delay``, ``u_plane_delay``)
     - 19,911
     - none
   * - Decoder image delays (``u_image_front``, ``u_image_back``)
     - none
     - 14,350
   * - Decoder QUARTER correction (``u_corr``)
     - 9,480
     - 9,480
   * - Decoder bounds trees (``u_minmax``)
     - 4,272
     - 4,272
   * - Decoder sample delay (``u_block_delay``)
     - 12,288
     - 10,240
   * - Decoder flow and skid buffer (``u_flow``)
     - 4,244
     - 4,244

The encoder's worst path runs from a swap bit of the bounds pairs through the
sample order select into a corner step register (1,431 ps). The decoder's
runs from the state bits of the delayed image through the addend select and
the three-operand sum into a sample register (1,275 ps). Both pipelines meet
the clock with more than 780 ps to spare. The cells fall far less
than the register bits, because most encoder cells are the 256 three-operand
residual subtracts of the four corners and their fit tests, which HALF needs
whatever the registers. Together the two pipelines are still far above the
budget of about 100,000 cells for the codec.

The flip-flops came mostly from payloads carried in pipeline registers. These
changes removed them:

- Neither pipeline registers its input, and the encoder's samples sit in the
  pair registers of the bounds trees in their first stage.
- The corner planes and the QUARTER second differences test their fit in the
  stage of their subtract, so the full-width residuals (``4 x 64`` and ``64``
  words) are no longer registered, and HALF takes 5 stages instead of 7.
- The decoder carries the compressed image to the end of the correction
  instead of the ``W + 1``-bit addends and the plane bases, and the bounds
  trees' pair registers hold the decoded samples in their first stage. The
  image is as wide as a RAW block (2,050 bits with the state), so this saves
  less than the encoder's changes.

The remaining delay lines (the encoder's samples in stages 2 to 6, the
decoder's image in stages 1 to 7 and its samples in stages 10 to 14) stay in
flip-flops. The only register-file macro that ``cz_ram_1r1w`` maps on ASAP7 is
``fakeregfile_128x64`` at 275 um2, and a 2,048-bit delay needs 32 of them
(8,806 um2) whatever its depth. The five stages of encoder samples that they
would replace are 10,240 flip-flops at 0.36 um2 each, about 3,700 um2 before
the enable multiplexers. At these depths a RAM would cut cells and register
bits but add area, so we keep the flip-flops.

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
checker use that file.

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

Tasks
~~~~~

========================= ============================================ ============ ============== ================ ========
Task                      Property                                     Size         Engine         Kind             Time
========================= ============================================ ============ ============== ================ ========
``flow``                  blocks leave in order, none lost or          Latency 3    abc pdr        full proof       12 s
                          duplicated, none without input, at most
                          ``Latency + 2`` held, bounded gap between
                          outputs while ready, not ready in reset
``bounds``                minimum and maximum bracket the values,      16 values of smtbmc         full proof       118 s
                          are attained at their index, and that        16 bits      bitwuzla       (k-induction,
                          index is the lowest                                                      depth 8)
``order``                 encoder into decoder with free valid and     N=4, W=16    smtbmc         bounded,         412 s
                          ready: in order, none lost or duplicated,                 bitwuzla       depth 36
                          none without input, bounded gap between
                          outputs while ready
``identity_raw``          encoder into decoder: decoded block equals   N=4, W=16,   smtbmc         bounded,         76 s
                          the original, state never CLEARED, for       RAW blocks   bitwuzla       depth 26
                          blocks that encode as RAW
``cover``                 a QUARTER, a HALF and a RAW block each       N=4, W=16    smtbmc         cover,           15 s
                          reach the decoder's output                                bitwuzla       reached at
                                                                                                   step 20
``format_quarter``        every block built from a plane and 2-bit     N=4, W=36    smtbmc yices   combinational    4 s
                          residuals by the closed form encodes as                                  (depth 1)
                          QUARTER, with exactly those fields, and
                          decodes back to itself
``format_closed``         the closed form of any block's own plane     N=4, W=36    smtbmc yices   combinational    4 s
                          and full-width second differences is the
                          block
``format_half_0`` to      a block that corner pair 0 to 5 covers       N=4, W=36    smtbmc         combinational,   245 to
``format_half_5``         decodes back to itself from the pair's                    bitwuzla       one sample per   260 s
                          HALF image                                                               step (depth 16)  each
``format_raw``            a RAW image decodes to its block             N=4, W=36    smtbmc         combinational    10 s
                                                                                    bitwuzla
``encode_quarter``        one QUARTER block through the encoder:       N=4, W=36    smtbmc yices   bounded,         286 s
                          state and every image bit as the format                                  depth 36
                          rules give, output within 10 cycles
``encode_half``           the same for one HALF block                  N=4, W=36    smtbmc         not decided,
                                                                                    bitwuzla       not in
                                                                                                   ``make formal``
``decode_quarter``        one QUARTER image with any bits through the  N=4, W=36    smtbmc         bounded,         495 s
                          decoder: every sample as the decode                       bitwuzla       depth 36
                          formulas give, output within 13 cycles
``decode_half``           the same for one HALF image                  N=4, W=36    smtbmc         bounded,         329 s
                                                                                    bitwuzla       depth 36
``identity``              decoded block equals the original for        N=4, W=16    smtbmc         not decided,
                          every block, end to end                                   bitwuzla       not in
                                                                                                   ``make formal``
========================= ============================================ ============ ============== ================ ========

The times of the first five tasks are from one ``make formal`` run on a
shared, loaded machine (``cover`` alone). The times of the other tasks are
wall-clock times of each task run with the command of ``make formal``, with up
to three other tasks beside it on the same machine. We have not timed a whole
``make formal`` run with the new tasks. All task times add up to about 55
minutes, which is about 14 minutes on four cores, more than the 10 minutes the
target aims at.

Every task in the table except ``identity`` and ``encode_half`` is part of
``make formal``. ``encode_half`` is not decided: with the stall logic pinned and
the image checked field by field, bitwuzla did not decide the first part (the
state, which needs the QUARTER and HALF decisions of the encoder to match the
rules) in 5 minutes, and yices did not decide it in 15 minutes. With the
corner pair also fixed to (0, 1) by an assumption, bitwuzla did not decide it
in 7 minutes. It stays in the known-issues list. Until it is proved, the encoder's HALF images are checked
against the format rules in simulation only (below). The decode-of-encode
identity is therefore proved, in the parts described below, for QUARTER
blocks at ``W = 36`` and for RAW
blocks at ``W = 16`` (``identity_raw``). For HALF blocks it rests on
``decode_half`` and ``format_half_*``, with the encoder side checked in
simulation.

How the parts combine
~~~~~~~~~~~~~~~~~~~~~

For a block ``z`` that the rules encode as QUARTER, every second difference
``e`` fits ``kQ`` bits, so sign-extending its stored low bits gives ``e``
back. The decode formula applied to the stored fields is therefore the closed
form of the block's own plane and full-width differences, which is ``z`` by
``format_closed``. ``format_quarter`` checks the same chain directly on every
block of that shape. For a HALF block the rules take the first covering pair,
and ``format_half_<pair>`` shows that the pair's image decodes to the block.
``encode_*`` shows that the encoder writes the rules' state and image, and
``decode_*`` that the decoder returns the rules' decoded block for any image,
unused bits included. Together they give decode of encode for one block in
each format. Every block passes through the same registers, so the identity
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
form, ``format_quarter`` and ``format_closed`` fail.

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
With eight stages the same PDR run did not converge within 500 s,
so the pipelines at their real depths are covered by the bounded ``order``
task only.

A block takes 17 cycles from the encoder's input to the decoder's output at
``N = 4``, ``W = 16`` (6 and 11). ``order`` stops at depth 36, because the
solver time grows about threefold per step at the end of the window (515 s
for step 36 and more than 1,100 s for step 37).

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
repository, ``check_encoding_specified`` fires and stops the test. We
have not planted a fault for ``check_decoding_specified``.
