Slice buffers
=============

rsl_sbuf holds the DCT coefficients of four slice groups. A group is the run
of whole slices that covers up to MAX_SLICE_MB macroblocks of one macroblock
row, and it is written once by the DCT and read three times in the
interleaved scan order of the bitstream format: by the coarse counter bank,
by the fine counter bank and by the quantizer. Group g lives in buffer
g mod 4, so the four stages (fill, coarse, fine, coding) work on four
consecutive groups at the same time.

Every transfer moves eight 32-bit pairs. A pair holds the coefficients of
blocks 2j and 2j+1 of a component at the same frequency, with the even block
in bits 15:0. The DCT writes one column of a block pair per clock (pair i at
vertical frequency v = i), and each reader reads eight consecutive pairs of
the scan per clock.

The three-lane build (NUM_LANES = 3) keeps this structure and widens it to
24 coefficients per clock. Its fill takes a second stream of luma columns
beside the Cb/Cr columns of 4:4:4, and each reader gives 12 pairs per clock
(see Three lanes). Everything else on this page holds for both builds
unless it says otherwise.

A group is scanned in the zigzag order of a progressive frame or in the
field scan of an interlaced frame. The scan is part of the group, like its
chroma format and slice width, so groups of two frames in different scans
can be in the unit at the same time.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``s_coef_*``
     - in
     - Block-pair columns from rsl_dct, with the block-pair tag of rtl/rsl_defs.vh (TAG_*).
       On three lanes in 4:4:4 only the Cb/Cr pairs.
   * - ``s_luma_*``
     - in
     - Luma block-pair columns of 4:4:4 on three lanes, as ``s_coef_*``. Unused on two
       lanes, where ``s_luma_ready`` is low.
   * - ``m_coarse_*``
     - out
     - Coarse pass beats, each slice twice when NUM_COUNTERS is 4. A beat is CORE_PAIRS
       pairs with a CORE_SCAN_TAG_W tag (rtl/rsl_lanes.vh).
   * - ``m_fine_*``
     - out
     - Fine pass beats, each slice twice when NUM_COUNTERS is 4
   * - ``m_code_*``
     - out
     - Coding beats, each slice once
   * - ``frame_start``
     - in
     - One-cycle pulse that starts a frame, only while ``idle`` is high
   * - ``cfg_chroma444``, ``cfg_slice_log2``
     - in
     - Chroma format and slice width of the frame, stable while it runs
   * - ``cfg_interlaced``
     - in
     - Field scan for every group of the frame, stable while it runs
   * - ``flush``
     - in
     - Drops every group, releases every buffer and empties the read-ahead FIFOs
   * - ``gate_en``, ``active``
     - in, out
     - Clock enable of the datapath flops and RAMs, and the activity that asks for it
   * - ``idle``
     - out
     - Nothing stored and nothing in flight

Scan beats
----------

Each reader walks the slices of a group in order. For every slice it reads
the luma component, then the chroma component, and with NUM_COUNTERS = 4 the
coarse and fine readers repeat the slice (round 0, then round 1) before they
move on. A component of N blocks is 4N beats long, and beat b carries scan
indices 16b to 16b+15, so pair m of the beat holds scan indices 16b+2m and
16b+2m+1. Both coefficients of a pair are at the same position p of the
group's scan, and the tag gives the raster index 8v + u of that position, so
the counters and the quantizer select matrix entries without a scan table
of their own.

.. list-table:: Beat tag (SCAN_* in rtl/rsl_defs.vh)
   :header-rows: 1

   * - Field
     - Value
   * - SCAN_RASTER, six bits per pair
     - Raster index 8v + u of pair m in the group's scan
   * - SCAN_SLICE
     - First slice of the group plus the slice number within the group
   * - SCAN_COMP
     - 0 for luma, 1 for chroma
   * - SCAN_SLICE_FIRST, SCAN_SLICE_LAST
     - First luma beat and last chroma beat of the slice, in every round
   * - SCAN_COMP_FIRST, SCAN_COMP_LAST
     - First and last beat of the component
   * - SCAN_FRAME_LAST
     - Set on every beat of the last slice of the frame
   * - SCAN_ROUND
     - Round of the pass, always 0 on the coding port
   * - SCAN_MBS
     - Macroblocks in the slice, 1 to 8
   * - SCAN_FIELD
     - Set on every beat of a group in the field scan

The slice width is 2^cfg_slice_log2 macroblocks. The last slice of a group
holds the remaining macroblocks when the group size is not a multiple of the
width.

Bank mapping
------------

Each buffer is built from twelve single-port RAMs of 32 bits and
32 x MAX_SLICE_MB words (fakeram7_256x32 in the default build). A group of
eight 4:4:4 macroblocks is 3,072 pairs and fills the twelve RAMs exactly.

For a component with P = N/2 pairs per position, the pair j at position p
of the group's scan has pair index q = p x P + j, and it belongs to beat
b = floor(q / 8) of the component. The pair goes to logical bank

    L = (q + r) mod 8

where the rotation r depends on P mod 8, on p and on the scan:

.. list-table::
   :header-rows: 1

   * - P mod 8
     - Rotation r
   * - 0
     - The row v of position p in the group's scan (its raster index is 8v + u)
   * - 2
     - R2[floor(p / 4)] of the scan
   * - 4
     - R4[floor(p / 2)] of the scan
   * - 6
     - (8 - R2[floor(p / 4)]) mod 8 of the scan

.. list-table:: Rotation tables
   :header-rows: 1

   * - Scan
     - Table
     - Entries, index 0 first
   * - Zigzag
     - R2
     - 0 3 7 4 6 5 5 7 4 6 6 5 7 4 0 3
   * - Zigzag
     - R4
     - 0 2 6 0 7 4 7 7 2 6 1 1 5 6 4 4 4 3 5 1 2 5 5 6 3 4 4 3 7 5 2 3
   * - Field
     - R2
     - 0 1 1 6 7 0 2 1 4 3 5 6 7 4 4 5
   * - Field
     - R4
     - 0 1 2 0 1 3 2 6 3 7 0 1 1 4 2 6 3 7 0 4 1 5 0 6 2 7 3 0 5 6 7 1

Each run of positions that shares a rotation starts on a beat boundary, so
the eight pairs of a beat have one rotation and fill the eight logical banks.
The tables are chosen so that the eight rows of any column also fall into
eight different banks, for every P. The rotation by row works for any order
of the positions, because the rows of a column are the eight values of v.
The R2 and R4 tables of each scan have to be solved for that scan, and the
zigzag tables do not work for the field scan.

The script tools/scan_rotation.py keeps the zigzag tables, solves the field
tables by backtracking (the smallest solution in index order), and writes the
tables of both scans into rtl/rsl_scan_pos.v (position of a raster index),
rtl/rsl_scan_raster.v (raster index of a position) and rtl/rsl_scan_rot.v
(rotation of a position). It then addresses every group geometry of every
build as the RTL does: MAX_SLICE_MB of 1, 2, 4 and 8, both chroma formats, every
slice width, every group size (so every narrow last slice) and both scans.
It fails if a column write or a scan-order read uses one RAM twice, if a
word is written twice, or if a read finds any pair other than the one the
scan rule puts there. ``make test-sbuf`` runs it and also fails when the
RTL tables differ from what it generates.

The logical bank and the group beat g give the RAM and its address. M is
MAX_SLICE_MB and m0 is the first macroblock of the slice within the group.

.. list-table::
   :header-rows: 1

   * - Component
     - Logical bank
     - Group beat g
     - RAM
     - Address
   * - Luma
     - 0 to 7
     - 16 m0 + b
     - L
     - g
   * - 4:2:2 chroma
     - 0 to 7
     - 16 m0 + b
     - L
     - 16 M + g
   * - 4:4:4 chroma
     - 0 to 3
     - 32 m0 + b
     - 8 + L
     - g
   * - 4:4:4 chroma
     - 4 to 7
     - 32 m0 + b
     - L - 4 + 4 (g mod 2)
     - 16 M + floor(g / 2)

RAMs 8 to 11 are used only by 4:4:4 chroma.

The fill looks up the position of every row of a column in the inverse table
of the group's scan (rsl_scan_pos) and takes the rotation from rsl_scan_rot
one stage later. Each reader steps through scan positions, takes the
rotation of a beat from its first position, and turns the positions into
raster indices only where the tag leaves the reader port. The fill and
rotation lookups gain a scan select on stages that already held their
tables. The raster lookup lies between the tag registers and the port, so
the consumers index their matrices with no table of their own. No pipeline
stage is added.

Capacity
--------

.. list-table::
   :header-rows: 1

   * - Storage
     - Default build
     - Bits
   * - Group buffers
     - 4 x 12 fakeram7_256x32
     - 393,216
   * - Fine and coding read-ahead FIFOs
     - 2 x 2 fakeram7_64x256
     - 65,536
   * - Coarse output FIFO
     - 6 x 256 flops
     - 1,536
   * - Read-ahead output queues
     - 2 x 4 x 256 flops
     - 2,048
   * - Buffer output registers
     - 4 x 12 x 32 flops
     - 1,536

With MAX_SLICE_MB below 8 the buffer RAMs shrink to 32 x MAX_SLICE_MB words,
which the RAM wrapper builds from flops. The read-ahead FIFOs keep their size
in every build. The field scan adds no storage, because its tables are
constants in logic.

Three lanes
-----------

On three lanes the DCT gives 8 Cb/Cr pairs every cycle and 8 luma pairs every
other cycle in 4:4:4, 12 pairs per clock on average and 16 at the peak, with
no idle cycle to catch up. In 4:2:2 only ``s_coef_*`` carries pairs, luma
then chroma as on two lanes. Each reader gives a word of 12 pairs per clock.

Buffers and halves
^^^^^^^^^^^^^^^^^^

Each buffer has 16 single-port RAMs of 32 bits and 24 x MAX_SLICE_MB words
(fakeram7_256x32 at MAX_SLICE_MB = 8), in two halves of eight. Pair j of a
slice (j = 2 x macroblock + pair for luma and 4:2:2 chroma, 4 x macroblock +
pair for 4:4:4 chroma) goes to half j mod 2. A column write therefore fills
all eight RAMs of one half, and a half holds a component with P/2 pairs per
position as pair floor(j / 2). The 12-bank mapping of the design review was
not taken.

Within a half, pair h = p x P/2 + floor(j / 2) sits in row floor(h / 8) of
its component. Its bank follows the rotations of the two-lane mapping (see
Bank mapping) when P/2 is even. When P/2 is odd (1, 3, 5 or 7 macroblocks of
luma or 4:2:2 chroma) no rotation keeps both the rows and the columns apart,
and the bank comes from a table that tools/scan_rotation.py solves as eight
perfect matchings between the rows and the columns, written into
rtl/rsl_scan_odd_bank.v (fill) and rtl/rsl_scan_odd_row.v (readers).

.. list-table:: Rows of a half, three lanes
   :header-rows: 1

   * - Component
     - Rows per macroblock
     - First row of the slice
   * - Luma
     - 8
     - 8 m0
   * - 4:2:2 chroma
     - 8
     - 8 MAX_SLICE_MB + 8 m0
   * - 4:4:4 chroma
     - 16
     - 8 MAX_SLICE_MB + 16 m0

A read takes one row of both halves at one address, 16 consecutive pairs of
the scan, even pairs from the low half. tools/scan_rotation.py walks every
group geometry of every build through this mapping and fails if a column
write leaves its half or uses a RAM twice, if a word is written twice, or if
a row read finds any pair other than the one the scan rule puts there.

Fill
^^^^

Each stream has its own group pointer and its own write pipeline of four
stages, so a column leaves the fill four cycles after it is taken, as on two
lanes. The Cb/Cr stream writes the group record. A Cb/Cr column is taken
whenever its buffer is in fill. A luma column passes through a skid of eight
columns and enters its pipeline in a cycle where the Cb/Cr column taken in
the same cycle does not write the same half of the same buffer. A buffer is
released when both streams have written their last column of its group
(luma pair 1 at column 7 of the group's last macroblock on ``s_luma_*``,
TAG_MB_LAST_PAIR at column 7 on ``s_coef_*``). A stream that has finished its
part of a group does not enter that buffer again before the release, so it
cannot come round the ring onto the group that the other stream still writes.

At the DCT's rate the Cb/Cr half changes every 8 columns and the luma half
every 8 luma columns, and a luma column waits at most until the Cb/Cr stream
moves to the other half. A model of that schedule over every phase between
the streams, and the testbench at phases from -13 to +16 cycles, never held
more than 7 columns in the skid and never stalled either stream while its
buffer was in fill. Both streams every cycle write 16 pairs in every cycle
whose halves differ.

Words
^^^^^

A reader takes words of three groups of 4 pairs (quads) from rows of four
quads. It holds the last row read, and word w of a component reads a new row
only when it needs more quads than the held row has left (w mod 4 of them),
so three rows give four words. A component of P pairs per position holds
16 P quads. Its last word takes the 1, 2 or 3 quads left, and the quads above
them are padding. CORE_SCAN_PAD of the tag gives the number of padding quads
(0, 1 or 2). Padding pairs are zero and carry raster index 0. A slice of
width 1 in 4:4:4 takes 11 luma and 22 chroma words, 33 clocks for 384 pairs.

.. list-table:: Word tag on three lanes (CORE_SCAN_* in rtl/rsl_lanes.vh)
   :header-rows: 1

   * - Field
     - Value
   * - Raster index, six bits per pair
     - As SCAN_RASTER, 12 pairs
   * - CORE_SCAN_SLICE_LSB to CORE_SCAN_FIELD
     - As SCAN_SLICE to SCAN_FIELD, per word
   * - CORE_SCAN_PAD
     - Padding quads at the top of the word, on the last word of a component only

.. list-table:: Storage of the three-lane build
   :header-rows: 1

   * - Storage
     - Three-lane build
     - Bits
   * - Group buffers
     - 4 x 16 fakeram7_256x32 (64 macros), 192 of 256 words used
     - 524,288
   * - Fine and coding read-ahead FIFOs
     - 2 x 2 RAMs of 64 words of 384 bits, each 2 fakeram7_64x256
     - 131,072 in 8 macros
   * - Coarse output FIFO
     - 6 x 384 flops
     - 2,304
   * - Luma skid
     - 8 x 268 flops
     - 2,144

A group of eight 4:4:4 macroblocks is 393,216 bits. The other 131,072 bits of
the group buffers are the spare quarter of every RAM, because each half holds
192 words of a 256-word macro. The read-ahead FIFOs keep their 128 words, now
of 24 coefficients.

Ownership
---------

Every buffer has one owner at a time, recorded as its stage: fill, coarse,
fine or coding. The owner hands the buffer to the next stage, and only the
owner's requests reach the buffer's RAMs. A stage takes buffers in the order
0, 1, 2, 3 and waits when its next buffer is still held by the stage before
it, so the fill of group g+4 waits for the coding of group g.

The fill releases a buffer in the cycle that writes the last beat of its
group. A reader releases a buffer in the cycle that reads its last beat,
whether or not the consumer has taken the beats. This is possible because
the fine and coding readers write into read-ahead FIFOs of 128 beats, so the
reading of a group is not held up while a counter bank waits for its scale
decision. The coarse reader has a FIFO of six beats, which is enough to read
at one beat per clock.

The numbering of the buffers restarts with every frame. ``frame_start``
puts the fill and all three readers back at buffer 0, so group g of every
frame (counted from 0 at its first group) is held in buffer g mod 4. No beat
is accepted in the cycle of ``frame_start``. The pulse must arrive only
while the unit is idle, which the frame sequencing of rsl_csr guarantees,
because a frame starts only when every unit reports idle. A flush or reset
also returns the pointers to buffer 0.

The alpha group buffers of rsl_alpha follow the same numbering, from buffer
0 at the same ``frame_start`` of every frame with alpha, so sbuf buffer i
and alpha buffer i always belong to groups of the same index modulo 4. Each
unit waits only on its own buffers. The fill of group g+4 waits until the
coding reader releases sbuf buffer g mod 4, and the alpha coder holds the
first line of group g+4 until the pack has taken the last alpha word of
buffer g mod 4. Both releases belong to the coding stage of group g. Note that the two buffers of one index need not
hold the same group at the same time. The coding reader releases its buffer
when it reads the group's last beat into its read-ahead FIFO, which is
usually well before the pack copies the group's alpha words, so sbuf buffer
i can already be filling group g+4 while alpha buffer i is still being read
for group g.

The fill records the geometry of each group (chroma format, slice width,
group size, first slice, last group of the frame) and its scan in the
buffer's record when its first beat arrives. A reader copies the record when
it takes the buffer and passes it to its output side, which rebuilds the
beat tags as the beats leave the FIFO.

The records, the reader's record FIFO and both tag generators are control
state on ``clk``, and the scan reaches the consumers only as SCAN_FIELD and
the raster indices of each beat. No copy of ``cfg_interlaced`` is kept in a
gated region, because a gated copy would keep the previous frame's scan
when the clock stays stopped across a frame start. The fill pipeline takes
the scan from ``cfg_interlaced`` with every accepted beat, as it does the
chroma format, and a beat is accepted only while the gate is open.

A handover costs a stage about two cycles. With every reader ready, a stream
of 4:2:2 groups of eight macroblocks passes at 0.992 beats per clock, which
is a ring period of 258 cycles per 256-beat group.

On three lanes a reader takes its next buffer before the owner changes. The
coarse reader takes it in the cycle that the fill releases it, and the fine
and coding readers in the cycle in which the reader ahead issues its last
word from it, one cycle before that reader releases it (``finish_valid`` of
rsl_sbuf_rd3). The first request of the new owner reaches the RAMs no
earlier than the first cycle in which it owns the buffer, so the owners, the
release order and the rule that only the owner's requests reach the RAMs
stay as above. A reader port then loses no cycle at a handover between
readers, and the fill takes the buffer back in the second cycle after the
coding reader issues its last word.

Flush, reset and clock gating
-----------------------------

``flush`` and ``rst`` return every buffer to the fill stage, clear every
pipeline and FIFO, and drop the records. No beat is accepted or offered while
either is high, and ``idle`` is set in the cycle after. The first beat
presented in the cycle after the reset or flush ends is accepted.

The datapath flops and the RAMs run on a clock gated by ``gate_en``. The
control state runs on ``clk``. ``active`` is high whenever anything is stored
or in flight and whenever a beat is offered at ``s_coef``. A beat is accepted
only while ``gate_en`` is high, so a gate that opens one cycle after
``active`` rises costs one cycle and loses nothing. The gate must stay open
while ``active`` is high.

Verification
------------

``make test-sbuf`` runs tools/scan_rotation.py (see Bank mapping), then
builds the testbench in dv/sbuf for eight parameter sets and runs each one:
five on two lanes and three on three lanes (MAX_SLICE_MB 8 with 8 and 4
counters, MAX_SLICE_MB 2 with 4 counters).
The testbench sends groups as the DCT would, with random coefficients and
gaps, drains the three ports with random backpressure, and compares every
beat and tag with a stream it computes from the scan rule of the bitstream
format (scan index i = p x N + k). Its zigzag and field scans are typed in
from the format, apart from the RTL tables, and every expected tag carries
the raster index of each pair and the scan bit.

It runs these cases:

- 4:2:2 and 4:4:4 at every slice width the build allows, with random gaps
  and backpressure, in both scans.
- Every group size at every slice width and chroma format, so every narrow
  last slice, in both scans.
- Random geometries, rates and scans, slow readers and stalled input.
- A flush and a reset in mid-traffic with a beat in the first cycle after
  each, two of them followed by a frame in the other scan.
- Frames of 1 to 7 groups back to back with a ``frame_start`` before each,
  including a run that switches scan at every start at slice width 1.
- The beats per clock with every reader always ready, in both scans.

On three lanes the same cases run with both streams in 4:4:4, and it adds:

- Four groups into free buffers at the DCT's rate at every slice width, both
  scans and phases of luma against Cb/Cr from -13 to +16 cycles. Neither
  stream may stall while the clock gate is open.
- Both streams every cycle, 16 pairs in every cycle whose halves differ.
- One stream at 3% and the other at 100%, so the leading stream reaches a
  buffer that the other has not finished.

Expected words come from the same scan rule, 12 pairs each, with the
padding of the last word of each component.
In every frame it checks that the fill and each reader take group g from
buffer g mod 4, and over the whole run it counts every column write and
beat read and fails on any RAM that two lanes or two ports use in one cycle.
The bound checkers assert the handshakes, exclusive ownership, the stage
order, that every group passes every stage once and in order, that a frame
starts only on an idle unit and puts every stage back at buffer 0, that
every beat taken at a reader port carries the frame's scan (SCAN_FIELD
equal to ``cfg_interlaced``), that at most one port reaches a buffer's RAMs
in a cycle, eight RAMs per write, that the eight pair selects of every read
name exactly its eight enabled RAMs, the FIFO limits, and that each reader's
pair selects name one of the twelve buffer words from reset on.

On three lanes the checkers also assert that each fill stream writes the
eight RAMs of one half, that the two streams never share a RAM, that a luma
column never enters beside a Cb/Cr column bound for the same half of the same
buffer, that neither stream enters a buffer whose group it has finished
before the release, that a reader releases a buffer in the cycle after it
issues the buffer's last word, that a word reads a row exactly when the held
row runs out, that a row read takes each bank of a half once, and that padding sits
only at the top of the last word of a component and reads as zero. Their
cover points include 16 pairs written in one cycle (``c_write_peak``), a
luma column held back by a Cb/Cr column (``c_luma_wait``) and padded words of
one and two quads (``c_padded_word``, ``c_pad_one``, ``c_pad_two``). The
top-level testbench repeats every one of them as a test-plan point of the
three-lane build (``c_lanes3_*``, verification guide, section Cover points
of the three-lane build).

The ownership proof (``sbuf_mb1``) has the scan bit as a free input, so the
scan may change from group to group. It also proves that a group keeps its
scan in its record until its coding ends, and that each reader's scan
generator holds the scan of the buffer it reads.

The three-lane check (``sbuf_lanes3_mb1``) runs the same ownership, order and
record properties at MAX_SLICE_MB = 1 with both streams free, their offers
held until taken and their columns in order, with RAMs that keep no words,
and with lemmas on both fill pipelines and the luma skid. It takes the head
of the skid to be the entry at its read pointer, which the FIFO proof
(formal/fifo) shows. It is bounded at depth 26. That depth does not reach a
stream that comes round the ring onto a group the other stream still writes
(the fault that abc pdr found at step 47 before the fill kept such a stream
out), so that case rests on the testbench. Its cover task
(``sbuf_lanes3_mb1_cover``) reaches a release and a cycle with 16 pairs
written within 20 steps.

Equivalence
^^^^^^^^^^^

formal/sbuf/sbuf_equiv.sh shows the two-lane build at default parameters
equal to the RTL of an earlier commit, by default 1069bbd, the last before
the lane count. It also takes a commit after the lane count, because it
removes the two-lane generate scope and the luma ports from both sides. Every
sub-module of rsl_sbuf is the same text in both, so the script checks that,
compares the sub-module parameters, cuts every sub-module connection into
ports of both tops and proves the miter of the two tops with abc pdr from one
zero state. It runs outside ``make formal``. eqy was tried first and did not
decide: on the flattened unit its partition step ran for over 20 minutes and
wrote a log of 2.9 GB before it was stopped, and on the tops with black-box
sub-modules the partition step crashed.

.. list-table:: Beats per clock at every port, every reader ready, 192 macroblocks
   :header-rows: 1

   * - Build
     - Scan
     - 4:2:2
     - 4:4:4
     - Bound (group beats over group beats plus 8)
   * - MAX_SLICE_MB 8, NUM_COUNTERS 8
     - Zigzag
     - 0.9919
     - 0.9946
     - 0.9697 and 0.9796
   * - MAX_SLICE_MB 8, NUM_COUNTERS 8
     - Field
     - 0.9919
     - 0.9946
     - 0.9697 and 0.9796

With NUM_COUNTERS = 4 the coarse and fine ports run at 1.0000 beats per clock
and the input at half that rate, because every slice is read twice.

On three lanes the testbench offers both streams every cycle and measures
words per clock. A group takes as many clocks as its words or, in 4:2:2
where one stream carries 8 pairs per clock, its input beats, and the bound
allows 8 cycles of handover per group. Padding makes the 4:4:4 slice of width
1 take 264 words per group of 8 macroblocks against 256 without it.

.. list-table:: Words per clock at every port on three lanes, every reader ready, 192 macroblocks
   :header-rows: 1

   * - Slice width
     - 4:2:2 words (pairs per clock)
     - 4:4:4 words (pairs per clock)
     - Bound 4:2:2 and 4:4:4
   * - 1
     - 0.6966 (8.11)
     - 1.0000 (11.64)
     - 0.6667 and 0.9706
   * - 8
     - 0.6812 (8.11)
     - 0.9968 (11.91)
     - 0.6515 and 0.9698

Both scans give the same figures. Before the readers took their buffers early
the 4:4:4 figures were 0.9984 (11.62) and 0.9928 (11.87).

``make synth-unit UNIT=rsl_sbuf`` synthesizes the default build for ASAP7 and
times it at the slow corner. Before the field scan it gave 66,304 cells with
8,543 flops, 48 fakeram7_256x32 and 4 fakeram7_64x256 macros, and a worst
slack of +868 ps (+1,933 ps from register to register). The whole unit has
not been synthesized again with the field scan, and it has not been placed
and routed. Its fill and reader were synthesized and timed on their own at
the slow corner before and after the field scan was added:

.. list-table:: ``make synth-unit`` of the parts that the field scan changed
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
     - Register to register (ps)
     - Register to output (ps)
   * - rsl_sbuf_wr, zigzag only
     - 10,561
     - +748
     - +1,994
     - +1,474
   * - rsl_sbuf_wr, both scans
     - 11,646
     - +746
     - +2,038
     - +1,472
   * - rsl_sbuf_rd, zigzag only
     - 18,596
     - +954
     - +1,859
     - +1,508
   * - rsl_sbuf_rd, both scans
     - 19,458
     - +973
     - +1,845
     - +1,439

The worst paths of both parts are still input-to-output paths that the field
scan does not touch. The reader's tag now passes the raster lookup on its way
to the port, which costs 69 ps from register to output. The quantizer no
longer needs its own lookup on the same path.
