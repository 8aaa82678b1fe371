Known issues
============

This is the one list of open items: features not built yet, targets not
met or not measured, tests that fail, and weaknesses found by review or by
reasoning. Each line gives its reason.

Features not built yet
----------------------

========================================  ===============================================================
Item                                      Reason
========================================  ===============================================================
Performance monitor and capture buffer    Third release. The register space from 0x400 is kept free.
========================================  ===============================================================

Tests that fail
---------------

These tests stay in ``dv/tests.txt`` with the status ``known``. ``make test``
runs them and reports them, except those the test plan keeps for
``make test-all`` (``centering_16`` and ``top_reconfig``), and they do not
fail CI. Every unit boundary in them is bit-exact with the C model, so each
failure below is a shortfall of the specified algorithms, not a difference
between RTL and model.

===========================  ====================================================================
Test                         Reason
===========================  ====================================================================
timing_8_gains               The strong-gain phase commits an integral shift below the stable
                             range and expects the integrator to reach both rails under random
                             tones. With the tone average (``K`` = 4 at LANES = 8) the smallest
                             effective integral shift is 8, so one block moves the integrator by
                             at most 32,768 of its 8,388,608 rail, and over 100,000 chunks of 20
                             blocks it stayed between −342,104 and 2,352,107. RTL and model agree
                             throughout. ``timing_16_gains`` reaches both rails after 2,819
                             chunks. The average also smooths the fast drift that once drove the
                             loop to a rail, so the phase needs another way to hold the tone
                             error at its extreme. Not in ``make test``, which leaves the unit
                             testbenches at LANES = 8 out.
top_e2e_16qam                16QAM at 16 dB through the seeded channel (dispersion, frequency
                             offset, linewidth, a static rotation, 20 ppm), held to the AWGN
                             theory at 1 dB less SNR (4.5e-3). With RDE between CMA and DD the
                             outputs collapsed onto the inner ring and the checker found no
                             clean frame (weaknesses), so the test goes from CMA straight to DD.
                             With the tone average in timing recovery the RTL run locks with no
                             correction, finds the frames once with three clean frames, is
                             bit-exact on every boundary and reads 19.7 ppm, but gives 6.6e-3
                             on X and 1.6e-2 on Y (7.7e-3 and 4.1e-2 before the average). In the
                             C model (``fd_e2e_sim``, three frames) seeds 1 to 3 give 6.7e-3 to
                             7.0e-3. Over eight frames with ``FRAME_CPR`` 0x3FF2 seeds 1 and 2
                             give 4.9e-3 and 4.5e-3, and 5.1e-3 and 5.0e-3, and with the timing
                             loop off and no clock offset 4.5e-3 and 4.4e-3, and 5.1e-3 and
                             5.0e-3, so timing recovery no longer costs a measurable share.
                             Carrier recovery alone gives 3.1e-3 on the symbol-rate channel
                             (``make targets`` driver, LANES = 16), and the front-end loops and
                             frequency tracking do not change the result. In the model with
                             noise as the only impairment, DD is still converging when the test
                             measures (6.3e-3 after two frames of DD, 4.8e-3 after eight), so
                             the remaining loss lies in the equalizer's convergence and in
                             carrier recovery at the reset settings. Not resolved.
top_e2e_64qam                DP-64QAM at 22 dB through the same channel, with M = 1, N = 15, 16
                             test angles and two ML stages, held to the AWGN theory at 1 dB less
                             SNR (4.2e-3). The slice locks without a correction, the FEC checker
                             finds the frames once, all three frames are clean, the symbol
                             accounting is exact and every boundary is bit-exact, but with the
                             tone average the bit error ratio is 9.9e-3 on X and 1.01e-2 on Y
                             (1.18e-2 and 1.16e-2 before it). In the C model seeds 1 and 2 give
                             1.7e-2 and 1.4e-2, and 8.2e-2 and 9.9e-2, with the timing loop off
                             and no clock offset, so the loss is not in timing recovery. Before
                             the first ML stage took the search count, seed 2 gave 1.30e-2 and
                             1.32e-2, and noise with the clock offset alone (``+e2e_clean``)
                             still gave 9.9e-3, so it is not in carrier recovery's phase
                             estimate either. Acquisition goes from CMA straight to
                             decision-directed LMS at the reset step size, and the equalizer's
                             convergence is the first suspect.
carrier_8_slip_ml_2          The ML-stage slip test at LANES = 8 with seed 2. In the round with
                             N = 7, one ML stage, S = 32 and M = 0, a quarter step at symbol
                             1,965 gives a slip flag on Y but none on X. The RTL and the model
                             agree bit for bit, and no turned symbol leaves the pilot interval.
                             The same setup lost a flag with seed 8 of the older slip test
                             (weaknesses, "Quarter-turn steps with ML stages"). Not resolved.
centering_8, centering_16    Timing recovery and the equalizer in a closed loop with the taps
                             three symbols late. The centering step moves the accumulator the
                             specified way (about 0.006 symbol per block at first, 23 symbols in
                             4,000 blocks in the C model at LANES = 8, and 23.3 symbols in
                             ``centering_16`` with the tone average and the reset gain shifts),
                             but the taps do not follow the moving stream and the centroid stays
                             near 96 (94.2 at the end of ``centering_16``), so the offset never
                             decays. RTL and model agree throughout. With a step 8 or 32 times
                             smaller the centroid falls only after the accumulator has moved by
                             1.5 to 9 symbols, and by jumps of the taps, and with the other sign
                             it does not fall.
                             In the C model, with the same signal and the taps centred, a
                             constant move of 20 units per block in either direction leaves the
                             tap energy on tap 7 while the stream moves by 0.8 symbol, and then
                             smears it over taps 5 to 13. CMA does not pull the taps along with
                             the sampling phase, so centering has to shift the taps of both rows
                             by whole symbols together with a one-symbol move of the
                             accumulator on the same block, which is a change to the timing and
                             equalizer sections.
top_reconfig                 Commits in traffic through the slice at 30 dB: the format in every
                             order, the pilot spacing (16, 128, 32), ML stages 0 and 1, N = 3,
                             the triangular window, the dispersion 2% off and back, and a commit
                             from QPSK to 64QAM that lands in the pilot interval of a quarter-turn
                             step. Every commit lands on the frame it names, lock is held, the
                             FEC checker finds every frame once with exact symbol accounting and
                             no flush or damaged frame, and every boundary is bit-exact with the
                             chained model over 76,955 cycles. The step is flagged as a slip on
                             both polarizations and costs 100 bit errors, inside one pilot
                             interval. The one failing check is the bit error bound: 283 errors
                             outside the step in 1.03e7 bits (2.7e-5), against the AWGN theory of
                             64QAM at 29 dB, which allows none. Counted per commit, over the rest
                             of the old frame and two new ones, every step that holds only QPSK
                             and 16QAM frames has no error, including the format changes into and
                             out of 16QAM and all three spacing changes. The errors come with
                             64QAM frames and follow the carrier settings, 4 to 8 per step with
                             N = 15 and two ML stages, 15 and 19 with one and no ML stage, 47
                             with the triangular window and 115 with N = 3. This points to the
                             64QAM error floor at 30 dB (``top_e2e_64qam``) rather than to the
                             commits, but the test does not record where in the frames the
                             errors fall, so that is not shown.
===========================  ====================================================================

The channel tests keep the timing loop's tap centering off (``TR_CONTROL``
0x1 during acquisition and 0x3 when tracking), which is also its reset
value now. ``top_e2e_qpsk`` (9 dB, 2.9e-3 and 3.4e-3 against 6.0e-3 with
the DD step shift of 10 and the tone average), ``top_e2e_overflow``, the ±100 ppm runs over 2^20
symbols, the rotation sweeps with and without DGD and the channel
run with a bit error bound pass with the phase search in place. Before it,
the pilot phase estimate was the main cause of the excess over the AWGN
theory (2M + 1 pilots at 9 dB leave about 0.145 rad RMS at M = 1), which the
C model showed by switching each contributor off in turn. Timing jitter
added about 0.15 dB on 16QAM, and equalizer tap noise, frequency tracking
and ADC quantization did not contribute measurably.

The lagged singularity (45° rotation and one symbol of DGD through CMA
with the guard, design review case SR-2) has its own testbench,
``tb_equalizer_lagged``, built only for ``equalizer_16_lagged`` and
``equalizer_8_lagged``. It drives both outputs onto one source one symbol
apart (at LANES = 8 lag-0 correlation 0.0004, lag 1 1.0000), and the guard
separates them.

Deliberate test bugs
--------------------

The faults of ``dv/mutants.tsv`` were drawn once across the units, 30 at
first. Seven of those rows named lines that later RTL changes removed (the
demapper noise estimator and lane rewrite and the timing loop rework), so
they left the table together with the proof of M24. A second draw added
M31 to M38, four in control logic and four in the datapath. M07 named a
pairing line of the frame synchronizer that the same-header report
rewrote, so it left too, which gives 30 rows.

Four rows turned out equivalent and are proved so with eqy on the logic
around their line (``dv/formal/m03``, ``m16``, ``m19`` and ``m33``). M33
compares the rounded derotator output with ``>=`` instead of ``>``, and at
equality both branches return the same word. We saw this when it was drawn,
so its proof replaced a run against ``top_freq_8``.

The rows of the dispersion compensator, timing recovery, the equalizer and
carrier recovery now name their unit's tests at LANES = 16, because CI
builds the unit testbenches at that size only. The rows below were run at
LANES = 8 before that change. On the tree before this landing's channel,
carrier and acquisition work all 28 rows outside carrier recovery
were run with ``make mutants``' runner on copies at LANES = 8, and all 24 simulated rows are
killed by their test, including the control rows M06, M09, M10 and M15
that had not run before, and the four proofs pass. M06 (read data driven
high outside a read) and M31 (interrupt status held in reset) stop at a
bound checker assertion before the testbench's own checks see them.

Carrier recovery's three rows were run the same way against the carrier RTL
of this landing, with the first ML stage on the search count, and all three
are killed by ``carrier_8``'s tests. M20 (Y's interpolation weight made
negative) fails every test. M35 (the negative saturation value of the
frequency error) fails ``carrier_8_slip``, where a quarter-turn step
saturates the error. M38 sets the known product of a lane without a known
symbol to all ones instead of zero (``fd_carrier_refs``, polarization Y). It
is not equivalent, because a header group whose first lanes come from an
unlocked block sums those lanes. ``carrier_8`` now starts lock in the middle
of each header group after an unlocked block, and M38 fails there with 17
mismatches in the Y symbols and the frequency error. Carrier recovery joined
``MUTANT_UNITS``, so ``make mutants`` runs all 30 rows. On a clean clone of
this landing all 26 simulated rows were killed by their test (the unit
rows against their LANES = 16 tests) and the four proofs passed.

Targets not met or not measured
-------------------------------

The targets below are the requirements' figures.

========================================  ===============================================================
Target                                    Status
========================================  ===============================================================
Required SNR within 1.0 dB of AWGN        Met with the C model at LANES = 128 on the symbol-rate channel
theory and 0.3 dB of a float model        (``make targets``, README). Not measured through the slice end
                                          to end, because the equalizer and timing loops in front of
                                          carrier recovery are not part of that sweep.
Lock within 2^20 symbols, no false lock   Met with the C model at LANES = 128 (``make targets``), with
                                          control emulated per cycle at the model's unit latencies, not the
                                          RTL's. From reset, with the default limits and QPSK at 12 dB, the
                                          sequencer leaves FRAME on lock after 892,800 to 926,720 symbols
                                          at nine seeded corners (nominal, offsets of ±3.95 GHz, both ends
                                          of the dispersion scan range, a polarization swap, half a symbol
                                          of DGD and ±100 ppm), with no timeout. The frequency search takes
                                          573,000 of these symbols, so the margin is only about 120,000
                                          symbols, and ``ACQ_DONE`` follows at 1,023,616 to 1,058,816.
                                          Noise alone gives no frame lock and no FEC word in 2^20 symbols.
                                          Through the slice the ``top_acq*`` tests at LANES = 16 lock
                                          after 780,656 to 811,120 symbols, and ``top_acq_8`` after
                                          777,433 (``make test-all``).
Blind-mode BER factor within 15% of 1.43  Met with the C model at LANES = 128 on the symbol-rate channel
                                          (``make targets``): DP-64QAM at 18.68 dB, 0.25 dB above the
                                          AWGN threshold, with the 64QAM carrier settings and 2^20
                                          symbols gives 3.02e-2 after differential decoding against
                                          1.98e-2 for plain decisions of the same symbols, a factor of
                                          1.53 (±0.5% at 95%). The same run repeats the README's other
                                          target figures (18.69 dB, 13.13 dB, 9 slips).
                                          Through the slice, ``top_blind`` measures 1.54 (±2.1%) at
                                          21 dB and LANES = 16, where the bit error ratio after
                                          differential decoding is 2.4e-2.
Coverage and formal CI targets            Not in CI yet. The control checkers have a bounded proof
                                          (``make formal``, depth 40) that runs outside CI.
``make synth`` at LANES = 128             Fails, because not every module has a result. On this landing's
                                          RTL, 68 of the 183 module runs were timed before the run was
                                          stopped, every one buffered and with positive setup slack
                                          (worst +776 ps, fd_demapper_lane, from the level products input
                                          to a product register), so no path is listed as failing.
                                          fd_carrier_window (VALUES = 2) went past 2.8 GB in Yosys and
                                          was not retried alone, and the other 114 were not reached: most
                                          leaves of the carrier, dispersion compensator, FFT, frame
                                          synchronizer and control, the RAM wrappers, and the unit tops
                                          fd_cdc, fd_equalizer, fd_framesync, fd_carrier, fd_ctrl and
                                          fd_slice. Of the unit tops, fd_frontend, fd_timing, fd_freq and
                                          fd_demapper are timed. fd_cdc_tone (FFT_SIZE = 512) had no
                                          result after 25 minutes of timing, and fd_carrier_window
                                          (VALUES = 16) takes about 28 minutes only to be read. The
                                          demapper now times buffered at +1,728 ps, with a copy of its
                                          valid pipeline per two lanes, and the frequency word of fd_freq
                                          is one carry chain (+1,682 ps on that path). fd_fe_correct,
                                          fd_fe_deskew, fd_tr_farrow, fd_tr_repacker and fd_eq_gradient,
                                          which had no result before, are timed. Timing is taken before
                                          placement with no wire parasitics, so a positive slack does not
                                          show that a stage meets 2.99 ns after layout. The modules that
                                          the acquisition sequencer, blind mode and the tone average
                                          changed were run again on their own (``--only``): fd_ctrl_acq
                                          +1,341 ps, fd_tr_tone +1,310 ps, fd_tr_loop +1,562 ps,
                                          fd_carrier_unwrap (with the blind anchor) +1,730 ps and
                                          fd_demapper_pack (with the differential decoder) +1,890 ps. The
                                          carrier modules were run again on their own (one job, steps of
                                          up to 25 minutes): fd_carrier_front times buffered at
                                          +1,135 ps, from a first ML product to the first ML window (both
                                          black boxes), and the other 31 carrier runs that finished are
                                          buffered and positive, the least being fd_carrier_phase
                                          +1,195 ps, fd_carrier_queue +1,230 ps, fd_carrier_lane
                                          +1,272 ps, fd_carrier_search_lane +1,392 ps and
                                          fd_carrier_select +1,398 ps. fd_carrier_back and
                                          fd_carrier_window (VALUES = 2 and 16) went past 2.8 GB in
                                          Yosys. Alone at 5.5 GB, fd_carrier_back went past that limit
                                          too, and the window runs were stopped without a result.
``make pnr`` at LANES = 8                 Only the control unit has been taken through the flow. Every
                                          other unit is past 40,000 cells and needs its lane-level
                                          modules laid out one by one. The RAM wrappers now map to the
                                          PDK's macros under ``SYNTHESIS``, so the layout configuration
                                          must list their LEF and liberty files.
Elaboration at LANES = 128 in CI          ``make elab-128`` reads each unit on its own and runs outside
                                          CI, because the equalizer alone takes 882 s and 13.3 GB there
                                          and the flattened slice does not fit in 24 GB. CI runs the
                                          Yosys check on the whole slice at LANES = 16 and 8 and lint at
                                          all three sizes.
``.ci/run`` within 30 minutes, and        On eight cores a clean clone of the previous landing took
120 minutes on two cores                  1,920 s (1,190 s for lint, test and elab and 730 s for the
                                          mutants, 12,550 s of CPU time), over the 30 minutes aimed at
                                          (listed since the second attempt). The tree before that
                                          landing, pinned to two cores while other work loaded the
                                          machine, took 7,557 s, over the 120 minutes, because the first
                                          mutant copy of each testbench compiled nearly every object:
                                          Python sets ``LC_CTYPE`` for its children when it starts in the
                                          C locale, as it does under CI's empty environment, and the
                                          object cache hashes the locale. The test runner now fixes the
                                          locale, and every copy compiles 1 to 8 objects. Tap centering's
                                          known testbench and the long top-level runs moved to
                                          ``make test-all``. Verilator now runs without deduplication,
                                          which took about two thirds of its time (``tb_top`` at
                                          LANES = 8: 234 s of CPU with it, 74 s without). With that
                                          setting the LANES = 8 top-level tests of CI pass (all nine),
                                          and the other CI tests have not yet been run with it, because
                                          the builds did not finish on this loaded machine. It is
                                          expected to save about 1,800 s of CPU, for about 10,700 s in
                                          all and 5,400 s on two cores, inside the 120 minutes with a
                                          margin of about a quarter. This tree has not been timed as a
                                          whole, and the performance monitor and the tests of the current
                                          work are not in that figure. The top-level testbench's tasks
                                          cannot be kept out of line to split its initial process (16 MB
                                          of C++ at LANES = 16, 45 s of gcc at ``-O0``), because
                                          Verilator 5.052 rejects ``no_inline_task`` on a task that reads
                                          a variable of its module (``IMPURE``), as every task of
                                          ``tb_top`` does. A CI run once stopped in its mutant phase when
                                          a write failed with an I/O error, most likely a full disk, so
                                          every copy's build is deleted after its test.
========================================  ===============================================================

Weaknesses found by review
--------------------------

Each of these was found by reading the RTL or by reasoning, not by a failing
test. None corrupts data in the tests that run today.

===========================================  ==========================================================
Weakness                                     Detail
===========================================  ==========================================================
Quarter-turn steps with ML stages            The first ML stage sums its window in the quadrant frame
                                             of the search count, so a quarter-turn step between two
                                             pilots is flagged and corrected with one and two ML stages
                                             as well (``carrier_*_slip_ml``, ``carrier_16_dr11``). That
                                             stimulus is harsh, because the pilot phase ramps by a
                                             quarter turn across one interval, and at S = 32 a window
                                             of 15 symbols spans 42° of it. With 64QAM, N = 7 and one
                                             ML stage, seed 8 of ``carrier_8_slip`` (before the ML
                                             rounds had their own test) left the step of one
                                             polarization unflagged. Its search offsets lagged the ramp
                                             by 10° to 15°, crossed the fold and came back, so that
                                             polarization's symbols between the step and the next pilot
                                             were off by tens of degrees, but none after that pilot.
                                             The seeds in the test list pass. With ML stages the slip
                                             count also counts fold crossings that noise causes near
                                             ±π/4, each corrected at its pilot. In the C model DP-16QAM
                                             at a linewidth-symbol-time product of 1e-4 and 13.7 dB
                                             gave 40 slip flags in 2^18 symbols, where the earlier rule
                                             gave none, with no quarter-turned run and a bit error
                                             ratio 1.4% higher.
Carrier loop delays grew                     The complete search and ML pipeline needs 127 cycles, so
                                             ``LAT_CPR`` went from 48 to 128 and the look-ahead from 6,
                                             36 and 71 blocks to 7, 37 and 74 (LANES = 128, 16, 8).
                                             ``DELAY_EQ_LONG`` and ``DELAY_FREQ`` grew with them, which
                                             slows decision-directed LMS and frequency tracking.
Carrier stages not yet timed                 The back end's record compare now takes two stages and the
                                             output lane one add per phase, and the checker asserts
                                             that every symbol's next reference has been checked when
                                             the back end reads its block. The back end's stages fit
                                             the stage rules by reasoning only, because it has no timed
                                             result at LANES = 128 (``make synth`` row). The output
                                             lane (+1,472 ps), the search count with its scan
                                             (+1,972 ps) and fd_carrier_front with the offset selection
                                             after the unwrapper's RAM read (+1,135 ps) are timed,
                                             before placement. At LANES = 8 the worst reference gap of
                                             the tests (135 lanes) stays below the 143 the back
                                             look-ahead covers, so the new assertion has not been
                                             driven to its limit.
Frequency search accuracy                    The coarse trials test four angles and the fine trials 32,
                                             1/128 turn apart. On 1,288 captures of random QPSK across
                                             ±4 GHz in the C model the result lies within one fine step
                                             of the offset when noise-free (worst 0.83 fine steps) and
                                             at 30 dB (worst 0.90), with no wrong coarse trial. The 128
                                             symbols of the capture limit it at lower SNR: at 20 dB 2%
                                             of the captures miss by more than one fine step (worst
                                             1.44) and at 10 dB 26% (worst 3.8). The Cramér-Rao bound
                                             of a 128-symbol capture at 10 dB is already about 0.8 fine
                                             steps RMS, so no metric can hold one fine step there. The
                                             right trial can still sit up to 1/256 turn from its best
                                             test angle, which costs about as much metric as the ramp of
                                             a neighbour one fine step away, so the margin is small and
                                             noise decides between the two. 64 fine angles would give a
                                             clear margin for a third more search time. The search takes
                                             4337 blocks at LANES = 128, about 555,000 of the 2^20
                                             symbols that acquisition may take.
Search and scan results in control           Control copies the search result into ``FOE_FREQ_BASE``,
                                             shows ``STATUS.SEARCH_BUSY`` and applies a scan result with
                                             a commit of its own. ``top_search`` and ``top_scan`` check
                                             them. A commit whose marked block reaches the estimator in
                                             the few cycles between a landing block and the copy loses
                                             the result from the datapath (interface specification,
                                             requests that meet).
Dispersion scan resolution at small sizes    The scan window holds LANES/2 bin pairs, 4 at LANES = 8.
                                             Neighbouring default fine candidates differ by 1/1024 turn
                                             per bin, which is also the step of the sine table, so at
                                             LANES = 8 they score almost alike. In ``cdc_8_scan`` the
                                             results lie 1.0 to 6.7 fine steps from the dispersion of
                                             the stimulus, and in ``cdc_16_scan`` within 0.7 fine steps,
                                             well inside the specified target of 64 and 32 fine steps.
                                             How far noise moves the result is not derived, and the
                                             accuracy at LANES = 128 has not been measured.
Dispersion scan not synthesized              The scan engine has not been synthesized. Its sine and
                                             cosine stage holds the whole 256-entry table lookup, as the
                                             frequency search does, and its 70-bit score sums take a
                                             stage each.
Stage valid fanout into lane modules         The demapper gives every pair of lanes its own copies of
                                             the valid pipeline. Other units still drive a stage valid
                                             into every lane or sample module from one flop (for
                                             example the front end's 512 correction modules). A parent
                                             is timed with its children's pins as ports with no load,
                                             so synthesis does not show that fanout, and layout must
                                             build buffer trees or flop copies for it.
Same-header reload needs the guard off       ``top_e2e_reload`` reaches the same-header state only
                                             with a source built at the ADC and the guard off. Both
                                             outputs learn the X source while the Y source is absent
                                             and keep it, one symbol apart, while a 45° rotation with
                                             one symbol of delay on the Y pair fades in. The reload
                                             then separates them. In the C model run of that stimulus
                                             (``fd_e2e_sim --lagged-source``, LANES = 16, 12 dB) the
                                             slice locked after the reload with no correction for
                                             seeds 1 to 9, and with the reload withheld it raised the
                                             report on every frame and did not lock within 12 frames.
                                             With the guard on, the guard reloaded the Y row 9 or 10
                                             times before the first header and no report came. On
                                             the seeded channel alone (45°, one symbol of DGD, 12 dB,
                                             seeds 1 to 12 in the C model) one seed raised the report,
                                             early in CMA, and that run locked with or without the
                                             reload. So no channel of the generator is known where
                                             the guard misses a case that the reload cures.
Same-header requests in the chained model    The model sets its reload request when it runs the
                                             block through the chain, about 32 cycles before control
                                             sees the pulse (9 in the equalizer, 12 in the frequency
                                             estimator, 10 in the frame synchronizer and one in
                                             control). A software commit whose copy falls in that
                                             window serves the reload in the model but not in the
                                             RTL, which then runs a reload commit of its own. The
                                             end-to-end tests poll too slowly to meet it. The model
                                             also keeps ``y_reload`` in its active copy after a
                                             reload commit until the next software copy, because the
                                             channel tests do not report commit completion to it, so
                                             a scan-only commit in between would reload again in the
                                             model only. Neither case is reached by a test.
Tap centering off at reset                   Tap centering has not been shown to converge
                                             (``centering_8``), so ``TR_CONTROL`` resets with
                                             ``CENTROID_ENABLE`` clear.
RDE after CMA on 16QAM                       CMA at the reset step leaves 16QAM at a decision SNR of
                                             only 11 to 13 dB at LANES = 16, with or without channel
                                             noise. RDE started from there puts many middle-ring and
                                             outer-ring symbols on the ring inside, so the output
                                             shrinks, more symbols go inside, and it settles with every
                                             symbol on the inner ring (gain about 0.4, demapper gain
                                             near 5,000). In the C model at 16 dB on the seeded channel
                                             this happened at 5 of 9 start symbols, on one output or
                                             both, and CMA followed by DD converged at all 9. RDE needs
                                             less CMA misadjustment in front of it (a larger CMA step
                                             shift before the switch) or a check of the output level.
                                             ``top_e2e_16qam`` goes from CMA straight to DD, so RDE
                                             has no passing test through the slice.
Stale gradients after a command              CMA and RDE gradients formed before a command still land
                                             up to 32 blocks after it, as the equalizer section says.
Late decision errors are dropped             A decision error that arrives after its update block is
                                             discarded. The delays make this impossible in the slice,
                                             and the equalizer checker flags it.
Phase bias at unequal reference spacing      Around the header and the frame end, averaging over
                                             unequally spaced references biases the pilot phase under a
                                             large residual frequency. The carrier tests stay inside
                                             their bound.
Frame synchronizer seeds                     The synchronizer keeps one reference set, so new seeds
                                             apply to the headers in the window blocks just before a
                                             marker.
Size at LANES = 128                          About 300 flops per butterfly and 200,000 in the CDC tone
                                             products, about 48,000 flops and 256 multipliers of 16 by
                                             13 bits in the dispersion scan, of which 24,576 hold the
                                             accumulation, roughly 100,000 flops in the repacker and
                                             377,000 gates per equalizer lane. Two full gradient
                                             engines in the equalizer could share one.
Repeated logic                               Prefix compaction is written three times, rotation with
                                             rounding three times, round and saturate helpers about
                                             eleven times, the Lagrange table builder twice, the seq
                                             indexed feedback buffer four times, the configuration
                                             copy load six times, and the adder tree twice
                                             (``fd_eq_adder_tree`` and ``fd_fe_sum`` are the same
                                             module, and ``fd_freq_search`` has a third copy). The
                                             derotation and decision of a lane are written again in
                                             ``fd_carrier_lane``, ``fd_carrier_ml_decide`` and
                                             ``fd_carrier_output_lane``, the macro selection is shared
                                             by text between the two RAM wrappers, and the macro
                                             simulation models repeat one pattern. The unit
                                             testbenches (``tb_equalizer_lagged`` and
                                             ``tb_centering`` too) repeat their clock, reset and
                                             check preambles. The duplicate finder on this landing's
                                             change also shows the prefix scan of the carrier's search
                                             count and unwrapper written twice, the registered tree
                                             level of ``fd_cdc_scan`` and ``fd_cdc_tone``, the
                                             register read and write logic of ``fd_ctrl_acq`` beside
                                             ``fd_ctrl``'s, two reference memory updates in the frame
                                             synchronizer model, and the similar per-sample shells of
                                             the new front-end and Farrow submodules. On the
                                             acquisition and blind-mode change it shows the
                                             sequencer checker's commit tracker written as the
                                             sequencer's own (so a fault common to both would pass
                                             the checker), the step-field merge of ``fd_ctrl_cfg``
                                             as one ``if`` per field, and the model's step table
                                             repeated per step in ``fd_model_ctrl.c``.
Scan accuracy at LANES = 8                   At LANES = 8 the scan window holds only 4 bin pairs.
                                             ``top_scan_8`` passes on this tree with errors of −42.5
                                             to 46 fine steps against the target of 64 (seed 2, the
                                             one-block scan is not held to it), but an
                                             earlier tree, whose random setup differed, missed the high
                                             end by three steps (67) with the same seed, so the margin
                                             is small. ``top_scan`` at LANES = 16 gives 0.7 to 18
                                             fine steps against a target of 32.
Comment style                                About half the comments are short labels, against the
                                             house style's three quarters, and five stage-suffix
                                             schemes are in use.
End-to-end runs at LANES = 128 and 8         C model runs of the ``top_e2e_qpsk`` steps at LANES = 128
                                             lose lock with the tests' ``beta`` of 4,000,000. ``beta``
                                             counts turns per squared bin of the 4·LANES-point FFT,
                                             so at LANES = 128 that value is 64 times the dispersion
                                             of LANES = 16, a response of about 488 samples against
                                             the ``SPB`` + 1 = 257 that the compensator covers, and
                                             the clock tone is lost. With the same physical
                                             dispersion and the test's other impairments at 12 dB and
                                             20 ppm over four frames (``fd_e2e_sim``, with the tone
                                             average), both sizes hold lock. At LANES = 128
                                             (``beta`` 62,500) the integrator stays within 19.9 to
                                             20.3 ppm and the bit error ratios are 3.4e-4 and 3.5e-4
                                             (seed 1) and 4.4e-4 and 5.4e-4 (seed 2), against the
                                             bound of 1.9e-4. At LANES = 8 (``beta`` 16,000,000)
                                             seeds 1 to 4 are within the bound (5.7e-5 to 1.1e-4),
                                             but the integrator reads 14.0 to 16.5 ppm for the
                                             channel's 20 ppm at the end of the run. Neither size has
                                             been run through the RTL.
Unit inputs forced in three top-level tests  ``top_freq``, ``top_framesync`` and ``top_demapper`` drive
                                             their unit's input ports inside the slice and compare with
                                             the block model, with the chained model off.
                                             ``top_demapper`` also keeps control from seeing the
                                             commits its injected markers finish. The wiring of those
                                             inputs to the neighbouring units is covered only by the
                                             tests that run the whole chain (``top_end_to_end``,
                                             ``top_commit`` and ``top_end_to_end_channel``).
Icarus cannot read the RTL                   Constant functions that build the interpolator tap tables
                                             stop Icarus. Only the gate-level run needs Icarus, and it
                                             reads the netlist.
Sequencer model takes the slice's commits    In the ``top_acq*`` tests the model's sequencer runs once
                                             per cycle on the unit status that control sees, but it
                                             copies a commit when the slice's ``ctrl_cdc_prepare``
                                             shows one and ends it on the demapper's ``commit_done``.
                                             A commit that started a cycle early or late would go
                                             unnoticed there, and only ``top_commit`` checks the start
                                             cycle. The model also applies an APB write before a copy
                                             of the same cycle, so the tests write no shadow register
                                             while a sequencer commit may copy.
Soft reset during acquisition untested       No top-level test sets ``CONTROL.SOFT_RESET`` while the
                                             sequencer runs, so no simulation checks the release cycle
                                             (the sequencer is held up to the end of the clearing
                                             write) against the model.
Lock margin of the default limits            In the C model sweep at LANES = 128 the frequency search
                                             takes 573,000 of the 2^20 symbols and lock comes at about
                                             900,000, so a second pass after any timeout cannot lock in
                                             time. The limits have not been tuned for margin.
Blind frequency tracking                     A blind block has no reference pairs, so carrier recovery
                                             sends a frequency error of 0 and the tracking integrator
                                             of the frequency offset estimator holds. A laser that
                                             drifts after lock is followed only by the phase search and
                                             the unwrapping, as a phase ramp. No test drifts the
                                             frequency in blind mode.
Blind bit in traffic                         ``FRAME_FORMAT.BLIND`` must only change while the frame
                                             synchronizer is unlocked, because the slip check at the
                                             first reference after blind lanes would look back further
                                             than the back of carrier recovery holds. Control commits
                                             it like any other frame field and does not enforce this.
Blind header anchor                          The quarter turn of each frame comes from the header
                                             symbol at index 0 alone. A symbol error there turns the
                                             first payload symbol of the frame, and before the first
                                             header of a lock interval the quadrant is arbitrary. The
                                             differential code limits both to the first payload symbol.
Differential LLR magnitude                   The decoded quadrant bits take the least magnitude of the
                                             four sign fields of the symbol and its reference. This is
                                             a bound, not the max-log LLR of the difference, so the FEC
                                             sees those bits as less reliable than they are. Its effect
                                             on a soft-decision FEC has not been measured.
===========================================  ==========================================================
