Chromatic dispersion compensator
================================

The compensator filters each polarization by overlap-save. Every valid input
block is joined with the previous valid block into an ``FFT_N``-point frame,
which goes through a forward FFT, a bin-by-bin multiply with the dispersion
table H(k) and an inverse FFT, and the second half of the result is the output
block. Both transforms are fully unrolled, so one block per cycle is accepted
with a fixed latency. The filtered bins also give the four clock tone sums
that timing recovery uses.

For acquisition the unit also runs a dispersion scan. It accumulates the
band-edge tone products of a few blocks once, then scores candidate
dispersions from that one accumulation by applying each candidate's phase
ramp, coarse then fine, and reports the best one. Control loads it into the
coefficient banks with a commit.

Interface
---------

==================================================  ========================================================
Port                                                Use
==================================================  ========================================================
``fe_cdc_valid``, ``fe_cdc_block``, ``fe_cdc_tag``  input block, ``SPB`` samples per polarization
``ctrl_cdc_cfg``                                    ``beta`` read with the prepare pulse, the scan fields on a marked block
``ctrl_cdc_prepare``                                starts a fill of the idle coefficient bank
``cdc_tr_valid``, ``cdc_tr_block``, ``cdc_tr_tag``  filtered block, with the input tag unchanged
``cdc_tr_tone``                                     the four clock tone sums of the block
``cdc_ctrl_status``                                 ``bank_ready``, ``scan_started``, ``scan_done`` and ``scan_beta``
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
Scan accumulation      48 signed  each component, exact
Normalized product     16 signed  each component
Scan candidate         32 signed  ``beta`` units
Candidate sum ``T``    36 signed  each component, exact
Reduced sum ``t``      17 signed  each component
Determinant            36 signed  each component, exact
Score                  70         unsigned, exact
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
with the new ``beta``. Apart from the scan settings below, the unit keeps no
copy of ``ctrl_cdc_cfg``.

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

The tone is taken from the filtered bins ``V`` of the same block, the values
that the inverse transform receives, so the compensated spectrum carries it.
With ``K = FFT_N/2``::

   xx = Σ Vx(k) · conj(Vx(k + K))
   xy = Σ Vx(k) · conj(Vy(k + K))
   yx = Σ Vy(k) · conj(Vx(k + K))
   yy = Σ Vy(k) · conj(Vy(k + K))

over ``k = 0 … K − 1``, where ``Vx`` and ``Vy`` are the filtered bins of the
X and Y polarizations. The sums are exact and the reduction shift is 0.

We need the filtered bins here because the band-edge products of the forward
bins turn by the channel's dispersion phase, which grows linearly with
``k``. Their sum fades as the dispersion grows (beyond about ``β`` =
1.6·10^5 at LANES = 128), whatever table is active. After the filter only
the residual dispersion is left.

By Parseval the forward bins of one block hold about 2^29 of energy at most.
The coefficients have magnitude 1 at most and the filter rounds to the
nearest integer, so a filtered bin is at most one LSB larger than its
forward bin. Each component of a sum therefore stays near or below 2^29 in
magnitude and always fits the 32-bit ``tone_t`` fields. ``cdc_tr_tone``
carries the four sums with the block's ``seq``, and its ``valid`` is set for
one cycle per valid input block.

Dispersion scan
---------------

A residual dispersion turns the band-edge products ``X(k) · conj(X(k + K))``
by a phase that grows linearly with ``k``, so their sum fades. The scan
measures the products once and then asks, for each candidate ``β``, how
strong the tone would be if the coefficient table for that ``β`` were in
place. For natural bin ``m < K`` the table multiplies the pair by
``H(m) · conj(H(m + K))``, whose phase is ``β·(2K·m − K²) − 2^30·K``. The
last term is a whole number of turns and the ``K²`` term is common to all
bins, so a candidate only adds the ramp ``β · FFT_N · m``. The products are
taken from the forward bins before the filter, so the accumulation is the
one a flat table would give, whatever bank is active, and the filter keeps
running during a scan.

A single polarization's tone, or the sum ``xx + yy``, would fade with the
polarization rotation and DGD (it vanishes at half a symbol of DGD). As in
timing recovery we score the determinant of the 2×2 tone matrix instead,
because rotation and DGD enter it only through a factor of magnitude 1.

Start and accumulation
~~~~~~~~~~~~~~~~~~~~~~

A scan starts on every valid input block whose tag has ``commit`` set while
``ctrl_cdc_cfg.scan_start`` is set. That block is scan block 0, and every
later valid input block counts one up. A scan that is still running on that
block is abandoned. It gives no report, no result and no ``scan_done``, on
that block or later, and the new scan accumulates from its own block 0 as if
no scan had run. On block 0 the unit keeps ``scan_blocks``,
``scan_min``, ``scan_max``, ``scan_coarse`` and ``scan_fine``, so a commit
during the scan does not change it. The scan accumulates
``N = max(1, scan_blocks)`` blocks.

The window holds the ``B = LANES/2`` bin pairs centred on the band edge,
natural bins ``m = M0 + i`` with ``M0 = 3·LANES/4`` and ``i = 0 … B−1``
(bins 6 to 9 at LANES = 8, 12 to 19 at 16 and 96 to 159 at 128). It covers
a roll-off of up to 0.25. For each polarization pair ``ab`` (``xx``, ``xy``,
``yx`` and ``yy``) and each ``i`` the accumulation is::

   A_ab[i] = Σ  A(m) · conj(B(m + K))   over scan blocks n = 0 … N−1

where the product is the per-bin term of the clock tone sum above, but
taken from the forward bins ``X`` and ``Y`` instead of the filtered ones.
Every product fits 32 bits and ``N`` is below 2^16, so the sum is exact in
48 bits.

Normalization
~~~~~~~~~~~~~

After the last block, the accumulation is brought to 16 bits with one shift
for all of it, by the reduction rule of timing recovery. With ``u = v`` for
``v ≥ 0`` and ``u = −v − 1`` for ``v < 0`` over the ``8·B`` components
``v``, let ``L`` be the bit length of the OR of all ``u`` (0 if it is 0) and
``sh = max(0, L − 15)``. Each component becomes ``r = rshift(v, sh)``.

Candidates
~~~~~~~~~~

The range is ``lo = scan_min`` to ``hi = max(scan_min, scan_max)``, with
coarse step ``C = scan_coarse`` and fine step ``F = scan_fine``. The
coarse candidates are::

   c_j = lo + j · C,   j = 0 … n−1

where ``n`` is 1 plus the number of ``j = 1 … 63`` with ``lo + j·C ≤ hi``,
so at most 64 coarse candidates are scored and ``c_0 = lo`` always is. The
nine fine candidates are::

   f_j = clamp(c* + j · F, lo, hi),   j = −4 … 4

where ``c*`` is the winning coarse candidate and ``clamp`` limits a value to
``lo … hi``. All sums are exact before the clamp, and every candidate lies
in the range. A fine step of ``C/8`` makes the fine candidates span one
coarse step.

Score of a candidate
~~~~~~~~~~~~~~~~~~~~

For candidate ``β`` and window index ``i`` the ramp phase and its sine and
cosine are::

   θ[i]         = (β · FFT_N · i) mod 2^32
   (c[i], s[i]) = fd_trig at θ[i][31:16]

Each normalized product is turned by the ramp and summed over the window,
exactly::

   T_ab.re = Σ  r_ab[i].re · c[i] − r_ab[i].im · s[i]
   T_ab.im = Σ  r_ab[i].re · s[i] + r_ab[i].im · c[i]

Every term is below 2^28 in magnitude, so the reduced sum
``t_ab = rshift(T_ab, 12 + log2(B))`` fits 17 bits. The determinant and the
score are::

   D = t_xx · t_yy − t_xy · t_yx      (complex products, exact)
   S = D.re² + D.im²

``S`` is the fourth power of the tone magnitude that the candidate's table
would give, up to the rounding above.

Winner and result
~~~~~~~~~~~~~~~~~

Among the coarse candidates the greatest ``S`` wins, and on equal ``S`` the
earlier candidate in the order above wins. The fine candidates are ranked
the same way, from ``j = −4`` up, and the winning fine candidate is the
result ``R``. Fine candidate 0 repeats ``c*`` unless it was clamped, so
``R`` never scores below ``c*``.

The result is reported on scan block ``N − 1 + SCAN_WAIT`` with
``SCAN_WAIT = 384`` at every size. In the cycle after that block's input
valid, ``scan_done`` is high for exactly one cycle and ``scan_beta`` takes
``R``, which it holds until the next result. The scan is running from
block 0 up to the block before this one. A start on the reporting block
itself starts a new scan, whose block 0 is that block, and the reporting
block still reports the earlier scan. Blocks arrive at
most one per cycle, and the engine below needs fewer than ``SCAN_WAIT``
cycles after the last accumulated block enters, so the result is always
ready when its block arrives, whatever the valid pattern.

Accuracy
~~~~~~~~

A residual ``Δβ`` after compensation spreads a pulse over
``2·|Δβ|·FFT_N² / 2^32`` samples across the full band (the signal itself
occupies a little over half of it). The scan's accuracy target is four
samples of that spread::

   |R − β_channel| ≤ 2^33 / FFT_N²

which is 32,768 at LANES = 128, 2,097,152 at 16 and 8,388,608 at 8, or 4,
32 and 64 default fine steps. The target holds at 20 dB and more with the
reset ``CDC_SCAN_BLOCKS`` of 16 blocks. Below that no bound is given. Four
samples are well inside the 14-sample span of the equalizer's 15
half-symbol taps, which leaves room for the pulse and the DGD.

The score peaks over a broad main lobe. At roll-off ρ the band-edge
products cover about ``ρ·K`` bins, and the ramp turns once across them
when ``|Δβ|`` reaches ``2^33 / (ρ·FFT_N²)``, which is ``1/ρ`` times the
target (five times at ρ = 0.2). The default coarse step is 0.4 of that
distance at LANES = 128 and a smaller fraction at 16 and 8, so some
coarse candidate always lies well inside the main lobe. The fine step
sets the grid. Its ramp step is 1/1024 turn per bin, the phase step of the
sine table, so the grid and the table together place a clean tone's result
within about one fine step of the dispersion. How far noise moves the peak
inside the main lobe depends on the signal-to-noise ratio and ``N`` and is
not derived here.

Acquisition at 12 dB relies on the target all the same. The SCAN step
applies the result without a check (control section, Steps), and the
acquisition sweep acquires QPSK at 12 dB (test plan, Performance targets),
so a result that leaves more dispersion than the taps can hold is caught
only when a later step times out.

Applying the result
~~~~~~~~~~~~~~~~~~~

The unit does not change its own table. Control sees ``scan_done``, sets
``IRQ_STATUS.CDC_SCAN_DONE`` and loads ``scan_beta`` into ``CDC_BETA`` with
a commit of its own, as the control section of this specification
describes. That commit prepares the idle bank with the new ``beta`` and
marks a block as usual, and the marked block is the first one filtered with
the scan's result (Bank swap above). A model therefore sees the result as
an ordinary prepare and marked block.

Engine
~~~~~~

The accumulation sits in flops as four rows of ``G = B/4`` bins (16, 2 and
1 at LANES = 128, 16 and 8). The engine scores one candidate in four beats,
one row per beat, and the rows rotate by one per beat, so no path selects
among stored bins. Candidates issue back to back, one beat per cycle, and
the fine candidates wait for ``c*`` to leave the pipeline.

======  ===============================================================
Stage   Work
======  ===============================================================
e0      candidate and beat from the sequencer, head row
e1      ``β · i`` per path, coarse part of the normalizing shift
e2      ramp phases, fine part of the shift
e3      sine and cosine
e4      complex products, ``4·G`` per beat
e5      complex sums
then    adder tree over the ``G`` paths, two levels per stage
then    sum of the four beats, reduction to ``t``
then    determinant products, determinant sums
then    squares in partial products, their sums, ``S``
then    ranking
======  ===============================================================

The 64 coarse and 9 fine candidates at most take 292 cycles of issue. With
the forward transform in front, the normalization and two passes through
the pipeline, the result is ready at most 333, 338 and 349 cycles after the
last accumulated block enters (LANES = 8, 16 and 128), inside
``SCAN_WAIT``. A start that abandons a scan also stops the engine and drops
the candidates in its pipeline, so the new scan runs on the timing above.
The checker asserts that the result is ready when the reporting block
arrives.

Example
~~~~~~~

At LANES = 16 (``B`` = 8, bins 12 to 19) take the default registers,
``scan_min`` = −16,777,216, ``scan_max`` = 16,252,928, ``C`` = 524,288 and
``F`` = 65,536, which give 64 coarse candidates from −16,777,216 to
16,252,928. Let the accumulation hold a tone with the ramp of a dispersion
of 6,000,000, ``A_xx[i] = 5·10^6 · e^(−j·2π·6·10^6·64·i / 2^32)`` rounded,
``A_yy`` the same turned by one radian, and ``A_xy = A_yx = 0``.

The largest ``u`` has 23 bits, so ``sh = 8`` and ``r_xx[0] = (19531, 0)``,
``r_xx[1] = (16529, −10404)``. Three candidates score:

==========  ================  ================  ======================
``β``       ``t_xx``          ``t_yy``          ``S``
==========  ================  ================  ======================
0           (−2626, −6347)    (3921, −5638)     2,225,082,867,266,225
5,767,168   (19449, −1428)    (11709, 15594)    144,619,077,576,844,845
5,963,776   (19525, −173)     (10694, 16336)    145,344,732,657,158,728
==========  ================  ================  ======================

The coarse winner is ``c*`` = 5,767,168 (``j`` = 43), and the fine
candidates run from 5,505,024 to 6,029,312. The result is 5,963,776, within
one fine step of the true value. With half a symbol of DGD the same tone
sits on the cross terms instead (``A_xx = A_yy = 0``, ``A_xy`` as ``A_xx``
above and ``A_yx = −A_yy``), so ``xx + yy`` is zero in every bin, but the
determinant keeps its magnitude and the scan returns 6,029,312, also within
one fine step.

Sideband, status and latency
----------------------------

``cdc_tr_tag`` is the input tag unchanged (``seq``, ``commit`` and
``drop``). ``cdc_ctrl_status.scan_done`` and ``scan_beta`` follow the scan
above and are registered. ``scan_started`` is high for exactly one cycle, the
cycle after the input valid of scan block 0, so it has the latency of
``scan_done`` and control sees the two in the order of their blocks. When a
scan starts on its predecessor's reporting block, both are high in that
cycle, and the ``scan_done`` belongs to the earlier scan.

Latencies count cycles from the input valid to the output valid. A transform
stage takes 3 cycles (sum and difference, twiddle products, final add),
except the last two stages, which take 1 cycle each because their twiddles
are only 1 and ∓j. A transform therefore takes ``3·S − 4`` cycles, the
filter 2 and the output rounding 1. The tone takes 2 cycles after the
filtered bins for the products and the complex sums, then one cycle per two
levels of its ``S − 1``-level adder tree. The scan takes its window products
2 cycles after the forward bins.

============================  ====================  ====  ====  ====
Output                        Formula               8     16    128
============================  ====================  ====  ====  ====
``cdc_tr_valid``              6·S − 5               25    31    49
``cdc_tr_tone.valid``         3·S + ⌈(S−1)/2⌉       17    21    31
============================  ====================  ====  ====  ====

Reset
-----

Reset clears every valid, zeroes the previous block, loads the flat table
into both banks, makes bank 0 active, stops the generator and sets
``bank_ready``. A fill in progress is lost. It also stops a scan, clears
``scan_started`` and ``scan_done`` and sets ``scan_beta`` to 0. Data
pipeline registers are not reset, because their valids are.
