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
     - Data width of the write master, and of the read master on the
       two-lane builds
   * - MAX_WIDTH
     - 16 to 8192
     - 8192
     - Widest picture in luma samples that the build accepts
   * - NUM_LANES
     - 2, 3
     - 2
     - DCT lanes. 3 selects the three-lane build (section Three-lane build)
   * - RD_DATA_W
     - 512 or AXI_DATA_W
     - derived
     - Data width of the read master, 512 with NUM_LANES = 3 and AXI_DATA_W
       otherwise. Leave it at its default.

NUM_LANES = 3 requires AXI_DATA_W = 256, and a build with NUM_LANES = 3 and
AXI_DATA_W = 128 fails elaboration. The builds with NUM_LANES = 2 are called
the two-lane builds below, and the one with the default values of every
parameter is the default build.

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
     - log2(RD_DATA_W/8)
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
     - RD_DATA_W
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

The units are laid out against these port budgets at 360 MHz: an input
arrives at most 30% of the period and at least 5% of the period
(139 ps) after the clock edge, and an output changes no earlier than 139 ps
after the edge and settles within 70% of the period. Your interconnect must
keep to the same budgets.

AXI behaviour
-------------

Each master uses one ID (0), so responses return in order. Bursts are INCR
with full-width beats, at most 16 beats long, and never cross a 4 KB
boundary. A read beat is RD_DATA_W bits (ARSIZE equal to log2(RD_DATA_W/8))
and a write beat AXI_DATA_W bits (AWSIZE equal to log2(AXI_DATA_W/8)), so on
the three-lane build a read beat is 64 bytes and a write beat 32. The read
master has up to 16 bursts outstanding. The write master writes partial
beats with WSTRB and never writes a byte outside the output buffers, the
index tables and the lines of the proxy picture (section Quarter-resolution
proxy). ARCACHE and AWCACHE are 0011 and ARPROT and AWPROT are 000. A raised
VALID stays high until it is accepted, also during an abort.

The read master reads only beats that hold picture samples. In each plane
it reads lines 0 to H-1, and in each line only the beats from the line's
start address to the beat that holds its last sample. A luma or alpha line
holds 2W bytes of samples and a chroma line twice the chroma plane's width
(``ceil(W/2)`` in 4:2:2, W in 4:4:4), each rounded up to a whole read
beat. The rest of every stride is never read, because the block
replicates the picture's edges itself. You can keep other data there.
A frame that runs to its end reads each of these beats once. The order of
the bursts between the planes is not specified, and the alpha plane's bursts
are interleaved with those of the other planes.

A read response of SLVERR or DECERR ends the frame with a read error, also
on the alpha plane. The block raises no read address later than two cycles
after the handshake of the beat that carries the error, and takes every beat
of every burst already issued. Where its writes of the frame stop is not
specified, because the frame's output buffer and index table are then
undefined. A write response of SLVERR or DECERR ends
the frame with a write error. In both cases, and on an abort, every accepted
write address is followed by all its W beats (beats whose data were dropped
have WSTRB zero) and every B response is collected before the result word is
posted.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave holds one write address and one write data beat. It takes AW and W
in the same cycle or in either order, and the write takes effect once both
are held and the previous write response has been accepted. BVALID rises in
the next cycle. A submit copies the staging registers and matrices into the
queue in the six cycles after it takes effect (eight with the proxy bit), and
the next write waits until the copy is done, so you can rewrite the staging
registers as soon as the submit's response arrives.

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
writes. Every register resets to zero, except ID, CONFIG and the idle bit of
STATUS.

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
     - Frame bytes of the head result, see Result word
   * - 0x028
     - RESULT_POP
     - WO
     - Writing any value removes the head result
   * - 0x02C
     - RESULT_PROXY_BYTES
     - RO
     - Proxy frame bytes of the head result, see Result word
   * - 0x030
     - CONFIG
     - RO
     - Build configuration, see below
   * - 0x100 to 0x18C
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
     - No descriptor is active and none is being started, so the block
       issues no AXI traffic. The bit stays set while a submitted descriptor
       is copied into the queue
   * - 1
     - busy
     - A descriptor is active, from the start of its frame until its result
       is pushed. With the proxy bit this spans both passes and the time
       between them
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

CONFIG is a constant of the build, so a driver can read it once to learn
which build it runs on and which alignment its planes need.

.. list-table:: CONFIG
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - lanes
     - NUM_LANES, 2 or 3
   * - 15:8
     - read beat
     - Bytes of a read beat, RD_DATA_W/8 (16, 32 or 64)
   * - 23:16
     - plane alignment
     - Bytes of which every plane address and stride must be a multiple
       (section Descriptor), 32 on the two-lane builds and 64 on the
       three-lane build

.. list-table:: CONFIG of the builds
   :header-rows: 1

   * - Build
     - CONFIG
   * - NUM_LANES = 2, AXI_DATA_W = 256 (default)
     - 0x00202002
   * - NUM_LANES = 2, AXI_DATA_W = 128
     - 0x00201002
   * - NUM_LANES = 3
     - 0x00404003

Descriptor
----------

The staging registers and the two matrices (MATRIX_Y and MATRIX_C) make up
the descriptor, and a submit copies all of them into the queue. They keep
their values after a submit, so for the next descriptor you need to write
only the fields that change.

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
       in bit 26, proxy in bit 27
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
   * - 0x150, 0x154
     - PROXY_Y_ADDR
     - Proxy luma plane address, same layout as Y_ADDR
   * - 0x158, 0x15C
     - PROXY_CB_ADDR
     - Proxy Cb plane address, same layout
   * - 0x160, 0x164
     - PROXY_CR_ADDR
     - Proxy Cr plane address, same layout
   * - 0x168, 0x16C
     - PROXY_ALPHA_ADDR
     - Proxy alpha plane address, same layout
   * - 0x170
     - PROXY_Y_STRIDE
     - Proxy luma and alpha line pitch in bytes, bits 23:0
   * - 0x174
     - PROXY_C_STRIDE
     - Proxy chroma line pitch in bytes, bits 23:0
   * - 0x178, 0x17C
     - PROXY_OUT_ADDR
     - Proxy output buffer address, same layout as Y_ADDR
   * - 0x180
     - PROXY_OUT_SIZE
     - Proxy output buffer size in bytes
   * - 0x184, 0x188
     - PROXY_INDEX_ADDR
     - Proxy slice index table address, same layout as Y_ADDR
   * - 0x18C
     - PROXY_TARGET
     - Proxy frame byte target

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
- Y_ADDR, CB_ADDR, CR_ADDR, Y_STRIDE or C_STRIDE is not a multiple of the
  plane alignment, or OUT_ADDR or INDEX_ADDR is not a multiple of 32.
- Y_STRIDE is smaller than 2W, or C_STRIDE is smaller than twice the chroma
  plane's width in samples (``ceil(W/2)`` in 4:2:2, W in 4:4:4).
- TARGET or OUT_SIZE is smaller than ``data_offset`` of the bitstream
  format, the size of the header and slice table.
- The alpha enable bit is set, and ALPHA_ADDR or ALPHA_STRIDE is not a
  multiple of the plane alignment, or ALPHA_STRIDE is smaller than 2W.
- The proxy bit is set, and any of these holds (``W_p``, ``C_p`` and
  ``data_offset_p`` are given in section Quarter-resolution proxy):

  - W or H is below 32. A build with MAX_WIDTH below 32 therefore accepts
    no descriptor with the proxy bit.
  - PROXY_Y_ADDR, PROXY_CB_ADDR, PROXY_CR_ADDR, PROXY_Y_STRIDE or
    PROXY_C_STRIDE is not a multiple of the plane alignment, or the alpha
    enable bit is set and PROXY_ALPHA_ADDR is not.
  - PROXY_OUT_ADDR or PROXY_INDEX_ADDR is not a multiple of 32.
  - PROXY_Y_STRIDE is smaller than ``2 * W_p``, or PROXY_C_STRIDE is
    smaller than ``2 * C_p``.
  - PROXY_TARGET or PROXY_OUT_SIZE is smaller than ``data_offset_p``.

The proxy fields are checked only with the proxy bit set. With it clear
they are ignored whatever they hold.

The plane alignment is the value of CONFIG bits 23:16. It covers every
plane that the read master reads, because AXI places a read beat by address
and the fetch expects each line to start on a beat. OUT_ADDR, INDEX_ADDR,
PROXY_OUT_ADDR and PROXY_INDEX_ADDR are only written, and keep the 32-byte
rule on every build.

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
descriptor is active, stop is clear, the result FIFO has room for a result and
no submit is taking effect or being copied into the queue. The block then
loads the head into the shadow registers and checks it. A valid descriptor
then leaves the queue, and its frame becomes active (STATUS busy) 14 cycles
after the head starts, or 23 with the proxy bit. An invalid one leaves the
queue and its result (code 5) is pushed at
once. If stop is set while the head is being loaded, the head stays in the
queue and does not start.

A frame completes when the frame header, which is written last, has been
written and its write response received. Its result is pushed when every
unit is idle after that. A descriptor with the proxy bit completes after
both of its frames, as section Quarter-resolution proxy describes. The
result FIFO holds eight results. A head descriptor never starts while the
FIFO is full, so no result is lost. Read RESULT, RESULT_BYTES and
RESULT_PROXY_BYTES, then write RESULT_POP to remove the result.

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
     - Index valid: the frame (the main frame with the proxy bit) completed
       and its slice index table is valid
   * - 5
     - Proxy index valid: the proxy frame completed and its slice index
       table is valid
   * - 6
     - Proxy pass: the code belongs to the proxy pass
   * - 15:7
     - Zero
   * - 31:16
     - Tag of the descriptor

RESULT_BYTES is the frame size (the main frame's with the proxy bit)
whenever bit 4 is set, and zero otherwise. RESULT_PROXY_BYTES is the proxy
frame's size whenever bit 5 is set, and zero otherwise. Both read zero
while the result FIFO is empty. A descriptor without the proxy bit has bit 4
set only with code 0, and bits 5 and 6 clear. The results of a descriptor
with the proxy bit are given in section Quarter-resolution proxy. A frame
whose index-valid bit is clear leaves its output buffer and index table
undefined, but nothing has been written outside them.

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
frame has completed, an abort or error no longer changes its result. With
the proxy bit this holds for the proxy frame, and an abort or stop from the
cycle in which the main frame completes to the cycle before the proxy frame
completes ends the proxy pass (section Quarter-resolution proxy).

Interrupts
----------

IRQ_STATUS bit 0 is set when a result is pushed, which happens once per
descriptor, also for a descriptor with the proxy bit. Bit 1 is set when a
result with a nonzero code is pushed, and when an ERROR bit is set. Bit 2
is set when the queue goes from full to not full. ``irq`` is high exactly while
``IRQ_STATUS & IRQ_ENABLE`` is nonzero. Writing 1 to an IRQ_STATUS or ERROR
bit clears it, and an event that sets the bit in the same cycle wins over
the clear.

Quarter-resolution proxy
------------------------

With the proxy bit of FORMAT set, the block also codes a proxy of the
picture, the picture at half its width and half its height, as a second
complete frame of the bitstream format with its own output buffer, index
table and byte target. Both frames come from one read of the picture, and
the descriptor still ends in one result word and one interrupt.

With the proxy bit clear the proxy fields are ignored whatever they hold,
and the block writes the same frame with the same AXI traffic, cycle for
cycle, as without proxy support. A driver that never writes the proxy
registers therefore keeps its behaviour. The proxy fields are queued and
shadowed like every other descriptor field, so each descriptor has a proxy
or not as it says, whatever the descriptors before and after it do.

Proxy geometry
~~~~~~~~~~~~~~

The proxy picture is W_p x H_p samples. Each sample is the rounded mean of
a 2 x 2 square of the picture, as the bitstream format defines in section
Proxy frames. The proxy keeps the picture's chroma format, bit depth, slice
width, matrices, alpha enable, interlaced and bottom-field-first bits, and
tag. Because W and H are at least 32, the proxy is at least 16 x 16 and each
of its fields has at least 8 lines.

.. list-table:: Proxy geometry
   :header-rows: 1

   * - Quantity
     - Formula
   * - Proxy width
     - ``W_p = ceil(W / 2)``
   * - Proxy chroma width
     - ``C_p = ceil(W_p / 2)`` in 4:2:2, ``C_p = W_p`` in 4:4:4
   * - Proxy height, progressive
     - ``H_p = ceil(H / 2)``
   * - Proxy height, interlaced
     - ``H_p = ceil(H_top / 2) + ceil(H_bot / 2)``, with ``H_top`` and
       ``H_bot`` of the picture as in section Interlaced frames
   * - Proxy slices per row
     - ``slices_per_row_p = ceil(ceil(W_p / 16) / slice_mbs)``
   * - Proxy slices, progressive
     - ``num_slices_p = slices_per_row_p * ceil(H_p / 16)``
   * - Proxy slices, interlaced
     - ``num_slices_p = slices_per_row_p * (ceil(ceil(H_p / 2) / 16) +
       ceil(floor(H_p / 2) / 16))``
   * - Proxy data offset
     - ``data_offset_p = 160 + 32 * ceil(2 * num_slices_p / 32)``

An interlaced proxy is halved field by field, so its height can be one line
more than ``ceil(H / 2)``. Its fields are ``ceil(H_p / 2)`` and
``floor(H_p / 2)`` lines, which are exactly the halves of the picture's
fields, and its slice count follows the interlaced rule of section
Interlaced frames on W_p x H_p.

Memory for the proxy
~~~~~~~~~~~~~~~~~~~~

You provide the areas below. Every proxy plane address and stride is a
multiple of the plane alignment (section Descriptor), and PROXY_INDEX_ADDR
and PROXY_OUT_ADDR are multiples of 32.

.. list-table:: Memory of a proxy descriptor
   :header-rows: 1

   * - Area
     - Address
     - Bytes
   * - Proxy luma plane
     - PROXY_Y_ADDR
     - ``H_p * PROXY_Y_STRIDE``, with ``PROXY_Y_STRIDE >= 2 * W_p``
   * - Proxy Cb plane, proxy Cr plane
     - PROXY_CB_ADDR, PROXY_CR_ADDR
     - ``H_p * PROXY_C_STRIDE`` each, with ``PROXY_C_STRIDE >= 2 * C_p``
   * - Proxy alpha plane, with alpha only
     - PROXY_ALPHA_ADDR
     - ``H_p * PROXY_Y_STRIDE``
   * - Proxy index table
     - PROXY_INDEX_ADDR
     - ``4 * num_slices_p``
   * - Proxy output buffer
     - PROXY_OUT_ADDR
     - PROXY_OUT_SIZE, at least ``data_offset_p``

Line y of a proxy plane starts at the plane's address plus y times its
stride and holds the plane's width (W_p for luma and alpha, C_p for
chroma) of samples, in 16-bit little-endian containers with the value in
the low bits and zero above. The block writes exactly these ``2 * W_p`` or
``2 * C_p`` bytes of each line 0 to ``H_p - 1`` of each plane. It never
writes the padding between the end of a line and the next stride, nor
anything after line ``H_p - 1``, so you can keep other data there. A
line is written in tile lines of 128 samples (proxy columns 128k to
128k + 127, fewer at the line's end). No burst holds samples of two tile
lines, and a tile line that crosses a 4 KB page is written as bursts on
either side of it. In an
interlaced proxy, proxy field line y of parity f (0 for the top field, 1
for the bottom field) is proxy line ``2y + f``. The proxy frame never
exceeds PROXY_OUT_SIZE, and the block writes nothing outside the proxy
output buffer and the proxy index table.

.. list-table:: Worked examples (4:2:2, smallest strides)
   :header-rows: 1

   * - Quantity
     - 8192 x 4320 progressive
     - 1920 x 1082 interlaced
   * - ``W_p``, ``C_p``
     - 4,096, 2,048
     - 960, 480
   * - Picture fields, proxy fields
     - none
     - 541 and 541, 271 and 271
   * - ``H_p``
     - 2,160
     - 542
   * - PROXY_Y_STRIDE, PROXY_C_STRIDE
     - 8,192, 4,096
     - 1,920, 960
   * - Proxy luma plane, each chroma plane
     - 17,694,720, 8,847,360
     - 1,040,640, 520,320
   * - ``num_slices_p`` at slice width 1
     - 34,560
     - 2,040
   * - Proxy index table at slice width 1
     - 138,240
     - 8,160
   * - ``data_offset_p`` at slice width 1
     - 69,280
     - 4,256
   * - ``num_slices_p``, ``data_offset_p`` at slice width 8
     - 4,320, 8,800
     - 272, 704

Two passes
~~~~~~~~~~

A descriptor with the proxy bit runs as two passes through the pipeline,
one after the other:

1. Main pass. The picture is coded into the main frame at OUT_ADDR, with
   its index table at INDEX_ADDR and TARGET as its byte target. The main
   frame and its index table are exactly those of the same descriptor
   without the proxy bit, and its header's proxy flag is 0. During this pass
   the block also writes the proxy picture to the proxy planes. The main
   pass completes when the main frame's header and every write response of
   the pass, those of the proxy picture included, have arrived.
2. Proxy pass. Once the main pass has completed and every unit is idle, the
   block loads the proxy frame into the shadow registers: W_p x H_p, the
   proxy planes and strides as its source, PROXY_OUT_ADDR, PROXY_OUT_SIZE,
   PROXY_INDEX_ADDR and PROXY_TARGET. It then codes the proxy picture, read
   back from the proxy planes, as a frame whose header has the proxy flag
   set. Every write of the proxy picture has been answered before the first
   read of this pass.

In the proxy pass the read master follows section AXI behaviour with W_p x
H_p and the proxy strides. The last beat of a proxy line can hold bytes
after the line, which the block never wrote, and the block ignores them. In
the main pass the bursts of the proxy picture and those of the main frame
are interleaved in an order that is not specified.

The descriptor completes when every write of both passes has been answered,
and its result is pushed once every unit is idle after that. The main
pass's completion pushes no result and sets no IRQ_STATUS bit. STATUS busy
stays set from the start of the main pass to the result, and the idle bit
stays clear between the passes, although the block then issues no AXI
traffic. No queued descriptor starts in this time. The result FIFO had room
for the result when the descriptor started, and no other result can be
pushed before it, so the proxy pass never waits for room.

Proxy results
~~~~~~~~~~~~~

The events of section Errors and abort end a pass in the same way in either
pass, and the first event of a pass decides its code. No AXI transaction is
outstanding between the passes, so no read or write error can arrive
there.

.. list-table:: Result of a descriptor with the proxy bit
   :header-rows: 1

   * - Event
     - Code
     - Bit 4
     - Bit 5
     - Bit 6
   * - Both passes complete
     - 0
     - 1
     - 1
     - 0
   * - The main pass ends in a read error, write error, overflow, abort or
       stop, and no proxy pass runs
     - 1 to 4
     - 0
     - 0
     - 0
   * - The main pass completes, and an abort or stop arrives in the cycle
       it completes, between the passes or while the proxy frame is loaded
       into the shadow registers. The proxy pass then issues no AXI
       traffic
     - 4
     - 1
     - 0
     - 1
   * - The main pass completes, and the proxy pass ends in a read error,
       write error, overflow, abort or stop
     - 1 to 4
     - 1
     - 0
     - 1
   * - A proxy register breaks a rule of section Descriptor, and neither
       pass runs
     - 5
     - 0
     - 0
     - 0

A write error on a write of the proxy picture is a write error of the main
pass. After a proxy pass that did not complete, the main frame, its index
table and the proxy picture are complete, and the proxy output buffer and
proxy index table are undefined. After a main pass that did not complete,
the proxy planes are undefined too. The cases in which an abort, stop,
reset or submit meets a pass are listed in section Requests that meet.

Three-lane build
----------------

The three-lane build (NUM_LANES = 3) codes 4:4:4 at 24 samples per clock,
where the two-lane builds take 16. It has three DCT lanes, a 512-bit read
master and a coding core of 24 coefficients per clock, and its write master
stays at 256 bits. In 4:4:4 lane 0 takes luma, lane 1 Cb and lane 2 Cr. In
4:2:2 the build runs the two-lane schedule with the third lane gated,
because the eight blocks of a 4:2:2 macroblock do not divide over three
lanes.

For every descriptor that both builds accept, the three-lane build writes
the same frame, index table and proxy picture and returns the same result
as the default build. Only the timing of the AXI traffic and the size of the
read beats differ. For software the build differs in three ways:

- CONFIG reads 0x00404003.
- Every plane address and stride must be a multiple of 64 (section
  Descriptor). A driver that places every plane at a 64-byte pitch runs
  unchanged on both builds.
- Each line is read in whole 64-byte beats, so the read master can read up
  to 62 bytes past a line's last sample. These bytes lie inside the stride.

The third lane has a clock region of its own, region 10 + 2N after every
region of the default build (section Power). Its counter is ACTIVITY
register 10 + 2N, and the offsets of every other region are those of the
default build.

The ratings below hold at 360 MHz with a read latency of 200 cycles and 10%
random write backpressure. An 8K frame is 8192 x 4320, and the three-lane
build's 4:4:4 rating holds at 7680 x 4320 too.

.. list-table:: Ratings
   :header-rows: 1

   * - Format
     - Default build
     - Three-lane build
   * - 4:2:2 10-bit
     - 8K60, at most 4.4 cycles per 8x8 block
     - 8K60, at most 4.4 cycles per 8x8 block
   * - 4:4:4 12-bit
     - 8K48
     - 8K60, at most 3.6 cycles per 8x8 block

8K60 in 4:4:4 12-bit takes 11.9 GB/s of reads at 7680 x 4320 and 12.7 GB/s
at 8192 x 4320 in 16-bit containers. That is more than a 256-bit bus carries
at 360 MHz (11.5 GB/s), which is why this build has a 512-bit read master.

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
     - The write waits until the head has been loaded and checked, then
       takes effect
   * - Result pop in the cycle a result is pushed
     - Both take effect. A pop of an empty FIFO in that cycle is an error
       (ERROR bit 1) and removes nothing, so the pushed result stays
   * - Result pop while the FIFO is empty
     - Nothing is removed, ERROR bit 1 and IRQ_STATUS bit 1 are set
   * - Abort in the cycle a frame completes, or later
     - The frame completes with code 0 and the abort has no effect. With
       the proxy bit this is the proxy frame, and the main frame's
       completion is covered by the proxy rows below
   * - Abort with no frame active, also while the head is being loaded
     - No effect, and queued descriptors are not touched
   * - Abort or stop together with a read error, write error or overflow
     - The error decides the code, in either pass of a proxy descriptor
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
   * - Abort or stop in the cycle the main pass of a proxy descriptor
       completes
     - The main frame completes (bit 4 set, RESULT_BYTES its size). The
       proxy pass issues no AXI traffic, and the result has code 4, bit 6
       set and bit 5 clear. After a stop no further descriptor starts until
       stop is cleared, and the idle bit rises once the result is pushed
   * - Abort or stop between the passes, while the units go idle after the
       main pass
     - As in the cycle the main pass completes
   * - Abort or stop while the proxy frame is loaded into the shadow
       registers
     - As in the cycle the main pass completes. The load is not left
       waiting for stop to clear
   * - Abort or stop during the proxy pass, from its first cycle
     - The proxy pass is flushed. Code 4, bits 4 and 6 set, bit 5 clear,
       RESULT_PROXY_BYTES zero. After a stop no further descriptor starts
       until stop is cleared
   * - Reset in the main pass, between the passes or in the proxy pass
     - Everything is dropped and no result word is pushed for the
       descriptor
   * - Submit during either pass or between them
     - Taken into the queue as during any frame, with the same rule for a
       full queue. The new descriptor starts after the proxy descriptor's
       result is pushed
   * - Result FIFO full with a proxy descriptor at the head of the queue
     - The descriptor does not start until a result is popped. Once it has
       started, its one result always has room, so neither pass waits for
       the FIFO
   * - Proxy bit set with a proxy register that breaks a rule of section
       Descriptor
     - Code 5 at the head's check, before any memory traffic. Bits 4 to 6
       clear, RESULT_BYTES and RESULT_PROXY_BYTES zero, and neither pass
       runs
   * - Proxy bit clear, with any value in the proxy registers
     - The proxy registers are ignored, and the frame, its AXI traffic and
       its result are those of a block without proxy support
   * - Proxy bit set in one queued descriptor and clear in the next
     - Each descriptor follows its own FORMAT. No proxy state passes from
       one descriptor to the next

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
   * - 9 + 2N
     - Quarter-resolution proxy
   * - 10 + 2N
     - DCT lane 2 (three-lane build only)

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

The proxy region is active only while it forms or writes proxy picture
data, so it stays gated while descriptors without the proxy bit run, apart
from flush cycles.

The bitstream, the index table and the result word do not depend on which
regions were gated.

Activity counters
~~~~~~~~~~~~~~~~~

ACTIVITY register r (offset 0x400 + 4r) counts the cycles in which the
enable of region r was high, flush cycles included. The counters start at
zero when ``rst`` falls, wrap at 2^32 and are cleared only by reset. After
``rst`` falls, the fetch region stays active for one cycle and each coarse
and fine counter region for two while they clear their own state, and their
enables then stay high for 16 more cycles. On a block that has run no frame
since reset, ACTIVITY therefore reads 17 for the fetch region, 18 for each
counter region and zero for every other region. A read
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
