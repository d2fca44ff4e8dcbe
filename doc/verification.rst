Verification runs
=================

Top-level builds
----------------

``make test`` builds the top-level testbench once for each shipped build and
runs one set of dv/tb/tests.txt on it. The default build runs the ``ci``
set, which holds every top-level test of the short run, the alpha,
interlaced, proxy, CONFIG and plane alignment tests and the ``build_*``
tests included. Every other two-lane build runs the ``builds`` set, the
eight ``build_*`` tests: frames in both formats at every slice width the
build allows, descriptors beyond its limits, an abort and read errors
mid-slice, the cycles per block of one larger frame, alpha frames at every
slice width and at the widest picture, with a read error on the alpha
plane, interlaced frames in both field orders at every slice width and at
the widest picture, and proxy frames. It also runs the three register
traffic tests (see Register traffic tests). The three-lane build runs the
``lanes3`` set (see Three-lane build).

The testbench's read memory checks every read burst against the planes of
the descriptors submitted so far, so a burst into line padding or outside
the planes fails the test. For a frame that completes with result code 0
it also counts the read beats against the beats that hold the frame's
samples, which the interface document requires to be read once each. The
count is kept per luma plane address, so it is left unchecked, with a line
in the test's log, when two descriptors of the same planes were submitted
before the result was taken.

.. list-table::
   :header-rows: 1
   :widths: 18 30 12 16 24

   * - Build
     - Parameters
     - Set
     - C++ optimization
     - Coverage instrumentation
   * - default
     - none
     - ``ci``
     - -O1
     - lines, branches, cover points
   * - lanes3
     - NUM_LANES = 3
     - ``lanes3``
     - -O1
     - lines, branches, cover points
   * - counters4
     - NUM_COUNTERS = 4
     - ``builds``
     - -O1
     - none
   * - slice1
     - MAX_SLICE_MB = 1
     - ``builds``
     - -O1
     - none
   * - slice2
     - MAX_SLICE_MB = 2
     - ``builds``
     - -O1
     - none
   * - slice4
     - MAX_SLICE_MB = 4
     - ``builds``
     - -O1
     - none
   * - axi128
     - AXI_DATA_W = 128
     - ``builds``
     - -O1
     - none
   * - narrow
     - MAX_WIDTH = 512
     - ``builds``
     - -O1
     - none

``make coverage`` merges the unit tests, the default build's ``ci`` runs
and the three-lane build's runs, so the other builds are compiled without
coverage instrumentation, which their runs would not add to the merged
figures. ``TB_VARIANT_COVERAGE`` names their coverage options if you want
them instrumented. ``make test-top-builds`` runs the ``builds`` set of the
counters4, slice, axi128 and narrow builds on its own, and
``make test-top-lanes3`` runs the sets of the three-lane build.

The make variable ``TB_LANES_SETS`` (default ``lanes3``, and empty on one or
two cores) names the sets that ``make test`` runs on the three-lane build. Set it empty, for example
``make test TB_LANES_SETS=``, to leave the three-lane build out of
``make test``. ``make coverage`` then needs the same setting, which
``make ci`` passes to both.

A top-level test that fails for a reason listed in Known issues is named
in ``TB_KNOWN_FAIL`` in dv/tb/tb.mk as build and test (for example
``lanes3:reset_mid``). It holds the three scale tests on the default and
three-lane builds (see Scale tests). A listed test still runs, and its line
in the log reads "known failure listed in Known issues" when it fails, which
does not fail the target. A listed test that passes fails the target, so that the list
and Known issues are brought up to date.

``make test-top-long`` runs the ``long`` set on the default build. It repeats
the short tests and adds a random run of 40 frames, 1920 x 1080 frames and
8192 x 4320 frames. The four 8K frames without alpha (``perf_8k_sw8``,
``perf_8k_sw1``, ``perf_8k_il_sw8`` and ``perf_8k_il_sw1``, also the set
``perf_8k``) carry ``+timed`` and fail above 4.4 cycles per 8 x 8 block. The
1080p frames print their figure without a limit, because the target is
stated for the 8K frame.

Verilator compiles its C++ through ccache when ccache is installed, with the
cache in ``build/ccache``. A build that finds its files in the cache skips
their compilation, so later builds of the same flags take the Verilator
runtime library from the cache, and the mutant copies recompile only what
their fault changes.

Scale tests
-----------

The requirements ask for every slice to be coded at the smallest scale in 1
to 64 whose exact size fits its budget, or at 64 when none fits, while the
bitstream format (Rate control, Scale selection) defines the chosen scale by
the two-pass search. The scale tests check the requirement. For every slice
of a coded frame they take B(j) from the reference model's rate rule over
the sizes in the slice table as written, take the slice's exact size at
every scale from the model (``rsl_slice_sizes``), and compare the scale in
the slice header with the smallest scale that fits. Every frame is also
checked bit-exact against the model. The first slice that breaks the rule
is printed with its budget, the expected and the seen scale and the sizes
at both.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Test
     - Frames
     - Case
   * - ``scale_smallest``
     - One 16 x 16 4:4:4 12-bit slice, target 217 (budget 25 bytes)
     - Fits at 39 (25 bytes), two-pass scale 42 (24 bytes)
   * - ``scale_smallest_422``
     - One 16 x 16 4:2:2 10-bit slice, target 322 (budget 130 bytes)
     - Fits at 39 (130 bytes), two-pass scale 41 (118 bytes)
   * - ``scale_smallest_sweep``
     - 60 random pictures of 16 to 48 by 16 or 32 samples in both formats,
       slices of 1 or 2 macroblocks, noise of a random amplitude
     - The base budget is a size of the first slice at which the two
       passes miss a smaller fitting scale, where the picture has one, and
       otherwise the size at a random scale

The two directed pictures are held as text in tests/cases and turned into
pictures by ``tests/cases/scale_cases.py`` when ``make tb-clips`` runs. To
find them again, run ``tests/cases/scale_cases.py --search build/model/rslenc``,
which codes seeded noise pictures with ``rslenc sizes`` and rewrites the
case files with the first seed and budget that break the rule.

On this tree all three tests fail on the default and the three-lane build,
and run_tests.sh reports them as known failures. Each frame is bit-exact
with the model, and each slice is coded at the two-pass scale.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Test
     - Build
     - Result
   * - ``scale_smallest``
     - default, lanes3
     - expected scale 39, seen 42
   * - ``scale_smallest_422``
     - default, lanes3
     - expected scale 39, seen 41
   * - ``scale_smallest_sweep``
     - default
     - 11 of 194 slices above the smallest fitting scale (9 pictures
       steered onto a break)
   * - ``scale_smallest_sweep``
     - lanes3
     - 8 of 199 slices above the smallest fitting scale (8 pictures
       steered onto a break), over other random pictures than on the
       default build

Power tests
-----------

The power tests read the ACTIVITY registers over AXI4-Lite around frames and
around idle windows. ``duty_short`` and ``duty_alpha`` each run one 256 x 48
frame (the second with alpha), ``duty_4k`` runs two 3840 x 2160 frames at 60
frames per second, and each prints the clock-enable duty of its frame
period. ``idle_counters`` stalls a frame by holding WREADY low and then
another by holding ARREADY low. ``il_queue_gated`` runs three frames, each
after an idle window.

The specification requires that no datapath flop is enabled after 64 idle
cycles. The testbench counts the idle cycles from the last activity of the
block that it sees at the ports, which is the latest of these events:

* the last cycle of reset
* a handshake on any channel of the AXI4 read and write masters
* a handshake on the AW, W or B channel of the register port
* the rise of the interrupt that reports a frame's result

Register reads are not counted, because they start no work and the ACTIVITY
reads that bound a window would otherwise count as activity inside it.

A window that starts after the 64th idle cycle must leave every ACTIVITY
count where it was, so it is judged by the registers alone. Any other window
is judged cycle by cycle, because a count cannot say in which cycle a region
was enabled. The testbench records each region's enables over the window and
keeps the cycle of its last enable. A region fails if it is enabled in the
window after the 64th idle cycle or if its last enable comes after that
cycle, and the test prints the last enable of every region it checks.

A window inside a stall always takes the cycle-by-cycle rule and checks the
coarse and fine counter regions only, because the regions that hold data
stay enabled through a stall and a counter may still be finishing a pass
when the window starts. For the other windows the rule is chosen from the
cycle at which the window's first count stood and the last activity at the
window's end, so activity inside a window always selects the cycle-by-cycle
rule.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Window
     - Rule
   * - ``duty_short``, ``duty_alpha``, ``duty_4k``
     - Two back-to-back reads of every counter, 256 cycles after reset
     - No count moves
   * - ``duty_short``, ``duty_alpha``, ``duty_4k``
     - From 1,000 cycles after each frame's result to 400 cycles before the
       end of its period
     - No count moves
   * - ``idle_counters``
     - 4,000 cycles, starting 3,000 cycles into each stall
     - No counter region enabled after the 64th idle cycle
   * - ``il_queue_gated``
     - 256 cycles, starting 100 cycles after reset or the previous frame
     - No count moves

The bound checker of rsl_pwr judges each region by its unit's own active
signal, so it cannot see a unit that reports itself active while the block
is idle. The ACTIVITY counts are the check from outside. The record of
enables comes from a monitor in dv/tb/tb_power_mon.sv, which its own bind
statement places in the testbench top. It samples the power controller's
enable outputs (``gate_en`` of rsl_pwr) through the one hierarchical path
``dut.u_pwr.gate_en`` and also keeps the last activity and the cycle at
which the count of each ACTIVITY read stood. If the monitor is missing or
holds another number of regions, every window check fails.

With ``+idle_sample`` the duty test simulates only part of the idle end of
each frame period and counts the rest at each region's rate over the idle
window after the frame. The window check requires that rate to be zero, so
the rest adds no enabled cycles to a run that passes. ``duty_4k`` sets no
sample and simulates every cycle of both periods.

In one run of the default build, ``duty_short``, ``duty_alpha``,
``idle_counters``, ``il_queue_gated`` and ``alpha_regions`` passed. No region
counted an enabled cycle in any window of the duty tests or of
``il_queue_gated``, and in both stalls of ``idle_counters`` every counter
region's last enable came before the block's last activity.
``make test-duty-4k`` passed with these rules. No ACTIVITY count moved over
the idle rest of either frame period (cycles 1,088,112 to 6,000,362 and
7,079,832 to 12,000,487, each starting about 1,000 cycles after the last
port activity) or in the window after reset.

Alpha plane tests
-----------------

The alpha tests run in ``make test``: the directed and clip tests in the
``ci`` set of the default build, ``build_alpha`` in the ``builds`` set of
every build, and the 8K throughput tests in ``make test-top-long``. The sets
``alpha``, ``alpha_builds`` and ``alpha_long`` select the same tests alone,
for example ``make test-top TB_SET=alpha``.

Every alpha test codes its frames with the reference model as well,
compares the written bitstream and index table byte for byte, and decodes
the written frame to check that its alpha plane equals the source sample
for sample. The pictures take their alpha from the luma of the testsrc2,
mandelbrot and noise clips or from a generated pattern. Each directed case
publishes its outcome to a cover point in dv/tb/tb_alpha_cover.sv once its
frame has been checked, so the point is hit only by a frame that passed.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Case
     - Tests
     - Cover points
   * - Alpha from the clips' luma, 4:2:2 10-bit and 4:4:4 12-bit at slice
       widths 1, 2, 4 and 8, with read gaps, write backpressure and latency
     - ``alpha_clips_422_sw*``, ``alpha_clips_444_sw*``
     - ``c_alpha_422_10_sw*``, ``c_alpha_444_12_sw*``
   * - Flat opaque and flat transparent alpha
     - ``alpha_flat``
     - ``c_alpha_opaque``, ``c_alpha_transparent``
   * - Hard-edged matte
     - ``alpha_matte``
     - ``c_alpha_matte``
   * - Longest alpha codes, a checkerboard of 0 and half the range beside
       luma and chroma at scale 1
     - ``alpha_longest``
     - ``c_alpha_longest``
   * - Largest steps after flat runs
     - ``alpha_longest``
     - ``c_alpha_steps``
   * - Noise alpha at the low rate, alpha alone over the budget
     - ``alpha_noise_low``
     - ``c_alpha_overrun``
   * - Odd sizes with a narrow last slice column
     - ``alpha_odd``
     - ``c_alpha_narrow_slice``
   * - SLVERR and DECERR on an alpha burst, then a clean frame
     - ``alpha_read_error``, ``build_alpha``
     - ``c_alpha_read_error``
   * - Abort while the alpha plane of a middle slice is read
     - ``alpha_abort``
     - ``c_alpha_abort``
   * - Reset with alpha reads outstanding, then an alpha frame
     - ``alpha_reset``
     - ``c_alpha_after_reset``
   * - Queued descriptors that switch alpha on and off
     - ``alpha_queue``
     - ``c_alpha_switch_on``, ``c_alpha_switch_off``
   * - Release 1.0 descriptor with the alpha fields at zero
     - ``alpha_stride_zero``
     - ``c_alpha_off_stride_zero``
   * - Alpha off with any value in the alpha fields
     - ``alpha_ignored``
     - ``c_alpha_off_ignored``
   * - Alpha address or stride that breaks the alignment rules
     - ``alpha_invalid``
     - ``c_alpha_invalid``
   * - Alpha clock regions enabled by an alpha frame, closed without alpha
       and 64 cycles after the block goes idle
     - ``alpha_regions``, ``duty_alpha``
     - ``c_alpha_regions``
   * - Alpha staging registers, reset values and write orders
     - ``alpha_regs``
     - none, register checks only
   * - Alpha frames at every slice width and the widest picture of a build
     - ``build_alpha``
     - none, the other builds are not instrumented
   * - 8K alpha frames, cycles per colour block
     - ``perf_8k_alpha_*``
     - ``c_alpha_large_frame`` in dv/tb/tb_alpha_long_cover.sv, outside the
       coverage check, which merges only the short runs

A frame without alpha must leave the two alpha clock regions closed. The
power tests (``duty_short``, ``idle_counters``, ``duty_4k``) and
``alpha_regions`` check that the ACTIVITY counts of regions 7 + 2N and
8 + 2N do not move over such a frame. An abort or a reset enables every
region, because a flush needs clock edges, so those tests read the counts
only around frames that end normally.

The throughput figure with alpha divides a frame's cycles by its 8 x 8 luma
and chroma blocks, leaving the alpha samples out. Its targets, 6.6 cycles in
4:2:2 and 5.87 in 4:4:4, are the 4.4 of the main target scaled by the read
beats of a macroblock with and without alpha (48 against 32 in 4:2:2, 64
against 48 in 4:4:4). On the three-lane build the 4:4:4 target is 4.8, its
3.6 scaled the same way. The ``alpha_clip`` test judges the figure only with
``+timed``, as ``clip`` does, because the targets hold for an 8K frame. The
``perf_8k_alpha_*`` tests set it, and a small frame only prints its figure.

Interlaced frame tests
----------------------

The tests of interlaced frames run in ``make test`` like the alpha tests:
the directed and clip tests in the ``ci`` set of the default build,
``build_interlaced`` in the ``builds`` set of every build, and the 8K
throughput tests in ``make test-top-long``. The sets ``interlaced``,
``interlaced_builds`` and ``interlaced_long`` select them alone, for example
``make test-top TB_SET=interlaced``.

Every frame is coded by the reference model as well and compared byte for
byte with the written bitstream and index table. The testbench also works
out the frame header's version, field mode, ``n0``, ``num_slices`` and
``data_offset`` from the formulas of the interface document, without the
model, and checks them in every frame that completes, progressive frames
included. It decodes each interlaced frame that matched and prints the PSNR
of the top and bottom field of every plane. The clips are made by
tests/clips.sh, which weaves two consecutive frames of each source into one
with the vertical low-pass filter off. The same woven clip serves both field
orders.

The read memory takes the field of each burst of an interlaced frame from
the parity of its line. It counts the bursts and beats of the second coded
field, can answer a chosen burst of that field with an error, and notes
whether bursts of the first field are still in flight when the second field
starts. The points below are in dv/tb/tb_interlaced_cover.sv.

The 23 interlaced tests of the ``ci`` set run 298 descriptors, most of
them small frames, and took 189 CPU-seconds in one run on the shared
machine, two tests at a time.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Case
     - Tests
     - Cover points
   * - Woven testsrc2, mandelbrot and noise clips of 128 x 64, 256 x 48
       and 66 x 32 in both field orders, 4:2:2 10-bit and 4:4:4 12-bit at
       slice widths 1, 2, 4 and 8, with read gaps, write backpressure and
       latency
     - ``il_clips_422_sw*``, ``il_clips_444_sw*``
     - ``c_il_422_10_sw*``, ``c_il_444_12_sw*``,
       ``c_il_top_first``, ``c_il_bottom_first``
   * - Second field started with bursts of the first still outstanding
     - every interlaced frame
     - ``c_il_change_in_flight``
   * - H = 33, fields of 2 and 1 macroblock rows, in both field orders
     - ``il_odd_height``
     - ``c_il_odd_height``
   * - 8192 x 16 at slice width 1 (1,024 slices, data_offset 2,208), a
       canary word after the last index entry, the byte target equal to
       data_offset, and TARGET or OUT_SIZE one byte below it, or at the
       progressive data_offset, rejected with code 5
     - ``il_8k_short``
     - ``c_il_wide_min_target``
   * - Odd widths and heights with a narrow last slice column
     - ``il_narrow``
     - ``c_il_narrow_slice``
   * - Full-range checkerboards within each field at scale 1, with the
       largest slice checked against its bound
     - ``il_checker_s1``
     - ``c_il_pattern``
   * - Stripes that alternate from one field line to the next, and vertical
       stripes, at scale 1 with the largest slice checked against its bound
     - ``il_stripes_s1``
     - ``c_il_pattern``
   * - White noise at the low rate
     - ``il_noise_low``
     - ``c_il_noise_low``
   * - Alpha planes split into fields, decoded alpha equal to the source
     - ``il_alpha``
     - ``c_il_alpha``
   * - SLVERR and DECERR in the middle of the second coded field, then a
       clean frame
     - ``il_read_error``
     - ``c_il_read_error_second``
   * - Abort once half of the second coded field has been read
     - ``il_abort``
     - ``c_il_abort_second``
   * - Queued descriptors that switch between progressive and interlaced
     - ``il_queue``
     - ``c_il_switch_on``, ``c_il_switch_off``
   * - Progressive, interlaced and progressive frames at slice width 1, each
       after an idle window of 256 cycles in which no ACTIVITY count moves
     - ``il_queue_gated``
     - ``c_il_switch_gated``
   * - Reset with second-field reads or writes in flight, an access in the
       first cycle after reset, then an interlaced frame
     - ``il_reset``
     - ``c_il_after_reset``
   * - Bottom-first bit without the interlace bit, coded progressive
     - ``il_bottom_alone``
     - ``c_il_order_alone``
   * - FORMAT bits 25 and 26, reset value and read-back, and the slice count
       and data_offset formulas of the register header against the model
     - ``il_regs``
     - none, register checks only
   * - Interlaced frames at every slice width and the widest picture of a
       build
     - ``build_interlaced``
     - none, the other builds are not instrumented
   * - 8192 x 4320 4:2:2 10-bit woven testsrc2 at slice widths 8 and 1,
       at most 4.4 cycles per 8 x 8 block
     - ``perf_8k_il_sw8``, ``perf_8k_il_sw1``
     - none, outside the coverage check

Proxy tests
-----------

The tests of the quarter-resolution proxy run in ``make test`` like the
interlaced tests: the directed and clip tests in the ``ci`` set of the
default build, ``build_proxy`` in the ``builds`` set of every build, and the
8K throughput and 4K60 duty tests with the proxy in ``make test-top-long``.
The sets ``proxy``, ``proxy_builds`` and ``proxy_long`` select them alone.

Every proxy descriptor is coded by the reference model as well, which makes
the proxy picture and codes it with the same encoder. The testbench
compares both frames and both index tables byte for byte, checks the
result word, RESULT_BYTES and RESULT_PROXY_BYTES against the outcome that
the interface document gives, and reports the PSNR of the decoded proxy
against the proxy picture. Every byte of each proxy plane, its stride
padding included, and a guard line after it start as canary bytes. The
proxy picture must match the model in every sample byte, and every canary
must be left alone. The read memory checks that the proxy pass reads the
proxy picture back exactly once. The points below are in
dv/tb/tb_proxy_cover.sv.

rsl_proxy writes the proxy picture by tile lines. A tile line is proxy
columns 128k to 128k + 127 of one line of a plane (at most 256 bytes). The
write memory counts a tile line as split when it crosses a 4 KB page and
the burst that ends at the page and the burst that starts there both lie
within the tile line, in either order. A tile line that merely ends on a
page is not a split. The write memory also fails the test for any proxy
burst that holds samples of two tile lines, as the interface document
forbids. At AXI_DATA_W = 256 a split tile line arrives as
exactly two bursts, from its start to the page and from the page to its
end. At AXI_DATA_W = 128 the block writes the tile lines in bursts of at
most 128 bytes (8 beats), so the parts on either side of the page can be
shorter. The interface document does not fix how the proxy picture is
grouped into bursts, so the per-plane counts of ``proxy_pages`` follow the
block's tile lines. The count of earlier trees never saw a split, although
``proxy_read_error`` wrote proxy lines across pages, because it kept its
addresses in block variables of a clocked process, which SystemVerilog
initializes once at time zero.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Case
     - Tests
     - Cover points
   * - testsrc2, mandelbrot and noise clips of 128 x 64 and 66 x 32, 4:2:2
       10-bit and 4:4:4 12-bit at slice widths 1, 2, 4 and 8, with read
       gaps, write backpressure and latency
     - ``proxy_clips_422_sw*``, ``proxy_clips_444_sw*``
     - ``c_proxy_422_10_sw*``, ``c_proxy_444_12_sw*``
   * - W = H = 32, and W = 33 and 35 with H = 33 and a narrow last slice
       column
     - ``proxy_small``, ``proxy_odd``
     - ``c_proxy_smallest``, ``c_proxy_narrow_slice``
   * - Interlaced H = 34 in both field orders
     - ``proxy_interlaced``
     - ``c_proxy_interlaced``, ``c_proxy_fields_34``
   * - Proxy with alpha
     - ``proxy_alpha``
     - ``c_proxy_with_alpha``
   * - Proxy output buffer too small, code 3 of the proxy pass
     - ``proxy_overflow``
     - ``c_proxy_pass_overflow``
   * - Read error in the proxy pass, and in the main pass of a proxy
       descriptor after a frame whose proxy lines cross 4 KB pages
     - ``proxy_read_error``
     - ``c_proxy_pass_read_error``, ``c_proxy_main_read_error``
   * - Proxy planes placed so that tile lines of every plane, alpha
       included, cross 4 KB pages: 4:2:2 600 x 48, interlaced 4:4:4
       456 x 66, and 4:2:2 512 x 32 under 60% AWREADY and WREADY, each with
       alpha. The tile lines split at a page are counted per plane and
       must equal the tile lines that cross one
     - ``proxy_pages``, and one 456 x 32 descriptor in ``build_proxy``
     - ``c_proxy_burst_split_4k``
   * - Write error on a proxy picture write, and on a proxy frame write
     - ``proxy_write_error``
     - ``c_proxy_main_write_error``, ``c_proxy_pass_write_error``
   * - Abort in the main pass, between the passes and in the proxy pass
     - ``proxy_abort``, ``proxy_abort_between``
     - ``c_proxy_main_aborted``, ``c_proxy_abort_between``,
       ``c_proxy_pass_aborted``
   * - Stop between the passes and during the proxy pass
     - ``proxy_stop_between``, ``proxy_stop``
     - ``c_proxy_stop_between``, ``c_proxy_stop_in_pass``
   * - Queued descriptors that switch the proxy on, off and on, with
       interlace and alpha changing
     - ``proxy_queue``
     - ``c_proxy_switch_on``, ``c_proxy_switch_off``
   * - Reset in the proxy pass, then an access in the first cycle after
       reset
     - ``proxy_reset``
     - ``c_proxy_after_reset``
   * - Invalid proxy fields, each rule, with code 5
     - ``proxy_invalid``
     - ``c_proxy_invalid``
   * - The proxy bit clear with every proxy register at zero, and with
       junk in them
     - ``proxy_zero``, ``proxy_ignored``
     - ``c_proxy_bit_clear_zero``, ``c_proxy_bit_clear_ignored``
   * - Full-range 12-bit checkerboard at scale 1 with the proxy, 50% random
       AWREADY and WREADY, under the cycle watchdog
     - ``proxy_checker_bp``
     - ``c_proxy_checker_backpressure``, ``c_proxy_aw_backpressure``,
       ``c_proxy_w_backpressure``
   * - Registers 0x150 to 0x18C and RESULT_PROXY_BYTES, reset values and
       read-back, and the register header against the model's geometry
     - ``proxy_regs``
     - none, register checks only
   * - Proxy region of the clock-enable duty
     - ``duty_proxy``
     - none
   * - Proxy frames on every other build, with the page splits of one
       descriptor counted at the build's bus width
     - ``build_proxy``
     - none, the other builds are not instrumented
   * - 8192 x 4320 4:2:2 10-bit testsrc2 with the proxy at slice widths 8
       and 1, at most 4.4 cycles per 8 x 8 block over both frames
     - ``perf_8k_proxy_sw8``, ``perf_8k_proxy_sw1``
     - none, outside the coverage check

``make test-proxy`` runs rsl_proxy behind rsl_fetch in a unit testbench of
its own, at both bus widths, and checks the proxy picture against a byte
model, every burst (32-byte aligned, no 4 KB crossing, strobes only on the
last beat, no byte outside a proxy line), the pass-through of both streams
with the proxy bit clear, flushes at many points and reset in mid-frame.
Between the fetch and rsl_proxy the testbench offers the row and alpha
beats on a random 75% of cycles (all of them in the throughput and
unthrottled cases) and holds an offered beat until rsl_proxy takes it. On
every cycle without valid it drives random data, tag and place on both
inputs, because the stream rule promises them only while valid is high.
Both consumers take beats under random backpressure. In every frame the
tile lines split at a 4 KB page, counted as at the top level, must equal
the tile lines that cross a page.
After every frame and every flush the proxy's clock gate must close within
64 cycles of its last activity. That is the last beat or burst taken, or
the flush if it comes later, because a proxy whose buffers are full behind
blocked writes holds its data and its burst until the flush drops them.

Register traffic tests
----------------------

The bound checkers of the AXI4-Lite slave (dv/checkers/rsl_axil_chk.sv) and
of the write master (dv/checkers/rsl_axi_wr_chk.sv) must accept every
register sequence that the interface document allows. The slave's checker
allows one write held behind the write whose response waits, and no more.
The write master's checker follows the register writes as the slave applies
them, under their strobes and from the reset value of every staging
register, and fails any strobed byte outside the output buffers, index
tables and proxy planes of the descriptors submitted so far. The tests
below run in the ``ci``, ``long``, ``lanes3`` and ``builds`` sets, so on
every shipped build, and the set ``checkers`` selects them alone (for
example ``make test-top TB_VARIANT=axi128 TB_SET=checkers``).

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Case
     - Test
   * - A second write presented in the cycle after the first one's AW and W
       handshakes, with BREADY low for 8 cycles after the first BVALID, its
       halves together, AW first and W first. The second register reads its
       old value until the first response is taken, and both responses are
       OKAY
     - ``csr_held_write``
   * - A 32 x 32 4:2:2 proxy descriptor below 4 GB that leaves
       PROXY_Y_ADDR_HI, PROXY_CB_ADDR_HI, PROXY_CR_ADDR_HI, PROXY_OUT_ADDR_HI
       or PROXY_INDEX_ADDR_HI at its reset value, after the word was written
       with another value before the reset
     - ``proxy_high_reset``
   * - Proxy address and stride registers rewritten a byte at a time, under
       strobes of bytes that they ignore and without strobes, and a SUBMIT
       without strobes, which queues nothing
     - ``proxy_strobes``

Requests that meet
------------------

These tests place a request in an exact cycle relative to another event at
the ports and sweep it over the cycles around that event. The memory models
can hold a chosen write response or the read beat that carries an error
until a given cycle and record the cycle of its handshake, and each test
fails unless the intended alignment was reached. Each ends with a normal
frame. They run in the ``ci``, ``long`` and ``lanes3`` sets, and the set
``meet`` selects them alone.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Case
     - Test
   * - Abort, then stop, taking effect from one cycle before to two cycles
       after the last B handshake of a 48 x 32 frame. Code 4 before it,
       code 0 with a valid index from it on
     - ``meet_done_abort``
   * - The same at the main pass of a proxy descriptor. From the last B on,
       code 4 with bits 4 and 6 set, the main frame's size, and no read of
       the proxy pass
     - ``meet_done_proxy``
   * - Abort or stop around an R beat with SLVERR, and around a B response
       with SLVERR
     - ``meet_read_abort``, ``meet_write_abort``
   * - A read error one cycle before, in and one cycle after the cycle of a
       write error
     - ``meet_read_write``
   * - A SUBMIT that would take effect 3 to 13 cycles after the head of a
       full queue starts to load. It waits, and all nine descriptors are
       coded
     - ``meet_submit_load``
   * - Reset raised while AWVALID or WVALID waits, for one and two cycles.
       No VALID of a master and no READY or VALID of the slave is high at
       any edge with rst high
     - ``meet_reset_write``

Three-lane build
----------------

The three-lane build (NUM_LANES = 3) is assembled at the top level, and
rsl_venc refuses only NUM_LANES = 3 with AXI_DATA_W = 128. That build
stops both slang and Verilator lint with the ``$error`` of rsl_venc and of
rsl_fetch. ``make lint-reject``, part of ``make lint``, elaborates it and
a build with NUM_LANES = 4 with slang and fails unless each stops with
the message of rsl_venc. CONFIG and the 64-byte alignment check are in rsl_csr. The
top-level testbench reads the lane count from its parameter. Its read memory returns 64-byte beats placed
by address, the testbench places every plane address and stride at a
multiple of 64 and counts read units of 64 bytes, and the read memory fails
any burst whose ARSIZE is not that of the read beat or whose address is not
a multiple of it. The memory also leaves no sample to read in a descriptor
whose planes break the build's plane alignment, so a read of such a
descriptor fails as a read outside the planes.

The bound read checker (dv/checkers/rsl_axi_rd_chk.sv) is bound with
RD_DATA_W, so it checks ARSIZE, alignment and the 4 KB rule at the width of
the read master on both builds.

``make test`` builds the testbench ``lanes3`` of dv/tb/tb.mk with coverage
instrumentation and runs the ``lanes3`` set on it (``make test-top-lanes3``
alone). Other sets run by name, for example
``make test-top TB_VARIANT=lanes3 TB_SET=lanes_frames``. The testbench
builds turn an elaboration ``$error`` (Verilator's USERERROR) into a build
failure, because their other warnings are not fatal.

Set lanes3
~~~~~~~~~~

Every test of the set must code its frames bit-exact against the reference
model, index table and status word included. The set holds these tests of
the default build's ``ci`` set, with their seeds and plusargs unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Tests
   * - 4:4:4 clips
     - ``alpha_clips_444_sw8``, ``_sw4``, ``_sw2``, ``_sw1``,
       ``il_clips_444_sw8``, ``_sw4``, ``_sw2``, ``_sw1``,
       ``proxy_clips_444_sw8``, ``_sw4``, ``_sw2``, ``_sw1``
   * - Corner cases in both formats
     - ``edges``, ``noise_low``, ``flat_gray``, ``checker_s1``
   * - 4:2:2 clips
     - ``clips_sw8`` (4:4:4 clips too), ``il_clips_422_sw8``,
       ``alpha_clips_422_sw8``, ``proxy_clips_422_sw8``
   * - Build tests
     - ``build_frames``, ``build_invalid``, ``build_abort``,
       ``build_read_error``, ``build_speed``, ``build_alpha``,
       ``build_interlaced``, ``build_proxy``
   * - Errors, aborts and resets
     - ``csr_reset``, ``read_error``, ``read_error_held``, ``write_error``,
       ``abort``, ``abort_late``, ``abort_held``, ``stop_reset``,
       ``reset_mid``, ``overflow``, ``error_abort``, ``overflow_abort``,
       ``queue_abort``, ``alpha_read_error``, ``alpha_abort``,
       ``alpha_reset``, ``il_read_error``, ``il_abort``, ``il_reset``,
       ``proxy_read_error``, ``proxy_write_error``, ``proxy_abort``,
       ``proxy_reset``
   * - Lane count and plane alignment
     - ``config_reg``, ``align_stride``, ``align_addr``,
       ``align_proxy_stride``
   * - Three-lane paths that the other tests miss
     - ``formats``, ``il_alpha``, ``proxy_checker_bp``, ``duty_short``
   * - Smallest fitting scale (known failures)
     - ``scale_smallest``, ``scale_smallest_422``, ``scale_smallest_sweep``
   * - Proxy tiles of 16 macroblocks
     - ``proxy_tiles_444``, the only test of the set outside ``ci``

``proxy_tiles_444`` codes a 512 x 128 4:4:4 12-bit testsrc2 picture with
the proxy. Each proxy line is 256 samples, two proxy tile lines of 128, so
rsl_proxy must close a tile after 16 macroblocks, in the middle of a
512-sample fetch tile. The write memory fails any proxy burst that holds
samples of two tile lines (see Proxy tests).

Every plane address and stride of the set is a multiple of 64 on the
three-lane build. The testbench derives them from the build's plane
alignment (64 at NUM_LANES = 3, 32 otherwise, the value that
``config_reg`` reads back from CONFIG), and only the ``lanes`` tests move a
plane or a stride off it. ``proxy_pages`` places each proxy plane at an
offset into a 4 KB page, rounded down to the build's plane alignment. The
other ``ci`` tests that set a stride of their own (``csr_invalid``,
``alpha_ignored``, ``alpha_invalid`` and ``proxy_invalid``) are not in the
set. Every ``ci`` test that codes a 4:4:4 frame is in it.

The ``lanes`` set also runs in the default build's ``ci`` set, where the
descriptors of finding 25 of the design review must be coded as before and
``config_reg`` reads the default build's CONFIG.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Case
     - Outcome on the three-lane build
   * - ``config_reg``
     - CONFIG after reset, after a write, in the first cycle after reset
       and while a frame runs
     - 0x00404003, and the value of the interface document on every other
       build
   * - ``align_stride``
     - Y_STRIDE and C_STRIDE of 32 on a 16 x 16 4:2:2 frame, C_STRIDE of
       160, ALPHA_STRIDE of 288
     - Code 5, no memory traffic, then a valid frame
   * - ``align_addr``
     - Y_ADDR, CR_ADDR (4:4:4) and ALPHA_ADDR 32 bytes past a 64-byte
       boundary
     - Code 5, no memory traffic, then a valid frame
   * - ``align_proxy_stride``
     - PROXY_Y_STRIDE of 160, PROXY_C_STRIDE of 96, PROXY_CR_ADDR 32 bytes
       past a 64-byte boundary
     - Code 5, no memory traffic, then a valid proxy frame

Cover points of the three-lane build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The points of the three-lane paths are in dv/tb/tb_lanes3_cover.sv, which
only the top-level testbench compiles, so only the top-level sets can hit
them. They are bound into rsl_dct_luma, rsl_sbuf_wr3 and rsl_sbuf_rd3, which
exist only at NUM_LANES = 3, and into rsl_fetch_walk under a generate block
that requires RD_DATA_W = 512. The default build's data therefore holds none
of them. ``make coverage`` lists the file among the test-plan cover files
only while ``TB_LANES_SETS`` names a set, and it fails on any point of a
listed file that no build's data holds, as well as on any point that was
never hit. The set ``lanes3`` must hit every one of them.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Point
     - Event
   * - ``c_lanes3_luma_pair``
     - The last column of luma block 2i+1 leaves DCT lane 0 and is paired
       with the held column of block 2i (4:4:4)
   * - ``c_lanes3_write_peak``
     - A slice buffer takes 16 pair writes in one cycle, 8 luma and 8 Cb/Cr
   * - ``c_lanes3_luma_wait``
     - A luma column waits in the skid for a Cb/Cr column bound for the same
       half of the same buffer
   * - ``c_lanes3_release``
     - A 4:4:4 buffer is released after both fill streams have finished it
   * - ``c_lanes3_padded_word``
     - A reader hands on a 24-coefficient word whose padding is marked, the
       last word of a slice's component
   * - ``c_lanes3_pad_one``, ``c_lanes3_pad_two``
     - The same with one quad and with two quads of padding
   * - ``c_lanes3_held_only``
     - A reader word is taken from the held row alone, with no row read
   * - ``c_lanes3_read_4k_split``
     - The second burst of a line that rsl_fetch split at a 4 KB page on the
       512-bit read bus
   * - ``c_lanes3_tile_line_split``
     - The same for a whole tile line of 16 beats (1,024 bytes)

The seven points from ``c_lanes3_write_peak`` to ``c_lanes3_held_only``
repeat the cover points of the three-lane fill and reader checkers
(dv/checkers/rsl_sbuf_wr3_chk.sv and dv/checkers/rsl_sbuf_rd3_chk.sv),
which ``make test-sbuf`` still hits in the unit testbench. The top-level
set reaches every one of them, so none is left to the unit testbench alone.

The ``lanes3`` testbench was rebuilt with these points and the set run with
two jobs (``make test-top-lanes3 TB_TEST_JOBS=2``). All 56 tests passed
bit-exact in 395 CPU-seconds, and every point was hit without a test added
to the set. Their data was merged by the steps of ``make coverage`` with
runs of the default build's ``ci`` set (121 of 121 passed),
``make test-fetch`` and ``make test-alpha`` (both passed), and
dv/coverage/coverage.py was given every test-plan cover file that
``make coverage`` lists. It passed with 167 of 167 cover points hit, 99.82%
of lines (4,873 of 4,882) and 98.67% of branches (1,930 of 1,956).
``make coverage`` itself was not run, because the other ten unit tests were
not run and it fails without their data. The 8-core CI run of commit
fdbf04e later ran it in full: 100% of lines (4,905 of 4,905), 99.75% of
branches (1,969 of 1,974) and 167 of 167 cover points.

.. list-table:: Hits in the set ``lanes3``
   :header-rows: 1
   :widths: 50 50

   * - Point
     - Hits
   * - ``c_lanes3_luma_pair``
     - 20,340
   * - ``c_lanes3_write_peak``
     - 154,558
   * - ``c_lanes3_luma_wait``
     - 152,537
   * - ``c_lanes3_release``
     - 1,381
   * - ``c_lanes3_padded_word``
     - 33,028
   * - ``c_lanes3_pad_one``
     - 13,832
   * - ``c_lanes3_pad_two``
     - 19,196
   * - ``c_lanes3_held_only``
     - 412,472
   * - ``c_lanes3_read_4k_split``
     - 5,194
   * - ``c_lanes3_tile_line_split``
     - 1,150

The testbench pads every plane stride by 0 to 2 units of 64 bytes and
places each plane at a random multiple of 64 bytes, so lines cross 4 KB
pages in most tests of the set. Whole tile lines of 16 beats are split in
``build_frames``, ``build_speed``, ``build_alpha``, ``build_interlaced``,
``build_proxy``, ``proxy_read_error`` and ``proxy_tiles_444``, each of which
codes a picture at least 512 samples wide.

Runs of the set
~~~~~~~~~~~~~~~

The ``lanes3`` testbench was built once and the set run once, one test at a
time, under ``nice -n 19`` beside the CI measurement run and other builds
(load average 11 to 14 on 2 cores). The set ran through
dv/tb/run_tests.sh with its tests in another order, ``proxy_tiles_444`` and
the tests never run on this build first. Figures are user and system time
from ``/usr/bin/time -v``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - CPU time
     - Result
   * - Build of ``lanes3`` with coverage (291 MB of C++ in 313 files)
     - 740 s (168 s of it Verilator), 1.9 GB peak, 94 minutes wall
     - no error, no warning
   * - Set ``lanes3``, 56 tests
     - 358 s, 6 minutes wall
     - 52 pass, 4 fail

``proxy_tiles_444`` passed (3 checks, 3.83 cycles per block on the small
frame). ``reset_mid``, ``alpha_reset``, ``il_reset`` and ``proxy_reset``
failed on the bound checker assertion ``a_format_idle`` of rsl_dct_chk,
which requires the chroma format to change only while lane 0 holds nothing
(cycles 12617, 17303, 15139 and 23215). Each test resets the block for one
cycle in a 4:4:4 frame. The reset clears the lanes and the format at the
same edge, but the assertion took lane 0's state from the reset cycle
itself, before that edge. The assertion now leaves out the cycle after a
reset, and the four tests pass bit-exact on the rebuilt three-lane
testbench (all their checks, 10 to 12 each). The whole set then passed, 56 of
56, on a clean clone of commit 652e3a1 (1,167 CPU-seconds and 10.8
minutes with two jobs, the model and the clips included).

Runs on the three-lane build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The set ``lanes_frames`` holds one 128 x 64 frame of each kind (4:4:4 and
4:2:2, progressive and interlaced, with alpha and with the proxy) and one
66 x 32 4:4:4 frame at slice width 1. You run it with
``make test-top TB_VARIANT=lanes3 TB_SET=lanes_frames``. Its frames are not
timed against a limit, because every limit is stated for an 8K frame.

These tests ran one at a time on the ``lanes3`` build of commit 2053d03,
each with the plusargs of the test list. Every frame of a passing test was bit-exact with
the reference model, index table included.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Tests
     - Checks
     - Outcome
   * - ``frame_444``, ``frame_444_sw1``, ``frame_422``, ``il_frame_444``,
       ``il_frame_422``, ``proxy_frame_444``, ``proxy_frame_422``
     - 3 each
     - pass
   * - ``alpha_frame_444``, ``alpha_frame_422``
     - 4 each
     - fail, frames bit-exact, cycles per colour block 11.89 and 16.73
       against 5.87 and 6.60. Since commit 5951e9c the test judges that
       figure only with ``+timed``. The whole set then passed, 9 of 9, on
       commit a0ebef6 (testbench built with ``TB_VARIANT_OPT=-O0``), with
       the same cycles as before
   * - ``config_reg``, ``align_stride``, ``align_addr``,
       ``align_proxy_stride``
     - 8, 9, 9, 9
     - pass
   * - ``clips_sw8``, ``clips_sw1``
     - 56, 38
     - pass
   * - ``alpha_clips_444_sw8``, ``_sw4``, ``_sw2``, ``_sw1``
     - 29, 11, 11, 20
     - pass
   * - ``il_clips_444_sw8``, ``_sw4``, ``_sw2``, ``_sw1``
     - 38, 20, 20, 38
     - pass
   * - ``proxy_clips_444_sw8``, ``_sw4``, ``_sw2``, ``_sw1``
     - 14, 8, 8, 14
     - pass
   * - ``alpha_clips_422_sw8``, ``il_clips_422_sw8``,
       ``proxy_clips_422_sw8``
     - 29, 56, 14
     - pass
   * - ``build_frames``, ``build_invalid``, ``build_abort``,
       ``build_read_error``, ``build_speed``, ``build_alpha``,
       ``build_interlaced``
     - 12, 7, 6, 6, 3, 14, 11
     - pass
   * - ``build_proxy``
     - 16
     - fail before commit ca17095: its page case placed proxy planes 32
       bytes off a 64-byte boundary, so the descriptor ended with code 5 as
       the three-lane build requires, and no tile line was split. The frames
       were bit-exact.

Not run on the three-lane build at that commit: the rest of the ``ci``
set and ``build_proxy`` after commit ca17095. Both have since passed on the
build (README, Three-lane build). The ``long`` set has not run there, and
the build's long runs are those of ``lanes3_long`` and ``lanes3_duty``.
The front test at 24 samples per clock has its own section below (Front
test on three lanes).

Small frames on the three-lane build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A picture narrower than a fetch tile is read in short bursts, one plane line
each, and the read master keeps at most 16 of them in flight. At a read
latency of 200 cycles such a frame reads about 16 bursts every 200 cycles,
whatever the beat width, so its time follows its burst count and not its
samples. A 128 x 64 plane line is 256 bytes (128 bytes for 4:2:2 chroma),
four beats of the 512-bit bus, and the alpha plane adds 16 bursts to every
macroblock row.

These frames ran by hand on the ``lanes3`` build of commit 121293e with the
plusargs of ``alpha_frame_444``, ``alpha_frame_422``, ``frame_444`` and
``frame_422``, at the read latency shown. The 1024 x 64 frames take
the same plusargs with ``+w=1024``. Cycles run from submit to result, and
the figure with alpha is per colour block. A probe bound to rsl_venc, which
is not part of the project, counted the transfers of each stream.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 14 14 20

   * - Frame
     - Read latency
     - Read bursts
     - Cycles
     - Cycles per block
     - Limit of an 8K frame
   * - 128 x 64 4:4:4, alpha
     - 200
     - 269
     - 4,565
     - 11.89
     - 4.8
   * - 128 x 64 4:4:4
     - 200
     - 204
     - 3,916
     - 10.20
     - 3.6
   * - 128 x 64 4:2:2, alpha
     - 200
     - 268
     - 4,283
     - 16.73
     - 6.6
   * - 128 x 64 4:2:2
     - 200
     - 196
     - 3,595
     - 14.04
     - 4.4
   * - 128 x 64 4:4:4, alpha
     - 20
     - 269
     - 2,212
     - 5.76
     - 4.8
   * - 128 x 64 4:4:4
     - 20
     - 204
     - 2,169
     - 5.65
     - 3.6
   * - 1024 x 64 4:4:4, alpha
     - 200
     - 638
     - 11,064
     - 3.60
     - 4.8
   * - 1024 x 64 4:2:2, alpha
     - 200
     - 478
     - 10,003
     - 4.88
     - 6.6

In the 128 x 64 4:4:4 frame with alpha the read master takes its 1,024 beats
over 3,363 cycles (0.30 a clock), and the DCT takes its last row 38 cycles
after the last beat. The coarse, fine and coding passes of the last group
then end about 280 cycles apart, and the frame ends 84 cycles after the
coding pass. Without alpha the last row comes 633 cycles earlier and the
passes take the same time. rsl_alpha takes each alpha line as the fetch
offers it, and the copy of the alpha words adds about 30 cycles after the
last group's chroma. At a latency of 20 cycles alpha costs 43 cycles. The
alpha path therefore holds no stage, and the small frame misses every limit
by its read latency, with or without alpha.

At 1024 x 64 the lines are 16-beat bursts. The 4:4:4 frame with alpha reads
its 8,192 beats in 9,164 cycles (0.89 a clock, with the 4 KB splits), so the
read bus is the bound, and its four macroblock rows already meet 4.8.

The default build reads the same 256-byte lines as bursts of 8 beats of 32
bytes, so the same burst count and latency bound apply to its 128 x 64
frames. Those frames were not run on the default build here.

Front test on three lanes
~~~~~~~~~~~~~~~~~~~~~~~~~

The front test (dv/front) connects rsl_fetch, rsl_dct and rsl_sbuf to the
read memory of the fetch unit test, at a read latency of 200 cycles with
every reader port of the slice buffers ready. It measures the samples per
clock that enter the DCT after the first macroblock row, and over the two
macroblock rows at the middle of a progressive frame or across the field
boundary of an interlaced one. ``make test-front`` runs the default build.
``make test-front-lanes3`` (or ``make test-front FRONT_LANES=3``) builds the
same testbench with NUM_LANES = 3 on all three units and a 512-bit read
memory, in the folder ``front-lanes3`` beside ``front`` in the build folder,
and runs it. Every plane address and stride is a multiple of 64 on that
build and of 32 on the default build.

Both builds run the same frames, and the interlaced ones must match the
progressive frame of the same picture. On the three-lane build every frame
without alpha is also held to its rate, after the first row and over the
two rows, and a figure below it fails the test. The rate is 24 samples per
clock in 4:4:4 and 16 in 4:2:2, where the build runs the two-lane schedule
and the interface document gives no figure of its own. Frames with alpha
are reported without a limit, because the limit of the alpha path is
stated in cycles per colour block of an 8K frame (4.8 on this build). The
default build's test holds no frame to a rate.

These figures come from commit 663bd50, which lets each three-lane reader
take its next buffer early (Slice buffers, section Ownership). The two
builds ran one after the other under ``nice -n 10`` with two make jobs,
beside other work (load average 7 to 15 on 8 cores). Before that commit the
4:4:4 frames gave 23.53 (23.58 and 23.61 with alpha), and every other
figure was the same.

.. list-table:: Samples per clock into the DCT after the first row, three-lane build
   :header-rows: 1
   :widths: 40 18 18 12 12

   * - Frame
     - After the first row
     - Over the two rows
     - Rate
     - Result
   * - 4:2:2 1024 x 64, slice widths 8 and 1, progressive and interlaced
     - 16.00
     - 16.00
     - 16
     - pass
   * - 4:2:2 512 x 96, slice width 2, progressive and interlaced
     - 16.00
     - 16.00
     - 16
     - pass
   * - 4:4:4 512 x 64, slice width 8, progressive and bottom field first
     - 23.64
     - 23.64
     - 24
     - fail
   * - 4:2:2 1024 x 64 with alpha, slice width 8, progressive and interlaced
     - 16.00
     - 16.00
     - none
     - reported
   * - 4:4:4 512 x 64 with alpha, slice width 8
     - 23.69
     - 23.72
     - none
     - reported

The three-lane run passes 28 of its 31 checks. The three that fail are the
4:4:4 rate checks of the progressive frame (it runs twice) and of the
interlaced frame, and each interlaced frame matches its progressive frame.
The default build passes 20 of 20 with 15.85 samples per clock in 4:2:2,
15.90 in 4:4:4, 10.67 and 12.00 with alpha, and its log is the same as
before the three-lane build was added, apart from two new lines per frame.

The early take of the readers is three-lane logic only, and
``formal/sbuf/sbuf_equiv.sh 8fd42b8`` proved the two-lane rsl_sbuf at
default parameters equal to the commit before it (abc pdr, unbounded). On
commit 663bd50 ``make test-sbuf`` passed all eight builds, the six tasks of
the sbuf proof passed (``sbuf_lanes3_mb1`` bounded at depth 26), mutant
rows m45 and m64 to m67 were killed again, and ``make test-top-lanes3``
passed 56 of 56.

In the 4:4:4 frame the 1,536 row beats after the first row take 3,119
cycles against 3,072 at 24 samples per clock. The testbench reports the
fetch, the DCT and the fill, and a probe build, which is not part of the
project, logged every take, last word and release of the readers and every
last column and release of the fill.

.. list-table:: 4:4:4, slice width 8, after the first row, three-lane build
   :header-rows: 1
   :widths: 25 75

   * - Stage
     - Behaviour
   * - Fetch
     - A row beat is offered in every cycle, so the read side never starves
       the DCT.
   * - DCT
     - Row beats are held for 1,583 cycles, 47 more than the one beat in two
       cycles that three lanes take. The extra cycles come from its Cb/Cr
       output, which the fill holds.
   * - Slice buffer fill
     - The Cb/Cr stream is held for 51 cycles and the luma stream for none.
       Every held cycle waits for the coding reader to release the buffer
       that the fill needs next, and none waits for the luma stream of the
       same group.
   * - Slice buffer readers
     - Each port gives 257 words per group of 8 macroblocks, 86 luma and 171
       chroma words of which the last of each component is padded, and is
       idle for 3 cycles per group.

The fill is therefore the first stage that stalls, and the fetch and the
DCT wait only behind it. With four buffers the fill of group g+4 waits for
the coding of group g, so every buffer goes round the ring of the four
stages without a spare, and the front runs at a quarter of the ring's
period. The ring takes 1,040 cycles, 260 per group against 256 at the fill,
which gives 24 x 256 / 260 = 23.63.

.. list-table:: One buffer round the ring, 4:4:4, slice width 8, three-lane build
   :header-rows: 1
   :widths: 60 20 20

   * - Cycles
     - Now
     - Before commit 663bd50
   * - Cb/Cr columns taken by the fill
     - 256
     - 256
   * - Luma columns written after the last Cb/Cr column
     - 8
     - 8
   * - Write pipeline of the fill up to the release
     - 4
     - 4
   * - Words read by each reader (3 x 257)
     - 771
     - 771
   * - Readers taking a buffer after the grant (rsl_sbuf_rd3 loads its scan
       generator in the take cycle and issues one cycle later)
     - 0
     - 3
   * - Last request of a reader, which releases the buffer before the next
       stage sees it as its own
     - 1
     - 3
   * - Ring period
     - 1,040
     - 1,045

The luma cycles come from the half mapping. The last luma block pair and
the last Cb/Cr block pair of a group both go to half 1, and the DCT gives
both in the same 8 cycles, so the luma columns wait in the skid while the
Cb/Cr columns write that half. The readers now take a buffer in the cycle
that the fill releases it, or in the cycle that the reader ahead issues its
last word, one cycle before that reader releases it. The remaining request
cycle is that of the coding reader, because the fill may take a column only
once it owns the buffer. Without the luma, pipeline and request cycles each
reader would still take 257 cycles per group, so at slice width 8 the front
cannot run faster than 24 x 256 / 257 = 23.91.

The same probe gave 23.64 on a 2048 x 64 frame at slice width 8 and 23.02
on the 512 x 64 frame at slice width 1, whose 33 words per slice take 33
cycles against 32 (23.53 and 22.91 before commit 663bd50). On two lanes the
fill takes a beat whenever its buffer is granted, so the default build's
held cycles are the same wait, about 2.5 cycles per group (30 cycles over
12 groups of 4:4:4, 60 over 24 groups of 4:2:2). In 4:2:2 on three lanes
the readers take 12 pairs per clock against 8 at the fill, so the front
holds 16.00.

.. list-table:: Cost of the front test
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - CPU time
     - Wall time
     - Peak memory
   * - Build of the default testbench
     - 35.6 s
     - 28 s
     - 366 MB
   * - Run of the default testbench
     - 14.2 s
     - 15 s
     - 13 MB
   * - Build of the three-lane testbench
     - 48.3 s
     - 37 s
     - 457 MB
   * - Run of the three-lane testbench
     - 20.6 s
     - 21 s
     - 13 MB

``make test`` does not run the three-lane front test. Its 69 CPU-seconds
would fit the CI time beside the 1,098 of the ``lanes3`` set, but the test
fails its 4:4:4 rate checks (Known issues). Its coverage file stays in
``front-lanes3``, which ``make coverage`` does not read.

Unit testbenches
~~~~~~~~~~~~~~~~

These unit testbenches run at both lane counts in ``make test``: the DCT
(``make test-dct``, 24 samples per clock into the lanes in 4:4:4), the
register block (``make test-csr``, CONFIG and the alignment rule), the
token path and the counter's quantizer stages (dv/rcount), the quantizer
and the coder (``make test-ent``), the slice buffers at 12 pairs per clock
(``make test-sbuf``), the fetch at 256 and 512 bits (``make test-fetch``)
and rsl_proxy with triple 4:4:4 beats (``make test-proxy``, fed by a
stand-in for the three-lane fetch). The front test runs at three lanes by
hand only (see Front test on three lanes). These proofs have a task at the
three-lane size: ``chain_lanes24``, ``fetch_rd_lanes3_outstanding4``,
``sbuf_lanes3_mb1`` (bounded), ``csr_check_alpha64`` and
``pwr_regions27``, with their cover tasks. rsl_pack_wr takes no lane count
and keeps its 256-bit bus on the three-lane build, so its proofs at
AXI_DATA_W = 256 hold for that build.

rsl_qsearch has no lane parameter, and its testbench (``make
test-qsearch``) measures the slice rate that its decision loop sustains. The
testbench shortens the counter pass from 32 cycles to 8 with size records
back to back, and each frame must still give every scale and slice record
of the model. The results below assume the testbench's counter latency of
16 cycles.

.. list-table:: Scale search slice rate
   :header-rows: 1

   * - Counters
     - Shortest pass without a wait
     - Wait at a 21-cycle pass
   * - 8
     - 24 cycles
     - 1.5 cycles per slice
   * - 4
     - 12 cycles per round (24 per slice)
     - none

Below the shortest pass the fine bank waits for its scales, and no decision
is lost. With eight counters every cycle taken off the pass below 24 adds
half a cycle of wait per slice, because the scales of slice j follow the
fine sizes of slice j-2.

Two-lane equivalence
~~~~~~~~~~~~~~~~~~~~

At NUM_LANES = 2 every unit that the three-lane work changed must be the
logic that was signed off before it. Commit 1069bbd is the last before any
unit took the lane count, and a unit is compared with its RTL there unless
a change that has nothing to do with lanes came in first. rsl_csr is
compared with commit a3393a8, which already holds the split of the register
block into its register file, queue, frame and result modules and is the
last commit before the block took the lane count. rsl_rcount is compared
with commit 19870c1, whose bank differs from 1069bbd only in tying the new
padding input of each counter to zero.

These files under rtl/ changed after 1069bbd. rsl_venc.f changed with the
new modules, and lint_waivers.vlt moved one waiver of rsl_csr to
rsl_csr_regs.v with the line it covers.

.. list-table::
   :header-rows: 1
   :widths: 18 42 14 26

   * - Unit
     - Files
     - Commits
     - Change
   * - rsl_csr
     - rsl_csr.v, rsl_csr_regs.v, rsl_csr_queue.v, rsl_csr_frame.v,
       rsl_csr_result.v
     - 452005f
     - split into modules, no lane count
   * - rsl_csr
     - rsl_csr.v, rsl_csr_regs.v, rsl_csr_frame.v, rsl_csr_check.v,
       rsl_defs.vh (three CONFIG field positions)
     - a2b7ae3
     - CONFIG and the 64-byte plane rule
   * - rsl_dct
     - rsl_dct.v, rsl_dct_feed.v, rsl_dct_luma.v
     - 38dc27c, 60bbb99
     - three lanes
   * - rsl_sbuf
     - rsl_sbuf.v, and the three-lane modules rsl_sbuf_lane.v,
       rsl_sbuf_wr3.v, rsl_sbuf_bank3.v, rsl_sbuf_rd3.v, rsl_scan_word.v,
       rsl_scan_odd_bank.v and rsl_scan_odd_row.v
     - 8ed751f, a28c4d4, fdcb807, 8f0047d
     - three lanes
   * - rsl_fetch
     - rsl_fetch.v, rsl_fetch_alpha.v, rsl_fetch_fmt.v, rsl_fetch_rd.v,
       rsl_fetch_ring.v, rsl_fetch_seq.v, rsl_fetch_walk.v
     - b717b7d
     - three lanes
   * - rsl_proxy
     - rsl_proxy.v
     - 5753693
     - three lanes
   * - Token path
     - rsl_tokenize.v, rsl_chain.v, rsl_qpre.v, rsl_qmul.v,
       rsl_rcount_counter.v
     - 58f7f14, 1367b16, 5205045, ddbb8a3
     - three lanes
   * - rsl_rcount
     - rsl_rcount.v
     - ddbb8a3, 2b61898
     - three lanes
   * - rsl_quant
     - rsl_quant.v
     - 1bf5466
     - three lanes
   * - rsl_ent
     - rsl_ent.v, rsl_ent_pack.v, rsl_ent_word.v
     - 58f7f14, cb7f804, 0a6d8de
     - three lanes (0a6d8de renames a register)
   * - rsl_pack
     - rsl_pack_wr.v
     - b8a96b8
     - burst length, bank depth and proxy burst queue depth made
       parameters for the write master proof, the shipped values as
       defaults
   * - rsl_pwr
     - rsl_pwr.v
     - 0eff355
     - elaboration check of the region count, no logic
   * - rsl_venc
     - rsl_venc.v
     - 2db03a9, a2b7ae3, 5d1d9ea, 3537c07, 2053d03
     - three-lane wiring

Most units are proved by formal/equiv/lanes.sh, which takes a build folder
and a list of units, for example ``formal/equiv/lanes.sh build rsl_csr``.
With no units it runs all of its own. Set ``EQUIV_JOBS`` to the number of
eqy jobs (2 by default). The script is not part of ``make ci``.

For an eqy unit both copies are flattened with their sub-modules at default
parameters and with the open clock gate of the proofs. Every partition must
be proved by temporal induction of depth 5 (the ``sat`` strategy) or by
SymbiYosys to the same depth. Where a module has gained ``s_pad``, the
script adds the same port, unused, to the old copy, so the proof holds for
every value of it. rsl_csr gained CONFIG at 0x030, which reads 0x00202002
on every two-lane build, and the script gives its copy of the old register
file the same read. The proof then covers every other address and all of
the logic behind them.

Where eqy did not decide a unit, the script proves only the unit's own
logic, with Yosys ``equiv_make``, ``equiv_simple -seq 5`` and
``equiv_induct -seq 5``, and every sub-module is a black box. A black box
instance is merged with its old one only if name, type, parameters and
connected ports match. Otherwise the outputs of the two stay apart and the
proof fails. ``equiv_induct`` cannot model a black box, so every cell must
be proved by ``equiv_simple``, and a cell left over ends the run with an
error. Each changed sub-module is proved on its own. The sub-modules of
rsl_proxy are the same text as at 1069bbd, which the script checks.

The new rsl_venc passes NUM_LANES to nine units and RD_DATA_W to rsl_csr
and rsl_fetch. The script writes these overrides into the old top level
with their two-lane values (2 and 256), and each equals the unit's
default, at which the unit was proved. The luma stream between rsl_dct and
rsl_sbuf and the DCT's ``cfg_chroma444`` are taken out of the new top
level. Before that, the script checks on each module alone that at two
lanes rsl_dct drives its luma outputs with zeros and reads neither
``cfg_chroma444`` nor ``m_luma_ready``, and that rsl_sbuf drives
``s_luma_ready`` low and reads no other luma port.

The runs with one job shared the two cores with a CI run, at a load
average of about 11, so their times are long.

.. list-table:: Two-lane equivalence of each changed unit
   :header-rows: 1
   :widths: 28 36 18 18

   * - Unit
     - Run
     - Size, time
     - Result
   * - rsl_tokenize, rsl_chain, rsl_qpre, rsl_qmul, rsl_rcount_counter
     - lanes.sh, eqy against 1069bbd, two jobs
     - 792, 2,171, 762, 360 and 9,366 partitions, 52, 378, 127, 40 and
       910 s
     - equal
   * - rsl_rcount
     - lanes.sh, own logic against 19870c1, rsl_qpre,
       rsl_rcount_counter and rsl_clkgate as black boxes
     - 4,761 cells, 8 s
     - equal
   * - rsl_quant (with rsl_qpre, rsl_qmul and their tables)
     - lanes.sh, eqy against 1069bbd, one job
     - 512 partitions, 1,519 s
     - equal
   * - rsl_pwr
     - lanes.sh, eqy against 1069bbd, one job
     - 137 partitions, 107 s
     - equal
   * - rsl_pack_wr (rsl_pack is unchanged)
     - lanes.sh, eqy against 1069bbd, one job
     - 324 partitions, 342 s
     - equal
   * - rsl_csr
     - lanes.sh, eqy against a3393a8 with the CONFIG read, one job
     - 601 partitions, 2,869 s
     - equal
   * - rsl_proxy
     - lanes.sh, own logic against 1069bbd, its four sub-modules as
       black boxes
     - 2,450 cells, 2 s
     - equal
   * - rsl_venc
     - lanes.sh, luma check, then own logic against 1069bbd with its
       twelve units as black boxes
     - 6,690 cells, 6 s
     - equal
   * - rsl_dct
     - ``make equiv-dct``, eqy against 1069bbd, at commit 4a33a76
     - 629 partitions
     - equal
   * - rsl_ent (with rsl_tokenize, rsl_chain and rsl_code)
     - ``make equiv-ent``, eqy against 1069bbd, at commit 0a6d8de
     - 2,284 partitions
     - equal
   * - rsl_fetch
     - ``make equiv-fetch``, eqy against 1069bbd, at commit 9f1bf35
     - 901 partitions
     - equal
   * - rsl_sbuf
     - formal/sbuf/sbuf_equiv.sh at commit 4870ef9, sub-modules the same
       text, miter of the two top modules by abc pdr
     - not recorded
     - equal
   * - rsl_csr split (452005f against 1069bbd)
     - Yosys ``equiv_simple`` and ``equiv_induct`` of both designs
       flattened, by a script that is not committed
     - 14,298 bits
     - equal

The eqy runs of ``make equiv-dct``, ``make equiv-ent``, ``make equiv-fetch``
and formal/sbuf/sbuf_equiv.sh were made when each was committed. The files
of those units have not changed since, except rsl_sbuf_wr3.v, which the
two-lane build does not instantiate. They were not run again on this tree.
rsl_quant was proved by ``make equiv-ent`` with an older rsl_qpre, so
lanes.sh proves it again.

Faults were planted in a copy of the tree to show that the new checks fail
on them. No fault was planted in the CONFIG edit of the rsl_csr copy,
because one eqy run of rsl_csr takes about 48 minutes here.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 50 20 30

   * - Fault
     - Unit run
     - Result
   * - ``~dct_active[0]`` in place of ``~|dct_active`` in ``units_idle``
       of rsl_venc
     - rsl_venc
     - fail, 1 cell unproven
   * - ``.NUM_LANES(3)`` on the rsl_quant instance of rsl_venc
     - rsl_venc
     - fail, the instance is not merged
   * - rsl_sbuf takes ``s_luma_valid`` into ``active`` on two lanes
     - rsl_venc
     - fail, the luma check finds a reader
   * - ``plane_busy[0]`` in place of ``|plane_busy`` in ``busy`` of
       rsl_proxy
     - rsl_proxy
     - fail, 1 cell unproven

A unit that eqy cannot decide must be laid out again on the default build.
eqy did not decide rsl_proxy, rsl_sbuf or the flattened rsl_rcount, and
was not tried on rsl_venc. Each is shown equal by the other methods above.
Known issues (Units not decided by eqy) says which of their layouts pass on
the current constraints.

Long runs
~~~~~~~~~

``make test-top-long`` will run the rows below, the first seven on the
three-lane build. None of them has run there. A test marked not built yet
does not exist, and its name is the planned one. Each 8K frame is
8192 x 4320, with a read latency of 200 cycles and 10% random write
backpressure.

.. list-table::
   :header-rows: 1
   :widths: 44 26 30

   * - Frame
     - Limit
     - Test
   * - testsrc2 4:4:4 12-bit at the middle rate, slice widths 8 and 1
     - at most 3.6 cycles per 8 x 8 block
     - ``perf_8k_444_sw8``, ``perf_8k_444_sw1`` (not built yet)
   * - The same frame at the high rate
     - reported, no limit
     - ``perf_8k_444_high`` (not built yet)
   * - testsrc2 4:2:2 10-bit, slice widths 8 and 1
     - at most 4.4 cycles per 8 x 8 block
     - ``perf_8k_sw8``, ``perf_8k_sw1`` on the three-lane build
   * - 4:4:4 12-bit with alpha, slice widths 8 and 1
     - at most 4.8 cycles per 8 x 8 colour block
     - ``perf_8k_alpha_444_sw8``, ``perf_8k_alpha_444_sw1`` on the
       three-lane build
   * - 4:4:4 12-bit with the proxy, slice widths 8 and 1
     - at most 3.6 cycles per 8 x 8 block over both frames
     - ``perf_8k_proxy_444_sw8``, ``perf_8k_proxy_444_sw1`` (not built
       yet)
   * - 3840 x 2160 4:2:2 10-bit at 60 frames per second
     - clock-enable duty at most 35%
     - ``duty_4k`` on the three-lane build
   * - 3840 x 2160 4:4:4 12-bit at 60 frames per second
     - clock-enable duty at most 35%
     - ``duty_4k_444`` (not built yet)
   * - The ``perf_8k`` set on the default build, with the three-lane RTL
     - no frame takes more cycles than on the RTL before it (README,
       Measured results)
     - ``perf_8k_sw8``, ``perf_8k_sw1``, ``perf_8k_il_sw8``,
       ``perf_8k_il_sw1``

The high-rate 4:4:4 frame has no limit of its own because rsl_ent packs at
most one 256-bit word per clock. Clocks whose 24 tokens average more than
10.7 bits stall it, so its figure is reported rather than judged. The 4.8
limit with alpha is 3.6 scaled by 16/12, the rule of the alpha limits. The
duty of the three-lane build needs the flop count of the third lane's clock
region, so ``make region-flops`` must also run for that build.

Three-lane register tests
-------------------------

``make test-csr`` builds the register testbench twice, at the default
parameters and at NUM_LANES = 3 with RD_DATA_W = 512, and runs its whole
test list on both. ``CSR_BUILDS=default`` or ``CSR_BUILDS=lanes3`` selects
one build. The mutant rows of rsl_csr and m30 run against the default build
(``test-csr CSR_BUILDS=default``). The testbench takes the plane alignment
of the build from the interface document (32 bytes on two lanes, 64 on
three) and uses it in the descriptors that it builds and in its model of the
descriptor check, so the tests of the default build run on the three-lane
build with 64-byte planes.

The tests call ``axil_write`` and ``axil_read`` over two hundred times,
from tasks that are called many times again. These two tasks only hand the
access to one process per channel, which runs the handshake and its random
delays and signals the end, for the same reason as in the fetch testbench:
with the whole handshake copied into every call, one build held 105 MB of
C++. A caller that ``disable fork`` ends while its access runs leaves the
access to finish, and the next access waits for it.

The plane alignment test first reads CONFIG, writes it and reads it again.
It then submits descriptors that are valid except for one field 32 bytes
off a 64-byte boundary: Y_STRIDE, C_STRIDE, Y_ADDR, CB_ADDR, CR_ADDR,
ALPHA_STRIDE and ALPHA_ADDR with the alpha bit set, PROXY_Y_STRIDE,
PROXY_C_STRIDE and PROXY_Y_ADDR with the proxy bit set, and
PROXY_ALPHA_ADDR with both bits set. On the three-lane build each ends with
code 5 and starts no frame, and on the default build each runs as a frame
(both passes for a proxy descriptor). Five descriptors run as frames on
both builds: OUT_ADDR and INDEX_ADDR 32 bytes off, PROXY_OUT_ADDR and
PROXY_INDEX_ADDR 32 bytes off, the alpha fields off with the alpha bit
clear, the proxy fields off with the proxy bit clear, and PROXY_ALPHA_ADDR
off with the alpha bit clear.

The bound checker of rsl_csr asserts at every frame start that the plane
addresses and strides of the frame are multiples of the build's plane
alignment, and so are the proxy planes at the start of a main pass with the
proxy (``a_plane_align``). ``csr_check_alpha64`` repeats the alpha proof at
the 64-byte alignment.

At NUM_LANES = 2, rsl_csr is proved equal to the RTL before the three-lane
check with the CONFIG read added to it (Two-lane equivalence).

Token path at 24 lanes
----------------------

The quantizer lanes (rsl_qpre, rsl_qmul), the tokenizer (rsl_tokenize), the
adaptation chains (rsl_chain) and the counter (rsl_rcount_counter) take
``NUM_LANES``, 2 by default, and handle 16 or 24 coefficients a clock.
rsl_code codes one token and has no lane count. On three lanes rsl_qpre
takes 12 pairs and their raster indices, and the counter sums 24 code
lengths in the same stage as 16 before. The chain's prefix has five levels.
Levels 0 and 1 are resolved in its first stage and levels 2 to 4 in the
second, because each level is one 8:1 select of 3 bits, so every latency
stays as it was (3 cycles of ce for rsl_qpre, 2 for rsl_qmul and
rsl_tokenize, 3 for rsl_chain and 11 for the counter).

The last word of a component on three lanes can end in 8 or 16 padded
lanes. The tokenizer and the counter take their count of padded 8-lane
groups on ``s_pad`` (0, 1 or 2), beside ``s_last``. A padded lane gives no
token and neither extends nor ends a run, and the component's end run is
placed on the last lane that holds a coefficient (lane 23, 15 or 7). On two
lanes ``s_pad`` must be 0, and no logic reads it. The bound checker of the
tokenizer asserts both rules and that no token lands in a padded lane.

``make test-rcount`` runs two testbenches at 16 and at 24 lanes besides the
counter bank and code tests. tb_rsl_qlane drives rsl_qpre and rsl_qmul and
checks every weighted magnitude and level against the quantizer rule of the
bitstream format (section Quantizer). tb_rsl_token drives rsl_tokenize,
rsl_chain, one rsl_code per lane and one rsl_rcount_counter with the same
levels. It checks every lane's token and states at the chain's output,
every lane's code length and code bits, and the counter's luma and chroma
bytes of every slice, all against its own model of the code families and
the adaptation rule (sections Code families and Adaptation of the bitstream
format). The model's bit count of every component is checked against the
reference model's coder as well. The counter takes each level L as a
weighted magnitude of ``16 * |L|`` with RS(s) = 65536, which the quantizer rule
maps back to L. In both testbenches ce is low in about one cycle of eight,
and beats come with random gaps.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - Checkerboards
     - Every block a full-range 12-bit checkerboard of 1, 2, 4 or 8 sample
       squares in either phase, transformed and quantized at scale 1 with
       unit weights, slices of 1 to 8 macroblocks in 4:2:2 and 4:4:4
   * - Runs across words
     - Nonzero levels on both sides of every word boundary, levels 3 words
       and 5 lanes apart, one nonzero level per word, and a component
       with only its first and its last but one AC level set
   * - Padding
     - Every component size of 4:2:2 and 4:4:4 slices of 1 to 8
       macroblocks, random levels in every padded lane
   * - All-zero words
     - All-zero components, and components whose AC levels are all zero
   * - Random
     - 400 slices of random size, density and magnitude, levels of 16383
       included
   * - Flush
     - A flush after 5 words of a component, then a whole slice
   * - Quantizer
     - 4 beats at every scale with each of four matrix kinds, the range
       edges -16384 and 16383 at scales 1 and 64, and 4,000 random beats

.. list-table:: Results of ``make test-rcount``
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - 16 lanes
     - 24 lanes
   * - Beats, components, slices checked
     - 85,141, 962, 481
     - 61,417, 962, 481
   * - DC, AC and end-run tokens
     - 21,300, 617,366, 476
     - 22,916, 656,103, 505
   * - DC, token and end-run escapes
     - 213, 6,351, 52
     - 219, 7,743, 49
   * - Last words with 0, 8 and 16 padded lanes
     - 962, 0, 0
     - 266, 356, 340
   * - Quantizer beats checked, levels clamped
     - 5,088, 43
     - 5,088, 72
   * - Failures
     - 0
     - 0

At ``NUM_LANES = 2`` each of these modules is proved equal to its RTL
before the lane count (Two-lane equivalence, above). A copy whose bank drove
the counters' padding input with 1 fails that check (8 unproven cells).

Fetch tests
-----------

``make test-fetch`` runs the fetch testbench on four builds: the default
build, MAX_SLICE_MB = 1, AXI_DATA_W = 128 and NUM_LANES = 3, whose read
master is 512 bits wide. The testbench models the three planes and the alpha
plane in memory and builds every row beat, alpha line, tag, place and burst
it expects from the bitstream format's sample order, never from the design.
It checks each beat sample for sample, each burst's address and length, and
that every beat holding picture samples is read exactly once. The memory
gives random latency and random R and AR gaps, and the sink random
backpressure.

On the three-lane build every plane address and stride in the tests is a
multiple of 64 bytes, which rsl_csr checks. A 4:4:4 row beat holds the luma,
Cb and Cr lines of one macroblock line in slots 0, 1 and 2, under the tag and
place of the luma line. Every other beat holds one line in slot 0, with slots
1 and 2 zero. The place fields describe proxy tiles of at most 256 samples
(16 macroblocks of a plane, 32 in 4:2:2 chroma), half a fetch tile at 512
bits, so rsl_proxy sees the same places on both read widths.

The test list calls the run tasks (``run_frame``, ``run_read_error``,
``run_abort``, ``run_reset``, ``run_field_rate`` and ``run_alpha_stall``)
over a hundred times. Each of them only hands its arguments to one process
of the testbench, which runs the task's body and signals its end, so the
frames run one at a time with the same cycles and random draws as when the
list called the bodies directly. The run is the same either way, line for
line. The reason is the build: Verilator copies a task's body, with every
task it calls, into each call, and the direct calls made 210 MB of C++ and
about 390 s of Verilator conversion per build.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Builds
   * - Shapes from 17 x 16 to 8192 wide, odd widths and heights that
       replicate the edge of every plane, both formats and depths, every
       slice width the build allows
     - all four
   * - Tile lines across 4 KB pages, and a stride one beat over 4 KB that
       puts the split at every beat of a tile line, in both formats, with
       alpha and in fields
     - all four
   * - SLVERR and DECERR on luma and alpha bursts, in the first and in the
       second field, flush with an address held, reset with bursts in flight
       and a frame started in the first cycle after reset
     - all four
   * - Interlaced frames in both field orders, alpha in fields, rate across
       the field boundary against the same picture progressive
     - all four
   * - Random shapes, strides, addresses, latency and throttling
     - all four
   * - 4:4:4 with a sink that takes a beat every other cycle, as the three DCT
       lanes do, progressive, in fields, with alpha, and 8192 wide with every
       fourth tile line split at 4 KB
     - NUM_LANES = 3

The three-lane build must give one 4:4:4 beat every other cycle once the
first macroblock row is out, with a 200-cycle read latency. The figures
below come from ``make test-fetch`` on the NUM_LANES = 3 build, with no
throttling but that of the sink. Bus use counts the 512-bit beats over the
cycles from frame start to the last row beat, start-up included.

.. list-table::
   :header-rows: 1
   :widths: 40 22 20 18

   * - Case
     - Row beats per clock after the first macroblock row
     - Target
     - Read bus busy
   * - paced 4:4:4, 1024 x 64
     - 0.500
     - 0.5
     - 67.0%
   * - paced 4:4:4 with alpha, 1024 x 64
     - 0.500
     - 0.5
     - 89.4%
   * - paced 4:4:4, 8192 x 48, one tile line in four split at 4 KB
     - 0.500
     - 0.5
     - 73.5%
   * - unthrottled 4:4:4, 512 x 64
     - 0.750
     - none
     - 81.0%
   * - unthrottled 4:2:2, 1024 x 64
     - 1.000
     - none
     - 44.8%

A 4:4:4 beat needs 1.5 bus beats, so the read bus limits an unthrottled
4:4:4 frame to 0.667 beats per clock. The 0.750 of the small frame comes
from tiles already in the ring when the last row starts. The cover point
``c_read_4k_split_512`` of dv/fetch/tb_fetch_cover.sv counts a tile line
split at a 4 KB page on the 512-bit bus. At the top level the three-lane
build counts the same event in ``c_lanes3_read_4k_split``, and
``c_lanes3_tile_line_split`` counts it for whole tile lines of 16 beats
(see Cover points of the three-lane build).

At its default parameters rsl_fetch must stay the two-lane logic that it was
before NUM_LANES. ``make equiv-fetch`` takes that RTL from git (revision
1069bbd, which you can change with ``FETCH_EQUIV_REV``) and proves the two
equivalent with eqy, with the configuration dv/fetch/rsl_fetch_equiv.eqy.
Both copies are flattened with the open clock gate of the proofs, every ring
macro is cut out, so that its read data is a free input of both copies and
its address and enables are compared, and the ports and every register are
paired by name. The macros' write data is the beat register in both copies,
which is compared in its place. On this tree all 901 partitions were proved by the ``sat``
strategy (temporal induction to at most 5 steps), in 8 minutes with two jobs
under a load average of about 17 and in 20 minutes under one of about 20. The clock gate itself is not in the proof, but it and its enable are
the same in both copies.

Formal proofs
-------------

The proofs cover what simulation misses most easily: ordering, exclusive
ownership, beats or results lost or duplicated, and progress within a
stated bound. Each proof is a SymbiYosys task under ``formal/<proof>/``. Its
wrapper instantiates the unit at a small size, constrains the unit's
neighbours with assumptions and states every property as an immediate
assertion or as a clocked ``assert property`` of one expression, which is
what SymbiYosys accepts. The same properties are written as concurrent SVA
in the unit's bound checker under ``dv/checkers/``, so they also run in
Verilator in the unit tests and at the top level.

You run every proof with ``make formal``, or a few with
``make formal FORMAL_PROOFS="fifo csr"``. A word of ``FORMAL_PROOFS`` names
a proof, which runs all of its tasks, or a single task such as
``csr_progress_cover``. ``FORMAL_JOBS`` tasks run at a
time (the number of CPUs by default), and each task has a wall-clock limit
of ``FORMAL_TIMEOUT`` seconds (300 by default). A task that fails, hits its
limit, ends undecided or gives no result fails ``make formal``. Each result
line names the engine, the depth of a bounded task and the run time.

An unbounded proof (k-induction with smtbmc, or abc pdr) holds in every
reachable state. A k-induction proof needs lemmas on the unit's internal
state, which the wrapper asserts as well, so they are proved too. A bounded
(bmc) task only shows that no failure occurs within its depth after reset.
Every proof has a cover task that reaches the named events, to show that
the assumptions leave the interesting cases reachable.

A proof whose induction step is too large for one task is split into
tasks that share one wrapper. Each task asserts one group of the
assertions and assumes all the others one cycle late (``chformal -delay 1``
and ``chformal -assert2assume`` in its script). When every group holds at a
cycle provided that all assertions held at the cycles before it, all of
them hold at every cycle, so the tasks are one proof and it stands only
when every one of them passes. The groups together must name every
assertion of the wrapper exactly once. Such tasks set ``assume_early
off``, because that option moves the late assumptions back into the same
cycle, and the argument would then be circular. The proof-size tasks of
``pack_wr_order`` are split in this way.

The proof size of rsl_pack_wr is set through its parameters BURST_LEN,
HALF_DEPTH and PROXY_BURSTS, which default to the shipped 16, 16 and 4.
At those defaults Yosys gives, after ``prep`` at both bus widths, the same
netlist as for the module in which the three were local parameters.

.. list-table::
   :header-rows: 1
   :widths: 12 38 14 12 24

   * - Task
     - Proves
     - Engine, depth
     - Time
     - Left out
   * - ``fifo_depth2``, ``fifo_depth3``
     - rsl_fifo keeps order, loses and duplicates no word, reports its level
       and flags, and holds a stalled output. With the consumer ready within
       3 cycles of a word being offered, a producer's offer is taken within
       4 cycles.
     - abc pdr, unbounded
     - 2 s, 5 s
     - Depths 2 and 3, 4-bit words
   * - ``skid_width4``
     - rsl_skid, the same properties as the FIFO at its capacity of two.
     - abc pdr, unbounded
     - 3 s
     - 4-bit words
   * - ``pack_wr_axi256``, ``pack_wr_axi128``
     - The pack write master: W beats follow their AW in order with WLAST
       on the last, bursts stay within 16 beats and one 4 KB page, AW and W
       are held until accepted, a flush sends the remaining beats with
       WSTRB zero and starts no burst, a waiting burst gets a W beat by the
       second cycle, and quiet means nothing outstanding.
     - smtbmc boolector, k-induction depth 2
     - 12 s, 12 s
     - A write slave with at most 16 bursts outstanding
   * - ``pack_wr_order_axi256``, ``pack_wr_order_axi128``
     - The write master with both sources: every accepted address gets
       exactly its beats, in order, with the source, address and strobes
       of each beat, no address is issued before all its beats are held,
       every B response is counted, an error response raises the write
       error, and a bitstream burst waits behind at most one proxy burst.
     - smtbmc boolector, bounded, depth 10
     - 29 s, 23 s
     - Depth 10, so a whole 16-beat data burst appears only in the cover
       trace (see the known issues)
   * - ``pack_wr_order_small256_*``, ``pack_wr_order_small128_*``
     - The properties of ``pack_wr_order_axi256`` and
       ``pack_wr_order_axi128`` in every reachable state, at the proof
       size. Lemmas tie every beat held in the four beat banks and the two
       single-write queues, every burst in the proxy burst queue, the AW
       stage and the order queue to the source counters and to the bursts
       accepted on AW. Each bus width has twelve tasks, one per group of
       assertions (``core``, ``queue``, ``stores``, ``data``, ``spans``,
       ``single``, ``queued0``, ``queued1``, ``slots01``, ``slots23``,
       ``slots45`` and ``slots69``).
     - smtbmc bitwuzla, k-induction depth 2, split
     - 15 to 44 s of CPU each
     - BURST_LEN = 4, HALF_DEPTH = 4 and PROXY_BURSTS = 2 (4-beat bursts,
       banks of 4 beats, 2 proxy bursts queued), every other part as
       shipped. Addresses in one 64 KB window, a write slave with at most
       16 bursts outstanding
   * - ``pwr_regions19``, ``pwr_regions25``, ``pwr_regions26``,
       ``pwr_regions27``
     - Every clock enable of rsl_pwr is on during reset, flush and activity
       and off after 64 idle cycles, and a counter select past the last
       region reads zero.
     - abc pdr, unbounded
     - 47 s, 45 s, 60 s, 65 s
     - 26 regions is the default build and 27 the three-lane build with
       eight counters, 19 the three-lane build with four
   * - ``chain_lanes16``, ``chain_lanes24``
     - The adaptation chain of 16 or 24 lanes gives every token the state of
       the rule applied in order, and restarts at each component.
     - smtbmc bitwuzla, k-induction depth 2
     - 641 s, 809 s
     - Their limit is four times FORMAL_TIMEOUT
   * - ``fetch_rd_outstanding4``
     - The fetch read path of the four planes (luma, Cb, Cr and alpha)
       writes every R beat into the tile ring exactly once, one cycle after
       it is taken and with its own data. The beats of each burst land on
       the burst's plane, slot, line and beats in order, bursts in issue
       order, the tile's filled flag comes with the last beat of its last
       burst, and ARADDR and ARLEN are held until accepted. One plane is
       granted at a time, only a plane that asks, and the grant goes to the
       tile needed first, the lower plane on a tie.
     - smtbmc bitwuzla, k-induction depth 2
     - 52 s
     - The walker issues at most 4 bursts at a time (the tracker holds 16),
       8-bit beats, and the slave returns beats of accepted bursts only
   * - ``fetch_rd_lanes3_outstanding4``
     - The same properties on the read path of the three-lane build, with
       512-bit beats.
     - smtbmc bitwuzla, k-induction depth 2
     - 19 s
     - The walker issues at most 4 bursts at a time, and the slave returns
       beats of accepted bursts only
   * - ``sbuf_mb1``
     - Only a buffer's owner writes, reads or releases it. Owners step fill,
       coarse, fine, coding and back. Every stage releases the buffers in
       ring order from buffer 0 at each frame start, a frame start takes no
       beat and returns the fill and every reader to buffer 0, a group
       keeps its record, scan included, from its fill until its coding
       ends, and every reader scans with the scan of the buffer it reads.
     - smtbmc bitwuzla, k-induction depth 3
     - 13 s
     - MAX_SLICE_MB = 1, slice width 1, clock gate open, one chroma format
       per run, scan bit free from group to group, free coefficient data
       and tags, frame starts only while the unit is idle
   * - ``sbuf_pair_mb1``
     - rsl_sbuf and rsl_alpha_buf side by side, with groups numbered from
       each frame start, flush and reset. In both units group g takes buffer
       g mod 4 at every stage (fill, the three readers, claim, alpha write,
       alpha read and release), so sbuf buffer i and alpha buffer i only
       ever hold groups i, i+4 and so on. Frames with and without alpha
       mix, and the single-unit properties of both proofs hold as well.
     - smtbmc bitwuzla, k-induction depth 4
     - 21 s
     - MAX_SLICE_MB = 1, RAMs that return any value, free traffic on both
       units with no coupling between them, frame starts only while both
       are idle. The two buffers of one index need not hold the same group
       at the same time (see Ownership in Slice buffers), so the proof
       compares group numbers modulo 4. A frame that starts with the
       pointers away from buffer 0 is deeper than the cover task reaches,
       and the unit testbench runs it instead
   * - ``sbuf_lanes3_mb1``
     - The ownership, order and record properties of ``sbuf_mb1`` on the
       three-lane slice buffers, with both fill streams free, their offers
       held until taken and their columns in order (Slice buffers, section
       Verification).
     - smtbmc bitwuzla, bmc depth 26
     - not recorded
     - Bounded. Depth 26 does not reach one stream coming round the ring
       onto a group that the other still writes, which the unit testbench
       covers (see the known issues)
   * - ``alpha_mb1``, ``alpha_mb2``
     - The alpha group buffers of rsl_alpha: only a buffer's owner writes,
       reads or releases it, owners step free, fill, full, read and back,
       a buffer is claimed only when free, no buffer is written and read in
       the same cycle, the slice record and word queues never overflow, and
       every buffer is free whenever the unit is not busy.
     - smtbmc bitwuzla, k-induction depth 4
     - 13 s, 16 s
     - The buffer stage alone (rsl_alpha_buf) at MAX_SLICE_MB = 1 and 2,
       with free word data and a RAM model that returns any value
   * - ``csr_queue8``
     - Results are posted and popped in submit order, exactly one per
       accepted descriptor, and never while the result FIFO is full. With
       every response taken within 2 cycles, a read is accepted within 8
       cycles. Of the events at the ports (read error, write error,
       overflow, completion, abort and stop), the first one by its port
       cycle decides the result, errors of one cycle in that order ahead of
       the completion and the completion ahead of an abort or stop. An abort
       or stop during the proxy load ends the proxy pass, and a SUBMIT waits
       while the head is loaded and checked.
     - smtbmc bitwuzla, k-induction depth 2
     - 55 s
     - The queue RAM keeps only the tag of each entry and the descriptor
       check gives a free verdict, so both outcomes are covered
   * - ``csr_progress``
     - With every response taken within 2 cycles, a held AXI4-Lite write
       takes effect within 24 cycles.
     - smtbmc bitwuzla, bmc depth 40 (its cover task at depth 45)
     - 86 s
     - Bounded: only the first 40 cycles after reset are checked
   * - ``csr_check_alpha``
     - With the alpha enable bit clear, the descriptor check gives the same
       verdict and geometry whatever ALPHA_ADDR and ALPHA_STRIDE hold. With
       it set, the verdict is that of the same descriptor without alpha and
       the alpha rules of the interface document.
     - smtbmc bitwuzla, bmc depth 12
     - 10 s
     - Bounded, with one descriptor held from reset on as the shadow holds
       it. The check is three register stages deep, so depth 12 reaches
       every state that such a descriptor can give. The comparison needs
       three copies of the check, so the bound checker of rsl_csr asserts
       only the alpha rules of every alpha frame that starts
   * - ``csr_check_alpha64``
     - As ``csr_check_alpha``, with the 64-byte plane alignment of the
       three-lane build.
     - smtbmc bitwuzla, bmc depth 12
     - 3 s
     - Bounded, as ``csr_check_alpha``
   * - ``csr_check_fields``
     - With the interlaced bit clear the bottom-field-first bit changes no
       verdict or geometry. With it set, the rows of both fields, the first
       coded field's rows, the slices per row and the data offset follow
       the formulas of the interface document, and the verdict is that of
       the same descriptor with an unlimited target and buffer, together
       with the size rule at the interlaced data offset.
     - smtbmc bitwuzla, bmc depth 12
     - 2 s
     - Bounded, one descriptor held. The solvers did not finish the two
       slice products (slice count and n0) within 300 s, so the bound
       checker asserts them at every frame start instead

Each time is one task's wall-clock time on a shared 8-core machine, most of
them with two tasks at a time under a load average of 20 to 30. The chain
proof's 641 s comes from a run alone on that machine while a CI run of the
tests shared it. The induction steps of ``chain_lanes16`` and ``chain_lanes24`` take far
longer than any other task, so ``formal/run.sh`` gives those tasks four
times ``FORMAL_TIMEOUT``. ``chain_lanes24`` took 809 s and its cover task
44 s, one task at a time under a load average of 12 to 25
(``FORMAL_JOBS=1 formal/run.sh build chain_lanes24 chain_lanes24_cover``). yices and boolector were tried on it as well and had not
finished after six minutes. In a CI run pinned to two cores of the same
machine, while other work ran on the remaining cores, the whole
``make formal`` took 293 s with two jobs, and ``chain_lanes16`` alone 292 s.

The proof-size tasks of ``pack_wr_order`` ran one at a time under
``nice -n 19`` on a 2-core machine that a CI run kept busy (load average 6
to 10), so their wall-clock times (35 to 694 s) are mostly waiting, and
the table gives the CPU time that SymbiYosys reports instead. In ``make
formal FORMAL_PROOFS=pack_wr_order FORMAL_JOBS=1`` the four shipped-size
tasks passed (107, 80, 36 and 9 s), and so did six of the 256-bit
proof-size tasks. Two more (``slots01``, and the proxy queue group, which
was then split into ``queued0`` and ``queued1``) hit the 300 s limit while
they got a few percent of a core, and the run was stopped. The other
proof-size tasks and both proof-size cover tasks were then run to the end
with sby, one at a time and without a limit, and passed. Two faults
planted in a copy of rsl_pack_wr each make ``pack_wr_order_small256_core``
fail its induction step (in 14 s and 58 s): a data burst that is loaded
one beat before it is held, and a proxy burst queued at every beat instead
of its last.

The cover tasks (``*_cover``) reach, within their depths: a full FIFO and
skid buffer with a tracked word leaving, a flush with bursts in flight in
the write master, a whole data burst and a whole proxy burst written after
a flush at the write master's proof size, a gate closing, a carried chain
state, a full fetch tracker with the last beat of a tracked burst, the first
handover of a slice buffer from fill to the coarse pass, a frame with alpha
after a frame without and then a group held in the slice and alpha buffers
of one index,
the second use of an alpha group buffer at MAX_SLICE_MB = 1 and 2
and the reading of a group of two alpha slices, and in rsl_csr a rejected descriptor, a
popped result, a frame with two descriptors queued behind it, a valid alpha
descriptor and one that only its alpha fields make invalid. ``csr_progress_cover``
reads the wrapper with the write progress bound of ``csr_progress`` and
reaches a held AXI4-Lite write that waits 8 cycles before it takes effect.
``alpha_mb1_cover`` passed in 19 s and ``csr_progress_cover`` in 24 s, two
tasks at a time (``make formal FORMAL_PROOFS="alpha_mb1_cover
csr_progress_cover"``).

Mutants
-------

``make mutants`` plants each deliberate one-line fault of
``dv/mutants/mutants.csv`` in a copy of rtl/ and runs the unit test named in
its row, which must fail. A row marked equivalent is instead proved equal
to the unchanged module, by yosys with ``dv/mutants/<module>_equiv.ys``
where one exists, and otherwise by SymbiYosys with the miter
``dv/mutants/<module>_miter.sv``. Every test also runs once on an unchanged copy and must
pass there, and the mutants of a test start only after that baseline has
been built. ``MUTANT_PARALLEL`` copies run at a time (the number of CPUs by
default) and compile under the job server of the make that started them.
The copies share the compiler cache, so a mutant build verilates its
testbench again but compiles only the C++ files that its fault changes.
Mutant builds leave out Verilator's precompiled header for this reason:
GCC does not write the same header twice, and ccache hashes the header into
every file that includes it, so with it a copy missed the cache on every
file that the baseline had compiled.

A mutant's run stops at the first line of its log that begins with FAIL,
and the row counts as killed. The unit testbenches and test scripts print
such a line for a failed case and end in an error exit once one has failed,
and a passing run prints none (the CI log of the passing run of commit
c051db6 holds no FAIL line). A top-level test listed in ``TB_KNOWN_FAIL``
prints KNOWN FAIL instead, and no mutant row runs a top-level test. A
checker assertion stops its simulation without such a line, so that run
ends on its own error exit (m65 took 704 s that way).
Before this, a mutant that broke every case of the slice buffer testbench
ran each case to its cycle limit: m16 took 1,944 s and m17 868 s in the CI
run on 2 cores of commit c051db6. With the stop, ``make mutants
MUTANT_IDS="m16 m17"`` killed them in 20 s and 16 s, with the baseline
passing in 141 s. Baselines always run to the end.

Each test target's builds are a make variable (``CSR_BUILDS``,
``DCT_BUILDS``, ``ENT_BUILDS``, ``FETCH_BUILDS`` with ``PROXY_BUILDS``,
``PACK_BUILDS``, ``PROXY_UNIT_BUILDS``, ``QSEARCH_BUILDS``,
``RCOUNT_BUILDS``, ``SBUF_BUILDS`` and ``ALPHA_MAX_MBS``), and ``make test``
runs every build of every target. A row names the one build that its run
makes, for example ``test-csr CSR_BUILDS=default`` or ``test-ent
ENT_BUILDS=quant``, so a copy verilates and compiles one testbench. Its
baseline runs the same build. The draw takes the build from a table in
``tools/mutants.py``, by unit or by file, at the lane count given with
``--lanes`` (2 by default). Rows m01 to m60 were drawn before the
three-lane logic came in and name the two-lane build. A three-lane draw
leaves out the units that have no three-lane unit build: the FIFOs, the
counter bank rsl_rcount (its testbench builds it at two lanes only),
rsl_qsearch, rsl_pack and rsl_alpha. rsl_rcount_counter runs the 24-lane
token testbench (``RCOUNT_BUILDS=token24``).

The draw never takes an elaboration check, a generate condition whose block
only calls ``$error``. A fault there either stops the build or changes
nothing in a legal build.

``make mutants MUTANT_IDS="m05 m12"`` runs a few rows and the baselines of
their tests, and ``tools/mutants.py draw --list`` shows every line that the
draw can take, with its fault.

Row m30 (rsl_pwr) runs against ``make test-csr``. The register testbench
holds two rsl_pwr builds (25 and 17 regions) behind the activity counters,
and the bound rsl_pwr checker kills the mutant in the activity counter test,
where a region that has just turned active finds its gate closed
(``a_active_enabled``). No row needs a top-level build.

One run of all 42 rows and their 10 unchanged baselines, from an empty
compiler cache, took 15.8 minutes with three copies at a time on six cores
of the shared machine under a load average of about 10, and used 48.4
CPU-minutes (2,575 s user and 329 s system). ccache hit 66% of the 2,011
compilations. The baselines took 7 to 216 s, the mutants of a unit
testbench 5 to 217 s each, and m30 took 78 s. Every row was killed or
proved equivalent, except the waived m32.

The six alpha rows (m31 to m36) run against ``make test-alpha
ALPHA_MAX_MBS=8``. In one run with two copies at a time, the baseline passed
in 86 s and rows m33, m34 and m35 were killed in 129 s, 74 s and 70 s.
Rows m31 and m36 survive the testbench and are proved equivalent, and row
m32 is waived.

Rows m31 and m36 are in rsl_alpha_chain. Its miter,
``dv/mutants/rsl_alpha_chain_miter.sv``, starts both copies from reset,
compares ``m_valid`` in every cycle and the other outputs while it is high,
and assumes one documented input rule: the first half line after a reset or
flush is slice-first. The proof step flattens the miter and maps the
dynamic part selects (``techmap t:$shiftx``, then ``setundef -anyseq``),
because the state maps' part selects otherwise leave undefined bits that
stop the AIGER export. abc pdr proved m31 in 222 s and m36 in 204 s, three
proofs at a time, and m20 still proves with the same steps (84 s). Without
the input rule, a bounded run of the m31 miter finds a difference at step 3,
so the rule is what hides the reset value.

Rows m37 to m42 were drawn with ``tools/mutants.py draw --since 47e5b24
--units fetch,csr,qsearch,pack,sbuf``, which takes only lines added or
changed by the alpha plane, three in control logic, and committed before
they ran. m37 (rsl_csr_check), m38 and m39 (rsl_fetch_alpha), m40
(rsl_sbuf_wr) and m41 (rsl_qsearch) are killed by their unit tests. m42
(rsl_pack) survives ``make test-pack``, because the chunk it lets through
carries no bytes. ``dv/mutants/rsl_pack_equiv.ys`` reads the pack with its
write master and the open clock gate of the proofs, pairs every net of the
same name in both copies, and ``equiv_induct`` proves every pair equal
except the two nets that the mutated line drives, in 272 s with the
baseline. abc pdr on a miter of the whole pack had not proved the write
data after an hour.

Rows m43 to m50 were drawn on the lines that the interlaced frames added
or changed, four in control logic, and committed before they ran. They sit
in rsl_csr_check (m43), rsl_fetch_walk (m44), rsl_sbuf (m45), rsl_qpre
(m46), rsl_rcount (m47), rsl_quant (m48), rsl_ent (m49) and rsl_pack
(m50), and each runs against the unit test named in its row. All eight are
killed. m43 changes a reset value that lives for one cycle, so the register
testbench checks the frame geometry in the first cycle after every reset.

Rows m51 to m60 sit on the lines of the proxy stream: rsl_csr (m51, m52),
rsl_fetch (m53), rsl_pack_wr (m54, m55), rsl_proxy_mean (m56, m58),
rsl_proxy_drain (m57, m60) and rsl_proxy_plane (m59). m58 is proved
equivalent by ``dv/mutants/rsl_proxy_mean_miter.sv`` and the others are
killed by the unit test of their row. m56 loads the even-line register of
rsl_proxy_mean on every cycle that shows an even line, taken or not. The
fetch holds its data and place while it waits, so m56 survived until the
proxy unit testbench drove random data and place on the cycles without
valid. It now fails the first frame of ``make test-proxy``. In two runs of
these rows with two copies at a time on the loaded machine, the baselines
took 27 to 417 s and the mutants 11 to 215 s.

Rows m61 to m72 sit on the lines that the three-lane build added. They were
drawn with the command below and committed before any of them ran. Commit
1069bbd is the last before any unit took ``NUM_LANES``.

.. code-block:: sh

   tools/mutants.py draw --since 1069bbd --skip 452005f --lanes 3 \
       --units fetch,csr,dct,sbuf,core,rcount,quant,ent,proxy \
       --control 6 --datapath 6 --seed rossland-venc-lanes3

With ``--since`` the draw takes a line only where ``git blame -M -C`` places
its last change after the revision. Lines that moved from rsl_csr.v into
its four parts therefore keep their old commit, and ``--skip 452005f``
leaves out what that split rewrote, which is not three-lane logic. rsl_pwr
was left out of the units because the only line that the three-lane build
added there is an elaboration check. Every row names a three-lane build,
also where the two-lane build uses its line.

Every row that ran was killed. The rows and their results are below. Each ran with
``make mutants MUTANT_IDS="..." MUTANT_PARALLEL=1`` under ``nice -n 19``,
a few rows at a time, on the 2-core machine beside a CI run and other
builds at a load average of about 11. The times are wall-clock seconds of
that run, so they are well above what the CI run gives. A killed row
that shows no FAIL line (m64, m65, m66) was stopped by a bound checker's
assertion, which ends the testbench in an error exit.

.. list-table::
   :header-rows: 1
   :widths: 8 26 10 32 12 12

   * - Row
     - Line
     - Kind
     - Build
     - Result
     - Time (s)
   * - m61
     - rsl_csr_regs.v, CONFIG read value
     - datapath
     - ``test-csr CSR_BUILDS=lanes3``
     - killed
     - 137
   * - m62
     - rsl_fetch_alpha.v, proxy place branch
     - control
     - ``test-fetch FETCH_BUILDS=lanes3 PROXY_BUILDS=``
     - equivalent
     - 30 (proof)
   * - m63
     - rsl_dct_feed.v, last read line
     - control
     - ``test-dct DCT_BUILDS=lanes3``
     - killed
     - 39
   * - m64
     - rsl_scan_word.v, round register
     - control
     - ``test-sbuf SBUF_BUILDS=lanes3:8:8:3``
     - killed
     - 20
   * - m65
     - rsl_scan_word.v, end of a component
     - control
     - ``test-sbuf SBUF_BUILDS=lanes3:8:8:3``
     - killed
     - 704
   * - m66
     - rsl_sbuf_wr3.v, buffer release
     - control
     - ``test-sbuf SBUF_BUILDS=lanes3:8:8:3``
     - killed
     - 15
   * - m67
     - rsl_scan_word.v, word index remainder
     - datapath
     - ``test-sbuf SBUF_BUILDS=lanes3:8:8:3``
     - killed
     - 125
   * - m68
     - rsl_tokenize.v, padded lanes
     - datapath
     - ``test-ent ENT_BUILDS=ent_lanes3``
     - killed
     - 300
   * - m69
     - rsl_rcount_counter.v, padding delay
     - datapath
     - ``test-rcount RCOUNT_BUILDS=token24``
     - killed
     - 66
   * - m70
     - rsl_quant.v, signs of pairs 8 to 11
     - datapath
     - ``test-ent ENT_BUILDS=quant_lanes3``
     - killed
     - 5
   * - m71
     - rsl_ent.v, DC lanes and padding
     - datapath
     - ``test-ent ENT_BUILDS=ent_lanes3``
     - killed
     - 70
   * - m72
     - rsl_proxy.v, triple chroma valid
     - control
     - ``test-proxy PROXY_UNIT_BUILDS=lanes3``
     - killed
     - 34

The baselines of these rows are new builds of the mutant run, each run
once on an unchanged copy before its rows.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Baseline
     - Rows
     - Time (s)
   * - ``test-csr CSR_BUILDS=lanes3``
     - m61
     - 1,331
   * - ``test-dct DCT_BUILDS=lanes3``
     - m63
     - 349
   * - ``test-ent ENT_BUILDS=ent_lanes3``
     - m68, m71
     - 450
   * - ``test-ent ENT_BUILDS=quant_lanes3``
     - m70
     - 124
   * - ``test-sbuf SBUF_BUILDS=lanes3:8:8:3``
     - m64 to m67
     - 1,692
   * - ``test-rcount RCOUNT_BUILDS=token24``
     - m69
     - 1,069
   * - ``test-proxy PROXY_UNIT_BUILDS=lanes3``
     - m72
     - 196
   * - ``test-fetch FETCH_BUILDS=lanes3 PROXY_BUILDS=``
     - m62
     - 116

In all, the five rows of the first group and their four baselines took
2,810 s, the four slice buffer rows with their baseline 2,556 s, and m69
and m72 with their two baselines 1,366 s, and m62 with its baseline 146 s. The
CSR and slice buffer baselines are the long ones, because they run every
case of their testbench. The mutant run in CI gains these eight
baselines, which is most of its added time.

Row m62 changes the condition of the ``g_proxy_whole`` branch in
rsl_fetch_alpha. At 512 bits ``g_proxy_half`` is taken before it, so the
three-lane build elaborates the same logic, and at 256 and 128 bits the
branch taken instead drives the same ``proxy_last`` and ``proxy_lx``. It
was marked equivalent without a run of its test.
``dv/mutants/rsl_fetch_alpha_equiv.ys`` reads the unit and its mutant with
the output FIFO at each of the three read widths, pairs the nets of the
same name, and ``equiv_induct`` proves every pair equal. In
``make mutants MUTANT_IDS=m62`` the proof took 30 s for the three widths,
after the row's fetch baseline had passed.

The runner finds a row's line by its text, taking the occurrence nearest to
the row's line number. Rows m02, m24 and m28 had drifted onto another
occurrence of their text (a reset branch in m02 and m24), where m24
survived and m28 hung the pack testbench, so their line numbers were brought
up to date and all three are killed again.

The rows of rsl_csr (m02 to m05, m51 and m52) moved with their lines when
rsl_csr.v was split into rsl_csr_regs, rsl_csr_queue, rsl_csr_frame and
rsl_csr_result, with the same old and new text. m02 had drifted onto the
reset branch once more and now names the copy-end line again. All six, and
m37 and m43 in rsl_csr_check, are killed by ``make test-csr``.

Row m32 (rsl_alpha_buf) is waived, the only waiver. Every frame with alpha
starts with ``restart``, which clears the write buffer select and address
before the frame's first line, and no word is written between a reset or
flush and the next ``restart``, so the changed reset term cannot be seen at
the ports. It is not proved, because a proof of rsl_alpha_buf needs rsl_fifo
and the RAM wrapper and four group RAMs that start with equal contents in
both copies, which the proof step does not provide.

CI run time
-----------

``make ci`` runs the proofs first and alone, because each task has a
wall-clock limit. Lint, elaboration, the tests and the mutants then share
one job server, so their builds fill every core, and ``make coverage``
merges the data files last. On 8 cores the proofs take about as long as
``chain_lanes24``, the longest task, and every later step is limited by the
CPU time of the work, most of which is Verilator builds. The CPU-seconds
below were measured before ``chain_lanes24`` and the token and quantizer
lane testbenches came in, and do not include them.

The latest runs of the whole ``.ci/run`` on a clean clone with an empty
HOME took 102.2 minutes (6,129 s) on a 2-core machine for commit d1c5209,
which runs the ``lanes3`` set in ``make test``, and 30.7 minutes (1,844 s)
on 8 cores for commit fdbf04e, which also holds the cover points of the
three-lane build. The later tree has not been timed on 2 cores. The rest
of this section comes from earlier trees.

A clean-clone run of commit c051db6 on a 2-core machine took 98.8 minutes
and 9,104 CPU-seconds (user and system): 532 s of proofs, then lint,
elaboration, the tests and the mutants, and coverage from 5,924 s. Most of
its saving over the trees before it came from two changes. The fetch and
register testbenches hand their run tasks to one process (see Fetch tests
and Three-lane register tests), which took a fetch build from about 540 to
about 40 CPU-seconds and the register build from 105 MB to 45 MB of C++,
and each mutant row now builds one testbench instead of every build of its
target. The top-level builds other than the default are compiled at -O1,
because their short sets ran four times slower at -O0.

The table below comes from an earlier tree and gives the pieces of one CI
run in CPU-seconds (user and system
time from ``/usr/bin/time -v``). Each piece was measured with two jobs on
the shared 8-core machine at a load average of 8 to 17, next to
a layout whose detailed route held 19 GB, so the figures are above what an
idle machine gives.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 12 10 20

   * - Piece
     - Count in CI
     - CPU-s each
     - CPU-s in CI
     - Peak memory
     - Measured by
   * - Formal proofs, every task
     - 1
     - 380
     - 420
     - 0.5 GB
     - ``make formal FORMAL_JOBS=2`` (30 tasks, 244 s, of which
       ``chain_lanes16`` took 241 s)
   * - Lint
     - 1
     - 285
     - 285
     - 1.6 GB
     - ``make lint``
   * - Top-level build, default (-O1, coverage)
     - 1
     - 449
     - 449
     - 2.2 GB
     - ``make JOBS=2 build/tb/obj/Vtb_rsl_venc``
   * - Top-level build of another shipped build (-O0)
     - 6
     - 271 to 279
     - 1,650
     - 1.6 GB
     - the ``slice2`` and ``slice4`` builds, without the precompiled
       header
   * - ``ci`` set on the default build, 88 tests
     - 1
     - 426
     - 426
     - 0.1 GB
     - ``make test-top TB_SET=ci TB_TEST_JOBS=2``
   * - ``builds`` set on another build, 7 tests
     - 6
     - 139
     - 830
     - 0.1 GB
     - ``make test-top-slice2 TB_TEST_JOBS=2``
   * - Unit tests, 25 testbench builds and their runs
     - 1
     - 1,873
     - 1,873
     - 1.0 GB
     - ``make -j2`` of the 12 unit test targets (the DCT run did not start
       for lack of SciPy)
   * - Mutant baselines, 10 tests in 15 builds
     - 1
     - about 850
     - 850
     - 0.8 GB
     - estimated from the unit builds
   * - Mutant rows, 46 copies in 64 builds
     - 46
     - 10 to 70
     - about 1,200
     - 0.8 GB
     - ``make mutants MUTANT_IDS="m04 m44"`` and the unit builds
   * - Mutant proofs (m20, m31, m36, m42)
     - 4
     - 84 to 272
     - about 780
     - not measured
     - the wall times under Mutants

Elaboration and ``make coverage`` were not measured. With them left out,
the run comes to about 8,800 CPU-seconds. On 2 cores that is about 70
minutes after the proofs (about 4 minutes), and on 8 cores about 18
minutes after them if the builds keep every core busy. These are estimates
from the table, not a CI run.

Before the mutant builds left out the precompiled header, every mutant copy
compiled its testbenches whole. ``make mutants MUTANT_IDS=m04`` from an
empty cache took 239 CPU-seconds before and 168 after, and the m04 copy
found 60 of its 61 compilations in the cache. The baseline compiles about
20% more without the header, and each row saves the whole C++ build of
its testbenches, 100 to 200 CPU-seconds for the larger ones (rsl_csr,
rsl_fetch, rsl_rcount and rsl_sbuf). Over the 46 rows that is an estimated
4,000 CPU-seconds before against 1,200 now. A mutant copy now spends most
of its time in Verilator's conversion and in its test, which the cache
does not shorten. With the cache filled, the fetch row m44 took 59 s.

The job count scales with ``nproc``, and the machine's memory does not.
The six other shipped builds can convert at the same time (about 9.6 GB)
beside the default build or lint (2.2 GB) and one mutant copy per CPU
(0.8 GB each), which comes to about 18 GB at 8 jobs. This bound is worked
out from the peaks above and was not measured in a run.
