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
Blind phase search, ML stages, slips      Second release. Carrier recovery runs the pilot stage only, and
                                          the slip status bits stay 0. The delay line and every loop
                                          delay are already sized for them.
Frequency search                          Second release. The search fields of the FOE registers are
                                          ignored and ``search_done`` stays 0.
Dispersion scan                           Second release. ``scan_done`` and ``scan_beta`` stay 0.
Acquisition sequencer                     Second release. Acquisition is stepped by software.
Blind mode, differential decoding         Third release.
Performance monitor and capture buffer    Third release. The register space from 0x400 is kept free.
========================================  ===============================================================

Tests that fail
---------------

These tests stay in ``dv/tests.txt`` with the status ``known``. ``make test``
runs them and reports them, and they do not fail CI.

===========================  ====================================================================
Test                         Reason
===========================  ====================================================================
top_end_to_end_channel       The noise-free channel run now holds its bit error ratio to the
                             theory at the ADC quantization noise, practically zero errors. The
                             bound has not been run yet, and the ratio after lock was about 4e-2
                             in the last run without it.
top_e2e_qpsk                 QPSK through the seeded channel (9 dB, dispersion, frequency offset,
                             linewidth, a static rotation, 20 ppm), held to the AWGN theory at
                             1 dB less SNR (6.0e-3). The slice locks after two frames and the
                             accounting is exact, but the bit error ratio is 6.5e-3 (X) and
                             6.1e-3 (Y). The cause is the pilot phase estimate (below).
top_e2e_16qam                The same at 16 dB in 16QAM against 4.5e-3: 7.0e-3 and 6.9e-3.
top_e2e_overflow             QPSK at 12 dB and 100 ppm, then the idle cycles are removed so that
                             the repacker drops a block (DR-12). The RTL locked after two frames
                             and then lost the frames (no transmitted frame matched at the FEC
                             port, one flush), and no overflow followed within 24 frames. The C
                             model on a channel of the same kind held lock (3.9e-4 against
                             1.9e-4). Not yet run with the boundaries compared.
top_e2e_ppm_plus             100 ppm over 2^20 symbols. In the only RTL run the FEC port matched
                             no transmitted frame after lock, and the run was stopped. The C
                             model held lock over 64 frames with no drop and exact accounting
                             (clock +101.9 ppm, bit error ratio 8.9e-4 at 12 dB).
top_e2e_ppm_minus            The same at −100 ppm. Not run on the RTL yet. The C model held lock
                             over 64 frames (clock −99.9 ppm, 8.9e-4).
top_e2e_rotation             Seven of the eight rotations locked and separated on the RTL, 45°
                             did not lock within eight frames. The C model locks all eight.
top_e2e_rotation_dgd         Not run on the RTL yet. The C model locks all eight rotations with
                             one symbol of DGD after one or two software steps.
top_e2e_rotation_dgd_half    Not run on the RTL yet. With the centroid feedback off, as the test
                             runs it, the C model locks all eight.
top_e2e_reload               The frame synchronizer does not raise ``same_header`` yet (see the
                             weaknesses), so the lagged singularity of 45° and one symbol of DGD
                             never starts a same-header reload and the test's first check fails.
                             Not run on the RTL yet. In the C model a software reload on the
                             locked slice drops the earlier Y-row shift, so lock is lost and
                             comes back after one more software step.
centering_8, centering_16    Timing recovery and the equalizer in a closed loop with the taps
                             three symbols late. The centering step moves the accumulator the
                             specified way (about 0.006 symbol per block at first, 23 symbols in
                             4,000 blocks in the C model at LANES = 8), but the taps do not
                             follow the moving stream and the centroid stays near 96, so the
                             offset never decays. Why CMA does not track the move, and whether
                             the step must be slower or its sign is wrong for this channel, is
                             not known yet. Before the fix of the step's sign extension the RTL
                             also left the model at the first centering step.
top_search                   Frequency search through the slice at 30 dB from channel offsets
                             near 0, ±3.95 GHz and −1.3 GHz. The slice is bit-exact with the
                             model, and the landing block, the interrupt, the readback and the
                             word at both edges are right, but the result misses the injected
                             offset by more than one fine step at every offset (by 1.2 to 2.2
                             fine steps). The cause is in the specified metric, below the table.
top_search_8                 The same at LANES = 8 (seed 2), again bit-exact. Near 0 and at
                             −3.95 GHz the result is 1.2 and 1.04 fine steps off. At +3.95 GHz
                             the coarse winner is the trial at −3.62 GHz, a miss that the phase
                             of the capture does not explain. Runs with seed 3 (not listed)
                             show the same kind of coarse miss at both sizes: 0.02 turns per
                             symbol found for an offset near 0 at LANES = 8, and −3.2 GHz for
                             −3.95 GHz at LANES = 16. The model picks the same trials, so the
                             captures themselves favour them. The cause is not yet found.
===========================  ====================================================================

The lagged singularity (45° rotation and one symbol of DGD through CMA
with the guard, design review case SR-2) has its own testbench,
``tb_equalizer_lagged``, built only for ``equalizer_16_lagged`` and
``equalizer_8_lagged``. At LANES = 8 it drove both outputs onto one source
one symbol apart (lag-0 correlation 0.0004, lag 1 1.0000) and the guard
separated them, against a copy of the model with the both-rows centroid
before that model change was committed. The run at LANES = 16 and the run
against the committed model have not been made yet.

The channel tests keep the centroid feedback of timing recovery off
(``TR_CONTROL`` 0x1 during acquisition and 0x3 when tracking). With it on
and the centroid taken over the X row, half a symbol of DGD drove the clock
integrator to its rail at LANES = 16 and 8 in the C model, and with the
centroid over both rows a software Y-row shift of one symbol did the same,
because the centroid error then exceeds the quarter symbol over which the
tone error is taken. A rework that lets the centroid move the loop's
reference instead of its error locked every rotation and DGD case and
LANES = 8 in a model trial. It has since landed in the specification, the
RTL and the model, and the tests have not been run with the centroid on.
Because centering has not been shown to converge (``centering_8`` and
``centering_16`` above), ``TR_CONTROL`` resets with ``CENTROID_ENABLE``
clear, so the slice runs without tap centering unless software sets it.

The RTL figures in the table come from one build of the top-level
testbench taken before the last changes to these tests (model comparison in
the channel tests, the centroid off, the software steps of acquisition), so
the channel tests have not been run in their committed form.

The excess over the AWGN theory was measured on the C model at LANES = 16
by switching each contributor off in turn (QPSK at 9 dB, theory 2.4e-3):

==========================================  ==================
Run                                         Bit error ratio X, Y
==========================================  ==================
Seeded channel, reset settings              6.3e-3, 6.8e-3
AWGN only (no impairment, 0 ppm)            5.4e-3, 5.9e-3
AWGN only, pilot averaging M = 0            1.2e-2, 1.3e-2
AWGN only, pilot averaging M = 2            4.3e-3, 4.9e-3
AWGN only, equalizer frozen after DD        5.7e-3, 6.3e-3
AWGN only, timing loop frozen after lock    5.0e-3, 5.7e-3
AWGN only, frequency tracking off           5.4e-3, 6.0e-3
Seeded channel, M = 2                       5.0e-3, 5.2e-3
==========================================  ==================

The pilot phase estimate is the main cause. Each polarization averages
2M + 1 pilots, so at 9 dB and M = 1 (the reset value) the estimate has an
RMS error of about 0.145 rad, which alone raises the QPSK bit error ratio
from 2.4e-3 to 5.2e-3. At M = 2 the error is 0.11 rad and QPSK passes its
bound. For 16QAM at 16 dB M = 2 gives 6.0e-3 and 5.7e-3 against 4.5e-3. There
the timing loop's tracking jitter (the integrator wanders by about ±10 ppm
at LANES = 16) adds about 0.15 dB, and laser phase noise over the wider
pilot window adds the rest. Equalizer tap noise, frequency tracking and ADC
quantization do not contribute measurably. The reset value of
``FRAME_CPR.AVG_M`` is 1, and the blind phase search of the second release
is the intended cure for 16QAM.

The search metric tests only four angles, 1/16 turn apart, so a trial
whose phase ramp sweeps across the best angle can score better than the
right frequency held at a constant offset of up to 1/32 turn. The result
therefore depends on the phase of the capture. On noise-free captures in
the C model the error reaches about four fine steps (about 18 MHz at the
default steps) as the capture's phase moves through 1/16 turn. Narrowing
it needs finer test angles, which is a change to the unit specification.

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

Carrier recovery's three rows were run against ``carrier_8`` as the unit's
tests stood for this landing. M20 and M35 are killed, and M38 survives. M38
sets the known product of a lane without a known symbol to all ones instead
of zero (``fd_carrier_refs``, polarization Y). We expect it to be
equivalent, because the window sums of such lanes should never be picked
as a reference, but this is neither proved nor covered by a test yet. The
unit is left out of ``MUTANT_UNITS`` until M38 is resolved.

The LANES = 16 runs of ``top_frontend``, ``top_freq``, ``top_framesync``,
``top_demapper`` and ``top_readbacks`` have not run yet, because their build
did not finish before this landing. Their LANES = 8 runs pass, and the unit
tests they replace passed at both sizes.

Targets not measured
--------------------

The targets below are the requirements' figures. None has been measured
yet, because the chain has not run end to end with a channel through
acquisition, and the floating-point model and theory curves are not written.

========================================  ===============================================================
Target                                    Reason not measured
========================================  ===============================================================
Required SNR within 1.0 dB of AWGN        Measured only with the C model's carrier recovery and demapper
theory and 0.3 dB of a float model        at LANES = 128 on the symbol-rate channel (``make targets``),
                                          where both formats pass. Not measured through the RTL, because
                                          the slice does not hold lock end to end (tests that fail above)
                                          and the RTL of the phase search had not landed at this writing.
Every slip corrected at the next pilot    No slip occurred in the 2^22 symbols of ``make targets`` at 1 dB
                                          above the 64QAM threshold, so the correction is covered there
                                          only by the absence of quarter-turn runs. Forced slips are
                                          covered by ``carrier_*_slip`` without ML stages only (weakness
                                          below).
Lock within 2^20 symbols, no false lock   The acquisition sequencer and frequency search are
                                          second-release features.
Blind-mode BER factor within 15% of 1.43  Blind mode is a third-release feature.
Coverage and formal CI targets            They join CI once every unit runs at the top level. The
                                          control checkers have a bounded proof (``make formal``, depth
                                          40) that runs outside CI.
``make synth`` at LANES = 128             Written and run, and it fails. In the run for this landing 35
                                          of the 132 module runs had no result: fd_fe_correct and
                                          fd_fe_deskew (Yosys past 5 GB in techmap, a per-lane submodule
                                          would fit), fd_tr_farrow and fd_tr_repacker (ABC mapping past
                                          15 minutes, a lane-level Farrow output module and a per-lane
                                          repacker slice would fit), fd_eq_gradient (timing past 15
                                          minutes), and fd_cdc_tone, fd_eq_guard, fd_fe_loops, the 18
                                          fd_fft_stage and 2 fd_fft sets and the unit tops, which were
                                          not reached while other builds shared the machine. fd_demapper
                                          was timed without gain buffering and misses by 21.6 ns on the
                                          valid flop that enables 6,564 loads. Timing is taken before
                                          placement with no wire parasitics, so a positive slack there
                                          does not show that a stage meets 2.99 ns after layout. The FFT
                                          butterfly figures are partly sampled (Synthesis section of the
                                          README).
``make pnr`` at LANES = 8                 Only the control unit has been taken through the flow. Every
                                          other unit is past 40,000 cells and needs its lane-level
                                          modules laid out one by one.
Elaboration at LANES = 128 in CI          ``make elab-128`` reads each unit on its own and runs outside
                                          CI, because the equalizer alone takes 882 s and 13.3 GB there
                                          and the flattened slice does not fit in 24 GB. CI runs the
                                          Yosys check on the whole slice at LANES = 16 and 8 and lint at
                                          all three sizes.
========================================  ===============================================================

Weaknesses found by review
--------------------------

Each of these was found by reading the RTL or by reasoning, not by a failing
test. None corrupts data in the tests that run today.

===========================================  ==========================================================
Weakness                                     Detail
===========================================  ==========================================================
Carrier delay line has no spare entry        The depth of the symbol delay line follows a hand copy of
                                             the reference pipeline latency (18 cycles) with zero slack.
                                             It relies on ``fd_ram_1r1w`` returning old data on a
                                             same-address read and write, and one more reference stage
                                             would overwrite a block. No assertion covers it.
Fixed-latency alignment without checks       The lock and sideband shifts beside the reference pipeline
                                             in carrier recovery move every cycle and assume the latency
                                             of the compaction and CORDIC modules stays fixed.
Unreset control flops                        ``lock_compact_q`` in carrier recovery is not reset. Its X
                                             value is masked by a warm-up flag.
Pure delays in flops                         The carrier reference sideband delay of nine stages sits
                                             in flops, over the eight-stage rule.
Stages over the clock budget (estimates)     Prefix counts over 128 lanes in compaction, packing and
                                             phase interpolation (about 3 to 3.5 ns), the frame mask
                                             ladder, the tap update loop, the flywheel's lane search,
                                             the 256-entry trig lookup with a 16-bit add in front of
                                             it, the demapper noise stages, the repacker occupancy
                                             loop, the feedback reads in FOE and TR, the coefficient
                                             generator's setup multiply, and three-level add, round and
                                             saturate stages in the butterfly, carrier rotation and
                                             Farrow output. ``make synth`` (slow corner, before
                                             placement, 598 ps port delays) found none of the timed
                                             ones over budget. Worst setup slack per item: packing +825
                                             ps (fd_demapper_pack), compaction +1030 ps (fd_compact),
                                             phase interpolation +1201 ps (fd_carrier_phase), frame
                                             mask +1044 ps, tap update +1384 ps (fd_eq_taps), flywheel
                                             +1630 ps, trig lookup +1386 ps (fd_trig) and +1407 ps
                                             (fd_trig_rom), demapper noise +1134 ps, FOE feedback read
                                             +1404 ps (fd_freq_feedback), TR feedback read +1585 ps
                                             (fd_tr_loop), coefficient generator +1562 ps, FFT
                                             butterflies at least +1541 ps, equalizer butterfly +1157
                                             ps (fd_eq_lane) and carrier rotation +1137 ps
                                             (fd_carrier_lane). The repacker (fd_tr_repacker) and the
                                             Farrow output (fd_tr_farrow) were not timed. Wire delay
                                             after placement is not included, so the estimates are
                                             refuted only at the synthesis level.
Frequency error clips at LANES = 16 and 8    The pilot frequency error is a 24-bit value scaled by
                                             2^(15 − log2 LANES). With S ≥ LANES it saturates above
                                             about 10 MHz of residual offset at LANES = 16 and 5 MHz at
                                             8 (S = 128), so the tracking loop sees a clipped error in
                                             the CI and layout builds.
Same-header report                           Control and the equalizer reload the Y row on
                                             ``fs_status_t.same_header``, but the frame synchronizer
                                             does not raise it yet (the field stays 0), so the reload
                                             is reached only through ``EQ_COMMAND.Y_RELOAD``.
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
Tap centering does not converge              See ``centering_8`` above. The gain and sign are in the
                                             timing section. The end-to-end tests keep
                                             ``CENTROID_ENABLE`` off, while its reset value is on.
Size at LANES = 128                          About 300 flops per butterfly and 200,000 in the CDC tone
                                             products, roughly 100,000 flops in the repacker, 2.7
                                             million cells in the frame synchronizer's correlator and
                                             377,000 gates per equalizer lane. Two full gradient
                                             engines in the equalizer could share one.
Repeated logic                               Prefix compaction is written three times, rotation with
                                             rounding three times, round and saturate helpers about
                                             eleven times, the Lagrange table builder twice, the seq
                                             indexed feedback buffer four times, the configuration
                                             copy load six times, and the adder tree twice
                                             (``fd_eq_adder_tree`` and ``fd_fe_sum`` are the same
                                             module). The unit testbenches repeat their clock, reset
                                             and check preambles.
Comment style                                About half the comments are short labels, against the
                                             house style's three quarters, and five stage-suffix
                                             schemes are in use.
Reset values at LANES = 8                    The reset ``EQ_MU`` (0x00080707) and ``TR_GAIN``
                                             (0x0E060A04) lock and hold at LANES = 128 and 16 on the
                                             seeded channels in the C model. At LANES = 8 they held
                                             lock on QPSK at 9 dB only once the centroid left the
                                             loop error (a first form of the centering rule), and
                                             the final rule has not been run there yet.
Timing acquisition gains at LANES = 16       With the reset acquisition gains the clock integrator wanders
                                             by ±50 ppm at LANES = 16 and 9 dB, and lock was lost once in
                                             a model run that kept them after lock.
Unit inputs forced in three top-level tests  ``top_freq``, ``top_framesync`` and ``top_demapper`` drive
                                             their unit's input ports inside the slice and compare with
                                             the block model, with the chained model off. The wiring of
                                             those inputs to the neighbouring units is covered only by
                                             the tests that run the whole chain (``top_end_to_end``,
                                             ``top_commit`` and ``top_end_to_end_channel``).
ML stages hide a quarter-turn fold          Each ML stage decides every window symbol at that symbol's own
                                             folded offset. A window that straddles the ±π/4 fold mixes
                                             decisions from two quadrants, so the stage's angle passes
                                             smoothly through the fold and the quarter count never turns.
                                             In the C model a quarter-turn phase step between two pilots
                                             gives a slip flag with no ML stage but none with one or two
                                             (N = 7 to 15, S = 32 to 128, M = 0 to 2), and the offsets
                                             within about N symbols of the fold are off by up to π/4. The
                                             symbols after the window are right, so no turned run outlasts
                                             the pilot interval, but ``CPR_SLIP_COUNT`` stays 0 and design
                                             review case DR-11 cannot force a slip with two ML stages.
Icarus cannot read the RTL                   Constant functions that build the interpolator tap tables
                                             stop Icarus. Only the gate-level run needs Icarus, and it
                                             reads the netlist.
===========================================  ==========================================================
