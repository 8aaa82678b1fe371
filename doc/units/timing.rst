Timing recovery
===============

Timing recovery resamples the compensated samples onto the transmitter's
symbol clock. The dispersion compensator measures the clock tone of every
block. We average the four tone sums over about 128 symbols and turn them
into one sampling phase per block, and a second-order loop follows that
phase. The loop's accumulator is the timing offset in symbols, unwrapped. Its fraction sets the delay of a cubic
Lagrange (Farrow) interpolator that is held for the whole block, and its
integer part moves the block boundary by whole symbols, so the equalizer's
T/2 phase never flips. A repacker then cuts the resampled stream into blocks
of exactly ``SPB`` samples. It skips an output cycle when it is short, and
it inserts a held surplus block on a cycle whose input was idle. Tap
centering moves the accumulator by one whole symbol when the equalizer's
taps sit a symbol or more off centre, and the repacker removes or repeats
one symbol of the stream between two output blocks, so that the equalizer
can shift its taps on exactly the next block without losing or repeating an
output symbol.

Input blocks carry the sample domain ``seq`` of the front end. Output blocks
are numbered from 0 after reset (the symbol domain ``seq``).

Formats
-------

=====================  =========  =============================================
Quantity               Width      Format
=====================  =========  =============================================
Tone average ``T``     32 + K     each component of the four sums, signed
Reduced tone           16 signed  each component of ``T``
Determinant            34 signed  each component, exact
CORDIC input           24 signed  ``rshift(det, 10)``
Tone phase ``φ``       16         fraction of a turn of the determinant
Accumulator ``A``      32 signed  2^−17 symbol, modulo 2^32
Integrator ``I``       24 signed  2^−25 symbol per block
Interpolator tap       16 signed  times 2^14
Sample                 12 signed  ``DATA_W``
=====================  =========  =============================================

Configuration
-------------

The unit keeps one copy of ``tr_cfg_t``. A valid input block whose tag has
``commit`` set loads the copy from ``ctrl_tr_cfg`` before the block is
processed, and the copy loads on every cycle while ``rst_n`` is low. The
fields act on the loop, so a new configuration is first used by the marked
input block's own loop update.

Clock tone
----------

The dispersion compensator sends, for every input block ``j``, the sums
``xx``, ``xy``, ``yx`` and ``yy`` (each ``Σ A(k) · conj(B(k + FFT_N/2))``
over the lower half of the bins). For one polarization the sum is the usual
Godard tone, whose phase is the sampling phase. The sum ``xx + yy`` is not
usable, because it vanishes at half a symbol of DGD whatever the rotation.
We therefore use the determinant of the 2×2 tone matrix. With ``J`` the
output rotation, ``R`` the symbol rate and ``Δ`` the DGD, the rotation and
the DGD enter the matrix as ``J · diag(e^{jπRΔ}, e^{−jπRΔ}) · J^H`` times
the tone of the sampling phase, and that product has determinant 1. So the determinant carries twice the sampling
phase with a magnitude that depends on neither, and half its phase is the
timing error in symbols, modulo half a symbol.

A single block's tone is too noisy at small sizes. In the C model at 12 dB
the sampling phase taken from one block has an RMS spread of about 0.1
symbol at LANES = 16 and 0.13 symbol at LANES = 8, which is close to a
uniform spread over the detector's range of ±1/4 symbol. With the average
it falls to about 0.025 symbol at both sizes. The loop filter cannot recover from that,
because the phase is taken modulo half a symbol before it. So we average the
tone matrix as vectors, before the determinant, over about 128 symbols. The
average shift is

   ``K = max(0, 7 − log2(LANES))``

which is 0 at LANES = 128, 3 at 16 and 4 at 8. The same ``K`` scales the
loop gains (see Loop).

For each tone ``j``, in the order they arrive:

1. Average. The unit keeps eight signed accumulators ``T``, one per
   component, in the order ``xx.re``, ``xx.im``, ``xy.re``, ``xy.im``,
   ``yx.re``, ``yx.im``, ``yy.re``, ``yy.im``. For each component ``v`` of
   the tone::

      T = T − rshift(T, K) + v

   ``T`` is about ``2^K`` times the mean of the last ``2^K`` tones. It stays
   within ``2^K`` times the range of ``v``, so it fits 32 + K bits. At
   LANES = 128 ``T`` equals ``v``.
2. Reduction. With ``u = T`` for ``T ≥ 0`` and ``u = −T − 1`` for ``T < 0``
   over the eight components, let ``L`` be the bit length of the OR of all
   ``u`` (0 if it is 0) and ``sh = max(0, L − 15)``. Each component becomes
   ``r = rshift(T, sh)``, which fits 16 bits.
3. Determinant. ``det = r_xx · r_yy − r_xy · r_yx`` as complex products,
   exact.
4. Angle. ``φ_j`` is the ``out_phase`` of ``fd_cordic`` (``IN_W`` = 24) for
   ``in_x = rshift(det.re, 10)`` and ``in_y = rshift(det.im, 10)``.

``φ`` counts 2^−16 turn of the determinant, which is 2^−17 symbol of
sampling phase, so ``φ`` is already the halved phase in the accumulator's
units, modulo half a symbol. No unwrap is needed, because the loop compares
it with the accumulator modulo half a symbol too. (A model that unwraps
``φ`` into a wider ``U`` gets the same error, because ``U`` equals ``φ``
modulo 2^16.)

Loop
----

Input blocks are numbered ``n = 0, 1, …`` from reset. The loop keeps ``A``,
``I``, the centering hold count ``H`` (9 bits) and the last centering step
``L`` (−1, 0 or +1), all 0 after reset, and
for each valid input block ``n``, in order:

1. The copy is loaded if the block is marked.
2. The tone error is ``e = wrap(φ_(n−8) − B_(n−8), 16)`` for ``n ≥ 8``
   (``DELAY_TONE``) and 0 before, where ``φ_(n−8)`` is from the tone whose
   ``seq`` is 8 less than the block's own ``seq`` (modulo 1024) and
   ``B_(n−8)`` is the reference that block ``n − 8`` stored (step 6). The
   determinant fixes the phase only modulo half a symbol (2^16 units), so
   the error is taken modulo half a symbol and lies in −1/4 … 1/4 symbol.
   A noisy tone that jumps by half a symbol then gives the same error as
   its neighbours instead of pulling the loop by half a symbol.
3. The centering step ``σ_n`` is −1 when ``c_n ≥ T(−1)``, +1 when ``c_n ≤
   −T(+1)`` and 0 otherwise, where ``c_n`` is the centroid offset (see Tap
   centering) and ``T(s)`` is 15 when ``L_(n−1) = s`` and 24 otherwise. It is
   0 whenever ``centroid_enable`` or ``loop_enable`` is clear, the centroid
   input is not warm or ``H_(n−1)`` is not 0. Then ``H_n = 511`` if ``σ_n ≠
   0`` and ``H_n = max(H_(n−1) − 1, 0)`` otherwise, and the last step ``L_n``
   is ``σ_n`` if ``σ_n ≠ 0`` and ``L_(n−1)`` otherwise.
4. The shifts are ``kp = kp_shift_trk + K`` and ``ki = ki_shift_trk + 2·K``
   when ``track`` is set, and ``kp = kp_shift_acq + K`` and ``ki =
   ki_shift_acq + 2·K`` otherwise. They reach 39 at most.
5. When ``loop_enable`` is set::

      I_n = sat(I_(n−1) + rshift(e · 2^8, ki), 24)
      A_n = wrap(A_(n−1) + rshift(I_(n−1), 8) + sat(rshift(e, kp), 16) + σ_n · 2^17, 32)

   and otherwise ``I_n = 0`` and ``A_n = A_(n−1)``. Note that ``A``
   takes the integrator of the previous block.
6. The block stores its reference ``B_n = wrap(A_n, 16)``.

A stopped loop clears its integrator, so it starts again from a clock offset
of zero, as after reset. We need this for acquisition. Until the dispersion
compensator holds the right table, the clock tone at the ends of the scan
range is cancelled by the dispersion itself, and a running loop integrates
noise. In the C model at the low end of the scan range (QPSK at 12 dB,
LANES = 128) the integrator random-walked to about 0.02 symbol per block
during the scan. Once the table was right, the loop did not pull that
offset back in but ran further away, to 0.05 symbol per block, and the
equalizer never converged on the sliding stream. The acquisition sequencer
therefore stops the loop for the scan and starts it on the commit of TIMING
(control specification, Acquisition sequencer).

Both loop terms of the ``A`` step are below a quarter symbol, so ``A``
moves by less than half a symbol per block apart from a centering step. The integrator covers ±1/4 symbol per
block, far beyond the ±100 ppm requirement (0.0128 symbol per block at
LANES = 128). The error compares the tone of block ``n − 8`` with the
reference of the same block, so the loop has a delay of 8 blocks and
tracks a clock offset with no steady-state error. A linear model of the loop
(not the RTL) is stable with that delay for ``kp`` of 3 or more and ``ki``
of at least ``kp + 4``, and unstable for ``kp`` = 2. This applies to the
effective shifts at LANES = 128, where ``K`` is 0.

The register shifts are the ones of LANES = 128. A block of LANES symbols
carries LANES/128 of the tone energy of a 128-lane block, so its phase is
that much noisier. Adding ``K`` to ``kp`` and ``2·K`` to ``ki`` keeps the
proportional and integral gains per symbol, and with them the loop bandwidth
in symbols, the same at every size. The reset gains are ``kp`` 3 and ``ki``
8 for acquisition and ``kp`` 5 and ``ki`` 12 for tracking (6, 14, 8 and 18
at LANES = 16). The tracking shifts are the gear shift after lock. Note
that the proportional step is at most a quarter symbol shifted down by
``kp`` per block, and it has to carry the integrator's error at the switch
until the integrator catches up. A tracking gear too narrow for that error
lets the loop slip by half symbols, which in the C model ended in a wrong
clock offset and a loss of frame lock.

With the average and the scaled reset gains, C model runs on the seeded
channel held lock at 128, 16 and 8 lanes. At LANES = 8 and 20 ppm (12 dB,
the dispersion of the 16-lane tests) the integrator stays within 16.3 to
18.5 ppm over four frames for four seeds, and ±100 ppm is tracked at 16 and
8 lanes. On 16QAM at 16 dB (seeds 1 and 2, ``FRAME_CPR`` 0x3FF2, eight
frames) the bit error ratio with the loop at 20 ppm is within 0.2·10^−3 of
a run with the loop off and no clock offset, so timing recovery no longer
adds a measurable loss there.

From ``A_n`` the block takes ``N_n = A_n[31:17]`` (whole symbols), ``k_n =
A_n[16]`` (a whole sample) and ``μ_n = A_n[15:8]`` (the fraction in 1/256
sample). The step ``ΔN_n = wrap(N_n − N_(n−1) − σ_n, 15)`` is −1, 0 or 1,
with ``N_(−1) = 0``. The centering step is left out of ``ΔN`` because the
repacker applies it between output blocks (see Repacker).

Interpolator
------------

Let ``x[i]`` be the input sample stream of one polarization over valid
blocks (0 before the first sample after reset). Block ``n`` produces, for
``i = −2 … SPB−1``::

   w_n[i] = sat(round(Σ_{j=0…3} F_j[μ_n] · x[n·SPB + i − k_n − j], 14), 12)

per component, which approximates ``x(n·SPB + i − 1 − k_n − μ_n/256)``. The
unit keeps the last six samples of the previous valid block for this. The
taps are the cubic Lagrange weights for the points −1, 0, 1, 2 at ``μ/256``,
for ``μ = 0 … 255``::

   F_0[μ] = R(2^14 · (−μ·(μ − 256)·(μ − 512)) / (6 · 256^3))
   F_1[μ] = R(2^14 · ((μ + 256)·(μ − 256)·(μ − 512)) / (2 · 256^3))
   F_2[μ] = R(2^14 · (−(μ + 256)·μ·(μ − 512)) / (2 · 256^3))
   F_3[μ] = R(2^14 · ((μ + 256)·μ·(μ − 256)) / (6 · 256^3))

where ``R`` is round half away from zero of the exact rational value.
``F[0]`` is (0, 16384, 0, 0) and ``F[128]`` is (−1024, 9216, 9216, −1024).

The block's contribution to the output stream is ``w_n[−2 … SPB−1]`` when
``ΔN_n = 1`` (``SPB + 2`` samples), ``w_n[0 … SPB−1]`` when ``ΔN_n = 0``
and ``w_n[2 … SPB−1]`` when ``ΔN_n = −1`` (``SPB − 2`` samples). So output
stream position ``m`` holds the input at time ``m − 1 − 2·A`` samples, up to
a constant, with ``A`` in symbols.

Repacker
--------

The repacker holds ``R`` samples of the output stream, 0 after reset. It
also holds a pending centering step ``π`` and an announced step ``α``, both
0 after reset, and a pair of removed samples per polarization. It acts once
per cycle, in this order:

1. Append. If a block arrives, its contribution is added at the end and
   ``R`` grows by ``SPB + 2·ΔN_n``. A marked block sets the marker at
   position ``R`` before the append (its first contributed sample, counted
   from the oldest held sample). A block with ``σ_n ≠ 0`` sets ``π = σ_n``.
2. Emit. If ``R ≥ SPB``, the oldest ``SPB`` samples leave as an output
   block, which carries ``α``, and ``α`` becomes 0. On a cycle with an input
   block this is the normal case, and if ``R`` is short no block leaves (a
   skip). On an idle cycle it emits a surplus block (an insert). Then ``R``
   falls by ``SPB``, except that on a cycle with an input block and ``π ≠
   0``:

   * ``π = −1`` (remove a symbol). If ``R`` is exactly ``SPB``, no block
     leaves this cycle and nothing else changes. Otherwise the two samples
     after the block are removed into the pair, ``R`` falls by ``SPB + 2``,
     ``α`` becomes −1 and ``π`` becomes 0.
   * ``π = +1`` (repeat a symbol), when ``R ≤ 3·SPB − 4``. The last two
     samples of the block stay at the head of the buffer, ``R`` falls by
     ``SPB − 2``, ``α`` becomes +1 and ``π`` becomes 0. With a larger ``R``
     the block leaves normally and ``π`` waits.

3. Drop. If ``R`` is now ``2·SPB`` (only possible after an append), the
   oldest ``SPB`` samples are discarded and ``R`` becomes ``SPB``.

``R`` stays even and at most ``2·SPB − 2`` between cycles, so the unit holds
at most three blocks of samples. A centering step never meets a drop in one
cycle, because the removal leaves less than ``SPB`` and the repeat is held
back whenever it would reach ``2·SPB``. The output tag is set as follows:

* ``seq`` counts emitted blocks from 0, modulo 1024.
* ``commit`` is set on the emitted block that holds the marker position
  (position below ``SPB`` in step 2). Every emit and drop lowers the marker
  position by ``SPB``, an emit that removes a symbol by ``SPB + 2`` and one
  that repeats a symbol by ``SPB − 2``. A drop or a removal that discards
  the marker position moves it to position 0, the first sample of the next
  output block.
* ``drop`` is set on the first block emitted after a drop.

``tr_eq_centre`` (``centre_shift_t``) goes with every output block. Its
``step`` is the ``α`` that the block carries, and its ``x`` and ``y`` hold
the pair when ``step`` is −1 and are zero otherwise. So the block that
carries a step is the first block after the move. With a step of −1 the
two samples just before its first sample were taken out of the stream, and
with +1 its first two samples repeat the last two of the block before.

A drop also sets ``tr_ctrl_status.overflow`` for exactly one cycle.

Only one marker can be pending. Control issues commits far apart, and the
checker asserts that a marked block never arrives while a marker is pending.
Only one centering step can be pending too, because ``H`` spaces the steps
by 512 input blocks, and the checker asserts it.

Tap centering
-------------

CMA does not pull the equalizer's taps along with a slowly moving sampling
phase. In the C model a constant move of the accumulator left the tap energy
on its tap while the stream moved under it. So we move the stream and the
taps together by whole symbols instead. When the taps of both rows sit a
symbol or more late, the loop lowers ``A`` by one symbol, the repacker
removes one symbol from the stream between two output blocks, and the
equalizer moves every tap two places earlier on the first block after the
removal. The equalizer then produces the same output symbols as before,
with none lost or repeated, and its taps are one symbol closer to the
centre. Taps a symbol or more early work the same way with the opposite
signs.

The gain is one symbol per step and the sign is set by the centroid offset
``c`` (1/32 symbol, positive when the tap energy sits on later taps):

===============  ====================  ======================  ======================
Centroid         ``σ`` and ``A``       Stream                  Taps (equalizer)
===============  ====================  ======================  ======================
``c ≥ T(−1)``    −1, ``A`` − 2^17      one symbol removed      tap ``j`` takes ``j + 2``
``c ≤ −T(+1)``   +1, ``A`` + 2^17      one symbol repeated     tap ``j`` takes ``j − 2``
otherwise        0                     unchanged               unchanged
===============  ====================  ======================  ======================

The offset ``c`` is the midpoint of the main lobes of the two rows of taps
(each the main tap and its two neighbours), as the equalizer section
defines it. A shift of two taps moves both lobes by one symbol, so ``c``
moves by exactly 32 on a step. Converged taps do not sit exactly on tap 7,
and the rule must hold still wherever they settle:

* The tone loop fixes the sampling phase only modulo half a symbol, and CMA
  settles a lobe anywhere within about half a symbol of the centre (``c`` of
  0 and −13 in ``centering_16`` and ``centering_16_2`` and 13 in
  ``centering_8``, where both rows coincide, and −12 and 12 after the taps
  were moved back from early in the last two).
* With one symbol of DGD the two rows sit a symbol apart, so the best
  placement leaves their midpoint half a symbol off tap 7. On the channel of
  ``top_centre_reset`` the C model read the lobes at 0 and 32 and ``c`` at 16
  on every block at seeds 1 to 6. Both placements (16 and −16) are equally
  good.

So a lobe that settled at −13 and then moved a symbol late reads 19, and
the DGD midpoint reads 16. Both must stay still from rest, and both must be
stepped past on the way back from three symbols off. The threshold therefore
has hysteresis. The first step, and a step against the last one, needs
``|c| ≥ 24``, which no settled offset reaches. A further step in the
direction of the last one needs only ``|c| ≥ 15``:

* A run of steps continues until ``|c|`` drops below 15, so a single lobe that
  settled within ±14 comes back to where it settled, with exactly as many
  steps as it was moved.
* A step taken at ``c ≥ 15`` lands at ``c ≥ −17``, and a step back needs
  ``c ≤ −24``, so the taps never step back and forth.
* The DGD midpoint at ±16 is crossed, so a run ends on the far side of it.
  With 16 instead of 15 the run would stop or go on by noise, because the
  midpoint reads 15 or 16 there (in the C model at seed 1 the X lobe moved
  between −30 and −31 with the Y lobe at 0 on the block before the third
  step, and ``top_centre_early`` read −15).

For example, taps three symbols late from a lobe that settled at −13 read
83, then 51, 19 and −13 after three steps, and stop. Taps three symbols
early with one symbol of DGD read −79, then −47, −15 and 17, and stop
(``top_centre_early``). Taps moved three symbols late before acquisition
meet the acquisition's Y-row shift with both rows on tap 13, and the shift
then moves the X row a symbol earlier instead (equalizer section,
Adaptation). They read about 80, then 48 and 16, and take a third step to
about −16 when the midpoint reads 15 or more, which is as good a placement.
In the C model seeds 1 to 6 took two steps at five seeds and three at one
(``fd_e2e_sim --snr 12 --dgd 1 --move-taps 3 --correct --centre-control
0x7``).

The full energy centroid that the loop used before could not do this. The converged shape biases it by up to 9 units, and taps
a symbol off that lost their outer taps at the edge gave 8 to 21, inside
any usable threshold.

After a step the loop waits 511 more input blocks (``H``) before it takes
another. The equalizer's centroid of the first block with the moved taps
reaches the loop after about 100 blocks (``DELAY_CENTROID``, the 16 blocks
of the mapping below and the pipelines), and the equalizer discards
gradients that span a step, up to ``DELAY_EQ_LONG`` blocks (278 at
LANES = 8). The wait covers both, so a step is always decided on taps that
show the previous one, and at most one step is in flight in the equalizer.

``TR_CONTROL.CENTROID_ENABLE`` resets clear, and software sets it once
acquisition is done. On the seeded channel with noise, one symbol of DGD and
20 ppm, centering on from the first commit took no step through acquisition
and tracking in the C model at seeds 1 to 6 (``fd_e2e_sim`` with
``TR_CONTROL`` 0x5 and then 0x7). ``top_centre_reset`` makes the same run
through the slice at seed 1, where the offset read 16 on every check and no
step came. That shows the rule holds still in traffic on one channel. The sequencer's own acquisition (the dispersion scan, the frequency
search and its restarts) runs with the reset value in every ``top_acq``
test, and none of those has run with centering on, so the reset value stays
clear until they have.

The step does not disturb the tone loop. It moves ``A`` by 2^17, a multiple
of half a symbol, so the reference ``B`` and the tone error do not change.
The integrator sees only the tone error, so centering leaves the clock
offset alone. ``A`` keeps the step, so it still follows the timing of the
stream in symbols.

The equalizer returns ``c`` tagged with the output ``seq``. The loop runs on
input blocks, so we map input block ``n`` to an output block number from
blocks that have certainly passed the repacker::

   o_n = (floor(P_(n−16) / SPB) − D_(n−16)) mod 1024

where ``P_m`` is the sum of ``SPB + 2·ΔN_i + 2·σ_i`` over input blocks
``i = 0 … m`` and ``D_m`` the number of drops in the cycles that appended
them. So ``o_n`` counts the output blocks that input blocks up to ``n −
16`` have completed. Block ``n`` uses ``c_n``, the offset received with
``seq = (o_n − DELAY_CENTROID) mod 1024``. The offsets wait in a buffer of
128 words addressed by ``seq``. When block ``n`` reads, blocks ``n − 15 …
n − 1`` can have completed up to about 17 more output blocks, so after an
input gap the centroid of ``o_n`` itself may already be there, and 64 words
would not be enough. The centroid input is warm from the first block ``n ≥
16`` with ``64 ≤ o_n ≤ 127`` on, and before that ``c_n`` is 0.

A centering step and a commit on the same input block are independent. The
block's loaded copy decides ``centroid_enable`` for its own step, and the
marker and the step travel through the repacker separately. A step that
meets an overflow waits as described under Repacker. The equalizer's
freeze, commands and modes do not stop a step, and the equalizer section
gives its outcome there.

Status
------

``tr_ctrl_status.clock_offset`` is ``I`` of the last valid input block,
sign-extended. One unit is 2^−25 symbol per block, so the clock offset in
ppm is ``clock_offset · 10^6 / (2^25 · LANES)``.

Latency and timing
------------------

An output block emitted in the cycle of its last input block leaves 17
cycles after that block entered. The tone path takes 12 cycles from
``cdc_tr_tone.valid`` to the phase buffer (one average and reduction, one
product, one sum, ``CORDIC_LAT`` and the buffer write), and block ``n``
reads the buffer 4 cycles after it entered. The tone of block ``j`` must therefore arrive at
least 8 cycles before block ``j + DELAY_TONE``, and at most 60 cycles before
block ``j`` (the buffer has 64 words). The dispersion compensator sends its
tone well before its block, so both hold. Block ``n`` reads its centroid 3
cycles after it entered, so the centroid with ``seq = o_n − 64`` must arrive
no later than 2 cycles after block ``n`` entered. That output block left the
unit at least about 60 cycles earlier, and the equalizer returns its
centroid after 17. The checker compares the ``seq`` stored with every
buffered tone and centroid with the one expected at the read.

Idle cycles and the model
-------------------------

The output blocks and their order depend on the idle pattern only through
drops and through the output block that a centering step lands on. One idle
cycle always clears a surplus (``R`` falls below ``SPB``), and an idle cycle
never takes or holds back a centering step, so a model needs one bit per
input block: whether at least one idle cycle came after the previous valid
block. The unit testbench gives the model
every idle cycle, which is equivalent.

Resets
------

``rst_n`` clears every valid bit, ``R``, the marker, the pending drop, the
pending and announced centering steps, the output count, the loop state
(``A``, ``I``, ``H``, ``N``, ``P``, ``D``, the tone average ``T``, the drop
flags and the warm flag) and the input history. The removed pair is not
cleared, because it is zero in the output unless a step of −1 loaded it.
The configuration copy loads from ``ctrl_tr_cfg`` on every cycle while it
is low. The tone,
reference, position and centroid buffers are not cleared, because
no word is used before it is written.
