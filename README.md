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
Of the blocks that the interlaced frames changed, every one passes `make pnr`
except rsl_fetch, which is listed in the Layout section and the known issues
with its best figures.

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
tile every 16 macroblocks. `make test TB_LANES_SETS=` leaves the build out
if the CI time cannot take it. The set passes 91 of 91 bit-exact on this
tree's RTL (commit b544315), in 10 minutes with two jobs beside two
layouts, the model, clips and the testbench with coverage built first.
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
counter input does not match the lane count. The three-lane netlist of this
tree's RTL has 4,482,765 cells (201,067 in one counter), so its groups
hold at most about 260,000 cells. netlist-top runs six frames of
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
three-lane build is built and tested, and part of its blocks have been
laid out (see their sections and Layout). The known issues
hold no missing feature of release 1.0, no data corruption and no hang.

The sign-off runs stand as follows. On the RTL before the proxy stream,
`make synth` and `make synth SYNTH_FLAT=1` time the whole design at 360 MHz
with no negative setup slack at the slow corner, `make netlist-test` passes
with the units as netlists in groups and each counter bank represented by
one counter, and `make pnr` passes on every block as the Layout section
takes it, rsl_fetch included, which passed on that RTL with all twelve of
its ring macros placed. The proxy stream then changed rsl_fetch (the place
fields of its two output streams), rsl_csr, rsl_pack, rsl_pwr (one more
region) and rsl_venc, and added rsl_proxy.

On this tree's RTL (commit 121293e, the same as today's rtl/), `make
synth` gives +1190 ps at the slow corner, and every target of `make
netlist-test` passes on its netlists: each netlist-top group with its five
frames (the proxy frame among them), the three netlist-reset groups, and
the counter targets (netlist-reset-counter, netlist-code, netlist-rcount).
They ran as separate invocations, the large netlist-top group split into
its four units, with the testbench of that commit and the netlist tools of
today. The Verilator builds took 230 to 713 s at up to 4.3 GB.

On the proxy RTL (commit e9d6e44) these passed: `make synth` and `make
synth SYNTH_FLAT=1` (+1200 and +1207 ps), the `perf_8k` set and `duty_4k`
with their earlier cycle counts, the 8K proxy rating and `duty_4k_proxy`,
the netlist-top groups of rsl_ent, rsl_csr and rsl_pwr and of rsl_quant
and rsl_dct with the new proxy frame, and `make pnr` of rsl_pwr. These did
not pass or did not run, and are listed in the known issues
(quarter-resolution proxy sign-off, Layout). On this tree's RTL `make
pnr` passes on rsl_proxy, with its eight tile buffer macros placed by
syn/pnr/proxy_macros.tcl, and on the two FIFO blocks that now stand for
rsl_pack, rsl_csr passes on its split RTL (commit 19870c1), and the
`perf_8k` set gives its earlier cycle counts.

- `make pnr` of rsl_fetch, a miss after two attempts, in hold repair at
  the clock tree and then in global routing.
- The logic of rsl_pack and rsl_pack_wr beside the FIFO blocks of
  rsl_pack_wr, about 22,000 cells, which is not laid out, because the
  proxy stream grew rsl_pack past 70,000 cells.
- The whole netlist in one simulation, and either counter bank whole as a
  netlist (it fits in neither simulator here).

Later changes on this tree (the split of rsl_csr into its register file,
queue, frame and result modules, the CONFIG register and the three-lane
logic of the units) keep the default build's logic. Each changed unit at
NUM_LANES = 2 is compared with its RTL before the change (Verification
runs, section Two-lane equivalence, says which run proved which unit, and
Known issues lists what is still open).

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
`lanes3`. `make ci TB_LANES_SETS=` leaves the three-lane build out of the
tests and the coverage merge. `make mutants` plants each deliberate one-line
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
on the commit that its row names. The 8K rows without the proxy are of this
tree's RTL. The other duty and 8K rows come from the proxy RTL (commit
e9d6e44), which the three-lane logic has since changed in every unit while
keeping the default build's logic (section Release 1.0).
Simulation figures come from Verilator at the RTL. Timing figures before
placement come from synthesis only.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per 8x8 block, 8192 x 4320 4:2:2 10-bit frame, slice width 8, 200-cycle read latency, 10% write backpressure | at most 4.4 | 4.29 on this tree's RTL (commit fedef45, the three-lane logic in every unit), 4,744,873 cycles, the same as on the proxy and alpha RTL and in release 1.0 | `make test-top-long TB_LONG_SET=perf_8k` (perf_8k_sw8) |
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
| Worst setup slack of one counter on its own, ports at the constraint budgets | at least 0 | +528 ps | `make synth` |
| Worst setup slack, whole design at 360 MHz, ASAP7 slow corner, after synthesis, counters as timing models, this tree's RTL (commit 121293e: the three-lane logic in every unit, the split rsl_csr, the CONFIG register) | at least 0 | +1190 ps (rsl_csr's flush register to an ACTIVITY counter of rsl_pwr), 2,951,940 cells, 223,144 flops, 77 macros. Synthesis took 2 h 4 min on a 2-core machine, at the lowest priority beside a CI run and four testbench builds | `make synth` |
| Cells, flops and RAM macros of the default build, proxy RTL (commit e9d6e44) | none | 2,956,633 cells, 223,144 flops, 77 macros (rsl_proxy 44,600 cells, 6,570 flops, 8 macros; rsl_fetch 39,760 cells, 5,420 flops, 12 macros; rsl_pack 113,975 cells, 20,353 flops) | `make synth` |
| Worst setup slack per unit at 360 MHz, ASAP7 slow corner, after synthesis (an earlier RTL, not re-run) | at least 0 | +427 ps (rsl_pack) to +1593 ps (rsl_csr) | `make synth-unit UNIT=...` |
| rsl_code netlist in its own testbench | pass | 207,240 codes, none failed | `make netlist-code` |
| Counter netlist from unknown state in Icarus | every output known after reset | known | `make netlist-reset-counter` |
| Units as netlists in the RTL top level, four bit-exact 128 x 64 frames (4:2:2 10-bit at slice width 8, 4:4:4 12-bit at slice width 1, 4:2:2 10-bit with alpha at slice width 4, decoded alpha equal to the source, and 4:2:2 10-bit interlaced, bottom field first, at slice width 2), in groups: rsl_alpha; rsl_ent, rsl_csr and rsl_pwr; rsl_quant and rsl_dct; rsl_sbuf, rsl_pack, rsl_qsearch and rsl_fetch; counter 0 of each bank | pass | every group passes | `make netlist-top` |
| Units as netlists started from unknown state in Icarus, in three groups (rsl_alpha with the second) | every VALID, READY and interrupt output known after reset | known in every group | `make netlist-reset` |
| Counter bank testbench with counter 0 as a netlist | pass | 4,264 checks, none failed | `make netlist-rcount` |
| Every netlist target above, on the netlists of `make synth` of this tree's RTL (commit 121293e) | pass | every target and group passes, the proxy frame of netlist-top included. The targets ran as separate invocations, two or three side by side on a 2-core machine, the group of rsl_sbuf, rsl_pack, rsl_qsearch and rsl_fetch split into its four units, with the testbench of that commit and the netlist tools of today, about 50 minutes from first start to last finish. Verilator builds took 230 to 713 s at up to 4.3 GB, the Icarus reset builds 50 to 83 s at up to 4.3 GB | `make netlist-test` |
| Netlist targets of the three-lane build, on the netlists of `make synth SYNTH_PARAMS="NUM_LANES=3"` of this tree's RTL | pass | the six netlist-reset groups, netlist-reset-counter, netlist-code, netlist-rcount and all nine netlist-top groups pass, each netlist-top group with 6 of 6 frames. The groups of rsl_quant, rsl_ent and rsl_pwr, rsl_sbuf and one counter of each bank ran on commit fbb89e8 with up to 10 GB per build (Three-lane build) | `make netlist-test NETLIST_PARAMS="NUM_LANES=3"` |
| CI run on 2 cores, `bash .ci/run` on a clean clone with an empty HOME, on a 2-core machine | within the 120-minute CI limit | 98.8 minutes (5,931 s, 9,104 CPU-seconds) on commit c051db6, with other work held to a few percent of the cores: formal 532 s (50 tasks), then lint, elaboration, the tests and the 60 mutant rows (5,206 s of the run), coverage from 5,924 s. A clean-clone run of commit 121293e (the 26 proof-size tasks of `pack_wr_order` added, the three-lane top level merged, mutant runs stopped at their first failed case) passed every step in 7,611 s, formal 76 of 76 in 1,078 s, but it is no measure of the CI time: other work ran beside it, and the mutant copies, each in its own session, were held at the lowest priority with that work for most of the run. The tree since adds the `lanes3` set to `make test` and leaves the three-lane mutant rows out of `make ci`. On that tree (commit d1c5209) the CI run that landed it, on a clean clone of a 2-core machine with an empty HOME, passed in 102.2 minutes (6,129 s), 18 minutes inside the limit | `.ci/run` |
| CI run on 8 cores, `bash .ci/run` on a clean clone with an empty HOME | 30 minutes | 41.5 minutes (2,491 s) on commit 79bf8c4, with the 91-test `lanes3` set and the three-lane elaboration, beside a layout on 2 threads for its first 12 minutes and another on 1 thread throughout (load average 12 to 14): formal 76 of 76 in 674 s, lint, elaboration, the tests and the 60 mutant rows (882 s of them) to 2,481 s, then coverage (4,910 of 4,910 lines, 1,969 of 1,974 branches, 167 of 167 cover points). Before that, 30.7 minutes (1,844 s) on commit fdbf04e (the commits after it change documents and remove a stray coverage data file), the final steps and sign-off of a small layout beside its first four minutes: formal 76 of 76 in 439 s (`chain_lanes24` 439 s), lint, elaboration, the tests and the 60 mutant rows (776 s of them) to 1,841 s, then coverage | `.ci/run` |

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

`make pnr` takes each block through the stock OpenROAD flow on ASAP7 from
one config (syn/config.mk) and one SDC (syn/constraint.sdc) at 360 MHz,
with separate minimum and maximum delays on every port, and signs it off at
the WC and BC corners. The SDC sets a period of 2,776 ps. Every port has a
maximum delay of 30% of the period and a hold budget of 5% (139 ps): an
output must not change earlier than 139 ps after the clock edge, and an
input is repaired for data that arrive that early, so the budgets of two
neighbouring blocks compose at BC whatever their insertion delays are.
The rows of the tables below whose commit is 3c2bea8 or later were laid
out on this SDC. Every other row was laid out on the earlier one, which set
2,780 ps, a minimum input delay of 278 ps and a minimum output delay of 0,
and does not sign off a block on the current constraints.

These blocks were laid out on the current constraints, with syn/config.mk
of the commit named, on RTL that is that of this tree. Hold buffers are the
count inserted at the clock tree and after global routing.

| Block | Commit | Cells after layout | Setup WNS at WC (ps) | Hold WNS at BC (ps) | Power at WC (mW) | Hold buffers | Result | Run time |
|---|---|---|---|---|---|---|---|---|
| rsl_code | 3c2bea8 | 2,995 | +1088 | +11 | 0.156 | 195 | pass, all 157 flops with clip activity | 8 min on 2 threads |
| rsl_alpha_token | 3c2bea8 | 6,123 | +1303 | +6 | 0.597 | 846 | pass, 817 of 821 flops with clip activity | 13 min on 2 threads |
| rsl_fifo:WIDTH=288,DEPTH=4 | 3c2bea8 | 6,636 | +955 | +0 | 0.773 | 299 | pass, 1,161 of 1,163 flops with clip activity | 13 min on 2 threads |
| rsl_tokenize | 3c2bea8 | 7,772 | +1176 | +3 | 0.758 | 1,415 | pass, all 888 flops with clip activity | 17 min on 2 threads |
| rsl_pwr | 2f5a157 | 6,691 | +626 | +17 | 0.703 | 321 | pass on the second attempt, with hold repaired at a 40 ps margin. The first, at 20 ps, ended with -1 ps at the output gate_en[16] | 20 min on 2 threads |
| rsl_alpha_chain | 3c2bea8 | 9,152 | +1159 | +4 | 0.649 | 842 | pass, all 867 flops with clip activity | 25 min on 2 threads |
| rsl_alpha_word | 3c2bea8 | 9,949 | +1052 | +5 | 0.549 | 1,116 | pass, all 573 flops with clip activity | 44 min on 2 threads |
| rsl_alpha_pack | 3c2bea8 | 11,805 | +1003 | +3 | 0.537 | 938 | pass, all 594 flops with clip activity | 50 min on 2 threads |
| rsl_sbuf_bank | c379539 | 7,237 | +1226 | +7 | 13.623 | 4,742 | pass on the third run, with hold repaired in rounds by syn/pnr/hold_cts.tcl. The first stopped at the clock tree at the repair's buffer limit (-45 ps left), and the second at a buffer budget that the repair does not take | 48 min on 1 thread |
| rsl_sbuf_wr | 3c2bea8, a8ddda0 | 12,700 | +594 | -2 | 1.175 | 1,416 | miss after two attempts. The first, with a 20 ps hold margin, ended with -2 ps at BC at the output wr_data[106] after detailed routing. The second, with a 40 ps margin, stopped at the clock tree at the repair's buffer limit with -23 ps left at wr_ce[1] | 52 min on 2 threads, then 7 min to the clock tree |
| rsl_csr | ffed9a8 | 30,324 after synthesis | +624 after global routing | +25.5 after global routing | | 1,019 | through global routing only, on this tree's rsl_csr RTL (the event order at the ports and the submit during the head's load). Its detailed route was not run, because it needs most of the machine and the CI run held it. The slacks are from `make pnr-stage`, with the wires estimated from global routing | 15 min to global routing on 2 threads |
| rsl_sbuf_bank3 | b510524 | | | | | about 7,000 | miss after two attempts: at 40% and at 25% utilization hold repair at the clock tree placed its buffers, but detailed placement found no site for some of them beside the macro pins | 6 min each to the clock tree |
| rsl_alpha_buf | 3c2bea8 | | | | | 3,593 | first attempt stopped at the clock tree at the repair's buffer limit, hold WNS -96 ps at the write data of a group RAM. It now repairs in rounds, not run yet | 4 min to the clock tree |

Every row that passes has no router DRC violation and every net routed.
Power takes the activity of the clips described below. The other blocks of
both tables have not been laid out on the current constraints. A block of up to 70,000 cells after synthesis is
laid out whole. A larger unit is taken by its sub-modules, and so are
rsl_sbuf (about 66,000 cells), whose parts were signed off while the limit
was 40,000, and rsl_alpha (68,604), whose global routing overflowed at its
input pins when it was laid out whole. No block is laid out at a reduced size. Power is OpenSTA's
total at WC with the activity of a 128 x 32 4:2:2 testsrc2 clip at slice
width 1 (16 slices, 2,821 cycles), taken from its VCD at every port and
every flop output whose name matches the RTL register. A memory that
synthesis widened to fewer, wider words has its flops mapped back to the
RTL word and bit. Every row that
passes has no negative setup or hold slack at either corner, no router DRC
violation and every net routed.

Detailed routing takes most of the time and memory. rsl_ent_word and
rsl_sbuf_rd (about 18,000 cells each) peaked at 5.7 and 6.1 GB in it, and
rsl_ent_word at 30% utilization held 7 GB in its second iteration. A block
of 60,000 cells needs about 18 GB, so you should route a block past 40,000
cells with no other layout running. `make pnr-stage PNR_BLOCKS=...` times
a layout that stopped before routing ended at the last step it finished
(placement, clock tree or global routing), with the wires estimated from
that step.

| Block | Laid out as | Cells after the flow's synthesis | Setup WNS at WC (ps) | Hold WNS at BC (ps) | Power at WC (mW) | Result | Run time and machine load |
|---|---|---|---|---|---|---|---|
| rsl_sbuf_bank | part of rsl_sbuf, whole | 1,510 | +1412 | +31 | 13.559 | pass on this RTL, and again on this tree's RTL (commit 50cbd32) with the same slacks and 13.558 mW, in 10 min on 2 threads with a peak of 3.4 GB | 18 min with a peak of 3.4 GB on 2 threads, load average 8 to 10 on 8 cores |
| rsl_code | part of rsl_ent and of every counter, whole | 2,898 | +1091 | +47 | 0.157 | pass | not recorded |
| rsl_code | part of rsl_ent and of every counter, whole, this tree's RTL (commit 8fd42b8) | 2,898 | +1092 | +30 | 0.156 | pass: no router DRC violation, every net routed, all 157 flops with clip activity | 17 min on 1 thread with a peak of 1.3 GB, beside four other layouts and the unit tests of other work, load average 10 to 14 on 8 cores |
| rsl_pwr | unit, whole | 6,536 (6,235 before the proxy stream) | +701 | +31 | 0.701 | pass on the proxy RTL (+710 and +31 before it) | 48 min on 2 threads with a peak of 3.0 GB, load average 12 to 25 on 8 cores |
| rsl_tokenize | part of rsl_ent and of every counter, whole | 6,058 | +1241 | +23 | 0.754 | pass | not recorded |
| rsl_tokenize | part of rsl_ent and of every counter, whole, this tree's RTL (commit 8fd42b8) | 6,020 | +1180 | +22 | 0.760 | pass: no router DRC violation, every net routed, all 888 flops with clip activity | 31 min on 1 thread with a peak of 2.4 GB, beside four other layouts, load average 10 to 14 on 8 cores |
| rsl_sbuf_wr | part of rsl_sbuf, whole | 11,646 (10,561 before the interlaced frames) | +666 | +30 | 1.157 | pass on this RTL | 46 min with a peak of 4.5 GB on 2 threads, load average 6 to 9 on 8 cores |
| rsl_sbuf_wr | part of rsl_sbuf, whole, this tree's RTL (commit 50cbd32) | 11,646 | +666 | +30 | 1.151 | pass: no router DRC violation, every net routed, 1,455 of 1,524 flops with clip activity, as before | 30 min on 2 threads with a peak of 4.4 GB, beside the layouts of rsl_sbuf_rd and the three-lane blocks |
| rsl_ent_word | part of rsl_ent, whole, at 30% utilization and 0.45 placement density | 17,628 | +354 | +30 | 1.057 | pass: its router violations fell from 8,250 after the first detailed-routing iteration through 1,889, 1,485, 74, 4 and 4 to none | 87 min with a peak of 7.2 GB, beside the rsl_chain route for its first hour, load average 7 to 18 on 8 cores |
| rsl_sbuf_rd | part of rsl_sbuf, whole | 19,458 (18,582 before the alpha plane) | +697 | +28 | 1.557 | pass on this RTL | 47 min with a peak of 6.1 GB on 2 threads, its detailed route beside those of rsl_dct_lane and rsl_qsearch, load average about 8 on 8 cores |
| rsl_sbuf_rd | part of rsl_sbuf, whole, this tree's RTL (commit 50cbd32) | 19,458 | +697 | +28 | 1.566 | pass: no router DRC violation, every net routed, 2,112 of 2,118 flops with clip activity | 35 min on 2 threads with a peak of 5.9 GB, beside the layouts of rsl_sbuf_wr and rsl_sbuf_bank3, load average about 5 on 8 cores |
| rsl_fifo:WIDTH=256,DEPTH=16 | part of rsl_pack_wr, whole: its four beat FIFOs, with the activity of the first bitstream FIFO | 21,381 | +684 | +29 | 2.698 | pass on this tree's RTL (commit d229768): no router DRC violation, every net routed, 4,111 of 4,115 flops with clip activity, clock tree of 4,115 sinks with 201 ps of insertion delay and 16 ps of skew at WC | 47 min on 2 threads with a peak of 6.8 GB, beside the three-lane 8K runs at a load average of about 15 on 8 cores |
| rsl_csr | unit, whole | 24,082 (21,862 before the alpha plane) | +773 | +2 | 3.679 | pass on this RTL, with 2 ps of hold slack at BC: its router violations fell from 7,049 after the first detailed-routing iteration through 816, 555 and 8 to none | 35 min with a peak of 9.8 GB: 12 min to global routing on 2 threads, then 22 min of detailed routing on 6 threads beside the 2-core CI run. A first detailed route on 2 threads, beside both CI runs, was stopped after its first iteration (about 50 min) and started again on 6 threads |
| rsl_csr | unit, whole, split RTL (commit 19870c1: rsl_csr_regs, rsl_csr_queue, rsl_csr_frame, rsl_csr_result, CONFIG and the plane alignment check) | 30,326 (32,118 after layout) | +814 | +15 (+79 at WC) | 4.469 | pass: no router DRC violation, every net routed, 5,062 of 5,065 flops with clip activity; clock tree 4,810 sinks, insertion delay 319 ps at WC | 237 min on 2 threads of a 2-core machine, most of it beside CI runs that held the cores first |
| rsl_ent_pack | part of rsl_ent, whole | 28,588 | +893 | +22 | 1.441 | pass | 121 min with a peak of 7.5 GB, beside two other detailed routes at a load average of about 10 on 8 cores |
| rsl_qsearch | unit, whole | 32,098 (29,059 before the alpha plane) | +574 | +27 | 3.406 | pass on this RTL: its router violations fell from 6,904 after the first detailed-routing iteration through 599, 290, 4, 2 and 2 to none | 36 min with a peak of 10.4 GB: 16 min to global routing on 2 threads beside the 8K simulations, then 19 min of detailed routing on 6 threads beside the rsl_sbuf_rd and rsl_csr routes, load average about 8 on 8 cores |
| rsl_qmul | part of rsl_quant and of every counter, whole | 34,885 | +469 | +30 | 1.349 | pass | 87 min with a peak of 8.9 GB, beside two other detailed routes at a load average of about 10 on 8 cores |
| rsl_qmul | part of rsl_quant and of every counter, whole, this tree's RTL (commit 8fd42b8) | 34,885 | +469 | +30 | 1.349 | pass: no router DRC violation, every net routed, all 994 flops with clip activity. Its first detailed route was ended by the out-of-memory killer at 10.4 GB beside three other routes, and the second finished alone among the large blocks | 28 min of flow time with a peak of 10.1 GB: 14 min to global routing on 2 threads, then 15 min of detailed routing and finishing on 5 threads beside the rsl_ent_word:NUM_LANES=3 route |
| rsl_dct_lane | part of rsl_dct, whole | 37,092 | +276 | +18 | 1.900 | pass on this RTL: its router violations fell from 7,836 after the first detailed-routing iteration through 736, 383 and 7 to none | 39 min with a peak of 12.2 GB: 16 min to global routing on 3 threads beside the 8K simulations, then 21 min of detailed routing on 6 threads beside the rsl_sbuf_rd route, load average about 8 on 8 cores |
| rsl_fetch | unit, whole, with all twelve ring macros placed by syn/pnr/fetch_macros.tcl | 37,571 (48,683 after layout) | +155 | +10 (+83 at WC) | 11.854 | pass on the RTL before the proxy stream: no router DRC violation, every net routed, 9,612 hold buffers placed at the clock tree. Its router violations fell from 14,384 after the first detailed-routing iteration through 2,475 and 2,080 to none. The first attempt was ended by the out-of-memory killer in detailed routing at 19.4 GB | 109 min of flow time, 77 min of it detailed routing on 6 threads with a peak of 19.7 GB, beside testbench builds at a load average of 5 to 22 on 8 cores |
| rsl_fetch | unit, whole, proxy RTL (commit e9d6e44) | 39,961 | | | | miss after two attempts. The first stopped in hold repair at the clock tree when it reached its buffer limit (10,607 hold buffers, hold WNS -123 ps at the R data register, 2,374 failing endpoints). The second repaired with a budget of 35% of the instances and closed hold at the clock tree with 10,909 buffers, but global routing ended with overflow on 961 gcell edges, every one at the die edge where `m_axi_rdata` enters (x 300 to 306 um, y 200 to 260 um), crowded by the hold buffer chains of the R data register | 11 min to the clock tree in the first, 48 min to the end of global routing in the second, on 6 threads at a load average of 12 to 25 on 8 cores |
| rsl_proxy | unit, whole, proxy RTL (commit e9d6e44) | 44,365 | | | | not finished: the first attempt closed hold at the clock tree with 4,548 hold buffers and ended in global routing with overflow on 29 gcell edges, between the read data pins of the alpha plane's two buffer macros, which the macro placer put face to face | 104 min to the end of global routing on 3 threads, beside the 8K simulations, netlist builds and unit tests at a load average of about 24 on 8 cores |
| rsl_proxy | unit, whole, this tree's RTL (commit d229768), its eight tile buffer macros placed by syn/pnr/proxy_macros.tcl | 44,255 (49,216 after layout) | +593 | +19 (+63 at WC) | 3.358 (from the proxy clip) | pass on the second attempt: global routing without overflow, hold closed at the clock tree with 3,801 buffers, router violations from 12,589 after the first detailed-routing iteration through 1,421, 812 and 16 to none, no router DRC violation, every net routed, 8,586 of 8,592 flops with clip activity. Its first detailed route, on 6 threads, was ended by the out-of-memory killer at 20.7 GB | 85 min of flow time, 21 min to global routing on 2 threads beside the three-lane 8K runs and 60 min of detailed routing on 3 threads with a peak of 21.5 GB, the machine otherwise idle |
| rsl_chain | part of rsl_ent and of every counter, whole | 42,608 | +1147 | +28 | 3.020 | pass on the third attempt of this pass: its router violations fell from 12,737 after the first iteration through 1,805, 1,288, 28, 3 and 3 to none. The first two routes were ended by the out-of-memory killer at about 12.2 GB, while rsl_ent_word and later rsl_alpha_buf routed beside them and testbenches were compiled | 57 min of detailed routing on 3 threads with a peak of 12.2 GB, beside placement and global routing of smaller blocks and unit tests, load average 7 to 11 on 8 cores |
| rsl_chain | part of rsl_ent and of every counter, whole, this tree's RTL (commit 8fd42b8) | 42,608 | +1147 | +28 | 3.020 | pass: its router violations fell from 12,737 after the first detailed-routing iteration through 1,805, 1,288, 28, 3 and 3 to none, every net routed, all 3,798 flops with clip activity | 65 min of flow time with a peak of 12.8 GB: 32 min to global routing on 2 threads (held for about 12 min of it while other routes needed the memory), then 34 min of detailed routing and finishing on 5 threads beside small layouts |
| rsl_qpre | part of rsl_quant and rsl_rcount, whole | 44,776 (46,983 before the interlaced frames) | +1030 | +30 | 1.254 | pass on this RTL | 33 min with a peak of 13.0 GB on 6 threads, its detailed route beside unit tests, a testbench build and `make synth`, load average about 7 on 8 cores |
| rsl_qpre | part of rsl_quant and rsl_rcount, whole, this tree's RTL (commit 8fd42b8) | 44,776 | +1030 | +30 | 1.254 | pass: its router violations fell from 10,620 after the first detailed-routing iteration through 1,376, 1,003, 21 and 4 to none, every net routed, all 1,035 flops with clip activity | 44 min with a peak of 12.6 GB: 19 min to global routing on 2 threads, then 26 min of detailed routing and finishing on 5 threads, the only route on the machine |
| rsl_pack_wr | part of rsl_pack | 56,816 before the proxy stream, 103,465 on this tree's RTL | | | | laid out within rsl_pack before the proxy stream, and now by its FIFO blocks | |
| rsl_fifo:WIDTH=288,DEPTH=4 | part of rsl_pack_wr, whole: its FIFO of single-beat write data | 5,982 | +923 | +32 | 0.770 | pass on this tree's RTL (commit d229768): no router DRC violation, every net routed, 1,161 of 1,163 flops with clip activity | 20 min on 1 thread with a peak of 2.3 GB, beside the rsl_proxy layout |
| rsl_pack | unit, whole (holds rsl_pack_wr) | 66,988 (66,846 on the alpha RTL) | +321 | +31 | 7.047 | pass on this RTL, on the third attempt: its router violations fell from 17,926 after the first detailed-routing iteration through 2,216, 1,423, 35, 4 and 4 to none. The first two, on the alpha RTL and on this RTL, were stopped in or before detailed routing, once for memory and once by a machine restart | 55 min with a peak of 20.2 GB on 6 threads, the machine alone but for a traced simulation during placement: 40 min of detailed routing |
| rsl_alpha | unit, whole, before it was taken by its sub-modules | 68,604 | +24 after the clock tree | +20 after the clock tree | not measured | miss after two attempts: the first was ended by a machine restart, and global routing of the second ended with overflow on 30 gcell edges (19 horizontal, 11 vertical, 16% of the routing resources in use), where the token logic crowds the input pins at the left die edge | 45 min to the clock tree and 29 min of global routing, peak 1.7 GB, load average about 10 on 8 cores |
| rsl_alpha_token | part of rsl_alpha, whole | 5,070 | +1341 | +28 | 0.594 | pass | 18 min with a peak of 3.3 GB, load average 10 to 17 on 8 cores |
| rsl_alpha_chain | part of rsl_alpha, whole | 8,276 | +1138 | +30 | 0.646 | pass | 26 min with a peak of 3.1 GB, load average about 10 on 8 cores |
| rsl_alpha_word | part of rsl_alpha, whole | 8,924 | +1037 | +25 | 0.538 | pass | 29 min with a peak of 3.5 GB, load average about 10 on 8 cores |
| rsl_alpha_pack | part of rsl_alpha, whole | 11,118 | +1017 | +30 | 0.536 | pass | 37 min with a peak of 4.1 GB, load average about 10 on 8 cores |
| rsl_alpha_buf | part of rsl_alpha, whole (its four group RAMs are macros) | 14,496 | +618 | +28 | 6.194 | pass on this RTL: its router violations fell from 4,093 after the first detailed-routing iteration through 797, 540, 30, 4, 1 and 1 to none | 70 min with a peak of 10.3 GB, of which 55 min of detailed routing on 2 threads beside smaller routes and synthesis, load average 4 to 10 on 8 cores |
| rsl_alpha_code | part of rsl_alpha, whole | 15,947 | +1098 | +29 | 0.831 | pass | 43 min with a peak of 6.4 GB, its detailed route beside the 8-core CI run, load average about 10 on 8 cores |

The proxy stream has grown rsl_pack to about 114,000 cells, 103,465 of them
in its write master rsl_pack_wr, so rsl_pack is now taken by the FIFOs of
rsl_pack_wr. Its four beat FIFOs (two for the bitstream and two for proxy
bursts, 21,381 cells each) are laid out once as
`rsl_fifo:WIDTH=256,DEPTH=16` with the activity of the first bitstream
FIFO, and the FIFO of single-beat write data (5,982 cells) as
`rsl_fifo:WIDTH=288,DEPTH=4`. The rsl_pack row above comes from the RTL
before the proxy stream.

Insertion delay is the latest clock arrival at a sink, measured from the
block's clock port, and skew is the spread of arrivals over the sinks. The
figures below come from the `clock_tree` lines that `make pnr` and
`make pnr-stage` write.

| Block | Clock tree | Sinks | Insertion delay at WC (ps) | Skew at WC (ps) | Insertion delay at BC (ps) | Skew at BC (ps) | Measured after |
|---|---|---|---|---|---|---|---|
| rsl_alpha | behind u_coder_gate | 4,912 | 746 | 86 | 444 | 65 | the clock tree |
| rsl_alpha | behind u_buffer_gate | 2,637 | 691 | 129 | 442 | 130 | the clock tree |
| rsl_alpha | clk, to the two gates | 2 | 364 | 221 | 217 | 119 | the clock tree |
| rsl_dct_lane | behind u_lane_gate | 3,614 | 317 | 36 | 168 | 24 | routing |
| rsl_dct_lane | behind u_row_gate | 1,075 | 298 | 18 | 155 | 12 | routing |
| rsl_dct_lane | clk, to the two gates | 2 | 105 | 32 | 60 | 17 | routing |
| rsl_proxy | behind u_gate | 6,552 | 410 | 82 | 267 | 82 | routing, this tree's RTL |
| rsl_proxy | clk, to the gate | 1 | 12 | 0 | 11 | 0 | routing, this tree's RTL |
| rsl_fifo:WIDTH=256,DEPTH=16 | clk | 4,115 | 201 | 16 | 111 | 12 | routing, this tree's RTL |
| rsl_fifo:WIDTH=288,DEPTH=4 | clk | 1,163 | 135 | 8 | 69 | 7 | routing, this tree's RTL |
| rsl_fetch | behind u_gate | 4,102 | 612 | 114 | 362 | 79 | routing, RTL before the proxy stream (834 ps at WC after the clock tree; 4,775 sinks on the proxy RTL) |
| rsl_fetch | clk, to the gate and the ungated flops | 595 | 677 | 558 | 383 | 312 | routing, RTL before the proxy stream (834 ps at WC after the clock tree) |
| rsl_pack | behind u_gate | 11,535 | 330 | 24 | 178 | 15 | routing, this RTL |
| rsl_pack | clk, to the gate | 1 | 14 | 0 | 13 | 0 | routing, this RTL |
| rsl_sbuf_rd | clk | 480 | 136 | 16 | 71 | 11 | routing |
| rsl_sbuf_rd | gclk | 1,638 | 182 | 18 | 97 | 13 | routing |
| rsl_ent_word | clk | 1,105 | 158 | 20 | 87 | 16 | routing |
| rsl_alpha_token | clk | 821 | 164 | 10 | 77 | 7 | routing |
| rsl_alpha_chain | clk | 867 | 143 | 15 | 75 | 11 | routing |
| rsl_alpha_word | clk | 573 | 122 | 7 | 64 | 5 | routing |
| rsl_alpha_pack | clk | 594 | 133 | 9 | 69 | 8 | routing |
| rsl_alpha_code | clk | 987 | 174 | 18 | 94 | 12 | routing |
| rsl_ent_pack | clk | 1,694 | 198 | 29 | 109 | 16 | routing |
| rsl_qmul | clk | 994 | 191 | 16 | 109 | 11 | routing |
| rsl_chain | clk | 3,798 | 252 | 30 | 142 | 17 | routing |
| rsl_qpre | clk | 1,035 | 200 | 28 | 116 | 19 | routing, this RTL |
| rsl_sbuf_wr | gclk | 1,505 | 172 | 16 | 92 | 11 | routing |
| rsl_sbuf_wr | clk | 19 | 65 | 4 | 37 | 3 | routing |
| rsl_sbuf_bank | gclk | 396 | 216 | 42 | 127 | 20 | routing |
| rsl_qsearch | clk | 4,994 | 234 | 27 | 133 | 17 | routing |
| rsl_csr | clk | 3,684 | 284 | 30 | 160 | 18 | routing |
| rsl_alpha_buf | clk | 2,637 | 285 | 83 | 175 | 23 | routing |

The rows marked pass on this RTL were laid out from the RTL before the proxy
stream. The proxy stream then changed rsl_fetch, rsl_csr, rsl_pack and
rsl_pwr, whose later rows are marked with their RTL, and the three-lane
work gave many units a lane count while keeping their two-lane logic
(Known issues, Two-lane equivalence). rsl_proxy, the two FIFO blocks of
rsl_pack_wr and the three sub-modules of rsl_sbuf pass on this tree's RTL. Run time is the sum of
the elapsed times that the flow's step logs give. The rsl_alpha
sub-modules take their power from the same clip with its luma as the alpha
plane (`PNR_ALPHA_CLIP`). rsl_proxy takes its power from the same clip
coded with its proxy (`PNR_PROXY_CLIP`, 4,172 cycles), because the clip
alone leaves the proxy idle. The units are covered as follows.

- Laid out whole: rsl_pwr, rsl_csr, rsl_fetch, rsl_qsearch and rsl_proxy.
- By sub-module: rsl_pack (the two FIFO blocks of rsl_pack_wr),
  rsl_sbuf (rsl_sbuf_bank, rsl_sbuf_rd and rsl_sbuf_wr),
  rsl_ent (rsl_code, rsl_tokenize, rsl_ent_word, rsl_ent_pack and
  rsl_chain), rsl_dct (rsl_dct_lane), rsl_alpha (rsl_alpha_token,
  rsl_alpha_chain, rsl_alpha_code, rsl_alpha_pack, rsl_alpha_word and
  rsl_alpha_buf), and rsl_quant and the counters of rsl_rcount (rsl_qmul,
  rsl_qpre and the shared rsl_code, rsl_tokenize and rsl_chain).
- Not laid out: the logic that rsl_ent, rsl_dct, rsl_quant, rsl_rcount,
  rsl_sbuf and rsl_alpha hold beside these sub-modules (their clock gates,
  FIFOs and ROMs). In rsl_alpha that is its two clock gates, the alpha size
  FIFO of four groups and the stream joins, about 4,800 of its 68,604
  cells. In rsl_pack it is the header, slice-size and index logic, and
  the logic and smaller FIFOs of rsl_pack_wr beside the two FIFO blocks,
  about 22,000 of its 114,000 cells.

`make pnr-lanes3` (and `make pnr-flops-lanes3`) takes the blocks that are
new or wider on the three-lane build (`PNR_LANES3_BLOCKS` in
syn/pnr/pnr.mk), each with the parameters that its instance has there.
Their activity comes from a second traced testbench, built with
NUM_LANES=3 in tb-vcd-lanes3 of the build folder, which codes the same
clip in 4:4:4 12-bit to load all three lanes (2,868 cycles), and again
with the proxy for rsl_proxy (4,225 cycles). The testbench places every
plane and stride of that build on 64 bytes. rsl_quant weights with
two-lane rsl_qpre units on every build, so the three-lane rsl_qpre takes
the activity of the coarse counter bank's own rsl_qpre, which this
testbench also traces. rsl_code takes no lane count, so its two-lane
layout covers both builds. Every block is below 70,000 cells after the
flow's synthesis. rsl_fetch and rsl_proxy are taken by their sub-modules,
and every other block is laid out whole.

| Block | Laid out as | Cells after the flow's synthesis | Setup WNS at WC (ps) | Hold WNS at BC (ps) | Power at WC (mW) | Result | Run time and machine load |
|---|---|---|---|---|---|---|---|
| rsl_sbuf_bank3 | part of rsl_sbuf | 3,385 | +1227 | +31 | 18.144 | pass on commit 50cbd32: no router DRC violation, every net routed, all 1,025 flops with clip activity, its gated tree of 528 sinks at 256 ps of insertion delay and 68 ps of skew at WC | 29 min on 1 thread with a peak of 4.8 GB |
| rsl_tokenize:NUM_LANES=3 | part of rsl_ent and of every counter | 9,132 | +1165 | +22 | 1.168 | pass: no router DRC violation, every net routed, all 1,321 flops with clip activity, 165 of them through the output port that they drive | 44 min on 1 thread with a peak of 3.2 GB, beside four other layouts |
| rsl_ent_word:NUM_LANES=3 | part of rsl_ent, at 30% utilization and 0.45 placement density | 25,372 | +320 | +24 | 1.429 | pass: its router violations fell from 13,937 after the first detailed-routing iteration through 3,278, 2,844 and 142 to none, every net routed, all 1,361 flops with clip activity | 90 min with a peak of 9.2 GB: 12 min to global routing, then 80 min of detailed routing and finishing, on 2 threads beside the rsl_qmul and rsl_qpre routes |
| rsl_sbuf_rd3:AHEAD_ROWS=64 | part of rsl_sbuf, a reader with its read-ahead FIFO | 37,365 |  |  |  | not laid out yet |  |
| rsl_sbuf_rd3 | part of rsl_sbuf, the coarse reader | 38,060 |  |  |  | not laid out yet |  |
| rsl_ent_pack:NUM_LANES=3,SIDE_W=20 | part of rsl_ent | 45,174 | +595 | +30 | 2.294 | pass: its router violations fell from 18,563 after the first detailed-routing iteration through 2,700, 1,979, 93, 10 and 10 to none, every net routed, all 2,501 flops with clip activity | 71 min with a peak of 15.0 GB: 13 min to global routing on 2 threads, then 59 min of detailed routing and finishing on 5 threads beside small layouts |
| rsl_qmul:NUM_LANES=3 | part of rsl_quant and of every counter | 51,777 |  |  |  | through global routing only, its detailed route not run yet |  |
| rsl_sbuf_wr3 | part of rsl_sbuf | 52,668 |  |  |  | not laid out yet |  |
| rsl_qpre:NUM_LANES=3 | part of each counter bank of rsl_rcount | 66,871 |  |  |  | not laid out yet |  |
| rsl_chain:NUM_LANES=3 | part of rsl_ent and of every counter | 66,901 |  |  |  | not laid out yet |  |
| rsl_fetch_seq:RD_DATA_W=512,NUM_LANES=3 | part of rsl_fetch | 1,240 | +500 | +31 | 0.090 | pass: no router DRC violation, every net routed, all 120 flops with clip activity | 4 min on 2 threads with a peak of 1.3 GB |
| rsl_fetch_walk:RD_DATA_W=512 | part of rsl_fetch, its four walkers | 2,795 | +857 | +30 | 0.160 | pass: no router DRC violation, every net routed, all 241 flops with clip activity | 6 min on 2 threads with a peak of 1.7 GB |
| rsl_fetch_ring:RD_DATA_W=512 | part of rsl_fetch, its four rings, six slot macros each | 3,542 | +1450 after global routing | +34 after global routing |  | miss after two attempts. The first, at 40% utilization with the macros 3 um inside the core, stopped at the clock tree, where detailed placement found no site for 26 input buffers. The second, at 30% with the macros 12 um inside the core, finished global routing (the slacks are from `make pnr-stage`) and was ended by the out-of-memory killer in its first detailed-routing iteration at 12.0 GB, beside the 8-core CI run | first attempt 4 min to the clock tree; second 57 min to the kill on 2 threads, 18 min of it detailed routing |
| rsl_fetch_rd:RD_DATA_W=512 | part of rsl_fetch | 4,084 | +518 | +30 | 0.561 | pass: no router DRC violation, every net routed, 851 of 855 flops with clip activity (the four listed), its gated tree of 512 sinks at 147 ps of insertion delay at WC | 13 min on 2 threads with a peak of 2.3 GB |
| rsl_fetch_fmt:RD_DATA_W=512,NUM_LANES=3 | part of rsl_fetch | 5,894 | +400 | +27 | 0.203 | pass: no router DRC violation, every net routed, all 292 flops with clip activity | 20 min on 2 threads with a peak of 2.5 GB, beside the rsl_ent_pack route |
| rsl_fetch_alpha:RD_DATA_W=512 | part of rsl_fetch | 7,903 | +588 | +31 | 0.894 | pass: its router violations fell from 1,327 after the first detailed-routing iteration through 77 and 35 to none, every net routed, 1,324 of 1,326 flops with clip activity (the two listed). The clip has no alpha plane, so the block is idle in it | 42 min on 1 thread with a peak of 2.7 GB, beside the 8-core CI run |
| rsl_fifo:WIDTH=648,DEPTH=4 | part of rsl_fetch, its row queue | 13,382 |  |  |  | not laid out yet |  |
| rsl_proxy_mean | part of rsl_proxy, its four line averagers | 2,976 | +993 | +30 | 0.166 | pass: no router DRC violation, every net routed, all 241 flops with clip activity | 5 min on 2 threads with a peak of 1.7 GB |
| rsl_proxy_plane | part of rsl_proxy, its luma and alpha planes, two tile buffer macros each | 6,159 | +959 | +19 | 2.902 | pass: no router DRC violation, every net routed, 1,467 of 1,468 flops with clip activity (the one listed) | 26 min on 2 threads with a peak of 4.3 GB, beside the rsl_ent_pack route |
| rsl_proxy_plane:CHROMA=1 | part of rsl_proxy, its Cb and Cr planes | 7,536 | +976 | +23 | 3.139 | pass: no router DRC violation, every net routed, 1,851 of 1,852 flops with clip activity (the one listed) | 28 min on 2 threads with a peak of 5.1 GB, beside the rsl_ent_pack route |
| rsl_proxy_drain | part of rsl_proxy | 10,445 |  |  |  | not laid out yet |  |

rsl_fetch and rsl_proxy cannot be routed whole in the 23 GB of the layout
machine. On the two-lane build rsl_fetch (37,571 cells, 12 ring macros)
peaked at 19.7 GB in detailed routing and rsl_proxy (44,255 cells, 8
macros) at 21.5 GB. On three lanes rsl_fetch has 57,962 cells and 24 ring
macros on a die of 432 um, 1.9 times the area of the two-lane die, and
rsl_proxy has 52,058 cells. `PNR_LANES3_BLOCKS` therefore lists their sub-modules with the
parameters of their three-lane instances. One entry stands for instances
that are alike and takes the activity of the first of them. The figures
below are the cells after the flow's synthesis and the flops with
activity from the three-lane clips (`make pnr-flops` on these entries,
the proxy's from the proxy clip).

- rsl_fetch: `rsl_fetch_seq:RD_DATA_W=512,NUM_LANES=3` (1,240 cells, 120
  of 120 flops), `rsl_fetch_walk:RD_DATA_W=512` for the four walkers
  (2,795 cells, 241 of 241), `rsl_fetch_ring:RD_DATA_W=512` for the four
  rings, each with six slot macros (3,542 cells, 1,802 of 1,802),
  `rsl_fetch_rd:RD_DATA_W=512` (4,084 cells, 851 of 855),
  `rsl_fetch_fmt:RD_DATA_W=512,NUM_LANES=3` (5,894 cells, 292 of 292),
  `rsl_fetch_alpha:RD_DATA_W=512` (7,903 cells, 1,324 of 1,326) and the
  row queue `rsl_fifo:WIDTH=648,DEPTH=4` (13,382 cells, 2,601 of 2,603).
  Counted per instance they hold 57,851 cells and 13,368 flops. Left out
  are the clock gate, the frame and error registers (busy_reg, error_reg
  and clear_hold_reg), the chroma and field size arithmetic, the issue
  credit compare and the AXI constants, about 110 cells and 3 flops.
- rsl_proxy: `rsl_proxy_mean` for the four line averagers (2,976 cells,
  241 of 241 flops), `rsl_proxy_plane` for the luma and alpha planes
  (6,159 cells, 1,467 of 1,468), `rsl_proxy_plane:CHROMA=1` for Cb and Cr
  (7,536 cells, 1,851 of 1,852) and `rsl_proxy_drain` (10,445 cells,
  1,494 of 1,496). Counted per instance they hold 49,739 cells and 9,100
  flops. Left out are the clock gate, the stream fork with its room
  checks, the proxy tile marking of the fetch places and the three-lane
  chroma split (split_reg, cb_upper_reg, cr_upper_reg, split_place_reg
  and their selects), about 2,300 cells and 135 flops.

The untraced flops are synthesis copies of a FIFO read pointer or of
drain_sel_reg, as in the whole units, and syn/pnr/untraced_flops.txt
lists them. The 4:4:4 clip has no alpha plane, so rsl_fetch_alpha is
traced but idle, as it is in the whole unit. The proxy's sub-modules take
no lane count, but the two-lane build lays out rsl_proxy whole, so they
are listed with the three-lane blocks.

The rows of the table come from `make pnr-lanes3` by block (the flow
through syn/pnr/layout.sh, then syn/pnr/signoff.sh with the three-lane
clips). Except rsl_sbuf_bank3, every row is of commit 8fd42b8, whose RTL
of these blocks is that of this tree. Run time is the sum of the elapsed
times of the flow's steps, on 8 cores shared with the other layouts named
and with simulations. Every row that passes has no negative setup or hold
slack at either corner.

`make pnr` and `make pnr-flops` (which needs only the flow's synthesis)
report for every block the share of its flops that take their activity
from the clip's VCD, and fail a block with more untraced flops than
syn/pnr/untraced_flops.txt allows. That file gives each block's count and
reason: flops that synthesis leaves without a register name, and bits of
a state register that synthesis recodes one-hot. On the RTL before the
proxy stream every block passes:

| Block | Flops with clip activity | Block | Flops with clip activity |
|---|---|---|---|
| rsl_sbuf_bank | 769 of 769 | rsl_ent_word | 1,105 of 1,105 |
| rsl_code | 157 of 157 | rsl_sbuf_rd | 2,230 of 2,236 |
| rsl_alpha_token | 817 of 821 | rsl_csr | 3,935 of 3,939 |
| rsl_tokenize | 888 of 888 | rsl_ent_pack | 1,691 of 1,694 |
| rsl_pwr | 957 of 957 | rsl_qsearch | 5,229 of 5,250 |
| rsl_alpha_chain | 867 of 867 | rsl_qmul | 994 of 994 |
| rsl_alpha_word | 573 of 573 | rsl_fetch | 8,004 of 8,012 |
| rsl_sbuf_wr | 1,455 of 1,524 | rsl_dct_lane | 4,689 of 4,689 |
| rsl_alpha_pack | 594 of 594 | rsl_chain | 3,798 of 3,798 |
| rsl_alpha_buf | 3,648 of 3,657 | rsl_qpre | 1,035 of 1,035 |
| rsl_alpha_code | 987 of 987 | rsl_pack | 11,521 of 11,535 |

No share changed from the mapping that the power rows above used (the
widened memories of rsl_dct_lane were already mapped), so no power was
measured again.

On this RTL `make pnr-flops` passes on all 24 blocks of the default list.
rsl_proxy has 8,612 of its 8,618 flops with activity from the proxy clip, `rsl_fifo:WIDTH=256,DEPTH=16` 4,111 of 4,115 and
`rsl_fifo:WIDTH=288,DEPTH=4` 1,161 of 1,163. Of the three-lane blocks,
rsl_sbuf_bank3, rsl_tokenize, rsl_ent_word, rsl_ent_pack, rsl_qmul,
rsl_qpre and rsl_chain have every flop traced, and rsl_sbuf_wr3 has
4,730 of 4,871, rsl_sbuf_rd3 3,502 of 3,508 (3,786 of 3,789 with its
read-ahead FIFO), rsl_proxy 9,229 of 9,235 and rsl_fetch 13,363 of
13,371. Each of these blocks passes with the flops that
syn/pnr/untraced_flops.txt lists for it, most of them synthesis copies of
a FIFO read pointer or of another register. A flop without a register
name that drives an output port takes the port's activity, which traces
the 165 such flops of the three-lane rsl_tokenize.

Three blocks have settings of their own in syn/config.mk. rsl_ent_word is
placed at 30% core utilization and 0.45 placement density instead of 40%
and 0.60, because its word shifters left 2,082 router violations after the
third detailed-routing iteration although global routing found no overflow
(49% of M2 and 43% of M3 in use). At the new settings global routing uses
45% of M2 and 39% of M3.

rsl_fetch takes the placement of all twelve ring macros (luma, Cb, Cr and
alpha) from syn/pnr/fetch_macros.tcl. The macro placer puts them along the
die edges with their clock pins facing out, 84 um from the core, and CTS
then delays every register tree to match the long macro branches. The file
places them in two rows of three facing pairs on the 311.4 um die, luma
and Cr at the bottom and Cb and alpha at the top, each flipped so that its
clock and control pins face the core across a 28 um channel. The clock
tree is still 834 ps deep at WC after CTS (612 and 677 ps after routing),
against the 278 ps minimum input delay of the earlier SDC, so hold repair at the
clock tree places 9,612 buffers, 4,215 of them on the input nets, 2,734 in
u_rd (the R data register and its flags) and about 2,340 in the four
walkers (their configuration inputs). Registering the R channel and the
walkers' configuration on the free-running clock would help only if that
stage's clock branch stays short, because error_beat and rready_reg are
on clk already and arrive at 628 and 673 ps. A smaller die was not tried.

On the three-lane build a ring slot holds its 512-bit word in two 256 x 256
macros side by side, 24 in all, and syn/config.mk takes their placement
from syn/pnr/fetch_macros_lanes3.tcl when the block's parameters hold
NUM_LANES=3. The two halves of a slot face their pin edges across a 28 um
channel and are flipped so that their clock and control pins sit at the
channel end nearest the core. Four such pairs stand in a row at the bottom
core edge, four at the top, and two at each side edge between the rows,
so that every ring's three slots lie together. The positions are computed
from the core area, and the script stops if the core leaves less than
10 um between pairs. The flow's floorplan step of
`rsl_fetch:NUM_LANES=3` (57,962 cells) gives a die of 432.4 um square and
places all 24 macros inside the core with no overlap, 15.4 um apart along
the rows and 29.4 um apart in the columns. The power grid step warns 440
times that no M4 to M5 via fits where the M5 strap at x = 98.47 um runs
0.06 um inside the right edge of the four upper halves of the left pairs.
Every one of the 24 macros still has at least 1,314 M4 to M5 power vias,
those four included. The block has not been placed or routed.

Taken by its sub-modules, the three-lane rsl_fetch places its rings one
at a time. syn/config.mk takes the six slot macros of
`rsl_fetch_ring:RD_DATA_W=512` from syn/pnr/fetch_ring_macros_lanes3.tcl,
which keeps the facing pairs of the whole unit: slots 0 and 1 at the two
bottom corners with their clock corners up, and slot 2 centred at the top
with its clock corner down. The flow's own macro placer put every macro
4 um from the back or the pin edge of a neighbour, with every clock and
control pin at the die edge. The first layout, at 40% utilization (a die
of 209.1 um) with the macros 3 um inside the core, stopped at the clock
tree, where detailed placement found no site for 26 input buffers between
the macros and the die edge. The ring is therefore placed at 30%
utilization (a die of 241.1 um) with the macros 12 um inside the core.
At 40% the power grid step warned 110 times that no M4 to M5 via fits at
the M5 strap at x = 98.47 um, 0.06 um inside the right edge of the upper
half of slot 0, and every macro still had 1,314 M4 to M5 power vias.

rsl_proxy takes the placement of its eight tile buffer macros from
syn/pnr/proxy_macros.tcl, because the macro placer put the alpha plane's
two buffers face to face and global routing overflowed between their read
data pins. The file stands the macros in two columns at the left and
right core edges, each with its pin edge facing the open core.

A three-lane rsl_proxy is taken by its sub-modules, and each plane holds
two of those buffers. For `rsl_proxy_plane` the flow's macro placer put
the two face to face at the bottom edge, 28.8 um apart, which is the
arrangement that overflowed in the whole unit. The placer was not tried
on `rsl_proxy_plane:CHROMA=1`. syn/config.mk takes the placement of both
from syn/pnr/proxy_plane_macros.tcl instead, which puts buffer 0 at the
bottom left and buffer 1 at the top right, each with its pin edge facing
the open core and its clock and control pins toward the core middle. The
floorplan step gives dies of 101.3 and 104.3 um square with 26.8 and
29.8 um between the two pin edges. The pin edges overlap in height by
0.5 um in the first and not at all in the second. There is no power grid
warning, and each macro has 732 M4 to M5 power vias.

The last pass routed one block of more than 30,000 cells at a time
(rsl_dct_lane, then rsl_qsearch, each on 6 threads) with smaller blocks on
2 threads beside it. The 8K simulations ran only beside placement and the
routes of smaller blocks. Detailed routing peaked at 12.2 GB for
rsl_dct_lane (37,092 cells), 10.4 GB for rsl_qsearch (32,098) and 10.3 GB
for rsl_alpha_buf (14,496), whose four group RAMs are macros. rsl_chain
(42,608) peaked at about 12.7 GB in the pass before, where two of its
routes were ended by the out-of-memory killer while other routes and
testbench builds shared the machine. `syn/pnr/layout.sh build/pnr BLOCK`
continues a stopped layout from its last finished step.

## Known issues

See [Known issues](doc/known_issues.rst).
