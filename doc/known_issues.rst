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
DP-64QAM demapping                        Second release. The LLR fields are laid out for it.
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
top_e2e_qpsk                 QPSK through the seeded channel (9 dB, dispersion, frequency offset,
                             a static rotation, 20 ppm), held to the AWGN theory at 1 dB less
                             SNR. The slice stays bit-exact with the model but does not hold lock,
                             for the two reasons below the table. With both corrected in a trial
                             (not landed), the RTL held lock with clean accounting and gave a bit
                             error ratio of 6.7e-3 (X) and 6.1e-3 (Y) against a bound of 6.0e-3.
top_e2e_16qam                The same at 16 dB in 16QAM. In the same trial: 7.1e-3 and 6.9e-3
                             against 4.5e-3.
top_e2e_overflow             QPSK at 100 ppm and 12 dB. No lock, so the forced repacker overflow
                             and the damaged-frame checks (DR-12) do not complete at the top
                             level. The C model with both corrections gave 4.8e-4 against
                             1.9e-4.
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

A directed test of the lagged singularity (45° rotation and one symbol of
DGD through CMA with the guard, design review case SR-2) was written for the
equalizer testbench but is not landed: with it the testbench's generated C++
grew past what a CI build can compile in reasonable time and memory, and it
never ran. The guard's lag search is therefore covered only by the
bit-exact comparison of the existing equalizer tests, not by a test that
provokes the case.

The two reasons, found by running the C model on the test channels:

- The timing loop takes its tone error modulo a whole turn of the unwrapped
  determinant phase (``e_t = wrap(U − A, 32)`` in the timing section). The
  determinant fixes the phase only modulo half a symbol, and at LANES = 16
  and 9 dB about 3% of blocks slip ``U`` by half a symbol, which then pulls
  the loop, so the equalizer never converges and the frame synchronizer
  never locks. The LANES = 128 build is much less exposed (smaller phase
  noise per block). Taking the error modulo half a symbol (``wrap(U − A,
  16)``) cures it in the model and the RTL, but it changes the loop's
  behaviour under the fast drift that the timing test uses to force
  repacker drops, and that test then no longer provokes two marker moves.
  The correction is therefore not landed until the test stimulus is
  reworked with it.
- The reset step sizes in ``EQ_MU`` are too small (weaknesses below). The
  end-to-end tests write 0x00080707.

With both corrected the remaining excess over the AWGN theory is 0.5 to
1.5 dB. Pilot-only phase estimation over at most five references is the
suspected cause and is not yet shown.

``top_end_to_end_channel`` passes, because it checks accounting and
bit-exactness on a noise-free channel, but its bit error ratio after lock
was about 4e-2 in the last run and is not held to a bound.

The search metric tests only four angles, 1/16 turn apart, so a trial
whose phase ramp sweeps across the best angle can score better than the
right frequency held at a constant offset of up to 1/32 turn. The result
therefore depends on the phase of the capture. On noise-free captures in
the C model the error reaches about four fine steps (about 18 MHz at the
default steps) as the capture's phase moves through 1/16 turn. Narrowing
it needs finer test angles, which is a change to the unit specification.

Deliberate test bugs
--------------------

The 30 faults of ``dv/mutants.tsv`` were drawn once across the units. CI runs
the 23 of the eight datapath units. Four of them (M03, M16, M19 and M24)
turned out equivalent and are proved so with eqy on the changed logic
(``dv/formal/m03``, ``m16``, ``m19`` and ``m24``). The control unit's seven
rows are not in CI yet: the test drawn for them, ``top_registers``, cannot
catch a fault in the commit sequencing (M04, M12), and each copy needs a
build of the top-level testbench of about ten minutes, so they wait for a
mutant run against the whole top-level suite. Before this landing all 23 were run
by hand with ``make mutants``' runner: 19 killed, M03 equivalent by its
proof, and M16, M19 and M24 survived, which led to their proofs.

Targets not measured
--------------------

The targets below are the requirements' figures. None has been measured
yet, because the chain has not run end to end with a channel through
acquisition, and the floating-point model and theory curves are not written.

========================================  ===============================================================
Target                                    Reason not measured
========================================  ===============================================================
Required SNR within 1.0 dB of AWGN        No end-to-end BER sweep (``make targets`` is not written) and no
theory and 0.3 dB of a float model        floating-point model.
Every slip corrected at the next pilot    Slip correction is a second-release feature.
Lock within 2^20 symbols, no false lock   The acquisition sequencer and frequency search are
                                          second-release features.
Blind-mode BER factor within 15% of 1.43  Blind mode is a third-release feature.
Coverage, formal and mutant CI targets    They join CI once every unit runs at the top level. The
                                          control checkers have a bounded proof (``make formal``, depth
                                          40) that runs outside CI.
``make synth`` at LANES = 128             Not written. No unit has been synthesized and timed at the
                                          product size.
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
                                             in carrier recovery and the sequence shift in the front end
                                             loops move every cycle and assume the latency of the
                                             compaction, CORDIC and sum modules stays fixed.
Unreset control flops                        ``drop_bits_q`` in the timing loop and ``lock_compact_q``
                                             in carrier recovery are not reset. Their X values are masked
                                             by a warm-up flag.
Pure delays in flops                         Two delays of nine stages (carrier reference sideband,
                                             demapper noise copy) and the equalizer's nine-stage
                                             sideband sit in flops, over the eight-stage rule.
Stages over the clock budget (estimates)     Prefix counts over 128 lanes in compaction, packing and
                                             phase interpolation (about 3 to 3.5 ns), the frame mask
                                             ladder, the tap update loop, the flywheel's lane search,
                                             the 256-entry trig lookup with a 16-bit add in front of it,
                                             the demapper noise stages, the repacker occupancy loop,
                                             the feedback reads in FOE and TR, the coefficient
                                             generator's setup multiply, and three-level add, round and
                                             saturate stages in the butterfly, carrier rotation and
                                             Farrow output. No STA has been run, so these are estimates
                                             from the stage rules.
Frequency error clips at LANES = 16 and 8    The pilot frequency error is a 24-bit value scaled by
                                             2^(15 − log2 LANES). With S ≥ LANES it saturates above
                                             about 10 MHz of residual offset at LANES = 16 and 5 MHz at
                                             8 (S = 128), so the tracking loop sees a clipped error in
                                             the CI and layout builds.
Same-header reload of the Y row              The guard does not act when the frame synchronizer finds
                                             one header on both outputs, because the equalizer has no
                                             input for that event. It needs a one-shot ``eq_cfg_t``
                                             field driven by control.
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
Centroid gain and sign                       Tap centering uses unity gain and settles with half of the
                                             initial offset left. Its sign has not been checked end to
                                             end.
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
Reset step sizes of the equalizer            The reset value of ``EQ_MU`` (0x000D0C0C) leaves the taps near
                                             the centre spike for many frames, with about 40% of tap energy
                                             out of band, which costs about 2.5 dB (C model at LANES = 16).
                                             0x00080707 forms the matched filter. The reset value has not
                                             been changed yet.
Timing acquisition gains at LANES = 16       With the reset acquisition gains the clock integrator wanders
                                             by ±50 ppm at LANES = 16 and 9 dB, and lock was lost once in
                                             a model run that kept them after lock.
Icarus cannot read the RTL                   Constant functions that build the interpolator tap tables
                                             stop Icarus. Only the gate-level run needs Icarus, and it
                                             reads the netlist.
===========================================  ==========================================================
