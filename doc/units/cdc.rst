Chromatic dispersion compensator
================================

The compensator filters each polarization by overlap-save. Every valid input
block is joined with the previous valid block into an ``FFT_N``-point frame,
which goes through a forward FFT, a bin-by-bin multiply with the dispersion
table H(k) and an inverse FFT, and the second half of the result is the output
block. Both transforms are fully unrolled, so one block per cycle is accepted
with a fixed latency. The forward bins also give the four clock tone sums that
timing recovery uses.

Interface
---------

==================================================  ========================================================
Port                                                Use
==================================================  ========================================================
``fe_cdc_valid``, ``fe_cdc_block``, ``fe_cdc_tag``  input block, ``SPB`` samples per polarization
``ctrl_cdc_cfg``                                    only ``beta`` is used, read with the prepare pulse
``ctrl_cdc_prepare``                                starts a fill of the idle coefficient bank
``cdc_tr_valid``, ``cdc_tr_block``, ``cdc_tr_tag``  filtered block, with the input tag unchanged
``cdc_tr_tone``                                     the four clock tone sums of the block
``cdc_ctrl_status``                                 ``bank_ready``, and ``scan_done`` and ``scan_beta`` at 0
==================================================  ========================================================

Formats
-------

The transforms work on complex values with 16-bit signed components (called
FFT values below). Every other width follows from the operators.

=====================  =========  ============================================
Quantity               Width      Format
=====================  =========  ============================================
FFT value              16 signed  each component, integer
Twiddle                16 signed  cosine and sine times 2^14
Coefficient H(k)       13 signed  cosine and sine from ``fd_trig``, times 4095
Coefficient phase      32         unsigned fraction of a turn, modulo 2^32
Tone sum               32 signed  each component, integer
=====================  =========  ============================================

Frame
-----

Let ``p[i]`` be the samples of the previous valid block and ``c[i]`` those of
the current block of one polarization, ``i = 0 … SPB−1``. The frame is::

   f[i]       = 8 · p[i]
   f[SPB + i] = 8 · c[i]

for both components, so ``f`` has ``FFT_N`` entries and index 0 is the
earliest sample. After reset ``p`` is zero. The previous block is replaced by
the current one after every valid block, and idle cycles change nothing.

Transform
---------

Both transforms are the same in-place radix-2 decimation-in-frequency FFT
(Gentleman–Sande) over ``S = log2(FFT_N)`` stages (5, 6 and 9 at LANES = 8, 16
and 128). They differ only in the sign of the twiddle's imaginary part and in
the stage shift ``sh`` (1 in the forward transform, 0 in the inverse).

Stage ``s = 0 … S−1`` has the span ``h = FFT_N / 2^(s+1)``. For every group
``g = 0 … 2^s − 1`` and every ``j = 0 … h−1`` it takes ``a = v[g·2h + j]``
and ``b = v[g·2h + j + h]`` and writes::

   u = a + b
   d = a − b
   e.re = d.re · w.re − d.im · w.im
   e.im = d.re · w.im + d.im · w.re
   v[g·2h + j]     = sat(round(u, sh), 16)
   v[g·2h + j + h] = sat(round(e, 14 + sh), 16)

where the operators act on each component and ``w`` is the twiddle of index
``m = j · 2^s``. All products and sums are exact. After the last stage the
entry at position ``q`` is bin ``bitrev(q)``, where ``bitrev`` reverses the
``S`` bits of ``q``. The unit rewires the result into natural bin order, so
bin ``k`` below means natural index ``k = 0 … FFT_N−1``.

The twiddle table holds, for ``m = 0 … FFT_N/2 − 1``::

   TC[m] = round_half_away(16384 · cos(2π·m / FFT_N))
   TS[m] = round_half_away(16384 · sin(2π·m / FFT_N))

The forward transform uses ``w = (TC[m], −TS[m])`` and the inverse uses
``w = (TC[m], TS[m])``. No entry falls within 10^−6 of a rounding tie at the
three sizes. The entries ``m = 0`` and ``m = FFT_N/4`` are exactly
(16384, 0) and (0, 16384), so a butterfly with ``w`` = 1 or ∓j computes
``round(d, sh)`` or its rotation by a quarter turn without error. The table is written by
``scripts/gen_twiddle_table.py`` into ``rtl/fd_twiddle_rom.sv``.

With the frame scaled by 8 and every forward stage halving, the forward bins
are ``8/FFT_N`` times the DFT of the samples. No forward stage can saturate.
The largest complex magnitude starts at 2^14.5 at most, and a halving stage
raises it by no more than the twiddle and rounding errors, a few LSB over
all stages. The inverse transform has no scaling, so its result is 8 times
the filtered samples, and it saturates only on inputs far outside the
nominal level.

Filter
------

The forward bins ``X(k)`` of each polarization are multiplied by the
coefficient ``H(k) = (hc, hs)`` of the active bank with the rotation rule of
the datapath specification::

   V(k).re = sat(round(X(k).re · hc − X(k).im · hs, 12), 16)
   V(k).im = sat(round(X(k).re · hs + X(k).im · hc, 12), 16)

``V`` in natural bin order is the input of the inverse transform. Its result
``z[n]`` in natural order (``n = 0 … FFT_N−1``) gives the output block::

   out[i] = sat(round(z[SPB + i], 3), 12),   i = 0 … SPB−1

The first ``SPB`` results are discarded.

Coefficient table
-----------------

The entry for natural bin ``m`` uses the signed bin number ``k``, the one of
``m`` and ``m − FFT_N`` that lies in ``−FFT_N/2 … FFT_N/2 − 1``. Its phase
and value are::

   φ(k) = (β · k² − 2^30 · k) mod 2^32
   H(m) = (cosine, sine) of fd_trig at φ(k)[31:16]

``β`` is the signed 32-bit ``beta`` of ``cdc_cfg_t``, a fraction of a turn
per squared bin. The term ``−2^30·k`` is a quarter turn per bin, which
delays the filtered signal by LANES samples. We need it because the
dispersion response is centred on time zero. With the delay it occupies
output offsets 0 … 2·LANES, which is what the discarded half of the frame
absorbs, so a response of up to ``SPB + 1`` samples is compensated without
wrap-around. Each output block is therefore the second half of the previous
input block followed by the first half of the current one, filtered.

For β = 0 the table repeats every four bins:

===========  ==========  ==========
m mod 4      H.re        H.im
===========  ==========  ==========
0            4095        13
1            13          −4095
2            −4095       −13
3            −13         4095
===========  ==========  ==========

This is the flat table. Both banks hold it after reset.

Generator
---------

The hardware forms the phases with a recursion rather than multiplies. Lane
``r = 0 … 3`` handles ``k = 4t + r − FFT_N/2`` on generator cycle
``t = 0 … FFT_N/4 − 1``. It starts from the exact values
``φ_r = β·k_r² − 2^30·r`` and ``δ_r = 8·β·(k_r + 2)`` with
``k_r = r − FFT_N/2``, and after each cycle it adds ``δ_r`` to ``φ_r`` and
``32·β`` to ``δ_r``, all modulo 2^32. This equals the closed form above
exactly, so a model can use either. The four entries of cycle ``t`` are the
natural bins ``4·((t + FFT_N/8) mod (FFT_N/4)) + r``.

The generator is started by ``ctrl_cdc_prepare``. In the cycle of the pulse
it takes ``beta`` from ``ctrl_cdc_cfg`` and picks the bank that is not
active as its target. ``bank_ready`` is low from the next cycle for exactly
``FFT_N/4 + 2`` cycles (one cycle of set-up, ``FFT_N/4`` generator cycles
and the write of the last entries), and when it is high again the whole
target bank holds the new table. A pulse during a fill restarts the fill
with the new ``beta``. The unit keeps no copy of ``ctrl_cdc_cfg`` otherwise.

Bank swap
---------

The active bank is 0 after reset. A valid block whose tag has ``commit`` set
makes the other bank active, and the marked block itself is the first one
filtered with it. Each block uses exactly one bank for all its bins.
Control pulses the prepare only while no marked block is between the input
and the filter (it waits for the previous commit to finish), and it marks a
block only when ``bank_ready`` is high, so a block never meets a bank that
is being written. The checker asserts both.

A model keeps both banks. A prepare writes the generated table into the
inactive bank, and a marked block toggles the active bank before it is
filtered. A second commit without a prepare in between returns to the
previous table.

Clock tone
----------

From the forward bins of the same block (before the filter), with
``K = FFT_N/2``::

   xx = Σ X(k) · conj(X(k + K))
   xy = Σ X(k) · conj(Y(k + K))
   yx = Σ Y(k) · conj(X(k + K))
   yy = Σ Y(k) · conj(Y(k + K))

over ``k = 0 … K − 1``, where ``X`` and ``Y`` are the forward bins of the X
and Y polarizations. The sums are exact and the reduction shift is 0. By
Parseval the forward bins of one block hold about 2^29 of energy at most, so
each component of a sum stays near or below 2^29 in magnitude and always
fits the 32-bit ``tone_t`` fields. ``cdc_tr_tone`` carries the four sums
with the block's ``seq``, and its ``valid`` is set for one cycle per valid
input block.

Sideband, status and latency
----------------------------

``cdc_tr_tag`` is the input tag unchanged (``seq``, ``commit`` and
``drop``). ``cdc_ctrl_status.scan_done`` and ``scan_beta`` are 0, and
``scan_blocks`` and ``scan_start`` are ignored, because the dispersion scan
is not part of this release.

Latencies count cycles from the input valid to the output valid. A transform
stage takes 3 cycles (sum and difference, twiddle products, final add),
except the last two stages, which take 1 cycle each because their twiddles
are only 1 and ∓j. A transform therefore takes ``3·S − 4`` cycles, the
filter 2 and the output rounding 1. The tone takes 2 cycles after the
forward bins for the products and the complex sums, then one cycle per two
levels of its ``S − 1``-level adder tree.

============================  ====================  ====  ====  ====
Output                        Formula               8     16    128
============================  ====================  ====  ====  ====
``cdc_tr_valid``              6·S − 5               25    31    49
``cdc_tr_tone.valid``         3·S − 2 + ⌈(S−1)/2⌉   15    19    29
============================  ====================  ====  ====  ====

Reset
-----

Reset clears every valid, zeroes the previous block, loads the flat table
into both banks, makes bank 0 active, stops the generator and sets
``bank_ready``. A fill in progress is lost. Data pipeline registers are not
reset, because their valids are.
