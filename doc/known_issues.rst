Known issues
============

This list holds every test that fails, every target that is missed or not
yet measured, every feature that is not built yet and every weakness found
by a probe or by reasoning, each with its reason. Work may land with entries
here. A release has none of the feature or corruption entries.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout (``make pnr``)
     - Only rsl_pwr has been laid out and signed off (6,266 cells, no
       negative slack at either corner, no DRC violation, every net routed).
       rsl_csr was taken twice. The first run stopped in clock-tree
       synthesis when hold repair reached its buffer limit at -186 ps on
       input paths with a 5% minimum input delay. The second, with a 10%
       minimum input delay, had +410 ps setup slack and hold met after the
       clock tree with 3,861 hold buffers, and was stopped in global routing
       for lack of time. No other unit or sub-module has been laid out.
   * - Gated clock trees
     - Clock-tree synthesis of a unit with a clock gate has not been run, so
       the tree below an ICG (one ICGx1 drives 11,520 flops in rsl_pack) is
       not verified.
   * - Power from VCD activity
     - Measured for rsl_pwr only (1.05 mW at WC). Only the 86 port pins take
       their activity from the VCD, because the synthesized register names do
       not match the RTL names in the dump. OpenSTA propagates the rest.
   * - Whole-design timing before placement
     - ``make synth`` times the netlist after synthesis only, with no
       parasitics and no buffering of nets that cross module boundaries.
       The worst path of one counter on its own (+528 ps) runs from the
       operand enable port through the isolation gate into the multiplier,
       timed with a 30% input budget. In the whole-netlist run the counter
       banks' worst path has +1275 ps.
   * - Netlist tests
     - The whole netlist (2.76 million cells) fits in neither simulator here.
       ``make netlist-top`` and ``make netlist-reset`` replace groups of units
       of the RTL top level by their netlists. The two counter banks
       (1.11 million cells each) have run only one counter at a time, never
       whole, and no build has every unit as a netlist at once. A unit that
       runs as a netlist loses its own bound checkers in that build.
       ``make netlist-test`` has not been run in one go (about an hour); each
       of its targets has been run on its own. The netlists tested were
       synthesized before the last two RTL changes (the keep attribute on the
       counter enable copies and the reset of the slice buffer readers' pair
       selects).
   * - Cell models in Verilator
     - The netlist builds in Verilator take DFFHQx4 and ICGx1 from behavioural
       models in the testbench, because with the stock UDP models the fetch
       checker failed falsely at the first frame start. Icarus uses the stock
       models.
   * - Counter enable copies in the layout flow
     - ``make synth`` keeps the four operand enable copies of every counter
       apart (each drives one port bit and 80 isolation gates). The stock
       flow's synthesis, used by ``make synth-unit`` and ``make pnr``, has no
       step for the keep attribute, so the copies still merge in those
       netlists.
   * - Ungated flops of the datapath
     - The counter banks' input stage and matrix weighting (about 2,800
       flops per bank), 2,510 flops of the slice buffers, 1,479 of the DCT
       and 978 of the fetch run on the free-running clock. Their data are
       held between beats, but their clock pins toggle every cycle. The duty
       figure counts them as always enabled.
   * - Region flop table of other builds
     - ``make region-flops`` has run for the default build only, so the duty
       arithmetic of the other builds is not checked.
   * - Extra toggles in the coding core
     - The data stages of the shared coding core load on every advance, so
       one stage recaptures a changed carried state (run carry, DC predictor,
       chain start state) once after each burst.
   * - Noise clips at the middle rate
     - Frames of the noise clips overrun their byte target by 13% to 23% even
       at scale 64. The scale table does not reach steps that coarse with the
       test matrix.
   * - Mean slice fill
     - The 93% target is met over the slices that the format's definition
       counts, which on the 33-clip set is 64.3% of all slices. Over every
       slice with a positive budget the mean fill is 81.6% (see the README).
   * - Top-level sets outside CI
     - The short top-level sets of the MAX_SLICE_MB = 2 and 4,
       AXI_DATA_W = 128 and MAX_WIDTH = 512 builds run in
       ``make test-top-builds``, not in CI, because each build adds about
       seven CPU-minutes that the 2-core CI budget does not cover. They last
       passed when they were added.
   * - Cycles per block of the smaller builds
     - Measured on one 512 x 128 frame, start-up included, so they read
       higher than a full frame would.
   * - Formal proofs at reduced sizes
     - The fetch read-path proof lets the walker issue at most 4 bursts at a
       time (the tracker holds 16); the run at 16 did not finish in 12
       minutes. The AXI4-Lite write progress check is bounded at depth 40,
       because pdr gave no answer. The slice buffer cover reaches only the
       first handover from fill to the coarse pass.
   * - CI time on 8 cores (aim 30 minutes)
     - The landing CI run of the tree before the partial-strobe, padding-read
       and netlist changes took 30.3 minutes (1,815 s) on 8 cores, just over
       the aim. The current tree has been timed only on 2 cores (73.1
       minutes).
