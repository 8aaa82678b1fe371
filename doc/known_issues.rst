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
Dispersion scan                           Second release. ``scan_done`` and ``scan_beta`` stay 0.
Acquisition sequencer                     Second release. Acquisition is stepped by software.
Blind mode, differential decoding         Third release. ``FRAME_CPR.BLIND`` is ignored.
Performance monitor and capture buffer    Third release. The register space from 0x400 is kept free.
Hitless reconfiguration tests             Third release. Commits of format and spacing in traffic are
                                          covered only at unit level (``top_demapper``, ``carrier_*``).
========================================  ===============================================================

Tests that fail
---------------

These tests stay in ``dv/tests.txt`` with the status ``known``. ``make test``
runs them and reports them, and they do not fail CI. Every unit boundary in
them is bit-exact with the C model, so each failure below is a shortfall of
the specified algorithms, not a difference between RTL and model.

===========================  ====================================================================
Test                         Reason
===========================  ====================================================================
top_e2e_16qam                16QAM at 16 dB through the seeded channel (dispersion, frequency
                             offset, linewidth, a static rotation, 20 ppm), held to the AWGN
                             theory at 1 dB less SNR (4.5e-3). With the pilot stage alone the
                             slice locked and gave 7.0e-3 and 6.9e-3. With the phase search the
                             FEC checker matches the transmitted frames only once and then finds
                             no clean frame, so the output stays turned or misaligned after
                             lock. The cause has not been found. In the C model an X-only
                             16QAM misconvergence with a demapper gain of 5,210 against 65,535
                             on Y was also seen after some acquisition histories.
top_e2e_overflow             QPSK at 12 dB and 100 ppm, then the idle cycles are removed so that
                             the repacker drops a block (DR-12). The overflow, its interrupt and
                             the damaged frame are seen, but the clean frames after it give
                             2.9e-2 against a bound of 1.9e-4 (3.8e-4 with the pilot stage
                             alone). Not yet explained.
top_e2e_reload               The frame synchronizer does not raise ``same_header`` yet (see the
                             weaknesses), so the lagged singularity of 45° and one symbol of DGD
                             never starts a same-header reload and the test's first checks fail.
centering_8, centering_16    Timing recovery and the equalizer in a closed loop with the taps
                             three symbols late. The centering step moves the accumulator the
                             specified way (about 0.006 symbol per block at first, 23 symbols in
                             4,000 blocks in the C model at LANES = 8), but the taps do not
                             follow the moving stream and the centroid stays near 96, so the
                             offset never decays. Why CMA does not track the move, and whether
                             the step must be slower or its sign is wrong for this channel, is
                             not known yet.
top_search                   Frequency search through the slice at 30 dB from channel offsets
                             near 0, ±3.95 GHz and −1.3 GHz. The landing block, the interrupt,
                             the readback and the word at both edges are right, but the result
                             misses the injected offset by more than one fine step at every
                             offset (by 1.2 to 2.2 fine steps). The cause is in the specified
                             metric (weaknesses).
top_search_8                 The same at LANES = 8. Near 0 and at −3.95 GHz the result is 1.2
                             and 1.04 fine steps off. At +3.95 GHz the coarse winner is the
                             trial at −3.62 GHz, a miss that the phase of the capture does not
                             explain. The model picks the same trials, so the captures
                             themselves favour them.
===========================  ====================================================================

The channel tests keep the timing loop's tap centering off (``TR_CONTROL``
0x1 during acquisition and 0x3 when tracking), which is also its reset
value now. ``top_e2e_qpsk`` (9 dB, 5.4e-3 against 6.0e-3), the ±100 ppm runs
over 2^20 symbols, the rotation sweeps with and without DGD and the channel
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
M31 to M38, four in control logic and four in the datapath, which gives 31
rows.

Four rows turned out equivalent and are proved so with eqy on the logic
around their line (``dv/formal/m03``, ``m16``, ``m19`` and ``m33``). M33
compares the rounded derotator output with ``>=`` instead of ``>``, and at
equality both branches return the same word. We saw this when it was drawn,
so its proof replaced a run against ``top_freq_8``.

For this landing all 31 rows were run with ``make mutants``' runner on
copies at LANES = 8. Outside carrier recovery, all 24 simulated rows are
killed by their test, including the control rows M06, M09, M10 and M15
that had not run before, and the four proofs pass. M06 (read data driven
high outside a read) and M31 (interrupt status held in reset) stop at a
bound checker assertion before the testbench's own checks see them.

Carrier recovery's three rows were run against ``carrier_8`` before the
phase search, ML stages and slip correction joined the unit, and have not
run on this landing's carrier RTL. M20 and M35 are killed, and M38 survives. M38
sets the known product of a lane without a known symbol to all ones instead
of zero (``fd_carrier_refs``, polarization Y). We expect it to be
equivalent, because the window sums of such lanes should never be picked
as a reference, but this is neither proved nor covered by a test yet. The
unit is left out of ``MUTANT_UNITS`` until M38 is resolved.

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
Every slip corrected at the next pilot    No slip occurred in the 2^22 symbols of ``make targets`` at 1 dB
                                          above the 64QAM threshold, so the correction is covered there
                                          only by the absence of quarter-turn runs. Forced slips are
                                          corrected in ``carrier_*_slip`` without ML stages. With ML
                                          stages no slip is flagged (weakness below).
Lock within 2^20 symbols, no false lock   Not measured. The acquisition sequencer and the dispersion scan
                                          are not built, and the frequency search misses its accuracy.
Blind-mode BER factor within 15% of 1.43  Blind mode is a third-release feature.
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
                                          show that a stage meets 2.99 ns after layout.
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
``.ci/run`` within 30 minutes, and        Not met on eight cores: 3,274 s in all, of which lint, test and
120 minutes on two cores                  elab took 1,789 s, on a clean clone of this landing (README).
                                          On two cores the
                                          tree before this landing's channel, carrier and frequency
                                          search work took 3,953 s. This landing adds about 1,300 s of
                                          simulation and has not been timed on two cores. The first
                                          mutant copy of each testbench still recompiles nearly every
                                          object, because its precompiled header misses the object
                                          cache, and tests start only once most builds are done.
========================================  ===============================================================

Weaknesses found by review
--------------------------

Each of these was found by reading the RTL or by reasoning, not by a failing
test. None corrupts data in the tests that run today.

===========================================  ==========================================================
Weakness                                     Detail
===========================================  ==========================================================
ML stages hide a quarter-turn fold           Each ML stage decides every window symbol at that symbol's
                                             own folded offset. A window that straddles the ±π/4 fold
                                             mixes decisions from two quadrants, so the stage's angle
                                             passes smoothly through the fold and the quarter count
                                             never turns. In the C model a quarter-turn phase step
                                             between two pilots gives a slip flag with no ML stage but
                                             none with one or two (N = 7 to 15, S = 32 to 128, M = 0 to
                                             2), and the offsets within about N symbols of the fold are
                                             off by up to π/4. The symbols after the window are right,
                                             so no turned run outlasts the pilot interval, but
                                             ``CPR_SLIP_COUNT`` stays 0 and design review case DR-11
                                             cannot force a slip with two ML stages. Deciding the ML
                                             windows on the unwrapped search offset would cure it and
                                             is a change to the carrier section.
Carrier loop delays grew                     The complete search and ML pipeline needs 126 cycles, so
                                             ``LAT_CPR`` went from 48 to 128 and the look-ahead from 6,
                                             36 and 71 blocks to 7, 37 and 74 (LANES = 128, 16, 8).
                                             ``DELAY_EQ_LONG`` and ``DELAY_FREQ`` grew with them, which
                                             slows decision-directed LMS and frequency tracking.
Carrier stages not yet timed                 The back end compares reference records across all lanes
                                             and the output lane has two serial adds. Both may exceed
                                             the stage budget at LANES = 128. Nothing of the phase
                                             search has been synthesized. That every symbol's next
                                             reference has been checked when the back end reads its
                                             block is specified but not asserted.
Frequency search accuracy                    The search metric tests only four angles, 1/16 turn apart,
                                             so a trial whose phase ramp sweeps across the best angle
                                             can score better than the right frequency held at a
                                             constant offset of up to 1/32 turn. On noise-free
                                             captures in the C model the error reaches about four fine
                                             steps (about 18 MHz at the default steps) as the capture's
                                             phase moves through 1/16 turn. Some captures also pick a
                                             wrong coarse trial (``top_search_8``). Finer test angles
                                             are a change to the unit specification.
Frequency search result and control          The search result loads the NCO base inside the
                                             estimator, but control does not copy it into
                                             ``FOE_FREQ_BASE``, so the next commit reloads the old base
                                             unless software first copies ``FOE_FREQ`` across. There is
                                             no search-busy status bit.
Stage valid fanout into lane modules         The demapper gives every pair of lanes its own copies of
                                             the valid pipeline. Other units still drive a stage valid
                                             into every lane or sample module from one flop (for
                                             example the front end's 512 correction modules). A parent
                                             is timed with its children's pins as ports with no load,
                                             so synthesis does not show that fanout, and layout must
                                             build buffer trees or flop copies for it.
Same-header report                           Control and the equalizer reload the Y row on
                                             ``fs_status_t.same_header``, but the frame synchronizer
                                             does not raise it yet (the field stays 0), so the reload
                                             is reached only through ``EQ_COMMAND.Y_RELOAD``.
Tap centering off at reset                   Tap centering has not been shown to converge
                                             (``centering_8``), so ``TR_CONTROL`` resets with
                                             ``CENTROID_ENABLE`` clear.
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
                                             products, roughly 100,000 flops in the repacker and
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
                                             check preambles.
Comment style                                About half the comments are short labels, against the
                                             house style's three quarters, and five stage-suffix
                                             schemes are in use.
Reset values at LANES = 8                    The reset ``EQ_MU`` (0x00080707) and ``TR_GAIN``
                                             (0x0E060A04) lock and hold at LANES = 128 and 16 on the
                                             seeded channels in the C model. At LANES = 8 the model
                                             has not been shown to hold lock with them.
Timing acquisition gains at LANES = 16       With the reset acquisition gains the clock integrator
                                             wanders by ±50 ppm at LANES = 16 and 9 dB, and lock was
                                             lost once in a model run that kept them after lock.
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
===========================================  ==========================================================
