Rossland-VENC interface
=======================

rsl_venc encodes frames that software describes in descriptors. You write a
descriptor into the staging registers over AXI4-Lite and submit it. The
block queues up to eight descriptors, reads each picture through its AXI4
read master, writes the frame and its slice index table through its AXI4
write master, and leaves one result word per descriptor in a result FIFO,
with an interrupt. The frame's bitstream is specified in the Rossland-VENC
bitstream format document.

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

   * - Port group
     - Direction
     - Description
   * - ``clk``, ``rst``
     - in
     - Clock and synchronous reset
   * - ``s_axil_*``
     - slave
     - AXI4-Lite, 12-bit address, 32-bit data
   * - ``m_axi_ar*``, ``m_axi_r*``
     - master
     - AXI4 read, 40-bit address, AXI_DATA_W data, 4-bit ID
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - master
     - AXI4 write, 40-bit address, AXI_DATA_W data, 4-bit ID
   * - ``irq``
     - out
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

A read response of SLVERR or DECERR ends the frame with a read error. The
block stops issuing reads, takes every beat of every burst already issued, and
writes nothing more of the frame. A write response of SLVERR or DECERR ends
the frame with a write error. In both cases, and on an abort, every accepted
write address is followed by all its W beats (beats whose data were dropped
have WSTRB zero) and every B response is collected before the result word is
posted.

The AXI4-Lite slave accepts one write and one read at a time. It takes AW and
W in the same cycle or in either order, and answers OKAY for every access,
also for unmapped addresses, which read as zero.

Register map
------------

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
     - Bit 0 idle, bit 1 busy, bit 2 queue full, bit 3 result valid, bits 11:8
       queued descriptors, bits 15:12 results waiting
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
     - Frame bytes of the head result
   * - 0x028
     - RESULT_POP
     - WO
     - Writing any value removes the head result
   * - 0x100 to 0x140
     - Descriptor
     - RW
     - Staging registers, see below
   * - 0x200 to 0x23C
     - MATRIX_Y
     - RW
     - Luma matrix, four entries a word, entry 4n in bits 7:0 of word n
   * - 0x240 to 0x27C
     - MATRIX_C
     - RW
     - Chroma matrix, same layout
   * - 0x400 + 4r
     - ACTIVITY
     - RO
     - Enabled cycles of clock region r since reset

Descriptor
----------

.. list-table:: Descriptor staging registers
   :header-rows: 1

   * - Offset
     - Name
     - Description
   * - 0x100, 0x104
     - Y_ADDR
     - Luma plane address, low word then bits 39:32
   * - 0x108, 0x10C
     - CB_ADDR
     - Cb plane address
   * - 0x110, 0x114
     - CR_ADDR
     - Cr plane address
   * - 0x118
     - Y_STRIDE
     - Luma line pitch in bytes
   * - 0x11C
     - C_STRIDE
     - Chroma line pitch in bytes
   * - 0x120, 0x124
     - OUT_ADDR
     - Output buffer address
   * - 0x128
     - OUT_SIZE
     - Output buffer size in bytes
   * - 0x12C, 0x130
     - INDEX_ADDR
     - Slice index table address
   * - 0x134
     - SIZE
     - Width W in bits 15:0, height H in bits 31:16
   * - 0x138
     - FORMAT
     - Chroma format in bits 1:0 (0 for 4:2:2, 1 for 4:4:4), bit depth in bits
       11:8 (10 or 12), slice width in macroblocks in bits 19:16 (1, 2, 4 or
       8)
   * - 0x13C
     - TARGET
     - Frame byte target
   * - 0x140
     - TAG
     - Software tag, bits 15:0, returned in the result word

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
- A stride is smaller than twice the plane's width in samples.
- TARGET or OUT_SIZE is smaller than the header and slice table
  (``data_offset`` of the bitstream format).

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
   * - 31:16
     - Tag of the descriptor

Only a frame with code 0 has the index-valid bit set. RESULT_BYTES is the
frame size for code 0 and zero otherwise.

Interrupts
----------

IRQ_STATUS bit 0 is set when a result is pushed, bit 1 when a result with a
nonzero code is pushed or an ERROR bit is set, and bit 2 when the queue goes
from full to not full. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is
nonzero.

Queue and result FIFO
---------------------

A submitted descriptor waits in the queue. The head descriptor starts when
no frame is active, stop is clear and the result FIFO has room for one more
result than the frames already started need, so no result is ever lost. An
invalid head descriptor is removed and its result pushed under the same
condition. A frame ends, and its result is pushed, when every unit is idle.

Requests that meet
------------------

.. list-table:: Outcome when two requests meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Submit with the queue full
     - The submit is ignored and ERROR bit 0 is set
   * - Submit in the cycle the queue head starts
     - Both take effect; the count is unchanged
   * - Result pop in the cycle a result is pushed
     - Both take effect; a pop of an empty FIFO in that cycle is an error
       (ERROR bit 1) and removes nothing
   * - Abort in the cycle a frame completes
     - The frame completes with code 0; the abort has no effect
   * - Abort with no frame active
     - No effect; queued descriptors are not touched
   * - Stop set while a frame is active
     - As abort, and no further descriptor starts until stop is cleared
   * - Reset in the middle of a frame
     - Everything is dropped; no result word is pushed for that frame
