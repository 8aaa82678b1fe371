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
top_reconfig                 22 commits in traffic on the reconfiguration channel (36 dB, the
                             lasers of the 64QAM target), where every bit error outside the
                             guards of the datapath specification (Reconfiguration in traffic) is
                             a hit. Through the RTL at LANES = 16 on this tree, lock, accounting,
                             slip flags, the FEC checks and every boundary pass, and 47 of the
                             run's 57 bit errors lie inside the guards (the commit in a slip). The other 10 are hits of the landing of
                             DP-64QAM with N = 3 and two ML stages (``FRAME_CPR`` 0x1231), on 7
                             adjacent symbols of one polarization 8,122 symbols after it. That
                             configuration makes errors of its own at any SNR (weakness "Phase
                             search of 64QAM at N = 3"), 47 in 17.3 million bits held alone on
                             the model, about two in a stretch of this length, so these errors
                             are not a hit of the commit, but the check cannot tell. No other
                             landing has an error outside the guards. ``top_reconfig_short``
                             holds the same window (0x3131) and passed on this tree with no error
                             outside the guards, which it cannot be relied on to repeat with
                             another channel seed. Not resolved.
cdc_8_scan                   The top of the range case of the compensator's unit test at LANES =
                             8 (seeds 4 and 5) returns the range's low end, -33,554,432, for a
                             dispersion of 32,374,784, with the RTL and the model agreeing. Seeds
                             6 and 7 pass. The case's stimulus puts the tones of the even window
                             bins on X and of the odd ones on Y, so each of A_xx and A_yy has an
                             entry only every second bin, and the scan range spans almost exactly
                             the residual ramp that is a whole turn between those entries. The
                             low end then aliases onto the top with a score about 0.6% apart at
                             four bin pairs, and the noise decides. The case began to fail when
                             the restart cases before it started to send more blocks and so
                             changed its random draw. A signal that fills every bin of both
                             polarizations has no such alias. The stimulus has not been changed.
===========================  ====================================================================

The tests were run on this tree as follows. ``.ci/run`` on a clean clone
with an empty HOME, pinned to two cores, ran every test of ``make test`` (66
passed, 0 failed), the coverage report, the eight proofs and the deliberate
test bugs. The rest of ``make test-all`` ran on the tree just before the
control change, which differs only in control, the monitor and their model
and tests: every unit-testbench row and top-level row at LANES = 8 and every
LANES = 16 row outside ``make test`` but the acquisition ones passed, except
``cdc_8_scan`` and ``top_reconfig`` as listed above. The 44 acquisition,
soft reset, readback, monitor and capture rows at LANES = 16 and 8 then ran
with the control change, on its RTL before the edit that returns
``CDC_STATUS`` to 0 after ``rst_n``, and all passed, the three loss-of-
signal tests in lock among them.

The lagged singularity (45° rotation and one symbol of DGD through CMA
with the guard, design review case SR-2) has its own testbench,
``tb_equalizer_lagged``, built only for ``equalizer_16_lagged`` and
``equalizer_8_lagged``. It drives both outputs onto one source one symbol
apart (at LANES = 8 lag-0 correlation 0.0004, lag 1 1.0000), and the guard
separates them.

Deliberate test bugs
--------------------

The faults of ``dv/mutants.tsv`` were drawn with ``scripts/mutants.py draw``
across the units, 30 at first, and later draws added rows when RTL changes
removed the lines that rows named. Rows leave the table only when their line
is gone: seven after the demapper and timing loop rework, M07 after the
same-header report, M35 after the frequency error moved to the block output,
M27 after the rounding of the butterfly's products moved into a shared
function, and M33 and M34 after the frequency lane's rounding and the
demapper's configuration copy moved into shared logic (M41 and M42 were
drawn in their place). Rows whose line moved keep their text and name the
new line. M43 was written by hand for the sequencer's timeout count: it
turns the OR of the two wait terms into an AND, so a step's own commits use
up its timeout again. 31 rows remain. The runner passes ``+stop_on_fail``,
with which every testbench ends a fault's test at its first failed check.
The cycle watchdog still ends a hang.

Four rows are equivalent and are proved so with eqy on the logic around
their line (``dv/formal/m03``, ``m16``, ``m19`` and ``m42``). M39 (the reset
value of the frequency search ranking's candidate valid flop set to 1) is
not equivalent at the ranking's outputs, because it can give a phase-done
pulse in the first cycle after reset, but the search ignores that pulse
while idle, so no port of the slice shows it. The ranking's bound checker
asserts from the first edge after each reset that no candidate or phase-done
pulse comes without a pass, and ``top_resets`` kills M39 there. M41 (a stage
valid of the frame synchronizer's offset modules reset to 1) is killed the
same way, by the offset checker's assertion that each stage valid follows
the one before it from the first edge after reset. M42 (the window fill
counted down) is equivalent, because from reset both counts reach the last
position after the same number of blocks at every window length, and its eqy
proof (``dv/formal/m42``) is sequential. No row is waived. In the two-core
``.ci/run`` of this tree the 27 simulated rows were killed by their test and
the four proofs passed. M06 (read data driven high outside a
read), M31 (interrupt status held in reset), M39 and M41 stop at a bound
checker assertion before the testbench's own checks see them.

Since then the thirteen rows that named a top-level test at LANES = 8 name
the same test at 16, M22 names ``timing_16``, and the equalizer rows no
longer build ``tb_equalizer_lagged``. With the mutant runner on a table of
those rows, all thirteen top-level rows were killed by their new tests
(M06, M31 and M41 at a bound checker assertion, as before), and M22 by
``timing_16_fixed``. M02, M08, M11 and M14 were killed by ``equalizer_16``
alone. The copy of M02 compiled 236 of its 258 objects (456 s of CPU time
against about 90 s for the others), most likely because the fault changes
a class header, which the precompiled header holds, so every object
misses the cache. A top-level row with such a fault would compile the
whole slice again.

Targets not met or not measured
-------------------------------

The targets below are the requirements' figures.

========================================  ===============================================================
Target                                    Status
========================================  ===============================================================
Required SNR within 1.0 dB of AWGN        Met on the symbol-rate channel, carrier recovery and demapper
theory and 0.3 dB of a float model        only, in the whole run of ``make targets`` on this tree (21
                                          rows, none failed, 5,496 s with two jobs on three shared
                                          cores): DP-64QAM needs 18.69 dB against 18.43 dB of theory
                                          (+0.27 dB) and 18.64 dB of the floating-point model (+0.06 dB),
                                          DP-16QAM 13.13 dB against 12.71 dB (+0.42 dB) and 13.08 dB
                                          (+0.05 dB). Through the whole slice, in the whole-chain case of
                                          the same run (LANES = 128, seed 1, the sequencer from reset, 64
                                          frames of settling after ``ACQ_DONE``), DP-64QAM with two 100
                                          kHz lasers needs 19.28 dB against 18.43 dB of theory (+0.85 dB,
                                          ±0.8%) and DP-16QAM at a linewidth-symbol-time product of 1e-4
                                          13.38 dB against 12.71 dB (+0.67 dB, ±1.0%). Met, with 0.15 dB
                                          of margin for 64QAM. In the 64QAM case the sequencer timed out
                                          once (weakness "Frequency search in 16QAM and 64QAM traffic",
                                          since fixed). Of the
                                          contributors only the clock offset was switched off in an
                                          earlier run (about 0.1 dB on 64QAM). The whole-chain figure was
                                          not compared with a floating-point model of the whole slice,
                                          which does not exist.
Slips corrected at the next pilot         The slip point of the whole run of ``make targets`` on this
                                          tree (2^22 symbols of DP-64QAM at 19.43 dB, seed 101) gives 0
                                          reported slips and 9 fold-crossing corrections, each applied at
                                          its next pilot, with no quarter-turned run in the output. The
                                          earlier rule reported all 9 as slips (weakness "Slip
                                          threshold").
Lock within 2^20 symbols, no false lock   Met with the C model at LANES = 128 in the whole run of ``make
                                          targets`` on this tree (21 rows, none failed, 5,496 s with two
                                          jobs on three shared cores): three seeds at each of twelve
                                          corners (offsets at both ends of ±4 GHz and near zero, both
                                          ends of the dispersion scan range, a swap, 45°, half a symbol
                                          of DGD, ±100 ppm and a return from loss of signal) end FRAME on
                                          lock within three quarters of 2^20 with no timeout, the worst
                                          at 593,152 symbols (45°). The seeded low-end case finds
                                          86,520,039 against 85,899,346 and locks at 551,168. Three runs
                                          of 2^20 symbols of noise give no frame lock and no FEC word.
                                          The search sweep of the same run (1,024 captures at 12 dB) puts
                                          every result within the pull-in range, worst 2.38 fine steps,
                                          with no wrong coarse winner. Through the slice at LANES = 16 on
                                          this tree, ``top_acq``, ``top_acq_cd_low_5`` and
                                          ``top_acq_cd_high`` lock after 448,408, 445,007 and 444,556
                                          symbols, and ``top_search_meet``, ``top_resets``,
                                          ``top_acq_soft_reset_short`` and ``top_acq_soft_reset_copy``
                                          pass. The other corner tests of ``make test-all`` passed on the
                                          tree before the last merge and were not rerun on this one.
Blind-mode BER factor within 15% of 1.43  Met with the C model at LANES = 128 on the symbol-rate channel
                                          in the whole run of ``make targets`` on this tree: 1.530 (±0.5%
                                          at 95%) for DP-64QAM at 18.68 dB. Through the slice
                                          ``top_blind`` (LANES = 16, 21 dB) gives 1.596 (±3.2%) at DD
                                          step shift 11.
Coverage of ``make test``                 ``make coverage`` in the two-core ``.ci/run`` of this tree:
                                          98.6% of lines and 98.7% of branches, every unit at
                                          95.9% or more, after waiving the constant functions of
                                          ``fd_prbs_lanes`` and ``fd_adder_tree`` and the generated sine
                                          table (``dv/coverage_waivers.txt``). ``c_restart_on_loss`` is
                                          reached only by ``top_acq_los`` in ``make test-all`` and is
                                          named in ``COVERAGE_KNOWN_POINTS``. The insert of a repacker
                                          block on a pilot cycle has no cover point, because the two
                                          events meet in different units.
``make synth`` at LANES = 128             Fails. A full run (``make synth`` with ``SYNTH_JOBS=1`` and
                                          ``--memory 4 --big-memory 6 --read-memory 8``, one core beside
                                          other work) on this tree's RTL before the control change timed
                                          every module run. A carrier window sum and the slice top
                                          needed a second run alone with 6 GB, and carrier recovery's
                                          back part one after its first run, held stopped, ran past its
                                          time limit, so fd_carrier_window and fd_carrier were timed
                                          without their pin loads. fd_fe_loops and fd_freq hold no cells
                                          of their own and have no path. The slice counts 175.7 million
                                          cells and 23.2 mm² instance-weighted. Eight modules miss 2.99
                                          ns, each on a valid that fans out into a child: fd_cdc into
                                          its tone tree (-44,128 ps), its forward and inverse transforms
                                          (-3,556 and -3,097 ps) and its overlap (-1,002 ps), fd_carrier
                                          from its output valid into its realignment (-9,498 ps),
                                          fd_cdc_tone into its tree (-3,413 ps), fd_frontend into its
                                          input power (-2,349 ps), fd_timing into the Farrow
                                          interpolator (-1,906 ps), fd_carrier_refs into its compaction
                                          (-1,379 ps), fd_carrier_frame from its alignment register to
                                          its unchecked outputs (-197 ps) and the repacker's plane hold
                                          (-95 ps), the same as on the tree before. These need valid
                                          copies per child in the RTL, which changes the units'
                                          latencies, and were not made. Every other module is positive,
                                          among them fd_carrier_front (+625 ps), the window sums (+1,810
                                          ps and more), the power sums (+667 ps), fd_cdc_scan (+941 ps),
                                          fd_freq_search (+1,477 ps), fd_equalizer (+568 ps) and
                                          fd_eq_gradient (+408 ps). The sequencer, control and the
                                          monitor were run again on this tree (``SYNTH_RERUNS``),
                                          without their children's pin loads: +1,393, +2,165 and +1,661
                                          ps. Timing is taken before placement with no wire parasitics.
``make pnr`` at LANES = 8                 Not met. ``PNR_RUNS`` lists every unit, whole (control,
                                          performance monitor) or by its lane, sample and FFT stage or
                                          butterfly modules, and by the pieces outside the lanes (57
                                          runs). Seventeen of them have been laid out with the reset
                                          release timed and the boundary hold budget, on RTL that this
                                          tree still has (``make pnr`` with ``PNR_RUNS`` set to each
                                          run, on two or three cores), and each has every net routed, 0
                                          router DRC violations and no negative setup, hold, recovery or
                                          removal slack at WC or BC (README, Measured results). Control
                                          has 16,892 cells at 56.8% utilization, 5,056 of them hold
                                          buffers, because most of its inputs go straight to flops
                                          behind its clock tree, and its worst figures are hold +16 ps
                                          at BC and removal +63 ps at WC. Across the seventeen the least
                                          setup slack is +474 ps at WC (the demapper lane) and the least
                                          hold slack +11 ps at BC (carrier recovery's search lane). The
                                          performance monitor (whole, with the 24 macros of its capture
                                          RAM) is laid out on a floorplan of its own (README,
                                          Synthesis). It has 35,485 cells at 61.8% utilization, 3,923
                                          of them hold buffers, and its worst figures are hold +17 ps
                                          at BC (the capture read valid to its output) and removal +81
                                          ps at BC. On the flow's default floorplan the hold repair had
                                          inserted 12,127 buffers at 40% utilization and 14,407 at 25%,
                                          more than detailed placement could place. Its detailed
                                          routing took 113 minutes on two cores and 9.4 GB. The other 40 runs have not been laid
                                          out with these constraints, and no run has a reset net of the
                                          tens of thousands of sinks of a large unit. The
                                          equalizer's filter lane and gradient engine are split by tap
                                          into modules of 6,179 to 19,437 cells (design review case
                                          DR-16), and none of them has been laid out. ``scripts/pnr_cells.sh
                                          BUILD --slice`` counts every module's own cells at LANES = 8,
                                          with its ``fd_`` children as black boxes, times its instances,
                                          and puts the runs against the slice. On the tree before the
                                          equalizer, carrier, frequency, frame synchronizer and demapper
                                          splits the slice had 11,673,951 cells. The runs of the earlier
                                          ``PNR_RUNS`` held 2,907,835 of them, 738,480 lay in modules
                                          that a run of the same module lays out only at other
                                          parameters (the FFT stages 0 and 1, which go by a stand-in
                                          butterfly, and the compensator's four bin parameter sets), and
                                          8,027,636 were in no run, 4.1 million of them the equalizer's
                                          and 3.5 million carrier recovery's. ``PNR_RUNS`` now adds the
                                          equalizer's tap and sum runs and the new modules of the front
                                          end, timing, compensator, frequency estimator, frame
                                          synchronizer and demapper; the accounting was not run again on
                                          this tree. Measured before the merge, the front end,
                                          compensator and timing leave 38,050 cells in no run: the scan
                                          engine's own logic (18,435), the Farrow interpolator's (9,344),
                                          the deskew filters' (4 × 1,793) and small glue. The power sums
                                          of one polarization (``fd_fe_power_sums``, 42,437 cells) are
                                          over the 40,000-cell limit and must be split by product. The
                                          frequency search's own logic (22,404 cells beside its paths) and
                                          carrier recovery's modules outside its lanes are in no run.
Gate-level test                           Not met. The equalizer and compensator netlists are not built,
                                          so the slice netlist and ``top_end_to_end`` on gates have not
                                          run (weakness "Gate-level reset check").
Elaboration and lint sizes in CI          ``make elab-128`` reads each unit on its own and runs outside
                                          CI, because the equalizer alone takes 882 s and 13.3 GB there
                                          and the flattened slice does not fit in 24 GB. CI runs the
                                          Yosys check on the whole slice at LANES = 8 and lint at
                                          LANES = 128 and 8, the shipped sizes. ``elab-16`` and
                                          ``lint-16`` stay in the Makefile and are not run by CI.
``.ci/run`` within 30 minutes on eight    Not measured here. The two-core limit of 100 minutes: a clean
cores                                     clone of this tree with an empty HOME, pinned to two cores
                                          with nothing else running, took 4,431 s (74 minutes) for 8,795
                                          s of CPU time and passed. At that CPU time eight cores would
                                          need at least 19 minutes with perfect packing; lint at LANES =
                                          128 alone takes 664 s on one core.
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
Carrier stages not yet timed                 The front's three lane-info shifters, which missed 2.99 ns
                                             by up to 1,771 ps with about 10,900 bits behind one valid,
                                             are split into four slices of 19 bits with a valid copy
                                             each. In one ``make synth`` run at LANES = 128 with
                                             ``--top fd_carrier --only`` over the front's modules, the
                                             phase stage and the back, one module at a time and
                                             children first, fd_carrier_front meets the clock at +713
                                             ps (121,678 cells and 12,381 µm² of its own), worst path
                                             from the valid copy of the offsets shifter of step 2 to
                                             its ``in_valid``. Its lane-info module times at +1,336 ps,
                                             a shifter slice at +2,118 ps, the anchor module at +1,891
                                             ps, the unwrapper at +1,140 ps and the search lane at
                                             +1,392 ps. The phase stage, with the span sum of the slip
                                             threshold, times at +1,052 ps (257,686 cells, 30,077 µm²)
                                             and the back at +1,159 ps (286,321 cells, 46,899 µm²),
                                             its record window at +1,600 ps (without the pin loads of
                                             its compaction) and a record at +1,703 ps. Both window sums have no result in that run, because the
                                             machine ran out of memory while the first was timed, so
                                             the windows (+2,177 ps) and through them the front are
                                             timed without the window sums' pin loads and are
                                             optimistic there. The unit top fd_carrier, now split into
                                             frame, delay line and tag modules, has not been timed.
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
                                             result, because the estimator holds it pending until
                                             control's copy pulse (interface specification, requests
                                             that meet), and the checker asserts the rule. A write of
                                             another value to ``FOE_FREQ_BASE`` in the copy cycle is
                                             lost, as specified. ``top_search_meet`` places a marked
                                             block from 1 cycle before to 11 cycles after the landing
                                             block, an ``FOE_FREQ_BASE`` write in and beside control's
                                             copy cycle, of the result itself or another value, and a
                                             ``COMMIT.GO`` in and beside the copy cycle, and passes on
                                             this tree (11 cases, LANES = 16).
Dispersion scan resolution at small sizes    The scan window holds LANES/2 bin pairs, 4 at LANES = 8.
                                             Neighbouring default fine candidates differ by 1/1024 turn
                                             per bin, which is also the step of the sine table, so at
                                             LANES = 8 they score almost alike. In ``cdc_8_scan`` the
                                             results lie 1.0 to 6.7 fine steps from the dispersion of
                                             the stimulus, and in ``cdc_16_scan`` within 0.7 fine steps,
                                             well inside the specified target of 64 and 32 fine steps.
                                             How far noise moves the result is not derived. At
                                             LANES = 16 and 8 the target is met at 20 dB with the reset
                                             ``CDC_SCAN_BLOCKS`` and missed in about one scan in eight
                                             at 12 dB (22,661,615 found as 10,354,688 at LANES = 16),
                                             where acquisition relies on it (compensator section,
                                             Accuracy). The accuracy at LANES = 128 has not been
                                             measured. ``cdc_8_scan`` fails its top of the range case
                                             (tests that fail, above).
Dispersion scan not synthesized              The scan engine (fd_cdc_scan) times at +978 ps at LANES =
                                             128 in a run of the compensator's tree on its own (``make
                                             synth`` with ``--top fd_cdc``), worst path from
                                             ``ctrl_cdc_cfg`` to ``in_flags``. The adder tree of the
                                             scan and tone sums (COLUMNS = 8, IN_W = 32, N = 256,
                                             344,614 cells) had no result as one module, because its
                                             timing passed the 600 s buffered and 1,800 s unbuffered
                                             limits. Split into one module per registered stage and
                                             column it times (``make synth`` row above), but
                                             fd_cdc_tone (+1,554 ps) and fd_cdc_scan were not timed
                                             again with the pin loads of the pieces, and neither were
                                             the compensator's new overlap and output modules.
Stage valid fanout into lane modules         The front end's correction and deskew modules (per pair of
                                             samples), the Farrow interpolator (per output), carrier
                                             recovery (lanes, the front's lane modules, window values,
                                             level shifters, lane-info slices and output lanes), the
                                             equalizer's filter and guard lanes and the demapper keep a
                                             copy of the valid pipeline per group of lanes or per slice,
                                             and every child input pin is
                                             loaded in its parent's timing run, so the fanout shows in
                                             the slack. The gradient engine's product valid is the OR
                                             of the two paths' eligibility, formed without a register
                                             in fd_equalizer, and reaches every gradient tap module
                                             (15 · LANES) with no copies. fd_eq_gradient still times
                                             at +530 ps at LANES = 128 (``make synth``, equalizer
                                             modules), its worst path on the tree valid. The
                                             frequency estimator's
                                             and the frame synchronizer's lane valids (about 60 bits
                                             per lane) are unchanged.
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
                                             three steps (``top_centre_early``) and taps three symbols
                                             late in two or three (``top_centre_late``, and seeds 1 to
                                             6 of each in the model), because a Y-row shift that would
                                             push the Y row's main tap out of the filter now moves the
                                             X row the other way. No ``top_acq`` test has run with
                                             centering on (the ``+acq_centroid`` plusarg sets it for
                                             such runs), so software sets the bit after acquisition
                                             until they have.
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
                                             late take two or three steps and end at 16 or −16
                                             (``top_centre_late``). No test runs centering above one
                                             symbol of DGD.
Y-row shift reads earlier main taps          The choice of the row that a Y-row shift moves uses the
                                             main taps of the block ``DELAY_EQ_SHORT`` earlier, so a
                                             row exchange or shift on the blocks in between is not
                                             seen. The distance between the outputs still changes by
                                             the shift, but the other row may move.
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
                                             settled within 10% of its final value 344,064 to 376,832
                                             symbols after ``ACQ_DONE`` on an earlier tree. In the
                                             whole run of ``make targets`` on this tree it settled
                                             835,584 symbols after ``ACQ_DONE`` for 64QAM, more than
                                             the 64 frames of settling allow for with margin, and at
                                             once for 16QAM.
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
Repeated logic                               The indexed feedback buffer is written four times (the
                                             frequency feedback, the front end's loop buffer, timing's
                                             centroid buffer and the equalizer's gradient queues), each
                                             with its own flags, bypass or sequence check. The search
                                             lane of carrier recovery keeps its own grid decision on
                                             the reduced symbol width beside the package's
                                             ``decision_level``, and the per-group valid copy blocks
                                             that split the fanout are written again in each unit that
                                             has them. The unit testbenches share their clock, cycle
                                             count, watchdog and check function, but each keeps its own
                                             reset task, since each clears its own state, and
                                             ``tb_cdc``, ``tb_timing`` and ``tb_equalizer`` each keep a
                                             function that shows the first differing sample or lane.
                                             The split by tap repeats the equalizer's four-product stage
                                             with its rounding in fd_eq_lane_tap, fd_eq_gradient_tap
                                             and fd_eq_guard_lane, and the lane and gradient sum
                                             modules share their tree and rounding (``duplicates`` on
                                             this tree's change); one complex product module would
                                             serve all three.
                                             The duplicate finder also shows two reference memory
                                             updates in the frame synchronizer model, the similar
                                             per-sample shells of the front-end and Farrow submodules,
                                             the step-field merge of ``fd_ctrl_cfg`` as one ``if`` per
                                             field, the model's step table repeated per step in
                                             ``fd_model_ctrl.c``, the valid copy pipelines of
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
                                             a same-header report waits in the model for the cycle in
                                             which control sees it, and the active one-shot fields
                                             clear when the chain ends the commit
                                             (``top_e2e_reload_go_meet``). In the tests that run cycle
                                             by cycle the loss-of-signal rule still takes the block
                                             power that the slice's front end reports.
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
Bounded demapper proof                       The packing proof runs from reset to depth 12 and checks
                                             the words of six blocks. The packer keeps only its offset
                                             and buffer across blocks, and one block reaches any
                                             offset, so we expect no gap beyond that depth, but no
                                             induction shows it.
Phase search of 64QAM at N = 3               DP-64QAM with a search window of N = 3 makes bit errors at
                                             every channel SNR we tried, so it is never error-free held
                                             alone, and in the stretches that hold it the
                                             reconfiguration tests cannot tell a hit from its own
                                             errors. Through the slice at LANES = 16 on the model
                                             (``fd_e2e_sim``, seed 3, S = 16, ``FRAME_CPR`` 0x3131, 26
                                             frames, 4.8 million bits) it gives 116, 35, 8 and 13 bit
                                             errors at 30, 33, 36 and 40 dB, 7 at 36 dB without laser
                                             phase noise and 17 with a third more ADC headroom, so
                                             neither noise, phase noise nor clipping explains them.
                                             With the rectangular window and two ML stages (0x1231,
                                             seed 1) it gives 47 in 17.3 million at 36 dB. The slice's
                                             pilot SNR stays near 30 dB, where AWGN theory gives 64QAM
                                             no error. On the symbol-rate channel with carrier recovery
                                             and the demapper alone (``fd_targets``, LANES = 16, 2
                                             million symbols, the settings of 0x3131), the C model
                                             gives 6.6e-6 at 30 dB and 4.5e-7 at 36 dB, and the
                                             floating-point model of the accuracy targets gives 4.5e-6
                                             and 3.6e-7 on the same samples. The errors therefore
                                             belong to the search and ML stages with a window of seven
                                             symbols, not to the RTL or the model. They come as single
                                             bits in runs of up to four adjacent symbols of one
                                             polarization, as from a phase estimate that is off for a
                                             few symbols. The specification gives no error floor for
                                             short windows. Not resolved.
Hits decided on one channel                  The reconfiguration tests count every bit error outside
                                             the guards as a hit. That rests on every configuration of
                                             the run being error-free held alone, which the model shows
                                             for the runs' seeds over the runs' length (test plan, the
                                             reconfiguration channel), not for other seeds, and a
                                             configuration that errs less than once in about three
                                             million symbols would not show there. The stated
                                             dispersion step of 5% gave no error on the model, but 8%
                                             already gave one, so the margin is small.
Gate-level reset check                       ``make gates`` synthesizes the units at LANES = 8 with
                                             their hierarchy and starts each netlist from X in Icarus.
                                             Control, the frame synchronizer, the frequency estimator,
                                             the performance monitor and the demapper leave reset with
                                             every control output known. The timing netlist was built
                                             (1,887 s, 1.3 GB), but Icarus needed more than 4 GB to
                                             compile it and was stopped. The front end, compensator,
                                             carrier and equalizer netlists were not built (the
                                             equalizer's lane alone is 308,823 cells), and the slice
                                             netlist and ``top_end_to_end`` on it have not run.
Frequency search in 16QAM and 64QAM          The search scored every format against the fixed QPSK grid,
traffic                                      so on a 16QAM or 64QAM capture the wrong coarse trial often
                                             won. In the whole-chain 64QAM case of ``make targets``
                                             (LANES = 128, C model) that was the cause of the FRAME
                                             timeout: seeds 1 and 3 found 212,902,715 and -149,031,901
                                             against 85,899,346, timed out in FRAME and reached
                                             ``ACQ_DONE`` only after a restart, at 1,327,104 and
                                             1,324,672 symbols, past 2^20. The grid now follows the
                                             frame's format and, for 16QAM and 64QAM, the capture's mean
                                             magnitude (frequency estimator section, Metric of one
                                             trial). With it seeds 1 to 5 of that case leave FRAME on
                                             lock at the first try, by 588,800 symbols, and reach
                                             ``ACQ_DONE`` by 720,896, and the
                                             search sweep of ``make targets`` leaves 6 to 8 of 1,024
                                             16QAM captures at 13.7 dB and 42 to 45 of 1,024 64QAM
                                             captures at 19.4 dB outside the pull-in range (gains 0.85 to
                                             1.15), against 358 and 548 with the QPSK grid. These rows
                                             fail the sweep's rule, which QPSK meets. The rest come from
                                             the four coarse angles, 1/16 turn apart, which are too
                                             coarse for the 64QAM grid: with eight coarse angles the
                                             model leaves 0 and 2 captures outside, at the cost of 89
                                             more passes (``SEARCH_BLOCKS`` 957 at LANES = 128, 11.7% of
                                             2^20). Not built. The QPSK search is unchanged bit for bit.
Configuration copies loaded during reset     The front end, timing recovery, equalizer and carrier
                                             recovery keep their configuration copies in fd_cfg_copy
                                             with ``FOLLOW_IN_RESET`` = 1, which samples ``rst_n`` as a
                                             load enable, so the copies take their values from the
                                             clock running during reset instead of from a reset. The
                                             frequency estimator, frame synchronizer and demapper reset
                                             their copies to the register reset values and load the
                                             active registers in the first cycle after reset. The other
                                             units can change over once it is checked that none of them
                                             reads its copy in the first cycle after reset, when the
                                             copy still holds the reset values.
Reset and slice ports outside the layouts    Every layout run assumes that its ``rst_n`` changes between
                                             150 ps and 598 ps after the clock edge, as its other inputs
                                             do, and checks recovery and removal against that window. The
                                             driver, a flop of fd_reset_sync, and the reset nets from it
                                             to every unit lie in fd_slice, which no run lays out, so no
                                             run shows that the slice keeps the release inside the window
                                             at every unit. The same holds for the slice's own ports (ADC,
                                             APB and FEC), whose drivers and loads are outside the slice.
Layout size simulated outside CI             CI lints and elaborates the slice at LANES = 8 but runs no
                                             simulation there. A fault that shows only at that size,
                                             such as a scan window of 4 bin pairs (weakness "Scan
                                             accuracy at LANES = 8"), is found by ``make test-all``
                                             and not by CI.
Look-ahead after a drop that removes a       At LANES = 16 and 8 a drop that removes a reference leaves
pilot                                        the symbols from 45 symbols before the third reference
                                             before the removed one up to the reference after it not
                                             specified, and with them everything computed from them then
                                             or later, such as LLRs, the noise estimate, the errors fed
                                             back and the slip counts (carrier recovery section, Look-
                                             ahead). The look-ahead assertions of the checker do not
                                             hold after such a drop. The drop breaks the gearbox rule of
                                             the interface specification.
Valid copies beside the search's trees       fd_freq_search keeps its own copies of the valid pipelines
                                             of its two adder trees, so that a start that abandons a
                                             search can clear the blocks in flight, and leaves the
                                             trees' own output valids unused. The copies repeat the
                                             trees' stage count. A synchronous clear on fd_adder_tree
                                             would remove both copies; it was not made, because the
                                             tree serves eight other units.
Unit readbacks in the control model          The control model answers reads of the unit readbacks
                                             (CDC_STATUS, CDC_SCAN_BETA, TR_CLOCK_OFFSET, EQ_CENTROID,
                                             FOE_FREQ, FS_STATUS) with their register-map reset values
                                             instead of modelling them cycle by cycle, so no test
                                             compares them with the model, across a soft reset or
                                             otherwise. The model would read CDC_STATUS.BANK_READY as 0
                                             from cycle w + 2 of a soft reset, where the specification
                                             and the RTL give 1. The bound checker asserts the reset
                                             status in the RTL.
===========================================  ==========================================================
