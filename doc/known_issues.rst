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
   * - Clock-enable duty at 4K60 4:2:2 (target at most 35%)
     - Not measured. The activity counters exist and are read by the register
       test, but no run at a quarter of capacity with per-region flop counts
       has been made.
   * - make pnr, make synth of the whole design and OpenSTA power with VCD
       activity
     - Not run to the end. ``make synth`` of the whole design was stopped
       after 60 minutes without finishing; only per-unit synthesis with
       timing before placement has results (``make synth-unit``). The two counter banks come to about 1.5 million
       cells, so a layout must be taken at reduced sizes or unit by unit.
   * - High-fanout enables in the counter
     - A quick synthesis of one counter showed -81 ps before placement, all on
       unbuffered enable nets with up to 1,176 loads. Buffer repair at
       placement is expected to fix it; this has not been run.
   * - Coverage target (90% of lines and branches)
     - Not built yet.
   * - Formal proofs in CI
     - ``make formal`` runs the proofs under formal/ (FIFO, skid buffer and
       the pack write master) but is not part of the CI command yet, and no
       document lists the proofs with their depths yet.
   * - Noise clips at the middle rate
     - Frames of the noise clips overrun their byte target by 13% to 23% even
       at scale 64. The scale table does not reach steps that coarse with the
       test matrix.
   * - Mean slice fill
     - The 93% target is met over the slices that the format's definition
       counts, which on the clip set is 20% of all slices (see the README).
   * - Builds with NUM_COUNTERS = 4 and MAX_SLICE_MB = 1 at the top level
     - Linted and covered by the unit testbenches of rsl_sbuf, rsl_rcount and
       rsl_qsearch, but no top-level test runs them.
   * - Top-level test of a slice whose size rises with scale
     - The reference model's self-test has the directed case (scale 47 fits,
       49 is chosen), but no top-level test runs it through the RTL yet.
   * - Register header in the testbench
     - sw/rsl_venc_regs.h compiles on its own, but the top-level testbench's
       C side does not include it yet; the testbench uses its own copy of
       the offsets.
   * - Reads beyond the picture planes
     - The top-level testbench does not report a read outside the picture
       planes. The fetch unit testbench does check it.
   * - CI time
     - ``make lint elab test`` took 24 minutes in ``.ci/run`` on a clean clone
       with 8 cores, and ``make mutants`` about 12 more, against an aim of ten
       and then thirty. The top-level testbench build alone takes about seven
       minutes.
   * - Mutant m30 (rsl_pwr)
     - Waits for a short top-level test set. Its only test is the top-level
       testbench, which takes about nine minutes a run, so it is not run by
       ``make mutants`` yet.
