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
       on every build, its 8K throughput meets every limit and
       ``make netlist-test`` passed with rsl_alpha as a netlist on the alpha
       RTL. Laid out whole, rsl_alpha (68,604 cells) overflowed global
       routing where its token logic crowds the input pins, so it is taken
       by its sub-modules, and all six of them pass. Of the other units that
       alpha changed, rsl_csr, rsl_pwr, rsl_qsearch, rsl_sbuf_rd and
       rsl_sbuf_wr pass on the RTL before the proxy stream, and so do
       rsl_pack and rsl_fetch (README, Layout).
   * - Interlaced field scans sign-off
     - Interlaced frames code at the top level, and their tests run in
       ``make test`` on every build, bit-exact against the reference model.
       On this RTL the 8K interlaced frames meet the throughput target, the
       progressive 8K figure and the 4K60 duty are no worse than on the alpha
       RTL, ``make synth`` times the whole design with positive slack and
       ``make netlist-test`` passes with an interlaced frame in every
       netlist-top group (README, Measured results). Every block that the
       interlaced frames changed passes ``make pnr`` on the RTL before the
       proxy stream, rsl_fetch included.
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
   * - Read-once check of the testbench
     - The read beats of a frame are counted per luma plane address, so the
       count is not checked, and the log says so, when two descriptors of the
       same planes were submitted before the result was taken. Frames that
       end with an error or an abort are not counted, because the interface
       document requires the once-each rule only of a frame that runs to its
       end.
   * - Quarter-resolution proxy sign-off
     - The proxy codes at the top level, and its tests run in ``make test``
       on every build, bit-exact against the reference model. Not run on
       this RTL: the 8K throughput with the proxy (``perf_8k_proxy_sw8`` and
       ``perf_8k_proxy_sw1``, limit 4.4 cycles per 8x8 block over both
       frames), the 4K60 duty with the proxy (``duty_4k_proxy``), and the
       ``perf_8k`` set and ``duty_4k`` without it; ``make synth``,
       ``make synth SYNTH_FLAT=1`` and ``make netlist-test`` with a proxy
       frame; ``make pnr`` of rsl_proxy and of rsl_fetch, rsl_csr, rsl_pack
       and rsl_pwr on their changed RTL. Every other figure of these blocks
       comes from the RTL before the proxy stream. ``make synth-unit`` gives
       rsl_proxy +938 ps (6,578 flops, eight 64 x 256 macros) and rsl_csr
       +1435 ps (30,682 cells).
   * - Top-level cover point of a 4 KB proxy split
     - ``c_proxy_burst_split_4k`` of dv/tb/tb_proxy_cover.sv is never hit.
       The write memory counts a proxy burst that ends on a 4 KB page inside
       a proxy line, and no top-level test has counted one, although
       ``proxy_read_error`` writes 600-wide proxy lines across pages. Whether
       the count or the test is at fault has not been found. ``make
       test-proxy`` checks bursts split at 4 KB at the unit level.
       dv/coverage/known_missed.txt lists the point, so ``make coverage``
       reports it instead of failing.
   * - CI time
     - One clean ``.ci/run`` of this tree on 8 cores took 32.6 minutes, over
       the 30-minute aim, because the proxy stream added 28 top-level tests,
       two unit testbenches and ten mutant rows. The 2-core time has not
       been measured on this tree; the last figure, 83.3 minutes, is from the
       tree before the fetch walkers moved behind the fetch gate.
   * - Write master proof depth
     - ``pack_wr_order`` proves, with the proxy source, that every accepted
       address gets exactly its beats in order, that no address is issued
       before its beats are held and that every B response is counted, but
       only to depth 10 (smtbmc boolector). Step 11 runs past five minutes
       with every engine tried, so a whole 16-beat data burst appears only in
       the cover trace. An unbounded proof needs lemmas that tie the tags in
       the four beat banks to the source counters.
   * - Write master without proxy bursts
     - That rsl_pack_wr with no proxy burst offered is cycle-identical to
       the write master before the proxy stream was shown by running the
       old pack testbench against both (seeds 1 to 5 at both bus widths,
       identical logs) and by a miter of the two proved from reset to depth
       9. Its induction step did not finish in 15 minutes, and the miter is
       not committed.
   * - Mutant m56
     - The row on the even-line load of rsl_proxy_mean survives and is
       waived. The copy differs only if the row stream offers an even-line
       beat that is not taken between the two taken lines of a pair, which
       no test produced. It is not proved equivalent, because at the ports
       of rsl_proxy_mean the copies differ, and a proof would need the fetch
       as its environment.
   * - Size of rsl_csr
     - rsl_csr.v holds 1,159 lines after the proxy pass, beyond the house
       limit of about 600 lines of logic, although the proxy staging, queue
       words and shadow moved to rsl_csr_proxy.v.
   * - Submit of a proxy descriptor
     - A submit with the proxy bit copies eight queue words instead of six,
       so the next register write waits two cycles longer, and the proxy
       pass starts 8 cycles after the main pass completes while its derived
       geometry settles. A descriptor without the bit is unchanged.
   * - Layout (``make pnr``)
     - Every block passes on the RTL before the proxy stream, as the
       README's Layout section lists. rsl_fetch (37,571 cells) passed on its
       second attempt with all twelve ring macros placed. The first was
       ended by the out-of-memory killer in detailed routing at 19.4 GB, and
       the second peaked at 19.7 GB, so it needs the machine nearly alone.
       rsl_proxy has not been laid out, and rsl_fetch, rsl_csr, rsl_pack and
       rsl_pwr have not been laid out again on their proxy RTL.
   * - Gated clock trees
     - The gates of rsl_dct_lane (3,614 and 1,075 sinks, 317 and 298 ps of
       insertion delay at WC) and rsl_pack (11,535 sinks, 330 ps and 24 ps of
       skew at WC) have been through routing. That of rsl_fetch (1,956
       sinks before the alpha plane) has now been through routing too: on
       the RTL before the proxy stream it drives 4,102 sinks with 612 ps of
       insertion delay and 114 ps of skew at WC, and the free-running tree
       reaches 677 ps with 558 ps of skew. The two gates of rsl_alpha sit outside its laid-out
       sub-modules, and were last through a clock tree when rsl_alpha was
       laid out whole (4,912 and 2,637 sinks, 746 and 691 ps at WC). A
       sub-module's gated clock input is timed as an ideal clock
       in phase with the parent clock, so the parent's gate delay and the
       skew between the two trees are not modelled.
   * - Clock insertion delay against the minimum input delay
     - The SDC's 10% minimum input delay assumes 150 to 300 ps of insertion
       delay in the neighbouring units. Behind the clock gates it reached
       746 ps at WC in rsl_alpha laid out whole after the clock tree, 317 ps
       in rsl_dct_lane and 330 ps in rsl_pack after routing, and 612 to
       677 ps in rsl_fetch. rsl_fetch closes hold at the clock tree with
       9,612 hold buffers, 4,215 of them on its input nets, 2,734 on the R
       data register and its flags and about 2,340 on the walkers'
       configuration inputs. The fix is either a shallower tree at the ring
       macros (a smaller die was not tried) or input delays modelled against
       the insertion delay of the neighbouring units.
   * - Hold uncertainty
     - The SDC gives hold 20 ps of clock uncertainty and setup 50 ps. With
       50 ps on hold, repair reached its buffer limit in rsl_qsearch and
       rsl_tokenize. rsl_csr passes hold at BC on this RTL with 2 ps to
       spare, so its margin rests on the 20 ps.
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
   * - Luma stream of the slice buffers at the top level
     - rsl_sbuf has the ``s_luma_*`` ports at both lane counts, and rsl_venc
       does not connect them until the three-lane top level is assembled.
       Until then ``make lint`` fails on every build with the missing pins of
       ``u_sbuf`` (Verilator PINMISSING, slang unconnected ports). ``make
       elab`` and the tests pass, because two lanes ignore the stream.
   * - Three-lane slice buffers sign-off
     - The three-lane slice buffers run in their unit testbench and in the
       ownership proof only. They have not been synthesized, timed or laid
       out, no top-level test runs them, and the front test does not yet
       measure 24 samples per clock through them.
   * - Three-lane slice buffer cover points
     - The cover points of the three-lane fill and readers
       (dv/checkers/rsl_sbuf_wr3_chk.sv, dv/checkers/rsl_sbuf_rd3_chk.sv)
       are hit by ``make test-sbuf``, but they are not in the test-plan cover
       files that ``make coverage`` reports.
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
