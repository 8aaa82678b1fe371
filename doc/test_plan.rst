Test plan
=========

Every unit boundary is checked bit for bit against the C reference model,
which was written from the specification by engineers who did not read the
RTL. The four hardest units (the dispersion compensator, timing recovery,
the equalizer and carrier recovery) also have a testbench of their own,
which drives the unit alone with random idle cycles, a reset in the middle
of traffic and random initial state, and compares every valid output block,
tag and feedback output with the model at the exact latency the unit
section gives. Every other unit is tested in the top-level testbench. Each
test also makes checks that do not rely on the model. ``dv/tests.txt`` lists
every test. ``make test``, which CI runs, simulates at LANES = 16 only and
leaves out the long tests of the table below, which the Makefile lists in
``TEST_ALL_ONLY``. ``make test-all`` runs every test at both sizes. Each
test at LANES = 8 has a counterpart at 16 in CI with another seed, and CI
keeps the layout size through lint and the Yosys elaboration at LANES = 8,
so CI builds each testbench once.

========================  =================================================================
Test                      Why it runs outside CI
========================  =================================================================
``*_8``                   Every test at LANES = 8. The top-level testbench at that size
                          costs a second Verilator run and C++ compile of the whole slice,
                          1,540 s of CPU time from a clean build, for tests whose
                          counterparts at LANES = 16 run in CI. The unit testbenches at 8
                          add about twelve minutes of a two-core run.
top_search                The frequency search over ±4 GHz takes 425 s at LANES = 16 on
                          a two-core run. In CI the search runs inside ``top_acq`` and
                          ``top_acq_write_copy``, where the sequencer starts it and every
                          boundary of the frequency estimator is compared with the model.
top_search_meet           Eleven cases with a search of 4360 blocks each at LANES = 16,
                          about 52,000 cycles and 148 s of CPU time on this tree.
top_acq_*                 Each acquisition from reset took 270 to 410 s at LANES = 16 with
                          the search of 34,248 blocks, and ``top_acq`` takes 186 s with the
                          search of 4,360 blocks on a loaded machine. CI runs
                          ``top_acq`` at the nominal channel, ``top_acq_timeout``,
                          ``top_acq_noise_short``, the restarts in SCAN and SEARCH
                          (``top_acq_los_scan``, ``top_acq_los_search``), which end once
                          their step has ended, and ``top_acq_los_locked_short_scan``,
                          which ends once FRAME has been left after the restart. The
                          corners, the loss-of-signal restart, noise alone over 2^20
                          symbols (297 s) and the acquisition at LANES = 8
                          (``top_acq_8``, 141 s) run outside CI.
top_acq_*_reset_scan      The soft reset and ``rst_n`` tests, each a reset in one step and
top_acq_*_reset_search    then a whole acquisition, so the runs in SEARCH and FRAME take up
top_acq_*_reset_frame     to twice as long as ``top_acq``. Each step has its own test,
                          because all three resets in one run would pass the runner's limit
                          of 900 s. CI runs ``top_acq_soft_reset_short`` and
                          ``top_acq_pin_reset_short``.
top_e2e_reload_meet_*     ``top_e2e_reload`` again, with the software commit in the cycle in
                          which control sees the same-header report (``_same``) and one cycle
                          after it (``_after``). CI runs ``top_e2e_reload_meet``, whose commit
                          comes 20 cycles before.
top_repacker_pilot        About 500 s at +100 ppm until seven repacker inserts have
                          happened, three of them holding a pilot.
top_reconfig              22 commits in traffic, 90,526 cycles in 521 s at LANES = 16 on a
                          loaded machine. ``top_reconfig_short`` runs in CI, 24,823 cycles
                          in 201 s of wall time and 87 s of CPU time on the same machine.
top_capture_full          ``top_capture`` with every entry of each capture read back, 24,576
                          reads of at least five cycles each, 128,654 cycles in 407 s of CPU
                          time at LANES = 16. ``top_capture`` reads the first 256 entries of
                          each polarization per capture and runs in CI.
top_perfmon_saturation    About 66,000 blocks until the slip counts pass 2^16 − 1, 67,846
                          cycles in 215 s of CPU time at LANES = 16.
carrier_16_slip_ml_s*     The seed sweep of the ML slip test, 20 seeds at LANES = 16. Each
                          seed runs eight rounds of two quarter-turn steps, about 16,000
                          blocks and 25 s of CPU time, so the sweep adds about 9 minutes of
                          CPU time, for which a two-core CI run has no margin left.
                          ``carrier_16_slip_ml`` runs the same checks in CI, and the 20 seeds
                          at LANES = 8 (``carrier_8_slip_ml_s*``) go to ``make test-all``
                          with the other unit tests at that size.
top_acq_blind_*           Blind-mode acquisition from reset at ±3.97 GHz, as long as the
                          other acquisition corners. Each also checks the frequency word
                          against the channel's offset within one fine search step, and no
                          slip flag.
top_blind_drift           About 30 frames at LANES = 16 (acquisition, the eight frames of
                          drift and four of hold), the length of ``top_reconfig``.
top_reconfig_blind        About 20 frames at LANES = 16, four commits of two and a half
                          frames each after acquisition.
top_e2e_ppm_plus          Each runs 2^20 symbols after lock, about 320 s at LANES = 16 on a
top_e2e_ppm_minus         loaded machine. ``timing_16_ppm`` runs ±100 ppm over 2^20 symbols
                          through timing recovery in CI, and ``top_acq`` locks at 20 ppm.
top_e2e_rotation          Eight acquisitions from reset each, about 165 s each at LANES = 16.
top_e2e_rotation_dgd_     ``top_e2e_rotation_dgd`` runs the same sweep with one symbol of
half                      DGD and the Y-row shift in CI.
top_e2e_64qam_rde         About 70 s at LANES = 16. ``top_e2e_64qam`` runs the same channel
                          from CMA straight to DD in CI, and ``top_e2e_16qam`` runs RDE
                          there.
top_centre_reset          ``top_centre_reset`` takes about 45 s at LANES = 16, and
top_centre_late           ``top_centre_late`` as long as ``top_centre_early`` (155 s and 160 s
                          side by side on a loaded machine). ``top_centre_early`` runs
                          centering through the slice in CI.
========================  =================================================================

Top-level tests
---------------

The top-level testbench (``tb_top``) drives the slice through its APB and
ADC ports and follows the chained model, which compares every unit boundary
on every valid block. The front end test works entirely through the ports.

Some cases of the frequency estimator, frame synchronizer and demapper
cannot be produced on demand through the chain. Examples are a header
starting on a chosen lane, swapped polarizations, a frequency error at the
end of its range, or a drop on the last block of a frame. Their tests
therefore drive the unit's own inputs inside the slice (``force`` on the
instance ports, released at the end) from the block-level model's symbol
generator, and compare the unit's outputs with the block-level model at the
unit's latency. Everything downstream of the driven unit runs as in
traffic, and the demapper's words are also followed to the FEC port. The
chained-model comparison is off in these three tests, because the units
upstream of the driven one see no traffic.

========================  =================================================================
Test                      What it covers
========================  =================================================================
top_registers             Reset values, access types, range rules, strobes, unmapped and
                          read-only accesses, back-to-back accesses, a W1C write in the
                          cycle that the loss-of-signal event sets the same bit.
top_interrupts            Enable, status and the ``irq`` level, each one cycle apart.
top_resets                ``rst_n`` and the soft reset in traffic with an APB access in the
                          first cycle after each, and a soft reset during a commit.
                          From the first edge after each release the frequency search
                          ranking's checker asserts that no candidate or phase-done pulse
                          comes without a pass before it, which is how this test kills
                          deliberate test bug M39.
top_acq_*                 Acquisition from reset by the sequencer on the seeded channel (QPSK
                          at 12 dB). Control runs in the model cycle by cycle: the model
                          starts every commit, places its marker and ends it from its own
                          state and from unit status delayed to the cycle control sees it
                          (Status timing in the control section), and the test compares
                          ``ctrl_cdc_prepare`` and the demapper's ``commit_done`` with it in
                          every cycle. ``ACQ_STATUS`` is compared in every poll, and after
                          lock the FEC checker holds both polarizations to the QPSK bound.
top_acq_write_copy        APB writes whose access phase is the copy cycle of a sequencer
                          commit, which waits behind a software commit so that its copy
                          cycle is known ahead: a new ``FE_POWER_TARGET`` at CMA's commit
                          stays out of that commit and is active by the time SEARCH's commit
                          has copied (software commits in CMA carry it first), and
                          ``FOE_COMMAND`` written 0 at SEARCH's commit leaves the search to
                          start all the same.
top_acq_soft_reset_copy   The write that sets ``CONTROL.SOFT_RESET`` with its access phase
                          one cycle before, in and one cycle after the copy cycle of a
                          waiting commit: a ``COMMIT.GO`` queued behind another with the
                          sequencer held, then a sequencer commit queued behind a software
                          commit. Up to the copy cycle nothing is copied, no prepare pulse
                          follows, ``COMMIT_PENDING`` stays set and the request runs after
                          the automatic commit of the release (the power target written
                          before it is active only then). One cycle later the commit has
                          copied and the soft reset ends it. The sequencer then runs to
                          SEARCH.
top_acq_soft_reset_*      ``CONTROL.SOFT_RESET``, and separately a pulse of ``rst_n``, while
top_acq_pin_reset_*       the sequencer is in SCAN, SEARCH or FRAME, a random number of blocks
                          into the step. ``ACQ_STATUS`` is read during the reset and in the
                          access whose setup phase is the first cycle after the release
                          (DETECT, count 0, no wait state), no restart is counted, and the
                          slice then locks within 2^20 symbols of the release. The short
                          versions reset in two of the first steps and run to SEARCH.
top_acq_los_scan          Loss of signal from the entry cycle of SCAN on, QPSK at 20 dB with
                          a dispersion of up to 6 samples and ``ACQ_LIMIT_TIMING`` = 100,
                          so the scan of SCAN's commit accumulates silence and still runs
                          when the signal returns 0 to 60 cycles after the restart. When the
                          next pass leaves SCAN, ``CDC_BETA`` must lie within the scan's
                          accuracy target of the channel's dispersion. The run ends there.
top_acq_los_search        Loss of signal 100 to 500 cycles into the search of SEARCH's
                          commit, with ``ACQ_LIMIT_TIMING`` = 100, a CMA dwell of 2^14
                          symbols and ``CDC_SCAN_BLOCKS`` = 2, so the next pass reaches
                          SEARCH while that search runs. The signal returns 0 to 60 cycles after the
                          restart on another carrier offset, and when SEARCH ends
                          ``FOE_FREQ_BASE`` must lie within 2^22 of it. The run ends there.
top_acq_los_locked_*      Lock from reset on QPSK at 20 dB with a carrier offset within
                          ±0.02 turn per symbol, a clock offset within ±10 ppm and
                          ``ACQ_LIMIT_TIMING``, ``_CMA``, ``_PILOT`` and ``_RDE`` at 100,
                          2,048, 120 and 150, then silence at a random point of a frame in DD
                          until the sequencer is in DETECT, and the signal back 0 to 60
                          cycles later. The silence is shorter than a frame, so the frame
                          synchronizer keeps its lock and every commit of the next pass
                          waits for a frame start. From the return the sequencer must leave
                          FRAME on lock within 2^20 symbols with ``ACQ_RESTARTS.TIMEOUTS``
                          unchanged, both read from the slice alone. ``_8`` runs at
                          LANES = 8 with the reset ``ACQ_LIMIT_SCAN``. ``_search_8`` loses
                          the signal up to 1,000 cycles into a SEARCH that was entered with
                          the synchronizer locked, with ``CDC_SCAN_BLOCKS`` = 2 and an
                          offset within ±0.005 turn per symbol. When the first pass reaches
                          SEARCH unlocked, it runs on to DD and loses the signal there
                          first, and the synchronizer then stays locked through the next
                          pass's CMA.
                          ``_short_scan`` runs in CI at LANES = 16 with ``ACQ_LIMIT_SCAN``
                          = 768, which lies above the 400 blocks of SCAN's own scan and
                          below the frame that its second commit waits for.
top_soft_reset_window     Eight soft resets in locked QPSK traffic at 12 dB, each placed
                          around a unit event with control run in the model cycle by cycle.
                          Half of them meet a frame header with pilot blocks in the
                          monitor's pipeline, and the other half meet the locked event of
                          the lock that follows the previous release. The write's access
                          phase w is one cycle before, in, one and two cycles after the
                          cycle in which the unit sends the event. ``STATUS`` is read in
                          w + 1 or w + 2 and two cycles later, and ``IRQ_STATUS``, the three
                          event counters, ``FE_POWER`` and ``ACQ_STATUS`` are read once the
                          reset has settled, each against the model in the read's setup
                          phase. The release is followed by a read in the next cycle and the
                          monitor's snapshot. Blocks arrive in nearly every cycle, so loss of
                          signal and ``FE_POWER`` see a block at the boundary every time.
top_los                   Loss of signal set and cleared, compared cycle by cycle with the
                          rule, and a stopped input.
top_commit                Marker placement under random idles, pending and merged commits,
                          busy until ``commit_done``.
top_readbacks             Every status readback in the first access after ``rst_n`` (setup
                          phase 0 to 3 cycles after the pin rises) and later without traffic.
top_end_to_end            Several frames with random idles and a commit in traffic, every
                          boundary bit-exact.
top_end_to_end_channel    The same through the seeded channel with the FEC checker.
top_e2e_*                 Acquisition stepped by software and tracking through the seeded
                          channel, held to the AWGN theory (known issues).
top_frontend              Tones with skew, DC, gain imbalance and I-Q crosstalk through the
                          ADC ports. The DC, gain and Gram-Schmidt loops converge (residual
                          mean within ±8, RMS within 490 to 535, I-Q correlation under 0.03,
                          each tributary deskewed onto the common delay with a match above
                          0.98), from reset and again after ``rst_n`` in traffic with 40%
                          idles. Five commits through the FE registers, in traffic and with
                          the input stopped, the integer skew values 5 to 7 and extreme
                          fractions, the loops held. Latency 9, the marked block being the
                          first accepted after the ``ctrl_fe_commit`` cycle, ``fe_ctrl_marked``
                          one cycle after it, the power report against the sum of squares
                          of each block, and ``FE_POWER``.
top_freq                  NCO wrap at the +4 GHz and −4 GHz words, the tracking integrator
                          on driven results (random, both rails, some never sent) at several
                          gains with commits, the word crossing ±2^31, search fields ignored,
                          eight resets with results in flight, tracking switched off again.
                          Each word step is also checked against ``round(e, ki_shift)``.
top_search_meet           Commits that meet a search landing, on a channel without idle
                          cycles so that one block enters the estimator per cycle. A probe
                          commit gives the delay from ``COMMIT.GO`` to its marked block at
                          the estimator, and each case then places a marked block 1 cycle
                          before the landing block, on it, and 1, 2, 10 and 11 cycles after
                          it, each with an ``FOE_FREQ_BASE`` write 1 cycle before, in or 1
                          cycle after control's copy cycle, then a marked block 2 cycles
                          after the landing block with a write of the result itself and one
                          of another value in the copy cycle, and finally a ``COMMIT.GO`` 1
                          cycle before, in and 1 cycle after the copy cycle. Every case
                          writes its own base first, so a lost result would show. The word
                          must be the result in every case, ``FOE_FREQ_BASE`` must hold the
                          result or the later write, and every boundary matches the model,
                          whose control copy is made in the slice's copy cycle.
top_framesync             Lock at header lanes 0, 1, LANES − 1 and random lanes with K = 1
                          and 2 and random quadrants, other seeds, drops keeping lock and
                          advancing the index, loss and regain, noise never locking, swapped
                          polarizations, the Y header a few symbols late, commits and epoch
                          flips while locked and unlocked. Each locked index is checked
                          against the transmitted one.
top_demapper              QPSK, 16QAM and 64QAM LLRs with the hard decision of every field
                          checked against the transmitted label, symbol accounting for S =
                          16, 32, 100 and 128 and one whole 64QAM frame, format and spacing
                          commits while locked, drops and damaged marks, flush on unlock,
                          ``commit_done`` timing, a reset with words held, every word at the
                          FEC port.
top_perfmon               QPSK at 7 dB through the seeded channel, locked with the reset
                          settings. Snapshots in traffic, with clears alone, with a snapshot
                          and back to back, every snapshot register compared with the monitor
                          model, which follows the tap cycle by cycle, so every block must land
                          in the interval the model gives it. The snapshot holds while the live
                          values move, both polarizations count the same pilots, two
                          quarter-turn steps in the channel count as slips on both, and the
                          frequency word and integrator are compared in every snapshot.
                          ``PM_CDC_BETA`` after a commit of ``CDC_BETA`` and after a one-block
                          dispersion scan whose result control applies, with
                          ``PM_CDC_SCAN_BETA``. The slip bits of every carrier recovery output
                          block are checked against the model.
top_capture               Each trigger (immediate, frame start, and slip after a quarter-turn
                          step) with the first 256 entries of both polarizations read over APB
                          and compared with the model (all 4,096 in ``top_capture_full``), ``CAPTURE_STATUS`` compared in every poll, a
                          read of ``CAPTURE_DATA`` while busy (``apb_pslverr``, data 0, no wait
                          state, index unchanged), a ``START`` while running, a commit whose
                          marked block falls inside a capture (``MARKED``), an abort by
                          register with the entries so far readable and those beyond ``COUNT``
                          reading 0, and ``START`` with ``ABORT`` in one write.
top_capture_resets        A monitor read with its setup phase 0 to 3 cycles after ``rst_n``; a
                          soft reset in traffic during a capture (``ABORTED``, ``START``
                          ignored while it is held, entries and live values kept, monitor reads
                          in the first cycles after the release with no wait state, a whole
                          capture after it); loss of signal during a capture (``ABORTED``,
                          ``START`` ignored while ``LOS`` is set); ``rst_n`` during a capture.
top_perfmon_saturation    Both slip bits driven high at the monitor's input on every block until
                          the slip counts pass 2^16 − 1: ``PM_SLIP_COUNT`` saturates and a
                          clear restarts it.
top_perfmon_snr_16        QPSK at 12 dB through the seeded channel with S = 16 (``_128``:
top_perfmon_snr_128       S = 128), committed before lock. Every snapshot register is compared
                          with the monitor model, and the SNR ``(signal − error) / error`` of
                          each polarization, over at least 2,048 pilots, must lie within the
                          bound of the monitor section (Signal-to-noise ratio) around the
                          channel's SNR.
========================  =================================================================

The top-level tests run at LANES = 16. ``top_frontend``, ``top_freq``,
``top_framesync``, ``top_demapper``, ``top_readbacks``, ``top_registers``,
``top_commit``, ``top_search``, ``top_scan`` and ``top_acq`` also run at
LANES = 8 in ``make test-all`` (names ending in ``_8``), which keeps the
unit cases at the layout size. The other top-level tests do not depend on
the lane count beyond the block size and run at 16 only.

Unit tests
----------

=============  ======================================================================
Testbench      What it covers
=============  ======================================================================
tb_cdc         Impulses and tones through the FFT path, random blocks, the four tone
               sums, a dispersion change with a commit in traffic, the flat table
               giving the input delayed by LANES samples, and a dispersed tone that
               must fade on the flat table and come back with the matching table.
               With ``scan`` it runs
               dispersion scans on tone pairs turned by a known dispersion, once on
               the own products and once on the cross products alone, a start with
               another range while a scan runs and one on the reporting block, a
               result clamped at the top of the range, the limit of 64 coarse
               candidates, a single candidate, noise alone and a reset during a
               scan. Every report and every start pulse is
               compared with the model in value and cycle. Where the range holds
               the stimulus' dispersion at the default steps, the result must also
               meet the scan's accuracy target.
tb_timing      A tone for a known delay and the phase the loop settles to, the
               centroid path with tap centering (no step at a centroid of ±23,
               then three steps of each sign at ±24 and ±112 on a fixed and on
               a drifting tone, the third 1,024 blocks after the first, each
               moving the accumulator by one symbol, a removal held back by a
               repacker with one block, repeats under a drift of 0.1 symbol per
               block until one waits for a nearly full repacker, and the step and
               removed pair of every output block compared with the model), a
               zero determinant, a
               forced overflow with the drop
               flag and the marker move, ±100 ppm over 2^20 symbols with evenly
               spread idles checking no overflow and exact sample accounting,
               half a symbol of DGD at several rotations, and strong loop gains
               with a tone that stays a fifth of a symbol ahead of the loop's own
               reference, then behind it, and so drives the integrator to both
               rails under the tone average.
tb_equalizer   CMA on a rotated Jones matrix, each mode's update delay, DD mode with
               long and bursty idle gaps, freeze, row exchange, tap init, Y-row
               shift and the singularity guard. Centering steps of both signs with
               random removed pairs: alone, with freeze, on marked blocks with a row
               exchange, Y-row shifts and a tap init, inside a reload's window, on
               its due block and on its marked block, two of opposite sign in one
               window, in DD with long gradients in flight, and on the last block
               before a reset and the first after it. A tour through every mode
               change in both directions (CMA, RDE and DD, a DD visit of a few
               blocks, a repeated DD commit and DD to the reserved mode and back
               inside one long delay) with half the input cycles idle, long gaps
               and a decision error for every block. The model must discard the
               DD gradients in flight at each change out of DD.
tb_centering   Timing recovery and the equalizer in a closed loop on QPSK through a
               rotation, with the reset gains. After CMA converges, commands move
               the taps of both rows three symbols late and tap centering is
               enabled. It must take exactly three steps that remove a symbol, move
               the accumulator by −3 symbols (±0.02), keep the centroid within 23 of
               the centre from 1,200 input blocks after the enabling commit with a
               mean within ±8, and leave every equalizer output symbol on its
               transmitted symbol at the lag, polarization and rotation measured
               before the first step. The same follows with the taps three symbols
               early and the equalizer frozen, through three repeat steps. In each
               run a row exchange with a freeze change lands on the block of a
               step. Every timing and equalizer output block, step, removed pair
               and centroid is compared with the model. The seed also sets the
               rotation: ``centering_16`` and ``centering_16_2`` run seeds 1 and 3,
               ``centering_8`` seed 2.
tb_carrier     Pilots on lane 0 and lane LANES − 1, S = 16 and 128, a pilot right after
               the header and at the frame end, the phase crossing ±π at the block
               edge, M = 0 and 2, the frame start on every lane at LANES = 8, phase
               error against the injected phase. The slip flags are compared with the
               model on every output block. Each plusarg case builds on the same
               testbench: ``sweep`` steps N through 0 to 15 with B = 8 and 16, both
               window shapes and 0 to 2 ML stages at random S, M and format;
               ``edges`` runs N = 0 and 15 with two ML stages, pilots on lane 0 and
               on the last lane and the ±π crossing; ``slip`` puts quarter-turn phase
               steps between two pilots (M = 0, no phase noise) with no ML stage and
               requires every turned symbol inside that pilot interval and one slip
               flag per step and polarization, and ends with a commit from QPSK to
               64QAM inside the interval of a slip; ``slip_ml`` does the same with one
               and two ML stages, N = 7 to 15, S = 32 to 128 and M = 0 to 2, and
               ends with a round of drawn settings and no ML stage, so every seed
               covers zero, one and two stages (20 seeds at each of LANES = 16 and
               8 in ``carrier_*_slip_ml_s*``);
               ``dr11`` is design review case DR-11 with three quarter-turn steps
               near a block edge and two ML stages, each flagged;
               ``targets`` measures the bit error ratio of DP-64QAM and DP-16QAM at
               1 dB above the AWGN threshold against 2e-2 and the quarter-turn runs
               against one pilot interval; ``wiener`` runs
               Wiener phase noise with a residual frequency and requires no slip and
               the phase of every steady block within the testbench's bound;
               ``blind`` runs blind mode in the three formats with a phase ramp, where
               the mean frequency error must match the ramp as in pilot mode,
               quarter-turn steps that stay until the next header, four rounds that
               switch ``blind`` on and off while locked, alone and with a format
               change, with no slip flag, and a return to pilot mode while unlocked.
=============  ======================================================================

Top-level channel tests
-----------------------

These tests drive the slice from the seeded channel generator and check
the FEC port with the channel's checker, which finds the transmitted frames
in the LLRs and counts every payload symbol. The accounting is exact: the
checker fails a test on any symbol that is missing, repeated or out of
place. Acquisition is stepped by software as in this release. The test
writes the dispersion, the frequency word and the frame format, commits, and
then polls ``STATUS`` and ``FS_STATUS``. A header pair reported swapped is
answered with ``EQ_COMMAND.ROW_EXCHANGE`` and one with a lane distance ``d``
with ``EQ_COMMAND.Y_SHIFT = d``, each with a commit and a frame of settling
before the pair fields are read again. After lock the test switches the
equalizer to DD and the timing loop to its tracking gains. In 16QAM and
64QAM the equalizer first runs RDE for the sequencer's RDE dwell
(``ACQ_LIMIT_RDE`` blocks, 4,096 at LANES = 16), so these formats go
through CMA, RDE and DD as the sequencer runs them. QPSK has one ring, on
which RDE is CMA. Step sizes and loop gains are the reset values.

==========================  ======================================================================
Test                        What it covers
==========================  ======================================================================
top_end_to_end_channel      A noise-free channel with random idle bursts and a commit in traffic,
                            every boundary bit-exact with the model, and a bit error ratio held
                            to the theory at the ADC quantization noise (40.9 dB).
top_e2e_qpsk                QPSK at 9 dB with dispersion, a frequency offset, laser linewidth, a
                            static rotation and 20 ppm, tracked over three frames. Lock, exact
                            accounting and a bit error ratio within the AWGN theory at 1 dB less
                            SNR on each polarization.
top_e2e_16qam               The same in 16QAM at 16 dB, through CMA, RDE and DD.
top_e2e_overflow            QPSK at 12 dB and 100 ppm. The idle cycles are then removed, so the
                            repacker drops a block: the interrupt, the overflow count, one
                            damaged frame with one block of symbols lost, and clean frames after.
top_e2e_ppm_plus            QPSK at 12 dB, +100 ppm and 200 ppm of idle cycles, over at least
top_e2e_ppm_minus           2^20 symbols (64 clean frames) after lock, and the same at −100 ppm.
                            No overflow, no lock loss (``IRQ_STATUS`` is cleared after lock and
                            read at the end), exact accounting, and ``TR_CLOCK_OFFSET`` within
                            25 ppm of the channel's offset.
top_e2e_rotation            Eight rotations from 0° to 78.75° in steps of 11.25° through CMA with
top_e2e_rotation_dgd        the guard on, each from reset, at 12 dB. Each acquires and locks
top_e2e_rotation_dgd_half   within eight frames, and both outputs carry their own polarization
                            (one clean frame, bit error ratio below 1e-2 on each). The three
                            tests run with no DGD, one symbol and half a symbol of DGD.
top_centre_early            Tap centering through the slice. QPSK at 12 dB with dispersion, a
                            frequency offset, laser linewidth, a rotation, one symbol of DGD and
                            20 ppm. Right after the first commit, commands move both rows three
                            symbols early, and the slice acquires with them there. Once DD has
                            run two frames and the FEC checker is running, a commit sets
                            ``TR_CONTROL.CENTROID_ENABLE``. Over four frames the timing output
                            must carry exactly three steps of +1 and none of −1, ``EQ_CENTROID``
                            must stay within a quarter symbol (8) of ±16 over the last two (the
                            midpoint of two rows a symbol apart sits half a symbol off the centre
                            tap), and lock, exact accounting and a bit error ratio within the AWGN
                            theory at 1 dB less SNR must hold. ``tr_eq_centre`` is compared with
                            the model on every block.
top_centre_reset            The same channel with the taps centred and centering on from the first
                            commit, as if ``CENTROID_ENABLE`` reset set. No step may come while
                            the checker runs, ``EQ_CENTROID`` must stay within 8 of ±16 over the
                            last two frames, and lock, accounting and the bound must hold.
top_centre_late             The run of ``top_centre_early`` with the taps moved three symbols
                            late. The acquisition's Y-row shift meets the Y row on tap 13 and
                            moves the X row a symbol earlier instead, so the midpoint starts
                            about 2.5 symbols late. Only steps of −1 may come, two or three of
                            them, and they must bring the offset read before the checked frames
                            within 8 of ±16 at 32 a step. The other checks are those of
                            ``top_centre_early``.
top_e2e_reload              The lagged singularity through CMA with the guard off, at 12 dB. The
                            testbench builds it at the ADC from a channel with no rotation: at
                            first both tributary pairs carry the X source, the Y pair one symbol
                            later, and then the Y source fades in over two frames until the
                            input is a 45° rotation with one symbol of delay on the Y pair. The
                            transmitter uses other known-symbol seeds until then, so no header
                            is found. Both outputs must carry one source (squared correlation
                            above 0.5 at a lag of −7 to 7 symbols). When the headers return, the
                            frame synchronizer reports one header on both outputs and control
                            reloads the Y row with a commit of its own. The test checks the
                            ``same_header`` pulse, one marked block that the model names for its
                            reload too, ``EQ_SINGULARITY_COUNT.HEADER`` = 1 with no guard reload
                            since the test's commit turned the guard off (it is on from reset),
                            the ``EQ_HEADER`` interrupt, outputs no longer correlated (below
                            0.1), frame lock and both outputs separate. A software
                            ``EQ_COMMAND.Y_RELOAD`` after lock is served by an ordinary commit,
                            is not counted, and the slice locks again. Control runs in the
                            model cycle by cycle, as in the acquisition tests.
top_e2e_reload_meet         ``top_e2e_reload`` with a ``COMMIT.GO`` whose access phase is 20
top_e2e_reload_meet_same    cycles before, in, and one cycle after the cycle in which control
top_e2e_reload_meet_after   sees the same-header report. A commit that starts before that cycle
                            or in it does not serve the report, which takes a reload commit of
                            its own after it (two marked blocks), and one that starts after it
                            carries the reload (one marked block). The model names the block of
                            the reload in every case.
top_e2e_reload_go_meet      ``top_e2e_reload_meet`` with control left to the slice, as in every
                            top-level test other than the acquisition and reload ones: the model
                            copies on the testbench's ``COMMIT.GO`` and takes the slice's marker.
                            Its same-header report waits in the model for the cycle in which
                            control sees it (control section, Status timing), so the software
                            commit 20 cycles before that cycle must not carry the reload, and
                            the reload commit that follows is served on its own marker. The
                            reload's one-shot field clears when the chain ends that commit. The
                            checks are those of ``top_e2e_reload_meet``.
top_blind                   DP-64QAM in blind mode at 21 dB: accounting, no slip flag, and the
                            differential-coding factor against the plain decisions.
top_blind_drift             DP-16QAM in blind mode at 16 dB with the tracking loop on. After
                            lock the channel's offset drifts linearly by 40 MHz over eight
                            frames and then holds for four. The frequency word must have moved
                            by the drift within 10%, lock is held and no slip is flagged.
top_reconfig                QPSK locked by the software steps on the reconfiguration channel
                            (36 dB, two lasers of 2.34e-6 each, as two 100 kHz lasers at 42.67
                            GBd), then 22 commits in traffic: the format in every order, the
                            pilot spacing (16, 128, 32), ML stages 0 and 1 in 16QAM, N = 3
                            and the triangular window in 64QAM, the dispersion by the hitless
                            step of 5% up, back, down and back, the blind bit on and off, and
                            a commit from QPSK to 64QAM that lands in the pilot interval of a
                            quarter-turn step. Each commit lands on the frame it names with lock held, no
                            flush or damaged frame and exact accounting, the step is flagged
                            as a slip on both polarizations, and every boundary is bit-exact
                            with the chained model. Every bit error of the run outside the
                            guards (datapath specification, Reconfiguration in traffic) fails
                            the test. When there are any, the model replays the recorded run
                            once unchanged, which must give the run's errors symbol for
                            symbol, and once for each landing with a hit, holding that
                            landing's configuration from one frame of input blocks before the
                            commit (``+held_lead`` changes the distance), and prints the first
                            symbol in which the run has errors that the replay lacks.
top_reconfig_short          The same checks with one commit of each kind: QPSK to 64QAM with
                            the spacing from 32 to 16, one ML stage with N = 3, the triangular
                            window and the dispersion 5% high, 64QAM to QPSK with the blind bit
                            on, the blind bit off, and QPSK to 64QAM in a quarter-turn step.
top_reconfig_blind          QPSK at 30 dB locked in pilot mode, then four commits in traffic:
                            ``FRAME_FORMAT.BLIND`` on and off in QPSK, then on with a change to
                            16QAM and off again. Each commit lands on the frame it names with
                            lock held, no flush or damaged frame, exact accounting and no slip
                            flag, and every boundary is bit-exact with the chained model. The
                            bit errors of each commit are bounded by what the unit section
                            allows at a change: the last (1 + L)·N = 45 payload symbols of the
                            old frame per polarization in the old format, whose windows mix
                            the two modes, and in a change to blind mode the first payload
                            symbol of the new frame.
==========================  ======================================================================

The reconfiguration tests count every bit error outside the guards as a
hit, which is only decidable on a channel where every configuration of the
run makes no bit error on its own. Their channel has the two lasers of the
64QAM accuracy target (2.34e-6 each) and 36 dB. At LANES = 16 the slice's
own pilot SNR is then about 30 dB, and a higher channel SNR hardly raises it
(29.1, 30.2 and 30.9 dB at 33, 36 and 40 dB with 64QAM). We held each
configuration of both runs alone on the model with ``fd_e2e_sim`` at the
run's seed: the software acquisition in that configuration, then the run's
length of tracking (91 frames for ``top_reconfig``, 23 for
``top_reconfig_short``). Symbols are payload symbols of both
polarizations, and the carrier settings are ``FRAME_CPR`` values.

====================  ========================================  ==========  ==========
Run                   Configuration held                           Symbols  Bit errors
====================  ========================================  ==========  ==========
top_reconfig          QPSK, S = 32, 0x12F1                       2,875,498           0
top_reconfig          16QAM, S = 32, 0x12F1                      2,875,498           0
top_reconfig          16QAM, S = 16, 0x12F1                      2,782,722           0
top_reconfig          16QAM, S = 128, 0x12F1                     2,944,978           0
top_reconfig          16QAM, S = 32, 0x10F1 (no ML stage)        2,875,498           0
top_reconfig          16QAM, S = 32, 0x11F1 (one ML stage)       2,875,498           0
top_reconfig          64QAM, S = 32, 0x12F1                      2,875,498           0
top_reconfig          64QAM, S = 32, 0x1231 (N = 3)              2,875,498          47
top_reconfig          64QAM, S = 32, 0x32F1 (triangular)         2,875,498           0
top_reconfig          64QAM, S = 32, 0x12F1, β + 5%              2,875,498           0
top_reconfig          64QAM, S = 32, 0x12F1, β − 5%              2,875,498           0
top_reconfig          QPSK, S = 32, 0x12F1, blind                2,875,498           0
top_reconfig_short    QPSK, S = 32, 0x12F1                         726,096           0
top_reconfig_short    64QAM, S = 16, 0x12F1                        702,664           0
top_reconfig_short    64QAM, S = 16, 0x3131 (N = 3), β + 5%        702,664           4
top_reconfig_short    QPSK, S = 16, 0x3131, β + 5%, blind          702,664           0
top_reconfig_short    QPSK, S = 16, 0x3131, β + 5%                 702,664           0
not in a run          64QAM, S = 32, 0x10F1 (no ML stage)        2,875,498           2
====================  ========================================  ==========  ==========

Two configurations make bit errors on their own. 64QAM without an ML stage
decides on the search's grid of 16 angles, whose half step of 2.8° moves a
corner point by a third of the decision distance, so a few errors at an SNR
of 30 dB are what we expect. ``top_reconfig`` therefore changes the ML
stage count in 16QAM. 64QAM at N = 3 makes errors at every channel SNR we
tried, which the known issues trace (weakness "Phase search of 64QAM at
N = 3"). It stays in both runs, so their checks cannot tell a hit from its
own errors in the stretches that hold it.

Blind mode has two bounds of its own. The bit error bound of
``top_blind_drift`` (and of the blind acquisition runs) is twice the AWGN
bit error ratio of the format at 1 dB below the channel's SNR. The 1 dB is
the implementation margin that the other channel tests allow. The factor
of two covers the differential code, because a decoded quadrant bit is
wrong only when the quadrant decision of the symbol or of its reference is,
so by the union bound its error ratio is at most twice that of a plain sign
decision, and the magnitude bits are not changed. For 16QAM at 16 dB that
is 9.0e-3. The 10% bound on the frequency word follows from the loop. With
``KI_SHIFT`` = 8 the integrator moves by 1/2048 of the residual word per
block at LANES = 16, a time constant of 32,768 symbols or two frames. A
linear drift of Δ over eight frames therefore leaves a lag of Δ/4 at its
end, which decays to 3.4% of Δ over the four frames of hold, and the rest
of the 10% is left for the noise of the integrator. A loop that held its
integrator, as blind mode did before its frequency error, would show no
movement at all.

The same runs can be made on the C model alone, which takes seconds where
the RTL takes minutes. ``dv/model/sim/fd_e2e_sim.c`` chains the model behind
the channel with the same acquisition steps and reports lock, the clock
offset, the checker's counts and the bit error ratios. It is built with the
model and channel sources (``gcc -O2 -Idv/model -Idv/channel`` with the
Verilator ``vltstd`` include directory for ``svdpi.h``, and ``-lm``) and
takes its channel and register settings as options (``--help`` lists them).
With ``--reconfig`` it makes the commits of ``top_reconfig_short`` after
tracking starts and then counts the hits as that test does, and
``--reconfig-long`` makes those of ``top_reconfig`` (``-std=gnu11`` for
``M_PI``). ``--reconfig-cd`` makes four dispersion steps alone in 64QAM, up,
back, down and back, by ``--cd-step``. ``--no-held`` leaves out the replays
of the held reference, ``--held-lead`` sets their lead in frames, and
``--reconfig-only 1`` or ``2`` splits the second commit of the short run
into its window change or its dispersion change alone. Without those
options the run holds one configuration from the start: ``--format``,
``--spacing``, ``--frame-cpr``, ``--blind`` and ``--cdc-beta`` (the
compensator's setting, the channel's ``--beta`` by default) set it.
Every figure of the end-to-end rows in the known issues that is not from an
RTL run comes from it.

Coverage
--------

``make coverage`` measures line, branch and cover-point coverage of the RTL
over the tests of ``make test``. The test builds are instrumented with
Verilator's line and user coverage, so the runs that check the design also
count, and no second build is made. Each test writes its own data file, and
``scripts/coverage_report.py`` merges them with ``verilator_coverage`` and
tabulates lines and branches per unit, a file belonging to the unit whose
file list names it and the files of several lists to ``shared``. A unit
under 90% of its lines or branches fails the target, and so does a cover
point that no test hits. Lines that no test can reach are left out only
through ``dv/coverage_waivers.txt``, one range a line with its reason. The
report is ``build/coverage_report/report.md``, with the lines never run.
Note that Verilator counts a line per statement block, so an ``if`` with
its ``else`` gives two lines and two branches.

The cover points are ``cover property`` statements in bound checkers of
their own (``rtl/checkers/*_cover_checker.sv``), bound to the unit or the
lane-level module whose signals they read.

====================================  ==========================================================
Cover point                           Checker
====================================  ==========================================================
Every format, S at 16, 128 and        carrier recovery, sampled on locked input blocks with the
between, N at 0 and 15, zero to two   configuration that control presents
ML stages, 8 and 16 test angles,
both window shapes, blind mode
A reference on lane 0, on the last    carrier recovery, at the pilot stage's output
lane, several in one block
Phase across ±π between the last      carrier recovery, the pilot-stage phase of X
lane and the next block's lane 0
A slip, a commit within 16 blocks of  carrier recovery output
a slip
Every commit kind (dispersion,        control, by the field that differs after a commit copy
format, QPSK to 64QAM, spacing, ML
stages, window, blind bit, equalizer
mode), the same-header reload, the
scan result, the search result, a
soft reset during a commit
Every interrupt source                control, ``event_irq_set`` per bit
Every sequencer step, ``ACQ_DONE``,   acquisition sequencer
a timeout, a restart on loss of
signal
Repacker skip, insert and drop        repacker
Each capture trigger                  capture buffer, on the first written block
The frequency word at both rails      frequency offset estimator output
====================================  ==========================================================

Corner cases
------------

=============================================================  =========================================
Corner case                                                    Where
=============================================================  =========================================
Unwrapped phase crossing ±π between lane LANES − 1 and lane 0  tb_carrier (``base``, ``edges``)
Slip corrected at the next pilot, burst inside one interval    tb_carrier (``slip``)
Slip near a block edge at N = 15, two ML stages, S = 128       tb_carrier (``dr11``)
NCO wrap at the edge of the offset range                       top_freq, top_search (word held at both edges)
Marked block on, just before and just after a search landing   top_search_meet
Write or commit copy in control's copy of a search result      top_search_meet
Search at the low end of the dispersion scan range             top_acq_cd_low_5, and the seeded case of
                                                               ``make targets``
Header starting on the last lane of a block                    top_framesync
Drop of the last block of a frame                              top_demapper
Repacker insert on the same cycle as a pilot                   Not covered yet (needs the top level)
Polarization singularity during CMA                            tb_equalizer, top_e2e_rotation,
                                                               top_e2e_rotation_dgd, top_e2e_reload
Shadow commit from QPSK to 64QAM during a slip                 tb_carrier (``slip``, last case),
                                                               top_reconfig, top_reconfig_short
=============================================================  =========================================

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal`` at LANES = 8 and
fails if a proof fails, ends undecided or passes its time limit. Each proof
has a harness module that drives the unit under proof with free inputs and
holds the properties as one-expression assertions, because the flow takes no
implications or sequences. The control checkers are written that way and are
proved as they are. Every other property runs again in simulation as a
concurrent assertion in the unit's bound checker (second table). A bounded
proof covers every trace of its depth from its start states, and the depth
counts clock cycles. The assertions sample at the clock edge, so a proof of
depth D checks the first D − 1 cycles of each trace.

==============  ========================================  =========  ============================================
Proof           Unit and start states                     Depth      Properties
==============  ========================================  =========  ============================================
ctrl            ``fd_ctrl`` from ``rst_n``, with the APB  20         The control, APB and acquisition sequencer
                requester, the monitor and the units                 checkers, including the sequencer's commit
                replaced by assumptions                              tracker and a capture data read that the
                                                                     monitor refuses
capture         ``fd_perfmon`` with free blocks,          unbounded  At most one RAM access per cycle, a RAM read
                register writes, soft reset and loss of              only from IDLE, a data read in ARMED or
                signal, and control's reads under the                RUNNING refused without a wait state, read
                APB rules                                            data only three cycles after a request
repacker        ``fd_tr_repacker`` from every legal       8          One sample of the solver's choice leaves on
                state with no operation in flight, the               the lane that the harness's count gives it,
                sample registers at 0                                or in the removed pair, or only in a flagged
                                                                     drop, and twice after a repeat. Every valid
                                                                     block is 2·LANES samples in stream order,
                                                                     and ``overflow`` follows each drop
repacker_count  The same, with the sample planes pruned   14         Every sample appended is held or accounted
                                                                     for by the blocks out, a drop or a step is
                                                                     owed only until the next block announces it,
                                                                     no block leaves before its samples, and a
                                                                     marker lands on exactly one block within six
demapper        ``fd_demapper_rank`` and                  12         Ranks and payload count equal the harness's
                ``fd_demapper_pack`` from reset, with                own counts, one payload symbol of the
                free payload masks, lock and drop                    solver's choice leaves once on the lane that
                                                                     the count gives it, words are full or a
                                                                     flush, and a flush empties the buffer
frame_mask      ``fd_frame_mask`` from reset, any index,  10         No lane is both header and pilot, so
                epoch and spacing                                    payload, pilots and header add up to the
                                                                     block
eq_short        ``fd_equalizer`` from reset, with free    induction  A short gradient is written before the
                blocks, modes, centering steps, errors    at 24      block ``DELAY_EQ_SHORT`` after its own
                and resets, one slot of the short queue              enters, waits in the slot of its own block
                followed                                             with the queue flag set exactly while it
                                                                     waits, and is read only by that block
eq_long         The same, one slot of the long queue      induction  The same for the long queue and
                followed                                  at 24      ``DELAY_EQ_LONG``, and a long gradient is
                                                                     dropped exactly when that block has
                                                                     already entered
==============  ========================================  =========  ============================================

The repacker proofs start from every legal state instead of reset: an even
occupancy up to 2·SPB − 2, any pending and announced centering step and a
drop waiting for its flag, with no operation in the three-cycle decision
pipeline. From reset a drop needs fifteen blocks with a +1 step, which is
beyond the depth that the sample proof reaches in its time. The start states
include the reset state and some that are not reachable (a full buffer with
nothing in flight), and the properties hold in all of them. A block leaves
four cycles after its decision, so the sample proof at depth 8 checks the
blocks of the first three decisions from each start state and the count
proof at depth 14 those of the first nine. Two decisions already cover
skips, inserts, drops, removals and repeats at every occupancy.

The demapper proof feeds the packer with the harness's own ranks, so the
rank latency does not cost depth, and checks the rank module against the
same counts on its own. From reset one block reaches any packing offset, and
depth 12 checks the words of six blocks, which covers every offset, a full
and a partial buffer and a flush. The frame mask has no state across blocks
and depth 10 checks the outputs of three blocks, so that proof is complete.

The sequencer's own commits are checked by ``fd_ctrl_acq_commit_checker``,
which is bound to ``fd_ctrl`` and written from the commit rules of the
control specification (Commit sequence, and Writes and commits under
Acquisition sequencer) rather than from the sequencer's logic. It decodes
the copy cycle from the commit sequencer's state, ``COMMIT_PENDING`` and a
``COMMIT.GO`` write, and the end of a commit from ``commit_done`` seen in
MARKED, and it checks that the sequencer's copy and finish strobes agree.
Fields written at the end of a cycle are served by the first copy in a
later cycle, so a write in the copy cycle waits for the next commit. That
commit then runs until it ends, and a step may only advance once it has
ended. In the cycle after the serving copy the active set must hold the
step's fields from the step table (or the correction that the header report
asked for in FRAME), unless software wrote one of the sequencer's registers
between the write and the copy. So a fault in which the sequencer and its
strobes agree but a step's fields miss their commit still fails.
``ACQ_DONE`` must be set exactly when DD's own commit ends. Within the
control proof's depth of 20 a sequencer write, the copy that serves it and
the check of its fields are reached, but a step that leaves after its own
commit is not, so that property is checked in simulation only.

The gradient queue proofs read the whole equalizer and cut the parts that
no flag or tag depends on: the filter lanes, the error and power modules,
the gradient engine's tap and sum modules, the taps, the centroid and the
guard. The DD delay line
is cut as well, so its DD bit is free and a DD gradient may be formed for
any returned error, which covers every eligibility the unit can compute.
Timing recovery numbers the blocks from 0 after reset, and carrier recovery
returns the error of a block that has entered, within ``LONG_DEPTH`` blocks
of it. An error that arrives after its landing block has entered is the
specified drop. The harness (``fd_eq_queue_formal``) follows one slot of
each queue, chosen by the solver, and its own lemmas (the newest block, the
slot of a waiting gradient and the blocks still to enter before its
landing) let the k-induction close at depth 24, so both proofs hold on
every trace and not only within a depth. The same properties run in
simulation in the equalizer's checker (second table), where every slot of
both queues is followed.
The commit path is proved in parts only (known issues).

==============  ================================================================
Proof           Simulation twins (bound checker)
==============  ================================================================
ctrl            The same checkers (``fd_ctrl_checker``, ``fd_apb_checker``,
                ``fd_ctrl_acq_checker``, ``fd_ctrl_acq_commit_checker``)
capture         ``fd_perfmon_checker``: ``a_ram_read_or_write``,
                ``a_ram_write_enabled``, ``a_read_when_idle``,
                ``a_refused_in_capture``, ``a_no_wait_in_capture``,
                ``a_data_read_decoded``, ``a_no_data_in_capture``,
                ``a_data_after_read``, ``a_read_returns``
repacker        ``fd_timing_checker``: ``a_repacker_lanes_in_order`` and
                ``a_repacker_removed_pair`` compare every lane and removed pair
                with the sample of its stream position, ``a_drop_flag``,
                ``a_repacker_overflow_is_drop``, ``a_centre_output``,
                ``a_occupancy_even``, ``a_occupancy_bound``
repacker_count  ``fd_timing_checker``: ``a_repacker_owed_legal``,
                ``a_repacker_owed_paid``, ``a_repacker_block_appended``,
                ``a_repacker_marker_once``, ``a_repacker_marker_soon``
demapper        ``fd_demapper_checker``: ``a_rank_skip``, ``a_rank_count``,
                ``a_pack_lanes_in_order`` (every non-blind lane against the
                symbol of its place), ``a_pack_no_overrun``,
                ``a_pack_buffer_short``, ``a_pack_word_on_block``,
                ``a_pack_word_when_full``, ``a_pack_flush_empties``,
                ``a_pack_partial_on_flush``, ``a_word_mask``
frame_mask      ``fd_demapper_checker``: ``a_header_or_pilot``
eq_short and    ``fd_equalizer_checker``: ``a_short_flag`` and ``a_long_flag``
eq_long         against a flag per slot kept from the writes and the reads of
                the specification's slot, ``a_short_lands``, ``a_long_lands``,
                ``a_short_in_time``, ``a_long_dropped_late``
==============  ================================================================

The CPU times below are user plus system time as ``make formal`` prints
them, measured one proof at a time on the shared eight-core development
machine while it was heavily loaded. Each proof runs on one core, so the
total is what the target adds to a CI run on one core.

==============  ==============  ============
Proof           Engine          CPU time (s)
==============  ==============  ============
ctrl            smtbmc, yices   42.7
capture         abc pdr         2.8
repacker        smtbmc, yices   76.4
repacker_count  smtbmc, yices   60.5
demapper        smtbmc, yices   82.0
frame_mask      smtbmc, yices   1.3
eq_short        smtbmc,         110.0
                bitwuzla
eq_long         smtbmc,         73.4
                bitwuzla
Total                           449.1
==============  ==============  ============

Deliberate test bugs
--------------------

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the
tree and runs the row's tests there, one after another, stopping after the
first that fails. A row is killed by a test that fails its own checks. A
build error or a wall-clock time-out is no kill. The runner passes
``+stop_on_fail`` to the copies' tests, and with it every testbench ends the
run at its first failed check, because one failed check already kills the
row. The bound checkers stop a run at their first failed assertion in any
case, and the cycle watchdog still ends a hang. Only the mutant runner
passes the plusarg, so the tests of ``make test`` count every failure.

A row's test column names tests of ``dv/tests.txt``. A name selects that
test and the tests named with one more word (``timing_16`` selects every
``timing_16_*`` case), but only on the testbench and size of the first of
them, so ``equalizer_16`` does not build ``tb_equalizer_lagged`` as well.
Each row runs against the smallest build that kills it, and every build it
uses is one that ``make test`` makes, so its objects are in the cache. M22,
a fault in the cubic Lagrange taps that the front end's deskew and the
Farrow interpolator share, runs against ``timing_16`` for that reason. The
rows of control, the front end, the frame synchronizer and the demapper
need the top level, at LANES = 16.

The copies compile through the object cache of the main build, so a copy
verilates its testbench again but compiles only the classes of its changed
module, and then links. The runner prints each copy's CPU time. Verilator
is most of it: a copy of the top level at LANES = 16 took 150 to 206 s
(the thirteen rows of control, the front end, the frame synchronizer and
the demapper, 2,385 s together, with the object cache of the main build,
on the loaded development machine), of which about 150 s is the Verilator
run. The rest is the cache lookups of its 461 objects, the compile of the
two files of the changed class, the link and the test up to its first
failed check (1 to 6 s, and 103 s for M12). The rows start in order of their expected cost, the top level
first, then the unit testbenches and the eqy proofs, so that the job pool
does not end on one long copy.

Gate-level tests
----------------

``make gates`` checks the synthesized netlist at LANES = 8. Yosys maps
each unit to the ASAP7 RVT cells with its hierarchy kept and the RAM
wrappers on the PDK's macros, then maps the slice's top level with the units
as black boxes, and the parts are joined into one netlist. The whole slice
in one Yosys run needs more memory than the machine can spare, so it is
split this way. The simulations use the PDK's cell models with their timing
blocks removed (they hold only zero delays and timing checks) and the
macros' behavioural models.

The first check runs in Icarus, where every flop starts at X as it would in
silicon. Each unit's netlist is driven with its inputs at their reset-time
values (0, which is what the neighbouring units present after reset) and
``rst_n`` held low for eight cycles. Over the 200 cycles after the release,
every control output must be 0 or 1 on every cycle: the valids, commits and
prepares between units, control's APB outputs and interrupt, the monitor's
read handshake, and ``fec_valid`` with the FEC word's marks
(``fec_lane_mask``, ``fec_frame_start``, ``fec_start_lane`` and
``fec_damaged``). Data outputs may hold X, and their count is reported.
The same check then runs on the whole slice netlist through its ports.

The second check builds ``tb_top`` in Verilator with the netlist in place
of the RTL and runs one top-level test (``top_end_to_end`` by default,
``GATES_TEST`` to change it) against the chained model. A stand-in module
gives the unit boundaries that the testbench compares their RTL types,
read from the same nets of the netlist. Verilator cannot read the PDK's UDP
tables, so the flops are replaced by models of the same function
(``dv/gates/asap7_flops.sv``). The tests that drive ports inside a unit
(``top_frontend``, ``top_freq``, ``top_framesync``, ``top_demapper`` and
``top_readbacks``) are left out of this build, because the netlist does not
keep those ports.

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
Frequency search                       the model's search alone on 1,024 random QPSK captures at
                                       12 dB across ±4 GHz, drawn as the frequency estimator's
                                       specification gives. Every result must lie within 2^22
                                       words of the offset and every coarse winner must be one of
                                       the two trials around it. The sweep takes about 10 s.
Accuracy through the whole slice       the required Es/N0 of the whole-chain case within 1.0 dB
                                       of the theory, for both cases above, with lock held and
                                       exact symbol accounting
Low-end dispersion corner              acquisition from reset at LANES = 128 with the dispersion
                                       at the low end of the scan range and seed 5, which once
                                       gave a wrong first search word. The first result must lie
                                       within 2^22 words of the offset and FRAME must end on lock
                                       within 786,432 symbols.
Acquisition sweep                      acquisition from reset at LANES = 128 with the default
                                       limits, QPSK at 12 dB, three seeds at each corner: offsets
                                       of ±3.99 GHz and 21 MHz, dispersion at both ends of the
                                       scan range, a polarization swap and 45°, half a symbol of
                                       DGD, ±100 ppm, and a loss of signal after lock, counted
                                       from the signal's return. FRAME must end on lock within
                                       three quarters of 2^20 symbols (786,432) on every seed, so
                                       that the spread between seeds stays inside the
                                       requirement, and ``ACQ_DONE`` must follow. Three runs of
                                       2^20 symbols of noise alone must give no frame lock and no
                                       FEC word.
=====================================  ==========================================================

The whole-chain case of ``make targets`` runs the C model of the whole
slice at LANES = 128 (``fd_targets --chain``) on the seeded channel of the
top-level tests: dispersion (``beta`` 62,500), a rotation of 0.4 and 0.3 rad
with a quarter symbol of DGD, lane skews of 0.1, −0.15 and 0.05 samples on
XQ, YI and YQ, 8-bit ADC quantization, 20 ppm of clock offset, a frequency
offset of 0.02 turns per symbol and the two lasers of the target. The
sequencer acquires from reset at the first SNR of the sweep, with the
target's format and carrier settings committed with its first step. We wait
64 frames (1,048,576 symbols) after ``ACQ_DONE`` for the equalizer to settle,
then step the SNR down from 2 dB above the theory's threshold in steps of
0.25 dB, wait 8 frames at each point and count 16 frames (at least 2·10^6
bits of 16QAM). The required Es/N0 at 2e-2 is interpolated as above, and the
95% interval of each point's count must stay within 5%. The settling trace
printed at the first SNR gives the equalizer's convergence time, the first
frame after which every mean over four frames stays within 10% of the mean
of the last quarter of the trace. At LANES = 128 the equalizer converges in
about 21 to 23 frames (344,064 to 376,832 symbols) after ``ACQ_DONE`` for
DP-64QAM at 2 dB above the threshold (whole-chain case of ``make targets``,
seed 1, and the same driver with a trace of 256 frames, on an earlier tree),
so the 64 frames of settling leave about three times that. The whole run of
``make targets`` on the current tree found 835,584 symbols (51 frames) for
DP-64QAM, after a sequencer timeout in its acquisition, and none for
DP-16QAM.

The report in ``build/targets/report.txt`` lists the settings that were run.
