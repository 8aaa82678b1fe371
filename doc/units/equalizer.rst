Equalizer
=========

The equalizer is a 2x2 butterfly of four complex FIR filters with 15 taps at
half-symbol spacing. Each valid block of ``SPB`` samples per polarization
gives ``LANES`` output symbols per polarization, one per symbol time. The 60
taps sit in flops and adapt once per valid block from gradients summed over
the block, with the constant modulus (CMA) or radius directed (RDE) error
formed inside the unit, or with the decision error that carrier recovery
returns (DD). One gradient engine serves all three modes. The offset of the
main lobe of the taps goes back to timing recovery on every valid block, and
when timing recovery moves the stream by a symbol to centre the taps, the
unit moves every tap by two places on the same block.

Formats
-------

A complex quantity has two components of the width below. Filter ``PQ``
takes input polarization ``Q`` to output polarization ``P``, so the X row is
the pair XX, XY and the Y row is YX, YY. Taps are numbered ``j = 0 … 14``
and tap 7 is the centre.

=====================  =========  ============================================
Quantity               Width      Format
=====================  =========  ============================================
Tap accumulator        24 signed  1.0 is 2^22
Coefficient            16 signed  ``c = rshift(a, 8)``, 1.0 is 2^14
Reduced sample         8 signed   ``r = sat(round(w, 4), 8)``
Error                  10 signed  scaled as given per mode below
Gradient               18 signed  block average of error times sample
=====================  =========  ============================================

Filter
------

Let ``u_b[i]``, ``i = 0 … SPB−1``, be the samples of one polarization in the
valid input block ``b``. The window of the block is the last 13 samples of
the previous valid block followed by the block itself::

   w[i] = u_(b−1)[SPB − 13 + i]     i = 0 … 12
   w[i] = u_b[i − 13]               i = 13 … SPB + 12

with ``u_(b−1)`` zero for the first block after reset. A block that carries
a centering step ``σ`` (``tr_eq_centre.step``) takes the 13 samples that
came before its first sample in the stream as it was before the move:

=======  =====================================================================
``σ``    ``w[i]``, ``i = 0 … 12``
=======  =====================================================================
0        ``u_(b−1)[SPB − 13 + i]``
+1       ``u_(b−1)[SPB − 15 + i]``, since the block's first two samples repeat
−1       ``u_(b−1)[SPB − 11 + i]`` for ``i ≤ 10``, and ``w[11]``, ``w[12]`` are
         the removed pair (``tr_eq_centre.x[0]``, ``x[1]`` and likewise ``y``)
=======  =====================================================================

We write ``wx`` and ``wy`` for the windows of the two polarizations. Output
lane ``k = 0 … LANES−1`` of block ``b`` is::

   sx[k] = Σ_j ( cXX[j] · wx[2k + j] + cXY[j] · wy[2k + j] )
   sy[k] = Σ_j ( cYX[j] · wx[2k + j] + cYY[j] · wy[2k + j] )
   zx[k] = sat(round(sx[k], 14), 12)
   zy[k] = sat(round(sy[k], 14), 12)

with exact complex products and sums, the operators applied to each
component, and ``c`` the coefficients of the taps of block ``b`` (see
Adaptation). Note that the taps multiply the window directly, without
conjugation or time reversal. With taps centred on tap 7, as the initial
taps are, tap 7 meets ``w[2k + 7] = u_b[2k − 6]``, so output lane ``k`` is
centred on the first sample of input symbol ``k − 3`` and the unit delays the
symbol stream by three symbols.

The output block ``eq_foe_block`` holds ``zx`` and ``zy``, and ``eq_foe_tag``
is the input tag unchanged.

Errors
------

Every error component is 10 bits signed. The mode and format come from the
configuration of the block whose outputs the error belongs to.

CMA and RDE
~~~~~~~~~~~

For each output symbol ``z`` (``zx[k]`` or ``zy[k]``)::

   p    = z.re² + z.im²
   d    = R − p
   e.re = sat(round(z.re · d, 19), 10)
   e.im = sat(round(z.im · d, 19), 10)

In CMA mode ``R`` is the dispersion constant of the format, the integer
nearest E|a|⁴ / E|a|² over the grid of the datapath specification. In RDE
mode ``R`` is the squared radius of a ring, chosen in the squared domain by
comparing ``p`` with the ring thresholds scaled to the measured output
power ``W`` of the symbol's own polarization (see Output power)::

   T'[i] = floor(T[i] · W / 2^19)

``R`` is ring ``i`` for the smallest ``i`` with ``p ≤ T'[i]``, and the last
ring when there is none. ``T[i] = floor((ring[i] + ring[i+1]) / 2)``, so at
the nominal power ``W = 2^19`` a tie goes to the inner ring. Every format
has a mean power of about 2^19 at the equalizer output (524410 for 16QAM and
526848 for 64QAM), so the scaled thresholds follow the output gain while the
error still pulls ``p`` toward the nominal ring.

=======  =========  ======================================================  ========================================================
Format   CMA ``R``  Rings (squared radius)                                  Thresholds ``T``
=======  =========  ======================================================  ========================================================
QPSK     524288     524288                                                  none
16QAM    692221     104882, 524410, 943938                                  314646, 734174
64QAM    727552     25088, 125440, 225792, 326144, 426496, 627200,          75264, 175616, 275968, 376320, 526848, 677376, 827904,
                    727552, 928256, 1229312                                 1078784
=======  =========  ======================================================  ========================================================

The reserved format code 3 is treated as QPSK.

Output power
~~~~~~~~~~~~

We decide RDE rings on the power relative to the measured output power,
because with fixed thresholds RDE has a second stable point with every
output on the inner ring. CMA leaves the output gain off nominal in noise
and swings it while it settles, so when RDE starts, many symbols sit nearer
to a wrong ring, and their errors can pull the whole output inward. Scaled
thresholds put every symbol on its own ring at the gain CMA left, so the
errors pull the gain back to nominal.

For every valid block ``b`` and output polarization ``P`` (X or Y) the unit
forms the mean power of the block's outputs and a running average, in every
mode::

   M_P(b) = floor( Σ_k p_P[k] / LANES )          k = 0 … LANES−1
   W_P(b) = W_P(b−1) + floor( (M_P(b) − W_P(b−1)) / 1024 )

where ``p_P[k]`` is ``p`` of ``zx[k]`` or ``zy[k]`` as above, the sum and
the division are exact, and ``W_P`` is 2^19 before the first block after
reset. The thresholds of block ``t`` use ``W_P`` after the valid block 16
blocks before it (``seq(t) − 16``), or 2^19 when fewer than 16 valid blocks
have come since reset. The lag of 16 blocks lets the average be formed in a
pipeline beside the error path.

For example, a noiseless 16QAM output at a gain of 0.85 has ``W`` = 378798
(0.7225 · 2^19), so ``T'`` is (227331, 530440). A middle-ring symbol at
``p`` = 378886 then takes ring 1 (524410), where the fixed thresholds would
give ring 0, and its error pulls it outward.

The average is slow on purpose. It carries the gain that CMA leaves into
RDE, and follows slow changes, but it must not follow the RDE loop itself.
Thresholds that lag a moving gain put symbols on the ring beyond it, which
pushes the gain further the same way.

These runs of the C model chose the design (``fd_e2e_sim`` at LANES = 16 on
the seeded channel, CMA until lock, RDE, then two frames of DD and three
measured, with RDE also run for 64QAM):

=======================================  ===================  ====================  ==================
Case                                     Fixed thresholds     Average of 64 blocks  1024 blocks
=======================================  ===================  ====================  ==================
16QAM, 16 dB, CMA shift 7, 6 frames RDE  X collapsed at 3     none collapsed (9)    none collapsed
                                         of 9 start symbols                         (5, with the 3)
16QAM, 16 dB, reset shifts, 2 frames     none collapsed (12)  not run               none collapsed (9)
64QAM, 22 dB, reset shifts, 2 frames     none collapsed (5)   unstable at 6 of 6    none collapsed (6)
64QAM, 22 dB, CMA shift 7, 6 frames RDE  not run              not run               none collapsed (5)
=======================================  ===================  ====================  ==================

A collapsed output ended RDE at 0.15 to 0.55 of the nominal power with a bit
error ratio above 0.2. The unstable runs swung the power between 0.55 and
1.5 of nominal and ended with a bit error ratio above 0.1 on one output or
both. Every other run met the bit error ratios of the fixed thresholds
without a collapse (3.5e-3 to 4.0e-3 for 16QAM and 8.7e-3 to 9.6e-3 for
64QAM, after two frames of DD).

Decision directed
~~~~~~~~~~~~~~~~~

Carrier recovery returns ``cpr_eq_error`` with the ``seq`` of an equalizer
output block. Its lane ``k`` holds ``e = d − z`` for output symbol ``zx[k]``
and ``zy[k]`` of that block, where ``d`` is the decision, both rotated into
the equalizer's frame, as 12-bit components. The unit reduces it to::

   e.re = sat(round(e.re, 1), 10)
   e.im = sat(round(e.im, 1), 10)

Gradients
---------

Both windows are reduced sample by sample to ``rx[i] = sat(round(wx[i], 4),
8)`` and ``ry[i]`` likewise, ``i = 0 … SPB + 12``. With ``ex`` and ``ey`` the
errors of the block's two outputs, the gradient of filter ``PQ`` at tap ``j``
is::

   S_PQ[j] = Σ_k e_P[k] · conj(r_Q[2k + j])        k = 0 … LANES−1
   G_PQ[j] = sat(round(S_PQ[j], LANE_W), 18)

with the complex product written out as::

   (e · conj(r)).re = e.re · r.re + e.im · r.im
   (e · conj(r)).im = e.im · r.re − e.re · r.im

``LANE_W`` is log2(LANES) (7, 4 and 3 at LANES = 128, 16 and 8), so ``G`` is
the rounded mean over the block and its scale does not depend on the build
size. A gradient is the set of 60 complex values ``G_PQ[j]``.

A block in CMA or RDE mode makes a short gradient from its own errors. A
block in DD mode makes a long gradient when its decision error arrives. A
block in the reserved mode 3 makes no gradient, and neither does a block in
DD mode whose error never arrives.

One engine
~~~~~~~~~~

A block adapts in one mode, so the unit forms every gradient in one engine.
The engine has two inputs. The short path brings a block's own errors and
reduced windows 15 cycles after the block entered. The long path brings a
decision error and the windows read back from the delay line one cycle after
the error arrives. Eligibility goes by the mode tag that the block carries
from its own configuration, never by which path holds a block in a cycle:

* a short-path block is taken only if it is tagged CMA or RDE,
* a long-path block is taken only if it is tagged DD and every valid block
  that has entered the unit since it, up to and including a block entering
  in the cycle of the error, is tagged DD.

The second condition is the input side of the rule in Adaptation that
discards a DD gradient landing on or after a block that leaves DD. It drops
only gradients that would be discarded there anyway. The rule is fixed in
block numbers, so idle cycles change neither the set of gradients formed
nor the set applied.

With this rule the two paths never hold eligible blocks in the same cycle.
A short-path block ``s`` reaches the engine 15 cycles after it entered, and
the error of a block ``d`` reaches it much later after ``d`` entered (the
loop through carrier recovery takes hundreds of cycles). If
both arrived in one cycle, ``d`` would have entered before ``s``, so the
non-DD block ``s`` entered after ``d`` and before the error, and ``d`` is
not eligible. The checker asserts that no cycle offers the engine two
eligible blocks.

The multipliers of the unit, per build (complex multipliers, each four real
products):

=============================  ==============  =============  ==============
Multipliers                    Operands        Before         One engine
=============================  ==============  =============  ==============
Filters                        16 × 12 bits    LANES × 60     LANES × 60
Gradient engines               10 × 8 bits     LANES × 120    LANES × 60
Guard correlations             8 × 8 bits      LANES × 15     LANES × 15
Total                                          LANES × 195    LANES × 135
At LANES = 128                                 24960          17280
=============================  ==============  =============  ==============

The gradient engines held 62 % of the complex multipliers, and one engine
removes 31 % of them. The real multipliers of the errors (four per output
symbol), the centroid squares and the power thresholds are left out of the
count.

Adaptation
----------

The taps used for block ``t`` are formed from the taps of the previous valid
block. If ``t`` carries a centering step ``σ``, every tap of the four filters
first moves: tap ``j`` takes the old tap ``j − 2σ``, or zero where ``j −
2σ`` falls outside 0 … 14. The move is made in every mode, with ``freeze``
set and before any command, because the stream has already moved and the
output would otherwise lose or repeat a symbol. The two taps moved out are
lost. Commands and steps then act on the moved taps. A block either takes
tap commands or takes gradient steps, never both.

Commands act when ``t`` is the marked block and its loaded copy has
``tap_init`` or ``row_exchange`` set or a non-zero ``y_shift``, or when a
Y-row reload is due on ``t`` (see Singularity guard and Same-header reload). They are applied in
this order, and the steps due on ``t`` are then discarded:

1. ``tap_init`` replaces every tap by its initial value (see Initial
   taps).
2. ``row_exchange`` swaps the X row and the Y row (XX with YX and XY with YY,
   every tap).
3. ``y_shift = s`` moves the Y output by ``s`` lanes against the X output.
   Normally both Y-row filters move by ``2s`` taps: tap ``j`` takes the old
   tap ``j − 2s``, or zero where ``j − 2s`` falls outside 0 … 14, so a
   positive ``s`` makes the Y output take the symbol that the old Y row gave
   ``s`` lanes later. When the Y row's main tap ``qY`` would leave the
   filter (``qY + 2s < 0`` or ``> 14``) and the X row's main tap ``qX``
   moved the other way stays in it (``0 ≤ qX − 2s ≤ 14``), both
   X-row filters move by ``−2s`` taps instead (tap ``j`` takes the old tap
   ``j + 2s``, or zero outside 0 … 14) and the Y row stays. The distance
   between the outputs changes by ``s`` either way.
4. A reload with mirror index ``m`` replaces the Y row from the X row::

      aYX[j] = (−aXY[m − j].re,  aXY[m − j].im)
      aYY[j] = ( aXX[m − j].re, −aXX[m − j].im)

   where ``m − j`` lies in 0 … 14, and zero elsewhere. The negation saturates,
   so −(−2^23) gives 2^23 − 1. When one of the blocks ``seq(t) −
   DELAY_EQ_SHORT + 1 … seq(t)`` carries a centering step ``σ``, the X row
   has moved since ``m`` was found, and the reload uses ``m + 4σ`` instead
   (which may lie outside 0 … 28). With more than one step in that range
   only the last one counts. Timing recovery spaces its steps by 512
   blocks, so that happens only when a testbench drives the steps.

The main taps of step 3 are those of the centroid section, found on the
taps used for block ``seq(t) − DELAY_EQ_SHORT``, because that block's
centroid has always left the pipeline when ``t`` arrives. They are 7 after
reset. When one of the blocks ``seq(t) − DELAY_EQ_SHORT + 1 … seq(t)``
carries a centering step ``σ``, both are moved by ``2σ`` (the last step
counts, as for the reload). ``tap_init`` on the same block sets both to 7
before the shift, and ``row_exchange`` swaps them.

We move the X row at the edge because the lane distance that the frame
synchronizer reports does not say which row is off. With taps three
symbols late and one symbol of DGD both rows sit on tap 13, and the
acquisition's ``y_shift = 1`` pushed the Y row's main tap to 15, out of the
filter. CMA then rebuilt a Y row near the same place, the distance stayed at
one, and the next correction pushed it out again. In the C model
(``fd_e2e_sim --snr 12 --dgd 1 --move-taps 3 --correct``, the channel of
``top_centre_early`` with the taps moved late) seeds 1, 2, 5 and 6 did not
lock within 12 frames, and seeds 3 and 4 locked after three corrections with
a Y bit error ratio of 3.1e-2 and 2.6e-2. With the X row moved to tap 11
instead, seeds 1 to 6 locked after one correction (three at seed 4, where
two row exchanges came first) and passed the bound. The rule leaves the
shifts of centred taps alone, because a main tap on taps 2 … 12 stays in
the filter after a shift of one symbol. A row may still end on an edge
tap. A rule that kept the main taps inside 1 … 13 also moved the X row
when the unit testbench (``centering_16``) moved both rows three symbols
late with row exchanges and shifts of three, and so undid the move.

Otherwise, unless ``freeze`` is set in the configuration of block ``t``,
every tap accumulator becomes ``a = sat(a + ΔS + ΔL, 24)`` per component.
At most one of ``ΔS`` and ``ΔL`` is non-zero (see below).
The steps come from the gradients of two earlier blocks, named by ``seq``
modulo 1024::

   ΔS = round(256 · GS, μS)    GS is the short gradient of block seq(t) − DELAY_EQ_SHORT
   ΔL = round(256 · GL, μL)    GL is the long gradient of block seq(t) − DELAY_EQ_LONG

per component and per filter and tap. A step whose gradient does not exist
is zero, and so is a step whose gradient's block ``s`` comes before a
centering step, that is when one of the blocks ``seq(s) + 1 … seq(t)``
carries a centering step. A long step is also zero when the mode left DD
after its block, that is when one of the blocks ``seq(s) + 1 … seq(t)`` is
not in DD mode. When the mode leaves DD at block ``m``, every DD gradient
that would land on ``m`` or later is therefore discarded (design review case
DR-13: a rule that went by the path in a cycle adapted blocks twice at the
change from RDE to DD and gave idle-cycle slots to DD errors of blocks
before lock). Such a gradient was formed for the taps before
the move. Timing recovery spaces its steps by 512 blocks, so after a step
CMA and RDE resume ``DELAY_EQ_SHORT`` blocks later and DD
``DELAY_EQ_LONG`` blocks later. ``μS`` is ``mu_shift_cma`` when the short gradient came from a CMA
block and ``mu_shift_rde`` when it came from an RDE block, and ``μL`` is
``mu_shift_dd``. The three shifts are taken from the configuration of block
``t``. So after reset no tap moves before block ``DELAY_EQ_SHORT`` in CMA
and RDE, or before block ``DELAY_EQ_LONG`` in DD. A gradient due on a frozen
block or on a block that takes commands is lost.

Only the source block's mode decides which short gradient exists, and a
long gradient needs its whole delay in DD. So a block never takes both
steps. A short step on ``t`` needs block ``seq(t) − DELAY_EQ_SHORT`` in CMA
or RDE, and a long step needs every block from ``seq(t) − DELAY_EQ_LONG +
1`` to ``seq(t)`` in DD, which includes that block. For example, at
LANES = 16 with the mode changing from DD to CMA on block 1000, the long
gradients of blocks 763 to 999 are discarded, block 999 takes the last long
step (from block 762), blocks 1000 to 1031 take no step and block 1032
takes the first short step. From CMA to DD on block 1000, block 1031 takes
the last short step (from block 999) and block 1237 the first long step
(from block 1000). Gradients formed before a command still land after it,
on the filter and tap they were formed for.

The cost of a centering step was measured in C model runs (``fd_e2e_sim``
at LANES = 16 with a tap move added to its steps, 16QAM at 16 dB on the
seeded channel, start symbol 100): CMA until lock, every tap moved three
symbols late or early by row exchanges and Y-row shifts, then centering on
through CMA. Three steps brought the main
lobe offset from 95 to −2 (and from −95 to 2), one step per 512 blocks.
The two edge taps moved out held 0.05 % to 0.11 % of the tap energy on each
step (−33 to −29.5 dB), so the output of the block of a step differs from
what the old taps would give by about that fraction of its power. The pause cost nothing measurable in CMA. Keeping the gradients
that span a step, moved by two taps, instead of discarding them, gave the
same steps on the same blocks and the same bit error ratio after two frames
of DD (3.86e-3 on X either way). The longer DD pause (``DELAY_EQ_LONG`` of
every 512 blocks while steps are taken) has not been measured.

With a step shift μ, a mean gradient of unit size (an error of 256 against
a reduced sample of 32, that is an output error of one nominal RMS against an
input of one nominal RMS) moves a tap by 2^(−1−μ).

The update delay bounds the step size, because the output gain is a loop
closed through it. CMA and RDE steps land ``DELAY_EQ_SHORT`` (32) blocks
after their block. At ``mu_shift_cma`` = 7 the C model shows the output gain
swinging by about ±25 % with a period of about 128 blocks in all three
formats, and RDE started from there can collapse 16QAM onto the inner ring. At 8 the
gain holds within a few percent, so the reset value of both shifts is 8.
Decision-directed steps land ``DELAY_EQ_LONG`` blocks after their block. At
LANES = 16 (237 blocks) the output gain swings with a growing amplitude at
``mu_shift_dd`` = 8, and it holds steady at 10 and above.

The reset value of ``mu_shift_dd`` is 11, because 64QAM at 20 ppm needs the
smaller step to meet its bound at every seed. We found this with the
sequence of ``top_e2e_64qam_rde`` (``fd_e2e_sim --format 2 --snr 22 --rde``
with the 64QAM carrier settings, LANES = 16): CMA until lock, RDE for the
sequencer's dwell of 4,096 blocks, two frames of DD and three measured,
against the bound of 4.185e-3:

===========================================  ==========================  =================
Case                                         Bit error ratio, X and Y    Seeds
===========================================  ==========================  =================
DD shift 10                                  3.65e-3 to 4.33e-3          1 to 6, four miss
DD shift 10, RDE shift 10                    4.03e-3 to 4.38e-3          1 to 3, all miss
DD shift 10, CMA for the dwell instead       4.06e-3 to 4.36e-3          1 to 3, all miss
DD shift 10, four frames of DD               3.86e-3 to 4.46e-3          1 to 3, one misses
DD shift 11                                  3.51e-3 to 4.08e-3          1 to 6, none miss
===========================================  ==========================  =================

RDE does not leave 64QAM worse. A dwell of the same length in CMA gives the
same bit error ratios within 2 %, and a smaller RDE step does not help. The
loss comes from where DD starts and is measured, 4,096 blocks later than
from CMA straight to DD (3.8e-3 to 4.15e-3 at seeds 1 to 3), and more DD
does not remove it. Without the clock offset the same dwell moved the bit
error ratios by up to 8 % either way (3.16e-3 to 3.53e-3 before, 3.38e-3
to 3.49e-3 after, seeds 1 and 2), so the 20 ppm offset is the likely cause.
Its sampling phase turns once in about 1,560 blocks, and a DD loop that
follows the interpolator's phase-dependent response 237 blocks late leaves
an error that depends on the phase. That is a likely cause, not a shown
one. The smaller step follows less of it and met the bound at every seed.
At LANES = 16 shift 11 cost nothing measurable in the other formats (seeds
1 and 2). QPSK at 9 dB gave 3.19e-3 to 3.38e-3 against 3.16e-3 to 3.49e-3
at shift 10, and 16QAM at 16 dB through RDE gave 3.57e-3 to 3.84e-3
against 3.68e-3 to 3.96e-3.

Convergence at LANES = 128
~~~~~~~~~~~~~~~~~~~~~~~~~~

The update delays and step sizes count blocks, and a block holds LANES
symbols, so in symbols every mode adapts 8 times more slowly at LANES = 128
than at 16. We measured the convergence of DD with the C model
(``fd_e2e_sim --lanes 128 --frame-report``, seed 1, DD from lock, the bit
error ratio of every frame, LANES = 128):

========================================================  =============  ==============================================
Channel                                                   DD shift       Frames of DD to the bound, and after
========================================================  =============  ==============================================
64QAM at 22 dB, no clock offset and no laser linewidth    10             6 (768 blocks), then 2.7e-3 to 3.8e-3
64QAM at 22 dB, no clock offset                           10             none in 30, 5.0e-3 to 6.5e-3 from frame 10
64QAM at 22 dB, the test's channel                        10             none in 60, 5.3e-3 to 7.1e-3 from frame 8
64QAM at 22 dB, the test's channel                        11             none in 60, 5.2e-3 to 7.1e-3 from frame 30
16QAM at 16 dB, the test's channel                        10             about 15, then 3.5e-3 to 4.9e-3, 4 of 25 miss
========================================================  =============  ==============================================

The bounds are 4.185e-3 for 64QAM and 4.465e-3 for 16QAM, and a frame is
128 blocks. So DD converges at LANES = 128 in about six frames (2^16.6
symbols) when the channel holds still, and the bound of 64QAM is missed by
a floor that the laser linewidth sets, not by the time to converge. Neither
more frames nor the smaller step lowers the floor. A step that scales with
LANES would need a shift 3 lower at LANES = 128 than at 16. The DD update
delay there is 204 blocks, close to the 237 of LANES = 16, where a shift of
8 already swings with a growing amplitude, so such a step would not be
stable, and it would not lower the floor. The shifts stay the same at every
build.

Initial taps
------------

After reset and on ``tap_init`` the XX and YY filters hold the same real
low-pass ``h[j]`` and the XY and YX filters are zero, so
``aXX[j] = aYY[j] = 256 · h[j] + 0i``. In coefficient units (1.0 is 2^14):

=====================  ===============================================
Taps ``j``             ``h[j]``
=====================  ===============================================
0 … 7                  −319, −318, 715, 392, −1555, −442, 5280, 8878
8 … 14                 5280, −442, −1555, 392, 715, −318, −319
=====================  ===============================================

The values are the root-raised-cosine impulse response of roll-off 0.2
sampled at half a symbol over ±3.5 symbols, scaled to a DC gain of exactly
1.0 (the sum is 16384) and rounded. Its response is flat within 0.6 dB up
to 0.4 of the symbol rate, 3.3 dB down at 0.5, 18.7 dB down at 0.6 and
more than 29 dB down from 0.65 to the edge of the band at 1.0.

The noise at the ADC fills the whole band of the half-symbol samples, but
the signal only the inner 0.6 of it. Out of the signal band the input holds
noise alone, so the taps' components there adapt at a rate set by the noise
power, tens of times slower than in band. In the C model (16QAM at 16 dB,
noise as the only impairment) about two frames of CMA from a centre spike
left the centre tap at 0.87 and its neighbours at 0.12, and 20 frames of DD
after that brought them to 0.57 and 0.25. On the seeded channel the decision
SNR two to eight frames after the switch to DD was 15.1 to 15.2 dB from the
spike and 15.7 dB from the low-pass (seeds 1 to 3). The filter only sets the
starting point, so a signal of another roll-off up to 0.25 is still
equalized by adaptation in band.

Centroid
--------

Two offsets are taken from the coefficients of the taps used for block
``t``. The tap energies of the two rows are::

   EX[j] = cXX[j].re² + cXX[j].im² + cXY[j].re² + cXY[j].im²
   EY[j] = cYX[j].re² + cYX[j].im² + cYY[j].re² + cYY[j].im²

Main lobe
~~~~~~~~~

Timing recovery needs to know where the main taps sit. Each row has its own
main lobe. For row ``P`` (X or Y) with energies ``EP[j]`` the unit finds the
main tap ``q``, the smallest ``j`` with the largest ``EP[j]``, and the
centroid of the main lobe, the main tap and its two neighbours::

   L  = EP[q − 1]   (0 when q = 0)
   C  = EP[q]
   H  = EP[q + 1]   (0 when q = 14)
   f  = sign(H − L) · floor(16 · |H − L| / (L + C + H))
   rP = 16 · (q − 7) + f

``rP`` is the offset of the row's main lobe from tap 7 in units of 1/32
symbol and lies in −112 … 112. A positive value means the lobe sits on the
later taps. Because ``EP[q]`` is the largest, ``f`` lies in −7 … 8, so ``rP``
tells the main tap's place to within a quarter symbol, and the taps of a
lobe centred on tap 7 give ``rP`` in −7 … 8. The offset sent to timing
recovery is the midpoint of the two lobes::

   r = floor((rX + rY) / 2)

or ``rY`` when every ``EX[j]`` is 0, and ``rX`` when every ``EY[j]`` is 0.

We use the main lobes and not the centroid of all taps, because the whole
tap shape biases the full centroid. In the C model CMA from the low-pass
initial taps converged with the full centroid up to 9 units off tap 7, and
taps moved a symbol or more off centre lose their outer taps at the edge,
which left the full centroid of taps one symbol off at 8 to 21 units
(``centering_16_2`` and ``centering_8``). No threshold on the full centroid
separates those cases. A main lobe moves by exactly 32 on a centering step
whatever the shape around it.

We take the midpoint of the rows, and not the main lobe of the summed
energy of both rows, because of DGD. With one symbol of DGD the two rows
sit a symbol apart, and the acquisition's Y-row shift can leave them so as
well. On the seeded channel of ``top_centre_reset`` the C model gave ``rX``
= 0 and ``rY`` = 32 at seeds 1 to 6. The lobe of the summed energy then
follows whichever row is stronger at the moment, so it jumped between about
±2 and ±30 and timing recovery stepped back and forth (5 to 14 steps in
nine frames). The midpoint sat at 16 on every block of the same runs, and
no step came. A step moves both rows, so the midpoint moves by exactly 32
as well. With the rows ``d`` symbols apart, the best whole-symbol placement
leaves the midpoint half a symbol (16) off tap 7 when ``d`` is odd and on it
when ``d`` is even. When the DGD is split over both rows (a rotation near
45°), each row holds both delays and its main tap can move between them, so
the midpoint can move by up to ``16·d``. Timing recovery's thresholds (see
the timing recovery section, Tap centering) hold it still up to ``d`` = 1,
the largest DGD of the channel tests.

The unit sends ``r`` on every valid block as ``eq_tr_centroid`` with the
``seq`` of block ``t``, or 0 when every ``EX[j]`` and ``EY[j]`` is 0 or
``center_enable`` is clear in the configuration of block ``t``.
``eq_ctrl_status.centroid`` holds the last value sent.

``TR_CONTROL.CENTROID_ENABLE`` still resets clear. Taps three symbols early
or late come back through the slice (``top_centre_early`` and
``top_centre_late``), and the seeded channel holds still with the bit set
from the first commit (``top_centre_reset``). The sequencer's acquisition
corners (``top_acq`` and its variants) have not been run with the bit set,
so software sets it once acquisition is done. The ``acq`` tests of the
top-level testbench set it before the sequencer's first commit when given
``+acq_centroid``, for those runs.

X-row centroid
~~~~~~~~~~~~~~

The mirror index of a Y-row reload (see Singularity guard) comes from the
energy centroid of the X row over every tap::

   D  = Σ_j EX[j]
   N  = Σ_j (j − 7) · EX[j]
   rX = sign(N) · floor(16 · |N| / D)

``rX`` is the distance of the X row's energy centroid from tap 7 in units of
1/32 symbol, truncated toward zero, and lies in −112 … 112. The unit uses no
divide operator. Each quotient is found bit by bit in a pipeline.

Singularity guard
-----------------

The guard watches for both outputs carrying the same transmitted
polarization. Measuring the normalized cross-correlation of the outputs at
lag 0 alone is not enough. With a 45° rotation and one symbol of DGD the two
outputs can carry one polarization one symbol apart while the lag-0
correlation stays low. The guard therefore takes every whole-symbol lag that
the taps can produce, −7 … 7.

For every valid block the outputs are reduced to ``ox[k] = sat(round(zx[k],
4), 8)`` and ``oy[k]`` likewise. The guard keeps the last 14 reduced outputs
of each polarization from earlier blocks (zero after reset) and places them
in front of the block, so that ``gx[i]`` and ``gy[i]``, ``i = 0 … LANES +
13``, hold the history followed by the block. For each lag ``ℓ = −7 … 7``::

   C(ℓ) = Σ_k gx[k + 7] · conj(gy[k + 7 + ℓ])      k = 0 … LANES−1
   PX   = Σ_k |gx[k + 7]|²
   PY   = Σ_k |gy[k + 7]|²

with exact integer sums, the product written out as for the gradients. The
block is a hit when ``65536 · |C(ℓ)|² > guard_threshold · PX · PY`` for any
lag, so ``guard_threshold`` is the squared normalized correlation in units of
2^−16.

The guard counts consecutive hits. A block whose configuration has
``guard_enable`` clear, or that is not a hit, sets the count to 0. A hit
adds one, and when the count reaches ``guard_blocks`` (or 1 when
``guard_blocks`` is 0) the block triggers and the count returns to 0. A
trigger on block ``s`` sets ``eq_ctrl_status.singularity`` for one cycle and
makes a reload due on block ``seq(s) + DELAY_EQ_SHORT``. Its mirror index is
``m = 14 + floor((rX + 4) / 8)`` from the X-row centroid ``rX`` of block
``s`` (before ``center_enable`` is applied), or 14 when ``D`` of the X row
is 0. That reflects the X row
about its own centroid, rounded to half a symbol, so that both outputs keep
the same symbol timing.

Same-header reload
------------------

The guard cannot see every singular case from the outputs alone. When the
frame synchronizer finds one header on both outputs, control issues a
commit whose copy has ``y_reload`` set (see the control section), and
software can set it through ``EQ_COMMAND.Y_RELOAD``. A marked block ``t``
whose loaded copy has ``y_reload`` set acts exactly like a guard trigger on
``t``: a reload is due on block ``seq(t) + DELAY_EQ_SHORT`` with the mirror
index ``m`` from the X-row centroid ``rX`` of block ``t`` itself. The marked block's
own commands act first, so with ``tap_init`` on the same block ``rX`` is 0
and ``m`` is 14. No singularity pulse is raised. If the guard also triggers
on ``t``, the one reload due on ``seq(t) + DELAY_EQ_SHORT`` serves both.

For example, a commit marks block 500 at LANES = 16 with ``y_reload`` set
while the X row's energy sits half a symbol late (``rX`` = 16, so ``m`` =
16). Block 532 then takes no gradient steps, and its Y row becomes the
conjugate, time-reversed orthogonal of the X row mirrored about tap 8.

Configuration
-------------

The unit keeps one copy of ``eq_cfg_t``. It loads the copy from
``ctrl_eq_cfg`` on the block whose ``commit`` bit is set, before processing
that block, and on every cycle while ``rst_n`` is low. ``tap_init``,
``row_exchange``, ``y_shift`` and ``y_reload`` act only on the marked block
that loads them. Every other field applies to every block from the marked one on.

Because the RDE rings follow the format in the copy, a format change in
traffic should be made in DD mode.

Latency and timing
------------------

Cycle 0 is the cycle with ``tr_eq_valid`` high.

=========================================  ========  ========  ========
Event                                      128       16        8
=========================================  ========  ========  ========
Output block (``eq_foe_valid``)            9         9         9
Centroid (``eq_tr_centroid.valid``)        17        17        17
Singularity pulse                          21        19        19
Short gradient ready for an update         23        21        21
=========================================  ========  ========  ========

A long gradient is ready for an update ``5 + ceil(LANE_W / 2)`` cycles after
its error arrives (9 at LANES = 128, 7 at 16 and 8). The error of block
``s`` must therefore arrive at least that many cycles before block ``s +
DELAY_EQ_LONG`` enters the unit. ``DELAY_EQ_LONG`` leaves 16 cycles for this
beyond the loop's path latency. An error that arrives later is discarded, so
that it cannot land on a wrong block, and the checker flags it. An error may
arrive in the same cycle as an input block.

The unit holds these memories, each behind ``fd_ram_1r1w``:

=====================  ==============================  ===========================
Memory                 Depth                           Word
=====================  ==============================  ===========================
Input delay line       2^ceil(log2(DELAY_EQ_LONG))     both reduced windows, DD flag
Window delay           16                              both reduced windows
Short queue            2^ceil(log2(DELAY_EQ_SHORT))    one gradient (2160 bits)
Long queue             2^ceil(log2(DELAY_EQ_LONG))     one gradient (2160 bits)
=====================  ==============================  ===========================

The delay line is written with every input block at address ``seq`` and read
by ``seq`` when an error arrives. The power averages of the last 32 blocks
(two of 24 bits per block) sit in flops addressed by ``seq`` modulo 32, so
that they hold 2^19 from reset. Each queue slot has a flag in flops that is
set when a gradient is written and cleared when its update block reads it.
The reload flags, the mirror indices and the two main taps of every block
(for the Y-row shift) sit in flops beside the short queue flags.

Modules
-------

The filter lanes and the gradient engine hold almost all the multipliers of
the unit. We split both by tap, so that each of their modules can be laid
out on its own at LANES = 8 under 40,000 cells, with registered boundaries.
A filter lane sums its own 30 terms per output component, so its adder trees
sit in one module per lane. The gradient engine sums each tap across the
lanes, so its adder trees sit in one module per tap, and the products of one
lane at one tap form the other module.

======================  ====================  =====================================================
Module                  Instances             Contents
======================  ====================  =====================================================
``fd_eq_config``        1                     configuration copy, blocks since the last centering
                                              step, run of DD blocks, row of a Y-row shift
``fd_eq_queues``        1                     short and long gradient queues and their flags,
                                              reload flags, mirror indices and main taps
``fd_eq_taps``          1                     tap accumulators, commands and gradient steps
``fd_eq_lane``          LANES                 one filter lane, with no logic of its own but its
                                              stage valids
``fd_eq_lane_tap``      15 per lane           the four filters' products of one tap
``fd_eq_lane_sum``      1 per lane            four adder trees of 30 terms and the rounding
``fd_eq_gradient``      1                     gradient engine and its tag pipeline
``fd_eq_gradient_tap``  LANES per tap         one lane's conjugate products of one tap
``fd_eq_gradient_sum``  1 per tap             eight adder trees across the lanes and the block
                                              mean
``fd_eq_error``         2 · LANES             CMA or RDE error of one output symbol
``fd_eq_power``         1                     output power averages and ring thresholds
``fd_eq_centroid``      1                     main lobes, centroids, mirror index and main taps
``fd_eq_guard``         1                     singularity guard, with one ``fd_eq_guard_lane``
                                              per lane
======================  ====================  =====================================================

Resets
------

``rst_n`` (low during the slice reset and the datapath soft reset) sets the
taps to their initial values, sets every power average to 2^19, clears the
window history, the guard history and
hit count, every queue and reload flag and every valid bit, sets every
stored main tap to 7, marks the last
centering step as older than ``DELAY_EQ_LONG`` blocks, and sets
``eq_ctrl_status`` to zero. The configuration copy loads from
``ctrl_eq_cfg`` on every cycle while it is low. RAM contents are not
cleared. No RAM word is used before it is written.
