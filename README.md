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
  report, the midpoint of the two rows' main lobes for timing recovery, and a move of
  every tap by one symbol, with the window realigned, on a centering step.
- Frequency offset estimator: 32-bit NCO with LANES phases per clock,
  derotation, a pilot-difference tracking integrator, a saturating frequency
  word, and a captured-block minimum-distance search over ±4 GHz, coarse
  then fine with 4 and 32 test angles, on the grid of the frame's format
  (for 16QAM and 64QAM scaled by the capture's mean magnitude), that loads
  the NCO on a named block and whose result control copies into the base
  register.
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
  pilot, reported as a slip when the pilot phase turned by an eighth of a
  turn over the averaging span. In blind mode the test angles cover the whole quarter turn, the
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
  with a timeout or dwell per step, restart counts and interrupts. A scan
  or search start abandons one still running from before a restart, and
  SCAN and SEARCH end only on the result of their own run. A step's timeout
  counts no block in which it waits for a commit of its own, so commits that
  wait for a frame start in lock never use it up. Software can hold it and
  step acquisition itself.
- Performance monitor: per polarization, the signal and error energy of
  the pilots, measured against the pilot flags and known bits that carrier
  recovery hands over with each symbol, pilot decision errors and slips in saturating counters that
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
| `dv/mutants.tsv`, `dv/mutant_waivers.tsv` | deliberate test bugs and the test that must catch each, and the waived survivors with their reasons (none at present) |
| `dv/gates/` | the gate-level reset testbench, the slice wrapper that puts the netlist in the top-level testbench, and flop models for Verilator |
| `dv/coverage_waivers.txt` | the lines left out of the coverage figures, with their reasons |
| `dv/formal/` | SymbiYosys proofs and their harnesses, and the eqy proofs of equivalent test bugs |
| `doc/` | interface and datapath specifications, design review, known issues |
| `syn/` | elaboration check, synthesis and timing scripts, OpenROAD flow configuration and SDC |
| `scripts/` | the trig table generator, test runner, coverage report, mutant runner, synthesis driver, layout run and report, and the gate-level flow |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy,
Verible, ccache, gcc and Python 3. The test command is:

```
make test
```

It builds the C model, builds each testbench once per size with Verilator,
runs the tests of `dv/tests.txt` in parallel and ends with a line
`N passed, N failed`. Tests listed as `known` run and are reported but do
not fail the target. `make test` simulates at LANES = 16 only and leaves
out the long top-level runs that the test plan lists, to keep CI inside its
time on two cores, and `make test-all` runs every test, those at LANES = 8
among them. The test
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
`make synth` synthesizes and times the slice, `make pnr` lays out units
and lane-level modules at LANES = 8 (`PNR_RUNS`, a unit under 40,000 cells
whole and a larger one module by module, `PNR_JOBS` runs at once on
`PNR_CORES` cores each) and tabulates them with
`scripts/pnr_report.py`, and `make gates` synthesizes the units at
LANES = 8 and starts each netlist from X in Icarus.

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
registered. Each child input pin also gets its own output port behind a
buffer, loaded with the capacitance that the child's own cells put on it,
so a valid that drives many lane modules shows its fanout after buffering.
A parent is timed after its children. `rst_n` and the children's reset pins
are false paths here, because the reset nets are unbuffered until placement,
and the layout runs time the reset release. RAM wrappers over 4,096 bits are built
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
A net with no cell, such as a valid passed from one child to the next or
from a port to a child, is timed from an input port of its own through the
pin buffer to the pin's load. Its path is the same on every bit but for
the load, so the 64 most loaded such pins of a module are timed, and a
module that only connects its children (the FFT's stage chain, the
frequency estimator) still has a timed result. Flops named
`*_replica_q` are copies made to split a fanout (the valids of the demapper,
the front end, the Farrow interpolator, carrier recovery's lanes, front and
window, and the equalizer's filter and guard lanes), and
the flow keeps them apart instead of merging them. A module that cannot be
read has no result, and neither has anything below it. `SYNTH_JOBS` (3) and
`SYNTH_FLAGS` (for example `--memory 4 --big-memory 8 --resume`) set the
parallel runs, their memory limits (by default 5 GB each, 10 GB for a
module run again alone and 8 GB to read the slice) and a restart that keeps
finished modules whose sources, the sources below them and the timing
scripts are unchanged. `SYNTH_RERUNS` names further run folders, whose rows replace the
first run's and are marked with their run in the table.

`make pnr` times each layout run after extraction at the slow and fast
corners (WC and BC) with the clock, uncertainty and maximum port delays of
`make synth`. Both sides of a unit boundary share one hold budget of 150
ps. Every input has a minimum delay of 150 ps and every output one of −150
ps, so the run that drives a boundary guarantees what the run that receives
it assumes. The 30 ps of uncertainty count on both sides, so a driver is
held to 180 ps. A BUFx2 drives every input and every output carries 2 fF, about four buffer
inputs. `rst_n` is the output of a flop of the slice's reset synchronizer,
so it has the delays of the other inputs, the flow buffers the reset nets
like any other high-fanout net, and recovery and removal are checked at
both corners. The one untimed reset path, from the chip pin to the
synchronizers, lies in `fd_slice`, which no run lays out. The flow repairs
hold on global-route parasitics and has no repair after detailed routing,
so it repairs with 40 ps to spare. The hold budget puts hold buffers on
most boundary paths of a module with a deep clock tree, and about four on
every output of a module whose flops drive its ports, so each repair call
may add as many buffers as the module has instances and is called again
while it stops on that cap, and the configuration copy starts at 10%
utilization to make room for them. The table (`build/pnr/report.md`) has
one row per run with its cells, area, utilization, setup, hold, recovery
and removal slack at each corner, unrouted nets and router DRC violations,
and lists the worst path of every missed check below. A module without an
asynchronous reset shows none for recovery and removal. Each run starts
from an empty run folder, and the target fails on a flow that stops, a
missing report or figure, an unrouted net, a DRC violation or a negative
slack.

The performance monitor has a floorplan of its own, set for its design
name in `syn/config.mk`, because the 24 macros of its capture RAM take two
thirds of its area. On the flow's default floorplan the macro placer
spread them along the edges and the clock pin landed near a corner. The
macro tree then averaged 285 µm of wire from its root to each macro, and
the clock tree synthesis balanced the register tree to it with a delay
buffer of 93 ps at BC, so the clock reached the flops that take the inputs
250 to 275 ps after the edge at BC and 365 to 395 ps at WC (estimated on
placement parasitics). Most input paths then needed 100 to 240 ps of hold
buffers, more than 12,000 in all, and detailed placement could not place
them. The die is now 130 by 158 µm. The macros sit in six clusters at the
top, each holding the four banks of one RAM column and mirrored so that
their clock pins meet at its centre and their signal pins face the channel
between its columns (`syn/fd_perfmon_macros.tcl`). The standard cells fill
the 58 µm below them, with the pins on the bottom edge and the lower sides
and the clock pin in the middle of the bottom edge
(`syn/fd_perfmon_pins.tcl`). The register tree takes leaf clusters of up
to 50 sinks within 80 µm, which saves it a level, and places its buffers
at least 100 µm apart. The latency at the input flops falls to 140 to 180
ps at BC and 220 to 260 ps at WC on the same estimate (105 to 130 ps and
185 to 210 ps after extraction), and the repair leaves 3,923 hold buffers.
Every other run keeps the flow's floorplan and clock tree settings.

## Measured results

Each figure names the target that measured it. The accuracy figures are
taken at LANES = 128 with the C model, which is bit-exact with the RTL at
the sizes simulated (LANES = 16 and 8). Rows marked "earlier tree" were not
run again on this tree's RTL.

| Check | Target | Result |
|---|---|---|
| Verilator `-Wall` and slang, whole slice with checkers | `make lint` (`lint-128` and `lint-8` in CI) | clean at LANES = 128 and 8 |
| Yosys elaboration (latches, loops, undriven, multiple drivers) | `make elab` (`elab-8` in CI) | clean for the whole slice at LANES = 8; at 128 each unit is read on its own outside CI |
| Unit and top-level tests, bit-exact against the C model on every unit boundary | `make test` | 66 tests, all passed in the two-core `.ci/run` of this tree |
| Rows of `make test-all` | `make test-all`, run in parts with `scripts/run_tests.sh` | on this tree before the control change: all 41 unit-testbench rows and 12 top-level rows at LANES = 8 and the 38 rows at 16 outside `make test` other than the acquisition ones pass, but for `cdc_8_scan` and `top_reconfig`, which fail as the known issues say (`top_reconfig` on 10 bit errors in its 64QAM stretch with N = 3, a configuration that errs on its own). With the control change, on its RTL before the one-line edit that returns `CDC_STATUS` to 0 after `rst_n`: the 44 acquisition, soft reset, readback, monitor and capture rows at 16 and 8 pass, the three loss-of-signal tests in lock among them |
| Hitless reconfiguration, one commit of each kind at 36 dB with the lasers of the 64QAM target, every bit error outside the guards a hit | `make test` (`top_reconfig_short`) | no hit: 15 bit errors, all inside the guards of the blind-bit and slip commits; every boundary bit-exact; hitless dispersion step 5% stated and stepped both ways |
| DP-16QAM at 16 dB through CMA, RDE and DD on the seeded channel at LANES = 16, against the AWGN theory at 1 dB less SNR | `make test` (`top_e2e_16qam`) | 3.62e-3 and 3.48e-3 against 4.5e-3, exact accounting, lock held |
| DP-64QAM at 22 dB on the same channel, DD step shift 11 | `make test` (`top_e2e_64qam`) and `make test-all` (`top_e2e_64qam_rde`) | through RDE 4.10e-3 and 4.01e-3, from CMA straight to DD 4.05e-3 and 4.00e-3, against 4.185e-3 |
| Tap centering through the slice, 12 dB, one symbol of DGD, 20 ppm | `make test` (`top_centre_early`) and `make test-all` (`top_centre_reset`, `top_centre_late`) | from taps three symbols early three steps (offset −79, −47, −15, 17); from taps three symbols late two steps (offset 95, 78, ends at 14); from reset with centering on no step, offset 16 throughout; lock held, exact accounting, bound met |
| Monitor SNR from the snapshot against the channel's, QPSK at 12 dB, LANES = 16 | `make test` (`top_perfmon_snr_16`, `top_perfmon_snr_128`) | S = 16: 11.29 and 11.34 dB over 4,136 pilots (bound 10.65 to 12.33 dB); S = 128: 11.08 and 11.25 dB over 2,310 pilots (bound 10.52 to 12.43 dB); every snapshot register equal to the model |
| Frequency search, 1,024 random captures of QPSK at 12 dB across ±4 GHz | `make targets` (search sweep, run with the driver alone) | every result within the pull-in range of 2^22: worst 2.38 fine steps (10.7 MHz), no wrong coarse trial; the search lands after 601 blocks at LANES = 128, 76,928 symbols with its capture |
| Frequency search on 16QAM at 13.7 dB and 64QAM at 19.4 dB, 1,024 captures at gains 0.85, 1.0 and 1.15 | `make targets` (search sweep, run with the driver alone) | fails the sweep's rule: 6 to 8 and 42 to 45 captures outside the pull-in range, against 358 and 548 with the QPSK grid (known issues) |
| 64QAM acquisition from reset on the whole-chain channel, seeds 1 to 5, C model at LANES = 128 | `make targets` (whole-chain case, acquisition part, run with the driver alone) | every seed leaves FRAME on lock at the first try, by 588,800 symbols, and reaches `ACQ_DONE` by 720,896; with the QPSK grid seeds 1 and 3 timed out and needed 1.32 million symbols |
| Lock from reset or loss of signal within 2^20 symbols, 3 seeds at each of 12 corners, and no lock on noise alone | `make targets` (acquisition sweep) | every run ends FRAME on lock within three quarters of 2^20 with no timeout, worst 593,152 symbols (45°); 3 × 2^20 symbols of noise give no lock and no FEC word. No run timed out, so the timeout count of this tree, which only delays a timeout, leaves them as they were (not run again) |
| Acquisition through the slice at LANES = 16 | `make test` (`top_acq`) and `make test-all` (`top_acq_cd_low_5`, `top_acq_cd_high`) | lock after 444,556 to 448,408 symbols, every sequencer commit on the model's cycle, exact accounting |
| DP-64QAM, two 100 kHz lasers, required SNR at BER 2e-2, carrier recovery and demapper on the symbol-rate channel (S = 32, M = 1, N = 15, two ML stages) | `make targets` | 18.69 dB: 0.27 dB above AWGN theory (18.43 dB, target 1.0 dB) and 0.06 dB above the floating-point model (18.64 dB, target 0.3 dB) |
| DP-16QAM, linewidth-symbol-time product 1e-4, same (S = 32, M = 1, N = 10, one ML stage) | `make targets` | 13.13 dB: 0.42 dB above theory (12.71 dB) and 0.05 dB above the floating-point model (13.08 dB) |
| DP-64QAM, two 100 kHz lasers, through the whole slice (sequencer from reset on the seeded channel with dispersion, rotation and DGD, lane skew, ADC, 20 ppm, 64 frames of settling) | `make targets` (whole-chain case) | 19.28 dB: 0.85 dB above theory (target 1.0 dB); its acquisition timed out once and reached `ACQ_DONE` at 1,327,104 symbols on an earlier tree, whose sequencer counted the waits for commits in a timeout (known issues; not run again) |
| DP-16QAM, linewidth-symbol-time product 1e-4, through the whole slice, same | `make targets` (whole-chain case) | 13.38 dB: 0.67 dB above theory |
| Slips over 2^22 symbols of DP-64QAM at 1 dB above the threshold | `make targets` (slip point) | 0 reported slips and 9 fold-crossing corrections, each at its next pilot, no quarter-turned run in the output |
| DP-64QAM blind-mode differential-coding factor (target 1.43 ± 15%) | `make targets` and `make test` (`top_blind`) | 1.530 (±0.5% at 95%) in the C model; 1.596 (±3.2%) through the slice at LANES = 16 and 21 dB |
| Line and branch coverage of the RTL and the test plan's cover points over `make test` | `make coverage` | 98.6% of lines and 98.7% of branches, every unit at 95.9% or more; `c_restart_on_loss` is reached only in `make test-all` (known issues) |
| SymbiYosys proofs at LANES = 8: control and sequencer checkers (depth 20), capture RAM (unbounded), repacker samples and accounting, demapper packing and frame mask (bounded, test plan), the equalizer's short and long gradient queues (k-induction, depth 24) | `make formal` | all eight pass in the two-core `.ci/run` |
| Deliberate test bugs (one-line faults applied to copies, never to the product) | `make mutants` | 31 rows: 27 killed by their test, 4 proved equivalent with eqy, none waived |
| Synthesis and setup timing at LANES = 128, ASAP7 slow corner, 2.99 ns, before placement | `make synth` (`SYNTH_JOBS=1`, `--memory 4 --big-memory 6 --read-memory 8`, then `SYNTH_RERUNS` for control) | fails: a full run on this tree's RTL before the control change timed every module run, three of them in a second run alone with 6 GB, and two parents without the pin loads of a child that first ran out of memory; fd_fe_loops and fd_freq hold no cells of their own and have no path. 175.7 million cells and 23.2 mm² instance-weighted. The same 8 modules miss as before, each on a parent valid that fans out into a child: the compensator into its tone tree (−44,128 ps) and its transforms (−3,556 ps), carrier recovery's output valid into its realignment (−9,498 ps), fd_cdc_tone (−3,413 ps), the front end into its input power (−2,349 ps), timing into the Farrow interpolator (−1,906 ps), fd_carrier_refs into its compaction (−1,379 ps), carrier recovery's frame module (−197 ps) and the repacker's plane hold (−95 ps). The sequencer, control and the monitor, run again on this tree without their children's pin loads, have +1,393, +2,165 and +1,661 ps (known issues) |
| Layout at LANES = 8, ASAP7, 2.99 ns, WC and BC, with the reset release timed and the boundary hold budget | `make pnr` (`PNR_RUNS` set to each run in turn) | fails: 17 of 57 runs laid out on RTL that this tree still has (the deskew tap, the search path and the error module on an earlier tree), each with every net routed, 0 router DRC violations and no negative setup, hold, recovery or removal slack at WC or BC. Cells, setup slack at WC and hold slack at BC: control 16,892 cells, +814 / +16 ps; the front end's deskew tap 3,901 cells, +1,399 / +37 ps; its correction sample 6,052 cells, +1,176 / +24 ps; the compensator's stand-in butterflies 6,454 and 6,448 cells, +1,492 and +1,552 / +27 and +25 ps; FFT stage 3 forward and inverse 19,214 and 17,136 cells, +1,745 and +1,555 / +17 and +18 ps; FFT stage 4 forward and inverse 18,531 and 16,781 cells, +1,718 and +1,712 / +17 and +16 ps; the compensator's bin 13,927 cells, +679 / +18 ps; the frequency lane 12,534 cells, +1,226 / +19 ps; the frequency search path 9,685 cells, +1,249 / +24 ps; the equalizer's error module 8,762 cells, +1,182 / +23 ps; the demapper lane 17,485 cells, +474 / +19 ps; carrier recovery's lane 21,446 cells, +1,294 / +17 ps; its search lane 27,836 cells, +1,400 / +11 ps; the performance monitor on its own floorplan 35,485 cells and 24 macros, +1,014 / +17 ps. Where a module has an asynchronous reset, recovery is at least +1,782 ps and removal at least +59 ps. The other 40 runs have not been laid out with these constraints, the front end's power sums are over 40,000 cells and some unit logic is still in no run (known issues) |
| Gate-level reset from X at LANES = 8, unit by unit | `make gates` | control and the performance monitor pass on this tree (the script's reset check with its unit list cut to those two); the frame synchronizer, frequency estimator and demapper passed on an earlier tree; timing's check did not fit in memory; the other units and the top-level test on gates not run |
| `.ci/run` on a clean clone, empty HOME, pinned to two cores (`taskset -c 0,1`) with nothing else running | `.ci/run` | passed in 4,431 s (74 minutes, limit 100) for 8,795 s of CPU time: lint at 128 and 8 clean (lint at 128 alone 664 s), elab-8 clean, 66 tests passed, eight proofs pass, coverage passed, 31 deliberate test bugs 27 killed and 4 proved equivalent (3,320 s of CPU); the tree measured differs from this one in documentation only; the aim of 30 minutes on eight cores was not measured here |

`.ci/run` runs lint, elaboration, the tests and the proofs under one job
pool that it sizes from `nproc` and the free memory, so the testbenches
build while lint at LANES = 128 (about 10 GB on its own) runs, then the
coverage report and the deliberate test bugs. The test runner builds and
runs the top level before the unit testbenches, because the top-level build
and the acquisition runs are the longest chain. Verilator's objects are
cached with ccache in the build folder under one fixed locale, so every
mutant copy compiles only the files its fault changes. A fault's tests run
one after another and stop at the first failure, each testbench ends a
fault's test at its first failed check (`+stop_on_fail`), and its copy
builds a second testbench only when the tests before it passed. CI
simulates at LANES = 16 only, so it builds one top-level testbench, and
every deliberate test bug runs against a test of that set. In the two-core
run the steps before the coverage report took 2,742 s and the deliberate
test bugs about 1,690 s, most of the latter Verilator on the top-level
copies. Carrier recovery's lane, window and CORDIC modules are kept as
classes of their own in the test builds, which halves their C++, and the
unit testbenches other than carrier recovery's compile at -O0, because their
tests run for seconds.

The open items, missed targets and features not yet built are listed in
`doc/known_issues.rst`.
