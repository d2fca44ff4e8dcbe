Quantizer and entropy coder
===========================

rsl_quant turns scan-order coefficient pairs into levels, and rsl_ent codes
the levels into slice data words for rsl_pack. Both take the parameter
NUM_LANES. With NUM_LANES = 2 they carry 16 coefficients a clock, and with
NUM_LANES = 3 they carry 24 (CORE_LANES of ``rtl/rsl_lanes.vh``). The
bitstream is the same at both values.

Parameters
----------

The port widths come from header parameters derived from NUM_LANES, because
slang rejects port widths that use localparams of the module body. Each
module checks them against the names of ``rsl_lanes.vh`` at elaboration.
You set NUM_LANES only.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Module
     - Parameter
     - Value
   * - rsl_quant
     - SCAN_DATA_W
     - CORE_PAIRS * 32 (256 or 384)
   * - rsl_quant
     - SCAN_TAG_BITS
     - CORE_SCAN_TAG_W (80 or 104)
   * - rsl_quant, rsl_ent
     - LEVEL_DATA_W
     - CORE_LANES * 15 (240 or 360)
   * - rsl_ent
     - LEVEL_TAG_W
     - CORE_SCAN_TAG_W (80 or 104)
   * - rsl_ent_pack, rsl_ent_word
     - CHUNK_W
     - 32 bits a lane (512 or 768)

Three lanes
-----------

On three lanes rsl_quant weights pairs 0 to 7 in one rsl_qpre and pairs 8 to
11 in a second one, whose top four pairs are tied to zero. rsl_qmul runs at
24 lanes. The scan tag, the padding count included, passes through with the
levels.

rsl_ent passes the padding count CORE_SCAN_PAD to rsl_tokenize, so a padded
lane gives no token and the end run sits on the last lane below the
padding. The reader leaves the raster index of a padded pair undefined, so
rsl_ent also masks the DC flag of every padded lane.

The merge tree in rsl_ent_pack joins the 24 codes into three 256-bit nodes
in its first two stages. The third stage shifts the second and third node
by their prefix lengths, which the first stage sums, so the latency stays at
three clocks. A beat makes a chunk of at most 768 bits, and rsl_ent_word
gives at most one 256-bit word a clock. It holds up to 767 bits and takes no
chunk while it holds a whole word, so a beat of more than 256 bits stalls
the input through the chunk FIFO.

Verification
------------

``make test-ent`` runs both testbenches at both lane counts. Expected values
come from the testbench's C model (``dv/ent/tb_ent.c``), which codes every
slice with the reference model's coder and quantizes every coefficient with
its quantizer. On three lanes the last beat of each component is padded as
the reader pads it, with random levels and raster indices in the padded
groups. The one-macroblock slices end on one padded group (luma) or two
(4:4:4 chroma).

.. list-table:: Coder checkerboard phases, seed 1
   :header-rows: 1
   :widths: 40 15 15 30

   * - Phase
     - Lanes
     - Clocks per word
     - Stalled input cycles
   * - Largest levels, alternating signs
     - 2
     - 1.008
     - 2,612 of 7,316
   * - Largest levels, alternating signs
     - 3
     - 1.004
     - 3,436 of 6,093
   * - Scale-1 full-range 12-bit checkerboard
     - 2
     - 2.265
     - 102 of 3,382
   * - Scale-1 full-range 12-bit checkerboard
     - 3
     - 1.922
     - 260 of 2,526

On three lanes the longest chunk seen in the run is 614 bits. A chunk of 768
bits needs 24 codes of 32 bits in one beat, which no phase produces, so the
word assembly at its limit is covered only by the bound checker's
``a_fill`` and ``a_chunk_length``.

``make equiv-ent`` compares rsl_ent and rsl_quant at NUM_LANES = 2 with their
RTL before the three-lane build (commit 1069bbd, read from git), sub-modules
included, by eqy with the sat strategy and temporal induction of depth 5.
Both sides take the open clock gate of the proofs. All 2,284 partitions of
rsl_ent and all 583 of rsl_quant are proved. The tokenizer's nonzero flags
are kept inside their partitions, because the padding mask now sits between
them and the restart flags. The target is not part of CI, because it needs the
git history.
