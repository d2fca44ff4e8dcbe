# Rossland-VENC

Rossland-VENC is an intraframe video encoder IP for 4:2:2 and 4:4:4 pictures
of 10 or 12 bits up to 8192 x 4320. It takes sixteen samples per clock, codes
every slice at the smallest of 64 quantizer scales whose exact size fits the
slice's budget, and writes a bitstream with adaptive Golomb-Rice/exp-Golomb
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

The bitstream is specified in [doc/format.rst](doc/format.rst), the ports,
registers and power control in [doc/interface.rst](doc/interface.rst), and
the C register header is [sw/rsl_venc_regs.h](sw/rsl_venc_regs.h). The
testbench's C side checks its register constants against that header.
[doc/verification.rst](doc/verification.rst) lists the top-level builds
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
[doc/alpha.rst](doc/alpha.rst) describes the coder. A descriptor without the
bit is coded exactly as in release 1.0, whatever the alpha registers hold.

`make test` runs the alpha tests of the top level on every shipped build:
the default build runs the 25 alpha tests of the short set (clips from
testsrc2, mandelbrot and noise in 4:2:2 10-bit and 4:4:4 12-bit at slice
widths 1, 2, 4 and 8, and the directed cases of the test plan in
[doc/verification.rst](doc/verification.rst)), and every other build runs
`build_alpha`. Each checks the bitstream bit-exact against the reference
model and the decoded alpha equal to the source. The alpha plane is not yet
signed off, so the version stays 1.0. What is missing is listed in the
known issues (alpha closure): the throughput figures, the layout of
rsl_alpha and of the units that alpha changed, and the netlist tests of the
integrated RTL.

## Release 1.0

This is version 1.0. It has every feature listed above, and the known
issues hold no missing feature of this release, no data corruption and no
hang. The alpha plane, the first later feature, is listed there as not yet
built at the top level. The sign-off of release 1.0 is not complete.
`make synth` times the whole design at 360 MHz with no negative setup
slack at the slow corner, and `make netlist-test` passes on this RTL in one
run, with the units as netlists in groups and each counter bank represented
by one counter. `make pnr` has signed off only the blocks marked pass in
the Layout section below (seven blocks, rsl_sbuf_rd added in this pass).
The rest of the layout is listed there with its best figure and in the
known issues.

These were not run on this tree:

- `make pnr` on the blocks not marked pass in the Layout section.
- `make synth SYNTH_FLAT=1`, which times the whole netlist in one OpenSTA
  run. Its figure comes from the tree before the last two RTL changes (the
  reset of the slice buffer readers' pair selects and the keep attribute on
  the counter enable copies).
- The whole netlist in one simulation, and either counter bank whole as a
  netlist (it fits in neither simulator here).
- CI on 8 cores. The landing CI run of this tree gives that figure.
- A 2-core CI run on a quiet machine (see the CI rows below).

## Build and test

The test command is

```
make -j$(nproc) ci
```

It runs the SymbiYosys proofs first (`make formal`), then lint, elaboration,
every unit and top-level test and the mutants (`make lint elab test
mutants`) under one job server, and last `make coverage`, which merges the
coverage data of the unit tests and the default build's top-level tests and
fails below 90% of lines or branches or on a missed cover point. `make test`
builds the top-level testbench for every shipped build: the default build
runs the whole short set, and the NUM_COUNTERS = 4, MAX_SLICE_MB = 1, 2 and
4, AXI_DATA_W = 128 and MAX_WIDTH = 512 builds each run the six `build_*`
tests, `build_alpha` among them. `make mutants` plants each deliberate one-line fault of the mutant
table in a copy of the RTL and runs the test named in its row, which must
fail.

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
| `make region-flops` | the flops of every clock region, written to dv/tb/region_flops.txt |
| `make fill` | the reference model's mean slice fill over the clip set |
| `make synth` | ASAP7 synthesis of the default build and its slow-corner timing, about 36 minutes at three parts at a time and at most 2.2 GB (`SYNTH_FLAT=1` also times the whole netlist in one OpenSTA run, which needs about 9 GB) |
| `make synth-unit UNIT=name` | synthesis and timing of one unit |
| `make netlist-test` | reset and functional tests of the synthesized netlist, about 2.5 hours while layouts ran and at most 4.4 GB |
| `make pnr` | the OpenROAD flow on ASAP7, unit by unit, with power from a traced simulation |

## Measured results

Every figure below was measured by the make target named beside it.
Simulation figures come from Verilator at the RTL. Timing figures before
placement come from synthesis only.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per 8x8 block, 8192 x 4320 4:2:2 10-bit frame, slice width 8, 200-cycle read latency, 10% write backpressure | at most 4.4 | 4.29 | `make test-top-long` (perf_8k_sw8) |
| Cycles per 8x8 block, 3840 x 2160 4:2:2 10-bit frames, slice width 8, 200-cycle read latency, 10% write backpressure | at most 4.4 (stated for 8K 4:2:2) | 4.17 over two frames | `make test-duty-4k` (duty_4k) |
| Cycles per 8x8 block, 1920 x 1080, 4:2:2 at slice widths 8 and 1, 4:4:4 at width 8 | at most 4.4 (stated for 8K 4:2:2) | 4.29 each | `make test-top-long` (perf_1080_*) |
| Cycles per 8x8 block of each build, one 512 x 128 4:2:2 frame, start-up included | at most 4.4 for the default build only | default 4.97, NUM_COUNTERS = 4 9.05, MAX_SLICE_MB = 1 4.89, 2 4.79, 4 4.80, AXI_DATA_W = 128 8.83, MAX_WIDTH = 512 4.97 | `make test` (build_speed) |
| DCT coefficients within 1 LSB of SciPy's orthonormal dctn, rounded (10,000 blocks) | at least 99.9% | 100% | `make test-dct` |
| DCT largest error | at most 2 LSB | 1 LSB | `make test-dct` |
| DCT mean error | within 0.01 LSB | +0.00003 LSB | `make test-dct` |
| Mean slice fill at the middle rate, 33 clips at slice widths 8 and 1 | at least 93% | 95.8%, over the 64.3% of slices that the definition counts | `make fill` |
| Mean slice fill over every slice with a positive budget (not the format's figure) | none | 81.6% | `make fill` |
| Slices of the clip set where a scale below the chosen one also fits | none | 7 (0.008%) | `make fill` |
| Clock-enable duty, 3840 x 2160 4:2:2 10-bit at 60 frames per second, middle rate, slice width 8, 200-cycle read latency, 10% write backpressure | at most 35% | 27.10% and 27.01% over two frame periods, of 181,039 flops | `make test-duty-4k` (duty_4k), weights from `make region-flops` |
| Region enables after the block goes idle | none after 64 cycles | 0 enabled cycles in every region over about 4.9 million idle cycles per frame | `make test-duty-4k` (duty_4k) |
| Samples per clock into the DCT after the first macroblock row, 200-cycle read latency | 16 | 15.85 (4:2:2), 15.90 (4:4:4) | `make test-front` |
| Line coverage of rtl/, unit and top-level tests merged, the alpha coder's unit tests included | at least 90% | 100% (3,903 of 3,903) | `make ci` (coverage) |
| Branch coverage of rtl/, same tests | at least 90% | 99.88% (1,673 of 1,675) | `make ci` (coverage) |
| Test-plan cover points hit | all | 69 of 69 (42 of the top level, 27 of the alpha coder) before the 24 top-level `c_alpha_*` points joined the check. `make coverage` has not been run since, and the `ci` set's data alone hits each of the 24 | `make ci` (coverage) |
| Mutants killed or proved equivalent | every row, at most two waived | 36 rows (30 of release 1.0, 6 on the alpha coder): 32 killed, 3 proved equivalent, 1 waived (m32, reason in the table) | `make mutants` |
| Formal proofs | every task decided | 21 of 21 tasks pass: 10 unbounded proofs, 1 bounded at depth 40, 10 cover tasks | `make formal` |
| Worst setup slack, whole design at 360 MHz, ASAP7 slow corner, after synthesis, counters as timing models | at least 0 | +1206 ps | `make synth` |
| Worst setup slack, whole netlist in one OpenSTA run, counters included (the tree before the last two RTL changes, not re-run) | at least 0 | +1206 ps (8.8 GB peak) | `make synth SYNTH_FLAT=1` |
| Worst setup slack of one counter on its own, ports at the constraint budgets | at least 0 | +528 ps | `make synth` |
| Cells, flops and RAM macros of the default build | none | 2,765,762 cells, 196,127 flops, 62 macros | `make synth` |
| Worst setup slack per unit at 360 MHz, ASAP7 slow corner, after synthesis (an earlier RTL, not re-run) | at least 0 | +427 ps (rsl_pack) to +1593 ps (rsl_csr) | `make synth-unit UNIT=...` |
| rsl_code netlist in its own testbench | pass | 207,240 codes, none failed | `make netlist-code` |
| Counter netlist from unknown state in Icarus | every output known after reset | known | `make netlist-reset-counter` |
| Units as netlists in the RTL top level, two bit-exact 128 x 64 frames (4:2:2 10-bit at slice width 8, 4:4:4 12-bit at slice width 1), in groups: rsl_ent, rsl_csr and rsl_pwr; rsl_quant and rsl_dct; rsl_sbuf, rsl_pack, rsl_qsearch and rsl_fetch; counter 0 of each bank | pass | every group passes | `make netlist-top` |
| The same groups started from unknown state in Icarus | every VALID, READY and interrupt output known after reset | known in every group | `make netlist-reset` |
| Counter bank testbench with counter 0 as a netlist | pass | 4,264 checks, none failed | `make netlist-rcount` |
| Every netlist target above in one run, on the netlists of the last `make synth` | pass | pass in 2 h 29 min: netlist-reset 10 min, netlist-top 2 h 8 min (Verilator builds of 9 to 37 minutes), netlist-reset-counter and netlist-code 1 min each, netlist-rcount 10 min | `make netlist-test` |
| CI run on 2 cores, `bash .ci/run` on a clean clone with an empty HOME, pinned to cores 6 and 7 | under 100 minutes | 112.5 minutes (6,751 s), pass, on the tree before the last documentation and layout-script merges. For about the first hour a second CI run shared the same two cores, and layouts ran on the other six, so the figure overstates a quiet 2-core machine (about 83 minutes without the second run, an estimate). Listed as a miss in the known issues | `.ci/run` |
| CI run on 8 cores, `bash .ci/run` on a clean clone with an empty HOME | 30 minutes | not measured on this tree (30.3 minutes for an earlier tree in its landing CI run) | `.ci/run` |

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

The whole netlist (2.77 million cells) fits in neither Verilator nor Icarus
here, so the netlist tests replace groups of units of the RTL top level by
their netlists, and take the counter banks one counter at a time. The
Verilator runs model the two sequential cells of the netlist (DFFHQx4 and
ICGx1) behaviourally, because with the stock models Verilator let RTL logic
read a netlist flop's new value on the edge that wrote it.

## Layout

`make pnr` takes each block through the stock OpenROAD flow on ASAP7 from
one config (syn/config.mk) and one SDC (syn/constraint.sdc) at 360 MHz,
with separate minimum and maximum delays on every port, and signs it off at
the WC and BC corners. A block of up to 70,000 cells after synthesis is
laid out whole. A larger unit is taken by its sub-modules, and so is
rsl_sbuf (about 66,000 cells), whose parts were signed off while the limit
was 40,000. No block is laid out at a reduced size. Power is OpenSTA's
total at WC with the activity of a 128 x 32 4:2:2 testsrc2 clip at slice
width 1 (16 slices, 2,821 cycles), taken from its VCD at every port and
every flop output whose name matches the RTL register. Every row that
passes has no negative setup or hold slack at either corner, no router DRC
violation and every net routed.

Detailed routing takes most of the time and memory. rsl_ent_word and
rsl_sbuf_rd (about 18,000 cells each) peaked at 5.7 and 6.1 GB in it, and a
block of 60,000 cells needs about 18 GB, so you should route a block past
40,000 cells with no other layout running. `make pnr-stage PNR_BLOCKS=...` times a layout that stopped
before routing ended at the last step it finished (placement, clock tree or
global routing), with the wires estimated from that step.

| Block | Laid out as | Cells after synthesis | Setup WNS at WC (ps) | Hold WNS at BC (ps) | Power at WC (mW) | Result |
|---|---|---|---|---|---|---|
| rsl_sbuf_bank | part of rsl_sbuf, whole | 1,510 | +1412 | +31 | 13.559 | pass |
| rsl_code | part of rsl_ent and of every counter, whole | 2,898 | +1091 | +47 | 0.157 | pass |
| rsl_pwr | unit, whole | 5,857 | +639 | +31 | 0.784 | pass |
| rsl_tokenize | part of rsl_ent and of every counter, whole | 6,058 | +1241 | +23 | 0.754 | pass |
| rsl_sbuf_wr | part of rsl_sbuf, whole | 10,686 | +626 | +30 | 1.117 | pass |
| rsl_ent_word | part of rsl_ent, whole | 17,628 | +314 after global routing | +28 after global routing | not measured | stopped in detailed routing for lack of time, with 2,082 violations after the third iteration |
| rsl_sbuf_rd | part of rsl_sbuf, whole | 18,582 | +692 | +30 | 1.519 | pass |
| rsl_csr | unit, whole | 21,862 | +708 | +30 | 3.564 | pass |
| rsl_fetch | unit, whole | 23,303 | not reached | -485 at the clock tree, before repair | not measured | stopped in clock-tree synthesis, hold repair reached its buffer limit |
| rsl_ent_pack | part of rsl_ent, whole | 28,588 | +875 after global routing | +22 after global routing | not measured | stopped after global routing for lack of time |
| rsl_qsearch | unit, whole | 29,059 | +604 after global routing | +29.8 at WC after global routing | not measured | stopped in detailed routing in the earlier pass, not re-run |
| rsl_qmul | part of rsl_quant and of every counter, whole | 34,885 | +427 after global routing | +31 after global routing | not measured | stopped after global routing for lack of time |
| rsl_dct_lane | part of rsl_dct, whole | 37,092 | +204 after global routing | +20 after global routing | not measured | stopped after global routing for lack of time |
| rsl_chain | part of rsl_ent and of every counter, whole | 42,608 | +1130 after global routing | +24 after global routing | not measured | stopped after global routing for lack of time |
| rsl_qpre | part of rsl_quant and rsl_rcount, whole | 46,983 | +726 after global routing | +31 after global routing | not measured | stopped after global routing for lack of time |
| rsl_pack_wr | part of rsl_pack | 56,816 | | | | laid out only within rsl_pack |
| rsl_pack | unit, whole (holds rsl_pack_wr) | 67,713 | +274 after the clock tree | +31 after the clock tree | not measured | stopped in global routing for lack of time |

Insertion delay is the latest clock arrival at a sink, measured from the
block's clock port, and skew is the spread of arrivals over the sinks. The
figures below come from the `clock_tree` lines that `make pnr` and
`make pnr-stage` write.

| Block | Clock tree | Sinks | Insertion delay at WC (ps) | Skew at WC (ps) | Insertion delay at BC (ps) | Skew at BC (ps) | Measured after |
|---|---|---|---|---|---|---|---|
| rsl_dct_lane | behind u_lane_gate | 3,614 | 344 | 35 | 195 | 25 | global routing |
| rsl_dct_lane | behind u_row_gate | 1,075 | 327 | 25 | 182 | 19 | global routing |
| rsl_dct_lane | clk, to the two gates | 2 | 114 | 32 | 69 | 17 | global routing |
| rsl_pack | behind u_gate | 11,520 | 390 | 37 | 233 | 30 | the clock tree |
| rsl_pack | clk, to the gate | 1 | 33 | 0 | 30 | 0 | the clock tree |
| rsl_sbuf_rd | clk | 470 | 125 | 11 | 65 | 8 | routing |
| rsl_sbuf_rd | gclk | 1,638 | 183 | 21 | 97 | 11 | routing |
| rsl_ent_word | clk | 1,105 | 168 | 21 | 96 | 18 | global routing |
| rsl_ent_pack | clk | 1,694 | 222 | 30 | 133 | 19 | global routing |
| rsl_qmul | clk | 994 | 219 | 20 | 134 | 14 | global routing |
| rsl_chain | clk | 3,798 | 284 | 32 | 174 | 23 | global routing |
| rsl_qpre | clk | 1,035 | 210 | 25 | 128 | 18 | global routing |

The rows of rsl_ent_word, rsl_sbuf_rd, rsl_fetch, rsl_ent_pack, rsl_qmul,
rsl_dct_lane, rsl_chain, rsl_qpre and rsl_pack come from this pass on the
release 1.0 RTL (commit c44e1bc). The other rows come from the earlier pass
and were not re-run. The units are covered as follows.

- Laid out whole: rsl_csr and rsl_pwr (signed off), rsl_fetch (stopped
  in clock-tree synthesis), rsl_qsearch (stopped in detailed routing in the
  earlier pass) and rsl_pack with rsl_pack_wr (stopped in global routing).
- By sub-module: rsl_sbuf (rsl_sbuf_bank, rsl_sbuf_rd and rsl_sbuf_wr
  signed off), rsl_ent (rsl_code and rsl_tokenize signed off,
  rsl_ent_word stopped in detailed routing, rsl_ent_pack and rsl_chain to
  global routing), rsl_dct (rsl_dct_lane to global routing), and rsl_quant and the counters of rsl_rcount (rsl_qmul
  and rsl_qpre to global routing, and the shared rsl_code, rsl_tokenize
  and rsl_chain).
- Not laid out: the logic that rsl_ent, rsl_dct, rsl_quant, rsl_rcount
  and rsl_sbuf hold beside these sub-modules (their clock gates, FIFOs and
  ROMs).

The runs shared the machine with other jobs, and detailed routing ran on
about one core per block. rsl_ent_word's first detailed route was killed
when the machine ran out of memory and was started again. rsl_fetch failed
at the clock tree on its first attempt: 3,593 endpoints had hold
violations, the worst -485 ps before repair at the read data register of
u_rd (u_rd/wr_data), and hold repair stopped after 5,823 buffers. It was
not attempted a second time.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
