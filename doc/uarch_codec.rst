DDPCM codec microarchitecture
=============================

The codec is two independent pipelines, the encoder ``cz_ddpcm_enc`` and the
decoder ``cz_ddpcm_dec``. Each takes one ``N x N`` block of ``W``-bit orders
per clock and implements the formats of the interface specification, section
"Compressed block formats". Both are parameterized in ``Side`` (``N``),
``Width`` (``W``) and ``UserWidth``. The product size is ``N = 8``,
``W = 32``, and the proofs run at ``N = 4``, ``W = 16``. Every field width and
position comes from functions of ``N`` and ``W`` in ``cz_ddpcm_pkg``, so the
two sizes are the same RTL.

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
one after the other and fails unless every one reports PASS. The harnesses
hold reset in the first cycle and state every property as a one-expression
immediate assert.

================ ========================================== ============== ============ =============== ========
Task             Property                                   Size           Engine       Kind            Time
================ ========================================== ============== ============ =============== ========
``flow``         blocks leave in order, none lost or        ``Latency=3``  abc pdr      full proof      20 s
                 duplicated, none without input, at most
                 ``Latency + 2`` held, bounded gap between
                 outputs while ready, not ready in reset
``bounds``       minimum and maximum bracket the values,    16 values of   smtbmc       full proof      128 s
                 are attained at their index, and that      16 bits        bitwuzla     (k-induction,
                 index is the lowest                                                    depth 8)
``order``        encoder into decoder with free valid and   N=4, W=16      smtbmc       bounded,        not decided
                 ready: in order, none lost or duplicated,                 bitwuzla     depth 40        (see below)
                 none without input, bounded gap between
                 outputs while ready
``identity_raw`` encoder into decoder: decoded block equals N=4, W=16,     smtbmc       bounded,        76 s
                 the original, state never CLEARED, for     RAW blocks     bitwuzla     depth 26
                 blocks that encode as RAW
``cover``        a QUARTER, a HALF and a RAW block each     N=4, W=16      smtbmc       cover,          15 s
                 reach the decoder's output                                bitwuzla     reached at
                                                                                        step 20
``identity``     decoded block equals the original for      N=4, W=16      smtbmc       not decided,
                 every block                                               bitwuzla     not in
                                                                                        ``make formal``
================ ========================================== ============== ============ =============== ========

The times are wall-clock times of the tasks of ``make formal`` run one after
the other with the same ``sby`` commands on a shared machine. ``flow``,
``bounds`` and ``order`` ran at a load of about 24 on 8 cores, and
``identity_raw`` and ``cover`` at a load of about 6.

``order`` does not finish at depth 40 since the pipelines became shorter.
Steps 32 to 36 took 21 s, 35 s, 90 s, 167 s and 515 s, and step 37 was still
open when the run was stopped after 1,673 s in all. A block now
takes 17 cycles from the encoder's input to the decoder's output instead of
21, so depth 40 covers four more cycles of output traffic than it did, and
the solver time grows about threefold per step at the end of the window.
The same task with only the depth changed to 36, which covers the same output
cycles as depth 40 did before, passes in 412 s on the present RTL. The depth
in ``cz_ddpcm.sby`` is still 40, so ``make formal`` fails on ``order`` until
it is changed.



``cz_ddpcm_formal`` connects the encoder's output to the decoder's input at
``N = 4``, ``W = 16``, the smallest size the width formulas allow. The
original block rides through both pipelines in the user bits, so no reference
queue is needed. A block takes 17 cycles from the encoder's input to the
decoder's output (6 and 11), and the first block is taken in the second cycle
after reset, so step 20 is the first at which a decoded block is checked and
depth 26 checks seven blocks. The identity tasks hold the input
valid and the output ready, so a new block enters every cycle. Stalls are
covered by ``flow`` and ``order``, which carry sequence numbers instead of
samples.

``flow`` proves the flow module with an enable-driven payload at three stages.
At the encoder's eight stages the same PDR run did not converge within 500 s,
so the pipelines at their real depths are covered by the bounded ``order``
task only.

The identity for QUARTER and HALF blocks is not proved. At depth 24 the first
check was not decided by bitwuzla on QUARTER blocks alone in 30 minutes, by
yices on HALF blocks alone in 16 minutes, or by bitwuzla and ABC ``bmc3`` on
every block in 6 and 4 minutes. To find the cause we tried the arithmetic
alone, outside the RTL. The HALF round trip (residual against a plane, then
plane plus sign-extended residual) on 16 free samples is proved in seconds,
so for HALF the hard part is matching the planes in the image fields of the
chosen corner pair with the encoder's per-corner planes. Checking the
encoder's HALF image against the decode formula at the encoder's output,
without the decoder, was not decided in 10 minutes either. The QUARTER round trip (second differences, then the
closed form of the specification) was not decided in 4 minutes even alone, so
for QUARTER the bit-level arithmetic is the limit at ``W = 16``. The bounds
are proved on the tree module instead of through the pipelines for the same
reason. The identity of every format is checked at full size in simulation
(below).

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
