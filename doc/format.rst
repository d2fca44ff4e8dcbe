Rossland-VENC bitstream format
==============================

A Rossland-VENC frame is one intra-coded picture. It is stored as a frame
header, a slice table and the slice data, in that order, in one contiguous
buffer. Every slice is coded on its own: its coefficients are quantized at
one scale chosen for that slice, and its entropy coder and DC predictor start
from fixed values. A decoder can therefore decode any slice from the frame
header, the slice table and the slice's own bytes.

This document is the specification that the RTL, the reference model and
the tests are checked against. Everything that bit-exactness depends on is
given here, and a decoder can be written from it alone.

Conventions
-----------

Integers in headers and tables of the bitstream are unsigned and big-endian.
Within the coded data, bits are written most significant bit first: the
first bit of a code goes to bit 7 of its byte. ``x >> n`` is an arithmetic
shift right (floor division by 2^n), ``bitlen(v)`` is the number of bits of
an unsigned integer (``bitlen(0) = 0``, ``bitlen(1) = 1``, ``bitlen(5) = 3``),
and ``ceil(a / b)`` is rounded up. "Ones" and "a zero" in a code mean literal
bits.

Pictures, macroblocks and slices
--------------------------------

A picture is W x H luma samples with 2 <= W <= 8192 and 1 <= H <= 4320 (the
interface document gives the sizes that the block accepts). Chroma is 4:2:2
(each chroma plane ``ceil(W/2)`` x H, W may be odd) or 4:4:4 (W x H). Samples are 10 or 12
bits.

The picture is divided into macroblocks of 16 x 16 luma samples and the
chroma samples at the same place: ``mb_cols = ceil(W / 16)`` and
``mb_rows = ceil(H / 16)``. Samples beyond the right or bottom picture edge
are taken from the last column and the last line of the same plane (edge
replication), first to the right, then down. In 4:2:2 each chroma plane is
replicated from its own last column.

A macroblock row is divided into slices of ``slice_mbs = 2^slice_log2``
macroblocks (1, 2, 4 or 8) from left to right. When ``mb_cols`` is not a
multiple of ``slice_mbs``, the last slice of every row is narrower and holds
the remaining ``mb_cols mod slice_mbs`` macroblocks. Slices are numbered in
raster order from 0: ``slices_per_row = ceil(mb_cols / slice_mbs)`` and the
frame has ``num_slices = slices_per_row * mb_rows`` slices. At 8192 x 4320
with single-macroblock slices this is 138,240 slices, the largest count.

An interlaced frame is coded as its two fields, each divided in this way as
a picture of its own (section Interlaced frames). Its slice count can exceed
the count above by one row of slices. A proxy frame is a frame of the
source picture halved in both directions (section Proxy frames).

Frame layout
------------

.. list-table:: Frame
   :header-rows: 1

   * - Byte offset
     - Size
     - Content
   * - 0
     - 160
     - Frame header
   * - 160
     - ``table_bytes = 32 * ceil(2 * num_slices / 32)``
     - Slice table: one 16-bit size per slice, then zero bytes up to the end
   * - ``data_offset = 160 + table_bytes``
     - sum of slice sizes
     - Slices 0, 1, 2 ... back to back, each starting on a byte

The frame size is ``data_offset`` plus the sum of the slice sizes. Entry j of
the slice table is the size of slice j in bytes, slice header included, so
slice j starts at ``data_offset`` plus the sizes of slices 0 to j-1.

.. list-table:: Frame header (160 bytes)
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
   * - 0
     - 4
     - Magic, the ASCII bytes ``RSLV``
   * - 4
     - 1
     - Format version: 1 for a progressive frame, 2 for an interlaced frame
   * - 5
     - 1
     - Chroma format: 0 for 4:2:2, 1 for 4:4:4
   * - 6
     - 1
     - Bit depth: 10 or 12
   * - 7
     - 1
     - ``slice_log2`` (0 to 3)
   * - 8
     - 2
     - Width W
   * - 10
     - 2
     - Height H
   * - 12
     - 4
     - ``num_slices``
   * - 16
     - 4
     - Frame size in bytes
   * - 20
     - 4
     - ``data_offset``
   * - 24
     - 1
     - Alpha flag: 1 when the frame carries an alpha plane, otherwise 0
   * - 25
     - 1
     - Field mode: 0 progressive, 1 interlaced with the top field first, 2
       interlaced with the bottom field first
   * - 26
     - 1
     - Proxy flag: 1 in a proxy frame, otherwise 0
   * - 27
     - 1
     - Zero
   * - 28
     - 4
     - ``n0``, the slices of the first coded field, 0 in a progressive frame
   * - 32
     - 64
     - Luma quantization matrix, entry ``w[v][u]`` at offset ``32 + 8v + u``
   * - 96
     - 64
     - Chroma quantization matrix, entry at offset ``96 + 8v + u``

Matrix entries are 1 to 255. ``v`` is the vertical and ``u`` the horizontal
frequency.

Slice header
------------

Every slice starts with a 4-byte header:

.. list-table:: Slice header (4 bytes)
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
   * - 0
     - 1
     - Scale index s, 1 to 64
   * - 1
     - 1
     - Zero
   * - 2
     - 2
     - ``luma_bytes``, the size of the luma data

The luma data follows the header and the chroma data follows the luma data.
The chroma data size is the slice size less 4 less ``luma_bytes``. No field
depends on another slice.

In a frame with the alpha flag set, the slice header is 6 bytes long. It
has the four bytes above and then ``alpha_bytes``, the size of the slice's
alpha data, in 2 bytes at offset 4. The luma data starts at offset 6, the
chroma data follows it, and the alpha data follows the chroma data, so the
chroma data size is the slice size less 6 less ``luma_bytes`` less
``alpha_bytes``.

Sample domain
-------------

Before the transform every sample is brought to 12 bits and centred:
``x = (sample << (12 - bit_depth)) - 2048``, so x lies in [-2048, 2047] for
both bit depths. A 10-bit sample uses only the low 10 bits of its 16-bit
container and a 12-bit sample the low 12 bits; the upper bits are ignored.

Forward transform
-----------------

The transform is an 8 x 8 row-column DCT in integer arithmetic. A row pass
transforms each line of the block and rounds its results to 3 fraction bits,
and a column pass transforms each column of that intermediate block and
rounds to integers. Every product and sum inside a pass is exact, so the two
roundings are the only ones, and you can reproduce the transform bit for bit
with 64-bit integers.

Both passes use the same 8-point butterfly. It takes eight inputs ``i[0]``
to ``i[7]`` and seven constants ``k1`` to ``k7`` and gives eight exact sums
``o[0]`` to ``o[7]``:

::

   s0 = i[0] + i[7]    d0 = i[0] - i[7]
   s1 = i[1] + i[6]    d1 = i[1] - i[6]
   s2 = i[2] + i[5]    d2 = i[2] - i[5]
   s3 = i[3] + i[4]    d3 = i[3] - i[4]

   p0 = s0 + s3    q0 = s0 - s3
   p1 = s1 + s2    q1 = s1 - s2

   o[0] = k4 * (p0 + p1)
   o[4] = k4 * (p0 - p1)
   o[2] = k2 * q0 + k6 * q1
   o[6] = k6 * q0 - k2 * q1
   o[1] = k1 * d0 + k3 * d1 + k5 * d2 + k7 * d3
   o[3] = k3 * d0 - k7 * d1 - k1 * d2 - k5 * d3
   o[5] = k5 * d0 - k1 * d1 + k7 * d2 + k3 * d3
   o[7] = k7 * d0 - k5 * d1 + k3 * d2 - k1 * d3

The row pass applies the butterfly with the row constants to each line y,
with ``i[n] = x[y][n]`` for the sample in column n, and rounds each sum:

::

   Y[y][u] = (o[u] + 4096) >> 13

The column pass applies it with the column constants to each column u of
Y, with ``i[y] = Y[y][u]``, and gives the coefficients:

::

   C[v][u] = (o[v] + 262144) >> 19

Both roundings add half and shift, so a value exactly halfway rounds up.
``C[v][u]`` is the coefficient of vertical frequency v and horizontal
frequency u.

Constants
~~~~~~~~~

Constant ``kn`` of the row pass is ``2^16 * g * cos(n * pi / 16) / 2`` and
constant ``kn`` of the column pass is ``2^16 * cos(n * pi / 16) / (2 * g)``,
each quantized to an integer with at most five signed-power-of-two terms
(``k4`` stands for ``cos(pi / 4) / 2``, the square root of 1/8). The gain g
is about 1.4587 and cancels between the passes. It was chosen so that all
14 constants lie close to such integers. In the RTL every product is the sum
of the terms below, computed by a pipelined adder tree, and no multiplier is
used.

.. list-table:: Transform constants
   :header-rows: 1

   * - Constant
     - Row pass
     - Row terms
     - Column pass
     - Column terms
   * - k1
     - 46880
     - 2^16 - 2^14 - 2^11 - 2^8 + 2^5
     - 22032
     - 2^15 - 2^13 - 2^11 - 2^9 + 2^4
   * - k2
     - 44160
     - 2^16 - 2^14 - 2^12 - 2^10 + 2^7
     - 20754
     - 2^14 + 2^12 + 2^8 + 2^4 + 2^1
   * - k3
     - 39744
     - 2^15 + 2^13 - 2^10 - 2^8 + 2^6
     - 18678
     - 2^14 + 2^11 + 2^8 - 2^3 - 2^1
   * - k4
     - 33799
     - 2^15 + 2^10 + 2^3 - 2^0
     - 15884
     - 2^14 - 2^9 + 2^4 - 2^2
   * - k5
     - 26556
     - 2^15 - 2^13 + 2^11 - 2^6 - 2^2
     - 12480
     - 2^14 - 2^12 + 2^8 - 2^6
   * - k6
     - 18292
     - 2^14 + 2^11 - 2^7 - 2^4 + 2^2
     - 8596
     - 2^13 + 2^9 - 2^7 + 2^4 + 2^2
   * - k7
     - 9326
     - 2^13 + 2^10 + 2^7 - 2^4 - 2^1
     - 4382
     - 2^12 + 2^8 + 2^5 - 2^1

The constants were chosen offline with ``tools/dct_constants.py``. It scans
the gain g, quantizes every constant to the nearest integer with at most
five terms, and then re-optimizes the quantized constants against the
floating-point DCT with a Nelder-Mead search (SciPy). In each round the
constants of one pass are moved as real numbers to absorb the quantization
error of the other pass, and are then quantized again. The cost is the worst-case error bound
below plus half the largest rms error. Both methods, the decomposition of
fixed-coefficient multipliers into pipelined signed-power-of-two adder
trees and the re-optimization of quantized constants against the
floating-point reference, follow "FPGA implementation of a direct digital
frequency synthesizer based on piecewise polynomial approximation"
(Application of Electronic Technique), sections 2.1 and 2.2.

Ranges
~~~~~~

With x in [-2048, 2047] the values stay within these bounds, which are
reached or nearly reached by blocks of extreme samples:

.. list-table:: Value ranges
   :header-rows: 1

   * - Value
     - Bound
     - Signed width
   * - Row sums ``o[u]``
     - 553,762,816
     - 31 bits
   * - ``Y[y][u]``
     - 67,598
     - 18 bits
   * - Column sums ``o[v]``
     - 8,589,813,056
     - 34 bits
   * - ``C[v][u]``
     - -16384 to 16381
     - 16 bits

``C[v][u]`` never leaves [-16384, 16383], so no clamp is applied.

Accuracy
~~~~~~~~

Let ``T[v][u]`` be the orthonormal DCT-II of x in exact arithmetic. For
every block, the column sum before its rounding, ``o[v] / 2^19``, differs
from ``T[v][u]`` by at most 0.537. The bound is the sum of two terms. The
first is 2048 times the sum of the absolute differences between the 64
weights that the integer constants give each sample and the exact weights,
which covers the constants. The second is the largest row rounding error,
1/16, times the sum of the absolute column weights of that coefficient (the
column constants divided by 2^16), which covers the row pass. The largest sum over the 64 coefficients is the
bound. Because it is below 1, every ``C[v][u]`` is within 1 of ``T[v][u]``
rounded to the nearest integer.

.. list-table:: Accuracy over the 10,000 blocks of the DCT testbench
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
   * - Coefficients within 1 of the rounded ``T[v][u]``
     - at least 99.9%
     - 100%
   * - Largest error
     - at most 2
     - 1
   * - Mean error
     - within 0.01
     - +0.00003

The blocks are uniform and Gaussian noise, full-range checkerboards and
stripes, ramps, flat blocks, impulses, full-range patterns of every basis
function and smooth random blocks. ``T[v][u]`` is computed by SciPy's
``dctn`` with ``norm='ortho'``.

Quantizer
---------

Each coefficient is quantized with the matrix entry ``w`` at its position
(luma matrix for luma blocks, chroma matrix for Cb and Cr) and the slice's
scale s. The quantizer step is ``w * M(s) / 16``, where M is the scale
table:

.. list-table:: Scale table M(s)
   :header-rows: 1

   * - s
     - M(s)
   * - 1 to 8
     - 16, 18, 20, 22, 24, 26, 29, 32
   * - 9 to 16
     - 35, 39, 43, 48, 53, 58, 64, 71
   * - 17 to 24
     - 78, 86, 95, 105, 116, 128, 141, 156
   * - 25 to 32
     - 172, 190, 210, 232, 256, 283, 312, 345
   * - 33 to 40
     - 380, 420, 464, 512, 565, 624, 689, 761
   * - 41 to 48
     - 840, 927, 1024, 1131, 1248, 1378, 1522, 1680
   * - 49 to 56
     - 1855, 2048, 2261, 2497, 2756, 3043, 3360, 3710
   * - 57 to 64
     - 4096, 4522, 4993, 5513, 6087, 6720, 7420, 8192

M(s) is ``round(16 * 2^((s-1)/7))``, so neighbouring scales differ by about
10%. The division is replaced by two reciprocals, one per matrix entry and one
per scale:

``RW(w) = (65536 + (w >> 1)) div w`` for w = 1 to 255 (17 bits)

``RS(s) = (1048576 + (M(s) >> 1)) div M(s)`` for s = 1 to 64 (17 bits)

where ``div`` is integer division of non-negative numbers. For a
coefficient C, with ``a = |C|``:

``p = (a * RW(w)) >> 12``

``m = min((p * RS(s) + 393216) >> 20, 16383)``

and the level is ``L = m`` for ``C >= 0`` and ``L = -m`` otherwise. The
constant 393216 is 3/8 of 2^20, a rounding offset that widens the zero bin.
The magnitude of L never exceeds 16383. Both reciprocal tables are constants of the design,
so no division is done in hardware.

Blocks and scan
---------------

Each slice is coded as two components: luma and chroma. The blocks of a
component are numbered in the order below, macroblock by macroblock from the
left of the slice, where T, B, L and R stand for top, bottom, left and right
8 x 8 blocks of the macroblock's area in that plane.

.. list-table:: Block numbering inside macroblock m of a slice
   :header-rows: 1

   * - Component
     - Blocks per macroblock
     - Order
   * - Luma
     - 4
     - 4m: TL, 4m+1: TR, 4m+2: BL, 4m+3: BR
   * - Chroma 4:2:2
     - 4
     - 4m: Cb T, 4m+1: Cr T, 4m+2: Cb B, 4m+3: Cr B
   * - Chroma 4:4:4
     - 8
     - 8m: Cb TL, Cr TL, Cb TR, Cr TR, Cb BL, Cr BL, Cb BR, 8m+7: Cr BR

Blocks 2i and 2i+1 of a component always form a pair: the left and right
luma blocks of one macroblock line, or the Cb and Cr blocks at the same
place. A component of a slice of ``mbs`` macroblocks has N blocks, with
``N = 4 * mbs`` for luma and 4:2:2 chroma and ``N = 8 * mbs`` for 4:4:4
chroma.

Within a block, positions are visited in the zigzag order of the table
below, which gives for each scan position p = 0 to 63 the raster index
``8v + u``:

::

   0  1  8 16  9  2  3 10 17 24 32 25 18 11  4  5
  12 19 26 33 40 48 41 34 27 20 13  6  7 14 21 28
  35 42 49 56 57 50 43 36 29 22 15 23 30 37 44 51
  58 59 52 45 38 31 39 46 53 60 61 54 47 55 62 63

Every block of an interlaced frame uses the field scan of section
Interlaced frames instead, and everything below holds for it unchanged.

The scan of a component interleaves its blocks: scan index
``i = p * N + k`` holds position p of block k. The first N entries are the DC
coefficients of blocks 0 to N-1 in order, followed by position 1 of every
block, then position 2, and so on. Pairs stay neighbours in the scan, which
is what the hardware's 32-bit coefficient pairs rely on.

Component data
--------------

A component's data is its DC tokens followed by its AC tokens, written as
one bit string and padded with zero bits to a whole byte. Three adaptive
chains code the data: a DC chain, a run chain and a level chain. Each chain
has a state of 3 bits (0 to 7), and every chain and the DC predictor restart
at the start of each component of each slice, with the DC state at 3 and the
run and level states at 0.

DC tokens
~~~~~~~~~

Let ``D_k`` be the quantized DC level of block k. The prediction of block k
is ``D_(k-2)`` for k >= 2 and 0 for blocks 0 and 1, so the left and right
luma blocks and the Cb and Cr blocks are each predicted from their own
kind. The difference ``d = D_k - pred`` is mapped to an unsigned value
``v = 2d`` for d >= 0 and ``v = -2d - 1`` for d < 0 (at most 65,532), which
is coded with the DC code of the current DC state. The DC state is then
updated with v.

AC tokens
~~~~~~~~~

The AC part of the scan, indices N to 64N-1, holds ``total = 63N``
coefficients. It is coded as a sequence of tokens. Each token stands for a
run of r zero coefficients (r >= 0) followed by one nonzero level L. A token
is coded as the run code of r, the level code of ``|L| - 1``, then one sign
bit (1 for negative), unless the token escape applies. After the token the
run state is updated with r and the level state with ``|L| - 1``.

When the coefficients after the last nonzero one are all zero, an end run
closes the component: the run code of the number of those zeros, with no
level and no sign. A decoder knows the end has been reached when its scan
position equals ``total``, either after a token or after an end run. A
component whose last AC coefficient is nonzero has no end run, and one whose
AC coefficients are all zero is only an end run of ``63N``.

Code families
~~~~~~~~~~~~~

All codes are built from one hybrid code ``H(v; k, R)`` of an unsigned value
v with a Golomb-Rice parameter k and a Rice limit R:

- With ``q = v >> k``: if ``q < R`` the code is q ones, a zero and the low k
  bits of v. It has ``q + 1 + k`` bits and q leading ones.
- Otherwise let ``u = v - (R << k)``, ``t = (u >> k) + 1`` and
  ``n = bitlen(t) - 1``. The code is ``R + n`` ones, a zero, the low n bits
  of t and the low k bits of u. It has ``R + 2n + 1 + k`` bits and ``R + n``
  leading ones. This is an exp-Golomb code of ``u >> k`` behind the Rice
  prefix.

The parameter k of every code is the state of its chain.

.. list-table:: Code families
   :header-rows: 1

   * - Code
     - Rice limit R
     - Regular when
     - Escape
   * - DC
     - 3
     - fewer than 16 leading ones and at most 32 bits
     - 16 ones, then v in 16 bits (32 bits)
   * - Run, inside a token
     - 2
     - fewer than 5 leading ones, and the whole token at most 32 bits
     - token escape: 5 ones, r in 12 bits, ``|L| - 1`` in 14 bits, sign (32
       bits)
   * - Run, end run
     - 2
     - fewer than 5 leading ones
     - 5 ones, then r in 12 bits (17 bits)
   * - Level
     - 3
     - as part of a regular token
     - (only through the token escape)

A regular token is its run code, level code and sign bit, and it is used only
when its run code has fewer than 5 leading ones and the three parts add up to
at most 32 bits. Otherwise the token is coded with the token escape. A
decoder that reads 5 leading ones at the start of a run code takes the escape
form: it reads r in 12 bits, and unless that run reaches ``total`` it then
reads ``|L| - 1`` in 14 bits and the sign. The escapes do not change how the
states are updated.

No code, token or escape is longer than 32 bits.

Adaptation
~~~~~~~~~~

After a DC value, run or level value v is coded, its chain moves from state
S to

``S' = (S + min(bitlen(v), 8)) >> 1``

which is at most 7. The next state depends only on the current state and
the value just coded. The table gives S' for every state and every
``b = min(bitlen(v), 8)``:

::

   S\b  0 1 2 3 4 5 6 7 8
   0    0 0 1 1 2 2 3 3 4
   1    0 1 1 2 2 3 3 4 4
   2    1 1 2 2 3 3 4 4 5
   3    1 2 2 3 3 4 4 5 5
   4    2 2 3 3 4 4 5 5 6
   5    2 3 3 4 4 5 5 6 6
   6    3 3 4 4 5 5 6 6 7
   7    3 4 4 5 5 6 6 7 7

Sizes and bounds
----------------

A component is ``ceil(bits / 8)`` bytes, where bits is the sum of the lengths
of its DC tokens, AC tokens and end run. The slice size is 4 plus the luma
and the chroma bytes, or in a frame with alpha 6 plus the luma, chroma and
alpha bytes. Because every token is at most 32 bits and a component
has at most 64 codes per block, luma takes at most 8,192 bytes at 8
macroblocks, 4:2:2 chroma 8,192 and 4:4:4 chroma 16,384. The largest slice
is therefore 16,388 bytes in 4:2:2 and 24,580 bytes in 4:4:4, within the
16-bit slice table entry.

Alpha plane
-----------

A frame can carry an alpha plane of W x H samples at the picture's bit
depth, in 16-bit containers like the other planes. As there, a sample uses
only the low bits of its container and the upper bits are ignored. Alpha is coded
losslessly. It is not transformed or quantized, and the alpha data of a
slice does not depend on the slice's scale. A frame without alpha is coded
exactly as described in the sections above, with the alpha flag at zero and
4-byte slice headers.

Alpha scan
~~~~~~~~~~

The alpha samples of a slice are visited macroblock by macroblock from the
left, and inside a macroblock line by line from the top, each line from left
to right. A slice of ``mbs`` macroblocks therefore has ``total = 256 * mbs``
alpha samples, and sample ``n`` of the scan is column ``n mod 16`` of line
``(n >> 4) mod 16`` of macroblock ``n >> 8`` of the slice. Samples beyond
the right or bottom picture edge are replicated as in luma and are coded
like any other. A decoder discards them.

Prediction
~~~~~~~~~~

Let ``a(m, y, x)`` be the alpha sample at column x and line y of
macroblock m of the slice, with x and y from 0 to 15. Its prediction is
``p`` below, where ``depth`` is the bit depth:

.. list-table:: Alpha prediction
   :header-rows: 1

   * - Sample
     - Prediction p
   * - x > 0
     - ``a(m, y, x - 1)``, the sample to the left
   * - x = 0, m > 0
     - ``a(m - 1, y, 15)``, the last sample of the same line of the
       macroblock to the left
   * - x = 0, m = 0, y > 0
     - ``a(0, y - 1, 0)``, the sample above
   * - x = 0, m = 0, y = 0
     - ``2^(depth - 1)``

Every prediction is a sample of the same slice that comes before it in
the scan, so the encoder computes all differences of a line at once, and
it keeps only the last column of the previous macroblock.

The difference ``d = (a - p) mod 2^depth`` is taken as a signed value,
``e = d`` for ``d < 2^(depth - 1)`` and ``e = d - 2^depth`` otherwise, and
mapped to an unsigned value ``v = 2e`` for ``e >= 0`` and ``v = -2e - 1``
for ``e < 0``. The value v lies in 0 to ``2^depth - 1``. A step of half the
range (e = ``-2^(depth - 1)``) maps to the largest value, and a step from 0
to the largest sample (e = -1) maps to 1.

Tokens
~~~~~~

The values of the scan are coded as tokens. Each token stands for a run of
r zero values (r >= 0) followed by one nonzero value v. It is coded as the
alpha run code of r and then the alpha value code of ``v - 1``, with no
sign. After the token the alpha run state is updated with r and the alpha
value state with ``v - 1``.

When the values after the last nonzero one are all zero, an end run closes
the slice's alpha data: the alpha run code of the number of those zeros.
A decoder knows the end has been reached when its scan position equals
``total``, either after a token or after an end run. Alpha data whose last
value is nonzero has no end run, and alpha data whose values are all zero
is only an end run of ``total``.

Codes and adaptation
~~~~~~~~~~~~~~~~~~~~

The alpha codes are ``H(v; k, R)`` codes (see Code families) with their
own chains, the alpha run chain and the alpha value chain. Each chain has a
state of 3 bits and adapts with the rule and table of the Adaptation
section. Both chains start at state 0 at the start of every slice.

.. list-table:: Alpha code families
   :header-rows: 1

   * - Code
     - Rice limit R
     - Regular when
     - Escape
   * - Alpha run, inside a token
     - 2
     - fewer than 5 leading ones, and the whole token at most 32 bits
     - token escape: 5 ones, r in 12 bits, ``v - 1`` in 12 bits (29 bits)
   * - Alpha run, end run
     - 2
     - fewer than 5 leading ones
     - 5 ones, then r in 12 bits (17 bits)
   * - Alpha value
     - 3
     - as part of a regular token
     - (only through the token escape)

A regular token is its run code followed by its value code. It is used only
when its run code has fewer than 5 leading ones and the two parts add up to
at most 32 bits, and the token escape is used otherwise. A decoder that
reads 5 leading ones at the start of an alpha run code reads r in 12 bits,
and unless that run reaches ``total`` it then reads ``v - 1`` in 12 bits.
``v - 1`` is written in 12 bits at both bit depths. The escapes do not
change how the states are updated. No alpha code, token or escape is longer
than 32 bits.

The alpha data of a slice is one bit string, padded with zero bits to a
whole byte. Its size is ``alpha_bytes = ceil(bits / 8)``, where bits is the
sum of the lengths of its tokens and its end run.

Alpha bounds
~~~~~~~~~~~~

Every token stands for at least one sample and an end run for at least
one, so a slice has at most ``total`` alpha codes of at most 32 bits each.
A slice of 8 macroblocks therefore has at most 8,192 alpha bytes, and in
general ``1,024 * mbs``. The largest slice of a frame with alpha is
6 + 8,192 + 8,192 + 8,192 = 24,582 bytes in 4:2:2 and
6 + 8,192 + 16,384 + 8,192 = 32,774 bytes in 4:4:4, within the 16-bit slice
table entry.

The bound is not reached, because the chains adapt. The longest alpha codes come from a slice in which every sample differs
from its prediction by half the range, such as a checkerboard of 0 and
``2^(depth - 1)``. Every value is then ``2^depth - 1``, the largest, and the
value chain settles at state 7 after three tokens. Alternating 0 and the
largest sample codes short, because each step is -1 or +1 modulo
``2^depth`` and gives the values 1 and 2. The reference model measures the
figures below for a slice of 8 macroblocks, and ``make alpha-longest``
prints them. A search over every value sequence of such a slice (a dynamic
program over the scan position and both chain states) finds no slice with
more alpha bits, so this pattern gives the largest alpha slice.

.. list-table:: Longest alpha codes at 8 macroblocks
   :header-rows: 1

   * - Figure
     - 10-bit
     - 12-bit
     - Bound
   * - Alpha bits of the slice
     - 32,779
     - 40,971
     - 65,536
   * - ``alpha_bytes``
     - 4,098
     - 5,122
     - 8,192
   * - Longest code in the slice, the first token (bits)
     - 23
     - 27
     - 32

The longest code of any slice is a regular token of exactly 32 bits, for
example a run of 0 at run state 6 and ``v - 1 = 2052`` at value state 1
in 12 bits. The largest 4:4:4 12-bit slice with alpha that the model
measured is 18,478 bytes, a slice of random 0 and 4095 samples coded at
scale 1 with unit matrices and the alpha pattern above. It is well within
the 32,774-byte bound and the 65,535 bytes of the slice table entry.

Interlaced frames
-----------------

An interlaced frame holds two fields that were captured at different
times, and its height H is at least 2, so each field has at least one
line. The top field is the even frame lines (0, 2, 4 ...) and has
``H_top = ceil(H / 2)`` lines, and the bottom field is the odd lines and has
``H_bot = floor(H / 2)`` lines. The field that comes first in time is coded
first, and the frame header's field mode says which one that is. Line y of
a field is frame line ``2y + parity``, with parity 0 for the top field and 1
for the bottom field, in every plane of the frame, alpha included.

Fields and slices
~~~~~~~~~~~~~~~~~

Each field is coded exactly as a progressive picture of W x H_f samples,
where H_f is the field's line count. It has ``mb_rows_f = ceil(H_f / 16)``
macroblock rows, slices of the frame's slice width, and edge replication
from its own last column and its own last line, which is a line of the
field. A sample below the field's last line is therefore never taken from
the other field. The alpha plane of a frame with alpha is split into fields
in the same way, and each field's alpha scan, prediction and codes are those
of the Alpha plane section.

The slices of the first coded field are numbered 0 to ``n0 - 1`` in raster
order, and those of the second field ``n0`` to ``n0 + n1 - 1``:

- ``n0 = slices_per_row * mb_rows_first`` and
  ``n1 = slices_per_row * mb_rows_second``, where ``mb_rows_first`` and
  ``mb_rows_second`` are the macroblock rows of the first and second coded
  field.
- ``num_slices = n0 + n1``, and the frame header's ``num_slices`` is this
  sum.
- ``table_bytes`` and ``data_offset`` follow from ``num_slices`` by the
  formulas of the Frame layout section, so the frame still has one slice
  table and its data begins at a place known at frame start.

The two fields can have different row counts. H = 48 gives two fields of
24 lines and 2 rows each, H = 34 gives 17 and 17 lines (2 rows each), and
H = 33 gives a top field of 17 lines (2 rows) and a bottom field of 16
lines (1 row). With H = 33 and the bottom field first, the first coded field
has fewer rows than the second. The largest count is at 8192 x 4320 with
single-macroblock slices, 2 x 135 rows of 512 slices (138,240 slices, as
for the progressive frame). A frame of 8192 x 16 at slice width 1 has one
row per field, so ``num_slices`` is 1,024 and ``data_offset`` is 2,208,
against 512 and 1,184 for the same frame coded progressive.

Field scan
~~~~~~~~~~

Every block of an interlaced frame is scanned in the field scan below, which
gives for each scan position p = 0 to 63 the raster index ``8v + u``:

::

   0  8  1 16  9 24  2 17 32 10 25 40  3 18 33 48
  11 26 41 56  4 19 34 49 12 27 42 57  5 20 35 50
  13 28 43 58  6 21 36 51 14 29 44 59  7 22 37 52
  15 30 45 60 23 38 53 31 46 61 39 54 47 62 55 63

The positions are ordered by ``2u + v``, and positions with the same value
by rising v. The lines of a field are twice as far apart in the picture as
those of a frame, so a field block holds more energy at high vertical
frequencies, and a coefficient at vertical frequency v tends to be about as
large as one at horizontal frequency ``v / 2``. Ordering by ``2u + v``
visits the vertical frequencies twice as fast as the horizontal ones, which
makes the runs of zeros after the last large coefficient longer than the
zigzag order gives on field blocks. Position 0 is DC, so the first N scan
indices of a component are still its DC coefficients. The interleave
``i = p * N + k``, the block numbering, the DC prediction and the matrices,
which are indexed by (v, u), are those of a progressive frame.

Decoding an interlaced frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A decoder takes n0 and the field mode from the frame header, decodes slices
0 to ``n0 - 1`` as the first coded field and the rest as the second, each
as a W x H_f picture with the field scan, and writes field line y to frame
line ``2y + parity``. Byte 25 and bytes 27 to 31 of a progressive frame
are zero, which is how every frame of format version 1 was written, so a
frame of version 1 is progressive. Byte 26 is the proxy flag of section
Proxy frames, which does not depend on the field mode. A decoder that knows only version 1 must reject a frame of
version 2, because it would otherwise decode each field's slices as rows of
one picture, in the wrong scan.

Rate control of an interlaced frame is the rule of the Rate control section
over all ``n0 + n1`` slices in coded order, with the ``num_slices`` and
``data_offset`` above. Unspent bytes and overruns of the first field
therefore carry into the second.

Proxy frames
------------

A proxy frame holds a copy of a picture, the source, at half its width and
half its height. It is a complete frame of this format: its header, slice
table, slices and rate control are those of any frame of the proxy
picture's size and field mode, and the frame header's proxy flag is 1. A
proxy frame is made from the proxy picture below exactly as any frame is
made from its picture.

Proxy picture
~~~~~~~~~~~~~

The proxy of a W x H source is ``W_p = ceil(W / 2)`` samples wide. Every
plane is halved on its own grid. A source plane of w columns gives a proxy
plane of ``ceil(w / 2)`` columns, so 4:2:2 chroma of ``ceil(W / 2)``
columns gives ``ceil(W_p / 2)`` proxy chroma columns, the chroma width of a
4:2:2 picture of width W_p. 4:4:4 chroma and alpha are halved like luma.

Sample x of line y of a proxy plane is the rounded mean of a 2 x 2 square of
the source plane S:

``P(x, y) = (S(2x, 2y) + S(2x + 1, 2y) + S(2x, 2y + 1) + S(2x + 1, 2y + 1) + 2) >> 2``

A column past the last column of S takes the last column, and a line past
the last line of S takes the last line. The samples are the values in the
low ``bit_depth`` bits of their containers, and P has the same bit depth.

A progressive source gives ``H_p = ceil(H / 2)`` lines, and S is the source
plane itself.

An interlaced source is halved field by field, and S is one field of the
plane, so no square mixes lines of two fields. A field of ``H_f`` lines
gives a proxy field of ``ceil(H_f / 2)`` lines, and proxy field line y of
parity f (0 for the top field, 1 for the bottom field) is the mean of frame
lines ``4y + f`` and ``4y + 2 + f``, with the field's last line replicated
below it. The proxy has ``H_p = ceil(H_top / 2) + ceil(H_bot / 2)`` lines,
and proxy field line y of parity f is line ``2y + f`` of the proxy. Its
fields then have ``ceil(H_p / 2)`` and ``floor(H_p / 2)`` lines, which is
how section Interlaced frames splits a picture of H_p lines, so the proxy is
an interlaced picture of W_p x H_p with the source's field order. A source
of 1082 lines, for example, has fields of 541 and 541 lines, which give
proxy fields of 271 and 271 lines, so ``H_p`` is 542, one line more than
``ceil(1082 / 2)``.

The proxy has the source's chroma format, bit depth, slice width,
quantization matrices, alpha plane and field mode. The interface document
gives the source sizes for which the encoder makes a proxy.

Proxy frame header
~~~~~~~~~~~~~~~~~~

The header of a proxy frame gives W_p and H_p as its width and height, and
the format version, ``num_slices``, ``data_offset``, field mode and ``n0``
of a frame of that size and field mode. Byte 26 is 1, and byte 27 stays
zero. The frame of the source itself, coded from the same descriptor, has
byte 26 at zero.

The flag changes nothing in how a frame is decoded. Byte 26 was zero in
every frame written before the flag, and a decoder from that time that
ignores the byte decodes a proxy frame as an ordinary W_p x H_p frame of its
version, and gets the proxy picture. A decoder that rejects a frame whose
byte 26 is not zero must accept the values 0 and 1 there to read proxy
frames.

Rate control
------------

The descriptor gives a frame byte target T. The rate control spreads the
bytes left after the header and the slice table over the slices and chooses
one scale per slice. The rules below are part of the format, because the
reference model reproduces the encoder's choices exactly.

Base budget
~~~~~~~~~~~

``b = (T - data_offset) div num_slices``, an unsigned integer division. A
descriptor whose T or output buffer size is smaller than ``data_offset`` is
invalid, so b is never negative.

Budget of each slice
~~~~~~~~~~~~~~~~~~~~

Let ``size(i)`` be the coded size of slice i in bytes, header included,
and in a frame with alpha its alpha bytes included too. For slice j the
remaining amount is

``A(j) = (j + 1) * b - (size(0) + ... + size(j-2)) - max(B(j-1), 0)``

with ``B(-1) = 0`` and an empty sum for j < 2, and the budget granted is

``B(j) = A(j)`` if ``A(j) <= b``, otherwise ``B(j) = b + ((A(j) - b) >> 1)``.

All quantities are signed integers of at least 40 bits. The size of slice j-1
is left out on purpose, because the hardware decides slice j before slice
j-1's size is known. The part of A(j) above the base that is not granted
stays in the sums and reaches slice j+1, so unspent bytes reach every later
slice, an overrun is taken from later budgets, and no byte is offered twice.

Scale selection
~~~~~~~~~~~~~~~

A scale s fits slice j when the slice coded at s is at most B(j) bytes. In
a frame with alpha that size includes the 6-byte header and the alpha bytes,
which are the same at every scale, so a slice whose alpha alone exceeds its
budget fits at no scale and is coded at 64. The chosen scale is defined by
a two-pass procedure:

1. Coarse pass. ``s_c`` is the smallest of 8, 16, 24, ... 64 that fits, or
   64 if none fits.
2. Fine pass. The chosen scale is the smallest of ``s_c - 7`` to ``s_c``
   that fits, or ``s_c`` if none of them fits (which happens only when
   ``s_c = 64`` does not fit).

When the size of the slice does not rise with the scale, the chosen scale is
the smallest fitting scale in 1 to 64. Adaptive codes can make the size rise
by a few bits from one scale to the next, and then a scale below the coarse
bracket may also fit without being tried. The encoder and the reference
model both follow the procedure above, and the reference model reports how
often a smaller scale would have fit.

Decoding
--------

A decoder reads the header, the slice table and each slice, decodes the DC
and AC tokens of each component into levels, dequantizes each level as
``L * w * M(s) / 16``, applies the inverse orthonormal DCT in double
precision, adds 2048, rounds half away from zero, clips to [0, 4095] and shifts right by
``12 - bit_depth`` with rounding (adding ``2^(11 - bit_depth)`` before a
10-bit shift, then clipping to [0, 1023]). Only the coded picture area is
output. The reference model's decoder does exactly this.

In a frame with alpha, the decoder decodes each slice's alpha tokens into
values, undoes the mapping and adds each difference to its prediction
modulo ``2^depth`` in scan order, which gives back every alpha sample
exactly. Samples beyond the picture edges are dropped.

Data rates and test matrices
----------------------------

The tests and the targets use three data rates, given in bits per luma pixel
of the picture (``T = floor(W * H * rate / 8)`` bytes):

.. list-table:: Data rates
   :header-rows: 1

   * - Rate
     - 4:2:2 10-bit
     - 4:4:4 12-bit
   * - Low
     - 1.5
     - 2.25
   * - Middle
     - 3
     - 4.5
   * - High
     - 6
     - 9

A 4:2:2 picture of either bit depth uses the 4:2:2 column and a 4:4:4
picture the 4:4:4 column. The tests use the matrix ``w[v][u] = 1 + ((u + v) >> 1)`` for both luma and
chroma unless a test says otherwise. The mean slice fill is the mean over the
slices of a frame of ``min(size(j) / B(j), 1)``, taken over the slices whose
budget is positive and whose chosen scale is above 1, because a slice coded
at scale 1 cannot spend more. The fill figures also state the share of
slices that this leaves out.
