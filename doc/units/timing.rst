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
it inserts a held surplus block on a cycle whose input was idle.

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
``I`` and the centering offset ``S`` (16 bits, 2^−17 symbol), all 0 after
reset, and for each valid input block ``n``, in order:

1. The copy is loaded if the block is marked.
2. The tone error is ``e = wrap(φ_(n−8) − B_(n−8), 16)`` for ``n ≥ 8``
   (``DELAY_TONE``) and 0 before, where ``φ_(n−8)`` is from the tone whose
   ``seq`` is 8 less than the block's own ``seq`` (modulo 1024) and
   ``B_(n−8)`` is the reference that block ``n − 8`` stored (step 6). The
   determinant fixes the phase only modulo half a symbol (2^16 units), so
   the error is taken modulo half a symbol and lies in −1/4 … 1/4 symbol.
   A noisy tone that jumps by half a symbol then gives the same error as
   its neighbours instead of pulling the loop by half a symbol.
3. The centering step is ``d_n = −8 · c_n``, where ``c_n`` is the centroid
   offset when ``centroid_enable`` is set and the centroid input is warm,
   and 0 otherwise (see Centroid).
4. The shifts are ``kp = kp_shift_trk + K`` and ``ki = ki_shift_trk + 2·K``
   when ``track`` is set, and ``kp = kp_shift_acq + K`` and ``ki =
   ki_shift_acq + 2·K`` otherwise. They reach 39 at most.
5. When ``loop_enable`` is set::

      I_n = sat(I_(n−1) + rshift(e · 2^8, ki), 24)
      A_n = wrap(A_(n−1) + rshift(I_(n−1), 8) + sat(rshift(e, kp), 16) + d_n, 32)
      S_n = wrap(S_(n−1) + d_n, 16)

   and otherwise ``I_n = I_(n−1)``, ``A_n = A_(n−1)`` and ``S_n = S_(n−1)``.
   Note that ``A`` takes the integrator of the previous block.
6. The block stores its reference ``B_n = wrap(A_n − S_n, 16)``.

Both terms of the ``A`` step are below a quarter symbol, so ``A`` moves by
less than half a symbol per block. The integrator covers ±1/4 symbol per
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
sample). The step ``ΔN_n = wrap(N_n − N_(n−1), 15)`` is −1, 0 or 1, with
``N_(−1) = 0``.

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
acts once per cycle, in this order:

1. Append. If a block arrives, its contribution is added at the end and
   ``R`` grows by ``SPB + 2·ΔN_n``. A marked block sets the marker at
   position ``R`` before the append (its first contributed sample, counted
   from the oldest held sample).
2. Emit. If ``R ≥ SPB``, the oldest ``SPB`` samples leave as an output
   block and ``R`` falls by ``SPB``. On a cycle with an input block this is
   the normal case, and if ``R`` is short no block leaves (a skip). On an
   idle cycle it emits a surplus block (an insert).
3. Drop. If ``R`` is now ``2·SPB`` (only possible after an append), the
   oldest ``SPB`` samples are discarded and ``R`` becomes ``SPB``.

``R`` stays even and at most ``2·SPB − 2`` between cycles, so the unit holds
at most three blocks of samples. The output tag is set as follows:

* ``seq`` counts emitted blocks from 0, modulo 1024.
* ``commit`` is set on the emitted block that holds the marker position
  (position below ``SPB`` in step 2). Every emit and drop lowers the marker
  position by ``SPB``. A drop that discards the marker position moves it to
  position 0, the first sample of the next output block.
* ``drop`` is set on the first block emitted after a drop.

A drop also sets ``tr_ctrl_status.overflow`` for exactly one cycle.

Only one marker can be pending. Control issues commits far apart, and the
checker asserts that a marked block never arrives while a marker is pending.

Centroid
--------

The equalizer returns its centroid offset ``c`` (1/32 symbol, positive when
the tap energy of both rows sits on later taps) tagged with the output ``seq``. The loop
runs on input blocks, so we map input block ``n`` to an output block number
from blocks that have certainly passed the repacker::

   o_n = (floor(P_(n−16) / SPB) − D_(n−16)) mod 1024

where ``P_m`` is the number of samples contributed by input blocks ``0 … m``
and ``D_m`` the number of drops in the cycles that appended them. So
``o_n`` counts the output blocks that input blocks up to ``n − 16`` have
completed. Block ``n`` uses ``c_n``, the offset received with ``seq = (o_n −
DELAY_CENTROID) mod 1024``. The offsets wait in a buffer of 128 words
addressed by ``seq``. When block ``n`` reads, blocks ``n − 15 … n − 1`` can
have completed up to about 17 more output blocks, so after an input gap the
centroid of ``o_n`` itself may already be there, and 64 words would not be
enough. The centroid input is warm from the first block ``n ≥ 16`` with
``64 ≤ o_n ≤ 127`` on, and before that ``c_n`` is 0.

The centroid does not enter the loop error. Its step moves ``A`` directly
and the offset ``S`` by the same amount, and the tone is compared with ``A −
S``, so the loop sees no disturbance and the tone does not oppose a move of
any length. The integrator sees only the tone error, so centering leaves
the clock offset alone. A positive ``c`` lowers ``A``, which moves the
stream earlier. One unit of ``c`` (1/32 symbol, 4096 units) moves ``A`` by
8 units per block, so taps three symbols late (``c`` = 96) move ``A`` by
768 units (0.006 symbol) per block. The intent is that the taps follow the
stream, so that the offset decays by about 1/512 of itself per block and
stops when ``c`` is 0. In the C model they do not. Under CMA the tap
energy stays on its tap while the stream moves, also at about a fortieth of
this step, so the feedback is off at reset (see the known issues).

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
drops. One idle cycle always clears a surplus (``R`` falls below ``SPB``),
so a model needs one bit per input block: whether at least one idle cycle
came after the previous valid block. The unit testbench gives the model
every idle cycle, which is equivalent.

Resets
------

``rst_n`` clears every valid bit, ``R``, the marker, the pending drop, the
output count, the loop state (``A``, ``I``, ``S``, ``N``, ``P``, ``D``, the
tone average ``T``, the drop flags and the warm flag) and the input history.
The configuration copy loads from ``ctrl_tr_cfg`` on every cycle while it
is low. The tone,
reference, position and centroid buffers are not cleared, because
no word is used before it is written.
