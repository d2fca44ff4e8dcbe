# Rossland-VENC

Rossland-VENC is an intraframe video encoder IP for 4:2:2 and 4:4:4 pictures
of 10 or 12 bits up to 8192 x 4320. It takes sixteen samples per clock, chooses
each slice's scale from 64 quantizer scales by a two-pass search over the
slice's exact coded sizes (a slice whose size rises with the scale can fit
at a smaller scale than the one chosen, see the known issues), and writes a bitstream with adaptive Golomb-Rice/exp-Golomb
run-level codes. It is written in Verilog-2005 for a single 360 MHz clock on
ASAP7.

```
 AXI4-Lite <-> rsl_csr ---- descriptor queue, shadow, results, interrupt
                  |
 AXI4 read  <-> rsl_fetch --16 samples/clk--> rsl_dct --16 coef/clk--> rsl_sbuf (4 slice-group buffers)
                  |                                           coarse |   fine |  coding |
                  | alpha lines                                      v        v         v
                  v                                  rsl_rcount (coarse)  rsl_rcount (fine)  rsl_quant
               rsl_alpha (4 alpha group buffers)                     \        /             | 16 levels/clk
                  |   \ alpha sizes ------------------------------> rsl_qsearch --scale--->-+
                  |                                                       | slice info      v
 AXI4 write <-> rsl_pack <--- alpha words --------------------------------+------------ rsl_ent
 rsl_pwr: clock enables and activity counters for every datapath region
```

## Features

- Frame descriptors queued over AXI4-Lite (eight deep), one result word and
  an interrupt per descriptor, abort and stop, sticky error bits.
- AXI4 256-bit read master with 16 bursts of 16 beats in flight, AXI4 256-bit
  write master with bursts that never cross 4 KB (128-bit build option).
- Two-lane multiplierless 8 x 8 DCT whose constants are sums of signed powers
  of two.
- Exact-rate search: a coarse bank of counters at scales 8 to 64 and a fine
  bank at the eight scales of the bracket, with the frame's rate control and
  carry.
- Adaptive run-level coding, up to 16 tokens per clock, with the code
  parameter chains resolved as a parallel prefix.
- Clock gating of every datapath region, counters gated whenever no beat
  passes through them, operand isolation in the datapath, and activity
  counters of every region readable over AXI4-Lite.
- A lossless alpha plane per frame (FORMAT bit 24), coded at fill time by
  rsl_alpha at 8 samples per clock and copied after each slice's chroma.
- Interlaced frames (FORMAT bits 25 and 26), coded as two fields in one
  bitstream frame with a field scan, top or bottom field first.
- A quarter-resolution proxy (FORMAT bit 27): the picture at half its
  width and height, written to memory during the main frame and coded as a
  second frame from the same descriptor.
- A three-lane build option (NUM_LANES = 3) for 4:4:4 12-bit at 8K60, with
  three DCT lanes, a 512-bit read master and a coding core at 24
  coefficients per clock.

The bitstream is specified in the
[Rossland-VENC bitstream format](doc/format.rst), the ports, registers and
power control in the [Rossland-VENC interface](doc/interface.rst), and
the C register header is [sw/rsl_venc_regs.h](sw/rsl_venc_regs.h). The
testbench's C side checks its register constants against that header.
[Verification runs](doc/verification.rst) lists the top-level builds
that `make test` runs, the formal proofs and the mutant run.

## Alpha plane

A descriptor with FORMAT bit 24 set adds an alpha plane of W x H samples at
ALPHA_ADDR and ALPHA_STRIDE. The fetch reads it as a fourth plane with its
own ring of three tile slots, and rsl_alpha codes each slice's alpha at
fill time with its own run-length code into one of four alpha group
buffers. The scale search counts each slice's alpha bytes and 6-byte header
in both decisions and in the budget sums, and the pack copies the alpha
words after each slice's chroma. The bitstream format document and the
interface document specify the plane (sections Alpha plane), and
[Alpha coder](doc/alpha.rst) describes the coder. A descriptor without the
bit is coded exactly as in release 1.0, whatever the alpha registers hold.

`make test` runs the alpha tests of the top level on every shipped build:
the default build runs the 24 alpha tests of the short set (clips from
testsrc2, mandelbrot and noise in 4:2:2 10-bit and 4:4:4 12-bit at slice
widths 1, 2, 4 and 8, and the directed cases of the test plan in
[Verification runs](doc/verification.rst), section Top-level builds), and every other build runs
`build_alpha`. Each checks the bitstream bit-exact against the reference
model and the decoded alpha equal to the source.

The throughput with alpha is given in cycles per 8x8 colour block, with
the 200-cycle read latency and 10% write backpressure. Its limits allow
for the four blocks' worth of alpha samples in every macroblock (4.4 x 12 / 8
in 4:2:2 and 4.4 x 16 / 12 in 4:4:4). `make test-top-long
TB_LONG_SET=alpha_long` measures it on one 8192 x 4320 frame per test:

| Test | Format | Slice width | Allowed | Measured |
|---|---|---|---|---|
| perf_8k_alpha_444_sw8 | 4:4:4 12-bit | 8 | 5.87 | 5.77 |
| perf_8k_alpha_444_sw1 | 4:4:4 12-bit | 1 | 5.87 | 5.73 |
| perf_8k_alpha_422_sw8 | 4:2:2 10-bit | 8 | 6.6 | 6.50 |
| perf_8k_alpha_422_sw1 | 4:2:2 10-bit | 1 | 6.6 | 6.45 |

With alpha off the 8K frame still takes 4.29 cycles per 8x8 block
(perf_8k_sw8), as in release 1.0. The alpha plane is not yet signed off,
so the version stays 1.0. What is missing is listed in the known issues
(alpha plane sign-off), chiefly the layout of rsl_alpha and of the units
that alpha changed.

## Interlaced frames

A descriptor with FORMAT bit 25 set marks its frame interlaced, and bit 26
says that the bottom field comes first in time. The block then codes the
frame's two fields one after the other as pictures of W x H/2 lines (the
top field has the extra line when H is odd), with their own macroblock
rows, slices and bottom-edge replication, in one frame with one slice
table, one result word and one interrupt. The fetch walks the first field's
rows and then the second's in every plane, alpha included, at twice the
line stride, with no pause at the boundary. Every block of an interlaced
frame is scanned in the field scan, which visits vertical frequencies twice
as fast as horizontal ones. rsl_sbuf keeps the scan in each group's record
and sends the raster index of every pair with the beat, so the counters and
the quantizer hold no scan table and no copy of the scan bit. The frame
header carries format version 2, the field mode and the slice count of the
first field. A frame can have one row of slices more than the same picture
coded progressive, so size the index table and check the byte target with
the formulas of the interface document (section Interlaced frames), which
the register header implements. A descriptor without bit 25 is coded
exactly as before, whatever bit 26 holds.

`make test` runs 23 interlaced tests on the default build (clips woven
from two frames of testsrc2, mandelbrot and noise in 4:2:2 10-bit and
4:4:4 12-bit at every slice width and in both field orders, and the
directed cases of the test plan in
[Verification runs](doc/verification.rst), section Top-level builds), and `build_interlaced` on
every other build. Each checks the bitstream bit-exact against the
reference model and reports the PSNR of each field. The unit testbenches
of the fetch, front end, slice buffers, counters, quantizer, pack and
register block cover the mode too.

`make test-top-long TB_LONG_SET=perf_8k` times an 8192 x 4320 4:2:2 10-bit
interlaced frame at 4.18 cycles per 8x8 block at slice width 8 and 4.29 at
slice width 1, within the 4.4 of the main target, and the progressive 8K
frame keeps its 4.29. The fetch walkers keep their addresses and counters
behind the fetch clock gate, so the 4K60 duty is 25.93% and 25.84%, below
the 26.24% and 26.15% of the alpha RTL. `make synth` and `make netlist-test`
pass on this RTL, the netlist tests with an interlaced frame in every group.
The Layout section lists which of the blocks that the interlaced frames
changed have been laid out on the current constraints.

## Quarter-resolution proxy

A descriptor with FORMAT bit 27 set also codes a proxy of its picture, the
rounded mean of every 2 x 2 square (edges replicated, each plane on its own
grid, an interlaced picture field by field), as a second complete frame
with its own output buffer, index table and byte target (registers 0x150 to
0x18C). The descriptor runs as two passes. In the main pass the block codes
the picture as before, and rsl_proxy, between the fetch and its two
consumers, forms the proxy picture of every plane, alpha included, and
writes it line by line to the proxy planes through the write master, which
takes its bursts as a second source. Once the main frame and every proxy
write have been answered, rsl_csr loads the proxy frame into the shadow
and the pipeline codes it, reading the proxy picture back, with the frame
header's proxy flag (byte 26) set. One result word and one interrupt end
the descriptor. Result bit 5 says that the proxy index is valid and bit 6
that the code belongs to the proxy pass, RESULT_BYTES holds the main
frame's size whenever its index is valid, and RESULT_PROXY_BYTES the proxy
frame's. The interface document gives the geometry, the memory to provide,
the outcome of every error, abort and stop (section Quarter-resolution
proxy), and the bitstream format document the proxy picture (section Proxy
frames). A descriptor without bit 27 is coded exactly as before, whatever
the proxy registers hold. W and H must be at least 32.

Its rating is the main target counted over the blocks of both frames: at
most 4.4 cycles per 8x8 block for an 8K 4:2:2 10-bit descriptor with the
proxy, which keeps 8K60 (7680 wide) with a proxy. 4:4:4 12-bit and 4:2:2
with alpha are rated with a proxy to about 39 frames per second at 8192 x
4320 and 42 at 7680 wide. `make test-top-long` measured the 4:2:2 rating
on the proxy RTL (commit e9d6e44): 4.31 cycles per 8x8 block over both
frames at slice width 8 (perf_8k_proxy_sw8) and 4.33 at slice width 1
(perf_8k_proxy_sw1), with the 200-cycle read latency and 10% write
backpressure. The 4:4:4 and alpha ratings with a proxy have not been
measured.

`make test` runs 29 proxy tests on the default build (clips from testsrc2,
mandelbrot and noise in 4:2:2 10-bit and 4:4:4 12-bit at every slice
width, and the directed cases of the test plan in
[Verification runs](doc/verification.rst)), and `build_proxy` on every
other build. Each checks both frames, both index tables, the result word
and both byte registers against the reference model, the proxy picture in
memory byte for byte with canaries in the stride padding of every proxy
plane, and reports the PSNR of the decoded proxy. `proxy_pages` and
`build_proxy` also count, plane by plane, the proxy tile lines split at a
4 KB page. `make test-proxy` checks rsl_proxy behind the fetch against a
byte model of the proxy picture, with bursts split at 4 KB, partial last
beats, gaps and random data between valid beats, backpressure, flushes and
reset.

## Three-lane build

A build with NUM_LANES = 3 is meant for 4:4:4 12-bit at 8K60. It has a
512-bit read master, three DCT lanes and a coding core at 24 coefficients
per clock, with the write master at 256 bits and the bitstream unchanged.
The interface document gives its parameter, the CONFIG register at 0x030
that tells the builds apart (0x00202002 on the default build, 0x00404003 on
this one), the 64-byte alignment of every plane address and stride that it
needs, and the ratings of both builds (section Three-lane build).

The build is assembled, linted (`make lint-lanes3`) and elaborated
(`make elab`). `make test` builds its testbench `lanes3` and runs the set
`lanes3` on it (`make test-top-lanes3` alone): every test of the `ci` set
that codes a 4:4:4 frame, one 4:2:2 test each of clips, interlaced frames,
alpha and the proxy, the corner cases, the build tests, the error, abort
and reset tests, the CONFIG and plane alignment tests, `duty_short`, and
`proxy_tiles_444`, whose 512-wide 4:4:4 picture makes rsl_proxy close a
tile every 16 macroblocks. On one or two cores `make test` leaves the build out
and says so, because with it a CI run there passes its time limit, and
`make test TB_LANES_SETS=lanes3` runs it anyway. The set passes 91 of 91 bit-exact on
commit b544315, in 10 minutes with two jobs beside two layouts, the model,
clips and the testbench with coverage built first.
You run any other set by name:

```
make test-top TB_VARIANT=lanes3 TB_SET=lanes_frames
```

The whole `ci` set of the default build also runs on this build (`make
test-top TB_VARIANT=lanes3 TB_SET=ci`), with every plane address and
stride at a multiple of 64 except where a test moves one off on purpose.
Such a descriptor ends with code 5, as does a descriptor that breaks only
the rule a test aims at, so on this build the `csr_invalid` case with a
C_STRIDE of 32 (below twice the 4:2:2 chroma width) breaks both rules and
does not show which one rejected it. Its first run, on a testbench built without
coverage, passed 118 of 121. The three duty tests (`duty_short`,
`duty_alpha` and `duty_proxy`) failed before their frames, because the
testbench weighed the regions by the two-lane table, 26 regions against the
build's 27. The testbench now takes dv/tb/region_flops_lanes3.txt on this
build, and the set passes 121 of 121 bit-exact on the testbench with
coverage that `make test` builds (11 minutes with two jobs and 1,186
CPU-seconds, the model, clips and build included). Its 66 tests outside
`lanes3` take 226 CPU-seconds of simulation there (about 95 without
coverage), `il_8k_short` and `clips_sw1` the longest at 20 and 18.

The coverage data of each of the 66 tests outside the set was compared by
hand with the merged data of the set as it then was (56 tests). Four tests
reached something that the set did not:

| Test | What the set did not reach | CPU-seconds with coverage |
|---|---|---|
| `formats` | 4:2:2 12-bit and 4:4:4 10-bit frames, eight cover points (`c_format_422_12_sw*`, `c_format_444_10_sw*`) | 3.8 |
| `il_alpha` | alpha in an interlaced frame on the 512-bit fetch, three branches of rsl_fetch_alpha (the field change and the last line replicated below a field) | 2.0 |
| `proxy_checker_bp` | the coder's last word of a slice held by backpressure at 24 coefficients per clock, one branch of rsl_ent_word | 2.2 |
| `duty_short` | the idle rule and the clock-enable duty over the build's 27 regions, the third lane's region closed in 4:2:2 (15.08% duty) | 1.6 |

These four and the other 31 tests of `ci` that code 4:4:4 frames have
since joined the set, about 120 CPU-seconds with coverage in all. The
4:2:2 clips at slice widths 1, 2 and 4 reached nothing else and stay out.
They pass bit-exact on small frames, which do not measure the rate of the
scale search.

`make elab` checks rsl_venc with NUM_LANES = 3 in one Yosys run, with the
checks of the default build (no latch, initial value, loop, undriven or
multiply driven net). The run takes about a minute (57 s and 53
CPU-seconds on its own) at a peak of about 3 GB. Its first run found 32
multiply driven bits in rsl_sbuf_wr3, whose integer `buffer` was the loop
index of both a combinational and a clocked loop. Each loop now has an
index of its own, and the build is clean.

The build's ratings were measured with `make test-top-long TB_VARIANT=lanes3
TB_LONG_SET=lanes3_long` and `make test-duty-4k TB_VARIANT=lanes3
TB_DUTY_SET=lanes3_duty` on commit fedef45, at a read latency of 200
cycles and 10% write backpressure, every frame bit-exact against the
reference model. The testbench was built without coverage, and the eight
8K runs took 816 to 1,382 CPU-seconds each.

| Test | Frame | Limit | Cycles per 8x8 block |
|---|---|---|---|
| `perf_8k_444_sw8` | 8192 x 4320 4:4:4 12-bit, slice width 8 | 3.6 | 2.72 (4,516,384 cycles for 1,658,880 blocks) |
| `perf_8k_444_sw1` | the same at slice width 1 | 3.6 | 2.87 |
| `perf_8k_444_high` | the same at the high rate, slice width 8 | reported | 2.72 |
| `perf_8k_422_lanes3` | 8192 x 4320 4:2:2 10-bit, slice width 8 | 4.4 | 4.00 |
| `perf_8k_alpha_444_sw8`, `perf_8k_alpha_444_sw1` | 8192 x 4320 4:4:4 12-bit with alpha, per colour block | 4.8 | 3.12 and 3.06 |
| `perf_8k_proxy_444_sw8`, `perf_8k_proxy_444_sw1` | 8192 x 4320 4:4:4 12-bit with the proxy, over the blocks of both frames | 3.6 | 2.77 and 2.89 |
| `duty_4k_444_lanes3` | 3840 x 2160 4:4:4 12-bit at 60 frames per second | 35% duty | 2.73, and 23.54% of 296,857 flops in each of two frame periods |
| `duty_4k_422_lanes3` | 3840 x 2160 4:2:2 10-bit at 60 frames per second | 35% duty | 4.01, and 20.63% in each of two frame periods, the third lane's region closed throughout |

The duty weighs each region by dv/tb/region_flops_lanes3.txt (`make
region-flops`). The two duty runs are of commit 15124f0, whose testbench counts
the third lane's region, and in both no ACTIVITY count moved over the idle
rest of either frame period.

`make test-front-lanes3` measures 23.64 samples per clock into the DCT
in 4:4:4 against 24, so it fails (known issues, three-lane front rate),
while the 8K 4:4:4 frames above stay inside 3.6.

`make synth SYNTH_PARAMS="NUM_LANES=3"` on commit 5cf3292 gives +974 ps
of setup slack at the slow corner (rsl_csr's flush register to an
ACTIVITY counter of rsl_pwr), with 4,482,874 cells, 318,554 flops and 109
RAM macros, and +412 ps for one counter on its own. It took 17 minutes at
two parts at a time beside the 8K runs. On commit ad9791e it gave exactly
the same slack, cells, flops and macros, in 15 minutes at up to 4.2 GB
beside layouts. Its layouts are in the Layout section.

The netlist tests take the three-lane build when you name it and the
folder of its synthesis:

```
make synth SYNTH_PARAMS="NUM_LANES=3"
make netlist-test NETLIST_PARAMS="NUM_LANES=3" SYNTH_WORK=build/syn
```

Their output goes to build/netlist-lanes3, and they refuse netlists whose
counter input does not match the lane count. The three-lane netlists of
commits 5cf3292 and ad9791e have 4,482,765 cells (201,067 in one counter),
so the groups hold at most about 260,000 cells. netlist-top runs six frames of
`lanes_frames` on each group, 4:4:4 12-bit at 128 x 64 and slice width 8
(progressive, interlaced, with alpha and with the proxy), 4:4:4 at 66 x 32
and slice width 1, and 4:2:2 10-bit at 128 x 64 and slice width 8. The
bank testbench has two lanes only, so netlist-rcount runs the 24-lane
counter netlist in the token path testbench, where the netlist gives the
slice byte counts and the testbench's own token path stays RTL. Each
target ran as a separate invocation, one at a time with 2 jobs at low
priority, beside layouts and top-level simulations. The reset groups,
netlist-reset-counter, netlist-code, netlist-rcount and the first four
netlist-top groups below ran under a limit of 5 GB of memory per process.
The other netlist-top groups need 5.4 to 5.6 GB in Verilator, so they ran on
commit fbb89e8, on the netlists of the synthesis of commit ad9791e, under a
limit of 10 GB per process, and each build started only when 13 GB was
available:

| Target | Result |
|---|---|
| `netlist-reset`, six groups: rsl_ent, rsl_csr and rsl_pwr; rsl_quant, rsl_qsearch and rsl_fetch; rsl_sbuf and rsl_alpha; rsl_dct and rsl_pack; rsl_proxy and counter 0 of u_coarse; counter 0 of u_fine | pass, every VALID, READY and interrupt output known after reset in every group. Icarus compiled each group in 18 to 23 s at up to 3.0 GB |
| `netlist-reset-counter` | pass, the counter's `m_valid` known after reset |
| `netlist-code` | pass, 207,240 codes, none failed |
| `netlist-rcount` | pass, 481 slice byte counts of the counter netlist, none failed (61,893 checks in all, the others on the testbench's RTL token path). Built in 336 s at 3.2 GB |
| `netlist-top`, rsl_fetch and rsl_qsearch | 6 of 6 frames pass bit-exact, built in 307 s at 3.9 GB |
| `netlist-top`, rsl_dct | 6 of 6 pass, built in 334 s at 4.5 GB |
| `netlist-top`, rsl_alpha and rsl_proxy | 6 of 6 pass, built in 420 s at 4.4 GB |
| `netlist-top`, rsl_pack and rsl_csr | 6 of 6 pass, built in 483 s at 4.6 GB |
| `netlist-top`, rsl_quant | 6 of 6 pass, built in 449 s at 5.4 GB |
| `netlist-top`, counter 0 of u_fine | 6 of 6 pass, built in 471 s at 5.5 GB. The first build was killed by the kernel at 5.4 GB when the layouts beside it took the memory, and the build started 10 minutes later passed |
| `netlist-top`, counter 0 of u_coarse | 6 of 6 pass, built in 469 s at 5.5 GB |
| `netlist-top`, rsl_ent and rsl_pwr | 6 of 6 pass, built in 644 s at 5.6 GB |
| `netlist-top`, rsl_sbuf | 6 of 6 pass, built in 794 s at 5.5 GB |

## Release 1.0

This is version 1.0. It has every feature listed above except the later
features: the alpha plane, the interlaced frames and the quarter-resolution
proxy are built and closed with the sign-off runs below, and the
three-lane build is built and tested (see their sections, and Layout for
the layouts). The known issues hold no missing feature of release 1.0, no
data corruption and no hang.

The sign-off runs stand as follows. On this tree's RTL (commit b57da58),
`make synth` gives +1190 ps at the slow corner, and every target of `make
netlist-test` passes on its netlists: each netlist-top group with its five
frames (the proxy frame among them), the three netlist-reset groups, and
the counter targets (netlist-reset-counter, netlist-code with 207,240
codes, netlist-rcount with 5,904 checks). They ran as separate invocations
in two streams, with the large netlist-top group split into rsl_sbuf,
rsl_pack, and rsl_qsearch with rsl_fetch. The Verilator builds took 281 to
513 s at up to 4.2 GB. `make synth SYNTH_FLAT=1` has not run on this RTL
(it gave +1207 ps on the proxy RTL, commit e9d6e44). `make pnr` stands as
the Layout section gives it, and these are open and listed in the known
issues (Layout on the current constraints, Quarter-resolution proxy
sign-off):

- The blocks that have not been laid out on the current constraints, and
  the misses after two attempts (rsl_sbuf_wr, rsl_sbuf_bank3 and
  rsl_alpha_buf).
- The logic of rsl_pack and rsl_pack_wr beside the FIFO blocks of
  rsl_pack_wr, about 22,000 cells, which is not laid out, because the
  proxy stream grew rsl_pack past 70,000 cells.
- The whole netlist in one simulation, and either counter bank whole as a
  netlist (it fits in neither simulator here).

Each unit that the split of rsl_csr, the CONFIG register or the three-lane
logic changed was compared at NUM_LANES = 2 with its RTL before the change
(Verification runs, section Two-lane equivalence, says which run proved
which unit). The later changes of rsl_csr and rsl_pack_wr change the
default build's logic on purpose and are covered by the tests, `make synth`
and the netlist tests above.

## Build and test

The test command is

```
make -j$(nproc) ci
```

It runs the SymbiYosys proofs first (`make formal`), then lint, elaboration,
every unit and top-level test and the mutants (`make lint elab test
mutants`) under one job server, and last `make coverage`, which merges the
coverage data of the unit tests and of the top-level tests of the default
and three-lane builds, and fails below 90% of lines or branches or on a
missed cover point. `make test` builds the top-level testbench for every
shipped build: the default build runs the whole short set, the NUM_COUNTERS
= 4, MAX_SLICE_MB = 1, 2 and 4, AXI_DATA_W = 128 and MAX_WIDTH = 512 builds
each run the eight `build_*` tests (`build_alpha`, `build_interlaced` and
`build_proxy` among them), and the NUM_LANES = 3 build runs the set
`lanes3` (not on one or two cores, see Three-lane build). `make ci
TB_LANES_SETS=` leaves the three-lane build out of the tests and the
coverage merge. `make mutants` plants each deliberate one-line
fault of the mutant table in a copy of the RTL and runs the test named in
its row, which must fail. `make ci` leaves out the rows drawn on the
three-lane lines (m61 to m72) and names each in its log, because their
three-lane baselines do not fit its time on 2 cores, and `make mutants`
runs them.

`.ci/run` installs the Debian packages it needs (ffmpeg, NumPy, SciPy, a C
compiler, ccache) and runs that command with one job per core. `CI_NPROC`
overrides the core count. Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys with its solvers, Icarus and Verible are expected on PATH. The
Verilator builds compile through ccache when it is installed, with the
cache in build/ccache.

Targets outside CI:

| Target | What it runs |
|---|---|
| `make test-top-long` | top-level tests with 1080p and 8K frames, including the cycles-per-block target |
| `make test-duty-4k` | the clock-enable duty at 4K60 (about 90 minutes) |
| `make region-flops` | the flops of every clock region, written to dv/tb/region_flops.txt and, for the three-lane build, dv/tb/region_flops_lanes3.txt |
| `make fill` | the reference model's mean slice fill over the clip set |
| `make synth` | ASAP7 synthesis of the default build and its slow-corner timing, 11 minutes at three parts at a time under a load average of about 7 on 8 cores, at most 2.5 GB (`SYNTH_FLAT=1` also times the whole netlist in one OpenSTA run, which needs about 9 GB) |
| `make synth-unit UNIT=name` | synthesis and timing of one unit |
| `make netlist-test` | reset and functional tests of the synthesized netlist, about 90 minutes with its targets run side by side and at most 4.9 GB per build (`NETLIST_PARAMS="NUM_LANES=3"` and `SYNTH_WORK` for the three-lane build) |
| `make pnr` | the OpenROAD flow on ASAP7, unit by unit, with power from a traced simulation |

## Measured results

Every figure below was measured by the make target or script named beside it,
on the commit that its row names. The 8K rows without the proxy are of
commit fedef45. The other duty and 8K rows come from the proxy RTL (commit
e9d6e44), which the three-lane logic has since changed in every unit while
keeping the default build's logic (section Release 1.0). Every commit named
below predates the changes of rsl_csr and rsl_pack_wr at commits 6e7e8d8,
aeb058e and dc1547e.
Simulation figures come from Verilator at the RTL. Timing figures before
placement come from synthesis only.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per 8x8 block, 8192 x 4320 4:2:2 10-bit frame, slice width 8, 200-cycle read latency, 10% write backpressure | at most 4.4 | 4.29 on commit fedef45 (the three-lane logic in every unit), 4,744,873 cycles, the same as on the proxy and alpha RTL and in release 1.0 | `make test-top-long TB_LONG_SET=perf_8k` (perf_8k_sw8) |
| Cycles per 8x8 block, the same frame at slice width 1 | at most 4.4 | 4.33 (4,788,223 cycles) on commit fedef45, as on the proxy RTL and before it | `make test-top-long TB_LONG_SET=perf_8k` (perf_8k_sw1) |
| Cycles per 8x8 block, 8192 x 4320 4:2:2 10-bit interlaced frame woven from two testsrc2 frames, top field first, slice widths 8 and 1, same latency and backpressure | at most 4.4 | 4.18 at slice width 8 (4,618,843 cycles), 4.29 at slice width 1 (4,745,726), on commit fedef45 as on the proxy RTL and before it | `make test-top-long TB_LONG_SET=perf_8k` (perf_8k_il_sw8, perf_8k_il_sw1) |
| Cycles per 8x8 block over the blocks of both frames, 8192 x 4320 4:2:2 10-bit descriptor with the proxy, slice widths 8 and 1, 200-cycle read latency, 10% write backpressure, proxy RTL (commit e9d6e44) | at most 4.4 | 4.31 at slice width 8 (5,964,651 cycles for 1,382,400 blocks), 4.33 at slice width 1 | `make test-top-long TB_LONG_SET=proxy_long` (perf_8k_proxy_sw8, perf_8k_proxy_sw1) |
| Cycles per 8x8 block, 3840 x 2160 4:2:2 10-bit frames, slice width 8, 200-cycle read latency, 10% write backpressure, proxy RTL | at most 4.4 (stated for 8K 4:2:2) | 4.17 over two frames (4.19 and 4.16), as before the proxy stream. With the proxy, 4.19 over the blocks of both frames of two descriptors (4.20 and 4.19) | `make test-duty-4k` (duty_4k, duty_4k_proxy) |
| Cycles per 8x8 block, 1920 x 1080, 4:2:2 at slice widths 8 and 1, 4:4:4 at width 8 | at most 4.4 (stated for 8K 4:2:2) | 4.29 each | `make test-top-long` (perf_1080_*) |
| Cycles per 8x8 block of each build, one 512 x 128 4:2:2 frame, start-up included | at most 4.4 for the default build only | default 4.97, NUM_COUNTERS = 4 9.05, MAX_SLICE_MB = 1 4.89, 2 4.79, 4 4.80, AXI_DATA_W = 128 8.83, MAX_WIDTH = 512 4.97 | `make test` (build_speed) |
| DCT coefficients within 1 LSB of SciPy's orthonormal dctn, rounded (10,000 blocks) | at least 99.9% | 100% | `make test-dct` |
| DCT largest error | at most 2 LSB | 1 LSB | `make test-dct` |
| DCT mean error | within 0.01 LSB | +0.00003 LSB | `make test-dct` |
| Mean slice fill at the middle rate, 33 clips at slice widths 8 and 1 | at least 93% | 95.8%, over the 64.3% of slices that the definition counts | `make fill` |
| Mean slice fill over every slice with a positive budget (not the format's figure) | none | 81.6% | `make fill` |
| Slices of the clip set where a scale below the chosen one also fits | none | 7 (0.008%) | `make fill` |
| Clock-enable duty, 3840 x 2160 4:2:2 10-bit at 60 frames per second, middle rate, slice width 8, 200-cycle read latency, 10% write backpressure, proxy RTL | at most 35% | 24.99% and 24.90% over two frame periods, of 210,317 flops (alpha and proxy off, their regions never enabled), and 29.29% and 29.26% with the proxy on. Before the proxy stream it was 25.93% and 25.84% of 191,492 flops, so in enabled flops the duty without the proxy rose by 5.8% (known issues) | `make test-duty-4k` (duty_4k, duty_4k_proxy), weights from `make region-flops` |
| Region enables after the block goes idle | none after 64 cycles | no ACTIVITY count of the 26 regions moved over the idle rest of either frame period (about 4.9 million cycles each, or 4.6 million with the proxy, starting about 1,000 cycles after the last port activity), nor after reset | `make test-duty-4k` (duty_4k, duty_4k_proxy) |
| Samples per clock into the DCT after the first macroblock row, 200-cycle read latency | 16 | 15.85 (4:2:2), 15.90 (4:4:4), progressive and across the field boundary of an interlaced frame alike, again on commit 663bd50 | `make test-front` |
| Samples per clock into the DCT after the first macroblock row, three-lane build, 512-bit read bus, 200-cycle read latency | 24 in 4:4:4, 16 in 4:2:2 | 23.64 in 4:4:4, missed (known issues), and 16.00 in 4:2:2, progressive and across the field boundary alike, on commit 663bd50 (23.53 before its early take of the readers). The slice buffer fill waits for the coding reader, and a buffer goes round the four stages in 1,040 cycles, 260 per group against 256 at the fill | `make test-front-lanes3` (not in `make test`) |
| Line coverage of rtl/, unit and top-level tests merged, the alpha coder's and the proxy unit tests and the `lanes3` set of the three-lane build included | at least 90% | 100% (4,905 of 4,905) in the 8-core CI run of commit fdbf04e | `make coverage` after `make test` |
| Branch coverage of rtl/, same tests | at least 90% | 99.75% (1,969 of 1,974) in the same run | `make coverage` after `make test` |
| Test-plan cover points hit | all | 167 of 167 in the same run, the ten points of the three-lane paths (the luma pairing, the 16-write peak, padded reader words, 4 KB splits of 512-bit reads and five of the slice buffer checkers) among them | `make coverage` after `make test` |
| Mutants killed or proved equivalent | every row, at most two waived | 60 rows: 54 killed, 5 proved equivalent, 1 waived (m32, reason in the table), in the CI runs of commit c051db6 and of commit fdbf04e (8 cores), each row against the one build of its test that its run needs. Rows m61 to m72 on the three-lane lines, run by hand on three-lane unit builds: 11 killed, m62 proved equivalent. `make ci` leaves these twelve rows out and names each in its log, because their eight baselines do not fit the CI time on 2 cores (known issues) | `make mutants` |
| Formal proofs | every task decided | 76 of 76 tasks pass in the 8-core CI run of commit fdbf04e (439 s with 8 jobs, `chain_lanes24` 439 s), the 26 proof-size tasks of `pack_wr_order` among them | `make formal` |
| Worst setup slack, whole design at 360 MHz, ASAP7 slow corner, after synthesis, counters as timing models, rsl_alpha and rsl_proxy included, proxy RTL (commit e9d6e44) | at least 0 | +1200 ps (rsl_csr's flush register to an ACTIVITY counter of rsl_pwr). Synthesis took 15.5 minutes at a load average of about 12 on 8 cores | `make synth` |
| Worst setup slack, whole netlist in one OpenSTA run, counters included, proxy RTL (commit e9d6e44) | at least 0 | +1207 ps (the DCT's read bank select to the column pass of lane 0), 2,956,633 cells, 223,144 flops, 77 macros (9.5 GB peak, 7.1 minutes of timing). +1207 ps on the RTL before the proxy stream | `make synth SYNTH_FLAT=1` |
| Worst setup slack of one counter on its own, ports at the constraint budgets, commit b57da58 | at least 0 | +525 ps (an operand enable to the multiplier of rsl_qmul) | `make synth` |
| Worst setup slack, whole design at 360 MHz, ASAP7 slow corner, after synthesis, counters as timing models, this tree's RTL (commit b57da58) | at least 0 | +1190 ps (rsl_csr's flush register to an ACTIVITY counter of rsl_pwr), 2,950,692 cells, 223,149 flops, 77 macros (rsl_csr 29,800 cells, rsl_pack 114,085). Synthesis took 829 s at two parts at a time beside layouts, and timing 140 s | `make synth` |
| Cells, flops and RAM macros of the default build, proxy RTL (commit e9d6e44) | none | 2,956,633 cells, 223,144 flops, 77 macros (rsl_proxy 44,600 cells, 6,570 flops, 8 macros; rsl_fetch 39,760 cells, 5,420 flops, 12 macros; rsl_pack 113,975 cells, 20,353 flops) | `make synth` |
| Worst setup slack per unit at 360 MHz, ASAP7 slow corner, after synthesis (an earlier RTL, not re-run) | at least 0 | +427 ps (rsl_pack) to +1593 ps (rsl_csr) | `make synth-unit UNIT=...` |
| rsl_code netlist in its own testbench | pass | 207,240 codes, none failed | `make netlist-code` |
| Counter netlist from unknown state in Icarus | every output known after reset | known | `make netlist-reset-counter` |
| Units as netlists in the RTL top level, four bit-exact 128 x 64 frames (4:2:2 10-bit at slice width 8, 4:4:4 12-bit at slice width 1, 4:2:2 10-bit with alpha at slice width 4, decoded alpha equal to the source, and 4:2:2 10-bit interlaced, bottom field first, at slice width 2), in groups: rsl_alpha; rsl_ent, rsl_csr and rsl_pwr; rsl_quant and rsl_dct; rsl_sbuf, rsl_pack, rsl_qsearch and rsl_fetch; counter 0 of each bank | pass | every group passes | `make netlist-top` |
| Units as netlists started from unknown state in Icarus, in three groups (rsl_alpha with the second) | every VALID, READY and interrupt output known after reset | known in every group | `make netlist-reset` |
| Counter bank testbench with counter 0 as a netlist | pass | 5,904 checks, none failed, on commit b57da58 | `make netlist-rcount` |
| Every netlist target above, on the netlists of `make synth` of this tree's RTL (commit b57da58) | pass | every target and group passes, the proxy frame of netlist-top included. The targets ran as separate invocations in two streams beside layouts, the large netlist-top group split into rsl_sbuf, rsl_pack, and rsl_qsearch with rsl_fetch, with Verilator builds of 281 to 513 s at up to 4.2 GB | `make netlist-test` |
| Netlist targets of the three-lane build, on the netlists of `make synth SYNTH_PARAMS="NUM_LANES=3"` of commits 5cf3292 and ad9791e, which predate the changes of rsl_csr and rsl_pack_wr at commits 6e7e8d8, aeb058e and dc1547e | pass | the six netlist-reset groups, netlist-reset-counter, netlist-code, netlist-rcount and all nine netlist-top groups pass, each netlist-top group with 6 of 6 frames. The groups of rsl_quant, rsl_ent and rsl_pwr, rsl_sbuf and one counter of each bank ran on commit fbb89e8 with up to 10 GB per build (Three-lane build) | `make netlist-test NETLIST_PARAMS="NUM_LANES=3"` |
| CI run on 2 cores, `bash .ci/run` on a clean clone with an empty HOME, `CI_NPROC=2` and the run pinned to two cores | within the 120-minute CI limit | 122.1 minutes (7,323 s) on commit 53708d8, with layouts on the other six cores, a miss (Known issues, CI time). Later commits leave the three-lane sets out on two cores, which has not been timed | `.ci/run` |
| CI run on 8 cores, `bash .ci/run` on a clean clone with an empty HOME | 30 minutes | 33.4 minutes (2,003 s) on commit 8b189f1, beside a layout on 2 threads for its first 6 minutes: formal, then lint, elaboration, the tests and the mutant rows to 1,992 s, then coverage (4,921 of 4,921 lines, 1,972 of 1,976 branches, 167 of 167 cover points). A miss of the aim (Known issues, CI time) | `.ci/run` |

The fill figure follows the definition in the bitstream format document: it
leaves out slices coded at scale 1, which cannot spend more, and slices
whose budget is not positive. On this clip set that is 35.7% of all slices:
many testsrc2 slices reach scale 1, and the noise clips overrun their target
even at scale 64. The bitstream of every encoded frame is bit-exact with
the C reference model, so the model's fill figures are the hardware's.

The duty figure weighs each region's enabled fraction, read from the
ACTIVITY registers, by the region's flops from dv/tb/region_flops.txt, and
counts every flop outside the gated regions as enabled in every cycle. The
whole frame period is simulated, so nothing is extrapolated.

The whole netlist (2.86 million cells, 4.48 million on three lanes) fits
in neither Verilator nor Icarus here, so the netlist tests replace groups
of units of the RTL top level by their netlists, and take the counter
banks one counter at a time. The
Verilator runs model the two sequential cells of the netlist (DFFHQx4 and
ICGx1) behaviourally, because with the stock models Verilator let RTL logic
read a netlist flop's new value on the edge that wrote it.

## Layout

`make pnr` takes every block of `PNR_BLOCKS` (syn/pnr/pnr.mk) through the
stock OpenROAD flow on ASAP7 with one config (syn/config.mk) and one SDC
(syn/constraint.sdc), and signs each block off at the WC and BC corners. A
block passes when every net is routed, the router leaves no DRC violation,
neither corner has negative setup or hold slack, and no more of its flops
go without clip activity than syn/pnr/untraced_flops.txt allows. `make
pnr-lanes3` does the same for `PNR_LANES3_BLOCKS`, the blocks that are new
or wider on the three-lane build, each with the parameters of its instance
there. `FLOW_HOME` must point at the flow, and you can name your own list:

```
make pnr PNR_BLOCKS="rsl_csr rsl_proxy"
```

Each step runs on `PNR_CORES` threads (3 by default). syn/pnr/layout.sh
writes each block to build/pnr, syn/pnr/signoff.sh times and measures it,
and syn/pnr/report.py writes the summary to build/pnr/report.md.

### Constraints

The SDC sets a period of 2,776 ps (360.2 MHz, rounded down to a whole
picosecond so that the traced clips can be written in picoseconds), with
50 ps of clock uncertainty for setup and 20 ps for hold. Every data input
and every output has a maximum delay of 30% of the period (833 ps), so two
neighbouring units split the period between them. For hold, an output must
not change earlier than 5% of the period (139 ps) after the clock edge at
the root, and an input is repaired for data that arrive that early. Inputs
therefore have a minimum delay of 139 ps and outputs one of -139 ps, and the
hold budgets of two neighbouring blocks compose at BC whatever their
insertion delays are. The interface document gives you the same budgets for
your interconnect (section Ports). A sub-module whose clock gate sits in its
parent has a gated clock input (gclk), which the SDC clocks with the same
period and phase as clk.

These constraints date from commit 3c2bea8. A layout run before it used a
2,780 ps period, a minimum input delay of 278 ps and no output hold budget,
and does not sign a block off.

### Blocks

syn/pnr/layout.sh lays a block out whole when it has at most 70,000 cells
after the flow's synthesis (`PNR_MAX_CELLS`), and stops a larger one. The
units are covered as follows.

| Unit | Laid out as | Reason |
|---|---|---|
| rsl_pwr, rsl_csr, rsl_qsearch, rsl_fetch, rsl_proxy | whole | |
| rsl_ent | rsl_code, rsl_tokenize, rsl_chain, rsl_ent_pack and rsl_ent_word | past the cell limit |
| rsl_quant and each counter of rsl_rcount (132,255 cells) | rsl_qpre, rsl_qmul and the shared rsl_code, rsl_tokenize and rsl_chain | past the cell limit |
| rsl_dct | rsl_dct_lane | past the cell limit |
| rsl_pack (about 114,000 cells) | `rsl_fifo:WIDTH=256,DEPTH=16` for the four beat FIFOs of its write master rsl_pack_wr (103,465 cells), and `rsl_fifo:WIDTH=288,DEPTH=4` for its FIFO of single-beat write data | past the cell limit |
| rsl_sbuf (about 66,000 cells) | rsl_sbuf_bank, rsl_sbuf_rd and rsl_sbuf_wr | split while the limit was 40,000, and kept so |
| rsl_alpha (68,604 cells) | rsl_alpha_token, rsl_alpha_chain, rsl_alpha_word, rsl_alpha_pack, rsl_alpha_buf and rsl_alpha_code | laid out whole, its token logic crowded the input pins and global routing overflowed |
| rsl_fetch on three lanes (57,962 cells, 24 ring macros) | rsl_fetch_seq, rsl_fetch_walk, rsl_fetch_ring, rsl_fetch_rd, rsl_fetch_fmt, rsl_fetch_alpha and its row queue `rsl_fifo:WIDTH=648,DEPTH=4` | the two-lane unit peaked at 19.7 GB in detailed routing, close to the 23 GB of the layout machine |
| rsl_proxy on three lanes (52,058 cells) | rsl_proxy_mean, rsl_proxy_plane, `rsl_proxy_plane:CHROMA=1` and rsl_proxy_drain | the two-lane unit peaked at 21.5 GB in detailed routing |

One entry stands for instances that are alike (the four beat FIFOs, the
four fetch walkers and rings, the four line averagers, the two proxy planes
of each kind) and takes the activity of the first of them. rsl_code takes
no lane count, so its two-lane layout covers both builds.
`rsl_sbuf_rd3` is laid out as the coarse reader and again with
`AHEAD_ROWS=64` as a reader with its read-ahead FIFO, whose words are
macros. The proxy's sub-modules take no lane count, but the two-lane build
lays out rsl_proxy whole, so they are in the three-lane list.

No layout covers the logic that rsl_ent, rsl_dct, rsl_quant, rsl_rcount,
rsl_sbuf, rsl_alpha and rsl_pack hold beside their sub-modules (their clock
gates, FIFOs and ROMs). In rsl_alpha that is its two clock gates, the alpha
size FIFO of four groups and the stream joins, about 4,800 cells. In
rsl_pack it is the header, slice-size and index logic, and the logic and
smaller FIFOs of rsl_pack_wr beside the FIFO blocks, about 22,000 cells. On
three lanes the sub-modules of rsl_fetch leave out its clock gate, busy_reg,
error_reg and clear_hold_reg, the chroma and field size arithmetic, the
issue credit compare and the AXI constants (about 110 cells and 3 flops),
and those of rsl_proxy leave out its clock gate, the stream fork with its
room checks, the proxy tile marking of the fetch places and the three-lane
chroma split (about 2,300 cells and 135 flops). These counts come from the
flow's synthesis at commit 8fd42b8.

### Block settings

| Block | Setting in syn/config.mk | Reason |
|---|---|---|
| every block | `CORE_UTILIZATION` 40, `PLACE_DENSITY` 0.60, `MACRO_PLACE_HALO` 2 2, `SETUP_SLACK_MARGIN` and `HOLD_SLACK_MARGIN` 20 ps, `TNS_END_PERCENT` 100 | every violation is repaired, with a small margin for the router's detours |
| every block | `SKIP_REPORT_METRICS` 1 | syn/pnr/signoff.tcl times the final layout again and needs none of the flow's stage reports |
| rsl_ent_word, both builds | `CORE_UTILIZATION` 30, `PLACE_DENSITY` 0.45 | at 40% and 0.60 its word shifters left 2,082 router violations with no global-routing overflow |
| rsl_pwr, rsl_alpha_code, rsl_ent_word, `rsl_fetch_alpha:RD_DATA_W=512`, rsl_tokenize (both builds, run at 20 ps on two lanes), rsl_proxy_plane (both kinds, not run with it), rsl_fifo (every size, run with it at 648 x 4 only) | `HOLD_SLACK_MARGIN` 40 ps | at 20 ps output ports of each were up to 4 ps short at BC after detailed routing |
| rsl_sbuf_bank, rsl_sbuf_bank3, rsl_alpha_buf | `HOLD_BUFFER_PERCENT` 100, which skips the stock repair at the clock tree and runs syn/pnr/hold_cts.tcl after it | their inputs write RAM macros directly, and each such input bit needs 100 to 160 ps of hold delay at BC |
| `rsl_fetch_seq:RD_DATA_W=512,NUM_LANES=3`, `rsl_fetch_rd:RD_DATA_W=512`, `rsl_fetch_alpha:RD_DATA_W=512`, rsl_tokenize (both builds), rsl_proxy_plane (both kinds), rsl_fifo (every size) | `HOLD_BUFFER_PERCENT` 100, as above | the hold delay of their outputs needs more buffers than the stock budget of a fifth of their instances, in the last four at a 40 ps margin |
| rsl_sbuf_bank3 | `CORE_UTILIZATION` 25 | room for those hold buffers beside the macro pins |
| rsl_fetch, two lanes | `MACRO_PLACEMENT_TCL` syn/pnr/fetch_macros.tcl | the macro placer puts the ring macros at the die edges with their clock pins out, and the clock tree then delays every register tree to match |
| `rsl_fetch_ring:RD_DATA_W=512` | syn/pnr/fetch_ring_macros_lanes3.tcl, `CORE_UTILIZATION` 30 | at 40% with the macros 3 um inside the core, detailed placement at the clock tree found no site for 26 input buffers between the macros and the die edge |
| rsl_proxy | syn/pnr/proxy_macros.tcl | the macro placer put the alpha plane's two buffers face to face, and global routing overflowed between their read data pins |
| rsl_proxy_plane, both kinds | syn/pnr/proxy_plane_macros.tcl | the macro placer puts the plane's two buffers face to face, as in the whole unit |
| rsl_fetch with `NUM_LANES=3` | syn/pnr/fetch_macros_lanes3.tcl | not in either list, see below |

syn/pnr/hold_cts.tcl repairs hold with the margins of syn/config.mk in up
to four rounds of `HOLD_BUFFER_PERCENT` of the instances each, and then legalizes
the buffers. A round stops with an error when it reaches its buffer count,
so the script catches it and starts the next round from the larger
instance count.

syn/pnr/fetch_macros.tcl places the twelve ring macros of the two-lane
rsl_fetch (luma, Cb, Cr and alpha) in two rows of three facing pairs, luma
and Cr at the bottom and Cb and alpha at the top. Each macro is flipped so
that its clock and control pins face the core across a 28 um channel. Its
positions are fixed for the 311.4 um die of the unit before the proxy
stream (37,571 cells), and the unit now has 39,590 cells after the flow's
synthesis, so check them against the floorplan before you rerun it.

On three lanes a ring slot holds its 512-bit word in two 256 x 256 macros
side by side. syn/pnr/fetch_ring_macros_lanes3.tcl places the six slot
macros of one ring as facing pairs, slots 0 and 1 at the two bottom corners
with their clock corners up and slot 2 centred at the top with its clock
corner down, 12 um inside the core. syn/pnr/fetch_macros_lanes3.tcl places
all 24 macros of the whole three-lane rsl_fetch from its core area, four
pairs in a row at the bottom and top core edges and two at each side edge,
and stops if the core leaves less than 10 um between pairs. No list takes
that block any longer, and the script last ran, through the floorplan step
only, at commit 1507e8e.

syn/pnr/proxy_macros.tcl stands the eight tile buffer macros of rsl_proxy
in two columns at the left and right core edges, each with its pin edge
facing the open core. syn/pnr/proxy_plane_macros.tcl puts the two buffers
of one plane at the bottom left and the top right, with their pin edges
facing the open core and their clock and control pins toward the core
middle.

### Power and activity

Power is OpenSTA's total at WC with the activity of a traced top-level
simulation. `make pnr` builds a traced testbench in tb-vcd of the build
folder and codes a 128 x 32 4:2:2 testsrc2 clip at slice width 1 (16
slices, 2,821 cycles, `PNR_CLIP`). The alpha sub-modules take the same clip
with its luma as the alpha plane (`PNR_ALPHA_CLIP`), and rsl_proxy the same
clip coded with its proxy (`PNR_PROXY_CLIP`, 4,172 cycles), because the
clip alone leaves the proxy idle. The three-lane blocks take a second
testbench, built with NUM_LANES=3 in tb-vcd-lanes3, which codes the clip in
4:4:4 12-bit to load all three lanes (2,868 cycles) and again with its
proxy for the proxy blocks (4,225 cycles). It places every plane and stride
on 64 bytes.

Each block takes the activity of its instance named in syn/pnr/pnr.mk
(`PNR_SCOPE_*`). The counter banks are not traced, so the counters'
sub-modules take the activity of the same modules in rsl_ent and rsl_quant.
rsl_quant weights with two-lane rsl_qpre units on every build, so the
three-lane rsl_qpre takes that of the coarse bank's own rsl_qpre, which the
three-lane testbench also traces. The 4:4:4 clip has no alpha plane, so
rsl_fetch_alpha is traced but idle.

The activity is annotated at every port and at every flop output whose name
matches the RTL register. A memory that synthesis widened to fewer, wider
words has its flops mapped back to the RTL word and bit, and a flop without
a register name that drives an output port takes the port's activity.
Every other net keeps OpenSTA's propagated activity. `make pnr` and `make
pnr-flops` (which needs only the flow's synthesis) fail a block with more
untraced flops than syn/pnr/untraced_flops.txt allows. That file gives each
block's count and reason, mostly synthesis copies of a FIFO read pointer or
of another register and bits of a state register that synthesis recodes
one-hot.

### Running a layout

Detailed routing takes most of the time and memory, and `make pnr` measured
peaks of 5.9 GB for rsl_sbuf_rd (19,458 cells, commit 50cbd32), 12.6 GB for
rsl_qpre (44,776 cells, commit 8fd42b8) and 21.5 GB for rsl_proxy with its
eight macros (44,255 cells, commit d229768). You should route a block of
more than 30,000 cells with no other large job on the machine.

`syn/pnr/layout.sh build/pnr BLOCK` continues a stopped layout from its last
finished step. `make pnr-stage PNR_BLOCKS=...` times a layout that stopped
before routing ended at the last step it finished (placement, clock tree or
global routing), with the wires estimated from that step, and writes its
slacks and clock-tree lines as the sign-off does.

### Results

The table lists every entry of `PNR_BLOCKS` and then every entry of
`PNR_LANES3_BLOCKS`. Only the rows with a commit were laid out on the
current constraints. Their figures come from the scripts that `make pnr`
runs (syn/pnr/layout.sh, signoff.sh and report.py, with the clips of `make
pnr-vcd` and `make pnr-vcd-lanes3`), started block by block with
syn/config.mk of that commit, on RTL that is that of this tree. Where two
commits are named, the block's two attempts ran on them. Slacks are the worst after detailed routing unless the row says
otherwise, power is the VCD total, hold buffers are those inserted at the
clock tree and after global routing, and run time is the sum of the flow's
step times.

| Block | Commit | Cells after the flow's synthesis | Setup WNS at WC (ps) | Hold WNS at BC (ps) | Power at WC (mW) | Hold buffers | Result | Run time |
|---|---|---|---|---|---|---|---|---|
| rsl_sbuf_bank | c379539 | 1,510 | +1226 | +7 | 13.623 | 4,742 | pass, all 769 flops with clip activity | 48 min, 1 thread |
| rsl_code | 3c2bea8 | 2,898 | +1088 | +11 | 0.156 | 195 | pass, all 157 flops with clip activity | 8 min, 2 threads |
| rsl_alpha_token | 3c2bea8 | 5,070 | +1303 | +6 | 0.597 | 846 | pass, 817 of 821 flops with clip activity | 13 min, 2 threads |
| rsl_fifo:WIDTH=288,DEPTH=4 | 3c2bea8 | 5,982 | +955 | +0 | 0.773 | 299 | pass, 1,161 of 1,163 flops with clip activity | 13 min, 2 threads |
| rsl_tokenize | 3c2bea8 | 6,020 | +1176 | +3 | 0.758 | 1,415 | pass, all 888 flops with clip activity | 17 min, 2 threads |
| rsl_pwr | 2f5a157 | 6,536 | +626 | +17 | 0.703 | 321 | pass, all 994 flops with clip activity | 20 min, 2 threads |
| rsl_alpha_chain | 3c2bea8 | 8,276 | +1159 | +4 | 0.649 | 842 | pass, all 867 flops with clip activity | 25 min, 2 threads |
| rsl_alpha_word | 3c2bea8 | 8,924 | +1052 | +5 | 0.549 | 1,116 | pass, all 573 flops with clip activity | 44 min, 2 threads |
| rsl_alpha_pack | 3c2bea8 | 11,118 | +1003 | +3 | 0.537 | 938 | pass, all 594 flops with clip activity | 50 min, 2 threads |
| rsl_sbuf_wr | 3c2bea8 | 11,646 | +594 | -2 | 1.175 | 1,416 | miss after two attempts, best -2 ps of hold slack at BC at the output wr_data[106] | 52 min, 2 threads |
| rsl_alpha_buf | 61f2819 | 14,496 | | | | 4,533 | miss after two attempts, best +20 ps of hold slack at BC after the repair at the clock tree, where detailed placement then found no site beside the macro pins for 219 of the hold buffers | 3 min to the clock tree, 2 threads |
| rsl_alpha_code | b60dc17 | 15,947 | +1090 | +16 | 0.842 | 1,714 | pass, all 987 flops with clip activity | 37 min, 2 threads |
| rsl_ent_word | 6f3d577 | 17,628 | +334 | +20 | 1.081 | 1,799 | pass, all 1,105 flops with clip activity | 68 min, 2 threads |
| rsl_sbuf_rd | b60dc17 | 19,458 | +705 | +3 | 1.576 | 147 | pass, 2,112 of 2,118 flops with clip activity | 46 min, 2 threads |
| rsl_fifo:WIDTH=256,DEPTH=16 | 6f3d577 | 21,381 | +619 | +13 | 2.689 | 841 | pass, 4,111 of 4,115 flops with clip activity | 47 min, 2 threads |
| rsl_ent_pack | ebb007e | 28,734 | +877 | +5 | 1.468 | 109 | pass, 1,691 of 1,694 flops with clip activity | 72 min, 2 threads |
| rsl_csr | ffed9a8 | 30,324 | +629 | +13 | 4.500 | 1,019 | pass, 5,067 of 5,070 flops with clip activity | 64 min, 2 threads, 5 in detailed routing |
| rsl_qsearch | 61f2819 | 32,098 | +587 | +27 | 3.393 | 2,240 | pass, 4,973 of 4,994 flops with clip activity | 48 min, 2 threads, 5 in detailed routing |
| rsl_qmul | 61f2819 | 34,885 | +470 | +3 | 1.333 | 79 | pass, all 994 flops with clip activity | 33 min, 2 threads, 5 in detailed routing |
| rsl_dct_lane | b57da58 | 37,092 | +266 | +20 | 1.911 | 787 | pass, all 4,689 flops with clip activity | 45 min, 2 threads, 5 in detailed routing |
| rsl_fetch | | | | | | | not laid out on the current constraints | |
| rsl_chain | b60dc17 | 42,608 | +1054 | +27 | 3.051 | 3,109 | pass, all 3,798 flops with clip activity | 56 min, 2 threads, 5 in detailed routing |
| rsl_proxy | | | | | | | not laid out on the current constraints | |
| rsl_qpre | 7acff6e | 44,776 | +1050 | +4 | 1.247 | 942 | pass, all 1,035 flops with clip activity | 46 min, 2 threads, 5 in detailed routing |
| rsl_fetch_seq:RD_DATA_W=512,NUM_LANES=3 | b57da58 | 1,240 | +495 | +7 | 0.087 | 315 | pass, all 120 flops with clip activity | 7 min, 1 thread |
| rsl_fetch_walk:RD_DATA_W=512 | 61f2819 | 2,795 | +798 | +8 | 0.161 | 226 | pass, all 241 flops with clip activity | 15 min, 1 thread |
| rsl_proxy_mean | b57da58 | 2,976 | +979 | +10 | 0.168 | 556 | pass, all 241 flops with clip activity | 13 min, 1 thread |
| rsl_sbuf_bank3 | b510524 | 3,385 | | | | about 7,000 | miss after two attempts, at 40% and at 25% utilization detailed placement found no site beside the macro pins for some hold buffers | 6 min to the clock tree |
| rsl_fetch_ring:RD_DATA_W=512 | | | | | | | not laid out on the current constraints | |
| rsl_fetch_rd:RD_DATA_W=512 | 7acff6e | 4,084 | +517 | +6 | 0.579 | 1,910 | pass, 851 of 855 flops with clip activity | 35 min, 1 thread |
| rsl_fetch_fmt:RD_DATA_W=512,NUM_LANES=3 | b57da58 | 5,894 | +406 | +6 | 0.207 | 532 | pass, all 292 flops with clip activity | 41 min, 1 thread |
| rsl_proxy_plane | b60dc17 | 6,159 | +1104 | -0.1 | 2.899 | | not signed off: its first attempt ended with -0.1 ps of hold slack at BC at the output room after routing, and a second, with the settings now in syn/config.mk, has not run | 44 min, 1 thread |
| rsl_proxy_plane:CHROMA=1 | b60dc17 | 7,536 | +940 | +16 | 3.160 | 321 | pass, 1,851 of 1,852 flops with clip activity | 49 min, 1 thread |
| rsl_fetch_alpha:RD_DATA_W=512 | 6f3d577, ebb007e | 7,903 | +534 | -1 | 0.897 | 1,747 at the second | miss after two attempts, best -0.7 ps of hold slack at BC at the output m_tag[5] after routing at a 20 ps margin. The second, at 40 ps, stopped at the clock tree at the repair's buffer limit. The config now also repairs it in rounds, which has not run | 35 min, 1 thread |
| rsl_tokenize:NUM_LANES=3 | aaf02b2 | 9,132 | +1142 | +20 | 1.176 | 2,774 | pass, all 1,321 flops with clip activity | 41 min, 1 thread |
| rsl_proxy_drain | ebb007e | 10,445 | +699 | +3 | 1.005 | 24 | pass, 1,494 of 1,496 flops with clip activity | 35 min, 1 thread |
| rsl_fifo:WIDTH=648,DEPTH=4 | 17d5b26 | 13,382 | +633 | +17 | 1.823 | 4,987 | pass, 2,601 of 2,603 flops with clip activity | 29 min, 2 threads |
| rsl_ent_word:NUM_LANES=3 | | | | | | | not laid out on the current constraints | |
| rsl_sbuf_rd3:AHEAD_ROWS=64 | | | | | | | not laid out on the current constraints | |
| rsl_sbuf_rd3 | | | | | | | not laid out on the current constraints | |
| rsl_ent_pack:NUM_LANES=3,SIDE_W=20 | | | | | | | not laid out on the current constraints | |
| rsl_qmul:NUM_LANES=3 | | | | | | | not laid out on the current constraints | |
| rsl_sbuf_wr3 | | | | | | | not laid out on the current constraints | |
| rsl_qpre:NUM_LANES=3 | | | | | | | not laid out on the current constraints | |
| rsl_chain:NUM_LANES=3 | | | | | | | not laid out on the current constraints | |

The clock trees of the blocks that pass are given below after detailed
routing, for the layouts of the table above. They come from the
`clock_tree` lines that `make pnr` writes to each block's sign-off report
(build/pnr/<entry>/signoff.txt), which hold each tree's sinks and its
earliest and latest clock arrival at WC and at BC. Insertion delay is the
latest arrival at a sink, measured from the block's clock port, and skew
is the spread of arrivals over the sinks. The other blocks have no
clock-tree figures on the current constraints.

| Block | Clock | Sinks | Insertion delay at WC (ps) | Skew at WC (ps) | Insertion delay at BC (ps) | Skew at BC (ps) |
|---|---|---|---|---|---|---|
| rsl_sbuf_bank | clk | 1 | 0 | 0 | 0 | 0 |
| rsl_sbuf_bank | gclk | 396 | 208 | 39 | 126 | 26 |
| rsl_code | clk | 157 | 120 | 4 | 53 | 3 |
| rsl_alpha_token | clk | 821 | 159 | 7 | 76 | 6 |
| rsl_fifo:WIDTH=288,DEPTH=4 | clk | 1,163 | 135 | 8 | 69 | 7 |
| rsl_tokenize | clk | 888 | 138 | 11 | 71 | 8 |
| rsl_pwr | clk | 994 | 143 | 8 | 72 | 6 |
| rsl_alpha_chain | clk | 867 | 142 | 11 | 73 | 8 |
| rsl_alpha_word | clk | 573 | 126 | 9 | 66 | 6 |
| rsl_alpha_pack | clk | 594 | 130 | 11 | 68 | 8 |
| rsl_csr | clk | 4,815 | 280 | 25 | 158 | 15 |
| rsl_qsearch | clk | 4,994 | 231 | 25 | 130 | 15 |
| rsl_qmul | clk | 994 | 186 | 13 | 105 | 9 |
| rsl_dct_lane | clk | 2 | 105 | 32 | 60 | 17 |
| rsl_dct_lane | u_lane_gate.u_icg | 3,614 | 327 | 41 | 177 | 29 |
| rsl_dct_lane | u_row_gate.u_icg | 1,075 | 300 | 18 | 157 | 14 |
| rsl_chain | clk | 3,798 | 250 | 24 | 141 | 16 |
| rsl_sbuf_rd | clk | 480 | 132 | 12 | 68 | 8 |
| rsl_sbuf_rd | gclk | 1,638 | 184 | 23 | 98 | 14 |
| rsl_alpha_code | clk | 987 | 171 | 16 | 91 | 9 |
| rsl_fetch_seq:RD_DATA_W=512,NUM_LANES=3 | clk | 120 | 131 | 5 | 56 | 4 |
| rsl_fetch_walk:RD_DATA_W=512 | clk | 3 | 57 | 0 | 30 | 0 |
| rsl_fetch_walk:RD_DATA_W=512 | gclk | 238 | 126 | 5 | 61 | 4 |
| rsl_proxy_mean | clk | 241 | 129 | 4 | 63 | 3 |
| rsl_fetch_rd:RD_DATA_W=512 | clk | 343 | 142 | 8 | 69 | 6 |
| rsl_fetch_rd:RD_DATA_W=512 | gclk | 512 | 160 | 8 | 75 | 6 |
| rsl_fetch_fmt:RD_DATA_W=512,NUM_LANES=3 | clk | 4 | 57 | 0 | 30 | 0 |
| rsl_fetch_fmt:RD_DATA_W=512,NUM_LANES=3 | gclk | 288 | 141 | 12 | 67 | 8 |
| rsl_proxy_plane:CHROMA=1 | clk | 1,342 | 223 | 25 | 124 | 14 |
| rsl_ent_word | clk | 1,105 | 162 | 24 | 89 | 19 |
| rsl_fifo:WIDTH=256,DEPTH=16 | clk | 4,115 | 200 | 14 | 111 | 10 |
| rsl_proxy_drain | clk | 1,496 | 168 | 11 | 88 | 6 |
| rsl_ent_pack | clk | 1,694 | 201 | 26 | 112 | 14 |
| rsl_tokenize:NUM_LANES=3 | clk | 1,321 | 172 | 14 | 91 | 8 |
| rsl_qpre | clk | 1,035 | 203 | 28 | 118 | 19 |
| rsl_fifo:WIDTH=648,DEPTH=4 | clk | 2,603 | 178 | 13 | 95 | 8 |

## Known issues

See [Known issues](doc/known_issues.rst).
