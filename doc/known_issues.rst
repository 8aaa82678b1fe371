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
Acquisition sequencer                     Second release. Specified in the control section and the
                                          register map. ``fd_ctrl_acq`` is written and lints clean on its
                                          own at all three sizes, apart from the control package's
                                          unused parameters, but no project test covers it, so it is
                                          not instantiated. Its registers (0x080 to 0x0BC) are unmapped
                                          and its interrupt bits stay 0, so acquisition is stepped by
                                          software. The default limits have not been tried against the
                                          lock-time target.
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
                             near 0, ±3.95 GHz and −1.3 GHz. With four test angles in the fine
                             trials every result missed the injected offset by 1.2 to 2.2 fine
                             steps. Since the fine trials moved to 32 test angles, one run at
                             LANES = 16 stopped at the runner's 900 s limit before its first
                             search had printed a result, on a machine shared with other
                             builds. Each search now takes 34,248 blocks at this size.
top_search_8                 The same at LANES = 8, with 32 fine test angles. It passed once
                             (3,171,044 checks), on the RTL before the clock tone moved to the
                             filtered bins: every coarse winner was the nearest trial and the
                             results were 0.79, 0.96, 0.04 and 0.23 fine steps off at +0.04,
                             +3.95, −3.95 and −1.3 GHz. The result copy into ``FOE_FREQ_BASE``,
                             ``STATUS.SEARCH_BUSY`` and the running flag on every cycle were
                             right. An earlier run with other APB timing was 1.04 steps off at
                             both edges, so the margin is small (see the weaknesses). The run
                             took 382 s of CPU but 1,147 s on the loaded machine, past the
                             runner's limit of 900 s, and it has not run on the current RTL.
top_scan, top_scan_8         Dispersion scan through the slice on the seeded channel at 30 dB:
                             both ends of the default range, near 0, a 45° rotation, half a
                             symbol of DGD, a narrow range and ``CDC_SCAN_BLOCKS`` = 0, each
                             result applied by control's own commit. ``top_scan_8`` is
                             bit-exact with the model on every boundary of 40,495 blocks, on
                             every ``scan_done`` and on ``CDC_SCAN_BETA``, and a start during a
                             scan is ignored. The results are 46, 67, 49, 39, 28 and 1.0 fine
                             steps off, so the high end misses the compensator's accuracy
                             target of 64 fine steps, which is the one check that fails.
                             ``top_scan`` has not run. In the C model alone at LANES = 16 the
                             worst miss over the range was 28 fine steps against a target of 32.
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
``make synth`` at LANES = 128             Written and run once, before the phase search, the frequency
                                          search and the demapper's 64QAM landed, and it fails. 35 of
                                          the 132 module runs had no result: fd_fe_correct and
                                          fd_fe_deskew (Yosys past 5 GB in techmap, a per-lane submodule
                                          would fit), fd_tr_farrow and fd_tr_repacker (ABC mapping past
                                          15 minutes, a lane-level Farrow output module and a per-lane
                                          repacker slice would fit), fd_eq_gradient (timing past 15
                                          minutes), and fd_cdc_tone, fd_eq_guard, fd_fe_loops, the 18
                                          fd_fft_stage and 2 fd_fft sets and the unit tops, which were
                                          not reached while other builds shared the machine. fd_demapper
                                          was timed without gain buffering and missed by 21.6 ns on the
                                          valid flop that enables 6,564 loads. Timing is taken before
                                          placement with no wire parasitics, so a positive slack there
                                          does not show that a stage meets 2.99 ns after layout. The
                                          carrier, frequency estimator and demapper RTL of this landing
                                          has not been synthesized.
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
Clock tone taken before the filter           The clock tone sums, and so timing recovery, use the
                                             forward bins before the filter, so they carry the channel's
                                             dispersion whatever table is active. Across the band edge
                                             of roll-off ρ the products turn by β·2K·ρK/2^32 turns, one
                                             whole turn at β ≈ 1.6·10^5 at LANES = 128 and ρ = 0.2,
                                             about 8% of the largest dispersion the overlap takes, and
                                             the tone fades beyond that. Taking the sums from the
                                             filtered bins would cure it at two more cycles of tone
                                             latency. The scan needs the unfiltered products and keeps
                                             them.
Dispersion scan not synthesized              The scan engine has not been synthesized. Its sine and
                                             cosine stage holds the whole 256-entry table lookup, as the
                                             frequency search does, and its 70-bit score sums take a
                                             stage each.
Frequency word stage                         Cycle 2 of ``fd_freq`` chains two 32-bit saturating adds,
                                             slightly more than the two adder levels of the stage rule.
                                             It has not been synthesized.
Demapper valid fanout                        The demapper's input valid enables 6,564 flops. It missed
                                             by 21.6 ns when timed without buffering. A buffer tree or
                                             copies of the flop close it.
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
