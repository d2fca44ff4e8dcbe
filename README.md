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
                                                              coarse |   fine |  coding |
                                                                     v        v         v
                                                     rsl_rcount (coarse)  rsl_rcount (fine)  rsl_quant
                                                                     \        /             | 16 levels/clk
                                                                    rsl_qsearch --scale--->-+
                                                                          | slice info      v
 AXI4 write <-> rsl_pack <------------------------------------------------+------------ rsl_ent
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
- Clock gating of every datapath region with activity counters.

The bitstream is specified in [doc/format.rst](doc/format.rst), the ports and
registers in [doc/interface.rst](doc/interface.rst), and the C register
header is [sw/rsl_venc_regs.h](sw/rsl_venc_regs.h).

## Build and test

The test command is

```
make lint elab test mutants
```

`make mutants` plants each deliberate one-line fault of the mutant table in
a copy of the RTL and runs the unit test named in its row, which must fail.

`.ci/run` installs the Debian packages it needs (ffmpeg, NumPy, SciPy, a C
compiler) and runs that command. Verilator 5.052, slang, Yosys with
read_slang and Verible are expected on PATH.

## Measured results

Every figure below was measured by the make target named beside it.
Simulation figures come from Verilator at the RTL; timing figures come from
synthesis only, before placement.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per 8x8 block, 8192 x 4320 4:2:2 10-bit frame, slice width 8, 200-cycle read latency, 10% write backpressure | at most 4.4 | 4.29 | `make test-top-long` (perf_8k_sw8) |
| Cycles per 8x8 block, 1920 x 1080, 4:2:2 at slice widths 8 and 1, 4:4:4 at width 8 | at most 4.4 (stated for 8K 4:2:2) | 4.29 each | `make test-top-long` (perf_1080_*) |
| DCT coefficients within 1 LSB of SciPy's orthonormal dctn, rounded (10,000 blocks) | at least 99.9% | 100% | `make test-dct` |
| DCT largest error | at most 2 LSB | 1 LSB | `make test-dct` |
| DCT mean error | within 0.01 LSB | +0.00003 LSB | `make test-dct` |
| Mean slice fill at the middle rate, clip set of 13 clips at slice widths 8 and 1 | at least 93% | 97.4%, over the 20% of slices that the definition counts | `make fill` |
| Samples per clock into the DCT after the first macroblock row, 200-cycle read latency | 16 | 15.85 (4:2:2), 15.90 (4:4:4) | `make test-front` |
| Worst setup slack per unit at 360 MHz, ASAP7 slow corner, after synthesis | at least 0 | +484 ps (rsl_pack) to +1593 ps (rsl_csr) | `make synth-unit UNIT=...` |

The fill figure follows the definition in the bitstream format document: it
leaves out slices coded at scale 1, which cannot spend more, and slices
whose budget is not positive. On this clip set that is 80% of all slices:
nearly every testsrc2 slice reaches scale 1, and the noise clips overrun
their target even at scale 64. The mandelbrot clips, which leave out 4% to
71% of their slices, give fills of 94.8% to 97.4% on their own. The bitstream
of every encoded frame is bit-exact with the C reference model, so the
model's fill figures are the hardware's.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
