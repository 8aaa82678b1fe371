# Fulton-DSP

Fulton-DSP is a dual-polarization coherent receiver DSP slice in
SystemVerilog. It takes four 8-bit ADC tributaries at two samples per
symbol, one block of 2·LANES samples per tributary per clock, and delivers
max-log soft bits for DP-QPSK, DP-16QAM and DP-64QAM to an external FEC
decoder, one word of LANES symbols per polarization per clock at most, with
no back-pressure anywhere. The product runs LANES = 128 at 333.3 MHz
(42.67 GBd). The same RTL builds at LANES = 16 for simulation and 8 for
layout. Control is one APB4 port with a level interrupt.

```
 adc_* (4 x 2L x 8 b, adc_valid)
   |
  fd_frontend    deskew, DC removal, gain, Gram-Schmidt
   |
  fd_cdc         overlap-save FFT, H(k), IFFT ------- tone sums -----+
   |                                                                 |
  fd_timing      Farrow interpolator, repacker <---------------------+
   |                                           <--- tap centroid ---------+
  fd_equalizer   2x2 butterfly, 15 T/2 taps    <--- decision error -----------+
   |                                                                      |   |
  fd_freq        NCO derotation, frequency search <--- pilot freq error ------+
   |                                                                      |   |
  fd_framesync   header correlator, flywheel, lane sideband               |   |
   |                                                                      |   |
  fd_carrier     pilot stage, phase search, ML stages, slips -------------+---+
   |
  fd_demapper    LLRs, header and pilot removal, packing ---> fec_* (valid-masked)

  fd_ctrl        APB4 registers, shadow commit, acquisition sequencer, interrupts,
                 loss of signal, soft reset
```

## Features

Every unit runs at its final microarchitecture, one block per clock with no
stall:

- Front end: per-tributary deskew of 0 to 4 samples (integer and 1/64
  fraction, cubic Lagrange), DC removal, gain normalization and Gram-Schmidt
  orthogonalization as block-rate loops, block power for loss of signal.
- Dispersion compensator: overlap-save with an unrolled 4·LANES-point FFT
  and IFFT per polarization per clock, two coefficient banks filled by a
  quadratic phase recursion, hitless bank swap at a marked block, the
  four clock tone sums XX, XY, YX and YY of the compensated spectrum, and a
  dispersion scan that scores coarse then fine candidates from one
  accumulation of band-edge products by the determinant of the tone
  matrix, applied by a commit of its own.
- Timing recovery: clock phase from the determinant of the tone matrix,
  averaged over about 128 symbols and taken modulo half a symbol, so it
  holds at any DGD and rotation, a gear-shifted second-order loop with gains
  scaled by the block size, a cubic Farrow interpolator and a repacker
  that skips, inserts and, on overflow, drops a whole block with a flag.
  Tap centering moves the accumulator and the stream by whole symbols
  together with the equalizer's taps (off at reset, see the known issues).
- Equalizer: 2x2 butterfly with 15 T/2 taps, CMA and RDE at a short update
  delay and decision-directed LMS at a long one through a RAM delay line and
  gradient queue, freeze, tap init, row exchange, Y-row shift, a singularity
  guard over lags −7 to 7, a Y-row reload on command or on a same-header
  report, the tap centroid of both rows for timing recovery, and a move of
  every tap by one symbol, with the window realigned, on a centering step.
- Frequency offset estimator: 32-bit NCO with LANES phases per clock,
  derotation, a pilot-difference tracking integrator, a saturating frequency
  word, and a captured-block minimum-distance search over ±4 GHz, coarse
  then fine with 4 and 32 test angles, that loads the NCO on a named block
  and whose result control copies into the base register.
- Frame synchronizer: header correlation at every lane offset on both
  polarizations, K-hit lock and M-miss unlock, swap, lane distance and
  quadrant reports, a same-header report, and the per-lane frame index and
  configuration epoch.
- Carrier recovery: pilot and header references averaged over 2M + 1
  references and interpolated to every symbol, then a blind phase search
  with 8 or 16 test angles inside ±π/4 over a rectangular or triangular
  window of 2N + 1 symbols (N up to 15, with a halo across blocks), zero to
  two ML stages summed in the quadrant frame of the search, quarter-turn
  unwrapping, and cycle slips detected and corrected against the next
  pilot. In blind mode the test angles cover the whole quarter turn, the
  quadrant count runs across blocks and each header re-anchors it. The
  decision and frequency errors go back at their fixed delays.
- Demapper: max-log LLRs for Gray-mapped QPSK, 16QAM and 64QAM scaled by a
  pilot noise estimate, differential decoding of the quadrant bits along the
  output stream in blind mode, header and pilot removal, compaction and packing
  into full FEC words with frame-start, flush and damaged-frame marks.
- Control: APB4 registers with shadow and active copies, commits that land on
  a named block, interrupts, loss of signal and the datapath soft reset.
- Acquisition sequencer: from reset or loss of signal it steps through
  signal detect, dispersion scan, timing, CMA, frequency search, frame lock
  with row exchange and Y-row shift corrections, pilot carrier lock, RDE and
  decision-directed LMS, each step's fields landing through the commit path,
  with a timeout or dwell per step, restart counts and interrupts. Software
  can hold it and step acquisition itself.
- Performance monitor: per polarization, the signal and error energy of
  the pilots, pilot decision errors and slips in saturating counters that
  one write snapshots together with the frequency word, the tracking
  integrator and the active and scanned dispersion, and a capture buffer
  of 4,096 corrected symbols per polarization in a single-port RAM,
  started at once, at a frame start or on a slip, and read over APB.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, with `.f` file lists (`fd_slice.f` is the whole slice) and bound checkers in `rtl/checkers/` |
| `sw/fd_regs.h` | C register header |
| `dv/model/` | C reference model, one block function per unit, called over DPI |
| `dv/tb/` | unit testbenches of the hardest units and the top-level testbench, `dv/tests.txt` lists every test |
| `dv/targets/` | the accuracy and slip target sweep: C driver, NumPy and SciPy floating-point model and theory curves |
| `dv/mutants.tsv`, `dv/mutant_waivers.tsv` | deliberate test bugs and the test that must catch each, and the waived survivors with their reasons |
| `dv/coverage_waivers.txt` | the lines left out of the coverage figures, with their reasons |
| `dv/formal/` | SymbiYosys proofs and their harnesses, and the eqy proofs of equivalent test bugs |
| `doc/` | interface and datapath specifications, design review, known issues |
| `syn/` | elaboration check, synthesis and timing scripts, OpenROAD flow configuration and SDC |
| `scripts/` | the trig table generator, test runner, coverage report, mutant runner and synthesis driver |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy,
Verible, ccache, gcc and Python 3. The test command is:

```
make test
```

It builds the C model, builds each testbench once per size with Verilator,
runs the tests of `dv/tests.txt` in parallel and ends with a line
`N passed, N failed`. Tests listed as `known` run and are reported but do
not fail the target. `make test` leaves out the unit testbenches at
LANES = 8 and the long top-level runs that the test plan lists, to keep CI
inside its time on two cores, and `make test-all` runs every test. The test
builds carry Verilator's line and user coverage of the RTL, and
`make coverage` tabulates it per unit together with the cover points of the
bound checkers. `make lint` runs Verilator `-Wall` and slang at LANES = 128
and 8, the shipped sizes (`lint-16` is there too). `make elab` runs the
Yosys elaboration check at LANES = 16, 8 and 128, CI at 8. `make formal`
runs the SymbiYosys proofs and `make mutants` the deliberate test bugs of
the units whose tests pass, each test of a fault stopping the fault's run at
its first failure. `.ci/run` installs what it needs and runs lint, test,
elab, coverage, formal and mutants. Outside CI, `make targets` runs the
accuracy, slip and acquisition sweeps (it needs NumPy and SciPy),
`make synth` synthesizes and times the slice and `make pnr` lays out units
at LANES = 8.

## Synthesis

`make synth` synthesizes the slice at LANES = 128 for ASAP7 and times it at
2.99 ns at the slow corner. The flattened slice does not fit in memory, so
every distinct module, once per parameter set, is synthesized on its own
with Yosys (`read_slang`) and its `fd_` children left as black boxes, then
mapped to the RVT cells of the SS library. OpenROAD buffers the high-fanout
nets by gain, because there is no placement yet, and reports setup slack.
The clock has 30 ps of uncertainty. Every input and output port gets a
delay of a fifth of the period (598 ps), as in the layout constraints, and
so does every pin of a black-box child, since unit and lane boundaries are
registered. `rst_n` is a false path. RAM wrappers over 4,096 bits are built
from the PDK's register-file and single-port macros, and the macros' liberty
timing is used.

The report (`build/synth/report.md`) has one row per synthesized module with
its instances in the slice, cells, area, worst setup slack and the worst
path's start and end. The totals are instance-weighted: each module's own
cells and area, children excluded, are multiplied by its number of instances
in the slice and summed over all modules, so every cell of the slice is
counted once. The FFT butterflies have 516 parameter sets, one per twiddle
constant. The 24 sets with the most instances are synthesized, and 8 samples
of the rest each stand for an equal share of them, so the butterflies' part
of the total is an estimate. The target fails when a module has no timed
result or misses the clock. The timing is taken before placement, with no
wire parasitics or clock skew, so it is optimistic by the wire delay.
Gain buffering is given ten minutes per module. A module that needs longer
is timed unbuffered and marked so in the table, and its slack is then
pessimistic, because every load of a high-fanout net sits on one driver.
Ports of the timing netlist that reach no cell, such as a bus passed from
one child to the next, are dropped, since they hold no logic. Flops named
`*_replica_q` are copies made to split a fanout (the demapper's valids), and
the flow keeps them apart instead of merging them. A module that cannot be
read has no result, and neither has anything below it. `SYNTH_JOBS` and
`SYNTH_FLAGS` (for example `--memory 2.8 --big-memory 5.5 --resume`) set the
parallel runs, their memory limits and a restart that keeps finished
modules.

## Measured results

Each figure names the target that measured it and the tree it was taken
on. The accuracy figures are taken at LANES = 128 with the C model, which
is bit-exact with the RTL at the sizes simulated (LANES = 16 and 8). Rows
marked "earlier tree" were not run again on this landing's RTL.

| Check | Target | Result |
|---|---|---|
| Verilator `-Wall` and slang, whole slice with checkers | `make lint` (`lint-128` and `lint-8` in CI) | clean at LANES = 128 and 8 (Verilator and slang) and at 16 (slang) on this landing's merged tree |
| Yosys elaboration (latches, loops, undriven, multiple drivers) | `make elab` (`elab-8` in CI) | clean for the whole slice at LANES = 8 on this landing's merged tree; at 16 on the earlier tree, and at 128 each unit is read on its own outside CI |
| Unit and top-level tests, bit-exact against the C model on every unit boundary | `make test` | on this landing's merged tree every unit test at LANES = 16 passes (23, `centering_16` and `centering_16_2` with tap centering's new rule, and `centering_8` and `timing_8_centroid` of `make test-all` too) and 44 of the 47 top-level tests that ran pass; the three failures are handled as the known issues say (`top_e2e_64qam` is back on CMA straight to DD, `top_acq_write_copy` and `top_centre_reset` are known failures) |
| DP-16QAM at 16 dB through CMA, RDE and DD on the seeded channel at LANES = 16, against the AWGN theory at 1 dB less SNR | `make test` (`top_e2e_16qam`) | 3.62e-3 and 3.57e-3 against 4.5e-3, exact accounting, lock held |
| DP-64QAM at 22 dB on the same channel | `make test` (`top_e2e_64qam`, CMA to DD) and `make test-all` (`top_e2e_64qam_rde`) | through RDE 4.22e-3 and 4.16e-3 against 4.185e-3, a known failure; from CMA straight to DD 3.94e-3 and 3.92e-3, exact accounting, lock held |
| Tap centering through the slice from taps three symbols early, 12 dB, one symbol of DGD, 20 ppm | `make test` (`top_centre_early`) | three steps, lock held, exact accounting, bit error bound met |
| Frequency search, 1,024 random captures of QPSK at 12 dB across ±4 GHz | `fd_targets --search` (the sweep of `make targets`, driver run on its own) | every result within the pull-in range of 2^22: worst 2.38 fine steps (10.7 MHz), worst coarse 0.655 steps, no wrong coarse trial. The search lands after 601 blocks at LANES = 128, 76,928 symbols with its capture, against 4,337 blocks before |
| Acquisition from reset through the slice at LANES = 16, nominal channel | `make test` (`top_acq`) | every step lands on a marked block and every sequencer commit starts and ends on the model's cycle, lock and exact accounting, 186 s of simulation against 326 s before the search was widened |
| Lock from reset within 2^20 symbols at the channel corners, and no lock on noise alone | `make targets` (acquisition cases) | not run on this tree; the earlier tree failed at the low end of the dispersion scan range, where the first search returns a wrong word, and the cause lies ahead of the search (known issues) |
| DP-64QAM, two 100 kHz lasers, required SNR at BER 2e-2 (S = 32, M = 1, N = 15, two ML stages) | `make targets` (earlier tree) | 18.69 dB: 0.27 dB above AWGN theory (18.43 dB, target 1.0 dB) and 0.06 dB above the floating-point model (18.64 dB, target 0.3 dB) |
| DP-16QAM, linewidth-symbol-time product 1e-4 (S = 32, M = 1, N = 10, one ML stage) | `make targets` (earlier tree) | 13.13 dB: 0.42 dB above theory (12.71 dB) and 0.05 dB above the floating-point model (13.08 dB) |
| Slips over 2^22 symbols of DP-64QAM at 1 dB above the threshold | `make targets` (slip point, driver run on its own, earlier carrier rule) | 9 quarter-turn corrections, each at its next pilot, and no quarter-turned run in the output; under the present rule each is reported as a slip; not repeated since |
| DP-64QAM blind-mode differential-coding factor (target 1.43 ± 15%) | `make targets` (earlier tree) | 1.53 (±0.5% at 95%); `top_blind` (`make test`, LANES = 16, 21 dB) measured 1.54 (±2.1%) on the earlier tree |
| Short accuracy measurement at LANES = 16, DP-64QAM and DP-16QAM at 1 dB above the threshold | `make test` (`carrier_16_targets`) | passes on this tree (bit error ratio below 2e-2, no quarter-turned run) |
| Line and branch coverage of the RTL and the test plan's cover points over `make test` | `make coverage` | on this landing's merged tree, 98.6% of lines and 98.7% of branches in total, every unit at 95.8% or more; 3 of 55 cover points are not reached by the runs made and are listed (known issues) |
| SymbiYosys proofs at LANES = 8: control and sequencer checkers (depth 20), capture RAM (unbounded), repacker samples and accounting, demapper packing and frame mask (bounded, test plan) | `make formal` | all six pass on this landing's merged tree, about 270 s of CPU time in total on one core |
| Deliberate test bugs (one-line faults applied to copies, never to the product) | `make mutants` | 31 rows on this landing's merged tree: 26 killed by their test (each stopping at its first failing test), 4 proved equivalent with eqy, and M39, drawn this landing, survived `top_search_8` and is waived with its reason in `dv/mutant_waivers.tsv` (known issues) |
| Synthesis and setup timing at LANES = 128, ASAP7 slow corner, 2.99 ns, before placement | `make synth` (earlier tree) | fails: 196 of 215 module runs timed in one run, 195 with positive slack; one adder tree timed unbuffered at −9,057 ps and 19 runs without a result (known issues) |
| Layout of `fd_ctrl` at LANES = 8, ASAP7, 2.99 ns, slow and fast corners | `make pnr` (earlier tree) | 7,177 cells, every net routed, 0 router DRC violations, setup slack +833 ps, hold slack +3 ps |

The layout figure comes from the flow settings of `make pnr` run by hand on
the control unit before the target was written. The other units are past
40,000 cells at LANES = 8, so they have not been laid out.

`.ci/run` runs lint, elaboration, the tests and the proofs under one job
pool that it sizes from `nproc` and the free memory, so the testbenches
build while lint at LANES = 128 (about 7 GB on its own) runs, then the
coverage report and the deliberate test bugs. The test runner builds and
runs the top level before the unit testbenches, because the top-level build
and the acquisition runs are the longest chain. Verilator's objects are
cached with ccache in the build folder under one fixed locale, so every
mutant copy compiles only the files its fault changes. A fault's tests run
one after another and stop at the first failure, and its copy builds a
second testbench only when the tests before it passed.

Most of the CPU time goes to gcc. The test builds carry line coverage of
the RTL, which adds about 13% of C++ (`tb_top` at LANES = 16: 332 MB
against 294 MB), after the generated sine table, which held about 60% of
the coverage points, was left out of the instrumented builds with its
reason in `dv/coverage_waivers.txt`. Leaving the LANES = 16 lint and
elaboration to `make lint` and `make elab` saves about 1,000 s of CPU time,
and the widened frequency search cuts `top_acq` from 326 s to 186 s. The
whole of `.ci/run` has not been timed on two cores on this landing: a run
pinned to two cores while the rest of the machine was loaded by other
builds compiled at about 6 s of CPU time per MB of C++, twice the rate of
an idle machine, and was stopped after 67 minutes, still compiling. The
known issues give the estimate.

The open items, missed targets and features not yet built are listed in
`doc/known_issues.rst`.
