Test plan
=========

Every unit boundary is checked bit for bit against the C reference model,
which was written from the specification by engineers who did not read the
RTL. Each unit test drives its unit alone with random idle cycles, a reset
in the middle of traffic and random initial state, and compares every valid
output block, tag and feedback output with the model at the exact latency
the unit section gives. Each test also makes checks that do not rely on the
model. The top-level testbench drives the whole slice through its ports.
``dv/tests.txt`` lists what ``make test`` runs.

Top-level tests (``tb_top``) cover registers, commits, interrupts, both
resets in traffic, loss of signal, bit-exact runs of every boundary, and the
seeded channel end to end.

Unit tests
----------

=============  ======================================================================
Testbench      What it covers
=============  ======================================================================
tb_frontend    Deskew in integer and fractional samples, DC, gain and Gram-Schmidt
               loops converging on a skewed, offset, unbalanced input (residual mean,
               RMS within 490 to 535, I-Q correlation under 0.03), commit marking.
tb_cdc         Impulses and tones through the FFT path, random blocks, the four tone
               sums, a dispersion change with a commit in traffic, the flat table
               giving the input delayed by LANES samples.
tb_timing      A tone for a known delay and the phase the loop settles to, the
               centroid path, a zero determinant, a forced overflow with the drop
               flag and the marker move, ±100 ppm over 2^20 symbols with evenly
               spread idles checking no overflow and exact sample accounting,
               half a symbol of DGD at several rotations, and strong loop gains
               that drive the integrator to both rails.
tb_equalizer   CMA on a rotated Jones matrix, each mode's update delay, DD mode with
               long and bursty idle gaps, freeze, row exchange, tap init, Y-row
               shift and the singularity guard.
tb_freq        NCO wrap at +4 GHz and −4 GHz words, the tracking integrator on
               driven errors at ``DELAY_FREQ``.
tb_framesync   Lock at header lanes 0, 1, LANES − 1 and random lanes, loss and regain,
               swap, noise never locking, drop flags keeping lock, commits and epoch
               flips while locked and unlocked.
tb_carrier     Pilots on lane 0 and lane LANES − 1, S = 16 and 128, a pilot right after
               the header and at the frame end, the phase crossing ±π at the block
               edge, M = 0 and 2, the frame start on every lane at LANES = 8, phase
               error against the injected phase. The slip flags are compared with the
               model on every output block. Each plusarg case builds on the same
               testbench: ``sweep`` steps N through 0 to 15 with B = 8 and 16, both
               window shapes and 0 to 2 ML stages at random S, M and format;
               ``edges`` runs N = 0 and 15 with two ML stages, pilots on lane 0 and
               on the last lane and the ±π crossing; ``slip`` puts quarter-turn phase
               steps between two pilots (M = 0, no phase noise) and requires every
               turned symbol inside that pilot interval, and slip flags where no ML
               stage runs, and ends with a commit from QPSK to 64QAM inside the
               interval of a slip; ``dr11`` is design review case DR-11 with
               quarter-turn steps (bit-exact only, see the known issues);
               ``targets`` measures the bit error ratio of DP-64QAM and DP-16QAM at
               1 dB above the AWGN threshold against 2e-2 and the quarter-turn runs
               against one pilot interval; ``wiener`` runs
               Wiener phase noise with a residual frequency and requires no slip and
               the phase of every steady block within the testbench's bound.
tb_demapper    QPSK and 16QAM LLRs, symbol accounting for S = 16, 32, 100 and 128,
               flush on unlock, damaged marks, ``commit_done`` timing.
=============  ======================================================================

Corner cases
------------

=============================================================  =========================================
Corner case                                                    Where
=============================================================  =========================================
Unwrapped phase crossing ±π between lane LANES − 1 and lane 0  tb_carrier (``base``, ``edges``)
Slip corrected at the next pilot, burst inside one interval    tb_carrier (``slip``)
Slip near a block edge at N = 15, two ML stages, S = 128       tb_carrier (``dr11``)
NCO wrap at the edge of the offset range                       tb_freq
Repacker insert on the same cycle as a pilot                   Not covered yet (needs the top level)
Polarization singularity during CMA                            tb_equalizer
Shadow commit from QPSK to 64QAM during a slip                 tb_carrier (``slip``, last case), carrier
                                                               recovery only
=============================================================  =========================================

Performance targets
-------------------

``make targets`` runs outside CI. A small C driver feeds the carrier
recovery and demapper of the C model at LANES = 128 from the channel
generator's symbol-rate stream (both lasers, AWGN, no pulse shaping or
fiber) and counts hard-decision bit errors of the LLR signs against the
transmitted labels. The same input goes through the floating-point model
(``dv/targets/fd_float.py``, NumPy and SciPy), which runs the same
algorithms in floating point, and the AWGN theory is the exact bit error
ratio of Gray square QAM. The required Es/N0 at a bit error ratio of 2e-2
is interpolated on a grid of 0.25 dB, from 2^20 symbols per point.

=====================================  ==========================================================
Target                                 Measurement
=====================================  ==========================================================
Accuracy, DP-64QAM, two 100 kHz        required Es/N0 of the C model within 1.0 dB of the theory
lasers at 42.67 GBd                    and within 0.3 dB of the floating-point model
Accuracy, DP-16QAM, linewidth times T  the same, with the product split evenly over the two
1e-4                                   lasers
Slips                                  2^22 symbols of DP-64QAM at 1 dB above the theory's
                                       threshold. Runs of symbols turned by a quarter against the
                                       transmitted ones (16-symbol sliding sums) must be no longer
                                       than S, and none may cover a pilot.
=====================================  ==========================================================

The report in ``build/targets/report.txt`` lists the settings that were run.
