Rossland-VENC interface
=======================

rsl_venc encodes frames that software describes in descriptors. You write a
descriptor into the staging registers over AXI4-Lite and submit it. The
block queues up to eight descriptors, reads each picture through its AXI4
read master, writes the frame and its slice index table through its AXI4
write master, and leaves one result word per descriptor in a result FIFO,
with an interrupt. The frame's bitstream is specified in the Rossland-VENC
bitstream format document.

Frames run one at a time. When a frame starts, its descriptor is copied
into shadow registers that every unit reads until the frame's result is
posted, so you can stage and submit the next descriptors while a frame runs.

Clock, reset and parameters
---------------------------

The block has one clock, ``clk``, and one synchronous, active-high reset,
``rst``. Both AXI masters and the AXI4-Lite slave run on ``clk``.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Meaning
   * - MAX_SLICE_MB
     - 1, 2, 4, 8
     - 8
     - Widest slice in macroblocks that the build accepts
   * - NUM_COUNTERS
     - 4, 8
     - 8
     - Exact counters per bank (4 halves the search throughput)
   * - AXI_DATA_W
     - 128, 256
     - 256
     - Data width of both AXI4 masters
   * - MAX_WIDTH
     - 16 to 8192
     - 8192
     - Widest picture in luma samples that the build accepts

Reset
~~~~~

``rst`` resets the whole block, and it is also the reset of the block's AXI
peers: no transaction survives it on either side. While ``rst`` is high,
every AXI VALID output and every AXI4-Lite READY output is low. Reset empties
the descriptor queue and the result FIFO, clears every register to its reset
value and ends any frame without a result word. An AXI4-Lite access presented
in the first cycle after ``rst`` falls is accepted.

To stop the block without losing the AXI protocol, set the stop bit, which
aborts the active frame and keeps the queue from starting another, wait until
the idle bit is set, and then reset if you need to.

Ports
-----

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 360 MHz
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - AXI4-Lite write address handshake
   * - ``s_axil_awaddr``
     - in
     - 12
     - Write byte address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - Always OKAY
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - Read byte address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Always OKAY
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - AXI4 read address handshake
   * - ``m_axi_araddr``
     - out
     - 40
     - Read byte address
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_arsize``
     - out
     - 3
     - log2(AXI_DATA_W/8)
   * - ``m_axi_arburst``
     - out
     - 2
     - INCR (01)
   * - ``m_axi_arid``
     - out
     - 4
     - Always 0
   * - ``m_axi_arcache``
     - out
     - 4
     - 0011
   * - ``m_axi_arprot``
     - out
     - 3
     - 000
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``m_axi_rdata``
     - in
     - AXI_DATA_W
     - Read data
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst
   * - ``m_axi_rid``
     - in
     - 4
     - Ignored, responses return in order
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - AXI4 write address handshake
   * - ``m_axi_awaddr``
     - out
     - 40
     - Write byte address
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_awsize``
     - out
     - 3
     - log2(AXI_DATA_W/8)
   * - ``m_axi_awburst``
     - out
     - 2
     - INCR (01)
   * - ``m_axi_awid``
     - out
     - 4
     - Always 0
   * - ``m_axi_awcache``
     - out
     - 4
     - 0011
   * - ``m_axi_awprot``
     - out
     - 3
     - 000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_wdata``
     - out
     - AXI_DATA_W
     - Write data
   * - ``m_axi_wstrb``
     - out
     - AXI_DATA_W/8
     - Write byte strobes
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response
   * - ``m_axi_bid``
     - in
     - 4
     - Ignored, responses return in order
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

AXI behaviour
-------------

Each master uses one ID (0), so responses return in order. Bursts are INCR
with full-width beats (ARSIZE and AWSIZE equal to log2(AXI_DATA_W/8)), at
most 16 beats long, and never cross a 4 KB boundary. The read master has up
to 16 bursts outstanding. The write master writes partial beats with WSTRB
and never writes a byte outside the output buffer or the index table. ARCACHE
and AWCACHE are 0011 and ARPROT and AWPROT are 000. A raised VALID stays high
until it is accepted, also during an abort.

The read master reads only beats that hold picture samples. In each plane
it reads lines 0 to H-1, and in each line only the beats from the line's
start address to the beat that holds its last sample. A luma or alpha line
holds 2W bytes of samples and a chroma line twice the chroma plane's width
(``ceil(W/2)`` in 4:2:2, W in 4:4:4), each rounded up to a whole beat of
AXI_DATA_W bits. The rest of every stride is never read, because the block
replicates the picture's edges itself. You can keep other data there.
A frame that runs to its end reads each of these beats once. The order of
the bursts between the planes is not specified, and the alpha plane's bursts
are interleaved with those of the other planes.

A read response of SLVERR or DECERR ends the frame with a read error, also
on the alpha plane. The
block stops issuing reads, takes every beat of every burst already issued, and
writes nothing more of the frame. A write response of SLVERR or DECERR ends
the frame with a write error. In both cases, and on an abort, every accepted
write address is followed by all its W beats (beats whose data were dropped
have WSTRB zero) and every B response is collected before the result word is
posted.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave holds one write address and one write data beat. It takes AW and W
in the same cycle or in either order, and the write takes effect once both
are held and the previous write response has been accepted. BVALID rises in
the next cycle. A submit copies the staging registers into the queue over six
cycles, and the next write waits until the copy is done, so you can rewrite
the staging registers as soon as the submit's response arrives.

The slave takes one read at a time and answers it with RVALID three cycles
after the AR handshake. Reads have no side effects. Every access is answered
OKAY, also at an unmapped address, which reads as zero and ignores writes.
The low two address bits and AxPROT are ignored.

Byte strobes apply to every read-write register, so a write changes only the
bytes whose WSTRB bit is set. CONTROL, IRQ_STATUS, IRQ_ENABLE and ERROR take
their bits from byte 0 and ignore a write without WSTRB bit 0. SUBMIT and
RESULT_POP act on a write with any strobe bit set. A write with WSTRB zero
changes nothing.

Register map
------------

Every register is 32 bits wide. Bits not listed read as zero and ignore
writes. Every register resets to zero, except ID and the idle bit of STATUS.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - 0x52560001
   * - 0x004
     - STATUS
     - RO
     - Block state, see below
   * - 0x008
     - CONTROL
     - RW
     - Bit 0 abort (write 1, reads 0), bit 1 stop
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - Bit 0 done, bit 1 error, bit 2 queue space
   * - 0x010
     - IRQ_ENABLE
     - RW
     - Enables for the IRQ_STATUS bits
   * - 0x014
     - ERROR
     - W1C
     - Bit 0 submit while the queue was full, bit 1 result pop while empty
   * - 0x018
     - SUBMIT
     - WO
     - Writing any value queues the staged descriptor
   * - 0x020
     - RESULT
     - RO
     - Result word at the head of the result FIFO (zero when empty)
   * - 0x024
     - RESULT_BYTES
     - RO
     - Frame bytes of the head result (zero when empty)
   * - 0x028
     - RESULT_POP
     - WO
     - Writing any value removes the head result
   * - 0x100 to 0x14C
     - Descriptor
     - RW
     - Staging registers, see below
   * - 0x200 to 0x23C
     - MATRIX_Y
     - RW
     - Luma matrix, four entries a word, entry 4n in bits 7:0 of word n,
       where entry ``8v + u`` is ``w[v][u]`` (raster order)
   * - 0x240 to 0x27C
     - MATRIX_C
     - RW
     - Chroma matrix, same layout
   * - 0x400 + 4r
     - ACTIVITY
     - RO
     - Enabled cycles of clock region r since reset, see Power

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - idle
     - No frame is active and no descriptor is being started, so the block
       issues no AXI traffic
   * - 1
     - busy
     - A frame is active, from its start until its result is pushed
   * - 2
     - queue full
     - Eight descriptors are queued
   * - 3
     - result valid
     - The result FIFO holds at least one result
   * - 11:8
     - queued
     - Descriptors in the queue, 0 to 8, not counting the active frame
   * - 15:12
     - results
     - Results in the result FIFO, 0 to 8

Entry ``w[v][u]`` of a matrix (entry ``8v + u`` in the order of the bitstream
format's frame header) is byte ``(8v + u) mod 4`` of word ``(8v + u) / 4``.

Descriptor
----------

The staging registers keep their values after a submit, so for the next
descriptor you need to write only the fields that change.

.. list-table:: Descriptor staging registers
   :header-rows: 1

   * - Offset
     - Name
     - Description
   * - 0x100, 0x104
     - Y_ADDR
     - Luma plane address, bits 31:0 then bits 39:32 in bits 7:0
   * - 0x108, 0x10C
     - CB_ADDR
     - Cb plane address, same layout
   * - 0x110, 0x114
     - CR_ADDR
     - Cr plane address, same layout
   * - 0x118
     - Y_STRIDE
     - Luma line pitch in bytes, bits 23:0
   * - 0x11C
     - C_STRIDE
     - Chroma line pitch in bytes, bits 23:0
   * - 0x120, 0x124
     - OUT_ADDR
     - Output buffer address, same layout as Y_ADDR
   * - 0x128
     - OUT_SIZE
     - Output buffer size in bytes
   * - 0x12C, 0x130
     - INDEX_ADDR
     - Slice index table address, same layout as Y_ADDR
   * - 0x134
     - SIZE
     - Width W in bits 15:0, height H in bits 31:16
   * - 0x138
     - FORMAT
     - Chroma format in bits 1:0 (0 for 4:2:2, 1 for 4:4:4), bit depth in bits
       11:8 (10 or 12), slice width in macroblocks in bits 19:16 (1, 2, 4 or
       8), alpha enable in bit 24, interlaced in bit 25, bottom field first
       in bit 26
   * - 0x13C
     - TARGET
     - Frame byte target
   * - 0x140
     - TAG
     - Software tag, bits 15:0, returned in the result word
   * - 0x144, 0x148
     - ALPHA_ADDR
     - Alpha plane address, same layout as Y_ADDR
   * - 0x14C
     - ALPHA_STRIDE
     - Alpha line pitch in bytes, bits 23:0

Samples are 16-bit little-endian containers with the value in the low bits,
as in the yuv422p10le, yuv444p12le and similar layouts. The slice index
table has one little-endian 32-bit entry per slice: the byte offset of the
slice from the start of the output buffer.

A descriptor is invalid, and ends with result code 5 before any memory
traffic, when any of these holds:

- W is below 16 or above MAX_WIDTH, or H is below 16 or above 4320.
- The chroma format is not 0 or 1, or the bit depth is not 10 or 12.
- The slice width is not 1, 2, 4 or 8, or is above MAX_SLICE_MB.
- Any matrix entry is zero.
- A plane address, stride, OUT_ADDR or INDEX_ADDR is not a multiple of 32.
- Y_STRIDE is smaller than 2W, or C_STRIDE is smaller than twice the chroma
  plane's width in samples (``ceil(W/2)`` in 4:2:2, W in 4:4:4).
- TARGET or OUT_SIZE is smaller than ``data_offset`` of the bitstream
  format, the size of the header and slice table.
- The alpha enable bit is set, and ALPHA_ADDR or ALPHA_STRIDE is not a
  multiple of 32, or ALPHA_STRIDE is smaller than 2W.

Alpha plane
~~~~~~~~~~~

With the alpha enable bit of FORMAT set, the frame carries an alpha plane
of W x H samples at the picture's bit depth, read from ALPHA_ADDR with the
line pitch ALPHA_STRIDE in the same sample containers as luma. The block
codes it losslessly as the bitstream format's alpha plane, sets the frame
header's alpha flag and writes 6-byte slice headers. RESULT_BYTES and the
slice index table then count the alpha bytes.

With the bit clear, ALPHA_ADDR and ALPHA_STRIDE are ignored whatever they
hold, no alpha sample is read, and the frame is exactly the frame that the
block writes for the same descriptor without alpha support. A driver that
never writes the alpha registers therefore keeps its behaviour. The alpha
fields are queued and shadowed like every other descriptor field, so each
frame is coded with or without alpha as its own descriptor says, whatever
the frames before and after it do.

Interlaced frames
~~~~~~~~~~~~~~~~~

With the interlaced bit of FORMAT set, the picture at the plane addresses
is one frame of two interleaved fields, and the block codes it as the
bitstream format's interlaced frame: the top field (the even lines) and the
bottom field (the odd lines), the field that comes first in time first. Set
the bottom-field-first bit when the bottom field comes first. The planes,
strides and alignment rules are those of a progressive frame, and the block
reads each field's lines at twice the stride. With the interlaced bit clear
the bottom-field-first bit is ignored, and the frame is exactly the frame
that the block writes for the same descriptor without interlace support. Both
bits are queued and shadowed like every other descriptor field, so
consecutive frames can switch between progressive and interlaced.

An interlaced frame can have one row of slices more than the same picture
coded progressive, so size the index table and the output buffer, and check
the byte target, with these formulas:

.. list-table:: Slice count and sizes of an interlaced frame
   :header-rows: 1

   * - Quantity
     - Formula
   * - Field lines
     - ``H_top = ceil(H / 2)``, ``H_bot = floor(H / 2)``
   * - First and second coded field
     - bottom then top with the bottom-field-first bit set, otherwise top
       then bottom
   * - Slices per row
     - ``slices_per_row = ceil(ceil(W / 16) / slice_mbs)``
   * - Macroblock rows of a field
     - ``ceil(H_f / 16)`` for a field of H_f lines
   * - Slices of the first coded field
     - ``n0 = slices_per_row * ceil(H_first / 16)``
   * - Slices of the frame
     - ``num_slices = slices_per_row * (ceil(H_top / 16) + ceil(H_bot / 16))``
   * - Index table
     - ``4 * num_slices`` bytes
   * - Data offset
     - ``data_offset = 160 + 32 * ceil(2 * num_slices / 32)``

The byte target and OUT_SIZE of an interlaced descriptor are checked against
this ``data_offset``. At 8192 x 16 with single-macroblock slices, for
example, ``num_slices`` is 1,024, the index table 4,096 bytes and
``data_offset`` 2,208, where the progressive frame has 512, 2,048 and
1,184. H is at least 16, so each field has at least 8 lines.

Queue and result FIFO
---------------------

A submitted descriptor waits in the queue. The head descriptor starts when no
frame is active, stop is clear and the result FIFO has room for a result.
The block then loads the head into the shadow registers and checks it, which
takes about 15 cycles. A valid descriptor then leaves the queue and its frame
starts. An invalid one leaves the queue and its result (code 5) is pushed at
once. If stop is set while the head is being loaded, the head stays in the
queue and does not start.

A frame completes when the frame header, which is written last, has been
written and its write response received. Its result is pushed when every
unit is idle after that. The result FIFO holds eight results. A head
descriptor never starts while the FIFO is full, so no result is lost. Read
RESULT and RESULT_BYTES, then write RESULT_POP to remove the result.

Result word
-----------

.. list-table:: RESULT
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - Code: 0 done, 1 read error, 2 write error, 3 output buffer overflow,
       4 aborted, 5 invalid descriptor
   * - 4
     - Index valid: the frame completed and its slice index table is valid
   * - 15:5
     - Zero
   * - 31:16
     - Tag of the descriptor

Only a frame with code 0 has the index-valid bit set. RESULT_BYTES is the
frame size for code 0 and zero otherwise. After any other code the contents
of the output buffer and of the index table are undefined, but nothing has
been written outside them.

Errors and abort
----------------

A read error, a write error, an output buffer overflow, an abort written to
CONTROL and a stop bit that is set all flush the active frame. The first of
these events decides the result code, and later ones are ignored. When two
arrive in the same cycle, a read error comes before a write error, which
comes before an overflow, which comes before an abort or stop. The units
drain their AXI transactions as described above, and the result is pushed
once every unit is idle, at the earliest two cycles after the flush starts.

An abort or stop has effect only on an active frame (STATUS busy). Once the
frame has completed, an abort or error no longer changes its result.

Interrupts
----------

IRQ_STATUS bit 0 is set when a result is pushed. Bit 1 is set when a result
with a nonzero code is pushed, and when an ERROR bit is set. Bit 2 is set
when the queue goes from full to not full. ``irq`` is high exactly while
``IRQ_STATUS & IRQ_ENABLE`` is nonzero. Writing 1 to an IRQ_STATUS or ERROR
bit clears it, and an event that sets the bit in the same cycle wins over
the clear.

Requests that meet
------------------

.. list-table:: Outcome when two requests meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Submit with the queue full
     - The submit is ignored, ERROR bit 0 and IRQ_STATUS bit 1 are set
   * - Submit in the cycle the queue head leaves the queue
     - Both take effect and the count is unchanged. This holds also when the
       queue was full, so that submit is accepted
   * - Submit while the head is being loaded
     - The write waits until the load is done, then takes effect
   * - Result pop in the cycle a result is pushed
     - Both take effect. A pop of an empty FIFO in that cycle is an error
       (ERROR bit 1) and removes nothing, so the pushed result stays
   * - Result pop while the FIFO is empty
     - Nothing is removed, ERROR bit 1 and IRQ_STATUS bit 1 are set
   * - Abort in the cycle a frame completes, or later
     - The frame completes with code 0 and the abort has no effect
   * - Abort with no frame active, also while the head is being loaded
     - No effect, and queued descriptors are not touched
   * - Abort or stop together with a read error, write error or overflow
     - The error decides the code
   * - Error during a flush
     - Ignored, the code of the first event stays
   * - Stop set while a frame is active
     - As abort, and no further descriptor starts until stop is cleared
   * - Stop set while the head is being loaded
     - The head stays in the queue and starts once stop is cleared
   * - IRQ_STATUS or ERROR clear in the cycle the bit is set
     - The bit stays set
   * - Reset in the middle of a frame
     - Everything is dropped and no result word is pushed for that frame
   * - Abort, stop or a read or write error while a slice's alpha is being
       fetched, coded or written
     - As for any other data of the frame: the code of the first event,
       and the alpha group buffers are released by the flush
   * - Alpha enable set in one queued descriptor and clear in the next
     - Each frame follows its own descriptor. No alpha state passes from
       one frame to the next

Power
-----

The datapath is divided into clock regions, listed below. The flops of each
region are clocked through the region's own clock gate, whose enable comes
from the power controller. The register block, the scale search and the
power controller itself run on the ungated clock.

.. list-table:: Clock regions (N is NUM_COUNTERS)
   :header-rows: 1

   * - r
     - Region
   * - 0
     - Fetch
   * - 1, 2
     - DCT lanes 0 and 1
   * - 3
     - Slice buffers
   * - 4 to 3 + N
     - Coarse counters 0 to N-1
   * - 4 + N to 3 + 2N
     - Fine counters 0 to N-1
   * - 4 + 2N
     - Quantizer
   * - 5 + 2N
     - Entropy coder
   * - 6 + 2N
     - Pack and write master
   * - 7 + 2N
     - Alpha coder
   * - 8 + 2N
     - Alpha group buffers

Clock enables
~~~~~~~~~~~~~

A region is active while it holds data, has work in flight or is offered
data at its input. Its enable is high while it is active and for 16 cycles
after its activity ends, so it falls 16 cycles after the region goes idle.
The specification requires that no datapath flop stays enabled after 64 idle
cycles, and the power controller's checker asserts that limit for every
region. Every enable is also high while ``rst`` or a frame flush is
asserted, because a synchronous reset and a flush need clock edges. A region
reports itself flushed only after a clocked cycle with the flush asserted.

The bitstream, the index table and the result word do not depend on which
regions were gated.

Activity counters
~~~~~~~~~~~~~~~~~

ACTIVITY register r (offset 0x400 + 4r) counts the cycles in which the
enable of region r was high, flush cycles included. The counters start at
zero when ``rst`` falls, wrap at 2^32 and are cleared only by reset. A read
returns the count as it stood in the cycle after the read address was
accepted. Offsets past the last region read as zero.

To measure a region's enable duty over a run, read its counter before and
after the run and divide the difference by the run's length in cycles. The
datapath duty is the sum over regions of the region's flops times its
enabled cycles, divided by all datapath flops times the cycles of the run.
The flop counts of the regions come from synthesis.

Operand isolation
~~~~~~~~~~~~~~~~~

A closed gate stops a region's flops, but its combinational logic still
follows its inputs. Many inputs keep moving while the region carries no
data: a RAM macro output, a FIFO head that shows a stale entry once the FIFO
runs empty, or a register of another region. Each such point is isolated in
one of two ways. Either the operands are held in a register of the consuming
region that loads only with valid data, or they are forced to zero by the
valid signal of the consuming stage. The isolated logic feeds only registers
that load with valid data, so isolation changes no output. The bound
checkers assert that every operand forced to zero is zero while its stage
carries no data, that both DCT passes settle four cycles after their last
data, and that the quantizer's reciprocal operand moves only with a beat.

.. list-table:: Isolation points
   :header-rows: 1
   :widths: 14 30 28 28

   * - Region
     - Logic
     - Source that moves
     - Method
   * - Fetch
     - Lane and half select, edge replication and scaling of each beat
     - Tile slot macro outputs
     - Held. The slot output register loads only after a slot read, and the
       operation register only with a valid operation.
   * - Fetch
     - Tile slot write data
     - AXI read data
     - Held. The beat register loads only on an R handshake.
   * - DCT lanes
     - Row pass butterfly and adder tree
     - Fetch output FIFO, stale once empty
     - Forced to zero while ``s_row_valid`` is low
   * - DCT lanes
     - Column pass butterfly and adder tree
     - Transpose buffer, whose rows land in the bank being pointed at
     - Forced to zero in every cycle that reads no column
   * - Slice buffers
     - Lane-to-macro routing and macro write data of the fill port
     - DCT output FIFO, stale once empty
     - Held. Every fill stage register loads only with a valid beat.
   * - Slice buffers
     - Pair select of each reader and the write data of its output FIFO
     - Outputs of all four buffers, moved by the reads of the other readers
     - Forced to zero. The buffer select is one-hot and selects nothing
       while the reader's bank stage holds no beat.
   * - Counter banks (ungated)
     - Matrix weighting of each bank (rsl_qpre) and its magnitude outputs
     - Coarse or fine reader port, stale once its FIFO runs empty
     - Held. The bank's input and output stages load only with a valid beat.
   * - Coarse and fine counters
     - Multipliers of each counter (rsl_qmul), magnitudes and signs
     - Weighted magnitudes that the bank broadcasts to every counter
     - Forced to zero unless the current pass uses the counter. The operand
       enable has one register copy per four lanes and is set at the pass's
       first beat.
   * - Coarse and fine counters
     - Multipliers of each counter, reciprocal operand
     - Scale record of the pass
     - Held. The reciprocal loads at a pass's first beat, and only when the
       pass uses the counter.
   * - Coarse and fine counters
     - Tokenizer, chain and code-length logic of each counter
     - Beat flags and levels of the bank
     - Held. The flags load only with a beat for the counter, and the
       counter's clock gate is closed while no beat passes through it.
   * - Quantizer
     - Coefficient magnitudes and matrix entry selection
     - Coding reader port, whose read-ahead queue is stale once empty and
       whose tag moves to the next group ahead of the data
     - Forced to zero while ``s_scan_valid`` is low
   * - Quantizer
     - Entry reciprocal multipliers
     - Matrix entry and magnitude stage registers
     - Held. Both stages load only with a valid beat.
   * - Quantizer
     - Scale multipliers
     - Scale record from the scale search (ungated) and the beat tag
     - Held. The reciprocal and tag stages load only with a valid beat.
   * - Entropy coder
     - Tokenizer (level differences, magnitudes, run positions)
     - Quantizer output FIFO, stale once empty
     - Forced to zero while ``s_level_valid`` is low
   * - Entropy coder
     - Parameter chain, code values and merge tree
     - Tokenizer, chain and code stage registers
     - Settled. The stage registers load on every advance of the coder's
       pipeline, and their inputs are zero while no beat is offered, so the
       operands stay at zero once the last beat has passed.
   * - Entropy coder
     - Word shifter
     - Chunk FIFO, stale once empty
     - Forced to zero while the chunk FIFO is empty
   * - Pack and write master
     - Byte merge shifter
     - Coder word register and slice header
     - Forced to zero. The chunk length is zero while no chunk is offered,
       which masks every byte.
   * - Pack and write master
     - AXI write data and strobes
     - Write FIFOs
     - Held. The W register loads only when a beat is sent.

Two small blocks are left to follow their inputs. The quantizer's scale
reciprocal table follows the scale record, and its output is held by the
reciprocal stage. The pack's slice end adder follows the scale search's
slice record, which changes once a slice.
