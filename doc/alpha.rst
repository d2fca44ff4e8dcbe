Alpha coder
===========

rsl_alpha codes the alpha plane of the bitstream format (section Alpha plane)
while the fetch delivers it, at fill time, and keeps the coded words of each
group in one of four alpha group buffers until the pack copies them behind
the slice's chroma. A group is the run of whole slices that covers up to
MAX_SLICE_MB macroblocks of one macroblock row, and group g of a frame uses
buffer g mod 4. The size of every slice goes to the scale search as soon as
its alpha data is complete, because the search counts the alpha bytes in the
slice budget.

The coder takes one macroblock line of 16 samples per beat and codes it as
two half lines of eight samples, one half line per clock. A line therefore
takes two clocks and a macroblock 32 clocks, whatever the samples are.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``s_line_*``
     - in
     - Alpha lines from the fetch, sample x in bits 12x+11:12x at the bit depth, with the line tag below
   * - ``m_size_*``
     - out
     - ``alpha_bytes`` of every slice (1 to 1,024 x mbs) and its frame slice number, in slice order
   * - ``m_word_*``
     - out
     - Alpha data of every slice in 256-bit words, byte 0 in bits 7:0, every slice on a new word, with the conventions of the entropy coder's word port
   * - ``frame_start``
     - in
     - One-cycle pulse before the first line of a frame. With ``cfg_alpha`` high it restarts the group numbering at buffer 0
   * - ``cfg_alpha``, ``cfg_depth12``
     - in
     - Alpha enable and bit depth of the frame, stable while it runs
   * - ``flush``
     - in
     - Drops every line, code, size record and word in flight and frees every buffer
   * - ``coder_gate_en``, ``coder_active``
     - in, out
     - Clock enable of the alpha coder region and the activity that asks for it
   * - ``buffer_gate_en``, ``buffer_active``
     - in, out
     - Clock enable of the alpha group buffer region and the activity that asks for it
   * - ``idle``
     - out
     - Nothing in flight and every buffer free

.. list-table:: Line tag (ALPHA_TAG_* in rtl/rsl_defs.vh)
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - Line 0 to 15 of the macroblock
   * - 4
     - First macroblock of its slice, on all 16 lines
   * - 5
     - Last macroblock of its slice, on all 16 lines
   * - 6
     - Last macroblock of its group, on all 16 lines
   * - 7
     - Macroblock of the frame's last group (not used by the coder)
   * - 25:8
     - Frame slice number
   * - 31:26
     - Zero

You must present the lines macroblock by macroblock and line by line, which
is the alpha scan order, and the slices of a frame in slice-number order. A
group's first line is the first line after a line 15 with the group-last
bit, or the first line after ``frame_start``. Pulse ``frame_start`` only
while ``idle`` is high, because it restarts the group numbering.

Pipeline
--------

A line waits in the line stage for its two half lines. Each half line then
passes eight register stages to the word stage, which writes at most one
word per clock into the group buffer. Nothing behind the line stage ever
stalls, so the coder has no clock enable of its own. The reader copies words
from full buffers to the output FIFO.

.. list-table:: Coder stages
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Line
     - rsl_alpha_token
     - Holds the line and its tag, then offers half 0 and half 1 on two clocks
   * - Values
     - rsl_alpha_token
     - Prediction, difference modulo 2^depth, mapping to v, the zeros before each lane inside the half line and the run carried in from earlier half lines
   * - Tokens
     - rsl_alpha_token
     - Run r of each nonzero lane, ``v - 1``, and the end run in lane 7 of the slice's last half line
   * - Maps
     - rsl_alpha_chain
     - State map of every lane for the run chain and the value chain, combined inside each block of four lanes
   * - States
     - rsl_alpha_chain
     - Run and value state in force before each lane, from the start states of the half line
   * - Measure
     - rsl_alpha_code
     - Length, leading ones and tail of ``H(r; k, 2)`` and ``H(v - 1; k, 3)`` in every lane
   * - Choose
     - rsl_alpha_code
     - Regular token, token escape, regular end run or end-run escape, as code bits of 0 to 32
   * - Merge 1
     - rsl_alpha_pack
     - Codes aligned and merged in pairs, all subtree lengths summed
   * - Merge 2
     - rsl_alpha_pack
     - Pairs merged into the chunk of the half line (at most 225 bits)
   * - Word
     - rsl_alpha_word
     - Chunks joined into 256-bit words, the slice padded to a byte and closed on its own word

Prediction uses three kinds of sample. A sample with x > 0 is predicted from
the sample to its left in the line register. For x = 0 the coder keeps the
last column of the previous macroblock of the slice (16 samples, written by
each line's second half) and the first sample of the previous line, and it
uses ``2^(depth - 1)`` for the first sample of the slice. The first half line
of a slice, marked by the slice-first bit on line 0, restarts the run carry
and both chains at state 0, so no state has to be cleared between slices.

The chains use the adaptation rule of the bitstream format (section
Adaptation) as maps of the eight states. A lane that codes nothing has the
identity map, the end run moves only the run chain, and a token moves both.
The maps of lanes 0 to 3 and 4 to 7 are combined by a two-level prefix in the
Maps stage. The States stage applies them to the start states in two steps,
lanes 0 to 3 from the start and lanes 4 to 7 from the state after lane 3, and
the state after lane 7 is the start of the next half line. That selection of
two 8-way muxes of 3 bits, the 12-bit run carry of the Values stage and the
fill count of the word stage are the only loops in the coder.

The word stage keeps up to 255 bits that do not yet fill a word. At the end
of a slice it pads to a byte. When the slice's last chunk completes one word
and spills into the next, the spill goes out as the slice's last word in the
following clock, and the first chunk of the next slice is taken beside it.
This never needs a second word write, because a half line codes at most
225 bits. In a half line of eight tokens, lanes 1 to 7 have runs of zero, so
the run state halves from lane to lane and their run codes have at most 4, 2
and then 1 bit, while a value code has at most 26 bits. That gives at most
32 + 30 + 28 + 5 x 27 = 225 bits, and a half line of seven tokens or fewer
has at most 7 x 32 = 224 bits. A slice has at least 32 half lines, so it
never ends in the chunk beside a drained word. The bound checker asserts
both facts.

Group buffers
-------------

Each buffer is one rsl_spram of 256 bits by 32 x MAX_SLICE_MB words, a
fakeram7_256x256 in the default build. A slice takes at most
``1,024 x mbs`` bytes, which is 32 words per macroblock, so a group always
fits. The words of a group are written from address 0 in slice order, and
every slice starts on a new word.

.. list-table:: Storage at MAX_SLICE_MB = 8
   :header-rows: 1

   * - Storage
     - Size
   * - Group buffers
     - 4 x 256 x 256 bits in RAM macros
   * - Slice records for the reader
     - 32 x 34 flops
   * - Size records for the search
     - 32 x 32 flops
   * - Output FIFO
     - 4 x 282 flops

Every buffer has one owner at a time.

.. list-table:: Buffer ownership
   :header-rows: 1

   * - State
     - Owner
     - Entered when
   * - Free
     - Nobody
     - Reset, flush, or the pack takes the last word of the group's last slice
   * - Fill
     - Coder
     - The group's first line is taken
   * - Full
     - Reader, waiting
     - The coder writes the last word of the group's last slice
   * - Read
     - Reader
     - The reader takes the group's first slice record

Only the fill writes a buffer and only the reader reads it, so a buffer is
never read and written in the same cycle. The first line of group g+4 waits
with ``s_line_ready`` low until buffer g mod 4 is free. The coder writes the
buffer it filled last, the reader reads the oldest full buffer, and both
take the buffers in the order 0, 1, 2, 3.

At the last word of each slice the coder pushes a slice record (slice
number, words, bytes of the last word, group-last bit) for the reader and a
size record for the search. The size FIFO holds ``4 x MAX_SLICE_MB``
records, the most that four groups can hold. The coder also counts the
slices it has started and not yet reported, and it holds back the first line
of a slice while that count is at the FIFO depth, so a late search stalls the
fill instead of losing a record.

The reader starts a group once its buffer is full, reads one word per clock
while the output FIFO has room, and moves from one slice to the next without
a gap inside a group. The read data pass the macro's output register and one
more register before the output FIFO. The buffer is freed when the pack
takes the last word of the group.

Flush, reset and clock gating
-----------------------------

``flush`` and ``rst`` clear every valid bit, FIFO, counter and buffer owner,
and ``idle`` is high in the cycle after. No line is taken and no size or word
is offered while either is high. The first line offered in the cycle after
they end is taken, given ``cfg_alpha`` and both gate enables.

The unit has two clock regions behind rsl_clkgate. The alpha coder region
holds the line stage, the coder stages, the word stage and the size FIFO.
The alpha group buffer region holds the buffer owners, the RAMs, the reader
and the output and slice-record FIFOs.

.. list-table:: Activity of each region
   :header-rows: 1

   * - Output
     - High while
   * - ``coder_active``
     - A line is offered or in flight, a drained word or word write is pending, a size record waits, or ``frame_start`` arrives with ``cfg_alpha``
   * - ``buffer_active``
     - A buffer is not free, a read is in flight, a record or word waits, the first line of a group is offered, or ``frame_start`` arrives with ``cfg_alpha``

The bits that wait in the word stage for the rest of an open slice, the run
carry, the chain states and the prediction columns do not keep the coder
region active. You can close its gate between lines, because gated flops
keep their values and the next line opens it again. A line is taken only
while ``coder_gate_en`` is high, and the first line of a group also needs
``buffer_gate_en``. You must keep both gates open whenever their region is
active, as rsl_pwr does. With ``cfg_alpha`` low no line arrives and both regions
stay inactive.

Operand isolation
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Logic
     - Source that moves
     - Method
   * - Prediction, mapping and run search
     - Fetch line port
     - Held. The line stage loads only when a line is taken.
   * - Run adders, chain maps, code measure and choice, merge tree
     - Coder stage registers
     - Held. Every stage register loads only with a valid half line.
   * - Word shifter
     - Chunk register of the merge tree
     - Held. The chunk register loads only with a valid half line.
   * - Read select
     - Outputs of the four RAMs, moved by the fill's writes
     - Forced to zero in every cycle that returns no read

Timing
------

The widest logic of one stage is the 512-bit join shifter of the word stage
(an 8-bit shift of the chunk behind the waiting bits) and the 128-bit and
256-bit merges of the second merge stage. Every RAM output is registered
once more before the output FIFO. ``s_line_ready`` depends on the line tag,
``cfg_alpha``, the gate enables, ``flush`` and ``rst``, and the activity
outputs follow ``s_line_valid`` and ``frame_start``. No other input reaches
an output without passing a register.

``make synth-unit UNIT=rsl_alpha`` synthesizes the default build for ASAP7
and times it at the slow corner, and ``UNIT_PARAMS="MAX_SLICE_MB=1"`` the
narrowest one.

.. list-table:: rsl_alpha after synthesis, WC corner, ``make synth-unit UNIT=rsl_alpha``
   :header-rows: 1

   * - Figure
     - MAX_SLICE_MB 8
     - MAX_SLICE_MB 1
   * - Cells
     - 68,604
     - 59,379
   * - Flops
     - 7,549
     - 5,668
   * - RAM macros
     - 4 fakeram7_256x256
     - 4 fakeram7_64x256
   * - Worst slack, register to register
     - +1,820 ps
     - +1,820 ps
   * - Worst slack, any path
     - +889 ps (``flush`` to ``s_line_ready``)
     - +865 ps (``buffer_gate_en`` to ``s_line_ready``)

The largest parts are the eight code lanes (15,892 cells), the merge tree
(11,154), the word stage (8,544), the chains (8,138) and the three flop FIFOs
of the output words, slice records and size records (5,856, 5,480 and
5,182) in the default build. The unit has not been placed and routed. Even
at MAX_SLICE_MB 1 it is past the 40,000 cells that the layout flow takes
whole, because the coder lanes do not shrink with the slice width.

Verification
------------

You can check the unit on its own with the targets below. ``make lint-alpha``
runs Verilator -Wall and slang -Wextra on rsl_alpha as its own top, at MAX_SLICE_MB 1, 2, 4 and 8, with the bound checker.
``make elab-alpha``, which ``make elab`` runs, checks the same four builds in
Yosys for latches, initial values, combinational loops and undriven or
multiply driven nets.

The bound checker dv/checkers/rsl_alpha_chk.sv asserts the handshakes of the
three ports, that the FIFOs never overflow, that a buffer is written only in
the fill state and read only in the read state and never both in one cycle,
that owners step free, fill, full, read, free and that each release follows
the last word of the group, that size and slice records are pushed only with
a slice's last word, that the words of every slice add up to its size
record, that sizes and words leave in slice order, that ``idle`` implies
every buffer free and nothing in flight, and the isolation above.

``make formal`` runs the proof in formal/alpha on rsl_alpha_buf at
MAX_SLICE_MB 1 and 2, with data-free RAMs and the coder replaced by
assumptions: it claims only a free buffer in order, writes only a claimed
group, closes each group after at most MAX_SLICE_MB slices, and restarts only
an idle unit. Both proofs are unbounded (k-induction of depth 4). They show
that a buffer is written only in the fill state, read only in the read state,
never both in one cycle, released only from the read state, that owners step
once around, that the slice record and output FIFOs never overflow, and that
an idle buffer region has every buffer free. A cover task at MAX_SLICE_MB 2
reaches the second use of a buffer and the reading of a group of two slices
within 24 cycles. Wider groups and the coder itself are covered by the bound
checker in simulation only.
