Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and who read only the requirements and the plan. They worked
concrete cases through the plan and reported the faults they could show. A
second review of the plan added three more cases. Each fault below gives the
failing case, its severity, the fix now in the design, and the test or run
that covers it. A covering test that is not built yet is named as such and
is also in the known-issues list.

.. list-table:: Findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The first carry rule added the sum of budget less size to budgets that
       already held the carry. With slices at 95% of budget the carry grew
       about 5% a slice and the frame overran its target.
     - Serious
     - The budget of slice j is what remains of the first j+1 base budgets
       after the sizes up to j-2 and the budget granted to j-1, in signed
       40-bit arithmetic (bitstream format, section Rate control).
     - Model self-test (every slice overrunning, budgets checked against a
       second implementation); top-level tests flat_noise (frame size checked
       against the target) and overrun_all
   * - 2
     - With adaptive codes the size can rise with the scale, so a slice can fit
       at 7, miss at 8 and fit at 16. The bracket 9 to 16 never tries 7.
     - Serious
     - The format defines the chosen scale as the two-pass procedure and says
       when it equals the smallest fitting scale. The model reports how often
       a smaller scale would also have fit.
     - Model self-test with a directed slice whose size rises with scale (47
       fits, 49 chosen); top-level test rising, bit-exact against the
       model. The requirements' rule of the smallest fitting scale is
       checked by scale_smallest, scale_smallest_422 and
       scale_smallest_sweep, which fail and are in the known-issues list
   * - 3
     - A byte target below header plus slice table gave a negative dividend,
       which an unsigned divider turns into a huge base budget.
     - Serious
     - Such a descriptor, or an output buffer of that size, is invalid and is
       rejected before any memory traffic.
     - Model self-test of every invalid rule; top-level tests csr_invalid and
       target_min
   * - 4
     - A clock gate closed at power-up or after 64 idle cycles gives its region
       no edge, so reset cannot clear it and an abort cannot clear a stalled
       lane.
     - Serious
     - Every gate is open while reset or flush is asserted, and a region
       reports flushed only after a clocked cycle with the flush.
     - rsl_pwr checker (gate open in reset and flush, closed 64 cycles after
       activity ends); DCT testbench flush and reset under traffic with the
       gates closing; pack testbench with enable equal to activity
   * - 5
     - A reset in mid-traffic left 16 read bursts and a half-sent write burst
       outstanding, whose responses the next frame would take as its own.
     - Serious
     - The block's reset is also the reset of its AXI peers, and the
       testbench memories drop their transactions on it.
     - Top-level tests reset_mid and csr_reset (an access and a descriptor in
       the first cycle after reset)
   * - 6
     - A flush in a cycle with ARVALID high and ARREADY low could withdraw the
       request or miss its 16 beats.
     - Moderate
     - A raised VALID stays until accepted and is counted in the drain, dropped
       W beats go out with WSTRB zero, and a unit is idle only when issued
       equals completed.
     - VALID stability assertions in the pack checker and the AXI checkers;
       pack testbench overflow and flush; top-level tests abort_held and
       read_error_held; formal proof of the pack write master
   * - 7
     - Software that submits and never reads results would lose results once
       the result FIFO filled.
     - Moderate
     - A descriptor leaves the queue only when the result FIFO has room for
       its result.
     - Top-level test csr_result_full
   * - 8
     - At slice width 8 the waits for the bracket and the scale went round the
       ring of four buffers, stretching the period to about 274 cycles.
     - Moderate
     - Read-ahead FIFOs on the fine (32 beats) and coding (64 beats) ports, so
       a buffer is released when its reading ends.
     - Top-level runs perf_1080_sw8 and perf_1080_sw1 (4.29 cycles per block
       each, make test-top-long)
   * - 9
     - When no bracket scale below s_c fits, or nothing fits at 64, the plan
       coded a scale the fine bank never counted.
     - Moderate
     - The fine bank counts all eight scales s_c-7 to s_c and always runs.
     - Search checker (fine count at s_c equals the coarse count); pack
       checker (coded size equals the counted size)
   * - 10
     - If adaptation or DC prediction carried across slices, the coarse count
       of slice j would depend on a scale not yet chosen.
     - Moderate
     - Every chain and the DC predictor restart at each slice and component.
     - Counter checker at every slice start; top-level test clips_sw1
   * - 11
     - No fakeram is 16 bits wide or 384 words deep, and a 32-bit word of two
       coefficients works only if both are always written and read together.
     - Moderate
     - A word is a pair at one scan position (luma blocks 2i and 2i+1, or Cb
       and Cr), the chroma scan interleaves Cb and Cr, and each buffer is
       built from 256 x 32 macros.
     - sbuf testbench; unit synthesis reports 48 macros of 256 x 32
   * - 12
     - A 128-bit bus gives at least 8 cycles a block, and a build with
       single-macroblock groups about 5.4.
     - Moderate
     - The throughput target is stated for the default build only.
     - Top-level run perf_8k_sw8 on the default build (4.29 cycles per
       block)
   * - 13
     - Frame A is active with B and C queued. Software aborts, waits for idle
       and resets, but the queue starts B at once, so the reset lands with
       reads and an accepted AW outstanding.
     - Serious
     - A stop bit in CONTROL aborts the active frame and keeps the queue from
       starting another until it is cleared. Software sets stop, waits for
       idle, then resets.
     - Top-level test stop_reset
   * - 14
     - In 4:4:4 each chroma beat fed the left then the right block of a lane,
       so both halves of the transpose buffer filled at once and chroma took
       about 64 clocks a macroblock, about 35 frames/s at 8K.
     - Serious
     - The fetch reads each 4:4:4 chroma beat twice: the left halves of eight
       lines, then the right halves of the same lines.
     - Front-end throughput test in 4:4:4 (15.9 samples per clock after the
       first row); top-level run perf_1080_444 (4.29 cycles per block)
   * - 15
     - While budgets are positive, budget(j) = budget(j-2) + b - size(j-2), so
       unspent bytes reach only every second slice and detailed slices
       starve beside flat ones while the frame is underfilled.
     - Moderate
     - The remaining amount A(j) is granted in full up to the base b, and
       above it only b plus half the excess. The rest stays in the sums and
       reaches the next slice.
     - Model rate test: flat and detailed stripes and halves, where the
       unused share the detailed slices could have taken falls from 25% to
       below 0.4%

Alpha plane
-----------

The alpha plane changes the architecture, so its plan was reviewed in the
same way by a reviewer who had no part in it and who read only the
requirements and the whole plan. The reviewer recomputed the bus beats,
the cycle targets, the storage and the slice bounds and found them right,
and reported the three faults below. Tests that are not built yet are
named as such and are in the known-issues list.

.. list-table:: Alpha plane findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - An alpha coder in the coding stage waits behind each slice's chroma
       at the pack, and the entropy coder's next slice waits behind the
       alpha. At 8K 4:2:2, slice width 8, a group then takes up to 512
       clocks against 384 of bus time, 8.0 cycles per colour block against
       the 6.6 allowed.
     - Serious
     - Alpha is coded in the fill stage as the fetch delivers it, and its
       coded words wait in four alpha group buffers (one 256 x 256 macro
       each at MAX_SLICE_MB = 8) until the pack copies them after the
       slice's chroma at one word per clock.
     - Throughput of 8K alpha frames in 4:2:2 and 4:4:4 at slice widths 8
       and 1 (perf_8k_alpha_* of the long set)
   * - 17
     - Registers reset to zero, so a driver written before alpha submits
       alpha off with ALPHA_STRIDE zero. Checking that stride against the
       luma rule rejects every such descriptor and no frame is written.
     - Serious
     - The alpha address and stride are checked only with the alpha enable
       bit set and are ignored otherwise (interface document, section
       Descriptor).
     - Top-level test of an alpha-off descriptor with ALPHA_STRIDE zero,
       bit-identical to a frame without alpha support (alpha_stride_zero)
   * - 18
     - Alternating 0 and the largest sample differs by -1 and +1 modulo
       2^depth, which map to the values 1 and 2, so a checkerboard meant to
       reach the alpha bound codes with the shortest codes.
     - Moderate
     - The bitstream format names the pattern of its longest alpha codes,
       and the test prints the largest alpha slice against 8,192 bytes and
       the largest 4:4:4 slice with alpha against the 16-bit entry.
     - Model test of the longest-code pattern; the same frame bit-exact at
       the top level (alpha_longest)

Interlaced field scans
----------------------

The interlaced field scans change the architecture, so their plan was
reviewed in the same way by a reviewer who had no part in it and who read
the requirements, the whole plan and the format, buffer and interface
documents as built. The reviewer checked the row and slice counts at 1080
and 4320 lines against every 18-bit slice field, the row rotation for
P mod 8 = 0 under any scan order, that rotation tables exist for a field
scan, the 4 KB splits of doubled strides and that no group spans the field
boundary, and found them right. The three faults below were reported.

.. list-table:: Interlaced field scan findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - A progressive frame at slice width 1 is followed by an interlaced
       one. The quantizer's region is gated when the new shadow loads, so a
       copy of the scan bit in that region keeps 0, and the first coding
       beat of the new frame is weighted with the zigzag raster index
       (position 2 is raster 8 instead of 16) while the ungated fine
       counters use the field scan. The coded size then differs from the
       fine count and the bitstream from the model.
     - Serious
     - The scan is captured in each group's record in rsl_sbuf and travels
       with every beat, whose tag carries the raster index of each pair.
       No unit outside rsl_sbuf holds a scan table or a copy of the scan
       bit, and a checker compares the scan of every beat at the three
       reader ports with its frame's.
     - Top-level test il_queue_gated (progressive, interlaced and
       progressive at slice width 1, with the regions gated between the
       frames); sbuf testbench frames that switch scan
   * - 20
     - At 8192 x 16 and slice width 1 each field has one macroblock row, so
       the frame has 1,024 slices, a 4,096-byte index table and a
       data_offset of 2,208, against 512, 2,048 and 1,184 by the
       progressive formulas. A driver that sizes its buffers by the
       progressive rule is written past, and a valid-looking target is
       rejected.
     - Serious
     - The interface document gives num_slices, data_offset and the
       index-table size of an interlaced frame as formulas, and the
       register header implements them.
     - Top-level test il_8k_short (canary word after the last index entry,
       byte target at its smallest valid value and one byte below it); csr
       and model tests of the formulas
   * - 21
     - The frame checkerboard ((x + y) mod 2) is a set of vertical stripes
       within each field, so every field block has four nonzero AC
       coefficients at v = 0 and the far vertical end of the field scan is
       never loaded. ffmpeg's interlace filter also low-passes vertically
       by default.
     - Moderate
     - The field checkerboard takes its value from (x + floor(y/2)) mod 2,
       stripes that alternate every field line load the vertical
       frequencies, the largest interlaced slice is reported against its
       bound, and clips are woven with the filter's low-pass off.
     - Top-level tests il_checker_s1 and il_stripes_s1, bit-exact at the
       top level

Quarter-resolution proxy stream
-------------------------------

The proxy stream changes the architecture, so its plan was reviewed in the
same way by a reviewer who had no part in it and who read the requirements,
the whole plan and the interface and format documents as built. The
reviewer checked the proxy geometry for odd widths and for every height mod
4 in both field modes, that every 2 x 2 square lies in one macroblock, the
8K60 budget (5.5 against 5.79 cycles per source block), the share of the
write bus (23%), the size and drain time of the proxy buffers, the register
space, and that every proxy write is answered before the first proxy read,
and found them right. The three faults below were reported.

.. list-table:: Quarter-resolution proxy findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - The main pass completes, and software sets stop while the proxy
       shadow loads, following the documented stop, wait for idle and reset
       sequence. The rule that the head stays in the queue has no queue
       entry to apply to, so either the idle bit never rises or the
       descriptor gets no result word.
     - Moderate
     - From the cycle in which the main pass completes to the start of the
       proxy pass, a stop acts as an abort. The result has code 4 with the
       proxy-pass bit and the main index-valid bit, the proxy pass issues
       no traffic, and no further descriptor starts (interface document,
       sections Quarter-resolution proxy and Requests that meet).
     - Top-level tests proxy_abort_between and proxy_stop_between
   * - 23
     - The main frame completes and the proxy pass overflows. The result
       has code 3 and the main index-valid bit, but the rule that
       RESULT_BYTES is the frame size for code 0 and zero otherwise gives
       zero, and a driver that advances its recording ring by it loses the
       main frame.
     - Moderate
     - RESULT_BYTES holds the main frame's size whenever the main
       index-valid bit is set, and RESULT_PROXY_BYTES the proxy frame's
       size whenever the proxy index-valid bit is set. Each is zero
       otherwise.
     - Top-level tests proxy_overflow, proxy_read_error and
       proxy_abort_between, each checking both byte registers
   * - 24
     - The fetch now waits on the write channel through rsl_proxy. If the
       write master issues a bitstream burst's address before its beats are
       held and a proxy burst is queued behind it, the W channel waits for
       bitstream data, which waits on the coder, which waits on the fetch,
       which waits on rsl_proxy, which waits on the W channel. The block
       deadlocks.
     - Serious
     - The write address of a burst, from either source, is issued only
       when all its W beats are held in the write master, and the write
       master's checker asserts it.
     - Top-level test proxy_checker_bp (full-range 12-bit checkerboard at
       scale 1 with the proxy, under 50% random AWREADY and WREADY
       backpressure and the cycle watchdog); 8K proxy runs
       perf_8k_proxy_sw8 and perf_8k_proxy_sw1 with 10% write
       backpressure; formal proof pack_wr_order of the write master
       (bounded at the shipped sizes, unbounded at its proof size of 4-beat
       bursts) and its bound checker

Lesser points taken into the design: the proxy region's clock enable
follows its activity, not the proxy bit; a descriptor completes when every
write of both passes has been answered; the ratings with a proxy count the
proxy's blocks too (4:4:4 12-bit, and 4:2:2 with alpha, each about 39 frames
per second at 8192 x 4320 and 42 at 7680 wide); and a build with MAX_WIDTH below 32
accepts no proxy descriptor.

Third DCT lane
--------------

The third DCT lane changes the architecture, so its plan was reviewed in
the same way by a reviewer who had no part in it and who read the
requirements, the whole plan and the format and interface documents as
built. The reviewer recomputed the sample and byte rates of 8K60 4:4:4, the
3.62 cycles per block needed at 8192 wide and the 2.93 that the pipeline
budget gives, 16 KB in flight against 12.1 KB for 700 ns (about 13.1 KB
after 4 KB splits), the ring slots and macro counts, the 21-clock slice at
slice width 1, the alpha coder's rate and the 4.8 limit with alpha, and
found them right. The three faults below were reported.

.. list-table:: Third DCT lane findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - On the three-lane build a 16 x 16 4:2:2 frame with Y_STRIDE and
       C_STRIDE of 32 puts every odd line in the upper half of a 64-byte
       beat, so the lower half of the tile slot takes the wrong line and
       the bitstream differs from the model. At 7680 x 4320 with Y_ADDR at
       32 mod 64, every 1,024-byte tile line spans 17 beats, and splitting
       it leaves 8 KB in flight, 171 clocks at 48 bytes per clock against a
       latency of 200.
     - Serious
     - On the three-lane build every plane address and stride, those of
       the alpha and proxy planes included, must be a multiple of 64, and a
       descriptor that breaks this ends with code 5 before any memory
       traffic. CONFIG gives the alignment (interface document, sections
       Register map, Descriptor and Three-lane build).
     - Top-level tests align_stride, align_addr, align_proxy_stride and
       config_reg, run on both builds, and the ``lanes3`` set, whose
       strides and plane addresses are multiples of 64
   * - 26
     - Every other cycle the hold at lane 0's output releases 8 luma pairs
       while lanes 1 and 2 give 8 chroma pairs, 16 writes to one slice
       buffer in one cycle. The average of exactly 12 pairs per clock
       leaves no idle cycle to catch up, so twelve single-port banks cannot
       take the writes.
     - Serious for the storage budget
     - Each buffer of the three-lane build has 16 banks of 256 x 32 (64
       macros, 524 Kbit in all). A 12-bank mapping is allowed only with a
       skid after the luma hold that spreads the luma to 4 pairs a clock,
       and only if the mapping is shown conflict-free for the DCT's write
       order and every scan.
     - Slice buffer testbench at 12 pairs per clock with every scan and
       group geometry (``make test-sbuf``), and the front test at 24 samples
       per clock (``make test-front-lanes3``, 23.64 measured, see Known
       issues)
   * - 27
     - With 512-sample fetch tiles, rsl_proxy's two buffers for each of four
       planes hold 8 proxy lines of 256 samples each, 256 Kbit against its
       128 Kbit, and its bursts grow to 16 beats.
     - Moderate
     - rsl_proxy closes a proxy tile every 16 macroblocks, half a fetch
       tile, so its buffers and its 8-beat bursts stay as they are.
     - proxy_tiles_444 in the ``lanes3`` set, and the 8K 4:4:4 proxy runs
       perf_8k_proxy_444_sw8 and perf_8k_proxy_444_sw1 on the three-lane
       build (2.77 and 2.89 cycles per block). The proxy unit testbench
       runs at three lanes behind a stand-in for the 512-bit fetch (known
       issues)

Lesser points taken into the design: a reader word of 24 coefficients never
spans two slices or two components, because the last word of each is padded
and the padding is marked, which costs at most one clock per component;
rsl_ent packs at most one 256-bit word per clock, so clocks whose 24 tokens
average more than 10.7 bits stall and the 8K 4:4:4 frame at the high rate
is reported; and at the three-lane rate the proxy picture takes about 37.5%
of the write bus and the bitstream at the high rate about 28%.
