Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
no part in it and worked concrete cases through it by reading and
arithmetic. Every fault they could show is listed here with its fix and the
test or run that covers it. A test named here is in ``dv/tests.txt`` and runs
in ``make test`` unless the entry says otherwise. The unit tests at
LANES = 8 (names with ``_8``) run in ``make test-all``, outside CI. Where no
test covers a case yet, the entry says so and the case is also in the known
issues.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - With ``clk`` at exactly the ADC block rate and a transmitter 100 ppm
       fast, the repacker has no idle cycle to insert its surplus block and
       overflows about three times in 2^22 symbols.
     - High
     - ``clk`` runs at least 150 ppm above the ADC block rate, the gearbox
       leaves ``adc_valid`` low on spare cycles, the SDC constrains 2.99 ns,
       and the centroid feedback is counted on timing recovery output blocks.
       Testing added that the idles must be spread evenly (one in every
       6,666 cycles), not only meet the rate.
     - ``timing_16`` and ``timing_8``: ±100 ppm over 2^20 symbols with evenly
       spread idles, no overflow and exact sample accounting.
       ``top_e2e_ppm_plus`` and ``top_e2e_ppm_minus`` (``make test-all``): the
       whole slice on the channel at +100 and −100 ppm with 200 ppm of idle
       cycles over 64 frames after lock, checked for no overflow, no lock loss
       and exact symbol accounting. ``make synth`` times the modules at 2.99 ns, with the
       run incomplete (known issues).
   * - DR-2
     - A two-block frame synchronizer window cannot hold a 64-symbol header
       that starts at lane 15 of a 16-lane block, so CI could never lock.
     - High
     - The window is ``FS_WINDOW_BLOCKS`` = ceil((LANES + 63)/LANES) blocks.
     - ``top_framesync`` and ``top_framesync_8``: lock at header lanes 0, 1,
       LANES − 1 and random lanes.
   * - DR-3
     - At LANES = 8 the block with frame indices 60 to 67 holds two pilot
       references (the last header group and the pilot at 64).
     - Medium
     - At most ``CPR_REFS_MAX`` = ceil(LANES/16) + 1 references per block.
     - ``carrier_8``: the frame start on every lane with S = 16.
   * - DR-4
     - ``make pnr`` cannot route the slice or the equalizer at LANES = 8
       (about 0.5 million cells for the equalizer).
     - High
     - Lay out unit by unit, and the lane-level modules of units past 40,000
       cells, each with registered boundaries.
     - Not covered yet. ``make pnr`` lists every unit whole or by its lane,
       sample and FFT stage modules, and the equalizer by its tap and sum
       modules (DR-16).
       Few of the runs have been through the flow (see the known issues).
   * - DR-5
     - One update delay for every equalizer mode makes CMA and RDE about
       twentyfold slower than their budget allows.
     - Medium
     - CMA and RDE use ``DELAY_EQ_SHORT``, decision-directed LMS uses
       ``DELAY_EQ_LONG``.
     - ``equalizer_16`` and ``equalizer_8``: the first tap update lands
       exactly at block 32 in CMA and RDE and at the long delay in DD,
       bit-exact with the model. Convergence within the acquisition budget is
       not measured (no sequencer yet).
   * - DR-6
     - The frame-lock budget has no room for a polarization swap found late
       in the header phase.
     - Medium
     - The frame-lock step gets K + 1 frames (65,536 symbols), and a commit
       while unlocked lands at the marker.
     - The sequencer's FRAME timeout resets to eight frames (131,072
       symbols). ``top_acq_swap`` (``make test-all``) acquires from reset with
       the polarizations swapped and locks inside 2^20 symbols, and the
       ``make targets`` acquisition sweep does the same at LANES = 128 with the
       C model. Neither places the first header at the worst phase on
       purpose. The commit landing while unlocked is covered by
       ``top_framesync``.
   * - DR-7
     - A soft reset leaves the per-lane configuration copies at defaults and
       the sequencer in tracking, so the slice never re-acquires.
     - High
     - While the soft reset is held every copy loads from the active
       registers, and its release runs an automatic commit of the active
       registers (restarting the sequencer once it exists).
     - ``top_resets``: the soft reset and ``rst_n`` in mid-traffic with an
       APB access in the first cycle after each, and a soft reset during a
       commit. The sequencer's hold and restart on a soft reset are checked
       by its bound checker and ``make formal`` (depth 40), but no simulation
       sets a soft reset while the sequencer runs, so re-acquisition after
       the release is not covered (known issues).
   * - DR-8
     - The singularity reload about the array centre can set the two outputs
       one symbol apart, so every Y pilot is misplaced.
     - High
     - Reflect about the X row's centroid, lock only when both headers fall
       on one symbol, and shift the Y row by whole symbols on command.
     - ``equalizer_16``: reload and Y-row shift against the model.
       ``top_framesync``: no lock with the Y header one or two symbols off.
       ``top_e2e_rotation_dgd``: the closed loop through acquisition, where
       software answers the reported lane distance with a Y-row shift, at
       eight rotations with one symbol of DGD. ``top_centre_late``: the
       shift meets the Y row at the last taps with the taps three symbols
       late, moves the X row instead, and the slice locks.
   * - DR-9
     - A commit timed from a downstream unit lands on an upstream block that
       depends on idle cycles.
     - High
     - The marker is placed on the next block the front end accepts and
       travels with the data.
     - ``top_commit``: marker placement under random idle patterns with
       every boundary compared with the model. Its seed 1 found an
       integrator wrap in timing recovery under strong gains, now fixed and
       also covered by ``timing_16_gains``.
       ``top_end_to_end``: every boundary bit-exact under random idles.
   * - DR-10
     - The carrier-to-equalizer early-result buffer would need about
       0.4 Mbit after a long input gap.
     - Medium
     - The error is rotated into the equalizer frame in carrier recovery, the
       gradient is formed on arrival from a delay line read by block number,
       and only the 60-tap gradients wait.
     - ``equalizer_16`` and ``equalizer_8``: DD mode with long and bursty
       idle gaps, bit-exact.
   * - DR-11
     - Cascaded ML stages and the slip check need more halo and look-ahead
       than first planned.
     - Medium
     - Halo (1 + stages)·N and a look-ahead in front, halo and back parts,
       sized in ``fd_pkg`` for the complete design. The first ML stage sums
       its window in the quadrant frame of the search offsets, so a quarter
       step turns the count with ML stages too.
     - ``carrier_16_dr11``: N = 15, two ML stages, S = 128, M = 2 at
       LANES = 16 with three quarter-turn steps near a block edge, bit-exact
       with the model, each step flagged once per polarization and no turned
       symbol outside its pilot interval. ``carrier_16_slip`` forces slips
       without ML stages and ``carrier_16_slip_ml`` with one and two. The
       checker asserts that every symbol's next reference has been checked
       when the back end reads its block. The complete pipeline needed more
       than planned, so ``LAT_CPR`` and the look-ahead grew (known
       issues). One seed at LANES = 8 misses a flag (known issues).
   * - DR-12
     - A repacker overflow sends frames with misplaced pilot masks out as
       valid.
     - Medium
     - A drop flag in the sideband advances the frame index by LANES and the
       demapper marks the damaged frame.
     - ``timing_16``: forced overflow, drop flag and marker move.
       ``top_framesync``: drop flag keeps lock and advances the index.
       ``top_demapper``: damaged marks. ``top_e2e_overflow``: the same at the
       top level on the channel: the overflow, its interrupt and the damaged
       frame are seen and the clean frames after it meet their bit error
       bound.
   * - DR-13
     - A gradient engine shared by cycle adapts blocks twice at the RDE to DD
       change and hands idle-cycle slots to CMA-era blocks with an unlocked
       carrier's DD error. Which DD blocks survive a change out of DD depends
       on where the idle cycles fell.
     - High
     - One engine, with eligibility by the block's own mode tag (short path
       CMA or RDE only, long path DD only). On leaving DD at block m every DD
       gradient that would land at m or later is discarded, so the discarded
       set is fixed in block numbers.
     - ``equalizer_16``: a tour through every mode change in both directions
       with half the cycles idle and long gaps, bit-exact with the model, and
       the checker's one-engine-per-cycle and one-step-per-block assertions
       in every equalizer run.
   * - DR-14
     - A blind frequency error reaches the tracking integrator before the
       search has landed, so the integrator holds the offset when the search
       returns it and the NCO runs at twice the offset.
     - Medium
     - The dispersion scan step writes ``FOE_CONTROL.TRACK_ENABLE`` clear, so
       every pass after a restart holds the integrator at zero and ignores the
       error, and the pilot step sets it after the search result has landed
       and the frame synchronizer has locked.
     - ``top_acq_blind_high`` and ``top_acq_blind_low`` (``make test-all``):
       blind acquisition from reset near both ends of the offset range, the
       word within one fine step of the offset. ``top_blind_drift``: blind
       mode with a frequency drift after lock.
   * - DR-15
     - The monitor's SNR from grouped header references reads 5.2 dB high at
       S = 128 and 1.5 dB high at S = 16 at LANES = 16 on the same channel.
     - Medium
     - The monitor takes the pilot flag and known bits of every single
       symbol from carrier recovery with each output block, never the grouped
       or averaged references, and measures the corrected symbol against
       them.
     - ``top_perfmon_snr_16`` and ``top_perfmon_snr_128``: the SNR from the
       monitor's registers against the channel's at 12 dB, within the bound of
       the monitor section (Signal-to-noise ratio), which a reading 1.5 dB
       high fails. At seed 1 they read 11.29 and 11.34 dB (X and Y) over
       4,136 pilots at S = 16, and 11.08 and 11.25 dB over 2,310 pilots at
       S = 128, inside 10.65 to 12.33 dB and 10.52 to 12.43 dB.
   * - DR-16
     - The layout estimate of the equalizer counted the filters only.
     - Low
     - 960 complex multiplies at LANES = 8 with one gradient engine, split by
       tap for layout.
     - Not covered yet. The filter lane and the gradient engine are split by
       tap. At LANES = 8 (``scripts/pnr_cells.sh``) a filter tap
       (``fd_eq_lane_tap``) has 19,437 cells, a lane's adder trees
       (``fd_eq_lane_sum``) 17,359, a gradient tap of one lane
       (``fd_eq_gradient_tap``) 8,365 and a tap's lane sums
       (``fd_eq_gradient_sum``) 6,179. The ``make pnr`` runs for them are
       ``fd_equalizer:fd_eq_lane_tap``, ``fd_equalizer:fd_eq_lane_sum``,
       ``fd_equalizer:fd_eq_gradient_tap`` and
       ``fd_equalizer:fd_eq_gradient_sum``. None of them has been laid out
       yet (known issues).
   * - SR-1
     - The summed clock tone X·X* + Y·Y* vanishes at half a symbol of DGD at
       any rotation, so timing cannot lock and a drifting DGD flips the loop
       by half a symbol.
     - High
     - The compensator delivers the four products XX, XY, YX and YY, and
       timing recovery uses the phase of the determinant XX·YY − XY·YX,
       halved and unwrapped.
     - ``timing_16_dgd`` and ``timing_8_dgd``: tone sums of half a symbol of
       DGD at rotations 0°, 30°, 45° and a random one, where XX + YY is
       near zero. Bit-exact with the model, and the loop settles to the
       injected phase modulo half a symbol within 1e-3 symbol.
   * - SR-2
     - The singularity guard measures the cross-correlation at lag 0 only, so
       both outputs carrying one polarization a symbol apart are never
       caught.
     - High
     - The guard takes the largest normalized cross-correlation over every
       whole-symbol lag from −7 to 7. Control and the equalizer reload the Y
       row on a same-header report, which the frame synchronizer raises when
       one header reference pairs on both outputs of an unlocked block.
     - The lag search is compared bit for bit with the model in
       ``equalizer_16``. ``top_e2e_reload`` builds the lagged state at the
       ADC with the guard off and shows the same-header report, control's
       reload commit and the outputs separating at the top level. The report
       itself is compared
       with the model in ``top_framesync``. ``top_e2e_rotation`` (``make
       test-all``) and ``top_e2e_rotation_dgd`` sweep eight rotations through CMA with the
       guard on, and ``equalizer_16_lagged`` and ``equalizer_8_lagged``
       provoke the lagged case and show the guard separate the outputs.
   * - SR-3
     - A dispersion commit reaches the compensator before its idle bank is
       filled (128 cycles at LANES = 128, only 16 at LANES = 16, so CI would
       miss it).
     - High
     - Control starts the fill at the commit and places the marker only after
       the compensator reports the bank ready.
     - ``cdc_16``: its checker asserts that no marked block arrives during a
       fill. ``make formal``: the control checker's prepare-before-mark
       property, depth 40 (outside CI). ``top_commit``: exactly one marker per commit, and the compensator checker in every run.
   * - SR-4
     - Commit busy clears when the marker leaves the demapper, so a second
       commit can overwrite a copy that old-epoch symbols in carrier recovery
       still use.
     - High
     - Busy holds until the first block using the new copy on lane 0 has
       passed the demapper's LLR stage.
     - ``top_demapper``: ``commit_done`` timing against the model. ``top_commit``: the marked block has left carrier recovery before
       busy clears.
   * - SR-5
     - A soft reset or a repacker drop destroys the marker and leaves COMMIT
       busy for ever.
     - High
     - A soft reset ends the commit (active keeps the copied values, busy
       clears), and a dropped marked block passes its marker to the next
       output block.
     - ``timing_16``: marker moved past a dropped block. ``top_resets``: a soft reset during a commit clears busy and the next
       commit completes. A dropped marked block is not provoked at the top
       level yet.
