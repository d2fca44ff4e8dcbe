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
   * - Alpha plane sign-off
     - The alpha plane codes at the top level, its tests run in ``make test``
       on every build, its 8K throughput meets every limit and ``make
       netlist-test`` passes with rsl_alpha as a netlist on this tree's RTL.
       Laid out whole, rsl_alpha (68,604 cells) overflowed global routing where
       its token logic crowds the input pins, so it is taken by its
       sub-modules. On the current constraints rsl_alpha_token,
       rsl_alpha_chain, rsl_alpha_word, rsl_alpha_pack and rsl_alpha_code pass,
       and rsl_alpha_buf is a miss after two attempts (see Hold budgets of the
       ports). Of the other units that alpha changed, rsl_pwr, rsl_csr,
       rsl_qsearch and rsl_sbuf_rd pass, rsl_sbuf_wr is a miss, and rsl_fetch
       has not been laid out (see Layout on the current constraints).
   * - Interlaced field scans sign-off
     - Interlaced frames code at the top level, and their tests run in
       ``make test`` on every build, bit-exact against the reference model.
       On this RTL the 8K interlaced frames meet the throughput target, the
       progressive 8K figure and the 4K60 duty are no worse than on the alpha
       RTL, ``make synth`` times the whole design with positive slack and
       ``make netlist-test`` passes with an interlaced frame in every
       netlist-top group (README, Measured results). The blocks that the
       interlaced frames changed are not all signed off on the current
       constraints (see Layout on the current constraints).
   * - Field quality under the frame's rate control
     - The rate rule of the bitstream format spreads the frame's bytes over
       the slices of both fields in coded order, and unspent bytes only
       flow forward. A first field that is cheap to code therefore leaves
       its surplus to the second field. On testsrc2 at 360 x 200, top field
       first, at the high rate the reference model gives 49 dB in the first
       field and 65 dB in the second. This is the specified behaviour.
   * - Field-order start cost
     - A bottom-field-first frame starts one cycle later than a progressive
       or top-field-first frame, because the fetch takes the first line
       address of the bottom field (plane address plus one stride) from a
       register to keep a 40-bit add off its input ports. A frame whose
       start finds the fetch clock gate closed also waits one cycle, for
       the first cycle with the gate open, before its walkers load.
   * - Alpha pairing of the group buffers
     - Both the slice buffers and the alpha group buffers number the groups
       of a frame from buffer 0, and the pairing proof (``sbuf_pair_mb1``)
       shows that group g takes buffer g mod 4 in both. The two units'
       traffic is not linked in that proof, so it shows neither that alpha
       never runs ahead of the slice buffers nor any progress. The slice
       buffer of a group can be refilled with group g+4 while the pack still
       reads the alpha buffer of group g, which the format allows.
   * - Zero alpha size
     - The pack waits for at least one alpha word of every slice of an alpha
       frame. The format guarantees ``alpha_bytes`` of at least 1 and the
       search's and pack's checkers assert it, but a slice reported with no
       alpha bytes would stall the pack.
   * - Read margin of the 8K alpha frames
     - The 8K frames with alpha keep the read bus busy about 92.4% of the
       time, and the limits need 90.9%. A trace of the read requests on
       8192 x 128 bands showed that every idle bus cycle came while the read
       tracker held its 16 bursts. A tile whose lines cross a 4 KB page is
       read as 32 bursts of about 8 beats, because the strides are close to
       multiples of 4 KB, so every line of such a tile splits. One tile in 8
       of every plane splits this way. A model of the tracker fed with the
       traced bursts gives 92.4%, and 84.5% at a read latency of 250 cycles,
       which would miss both limits. That is a model estimate and was not
       simulated.
   * - Top-level alpha cover points
     - The ``c_alpha_*`` points of dv/tb/tb_alpha_cover.sv are outcome
       points. The testbench sets them after a frame's bitstream and decoded
       alpha have been checked, so each one shows that its directed case ran
       and passed, not which state the block reached. For example
       ``c_alpha_abort`` does not show that rsl_alpha held an open slice when
       the flush came, and only the test's log gives the alpha beats read
       before the abort.
   * - Three-lane build
     - ``make test`` builds its testbench and runs the set ``lanes3`` on it,
       except on one or two cores, where it leaves them out and says so,
       because the CI run there would pass its time limit (see CI time).
       A CI run on a 2-core machine therefore does not test the three-lane
       top level. The set passes 91 of 91, and its coverage data
       was merged in a clean-clone CI run of commit 79bf8c4.
       The whole ``ci`` set passes on the build, 121 of 121 (README,
       Three-lane build). ``make elab`` checks the build and finds it
       clean. Its 8K ratings pass (README, Three-lane build), and ``make
       synth`` and every netlist test of the build pass (see Netlist
       tests). Those ran on the RTL of commit 8fd42b8. The three-lane
       slice buffers have changed since (the readers' early buffer take and
       a loop index of rsl_sbuf_wr3), and neither ``make synth`` nor the
       netlist tests have run on that RTL. None of the build's own blocks
       signs off on the current constraints (see Layout on the current
       constraints).
   * - Read rate of pictures narrower than a tile
     - Every line of such a picture is a short burst, and at most 16 bursts
       are in flight, so at a read latency of 200 cycles a 128 x 64 frame
       reads about 0.3 beats a clock on the three-lane build and takes 2.5
       to 3.2 times the cycles per block of its 8K limit, with or without
       alpha (verification guide, section Small frames on the three-lane
       build). The limits are stated for an 8K frame, so the small frames
       of ``lanes_frames`` are not judged against them. The default build
       reads the same bursts, and its small frames are expected to take
       about as long, which was not run.
   * - Proxy bursts across tile lines
     - The top-level write memory fails a proxy burst that holds samples of
       two tile lines. The check has run in the ``lanes3`` set, in the
       default build's ``proxy`` set (29 of 29 pass) and in the ``builds``
       sets of the AXI_DATA_W = 128 and MAX_WIDTH = 512 builds (8 of 8
       each), and not yet in the other builds' sets.
       The check counts over a whole test and its counter is
       cleared by a reset of the block, so a crossing before a reset in the
       middle of a test is not reported.
   * - Smallest fitting scale
     - The requirements ask that every slice be coded at the smallest scale
       in 1 to 64 whose exact size fits its budget. The block codes each
       slice at the scale of the two-pass search of the bitstream format
       (section Scale selection), which misses a fitting scale below the
       bracket when the size rises with the scale. ``scale_smallest``
       (16 x 16 4:4:4 12-bit, budget 25 bytes, scale 42 chosen, 39 fits),
       ``scale_smallest_422`` (41 chosen, 39 fits) and
       ``scale_smallest_sweep`` (11 of 194 slices on the default build)
       fail on the default and three-lane builds and are listed in
       ``TB_KNOWN_FAIL``. The frames are bit-exact with the model. Only
       the exact size at every scale below the chosen one shows that none
       fits. The two counter banks give 16 exact sizes per slice, so a
       search that meets the rule needs up to 64 exact counters at 16
       coefficients per clock (the counters hold about 2.1 of the 2.95
       million cells), or extra counting rounds of one slice period each on
       every slice whose chosen scale is above 16, which lower the
       throughput on content coded at such scales. The requirements'
       eight counters per bank, two-pass search and real-time rating leave
       no room for either, so the rule waits on a decision between them.
       With random budgets about 1 budget in 4,000 is affected.
   * - Scale search at the three-lane slice rate
     - With eight counters rsl_qsearch sustains one slice every 24 cycles
       in its unit testbench (counter latency 16), against about 21 cycles
       a pass for a 4:2:2 slice of width 1 at 24 coefficients per clock.
       The 8K frames at slice width 1 on the three-lane build take 2.87
       cycles per block in 4:4:4 against 2.72 at slice width 8, so the
       search does not reach the 3.6 limit there. No 8K 4:2:2 frame at
       slice width 1 has run on that build.
   * - Duty without the proxy
     - The proxy stream made the 4K60 duty without the proxy worse in
       enabled flops, although its percentage fell. ``duty_4k`` gives 24.99%
       and 24.90% of 210,317 flops on the proxy RTL against 25.93% and
       25.84% of 191,492 before, so about 52,560 flops are enabled on
       average against 49,650, 5.8% more. Most of the rise is the write
       master: the pack region grew from 12,656 to 22,086 flops with the
       beat banks that hold whole bursts of both sources, and the region is
       enabled whenever the pack runs, proxy or not. rsl_csr gained 872
       flops on the free-running clock. A clock gate of its own for the
       proxy banks, enabled only in a proxy pass, is the fix, and it has
       not been built.
   * - Read-once check of the testbench
     - The read beats of a frame are counted per luma plane address, so the
       count is not checked, and the log says so, when two descriptors of the
       same planes were submitted before the result was taken. Frames that
       end with an error or an abort are not counted, because the interface
       document requires the once-each rule only of a frame that runs to its
       end.
   * - Quarter-resolution proxy sign-off
     - The proxy codes at the top level, and its tests run in ``make test`` on
       every build, bit-exact against the reference model. ``make synth`` and
       every target of ``make netlist-test`` pass on this tree's RTL, and the
       8K and 4K60 runs passed on commits before the changes of rsl_csr and
       rsl_pack_wr (README, Release 1.0). On the current constraints rsl_pwr,
       rsl_csr and both FIFO blocks of rsl_pack_wr pass, and rsl_proxy and
       rsl_fetch have not been laid out (see Layout on the current
       constraints). rsl_pack grew to about 114,000 cells, 103,465 of them in
       rsl_pack_wr, whose four beat FIFOs of 16 x 256 bits hold most of them,
       so it is taken by its FIFO blocks, and the logic beside them (the
       header, slice-size and index logic of rsl_pack and the AXI control and
       small FIFOs of rsl_pack_wr, about 22,000 cells) has not been laid out. A
       hierarchical layout with the FIFO blocks as macros, or the beat FIFOs in
       RAM macros, would cover it.
   * - CI time
     - A clean-clone ``.ci/run`` of commit 53708d8 with ``CI_NPROC=2``,
       pinned to two cores while layouts ran on the other six, passed in
       122.1 minutes (7,323 s), past the 120-minute limit: formal took 19
       minutes, the tests, mutants, lint and elaboration 103, and the
       coverage merge 12 s. In that run the three-lane testbench took 693 s
       to build and its 101 tests 1,126 s of simulation, so from the next
       commit on ``make test`` leaves the three-lane sets out on one or two
       cores (see Three-lane build), about 15 minutes of a 2-core run by
       those figures. The 2-core time with that change has not been
       measured, and neither has a 2-core run on an otherwise idle machine
       (commit c051db6 took 98.8 minutes on one). On 8 cores a clean-clone
       run of commit 8b189f1 passed in 33.4 minutes (2,003 s), past the
       30-minute aim. A CI run whose cores are shared at equal weight with
       other work took longer than 120 minutes, and ``chain_lanes24`` then
       passed its task limit, so the run needs its cores to itself.
   * - Write master proof depth
     - At the shipped sizes ``pack_wr_order_axi256`` and
       ``pack_wr_order_axi128`` prove, with the proxy source, that every
       accepted address gets exactly its beats in order, that no address is
       issued before its beats are held and that every B response is
       counted, but only to depth 10 (smtbmc boolector). Step 11 runs past
       five minutes with every engine tried, so a whole 16-beat burst
       appears there only in the cover trace. The same properties are
       proved unbounded at the proof size, where rsl_pack_wr has 4-beat
       bursts, banks of 4 beats and a proxy burst queue of 2 and every other
       part is as shipped. No unbounded proof covers the shipped burst
       length and depths. The proof-size proof is split into twelve tasks
       per bus width, which stand only together. On this tree all 24
       passed on a 2-core machine shared with a CI run, where they got a
       few percent of a core. Six passed inside ``make formal``, two hit
       its 300 s limit there, and the others ran only with sby and no
       limit, some for up to 694 s. Each used 15 to 44 s of CPU, but their
       wall-clock times on a free 2-core machine, and what the 26 new tasks
       add to the CI formal step, are not measured.
   * - Write master without proxy bursts
     - That rsl_pack_wr with no proxy burst offered is cycle-identical to
       the write master before the proxy stream was shown by running the
       old pack testbench against both (seeds 1 to 5 at both bus widths,
       identical logs) and by a miter of the two proved from reset to depth
       9. Its induction step did not finish in 15 minutes, and the miter is
       not committed.
   * - Submit of a proxy descriptor
     - A submit with the proxy bit copies eight queue words instead of six,
       so the next register write waits two cycles longer, and the proxy
       pass starts 8 cycles after the main pass completes while its derived
       geometry settles. A descriptor without the bit is unchanged.
   * - Register block test gaps
     - The place of an overflow in the order of events of one cycle is
       tested in the csr unit testbench only, because the overflow has no
       port cycle at the top level. ``test_submit_at_start`` of that
       testbench passes on the RTL before and after the submit was made to
       wait for the head to leave the queue, so it does not test the wait.
       A submit at the start of a proxy descriptor's load waits about 21
       cycles, close to the 24-cycle bound of the checker's progress
       property. rsl_pack_wr_chk counts a write response on BVALID alone,
       which holds only because rsl_pack_wr ties BREADY high.
   * - Layout on the current constraints
     - The SDC sets a period of 2,776 ps and hold budgets of 139 ps on every
       port (README, Layout), and only layouts of commit 3c2bea8 or later sign
       a block off on it. Of ``PNR_BLOCKS`` these pass: rsl_sbuf_bank,
       rsl_code, rsl_alpha_token, ``rsl_fifo:WIDTH=288,DEPTH=4``, rsl_tokenize,
       rsl_pwr, rsl_alpha_chain, rsl_alpha_word, rsl_alpha_pack,
       rsl_alpha_code, rsl_ent_word, rsl_sbuf_rd,
       ``rsl_fifo:WIDTH=256,DEPTH=16``, rsl_ent_pack, rsl_csr, rsl_qsearch,
       rsl_qmul, rsl_dct_lane, rsl_chain and rsl_qpre. rsl_fetch and rsl_proxy
       have not been laid out (each needs about 20 GB in detailed routing, so
       the machine alone). rsl_sbuf_wr is a miss after two attempts, with -2 ps
       of hold slack at BC at a write data output as its best figure, and
       rsl_alpha_buf is one too (see Hold budgets of the ports). Of
       ``PNR_LANES3_BLOCKS`` these pass: ``rsl_fetch_seq``, ``rsl_fetch_walk``,
       rsl_proxy_mean, ``rsl_fetch_rd``, ``rsl_fetch_fmt``,
       ``rsl_proxy_plane:CHROMA=1``, ``rsl_tokenize:NUM_LANES=3``,
       rsl_proxy_drain and ``rsl_fifo:WIDTH=648,DEPTH=4``. rsl_sbuf_bank3 and
       ``rsl_fetch_alpha:RD_DATA_W=512`` are misses after two attempts,
       rsl_fetch_alpha with -0.7 ps of hold slack at BC at an output as its
       best figure. rsl_proxy_plane ended 0.1 ps short of hold at BC at an
       output, and its second attempt has not run. The other three-lane blocks
       (``rsl_fetch_ring:RD_DATA_W=512``, ``rsl_ent_word:NUM_LANES=3``, both
       kinds of rsl_sbuf_rd3, ``rsl_ent_pack:NUM_LANES=3,SIDE_W=20``,
       ``rsl_qmul:NUM_LANES=3``, rsl_sbuf_wr3, ``rsl_qpre:NUM_LANES=3`` and
       ``rsl_chain:NUM_LANES=3``) have not been laid out. In most first
       attempts that failed, an output port ended 0.1 to 4 ps short of hold at
       BC after detailed routing, although it was repaired with a 20 ps margin.
       Those blocks are repaired at 40 ps, with repair in rounds where the
       stock budget runs out, but not every block has these settings. rsl_fetch
       was a miss after two attempts on the earlier constraints, where its 800
       ps clock tree put more than 10,600 hold buffers on its input paths and
       their chains crowded the die edge where ``m_axi_rdata`` enters, and
       syn/pnr/fetch_macros.tcl still has the positions of that smaller die.
   * - Gated clock trees
     - The two gates of rsl_dct_lane have been through routing on the current
       constraints (3,614 and 1,075 sinks, 327 and 300 ps of insertion delay at
       WC, README, Layout). rsl_fetch and rsl_proxy, whose gates are inside
       them, have not been laid out. The gates of rsl_alpha, rsl_pack, rsl_sbuf
       and rsl_fetch's sub-modules sit outside the laid-out blocks and are in
       no layout. A sub-module's gated clock input is timed as an ideal clock
       in phase with the parent clock, so the parent's gate delay and the skew
       between the two trees are not modelled.
   * - Hold budgets of the ports
     - The SDC gives every input a minimum delay of 139 ps and every output a
       minimum delay of -139 ps, so two laid-out neighbours compose at BC
       without a top-level hold run. No run times the assembled units for hold,
       and the top level's clock distribution to each unit's clock port is not
       modelled. Inputs that write RAM macros directly need 100 to 160 ps of
       hold delay per bit at BC beyond the budget, on about 400 input bits of a
       slice buffer bank. rsl_sbuf_bank, rsl_sbuf_bank3 and rsl_alpha_buf
       therefore repair hold in rounds (syn/pnr/hold_cts.tcl), which may add
       more buffers than the block has instances. rsl_sbuf_bank passes that
       way. rsl_sbuf_bank3 and rsl_alpha_buf are misses after two attempts,
       because detailed placement at the clock tree finds no site beside the
       macro pins for some of their hold buffers (219 of 4,533 in
       rsl_alpha_buf, whose hold slack after the repair was +20 ps). A register
       stage in front of the macro ports, or a larger budget on those ports
       alone, would remove the chains.
   * - Hold uncertainty
     - The SDC gives hold 20 ps of clock uncertainty and setup 50 ps. With
       50 ps on hold, repair reached its buffer limit in rsl_qsearch and
       rsl_tokenize. Most blocks that pass on the current constraints have
       0 to 7 ps of hold slack at BC (README, Layout), so their margin
       rests on the 20 ps.
   * - BC timing of XOR, XNOR and half-adder cells
     - OpenSTA warns (STA-1111) that the timing groups of these cells in the
       fast-corner library do not match the slow-corner cells, so their BC
       hold may be timed with slow arcs, which is optimistic for hold. The
       warning comes from the platform's libraries.
   * - Power from VCD activity
     - Power is measured only on blocks that finished routing. Flops take
       their activity from the VCD by register name, and ``make pnr`` fails a
       block with more untraced flops than syn/pnr/untraced_flops.txt
       allows. The untraced ones (8 of 8,012 in rsl_fetch, 14 of 11,535 in
       rsl_pack, 69 of 1,524 in rsl_sbuf_wr and a few in six other blocks)
       are flops that synthesis left without a register name, and bits of
       the state registers of rsl_csr and rsl_qsearch that synthesis recodes
       one-hot. They and every combinational net keep OpenSTA's propagated
       activity. The recoded bits that do match a name take the activity of
       the RTL's binary bit, which is wrong for a one-hot bit. rsl_code and
       rsl_tokenize take their activity from their instances in rsl_ent,
       because the counter banks are not traced.
   * - Whole-design timing before placement
     - ``make synth`` times the netlist after synthesis only, with no
       parasitics and no buffering of nets that cross module boundaries.
       The worst path of one counter on its own (+528 ps) runs from the
       operand enable port through the isolation gate into the multiplier,
       timed with a 30% input budget. In the whole-netlist run
       (``SYNTH_FLAT=1``, on the RTL before the proxy stream) the whole
       design has +1207 ps.
   * - Netlist tests
     - The whole netlist (2.86 million cells) fits in neither simulator here.
       ``make netlist-top`` and ``make netlist-reset`` replace groups of units
       of the RTL top level by their netlists. The two counter banks
       (1.11 million cells each) have run only one counter at a time, never
       whole, and no build has every unit as a netlist at once. A unit that
       runs as a netlist loses its own bound checkers in that build. The
       top-level testbench samples the power controller's ``gate_en`` port,
       which the netlist of rsl_pwr keeps, and the netlist-top group with
       rsl_pwr passes with that monitor.

       On the three-lane build (4.48 million cells) the netlist-reset
       groups, netlist-reset-counter, netlist-code and netlist-rcount pass,
       and so do the netlist-top groups of rsl_fetch and rsl_qsearch, of
       rsl_dct, of rsl_alpha and rsl_proxy, and of rsl_pack and rsl_csr.
       The netlist-top groups of rsl_quant, of rsl_ent and rsl_pwr, of
       rsl_sbuf and of counter 0 of each bank pass as well, on commit
       fbb89e8 with the netlists of commit ad9791e. Their Verilator builds
       take 5.4 to 5.6 GB each, more than the others, and the first build
       of the u_fine group was killed by the kernel when layouts beside it
       took the memory (README, Three-lane build). The bank testbench has
       two lanes only, so the 24-lane counter netlist runs in the token
       path testbench, where 481 slice byte counts come from the netlist
       and the bank's own logic stays RTL. The default build's netlist targets have not
       run since they learned ``NETLIST_PARAMS``, because no default
       netlists were at hand. Their commands were compared with
       ``make -n`` before and after the change, and they differ only by
       the lane-count check, the lane parameter of the reset benches and
       the order of two Verilator options. The counter selector now takes
       the bank's lane count, which is 2 there.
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
       flops per bank), 2,548 flops of the slice buffers, 1,479 of the DCT
       and 567 of the fetch run on the free-running clock. Their data are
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
       slice with a positive budget the mean fill is 81.6% (README, Measured results).
   * - Cycles per block of the smaller builds
     - Measured on one 512 x 128 frame, start-up included, so they read
       higher than a full frame would.
   * - Formal proofs at reduced sizes
     - The fetch read-path proof lets the walker issue at most 4 bursts at a
       time (the tracker holds 16); the run at 16 did not finish in 12
       minutes. The AXI4-Lite write progress check is bounded at depth 40,
       because pdr gave no answer. The slice buffer cover reaches only the
       first handover from fill to the coarse pass.
   * - Luma pairs of the three-lane DCT in bursts
     - In 4:4:4 on three lanes the luma pairs leave ``m_luma_*`` in bursts of
       eight beats, one every cycle, followed by eight idle cycles, instead
       of one beat every other cycle. A lane that took the left and right
       rows of a line on alternate cycles would fill both banks of its
       transpose buffer at once and could read neither until both were
       full, which halves its rate, so each lane takes a whole block and
       lane 0's first block is held for eight columns (Forward DCT, section Three lanes). The
       peak into rsl_sbuf is still 16 pairs in a cycle, but the slice
       buffers must take eight such cycles in a row.
   * - Three-lane DCT not laid out
     - At NUM_LANES = 3 rsl_dct has been simulated, linted and timed after
       synthesis only (Forward DCT, section Results). ``make pnr`` has not
       run. Its netlist passes the six three-lane frames of netlist-top and
       the netlist reset test (README, Three-lane build).
   * - Three-lane coder at its widest chunk
     - On three lanes rsl_ent_word is built for chunks of up to 768 bits,
       but the longest chunk in ``make test-ent`` is 614 bits, because no
       phase gives 24 codes of 32 bits in one beat. Words from a chunk of
       more than 512 bits are checked against the reference model. The
       limit itself is checked only by the bound checker.
   * - Three-lane weighting in two rsl_qpre instances
     - On three lanes rsl_quant weights pairs 8 to 11 in a second 8-pair
       rsl_qpre with its top four pairs tied to zero, because no 12-pair
       rsl_qpre exists yet. The unused lanes are left for synthesis to
       remove, which has not been checked.
   * - Three-lane quantizer, coder and counters not laid out
     - At NUM_LANES = 3 rsl_quant (191,956 cells), rsl_ent (224,488 cells) and
       the counters pass ``make synth SYNTH_PARAMS="NUM_LANES=3"``, where none
       has an endpoint among the design's 5,000 worst, which end at +1,134 ps.
       Of their three-lane sub-modules ``rsl_tokenize:NUM_LANES=3`` passes on
       the current constraints, and rsl_ent_word, rsl_ent_pack, rsl_qmul,
       rsl_qpre and rsl_chain at three lanes have not been laid out (README,
       Layout). rsl_qpre and rsl_chain (about 67,000 cells each) need the
       machine alone to route.
   * - Three-lane proxy fed by a stand-in fetch
     - The three-lane build of the proxy testbench regroups the beats of the
       two-lane fetch into the beats of a three-lane fetch (triple 4:4:4
       beats, tile ends of 512-sample fetch tiles, the last column modulo
       256). rsl_fetch has a three-lane build of its own, but the proxy
       testbench has not been moved onto it. The 4:4:4 beats therefore arrive in bursts of 16 after each macroblock, not at the
       fetch's own rate. rsl_proxy expects the three-lane fetch to place a
       4:4:4 beat under the luma line's place and to give the last column of
       a fetch tile as its last x modulo 256. It closes its own tiles every
       16 macroblocks (32 in 4:2:2 chroma) from the line, column and last
       column fields and ignores the fetch's tile end on three lanes.
   * - Proxy flush with writes blocked on two lanes
     - The proxy unit case "flush with writes blocked" flushes after 900 row
       beats or after 2,000 cycles without one. On the two-lane builds its
       picture (300 x 40 4:4:4) has 912 beats per macroblock row, so the
       flush comes first and the case never holds full tile buffers behind
       blocked writes through a long stall. Only the three-lane build, whose
       triple beats stall at 304, reaches that state. No two-lane case does.
   * - Three-lane proxy at the top level
     - At NUM_LANES = 3 rsl_proxy codes the 8K 4:4:4 proxy frames of
       ``perf_8k_proxy_444_sw8`` and ``perf_8k_proxy_444_sw1`` bit-exact and is
       synthesized in the build (52,014 cells, 8 macros). It cannot be routed
       whole in the memory of the layout machine, so it is laid out by its
       sub-modules (README, Layout). On the current constraints rsl_proxy_mean,
       ``rsl_proxy_plane:CHROMA=1`` and rsl_proxy_drain pass, and
       rsl_proxy_plane ended 0.1 ps short of hold at an output in its first
       attempt.
   * - Synthesis of the lane-count modules
     - rsl_qpre, rsl_qmul, rsl_tokenize, rsl_chain and rsl_rcount_counter take
       ``NUM_LANES``. ``make synth SYNTH_PARAMS="NUM_LANES=3"`` times one
       counter on its own with its ports at the constraint budgets at +412 ps
       (an operand enable to the 24-lane multiplier), with rsl_chain 67,168
       cells, rsl_qmul 51,662 and rsl_tokenize 9,139. Of them only rsl_tokenize
       has been laid out at 24 lanes on the current constraints (see Three-lane
       quantizer, coder and counters not laid out).
   * - Counter bank testbench at two lanes
     - rsl_rcount takes ``NUM_LANES`` and passes the padding count of each
       last beat to its counters, but ``make test-rcount`` builds the bank
       at two lanes only. At three lanes the bank runs only in the
       top-level tests of the three-lane build. At two lanes the bank's own
       logic is proved equal to its copy before the change by
       ``formal/equiv/lanes.sh`` (counters and weighting stage as black
       boxes, each proved on its own by the same script), which is not part
       of ``make ci``. For the same reason the three-lane mutant draw leaves
       rsl_rcount out, and no mutant row sits on its three-lane lines.
   * - Two-lane equivalence
     - At NUM_LANES = 2 each unit that the three-lane work changed is
       compared with its RTL before that work (Verification runs, Two-lane
       equivalence), and every comparison that was run is equal. The runs of ``make equiv-dct``,
       ``make equiv-ent`` and ``make equiv-fetch`` date from the commits
       that added them and were not run again on this tree, although the
       two-lane files of those units have not changed since.
       formal/sbuf/sbuf_equiv.sh no longer runs against 1069bbd, because
       rsl_defs.vh changed after it. It proved the two-lane rsl_sbuf equal
       to 8fd42b8, the commit before the early take of the three-lane
       readers, and was not run against an older commit. rsl_csr is
       compared with its RTL after the split into modules, and the split itself was proved by a
       script that is not committed. The rsl_csr proof gives the old
       register file the CONFIG read by an edit, and no fault was planted
       in that edit. None of these runs is part of ``make ci``.
   * - Units not decided by eqy
     - A unit that eqy cannot decide must be laid out again on the default
       build. eqy did not decide rsl_proxy, rsl_sbuf or the flattened
       rsl_rcount, and was not tried on rsl_venc. They are shown equal by Yosys
       on their own logic with black boxes (abc pdr on a miter for rsl_sbuf).
       On the current constraints rsl_sbuf_bank, rsl_sbuf_rd and the counter's
       sub-modules rsl_qpre, rsl_qmul, rsl_chain, rsl_code and rsl_tokenize
       pass, rsl_sbuf_wr is a miss, and rsl_proxy has not been laid out
       (README, Layout), so the rule is not yet met for rsl_sbuf and rsl_proxy.
       The logic of rsl_rcount beside its sub-modules and rsl_venc as a whole
       are not laid out, so for them the rule is met only by ``make synth`` of
       the whole design.
   * - Three-lane fetch sign-off
     - rsl_fetch at NUM_LANES = 3 runs in its unit testbench, in the read
       tracker proof and in the top-level tests of the three-lane build, where
       the 8K runs meet their limits. It is timed inside ``make synth
       SYNTH_PARAMS="NUM_LANES=3"`` (58,135 cells, 24 macros, no endpoint among
       the design's 5,000 worst). It cannot be routed whole in the memory of
       the layout machine, so it is laid out by its sub-modules (README,
       Layout). On the current constraints rsl_fetch_seq, rsl_fetch_walk,
       rsl_fetch_rd and rsl_fetch_fmt pass, the row queue
       (``rsl_fifo:WIDTH=648,DEPTH=4``) passes, rsl_fetch_alpha is a miss after
       two attempts, and rsl_fetch_ring, whose six slot macros carry the
       512-bit words, has not been laid out (it was a miss after two attempts
       on the earlier constraints, and its detailed route needs the machine to
       itself). ``make lint`` and ``make elab`` reach it through the three-lane
       top level, and the elaboration finds nothing in rsl_fetch.
   * - Read bus margin of three-lane 4:4:4 with alpha
     - At one 4:4:4 beat every other cycle a macroblock needs 32 read beats
       of 512 bits in 32 cycles when alpha is on, so the read bus has no
       spare cycle. The unit test held that rate at a 200-cycle latency
       without 4 KB splits. Splits or a longer latency will slow the fetch
       below it, which the alpha limit of 4.8 cycles per block allows (it
       needs 0.375 beats per clock). The 8K 4:4:4 frames with alpha on the
       three-lane build take 3.12 and 3.06 cycles per colour block at slice
       widths 8 and 1 against 2.72 and 2.87 without alpha, so the bus holds
       the rate there with 4 KB splits and a 200-cycle latency.
   * - Three-lane slice buffers sign-off
     - The three-lane slice buffers run in their unit testbench, in the
       ownership proof and in the top-level tests of the three-lane build. They are timed only inside ``make synth
       SYNTH_PARAMS="NUM_LANES=3"`` (rsl_sbuf 183,635 cells and 72 macros,
       no endpoint among the design's 5,000 worst). rsl_sbuf_bank3 is a
       miss after two attempts on the current constraints (see Hold
       budgets of the ports), and rsl_sbuf_wr3 and rsl_sbuf_rd3 have not
       been laid out. The early take of the readers (Slice buffers, section
       Ownership) came after that synthesis run and has not been timed.
       The front test takes 23.64 samples per clock through them in 4:4:4
       against 24 (see Three-lane front rate).
   * - Three-lane front rate
     - The front rate of 24 samples per clock in 4:4:4 on the three-lane
       build is a miss after two attempts, with a best figure of 23.64
       (``make test-front-lanes3``, the design as first built and then with
       the early buffer take of the readers). The target stands and the
       test keeps failing. ``make test-front-lanes3`` fails its three 4:4:4 rate checks, with
       23.64 samples per clock into the DCT after the first row against 24,
       progressive and across the field boundary. Its 4:2:2 frames hold
       16.00. The slice buffer fill is the first stage that stalls, because
       the fill of a group waits for the coding of the group four before it.
       Each buffer goes round the ring of fill, coarse, fine and coding
       readers in 1,040 cycles, 260 per group of 8 macroblocks against 256
       at the fill, and each reader port is idle for 3 cycles per group.
       Of the 1,040 cycles, 1,027 are work: 256 Cb/Cr columns at the fill
       and 257 words at each reader (86 luma and 171 chroma words, the last
       of each component padded). The other 13 are 8 cycles in which the
       fill's luma skid drains after the last Cb/Cr column, because the last
       luma and Cb/Cr block pairs of a group share half 1 and the DCT gives
       them in the same cycles, 4 cycles of the fill's write pipeline, and
       the cycle in which the coding reader's last request releases the
       buffer. The readers take their buffers early and lose no cycle
       between them (the handovers cost 6 cycles per ring before, and the
       figure was 23.53). Even without the 13 cycles each reader needs 257
       cycles per group, which allows at most 23.91, so the rate of 24 at
       slice width 8 needs more than the removal of handover cycles. The
       fetch and the DCT wait only behind the fill (verification guide,
       section Front test on three lanes). The default build's figures of
       15.85 and 15.90 against 16 come from the same wait, about 2.5 cycles
       per group, and its front test holds no frame to the rate.
   * - Three-lane slice buffer proof is bounded
     - ``sbuf_lanes3_mb1`` is a bounded check at depth 26, because neither
       abc pdr nor k-induction closed within the time of a CI task. abc pdr
       ran for 30 minutes and proved 123 of the 131 properties and lemmas,
       leaving the release order of the fine and coding readers and the
       lemma that the buffers a stream has finished follow the oldest
       unreleased one. k-induction at depth 4 failed on the lemma that
       orders the columns in the luma skid. Depth 26
       does not reach one stream lapping the other round the four buffers,
       which the unit testbench covers with one stream at 3%.
