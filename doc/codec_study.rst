DDPCM format study
==================

We chose the HALF encoder rule and the residual widths of the compressed block
formats (interface specification, section "Compressed block formats") by
encoding the blocks of the generated scene with the codec reference
model. The unit test ``unit/ddpcm_study`` measures every figure in this note.
It is listed in ``dv/regress.list``, so ``make test`` runs it, and
``python3 scripts/regress.py --only ddpcm_study dv/regress.list`` runs it
alone. It prints the figures as METRIC lines and fails unless every encoded
block decodes to itself, the min and max outputs are exact, QUARTER blocks also
decode by the closed form of the specification, and no bit beyond the state's
chunks is set.

Method
------

The scene comes from the generator of the traffic target's scene (``cz_scene``)
at 256 x 256 pixels: two layers of
random planar triangles at overdraw 3, drawn in one shuffled order (seed
1313). We generate it four times, in D24 and D32F and at 1x and 4x MSAA. The
rasterizer model draws every triangle with LESS into the reference model's
exact buffer, which is cleared to 1.0. Then every block of every tile, layer
and sample is cut out and encoded at ``N = 8``, ``W = 32``. That gives 2,048
blocks at 1x and 8,192 at 4x, of which 3 and 13 are never written and would
stay CLEARED. Every share below is a share of the written blocks.

The test also records which triangle wrote each sample last, so that we can
count the visible *regions* of a block (triangles, plus the clear value where
it survives).

Results
-------

With the specified encoder, RAW is the most common format in every
configuration.

============= ========= ====== ====== ===========================
Configuration QUARTER   HALF   RAW    Bytes per written block
============= ========= ====== ====== ===========================
D24, 1x       9.9 %     18.6 % 71.5 % 213.3
D24, 4x       9.9 %     18.5 % 71.6 % 213.3
D32F, 1x      6.9 %     12.7 % 80.4 % 226.5
D32F, 4x      7.0 %     12.7 % 80.3 % 226.3
============= ========= ====== ====== ===========================

The cause is the scene rather than the formats. About 450 triangles cover each
layer three times, so most blocks are crossed by several edges.

============= ============ ============= =============
Configuration One region   Two regions   Three or more
============= ============ ============= =============
D24, 4x       9.9 % (0.0)  22.4 % (4.2)  67.7 % (67.4)
D32F, 4x      9.9 % (0.2)  22.4 % (12.6) 67.7 % (67.5)
============= ============ ============= =============

The figure in parentheses is the share of written blocks that have that many
regions and still end up RAW. The 1x figures differ by less than 0.2 points.
Almost every block with three or more regions is RAW, as expected of formats
with at most one edge. In D24 the formats catch 81 % of the two-region blocks.
D32F loses more of them because the triangles are steep and a plane often
crosses a power of two inside the block, which bends it in order space. The
same effect moves 3 points of D32F blocks from QUARTER to HALF.

HALF rule
---------

We compared three ways of choosing the two sides. The table gives the HALF
share at ``kH = 12``, of all written blocks, among the blocks that are not
QUARTER.

========================================================= ========= =========
Rule                                                      D24, 4x   D32F, 4x
========================================================= ========= =========
Extremes: split at the midpoint of min and max, or at the 7.3 %     7.2 %
binade of the max; planes anchored at the min and max
samples with steps to same-side neighbours
Corners: planes of the four corners, first covering pair  18.5 %    12.7 %
Corners or extremes                                       19.2 %    13.1 %
Nine anchors: corners, edge middles and centre, 36 pairs  20.2 %    13.3 %
========================================================= ========= =========

The extremes rule fails whenever a plane's own range inside the block is
larger than the step at the edge, which is common with these steep triangles.
It also needs the minimum and maximum samples and their four neighbours
selected out of 64, which is a wide multiplexer per value. The corner rule
reads fixed positions only, and its side mask is the fit test against one
corner plane, which the encoder evaluates anyway. Nine anchors gain 1.7
points in D24 for 2.25 times the residual logic, so we specified the corner
rule.

Residual widths
---------------

=============== ================= ================= =================
Width           Value             D24, 4x           D32F, 4x
=============== ================= ================= =================
``kQ``          1                 0.1 %             0.1 %
``kQ``          2 to 6            9.9 %             7.0 %
``kH`` (HALF)   4                 18.4 %            12.6 %
``kH`` (HALF)   6 to 12           18.5 %            12.7 %
=============== ================= ================= =================

The QUARTER share stops growing at two bits, because rounded planes have
second differences between -2 and 2 and the scene has no other single-region
blocks. The HALF share stops growing at about six bits, because a corner plane
with integer steps is at most 15 away from a rounded plane anywhere in the
block. We nevertheless chose the largest widths that fit, ``kQ = 6`` and
``kH = 12``, given by the formulas of the specification. Every range check and
every residual add is ``W`` bits wide whatever the field width, so narrower
fields would save almost no logic and would only leave bits unused. The extra
headroom covers blocks whose residuals exceed those of a rounded plane, which
this scene does not contain, such as shallow planes crossing a power of two
in D32F.

Not measured
------------

- The DRAM traffic per fine-tested sample. The mean bytes per written block
  above are the size of one write-back of each block, not a traffic figure.
  The performance notes give the traffic of the block with the codec in its
  tile path.
- The area of the encoder and decoder under the rules that were not chosen.
  The synthesis notes give the cells of the built encoder and decoder.
