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
Capture done interrupt                    The capture buffer has no interrupt bit, so software polls
                                          ``CAPTURE_STATUS``. The customer requirements do not ask for
                                          one, and ``IRQ_STATUS`` bits 31:13 are free for it.
========================================  ===============================================================

Tests that fail
---------------

These tests stay in ``dv/tests.txt`` with the status ``known``. ``make test``
runs them and reports them, except those the test plan keeps for
``make test-all`` (``top_reconfig``), and they do not
fail CI. Every unit boundary in them is bit-exact with the C model, so each
failure below is a shortfall of the specified algorithms, not a difference
between RTL and model.

===========================  ====================================================================
Test                         Reason
===========================  ====================================================================
carrier_16_slip_ml_s09 to    The rest of the seed sweep of the ML slip test has not run against
s20, carrier_8_slip_ml_s08   the RTL that reports every correction as a slip. Seeds 1 to 8 at
to s20                       LANES = 16 and 1 to 7 at LANES = 8 pass, each correcting and
                             flagging every step with zero, one and two ML stages, with RTL and
                             model agreeing on every block. The others keep the status
                             ``known`` until they have run.
top_e2e_64qam_rde            ``top_e2e_64qam`` with RDE between CMA and DD for the sequencer's
                             dwell, as the sequencer runs it. Lock, exact accounting and every
                             boundary bit-exact, but the bit error ratio of X is 4.22e-3 against
                             the bound of 4.185e-3 (Y within it), as the C model gave for this
                             seed before the run (row "RDE in the channel tests"). The same
                             channel from CMA straight to DD passes (``top_e2e_64qam``). Runs
                             in ``make test-all``.
top_centre_reset             Tap centering on from the first commit on the seeded channel with
                             one symbol of DGD. It took three steps of +1 and two of −1 while
                             the checker ran, where the test allows none. RTL and model agree.
                             The main lobe follows the larger of the two rows, whose main taps
                             sit two taps apart with one symbol of DGD (row "Tap centering off
                             at reset"), so ``CENTROID_ENABLE`` keeps resetting clear. Runs in
                             ``make test-all``.
top_acq_write_copy           APB writes that meet a sequencer commit's copy cycle, against the
                             rule of the control section (the write lands in the shadow only and
                             waits for the next commit). Its first run on the merged tree failed
                             four of its own checks: the commits of CMA and SEARCH did not wait
                             behind the software commit that the test started, and SEARCH's
                             commit did not carry the power target written in its copy cycle
                             (``FOE_COMMAND`` read 0 where 1 was expected). It has not been
                             analysed yet, so whether the RTL or the test departs from the
                             specification is open.
top_reconfig                 Commits in traffic through the slice at 30 dB: the format in every
                             order, the pilot spacing (16, 128, 32), ML stages 0 and 1, N = 3,
                             the triangular window, the dispersion 2% off and back, and a commit
                             from QPSK to 64QAM that lands in the pilot interval of a quarter-turn
                             step. Every commit lands on the frame it names, lock is held, the
                             FEC checker finds every frame once with exact symbol accounting and
                             no flush or damaged frame, and every boundary is bit-exact with the
                             chained model over 75,599 cycles. The step is flagged as a slip on
                             both polarizations and costs 69 bit errors, inside one pilot
                             interval. The one failing check is the bit error bound: 64 errors
                             outside the step in 1.04e7 bits, against the AWGN theory of 64QAM at
                             29 dB, which allows none (283 before the low-pass initial taps and
                             the CMA step shift of 8). Counted per commit, over the rest of the
                             old frame and two new ones, the QPSK and 16QAM steps, the spacing
                             changes and the return to the triangular window have no error, the
                             steps into 64QAM and out of it one each, and the dispersion step
                             one. The rest follow the carrier settings: 7 with no ML stage, 2
                             with one, and 50 with N = 3. This run was started by hand from the
                             testbench binary, outside ``make test-all``.
top_acq_blind_high,          Blind-mode acquisition from reset at ±3.97 GHz, blind mode with a
top_acq_blind_low,           40 MHz drift after lock that the tracking integrator must follow,
top_blind_drift,             and ``FRAME_FORMAT.BLIND`` committed in traffic in both directions.
top_reconfig_blind           They are written against the specification of the blind frequency
                             error, the tracking step and the blind bit in traffic, but have not
                             run against the RTL yet, because the top-level testbench did not
                             finish building on the loaded machine. They keep the status
                             ``known`` until a run shows them passing.
===========================  ====================================================================

On this landing's merged tree every test of ``make test`` was run (the unit
tests at LANES = 16 and the top-level tests, the latter before four of them
moved to ``make test-all``), and of the rest only ``centering_8`` and
``timing_8_centroid``, which pass. These rows of ``dv/tests.txt`` have not run against
this tree's RTL: ``top_search``, ``top_search_meet``, ``top_acq_cd_low_5``
(expected to fail, row "Lock within 2^20 symbols"), the other ``top_acq*``
corners, the six reset-then-lock runs ``top_acq_soft_reset_*`` and
``top_acq_pin_reset_*`` of ``make test-all``, ``top_e2e_reload_meet_same``
and ``_after``, the seed sweeps of the ML slip test beyond the seeds named
above, the blind acquisition, drift and reconfiguration runs, and every
unit test at LANES = 8 except the two named.

After the change to the equalizer's initial taps and the CMA and RDE step
shift, every test of ``make test`` ran on a clean clone of the merged tree,
``top_reconfig`` was run by hand (its row above), and of the rest of
``make test-all`` only ``centering_8`` and ``timing_8_centroid`` were run.
The figures below from other tests predate the change.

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

Four rows turned out equivalent and are proved so with eqy on the logic around
their line (``dv/formal/m03``, ``m16``, ``m19`` and ``m33``). M33 compares the
rounded derotator output with ``>=`` instead of ``>``, and at equality both
branches return the same word. We saw this when it was drawn, so its proof
replaced a run against ``top_freq_8``. M03 and M22 name lines that moved into
the shared helpers of ``fd_math_pkg``, so they now name the shared line, and
M03's proof covers the shared saturation at the widths of the equalizer
gradient. M22 at its new line has not been run against ``top_frontend_8`` yet.
It also changes the Farrow taps of timing recovery now, so ``make mutants``
must show whether it is still killed.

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

M35 named a line that left carrier recovery's phase module when the
frequency error moved to the block output, so it left the table, and a third
draw added M39 and M40. On this landing's merged tree ``make mutants`` ran all
31 rows: 26 were killed by their test and the four proofs passed. M39 (the
reset value of the frequency search ranking's candidate valid flop set to 1)
survived ``top_search_8``. It is waived in ``dv/mutant_waivers.tsv``, the
first of the two waivers allowed, because the time for an eqy proof or a test
of the first cycles after reset was not there. Whether the phase-done pulse
that it can cause changes a later search has not been analysed.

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
Lock within 2^20 symbols, no false lock   Not met at one corner. The acquisition cases of ``make targets``
                                          run the C model at LANES = 128 with control emulated per cycle
                                          at the model's unit latencies, not the RTL's. From reset, with
                                          the default limits and QPSK at 12 dB, the sequencer leaves FRAME
                                          on lock after 891,520 to 926,720 symbols at eight seeded corners
                                          (nominal, offsets of ±3.95 GHz, the high end of the dispersion
                                          scan range, a polarization swap, half a symbol of DGD and ±100
                                          ppm), with no timeout, and ``ACQ_DONE`` follows at 1,023,616 to
                                          1,058,816. The frequency search takes 573,000 of these symbols,
                                          so the margin is only about 120,000 symbols. At the low end of
                                          the scan range (seed 5) the first search returns a wrong word
                                          (−213,808,683 against 85,899,346), FRAME times out, and the run
                                          restarts twice without lock in 2^21 symbols. The cause lies
                                          ahead of the search. The scan result is right (−1,990,656
                                          against −1,990,000), but the equalized X symbols at this corner
                                          stay poor: the fourth-power coherence of a block at the
                                          estimator input averages about 0.38 while the search starts,
                                          against 0.75 at the nominal corner, and it is 0.09 on the block
                                          that the first search captures, where the fourth-power
                                          estimator also misses the offset. The capture of the second
                                          search reaches 0.55 and gives 85,614,071. Doubling the TIMING
                                          or the CMA dwell gives other wrong words. Whether the residual
                                          comes from the compensator at the end of its overlap or from
                                          the equalizer's convergence has not been found, and no unit has
                                          been changed for it. With the search of 601 blocks the first
                                          word is the same and the run times out four times without
                                          lock in 2^21 symbols (the seeded case of ``make targets``, run
                                          alone), and with seed 1 at the same dispersion the first word
                                          is right (86,067,055) but FRAME still times out once within
                                          700,000 symbols. Not resolved. Noise alone gives no frame lock
                                          and no FEC word in 2^20 symbols. These figures come from the
                                          driver run case by case, because the Python part of ``make
                                          targets`` needs SciPy, which this machine lacks. Through the
                                          slice the ``top_acq*``
                                          tests at LANES = 16 lock after 780,656 to 811,120 symbols, and
                                          ``top_acq_8`` after 777,433 (``make test-all``), before this
                                          change.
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
Coverage and formal in CI                 ``.ci/run`` now runs ``make formal`` (six proofs, about 270 s
                                          of CPU time on one core) and the coverage report over the
                                          instrumented test builds. The control proof is bounded at
                                          depth 20, down from 40, to fit the CPU time that CI can give
                                          it. The commit path is proved only inside control and at the
                                          repacker's marker, and no proof covers the equalizer's
                                          gradient queue (test plan, Formal proofs). The coverage
                                          shortfalls are listed in their own row below.
Cover points missed by ``make test``      On the merged tree ``make coverage`` reached 98.6% of lines and
                                          98.7% of branches over the tests of ``make test``, every unit at
                                          95.8% or more, after waiving the constant functions of
                                          ``fd_prbs_lanes`` and ``fd_adder_tree`` and the generated sine
                                          table (``dv/coverage_waivers.txt``). Three of the 55 cover
                                          points had no hit and are named in ``COVERAGE_KNOWN_POINTS``,
                                          so they are reported and do not fail the target.
                                          ``c_commit_spacing`` and ``c_restart_on_loss`` are reached only
                                          by ``top_reconfig`` and ``top_acq_los`` in ``make test-all``.
                                          ``c_spacing_16`` had no hit because ``carrier_16``, whose base
                                          case uses S = 16, ran before its file list bound the cover
                                          checker, and it has not run since. The insert of a repacker
                                          block on a pilot cycle has no cover point yet, because the two
                                          events meet in different units.
``make synth`` at LANES = 128             Fails, because not every module has a result. A run of ``make synth``
                                          on the RTL before this landing's unit work, started in the background
                                          with two jobs and stopped after 3 hours 40 minutes, timed 196 of its
                                          215 module runs. 195 have positive slack and one adder tree
                                          (COLUMNS = 6, IN_W = 24, N = 256) timed unbuffered at −9,057 ps,
                                          pessimistic because gain buffering ran past its limit. Yosys went past
                                          3 GB or its time on fd_carrier_window (both sets), fd_carrier_back,
                                          fd_demapper_noise and fd_demapper_pack, fd_cdc_tone and two FFT sets
                                          had no timing result, and eleven unit tops were not reached. Before
                                          that, on the RTL of the previous
                                          landing, 68 of the 183 module runs were timed before the run was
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
                                          The performance monitor's modules, run on their own, time
                                          buffered and positive: fd_perfmon +1,741 ps, fd_perfmon_pilot
                                          +1,672 ps, fd_perfmon_live +1,685 ps, fd_perfmon_regs
                                          +1,354 ps, fd_perfmon_capture +1,355 ps and its RAM (256 words
                                          of 768 bits on 24 of the PDK's 128 x 64 macros) +2,045 ps, with
                                          the changed fd_ctrl +2,070 ps, fd_ctrl_apb +1,591 ps,
                                          fd_ctrl_regs +1,362 ps and fd_freq +1,613 ps. The modules that
                                          tap centering changed (fd_tr_loop, fd_tr_repacker,
                                          fd_tr_repacker_plane, fd_eq_taps, fd_timing, fd_equalizer) and
                                          the shared fd_adder_tree have not been synthesized since.
``make pnr`` at LANES = 8                 Only the control unit has been taken through the flow. Every
                                          other unit is past 40,000 cells and needs its lane-level
                                          modules laid out one by one. The RAM wrappers now map to the
                                          PDK's macros under ``SYNTHESIS``, so the layout configuration
                                          must list their LEF and liberty files.
Elaboration and lint sizes in CI          ``make elab-128`` reads each unit on its own and runs outside
                                          CI, because the equalizer alone takes 882 s and 13.3 GB there
                                          and the flattened slice does not fit in 24 GB. CI runs the
                                          Yosys check on the whole slice at LANES = 8 and lint at
                                          LANES = 128 and 8, the shipped sizes. The check at LANES = 16
                                          took 833 s of CPU time and 10 GB on its own, and every test
                                          build reads the slice at 16 again, so ``elab-16`` and
                                          ``lint-16`` stay in the Makefile and are not run by CI.
``.ci/run`` within 100 minutes on two     Not measured on this landing. A run of the CI changes pinned to
cores and 30 on eight                     two cores (before the unit work was merged) shared the machine
                                          with eight engineers' builds, compiled at about 6 s of CPU time
                                          per MB of C++ (``tb_top`` at LANES = 16: 2,083 s), twice the rate
                                          of an idle machine, and was stopped after 67 minutes while still
                                          compiling. An estimate from the parts measured on the merged
                                          tree: about 1,140 MB of C++ in the eight test builds at about
                                          3.2 s per MB (3,700 s), 600 s of Verilator, 1,060 s for lint at
                                          128 and 8 and elaboration at 8, about 2,900 s of test runs (the
                                          top-level tests of ``make test`` took 3,660 s of wall time on the
                                          loaded machine before four of them moved to ``make test-all``),
                                          280 s for the proofs and the coverage report, and the mutant
                                          phase, which is 10,000 to 12,000 s of CPU time in all. That is
                                          90 to 105 minutes on two cores with perfect packing, so the
                                          target is not shown to be met. The changes of this landing cut
                                          the lint and elaboration at LANES = 16 (833 s of CPU time for
                                          the elaboration alone), stop each deliberate test bug at its
                                          first failing test, and keep coverage to the RTL, where it adds
                                          13% of C++. The wider frequency search shortened the
                                          acquisition tests (``top_acq`` 186 s against 326 s).
========================================  ===============================================================

Weaknesses found by review
--------------------------

Each of these was found by reading the RTL or by reasoning, not by a failing
test. None corrupts data in the tests that run today.

===========================================  ==========================================================
Weakness                                     Detail
===========================================  ==========================================================
Quarter-turn steps between pilots            A quarter step between two pilots is read from the pilot
                                             phases themselves: the pilot phase is interpolated only within
                                             3/8 of a turn, and the slip check compares the count with the
                                             pilot quarter count. The grids cannot see where in the interval
                                             the step fell, so when the count stays level the correction
                                             starts at the middle of the interval, and the symbols between
                                             the step and the middle leave turned. A phase that really turns
                                             by more than 3/8 of a turn between two pilots must be followed
                                             by the count. At S = 128 and a linewidth-symbol-time product of
                                             1e-4 that is a 4-sigma step, and no test drives it.
Slip count with ML stages                    Every correction is reported as a slip, so with ML stages the
                                             count and ``CPR_SLIP`` can still include corrections of the
                                             symbol path's own fold crossings near ±π/4 (40 in 2^18
                                             symbols of DP-16QAM at 13.7 dB in the C model with the older
                                             slip rule). With M = 0 the pilot quarter count ``n`` at the
                                             reference separates them, but averaging spreads a pilot step
                                             over 2M + 1 intervals, where ``n`` is 0 for a real step too.
                                             A rule that sums the pilot steps over that span would
                                             separate them at any M, and is not built.
Blind bit change in the windows              A change of ``FRAME_FORMAT.BLIND`` in traffic is hitless for
                                             lock, frame count and slips, but the windows of the search and
                                             the ML stages run across it. Up to (1 + L) · N symbols (at
                                             most 45) on either side of the frame start mix the two modes,
                                             so the last payload symbols of the old frame can be decided at
                                             a wrong offset, and in a new blind frame the first payload
                                             symbol can decode wrongly.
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
                                             1/128 turn apart, on a capture of 128 symbols. The result
                                             must land within the pull-in range of the pilot tracking
                                             loop at the largest legal pilot spacing and averaging
                                             (±2^22, about ±41.7 MHz) with no wrong coarse trial. The
                                             sweep of ``make targets`` (run alone with ``--only search``)
                                             meets it on 1,024 captures at 12 dB: the worst result lies
                                             1,078,049 words (2.38 fine steps, 10.7 MHz, 26% of the
                                             range) from the offset, the RMS error is 321,119 words, and
                                             the worst coarse winner lies 0.66 coarse steps away. The
                                             sweep takes 7 to 36 s of wall time on one loaded core.
                                             Within that range the 128 symbols of the capture still
                                             limit the fine accuracy at low SNR, and the right trial can
                                             sit up to 1/256 turn from its best test angle, so the fine
                                             winner is often one fine step off. The search takes 601
                                             blocks at LANES = 128 (76,928 symbols), 4360 at 16 and 8656
                                             at 8.
Search and scan results in control           Control copies the search result into ``FOE_FREQ_BASE``,
                                             shows ``STATUS.SEARCH_BUSY`` and applies a scan result with
                                             a commit of its own. ``top_search`` and ``top_scan`` check
                                             them. A commit whose marked block reaches the estimator
                                             between a landing block and the copy now keeps the result,
                                             because the estimator holds it pending until the copy shows
                                             (interface specification, requests that meet). The
                                             checker asserts the rule. ``top_search_meet`` places a
                                             marked block from 1 cycle before to 11 cycles after the
                                             landing block and an ``FOE_FREQ_BASE`` write or a
                                             ``COMMIT.GO`` in and beside control's copy cycle, but it
                                             has not yet run on this RTL, because its build did not
                                             finish in time.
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
Tap centering off at reset                   ``TR_CONTROL.CENTROID_ENABLE`` resets clear. The main lobe
                                             offset brings taps three symbols early back to the centre
                                             through the slice in the C model (the chain behind the
                                             seeded channel at 12 dB with one symbol of DGD and 20 ppm,
                                             seeds 1 to 3): three steps, an offset of 3 after them,
                                             lock held, exact accounting and the bit error bound met.
                                             ``top_centre_early`` makes that run in RTL and passes
                                             (``make test``). Taps moved three symbols late before
                                             acquisition did not lock at seeds 1 and 3, because the
                                             Y-row shift that corrects the DGD's lane distance pushes
                                             the Y row past the last tap, so the test starts from taps
                                             early. With centering on from the first commit on the same
                                             channel and the taps centred, the model took 5 to 14 steps
                                             in about nine frames at seeds 1 to 6, going back and
                                             forth. The main lobe follows the larger of the two rows,
                                             and with one symbol of DGD their main taps sit two taps
                                             apart, so the offset moved between about ±2 and ±30 and
                                             crossed the threshold both ways. Every step kept lock and
                                             exact accounting and the bit error ratio stayed inside the
                                             bound, but each discarded the gradients in flight (2,182
                                             in all at seed 3). With no DGD or half a symbol of it no
                                             step came (seeds 1 to 3). With the full centroid of both
                                             rows the runs at seeds 1 to 3 took no step.
                                             ``top_centre_reset`` makes the run from reset in RTL,
                                             requires no step while the checker runs and fails with
                                             five steps (tests that fail). Until a rule holds still with DGD, software
                                             should set the bit only after acquisition.
Adaptation pause after a centering step      The equalizer discards every gradient formed before a
                                             centering step, because it was formed for the taps
                                             before the move. After each step CMA and RDE take no step
                                             for 32 blocks and DD for ``DELAY_EQ_LONG`` blocks (204,
                                             237 and 278 at LANES = 128, 16 and 8). In CMA the pause
                                             cost nothing measurable in the C model (equalizer
                                             specification, Adaptation). While the taps are being
                                             centred in DD, DD adapts on only about half of the
                                             blocks at LANES = 8, and that has not been measured.
Edge taps lost on a centering step           The two taps that a centering step moves out of the filter
                                             are lost. In the C model they held 0.05 % to 0.11 % of
                                             the tap energy on each of six steps (16QAM at 16 dB, taps
                                             three symbols late and early). The symbol count is exact
                                             either way.
Main lobe offset with a large DGD            The centering offset places the main tap of both rows
                                             together. With one symbol of DGD the rows' main taps sit a
                                             tap either side of the centre and the offset stays inside
                                             the threshold, but at two symbols or more they sit two
                                             taps off, and the offset follows whichever row is
                                             stronger, so a step could be taken toward one row. No
                                             test runs centering at more than one symbol of DGD.
RDE in the channel tests                     ``top_e2e_16qam`` and ``top_e2e_64qam`` run RDE between
                                             CMA and DD for the sequencer's dwell of 4,096 blocks, with
                                             the thresholds scaled to the output power. In the chained
                                             C model behind their channels (the acquisition of
                                             ``fd_e2e_sim`` with 4,096 blocks of RDE) 16QAM gave 3.7e-3
                                             to 4.0e-3 at seeds 1 to 3 against the bound of 4.5e-3.
                                             64QAM converged in RDE at every seed, but gave 4.22e-3 and
                                             4.16e-3 (seed 1), 4.32e-3 and 4.33e-3, 4.19e-3 and
                                             3.98e-3, and 3.91e-3 and 3.91e-3 (seed 4) against
                                             4.185e-3, where CMA straight to DD gave 4.0e-3 and 3.8e-3
                                             at seed 1 and 4.07e-3 and 4.27e-3 at seed 4. RDE moves
                                             64QAM across a bound that it already meets only narrowly
                                             (see the margin below). Neither test has been run in RTL
                                             with RDE yet.
Equalizer convergence at LANES = 128         The update delays and step sizes count blocks, and a
                                             block holds LANES symbols, so CMA and DD take 8 times as
                                             many symbols at LANES = 128 as at 16. In the C model
                                             (``fd_e2e_sim --lanes 128``, seed 1) the sequence of
                                             ``top_e2e_16qam`` (CMA until lock, two frames of DD,
                                             three frames measured) gives 5.3e-3 and 5.2e-3 against
                                             the bound of 4.5e-3, 4.6e-3 and 4.5e-3 after ten frames
                                             of DD and 4.2e-3 and 4.3e-3 after 40. That of
                                             ``top_e2e_64qam`` gives 1.4e-2 and 1.3e-2, and 6.4e-3 and
                                             6.2e-3 after ten frames, against 4.2e-3. A DD step shift
                                             of 9 converges faster there (6.0e-3 and 5.9e-3 after ten
                                             frames of 64QAM) but costs at LANES = 16, and the long
                                             delay (204 blocks at LANES = 128) does not allow 8. The
                                             specification gives no convergence time, and the channel
                                             tests run at LANES = 16 only.
Bit error margin of 16QAM and 64QAM          ``top_e2e_16qam`` and ``top_e2e_64qam`` pass at LANES = 16
                                             (3.6e-3 and 4.0e-3 against 4.5e-3, and 3.9e-3 and 3.9e-3
                                             against 4.2e-3, ``make test``). Their loss came from the
                                             equalizer: the out-of-band taps of the centre spike and
                                             the gain swing of CMA at a step shift of 7 (equalizer
                                             section, Adaptation and Initial taps). In the C model
                                             (``fd_e2e_sim``, two frames of DD, three measured) seeds
                                             1 to 6 give 3.3e-3 to 3.8e-3 for 16QAM, but 3.8e-3 to
                                             4.3e-3 for 64QAM, where seed 4 misses on Y (4.27e-3).
                                             Without the clock offset 64QAM gives 3.2e-3 to 3.5e-3,
                                             at 5 ppm 3.3e-3 to 3.7e-3 and at 50 ppm 3.6e-3 to 3.9e-3,
                                             so the test's 20 ppm costs most. At 20 ppm the sampling
                                             phase turns once in about 1,560 blocks at LANES = 16, not
                                             far from four times the DD update delay (237 blocks),
                                             where the delayed DD loop may amplify the cubic
                                             interpolator's phase-dependent response instead of
                                             following it. That is a likely cause, not a shown one. A
                                             DD step shift of 11 gives 3.7e-3 to 4.1e-3 but converges
                                             more slowly (see the entry on LANES = 128). With noise
                                             alone 64QAM gives 2.5e-3 to 2.8e-3 (seeds 1 to 3), and
                                             the test's laser linewidth (a linewidth-symbol-time
                                             product of 1e-5 per laser, four times that of the
                                             accuracy target) costs about as much as the clock offset.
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
Repeated logic                               ``fd_freq_lane`` keeps its own round and saturate function
                                             instead of ``fd_math_pkg::round_saturate``, because
                                             deliberate test bug M33 and its proof name a line of it
                                             and the row has not been redrawn. The saturating adds of
                                             ``fd_eq_taps`` and ``fd_freq`` are separate helpers.
                                             Prefix compaction is written three times, rotation with
                                             rounding three times, the seq indexed feedback buffer four
                                             times and the configuration copy load six times. The
                                             derotation and decision of a lane are written again in
                                             ``fd_carrier_lane``, ``fd_carrier_ml_decide`` and
                                             ``fd_carrier_output_lane``, and the macro simulation
                                             models repeat one pattern. The unit testbenches share
                                             their clock, cycle count and watchdog, but each keeps its
                                             own reset task, since each clears its own state, and
                                             ``tb_carrier`` keeps its own check function and counters
                                             instead of those of ``fd_model_dpi_pkg``. The duplicate
                                             finder also shows the prefix scan of the carrier's search
                                             count and unwrapper written twice, the registered tree
                                             level of ``fd_cdc_scan`` and ``fd_cdc_tone``, the register
                                             read and write logic of ``fd_ctrl_acq`` beside
                                             ``fd_ctrl``'s, two reference memory updates in the frame
                                             synchronizer model, the similar per-sample shells of the
                                             front-end and Farrow submodules, the sequencer checker's
                                             commit tracker written as the sequencer's own (so a fault
                                             common to both would pass the checker), the step-field
                                             merge of ``fd_ctrl_cfg`` as one ``if`` per field, and the
                                             model's step table repeated per step in
                                             ``fd_model_ctrl.c``. The performance monitor repeats the
                                             reference pattern instances and the configuration copy of
                                             carrier recovery and the demapper (frame mask and the
                                             two PRBS generators per polarization in ``fd_perfmon``
                                             beside ``fd_carrier`` and ``fd_demapper``).
Scan accuracy at LANES = 8                   At LANES = 8 the scan window holds only 4 bin pairs.
                                             ``top_scan_8`` passes on this tree with errors of −42.5
                                             to 46 fine steps against the target of 64 (seed 2, the
                                             one-block scan is not held to it), but an
                                             earlier tree, whose random setup differed, missed the high
                                             end by three steps (67) with the same seed, so the margin
                                             is small. ``top_scan`` at LANES = 16 gives 0.7 to 18
                                             fine steps against a target of 32.
Comment style                                In ``fd_cdc``, ``fd_cdc_bin``, ``fd_fft_butterfly``,
                                             ``fd_freq_search``, ``fd_freq_search_path``,
                                             ``fd_fe_deskew``, ``fd_eq_gradient``,
                                             ``fd_tr_farrow_output``, the RAM wrappers and the shared
                                             modules ``fd_adder_tree``, ``fd_math_pkg`` and
                                             ``fd_ram_pkg`` only the existing step comments have been
                                             shortened to labels. Their module headers have not been
                                             reviewed and their unlabelled stages have no labels yet.
                                             Every RTL file uses the one stage-suffix scheme of the
                                             datapath specification.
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
Control cycle by cycle in part of the tests  Only the ``top_acq*`` tests and ``top_e2e_reload*`` run
                                             control in the model cycle by cycle, where the model
                                             starts and ends every commit and places its marker. The
                                             other top-level tests still give the model the slice's
                                             marker and copy on the testbench's ``COMMIT.GO``. In those
                                             the chained model sets its same-header request when it
                                             runs the block, 46 cycles before control sees it, and
                                             keeps ``y_reload`` in its active copy after a reload
                                             commit until the next software copy. None of them meets
                                             either case. In the tests that run cycle by cycle the
                                             loss-of-signal rule still takes the block power that the
                                             slice's front end reports.
Reset and copy-cycle tests not run in full   The new ``top_acq_*_reset_*``, ``top_acq_write_copy`` and
                                             ``top_e2e_reload_meet*`` tests were written for this
                                             landing, but the machine was loaded so heavily that the
                                             top-level testbench, built at ``-O0`` to fit the time,
                                             ran at 10 to 25 cycles per second. ``top_acq_timeout``,
                                             ``top_acq_soft_reset_short``, ``top_acq_pin_reset_short``,
                                             ``top_e2e_reload_meet`` and ``top_e2e_reload_meet_same``
                                             ran to the end and pass with every commit start and end
                                             matching the model. ``top_acq_write_copy``,
                                             ``top_e2e_reload_meet_after``, the six resets followed
                                             by lock and ``top_acq`` with the other ``top_acq*``
                                             tests under the cycle-by-cycle control model have not
                                             run, nor have the tests that keep the old path
                                             (``top_commit``, ``top_resets``).
Lock margin of the default limits            In the C model sweep at LANES = 128 the frequency search
                                             takes 573,000 of the 2^20 symbols and lock comes at about
                                             900,000, so a second pass after any timeout cannot lock in
                                             time. The limits have not been tuned for margin.
Blind header anchor                          The quarter turn of each frame comes from the header
                                             symbol at index 0 alone. A symbol error there turns the
                                             first payload symbol of the frame, and before the first
                                             header of a lock interval the quadrant is arbitrary. The
                                             differential code limits both to the first payload symbol.
Capture of 16 lanes at LANES = 128           The capture buffer keeps lanes 0 to 15 of every block, so at
                                             LANES = 128 its 4,096 symbols per polarization are runs of
                                             16 consecutive symbols, one run in every 128. That is
                                             enough for a constellation plot but not for a look at
                                             phase noise over consecutive symbols. The frame start
                                             trigger captures the block that holds frame index 0,
                                             whose lanes 0 to 15 need not include it. The choice keeps
                                             the RAM at 256 words of 768 bits, which maps to 24 of the
                                             PDK's 128 x 64 macros.
Monitor checks in the control proof          ``make formal`` proves control's checkers with the monitor
                                             replaced by assumptions (its flags only on its own
                                             addresses, its RAM word three cycles after a request). The
                                             capture proof checks the monitor's side of those rules on
                                             its own, but no proof takes control and the monitor
                                             together.
Monitor saturation of the wide values        ``top_perfmon_saturation`` drives the slip counts past
                                             2^16 − 1 and sees them saturate, but the
                                             32-bit pilot and decision error counts and the 48-bit
                                             energies cannot reach their limits in a simulation
                                             (2^32 pilots are 2^37 symbols at S = 32). Their
                                             saturation is written in the model and has not been
                                             driven in the RTL by any test.
Differential LLR magnitude                   The decoded quadrant bits take the least magnitude of the
                                             four sign fields of the symbol and its reference. This is
                                             a bound, not the max-log LLR of the difference, so the FEC
                                             sees those bits as less reliable than they are. Its effect
                                             on a soft-decision FEC has not been measured.
Commit path proved in parts                  No proof follows a commit through every unit. The control
                                             proof covers the commit sequencer, soft reset included,
                                             and the repacker proofs show that a marker lands on
                                             exactly one block through skips, inserts, drops and
                                             centering steps. That the marker lands on one block in
                                             every other unit, and that none lands from a commit
                                             cancelled by a soft reset, rests on ``top_commit`` and
                                             ``top_resets`` in simulation.
Shallow repacker sample proof                The repacker's tracked-sample proof reaches depth 8, the
                                             blocks of three decisions from each legal start state,
                                             because its cost grows steeply with depth (13 s of CPU
                                             time at depth 7, 76 s at depth 8). A fault that
                                             needs a longer history, such as one that depends on a
                                             centering step pending over several blocks, is left to
                                             ``a_repacker_lanes_in_order`` in simulation. The counting
                                             proof reaches depth 14, nine decisions, from the same
                                             states.
No gradient queue proof                      The equalizer's gradient queue (every gradient on its
                                             block or dropped by rule) has no proof, because its RTL is
                                             being rewritten.
Bounded demapper proof                       The packing proof runs from reset to depth 12 and checks
                                             the words of six blocks. The packer keeps only its offset
                                             and buffer across blocks, and one block reaches any
                                             offset, so we expect no gap beyond that depth, but no
                                             induction shows it.
===========================================  ==========================================================
