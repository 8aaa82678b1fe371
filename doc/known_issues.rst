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
runs them and reports them without failing CI, except those the test plan
keeps for ``make test-all``. Every unit boundary in them is bit-exact with
the C model.

===========================  ====================================================================
Test                         Reason
===========================  ====================================================================
top_reconfig_short,          Commits in traffic at 30 dB checked against the held-configuration
top_reconfig                 reference (datapath specification, Reconfiguration in traffic).
                             ``top_reconfig_short`` (``make test``) makes five commits, one of
                             each kind, and ``top_reconfig`` (``make test-all``) twenty, the
                             blind bit on and off among them. Lock, symbol accounting, slip flags
                             and the FEC checks pass, and every boundary is bit-exact with the
                             chained model. The held reference finds bit errors of the run that
                             it does not have outside the guard of 512 payload symbols: in the
                             short run 2 single-bit errors 1,385 and 2,501 symbols after the
                             commit of ML stages, window and dispersion, and 3 after the QPSK to
                             64QAM commit in a slip, whose replay itself has 655 errors; in the
                             long run 1 error 16,054 symbols after the 2% dispersion step and 3
                             with N = 3 in 64QAM, 30,584 to 55,359 symbols after the landing.
                             The dispersion cases may be a real equalizer matter, because its
                             update delay (237 blocks, 3,792 symbols) exceeds the guard. The
                             others look like a limit of the reference (weakness
                             "Held-configuration reference"). Not resolved.
top_acq_blind_low            Blind-mode acquisition from reset at −3.97 GHz. Lock, every commit,
                             the accounting and the DR-14 check pass (the word lies 15,071 from
                             the channel's offset, against one fine step). The monitor snapshot
                             of the frequency word reads 0xE83161C8 in RTL, where the monitor
                             model gives 0. ``top_acq_blind_high`` at +3.97 GHz passes the same
                             check, so the model's readback of a negative word is the first
                             suspect. Not analysed.
===========================  ====================================================================

The tests were run on this tree as follows. ``make test`` ran whole in
``.ci/run`` on a clean clone at eight cores: every test passed except
``top_reconfig_short`` (known) and ``top_acq_timeout``, which stopped at the
new sequencer commit checker. The checker attributed a copy to the step in
force at the copy, not to the step that wrote the fields, when a timeout
left the step in the copy cycle. The checker was corrected, and a second
``.ci/run`` on a clean clone of the final tree passed: every test of
``make test`` except the known ``top_reconfig_short``, the coverage target
and all 30 deliberate test bugs. Of ``make test-all`` every top-level row at
LANES = 16 ran with the testbench built by that CI run: all pass except
``top_acq_blind_low`` and ``top_reconfig`` (rows above). That covers every
``top_acq*`` corner, the six reset-then-lock runs, loss of signal, noise
alone, the search and its meeting test, the reload meetings, the rotation
and ±100 ppm runs, tap centering from reset, 64QAM through RDE, the blind
runs, ``top_repacker_pilot``, ``top_capture_full`` and
``top_perfmon_saturation``. ``top_blind_drift`` and ``top_acq_blind_high``
failed there on a plain read of the frequency word, which moves on every
block in blind mode and which the model does not mark at that cycle. They
now compare the word through a monitor snapshot and pass. Every
``carrier_8*`` test passes, the 20 seeds of the ML slip test included, and
``carrier_16_slip_ml_s01`` to ``s20`` ran and passed on carrier recovery's
change before the merge. The unit tests at LANES = 8 other than carrier
recovery's and ``top_acq_8`` were not run on this tree.

The lagged singularity (45° rotation and one symbol of DGD through CMA
with the guard, design review case SR-2) has its own testbench,
``tb_equalizer_lagged``, built only for ``equalizer_16_lagged`` and
``equalizer_8_lagged``. It drives both outputs onto one source one symbol
apart (at LANES = 8 lag-0 correlation 0.0004, lag 1 1.0000), and the guard
separates them.

Deliberate test bugs
--------------------

The faults of ``dv/mutants.tsv`` were drawn with ``scripts/mutants.py
draw`` across the units, 30 at first, and later draws added rows when RTL
changes removed the lines that rows named. Rows leave the table only when
their line is gone: seven after the demapper and timing loop rework, M07
after the same-header report, M35 after the frequency error moved to the
block output, and M27 after the rounding of the butterfly's products moved
into a shared function. Rows whose line moved keep their text and name the
new line. Thirty rows remain.

Four rows are equivalent and are proved so with eqy on the logic around
their line (``dv/formal/m03``, ``m16``, ``m19`` and ``m33``). M33 compares the
rounded derotator output with ``>=`` instead of ``>``, and at equality both
branches return the same word. M39 (the reset value of the frequency search
ranking's candidate valid flop set to 1) is not equivalent at the ranking's
outputs, because it can give a phase-done pulse in the first cycle after
reset, but the search ignores that pulse while idle, so no port of the slice
shows it. The ranking's bound checker asserts from the first edge after each
reset that no candidate or phase-done pulse comes without a pass, and
``top_resets`` kills M39 there. No row is waived. In ``.ci/run`` on a clean
clone of this tree all 26 simulated rows were killed by their test and the
four proofs passed. M06 (read data driven high outside a read), M31
(interrupt status held in reset) and M39 stop at a bound checker assertion
before the testbench's own checks see them.

Targets not met or not measured
-------------------------------

The targets below are the requirements' figures.

========================================  ===============================================================
Target                                    Status
========================================  ===============================================================
Required SNR within 1.0 dB of AWGN        Met on the symbol-rate channel, carrier recovery and demapper
theory and 0.3 dB of a float model        only (``make targets``, earlier tree, README). Through the whole
                                          slice, in the whole-chain case of ``make targets`` run on its
                                          own (``run_targets.py --only chain``, LANES = 128, seed 1, the
                                          sequencer from reset, 64 frames of settling after
                                          ``ACQ_DONE``): DP-64QAM with two 100 kHz lasers needs 19.39 dB
                                          against 18.43 dB of theory (+0.96 dB) and DP-16QAM at a
                                          linewidth-symbol-time product of 1e-4 13.39 dB against 12.71 dB
                                          (+0.68 dB). Met, with 0.04 dB of margin for 64QAM. Of the
                                          contributors only the clock offset was switched off (about
                                          0.1 dB on 64QAM). The whole-chain figure was not compared with
                                          a floating-point model of the whole slice, which does not
                                          exist.
Slips corrected at the next pilot         The slip point of ``make targets`` (C model driver run on its
                                          own, 2^22 symbols of DP-64QAM at 19.43 dB, seed 101) gives 0
                                          reported slips and 9 fold-crossing corrections, each applied at
                                          its next pilot, with no quarter-turned run in the output. The
                                          earlier rule reported all 9 as slips (weakness "Slip
                                          threshold").
Lock within 2^20 symbols, no false lock   Met with the C model at LANES = 128 (acquisition part of
                                          ``make targets``, ``run_targets.py --only acquisition``): three
                                          seeds at each of twelve corners (offsets at both ends of
                                          ±4 GHz and near zero, both ends of the dispersion scan range,
                                          a swap, 45°, half a symbol of DGD, ±100 ppm and a return from
                                          loss of signal) end FRAME on lock within three quarters of
                                          2^20 with no timeout, the worst at 593,152 symbols (45°). The
                                          seeded low-end case now finds 86,520,039 against 85,899,346
                                          and locks at 551,168. Three runs of 2^20 symbols of noise give
                                          no frame lock and no FEC word. The earlier wrong word came from
                                          the timing loop winding up while the compensator still held
                                          the flat table, and SCAN now stops the loop. Through the slice
                                          at LANES = 16, ``top_acq``, ``top_acq_cd_low``,
                                          ``top_acq_cd_low_5`` and ``top_acq_cd_high`` lock after 438,040
                                          to 448,408 symbols. The whole of ``make targets`` has not run
                                          in one piece on this tree.
Blind-mode BER factor within 15% of 1.43  Met with the C model at LANES = 128 on the symbol-rate channel
                                          (``make targets``, earlier tree): 1.53 (±0.5% at 95%) for
                                          DP-64QAM at 18.68 dB. Through the slice ``top_blind``
                                          (LANES = 16, 21 dB) gives 1.596 (±3.2%) at DD step shift 11.
Coverage of ``make test``                 ``make coverage`` in ``.ci/run`` on a clean clone of this tree:
                                          98.5% of lines and 98.5% of branches, every unit at 96.0% or
                                          more, after waiving the constant functions of
                                          ``fd_prbs_lanes`` and ``fd_adder_tree`` and the generated sine
                                          table (``dv/coverage_waivers.txt``). ``c_restart_on_loss`` is
                                          reached only by ``top_acq_los`` in ``make test-all`` and is
                                          named in ``COVERAGE_KNOWN_POINTS``. ``c_timeout`` had no hit in
                                          that run, because ``top_acq_timeout`` stopped at the checker
                                          fault described above. The insert of a repacker block on a
                                          pilot cycle has no cover point, because the two events meet in
                                          different units.
``make synth`` at LANES = 128             Fails, because not every module has a result in one run. The
                                          run started in the background on this tree's base was stopped
                                          by the machine's out-of-memory killer after 17 module runs, and
                                          no full run has been made since. Run on their own (``--only``,
                                          one job) the restructured modules time buffered and positive:
                                          fd_carrier_window_sum +1,969 ps (WIDTH = 21) and +1,810 ps
                                          (WIDTH = 24), with Yosys at 2.4 and 2.6 GB, the window tops
                                          +643 ps and +487 ps, fd_demapper_pack +1,864 ps (2.1 GB),
                                          fd_demapper_noise +1,556 ps (1.25 GB), fd_carrier_back
                                          +1,309 ps (1.0 GB, ``--top fd_carrier_back``), the front end's
                                          correction and deskew modules +1,194 to +1,828 ps and the
                                          Farrow interpolator +2,025 ps with its output modules at
                                          +1,256 ps. The run before that, on the RTL before the last
                                          unit work, timed 196 of 215 module runs, 195 with positive
                                          slack, and one adder tree (COLUMNS = 6, IN_W = 24, N = 256)
                                          unbuffered at −9,057 ps because gain buffering ran past its
                                          limit. fd_cdc_tone, two FFT sets, fd_carrier_front, the
                                          modules that centering, the slip threshold and the sequencer
                                          changed, and the unit tops have no result on this RTL. Timing is
                                          taken before placement with no wire parasitics.
``make pnr`` at LANES = 8                 Only the control unit is laid out: 12,197 instances, 46.8%
                                          utilization, every net routed, 0 router DRC violations, setup
                                          +778 ps and hold +25 ps at WC, +1,371 ps and +3 ps at BC
                                          (``make pnr`` with ``PNR_RUNS=fd_ctrl:fd_ctrl``, on a machine
                                          that gave it about 30% of two cores). By ``make gates``'
                                          synthesis the performance monitor (32,571 cells with its
                                          macros) is laid out whole, and the frequency estimator
                                          (223,270), demapper (173,752) and frame synchronizer (174,223)
                                          by their lane-level modules, which are listed in ``PNR_RUNS``
                                          but have not run, and which leave the rest of each unit
                                          unlaid. The front end, compensator, timing and carrier have not
                                          been counted, and the equalizer's Yosys run went past 6 GB, so
                                          none of them is in ``PNR_RUNS``. The equalizer's gradient split
                                          by tap (design review case DR-16) is not set up.
Gate-level test                           Not met. ``make gates`` checks each unit's netlist from X in
                                          Icarus (weakness "Gate-level reset check"). The slice netlist
                                          at LANES = 8 was not built, so ``top_end_to_end`` has not run on
                                          gates.
Elaboration and lint sizes in CI          ``make elab-128`` reads each unit on its own and runs outside
                                          CI, because the equalizer alone takes 882 s and 13.3 GB there
                                          and the flattened slice does not fit in 24 GB. CI runs the
                                          Yosys check on the whole slice at LANES = 8 and lint at
                                          LANES = 128 and 8, the shipped sizes. ``elab-16`` and
                                          ``lint-16`` stay in the Makefile and are not run by CI.
``.ci/run`` within 100 minutes on two     A clean clone of the tree before this work, pinned to two cores
cores and 30 on eight                     (``taskset -c 0,1``, two jobs) with an empty HOME, passed in
                                          6,535 s (109 minutes) for 12,318 s of CPU time, while the other
                                          six cores were loaded by other builds at a load of about 34.
                                          Compilation took most of it: carrier recovery's lane, window
                                          and CORDIC instances were inlined into one class and made half
                                          of the top level's C++, and the unit testbenches, which run for
                                          seconds, were compiled at -O1. Those modules are now classes of
                                          their own (``dv/verilator.vlt``), which cut ``tb_carrier`` from
                                          173 to 112 MB of C++ and made its tests run faster, and the
                                          unit testbenches other than carrier recovery's compile at -O0
                                          (their code runs six to nine times slower there, which carrier
                                          recovery's tests would feel). On clean clones of this tree
                                          ``.ci/run`` took 1,402 s on eight cores for 9,436 s of CPU
                                          time, before the last checker and testbench fixes and with a
                                          few long tests running beside it, and passed in 2,360 s on
                                          six cores for 12,118 s of CPU time beside a run of the same
                                          tree on the other two cores. Perfect packing on two cores
                                          would take 79 and 101 minutes from those figures, and the
                                          CPU time grows with the load on the machine, so the limit is
                                          not shown. The run on two cores had 27 of its 67 tests done
                                          after 62 minutes when this list was written.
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
Slip threshold                               A correction is reported as a slip (``CPR_SLIP_COUNT``,
                                             ``CPR_SLIP`` and the monitor's slip counters) only when
                                             the averaged pilot phase turned by an eighth of a turn or
                                             more over the 2M + 1 reference steps that end at the
                                             reference. Every correction is still applied to the output
                                             symbols. A noise-free quarter step gives at least 56° at M
                                             = 2. At a linewidth-symbol-time product of 1e-4, S = 32
                                             and M = 1 the laser phase noise over that span is about
                                             14° RMS, so a fold crossing of the symbol path is reported
                                             as a slip only past about three sigma. In the C model
                                             DP-16QAM at 13.7 dB over 2^18 symbols gave 28 fold-
                                             crossing corrections and no reported slip, where the
                                             earlier rule reported all 28. No test drives a fold
                                             crossing past the threshold.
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
Carrier stages not yet timed                 The back end, now split into per-polarization record
                                             windows with one module per record, times at +1,309 ps at
                                             LANES = 128 (``make synth`` with ``--top
                                             fd_carrier_back``), its record window at +1,600 ps and a
                                             record at +1,703 ps. The phase stage gained the span sum
                                             of the slip threshold and has not been timed since (+1,195
                                             ps before). The output lane (+1,472 ps), the search count
                                             with its scan (+1,972 ps) and fd_carrier_front (+1,135 ps)
                                             were timed before placement on earlier RTL.
                                             fd_carrier_front drives the window's ``in_valid``, which
                                             enables about 4,000 register bits per value, from one
                                             flop, and has not been timed with the loaded child pins.
                                             At LANES = 8 the worst reference gap of the tests (135
                                             lanes) stays below the 143 that the back look-ahead
                                             covers, so the look-ahead assertion has not been driven to
                                             its limit.
Frequency search accuracy                    The coarse trials test four angles and the fine trials 32,
                                             1/128 turn apart, on a capture of 128 symbols. The result
                                             must land within the pull-in range of the pilot tracking
                                             loop at the largest legal pilot spacing and averaging
                                             (±2^22, about ±41.7 MHz) with no wrong coarse trial. The
                                             sweep of ``make targets`` (run alone with ``--only
                                             search``, on the estimator as it is now) meets it on 1,024
                                             captures at 12 dB: the worst result lies 1,078,049 words
                                             (2.38 fine steps, 10.7 MHz, 26% of the range) from the
                                             offset and the worst coarse winner 0.66 coarse steps away.
                                             The 128 symbols of the capture still limit the fine
                                             accuracy at low SNR, so the fine winner is often one fine
                                             step off. The search takes 601 blocks at LANES = 128
                                             (76,928 symbols), 4,360 at 16 and 8,656 at 8.
Search and scan results in control           Control copies the search result into ``FOE_FREQ_BASE``,
                                             shows ``STATUS.SEARCH_BUSY`` and applies a scan result
                                             with a commit of its own. ``top_search`` and ``top_scan``
                                             check them. A commit whose marked block reaches the
                                             estimator between a landing block and the copy keeps the
                                             result, because the estimator holds it pending until the
                                             copy shows (interface specification, requests that meet),
                                             and the checker asserts the rule. ``top_search_meet``
                                             places a marked block from 1 cycle before to 11 cycles
                                             after the landing block and an ``FOE_FREQ_BASE`` write or
                                             a ``COMMIT.GO`` in and beside control's copy cycle, and
                                             passes on the RTL of the acquisition change, before the
                                             merge.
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
Stage valid fanout into lane modules         The front end's correction and deskew modules (per pair of
                                             samples), the Farrow interpolator (per output), the
                                             carrier window (per value and per eight positions) and the
                                             demapper keep their own copies of the valid pipeline, and
                                             every child input pin is loaded in its parent's timing
                                             run, so the fanout shows in the slack. fd_carrier_front,
                                             which drives the window's valid from one flop, has not
                                             been timed since, and the other units have not been
                                             surveyed.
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
Tap centering off at reset                   ``TR_CONTROL.CENTROID_ENABLE`` resets clear. The offset is
                                             the midpoint of the two rows' main lobes. On the seeded
                                             channel (12 dB, one symbol of DGD, 20 ppm) it holds still
                                             from the first commit: no step at seeds 1 to 6 in the C
                                             model, and ``top_centre_reset`` in RTL with the offset at
                                             16 throughout. It brings taps three symbols early back in
                                             three steps (``top_centre_early``, and seeds 1 to 6 in the
                                             model). The ``top_acq*`` tests run with the reset value
                                             and none has run with centering on, so software sets the
                                             bit after acquisition until they have. Taps moved three
                                             symbols late before acquisition still do not lock at seeds
                                             1 and 3, because the Y-row shift that corrects the DGD's
                                             lane distance pushes the Y row past the last tap.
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
Centering with a large DGD                   When the DGD is split over both rows (a rotation near
                                             45°), each row's main tap can move between the two delays.
                                             At two symbols or more that moves the midpoint by 32 and
                                             can cause a step. With one symbol of DGD, taps that start
                                             late take one extra step (16 to −16). No test runs
                                             centering above one symbol of DGD, or from late taps with
                                             DGD.
RDE in the channel tests                     ``top_e2e_16qam`` and ``top_e2e_64qam_rde`` run CMA, RDE
                                             for the sequencer's dwell and DD, and pass (3.62e-3 and
                                             3.48e-3 against 4.5e-3, 4.10e-3 and 4.01e-3 against
                                             4.185e-3). A CMA dwell of the same length gave the same
                                             bit error ratios in the C model, so RDE was not the cause
                                             of the earlier miss. The DD step shift now resets to 11
                                             (``EQ_MU`` 0x000B0808), which gives 3.51e-3 to 4.08e-3 for
                                             64QAM at seeds 1 to 6 in the C model. ``top_e2e_64qam``
                                             (CMA to DD) gives 4.05e-3 and 4.00e-3, so its margin is
                                             about 3%.
Equalizer convergence at LANES = 128         The update delays and step sizes count blocks. In the C
                                             model (``fd_e2e_sim --lanes 128 --frame-report``, seed 1)
                                             DD reaches the 64QAM bound after six frames on a channel
                                             without clock offset or linewidth. With the laser
                                             linewidth of the channel tests (1e-5 per laser) 64QAM
                                             stays at 5.0e-3 to 7.1e-3 for 60 frames, at DD step shift
                                             10 or 11, so the miss is a floor, not a convergence time,
                                             and its cause is not traced. 16QAM is inside its bound
                                             from about frame 15. A step size that scales with LANES
                                             would need a shift of about 8, which the DD delay of 204
                                             blocks is not expected to keep stable, so it was not
                                             built. In the whole-chain case of ``make targets``
                                             (sequencer from reset, LANES = 128) the bit error ratio
                                             settles within 10% of its final value 344,064 to 376,832
                                             symbols after ``ACQ_DONE``.
Bit error margin of 16QAM and 64QAM          At DD step shift 11 ``top_e2e_16qam`` gives 3.62e-3 and
                                             3.48e-3 against 4.5e-3 and ``top_e2e_64qam`` 4.05e-3 and
                                             4.00e-3 against 4.185e-3 (LANES = 16). Without the clock
                                             offset 64QAM gave 3.2e-3 to 3.5e-3 in the C model at shift
                                             10, so the test's 20 ppm costs most. At 20 ppm the
                                             sampling phase turns once in about 1,560 blocks at LANES =
                                             16, not far from four times the DD update delay (237
                                             blocks), where the delayed DD loop may amplify the cubic
                                             interpolator's phase-dependent response instead of
                                             following it. That is a likely cause, not a shown one. The
                                             test's laser linewidth (a linewidth-symbol-time product of
                                             1e-5 per laser) costs about as much as the clock offset.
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
                                             deliberate test bug M33 and its proof name a line of it.
                                             The saturating adds of ``fd_eq_taps`` and ``fd_freq`` are
                                             separate helpers. Prefix compaction is written three
                                             times, rotation with rounding three times, the indexed
                                             feedback buffer four times and the configuration copy load
                                             five times. The derotation and decision of a lane are
                                             written again in ``fd_carrier_lane``,
                                             ``fd_carrier_ml_decide`` and ``fd_carrier_output_lane``.
                                             The unit testbenches share their clock, cycle count and
                                             watchdog, but each keeps its own reset task, since each
                                             clears its own state, ``tb_carrier`` keeps its own check
                                             function and counters instead of those of
                                             ``fd_model_dpi_pkg``, and ``tb_cdc``, ``tb_timing`` and
                                             ``tb_equalizer`` each keep a function that shows the first
                                             differing sample or lane. The duplicate finder also shows
                                             the prefix scan of the carrier's search count and
                                             unwrapper written twice, the register read and write logic
                                             of ``fd_ctrl_acq`` beside ``fd_ctrl``'s, two reference
                                             memory updates in the frame synchronizer model, the
                                             similar per-sample shells of the front-end and Farrow
                                             submodules, the step-field merge of ``fd_ctrl_cfg`` as one
                                             ``if`` per field, and the model's step table repeated per
                                             step in ``fd_model_ctrl.c``. The scan and tone sums of the
                                             compensator now use ``fd_adder_tree``, the rounding of
                                             complex products in the bins and butterflies is one
                                             function, and the monitor no longer repeats carrier
                                             recovery's reference generators. The duplicate finder on
                                             the latest changes also shows the valid copy pipelines of
                                             ``fd_fe_correct`` and ``fd_fe_deskew`` written alike, the
                                             channel and run setup repeated in the targets driver, the
                                             end-to-end driver and the model's whole-slice run, and the
                                             gate-level wrapper of the slice repeating its port list,
                                             which a wrapper needs.
Scan accuracy at LANES = 8                   At LANES = 8 the scan window holds only 4 bin pairs.
                                             ``top_scan_8`` passes on this tree with errors of −42.5
                                             to 46 fine steps against the target of 64 (seed 2, the
                                             one-block scan is not held to it), but an
                                             earlier tree, whose random setup differed, missed the high
                                             end by three steps (67) with the same seed, so the margin
                                             is small. ``top_scan`` at LANES = 16 gives 0.7 to 18
                                             fine steps against a target of 32.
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
Copy in the cycle of the soft reset write    The control section has a commit that would start in the
                                             cycle of the write that sets ``CONTROL.SOFT_RESET`` still
                                             copy, with no prepare pulse. In the RTL
                                             (``fd_ctrl_commit``) the soft reset wins, nothing is
                                             copied and ``COMMIT_PENDING`` stays set, and the model
                                             copies and the testbench then expects a prepare pulse. The
                                             three disagree. No test reaches that cycle, and it was
                                             found by reading.
Held-configuration reference                 The reconfiguration tests replay the recorded run once per
                                             configuration, held from reset. The replay's equalizer and
                                             timing state is never bit-identical with the run's after a
                                             landing, because the taps carry their history, so rare
                                             single-bit errors of a high-order format can differ
                                             between the two far outside any filter's memory (3 with N
                                             = 3 in 64QAM at 30 to 55 thousand symbols after the
                                             landing). Before a landing the replay decodes frames of
                                             the other format with its own decisions, which disturbs it
                                             when that format is 64QAM in DD (655 errors in the replay
                                             of the QPSK to 64QAM commit in a slip against 10 in the
                                             run). The rule that every run error outside the guard must
                                             be in the replay therefore fails on events that are not
                                             hits, and a reference that adopts the held configuration a
                                             few frames before each landing, or a statistical bound on
                                             the unmatched errors, is not built.
Gate-level reset check                       ``make gates`` synthesizes the units at LANES = 8 with
                                             their hierarchy and starts each netlist from X in Icarus.
                                             Control, the frame synchronizer, the frequency estimator
                                             and the performance monitor leave reset with every control
                                             output known. The demapper's FEC marks stayed unknown
                                             until the first word, because their flops had no reset.
                                             They now reset to zero, and the demapper's netlist has not
                                             been checked again. The front end, compensator, timing and
                                             carrier netlists were not built, the equalizer's Yosys run
                                             went past 6 GB, and the slice netlist and
                                             ``top_end_to_end`` on it have not run.
===========================================  ==========================================================
