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
               error against the injected phase.
tb_demapper    QPSK and 16QAM LLRs, symbol accounting for S = 16, 32, 100 and 128,
               flush on unlock, damaged marks, ``commit_done`` timing.
=============  ======================================================================

Corner cases
------------

=============================================================  =========================================
Corner case                                                    Where
=============================================================  =========================================
Unwrapped phase crossing ±π between lane LANES − 1 and lane 0  tb_carrier
NCO wrap at the edge of the offset range                       tb_freq
Repacker insert on the same cycle as a pilot                   Not covered yet (needs the top level)
Polarization singularity during CMA                            tb_equalizer
Shadow commit from QPSK to 64QAM during a slip                 Not covered yet (64QAM and slips are
                                                               second-release features)
=============================================================  =========================================
