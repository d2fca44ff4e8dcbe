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
     - Block-pair columns from rsl_dct, with the block-pair tag of rtl/rsl_defs.vh (TAG_*)
   * - ``m_coarse_*``
     - out
     - Coarse pass beats, each slice twice when NUM_COUNTERS is 4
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
builds the testbench in dv/sbuf for five parameter sets and runs each one.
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

The ownership proof (``sbuf_mb1``) has the scan bit as a free input, so the
scan may change from group to group. It also proves that a group keeps its
scan in its record until its coding ends, and that each reader's scan
generator holds the scan of the buffer it reads.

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
