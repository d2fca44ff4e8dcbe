Forward DCT
===========

rsl_dct turns rows of 12-bit samples into 8 x 8 DCT coefficients in
NUM_LANES lanes of rsl_dct_lane. Each lane has a row pass, a transpose
buffer of two banks and a column pass, and the lanes run in lockstep: they
share one landing position, one read position and one credit count. A lane
lands the eight rows of a block into one bank while the other bank is read
column by column, so every lane transforms one block in eight cycles.

The unit sends block-pair columns. A beat holds eight 32-bit pairs, pair v
holding vertical frequency v of column ``col`` of two blocks, with the even
block in bits 15:0. Each output stream has its own five-beat FIFO, and a
column is read only when every FIFO that it goes to has room for it and for
the columns already in the pass, so the column pass never stalls.

Two lanes
---------

With NUM_LANES = 2 every row beat is one 16-sample line. Lane 0 takes
samples 0 to 7 and lane 1 samples 8 to 15, so a luma line gives blocks 2i
and 2i+1 of a pair and a chroma beat gives Cb in lane 0 and Cr in lane 1.
Every pair leaves on ``m_coef_*`` under the tag of its first row, and
``m_luma_valid`` stays low.

Three lanes
-----------

With NUM_LANES = 3 a 4:2:2 frame runs exactly as on two lanes. Lane 2 then
takes no row, lands nothing and reads nothing, and ``active[2]`` stays low,
so the power controller can keep its region gated.

In 4:4:4 (``cfg_chroma444`` high) a row beat holds the luma, Cb and Cr lines
of one macroblock line in slots 0, 1 and 2, under the luma line's tag. Lane 0
takes luma, lane 1 Cb and lane 2 Cr. A group of eight lines is transformed
as two blocks per lane, left then right:

.. list-table:: 4:4:4 on three lanes, one group of eight lines
   :header-rows: 1

   * - Lane
     - First block (left half)
     - Second block (right half)
   * - 0
     - Luma block 2i
     - Luma block 2i+1
   * - 1
     - Cb block of chroma pair 2p
     - Cb block of chroma pair 2p+1
   * - 2
     - Cr block of chroma pair 2p
     - Cr block of chroma pair 2p+1

Here i is the luma pair of the group's tag and p equals i. Lanes 1 and 2
give a Cb/Cr pair at the same position in every cycle, and these pairs leave
on ``m_coef_*``. Lane 0's columns of block 2i are held until the same
columns of block 2i+1 leave the column pass, and each luma pair leaves on
``m_luma_*`` as blocks 2i and 2i+1 at the same position.

A line arrives whole, but a lane must land the eight rows of one block in
consecutive cycles, because its transpose buffer holds only two blocks. The
line feed (rsl_dct_feed) therefore keeps the left halves of a group in four
slots and the right halves in eight, gives the lanes the left halves of
lines 0 to 7 and then the right halves, and frees each slot in the cycle it
is read. With a beat every other cycle the lanes take a row in every cycle
and 24 samples per clock enter the unit. The luma pairing (rsl_dct_luma)
holds the eight columns of block 2i, one block, which is why the luma pairs
leave in bursts of eight beats followed by eight idle cycles rather than on
alternate cycles.

Tags on three lanes
~~~~~~~~~~~~~~~~~~~

Every line of a group must carry the same tag, a luma tag with TAG_COMP
low, and the feed's checker asserts both. The unit derives the tags of the
two chroma pairs from it:

.. list-table:: Tags in 4:4:4 on three lanes (TAG_* in rtl/rsl_defs.vh)
   :header-rows: 1

   * - Stream
     - TAG_COMP
     - TAG_PAIR
     - TAG_MB_LAST_PAIR
     - Other fields
   * - ``m_luma_tag``
     - 0
     - i, as received
     - 0, as received
     - As received
   * - ``m_coef_tag``, left blocks
     - 1
     - 2i
     - 0
     - As received
   * - ``m_coef_tag``, right blocks
     - 1
     - 2i+1
     - 1 when i is 1
     - As received

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width on 2 lanes, on 3
     - Description
   * - ``s_row_*``
     - in
     - data 192, 576
     - Row beats (``s_row_data`` is ROW_W of rtl/rsl_lanes.vh) and their block-pair tag
   * - ``m_coef_*``
     - out
     - data 256
     - Block-pair columns, and on three lanes in 4:4:4 the Cb/Cr pairs only
   * - ``m_luma_*``
     - out
     - data 256
     - Luma pairs on three lanes in 4:4:4, with ``col`` and the luma tag. Valid is low otherwise.
   * - ``cfg_chroma444``
     - in
     - 1
     - Chroma format of the frame, stable while the unit is not idle. Unused on two lanes.
   * - ``gate_en``, ``active``
     - in, out
     - 2, 3
     - Bit k is the clock enable of lane k's region and the activity that asks for it
   * - ``flush``
     - in
     - 1
     - Drops every row, block and beat in the unit

The parameter ROW_DATA_W sets the width of ``s_row_data`` from NUM_LANES
and must not be set on its own. On three lanes TAG_W must be 32, the width
of the tag of rtl/rsl_defs.vh, because the unit writes its fields.

Both output streams may be held by their own ready. A held ``m_luma_*`` stops
the reading of right blocks once its FIFO is full, which also stops the
Cb/Cr pairs of those blocks, so the consumer must never make
``m_luma_ready`` wait for a later ``m_coef_*`` beat, nor the reverse.

Clock regions
~~~~~~~~~~~~~

On three lanes the feed's slots of plane k sit behind the clock gate of
lane k's region, and lane 0's region also holds the luma hold and the luma
FIFO. ``active[k]`` is high while the unit holds or is offered data, and
``active[0]`` also while the luma FIFO holds a beat. The control and the
``m_coef_*`` FIFO run on the free-running clock, as on two lanes.

.. list-table:: Flops added on three lanes, from the RTL
   :header-rows: 1

   * - Logic
     - Region
     - Flops
   * - Feed slots, 4 left and 8 right halves of 96 bits per plane
     - Lane k for plane k
     - 1,152 each
   * - Luma hold, 8 columns of 128 bits
     - Lane 0
     - 1,024
   * - Luma FIFO, 5 beats of 256 bits, and its pointers
     - Lane 0
     - About 1,290
   * - Feed control, luma tag FIFO, two more chroma tags, column counters
     - Free-running clock
     - About 230

Results
-------

``make test-dct`` runs the unit testbench at both lane counts and scores
each run's coefficients against SciPy's orthonormal ``dctn``, rounded, over
the same 10,000 blocks.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Two lanes
     - Three lanes
   * - Coefficients within 1 LSB
     - At least 99.9%
     - 100%
     - 100%
   * - Largest error
     - At most 2 LSB
     - 1 LSB
     - 1 LSB
   * - Mean error
     - Within 0.01 LSB
     - +0.00003 LSB
     - +0.00003 LSB
   * - Samples per clock in, 4:4:4, a beat every other cycle, outputs ready
     - 24 on three lanes
     - Not built
     - 24.000 (8,000 beats in 16,000 cycles)
   * - Samples per clock in, 4:2:2, a beat every cycle, outputs ready
     - 16
     - 16.000
     - 16.000

On three lanes the testbench also offers a 4:4:4 beat in every cycle, and
the lanes then take 4,000 beats in 7,989 cycles (24.03 samples per clock,
the first group's lines entering ahead of the lanes).

``make synth-unit UNIT=rsl_dct UNIT_PARAMS="NUM_LANES=3"`` gives 148,772
cells and 21,537 flops, with a worst setup slack of +245 ps at 360 MHz at
the slow corner after synthesis. That path runs from ``cfg_chroma444``
through lane 2's read enable into its column pass, and the worst path
between registers has +970 ps. The unit has not been laid out.

Verification
------------

The testbench (dv/dct/tb_rsl_dct.sv) checks every coefficient of both
streams against the C reference DCT of dv/dct/rsl_fdct_ref.c, and the column
and tag of every beat, with the luma pairs as blocks 2i and 2i+1. On three
lanes it runs 4:4:4 bit-exact under random valid and ready on each stream,
the rate above, heavy backpressure on each output stream alone and on both,
long output stops, 4:2:2 with the third region idle (no activity and no
clock enable outside reset), 4:4:4 directly after an odd number of 4:2:2
pairs, flushes and resets in mid-traffic, most of them in the middle of a
group, and sparse traffic with idle gating.

``make equiv-dct`` shows with eqy that rsl_dct at NUM_LANES = 2 equals its
RTL before the three-lane build (commit 1069bbd, read from git). Both sides
take the open clock gate of the proofs, and the new ports are dropped on the
gate side after a SAT check that ``m_luma_valid`` is constant low. All 629
partitions are proved by the sat strategy with temporal induction of depth
5. The target is not part of CI, because it needs the git history.
