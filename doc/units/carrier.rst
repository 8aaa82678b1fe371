Carrier phase recovery
======================

Carrier recovery removes the laser phase that is left after the frequency
offset estimator. It works in three steps on every locked block. The pilot
stage turns every header group and every pilot into a reference, averages
the references with their neighbours, turns them into phases with a CORDIC
and interpolates a phase for every symbol between the references on either
side of it. The phase search then tries B = 8 or 16 fixed angles around that
phase and picks the one whose window of 2N + 1 symbols lies closest to the
constellation, and zero to two ML stages refine the angle from decisions.
Finally the offset found this way is unwrapped from reference to reference,
and a quarter-turn jump against the next reference is a cycle slip, which is
corrected before the symbols leave.

Each block waits in a delay line until the references after it are known,
so block ``n`` leaves the unit when block ``n + K`` has been processed, with
``K = CPR_LOOKAHEAD_BLOCKS`` (7, 37 and 74 at LANES = 128, 16 and 8), as
the section on the look-ahead below explains.

The phase search runs on every locked block. There is no pilot-only
setting, so ``window_n = 0``, ``ml_stages = 0`` is the smallest
configuration. In blind mode (``blind`` set) the pilot stage is left out,
the offset of the phase search is unwrapped across the whole lock interval
and each frame header sets its quarter turn, as the section on blind mode
below explains.

The unit also returns two results upstream. The decision error of every
symbol, rotated back into the equalizer's frame, goes to the equalizer
(``cpr_eq_error``), and a frequency error goes to the frequency offset
estimator (``cpr_foe_freq``). The frequency error comes from the phase steps
between references, or in blind mode from the advance of the unwrapped
blind phase.

Formats
-------

======================  =========  ===========================================
Quantity                Width      Format
======================  =========  ===========================================
Known product ``q``     14 signed  per component, symbol times known sign pair
Reference ``r``         18 signed  per component, one pilot or a header group
Average ``A``           20 signed  per component, sum of 2M + 1 references
Reference phase         16         CORDIC angle of ``A``, fraction of a turn
Position                14         frame index of the reference's symbol
Spacing reciprocal      17         ``RS[g]``, 1.0 is 2^16
Symbol phase ``φ``      16         fraction of a turn
Pilot-derotated ``z'``  12 signed  per component, input of the search
Reduced symbol ``v``    9 signed   per component, ``z' >>> 3``
Test rotation ``y``     10 signed  per component, ``v`` turned by a test angle
Clipped error           6          per component, ``min(|e|, 63)``
Metric ``m``            13         ``a.re² + a.im²`` per symbol and angle
Metric sum              21         window sum of ``m`` per angle
ML product ``p``        16 signed  per component, ``z'`` times conjugate level
ML sum                  24 signed  per component, window sum of ``p``
Offset ``ψ``            16         fraction of a turn, relative to ``φ``
Quarter count ``c``     2          quarter turns, modulo 4
Output phase ``φf``     16         fraction of a turn
Error                   12 signed  per component, equalizer frame
Frequency error         24 signed  frequency word units
======================  =========  ===========================================

Configuration
-------------

The unit keeps two copies of ``frame_cfg_t``. A valid block whose tag has
``commit`` set loads copy ``cfg_epoch`` from ``ctrl_cpr_frame_cfg`` when it
enters the unit, before the block is processed. Lane ``l`` of a block uses
the copy named by ``epoch[l]`` of its frame tag, and every per-lane choice
below (format, spacing, seed, M) is made when the block enters. While the
unit is in reset both copies load on every cycle. From a copy the unit takes
``format``, ``spacing``, ``seed_x``, ``seed_y``, ``avg_m`` and ``blind``
with these limits:

* ``S = min(max(spacing, 16), 128)``, the spacing limits of the frame format;
* ``M = min(avg_m, 2)``;
* ``N = window_n``, 0 to 15;
* ``B = 16`` when ``bps_16`` is set, otherwise 8;
* ``L = min(ml_stages, 2)`` ML stages;
* the window is triangular when ``triangular`` is set, otherwise
  rectangular;
* format code 3 is treated as QPSK.

A window takes N, B, L and its shape from the copy of its centre lane, and
each symbol inside it contributes with its own format.

Known symbols
-------------

Only a block with ``lock`` set has known symbols. Lane ``l`` has the frame
index ``i = (index + l) mod 16384`` and, from the lane's own copy:

* it is a header symbol when ``i < 64``;
* it closes a header group when it is a header symbol and ``i mod 16 = 15``,
  so the groups are symbols 0–15, 16–31, 32–47 and 48–63;
* it is a pilot when ``i ≥ 64`` and ``(i − 64) mod S = 0``.

Header and pilot symbols are the known symbols. Their values are the PRBS
bits of the interface specification (section "Frame format") for index
``i`` with the seed of the lane's polarization from the lane's copy. With
``(bre, bim)`` the two bits, the known sign pair is ``a = 1 − 2·bre`` and
``b = 1 − 2·bim``, and the known symbol is ``UNIT_QPSK · (a + jb)``.

The shared modules ``fd_frame_mask`` (header, group and pilot masks) and
``fd_prbs_lanes`` (the PRBS bits of every lane, computed from the frame
index alone) do this for carrier recovery and the demapper. The PRBS state
is found from the index by a jump, not by a running generator, so a drop or
a lock in the middle of a frame needs no special case.

References
----------

For every known lane the unit forms the product of the symbol ``z`` with
the conjugate known sign pair, which needs adds only::

   q.re = a · z.re + b · z.im
   q.im = a · z.im − b · z.re

Every other lane, and every lane of an unlocked block, has ``q = 0``.

A lane that closes a header group gives the reference ``r = Σ q`` over
itself and the 15 lanes before it in arrival order, which may lie in one or
two earlier valid blocks. After reset those earlier lanes count as zero. A
pilot lane gives ``r = q``. The position of a reference is its lane's frame
index, so the four header references sit at indices 15, 31, 47 and 63 and
the pilot of index 64 follows one symbol after the last group. With the
spacing limits a block holds at most ``CPR_REFS_MAX`` references.

The references of the locked blocks form one stream per polarization, in
arrival order and lane order. A lock interval is a run of valid locked
blocks between unlocked ones. A reference interval is a run of consecutive
lanes of one lock interval that are not blind lanes (see Blind mode), so
without blind lanes it is the whole lock interval. Each reference ``j`` is
averaged with its neighbours using the M of its own lane::

   A_j = Σ r_k        k = j − M … j + M

where a reference outside the reference interval of ``j`` counts as zero. The
reference phase ``Φ_j`` is the angle output of ``fd_cordic`` with
``IN_W = 20`` for ``(A_j.re, A_j.im)``.

Symbol phase
------------

Each lane of a locked block that is not blind gets a phase from the two
references around it in its reference interval:

* ``P`` is the last reference at or before the lane (earlier lanes of the
  block, the lane itself, or an earlier block);
* ``F`` is the first reference after the lane (later lanes of the block or a
  later block).

When both exist::

   g  = min((pos_F − pos_P) mod 16384, 255)
   d  = min((i − pos_P) mod 16384, g)
   w  = d · RS[g]
   Δ  = wrap(Φ_F − Φ_P, 16)
   n  = floor((|Δ| + 4096) / 16384) · sgn(Δ)
   Δq = Δ − 16384 · n
   φ  = (Φ_P + round(Δq · w, 16)) mod 65536

with the reciprocal table ``RS[0] = 0`` and
``RS[g] = floor((131072 + g) / (2g))``, which is ``65536 / g`` rounded half
up, for ``g = 1 … 255``. The RTL computes the table from this formula when
it is elaborated. Because Δ is the wrapped difference, the phase takes the
short way between the references, and a crossing of ±π anywhere, including
between lane LANES−1 and the next block's lane 0, needs no special case.

The pilot quarter count ``n`` of the interval is 0 while ``|Δ|`` is below
3/8 of a turn (12288), ±1 up to 7/8 of a half turn and ±2 beyond, so
``|Δq| ≤ 12288``. Only ``Δq`` is interpolated, and the phase then steps by
``16384 · n`` (plus ``Δq`` rounding) at ``F``. The reason is the quarter-turn
step of a slip between two pilots. Interpolating all of ``Δ ≈ ±16384``
turns the pilot phase by a quarter turn across one interval, which the
symbols do not follow, so the windows of the search see their own phase
spread by up to ``(2N + 1) / S`` of a quarter turn (42° at N = 7 and
S = 32). With 64QAM such a window has a second minimum on the other side
of zero, the search took it on one polarization, the ML stage followed,
and the count missed the fold (``carrier_8_slip_ml_2``). With ``Δq`` the
pilot phase stays level across a step, the search sees no ramp, and the
unwrapping rule below compares the count with ``n`` at ``F``. A phase that
really turns by more than 3/8 of a turn between two pilots is rare at the
specified linewidths, and the count then follows the rest of it.

When only ``P`` exists the phase is ``Φ_P``, and ``n = 0``. When only ``F``
exists it is ``Φ_F``. When neither exists (a reference interval without
references) it is 0. A blind lane has ``φ = 0``. At a reference lane
``d = 0``, so the lane gets exactly that reference's phase. The distance
``g`` is clamped only when references go missing around a dropped block, and
the section on the look-ahead says when such a lane follows these rules.

Every reference ``Q`` carries the ``n`` of the interval that ends at it,
``n(Q)``, which is 0 for the first reference of a reference interval. Every
lane carries a flag ``h``, which is 1 when both ``P`` and ``F`` exist and
``2 · d ≥ g``, that is in the half of the interval nearer to ``F``.

For example at S = 16, with ``Φ_P = 0xFF00`` at index 80 and
``Φ_F = 0x0100`` at index 96, the symbol at index 84 has ``g = 16``,
``d = 4``, ``w = 16384``, ``Δ = 512``, ``n = 0`` and ``φ = 0xFF80``. With
``Φ_F = 0x4100`` instead, ``Δ = 16896``, ``n = 1``, ``Δq = 512`` and the
phase is again 0xFF80, and the reference at 96 has ``n(Q) = 1``.


Pilot-derotated symbols
-----------------------

Every lane of a locked block is first derotated by its pilot phase with the
table read at ``φ`` and the sign of ``sin`` reversed::

   z'.re = sat(round(z.re · cos + z.im · sin, 12), 12)
   z'.im = sat(round(z.im · cos − z.re · sin, 12), 12)

This is the input of the phase search and the ML stages. Everything they
find is an offset ``ψ`` relative to ``φ``.

The search and the ML stages decide symbols on a grid. A data lane uses the
grid of its own format. A known lane (header or pilot) uses the QPSK grid,
and its known value is not used, so both steps treat every lane alike and
keep the quarter-turn symmetry of the grids.

Windows
-------

Both steps sum a per-symbol quantity ``x(k)`` over the window of the centre
symbol ``i``, which is the 2N + 1 symbols ``k = i − N … i + N`` of the
lane stream of its polarization, in arrival order and lane order, with the
window's N and shape taken from lane ``i``::

   rectangular:  Σ x(k)
   triangular:   Σ (N + 1 − |k − i|) · x(k)

The triangular window equals two cascaded rectangles of N + 1 symbols, so
its weights run 1, 2 … N + 1 … 2, 1 and add up to (N + 1)². Windows cross
block boundaries freely. Every lane of an unlocked block counts as
``x(k) = 0``, and so does a lane position before the first valid block after
reset, so a window never reaches into the symbols of an unlocked block.
Unlocked blocks are not searched, but they keep their place in the lane
stream. At LANES = 8 a single unlocked block is shorter than the largest
half-width, so a window at the start of a lock interval can reach the last
symbols of the previous interval, which then count with their own values.

Phase search
------------

The test angles are fixed. Index ``j = 0 … 15`` stands for the angle
``θ_j = 1024 · j`` for ``j < 8`` and ``θ_j = 1024 · (j − 16)`` for
``j ≥ 8``, 16-bit fraction of a turn. B = 16 uses every index, B = 8 uses
the even indices only, so its angles are 0x0000, 0x0800, 0x1000, 0x1800,
0xE000, 0xE800, 0xF000 and 0xF800. Together they cover one quarter turn
evenly from −π/4, which is all the search needs for square grids.

Each test rotation is a multiply by constants. With ``a = |θ_j| / 1024``
the constants are ``C_j = CT[a]`` and ``S_j = ST[a]`` with the sign of
``θ_j``:

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===
a      0    1    2    3    4    5    6    7    8
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===
CT     256  255  251  245  237  226  213  198  181
ST     0    25   50   74   98   121  142  162  181
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===

which are ``round(256 · cos(a · π/32))`` and ``round(256 · sin(a ·
π/32))``.

For every symbol ``k`` and angle ``j``, in reduced precision::

   v      = z' >>> 3                      (per component, 9 bits)
   y.re   = (v.re · C_j + v.im · S_j + 128) >>> 8
   y.im   = (v.im · C_j − v.re · S_j + 128) >>> 8
   kc     = min(max(floor(y.c / (2u')), −n/2), n/2 − 1)   for c = re, im
   e.c    = y.c − (2·kc + 1) · u'
   a.c    = min(|e.c|, 63)
   m_j(k) = a.re² + a.im²

where ``n`` is the number of levels per dimension of the symbol's grid
(2, 4, 8) and ``u'`` its reduced unit: 64, 29 and 14 for QPSK, 16QAM and
64QAM, which is ``UNIT_* / 8`` rounded to the nearest integer. A value on a
threshold goes to the upper level, as in the decisions below.

The sum of angle ``j`` at symbol ``i`` is the window sum of ``m_j``. Among
the B indices of lane ``i``, the least sum wins, and on a tie the lowest
index wins, so an all-zero window picks ``θ_0 = 0``. The search offset is
``ψ_0(i) = θ_j*`` and its levels ``kc`` at ``j*`` are kept as the decision
of symbol ``i`` for the first ML stage.

ML stages
---------

ML stage ``s`` (1 or 2) takes the decision of every symbol ``k`` at the
previous stage's offset ``ψ_(s−1)(k)`` as odd levels ``α = 2·kre + 1`` and
``β = 2·kim + 1`` and forms::

   p.re = z'.re · α + z'.im · β
   p.im = z'.im · α − z'.re · β

which is ``z' · conj(α + jβ)``, 16 bits exact. The stage sums these
products over the window of centre ``i``, and their angle is the new offset.
All products of one window must therefore be taken in the same quadrant
frame. The search offsets are folded into ±π/4, so two neighbours on either
side of the fold are decided a quarter turn apart, and a window that mixes
them would average the two quadrants. The first stage prevents this by
turning every decision by the quarter count of the search offsets, so each
symbol is in effect decided at its unwrapped search offset.

The search count ``c0`` (2 bits, modulo 4) follows the search offsets
along the lane stream of each polarization with the step rule of the
unwrapping section. The search offsets are already folded, so with ``ψ_0``
read as a signed 16-bit value::

   δ0    = ψ_0(k) − ψ_0(k − 1)
   c0(k) = (c0(k − 1) + 1) mod 4    when δ0 < −8192
           (c0(k − 1) − 1) mod 4    when δ0 ≥ 8192
           c0(k − 1)                otherwise

It restarts at 0 at the first symbol of a lock interval and nowhere else,
so it runs on through reference lanes and through unlocked blocks, whose
products are zero anyway. After reset ``c0`` and the previous offset are 0.

Stage 1 uses the levels kept by the search and turns each product by its
symbol's count::

   p1(k) = p(k) · j^c0(k)

where one quarter turn maps ``(re, im)`` to ``(−im, re)``. No product
exceeds 28672 in magnitude, so the turned product is exact in 16 bits. It
equals ``z'`` times the conjugate of the turned level ``(α + jβ) · j^(−c0)``.
The offset is the angle output of ``fd_cordic`` with ``IN_W = 24`` for the
window sum::

   ψ_1(i) = cordic_angle(Σ p1.re, Σ p1.im)

The window sum is exact in 24 bits. ``ψ_1`` lies near the unwrapped search
offset ``ψ_0 + 16384 · c0`` and can take any value of the turn. We use the
count of each symbol rather than a quarter turn relative to the window's
centre, because a term that depends only on its own symbol keeps the
running window sums shared by all centres.

Stage 2 decides ``y2 = derotate(z', ψ_1(k))`` with the derotation formula
above (table at ``ψ_1(k)``, round and saturate to 12 bits) on the
full-scale grid of the decision error section, ``kc = min(max(floor(y2.c /
(2u)), −n/2), n/2 − 1)``, and sums ``p`` without a turn::

   ψ_2(i) = cordic_angle(Σ p.re, Σ p.im)

Because ``ψ_1`` already carries the quarter turns of ``c0``, the decisions
of stage 2 are in one frame without a count of their own.

Both stages are formed for every symbol. The symbol's offset is
``ψ(i) = ψ_L(i)`` with L of lane ``i``, so with no ML stage it is the search
offset. A window of zeros gives angle 0 from the CORDIC.

For example take a QPSK window with N = 1 across the fold, in which the
search gave ``ψ_0`` = 0x1C00, 0xE000 and 0xE400 for the symbols ``i − 1``,
``i`` and ``i + 1``:

=========  ============  =======  ========  ============  ============
Symbol     z'            ψ_0      (α, β)    p             p1
=========  ============  =======  ========  ============  ============
i − 1      (51, 722)     0x1C00   (1, 1)    (773, 671)    (773, 671)
i          (−9, 724)     0xE000   (−1, 1)   (733, −715)   (715, 733)
i + 1      (−63, 721)    0xE400   (−1, 1)   (784, −658)   (658, 784)
=========  ============  =======  ========  ============  ============

The step from 0x1C00 to 0xE000 is −15360, so ``c0`` is 0, 1 and 1 (with
``c0(i − 1) = 0``). The turned sum is (2146, 2188) and ``ψ_1(i)`` = 0x2061,
45.5°, which folds to −8095 and lets the unwrapping count the quarter turn.
Without the turn the sum would be (2290, −702), at 0xF3E7 (−17°), an angle
that no symbol of the window has.

Unwrapping and slips
--------------------

The offset is only known modulo a quarter turn, because the grids are
symmetric. The offset is therefore split into a folded part and a count of
quarter turns, and any quarter turns that the first ML stage took from
``c0`` are folded away here::

   r(i) = ((ψ(i) + 8192) mod 16384) − 8192        (−π/4 ≤ r < π/4)

The count ``c`` (2 bits, modulo 4) is unwrapped along the lane stream of
each polarization. It restarts at 0 at every reference lane, at the first
symbol of a lock interval and at the first lane of a reference interval
that follows a blind lane (the anchors). On every other symbol::

   δ    = r(i) − r(i − 1)
   c(i) = (c(i − 1) + 1) mod 4    when δ < −8192
          (c(i − 1) − 1) mod 4    when δ ≥ 8192
          c(i − 1)                otherwise

which is the usual rule that keeps the offset continuous across symbols,
blocks and the ±π crossing between lane LANES−1 and the next block's lane 0.

At a reference lane ``Q`` the count is first taken by the rule above as if
``Q`` were not an anchor, giving ``c_run(Q)``. The pilot phase is absolute
at a reference and steps by ``n(Q)`` quarter turns there, so the symbols
before ``Q`` continue into ``Q`` without a quarter turn when
``c_run(Q) = n(Q)``. Otherwise::

   q = (c_run(Q) − n(Q)) mod 4

is a correction of ``q`` quarter turns. The crossing point ``x`` is the
symbol after the last symbol between the anchor before ``Q`` and ``Q``
(anchor included, ``Q`` excluded) that differs, where a symbol differs
when its count is not ``c_run(Q)``, and also, when ``c_run(Q) = 0``, when
its ``h`` is 0. The anchor always differs, because its count is 0 and its
``h`` is 0. The count of a checked reference ``Q`` itself is ``c(Q) = q``,
because its pilot phase already holds the step of ``n(Q)`` quarter turns.
The count of every symbol from ``x`` to ``Q``, both included, is corrected
by ``q``, and the count after ``Q`` then restarts from 0 as at an anchor. A
reference that is not checked has ``c(Q) = 0``.
Symbols after the last reference of a reference interval are never
corrected.

So when the count follows a quarter step between two pilots, the correction
starts where the count crossed the fold, as before. When it stays level
(``c_run(Q) = 0`` and ``n(Q) = ±1``), a step that the grids cannot see is
placed at the middle of the interval, and the half nearer to ``Q`` is
corrected. A reference is not checked (no correction, whatever ``q``) when
it is the first lane of a lock interval, or when it lies in the header of
the first frame after a change from blind to pilot mode (see Mode changes).

A correction comes from one of two causes, and only the first is reported
as a slip (see Slip status). Either the signal turned by a quarter against
the pilots, or the count followed the symbol path across the fold near
±π/4 on its own, for example when noise carried the offset over it and the
offset came back to the pilot phase from the other side. In the second case
the correction only takes back the count's quarter turn, and the corrected
symbols leave as the pilot phase and the folded offset place them. With
M = 0 the pilot quarter count tells the two apart, but with M > 0 the
averaging spreads a quarter step over 2M + 1 reference steps and ``n(Q)``
is 0 for a real step as well. We therefore look at the pilot phase over
those steps. With ``Δ_j = wrap(Φ_j − Φ_(j−1), 16)`` the step between two
consecutive references of the reference interval and M of the lane of
``Q``, the pilot turn at ``Q`` is::

   T(Q) = Σ Δ_j        j = Q − 2M … Q

where a step whose earlier reference is not in the reference interval of
``Q`` counts as zero. A correction is a slip when ``|T(Q)| ≥ 8192``, an
eighth of a turn. A quarter step without noise turns the average by
``atan(2)`` (63°) at M = 1 and ``atan(1.5)`` (56°) at M = 2 by the first
reference after it, and the full quarter turn 2M + 1 references after the
last one before it, so the span that ends at the correction holds more
than an eighth wherever the count crossed. Laser phase noise turns the
span by far less at the specified linewidths (about 14° rms over
``(2M + 1) · S = 96`` symbols at a linewidth-symbol-time product of 1e-4).

The output phase is::

   φf(i) = (φ(i) + r(i) + 16384 · c(i)) mod 65536

with ``c`` before correction, and a corrected symbol is turned back by the
quarter turn instead of being derotated again, so the output of a slipped
symbol is exact (see Outputs).

Outputs
-------

For a locked block, each symbol is derotated by its output phase with the
formula of the pilot-derotated symbols, read at ``φf`` instead of ``φ``,
which gives ``z''``. A symbol from ``x`` to ``Q`` of a slip of ``q`` quarter
turns leaves as ``z'' · j^q``, where one quarter turn maps ``(re, im)`` to
``(sat(−im), re)`` and ``sat(−(−2048)) = 2047``. Every other symbol leaves
as ``z''``.

``cpr_dm_block`` holds the result. For an unlocked block ``cpr_dm_block``
is the input block unchanged, bit for bit. ``cpr_dm_tag`` and
``cpr_dm_frame`` are the input tag and frame tag of the block unchanged, in
both cases.

``cpr_pm_pilots`` comes with the same block for the performance monitor.
It holds the pilot mask of ``fd_frame_mask`` and the PRBS bits of both
polarizations from ``fd_prbs_lanes`` for every lane, as found when the block
entered, stored with its tags and not masked by ``lock``. These are the
flags and bits of single symbols, never the grouped or averaged references.

Decision error
~~~~~~~~~~~~~~

The decision error is taken from ``z''`` before slip correction. A slip
turns symbol and decision alike, so the error of a square grid is the same
either way, and the equalizer gets it without waiting for the next
reference. On a lane that is not known each component ``x`` of ``z''`` is
decided on the grid of the lane's format, with ``u`` its unit and ``n``
levels per dimension (2, 4 or 8)::

   k = min(max(floor(x / (2u)), −n/2), n/2 − 1)
   D = (2k + 1) · u

so a value on a threshold goes to the upper level. On a known lane the
decision is the known symbol turned back by the lane's count,
``D = UNIT_QPSK · (a + jb) · j^(−c(i))``, with ``c`` before correction. The
error is ``e = D − z''`` (13 bits per component, exact) and is rotated back
through the output and NCO phases of its lane into the equalizer's frame::

   ν   = (nco.phase + ((l · nco.freq) mod 2^32 >> 16)) mod 65536
   θ   = (φf + ν) mod 65536
   E.re = sat(round(e.re · cos − e.im · sin, 12), 12)
   E.im = sat(round(e.re · sin + e.im · cos, 12), 12)

with ``cos`` and ``sin`` read at ``θ``. The lane phase ``ν`` is the top 16
bits of ``nco.phase · 2^16 + l · nco.freq`` modulo 2^32, that is the phase
the estimator used for lane ``l`` with the low 16 accumulator bits of lane
0 taken as zero.

``cpr_eq_error`` carries ``E`` of both polarizations with the block's
``seq``. It is valid once for every locked block and never for an unlocked
one, and its data is not defined while it is not valid.

Frequency error
~~~~~~~~~~~~~~~

For a locked block, a pair is two consecutive references of one reference
interval whose later reference lies in the block. With ``Δx`` and ``Δy``
the wrapped phase differences ``wrap(Φ_later − Φ_earlier, 16)`` of a pair in
the two polarizations, and ``ux`` and ``uy`` the blind advances of the
block's lanes (see Blind mode)::

   cpr_foe_freq.error = sat((Σ_pairs (Δx + Δy) + Σ_lanes (ux + uy)) · 2^8, 24)

at every build size. Only a blind lane has an advance other than 0 and only
a reference interval has pairs, so a block uses one sum or the other, except
the block in which ``blind`` changes. The phase advance between references adds up to
LANES symbols per block, so over 128 symbols the results add up to the
residual frequency in frequency word units, averaged over both
polarizations, and the tracking loop sees the same error per symbol at
LANES = 128, 16 and 8. One pair can reach S·f per polarization (``f`` the
residual phase step per symbol in 16-bit units), so the result saturates
only beyond ``|f| = 2^14 / S``, which is 128 at S = 128 (about ±83 MHz at
42.67 GBd) at every size. A locked block without a pair and without a blind
advance sends 0.

``cpr_foe_freq`` is valid once for every locked block, in the cycle in which
the block leaves on ``cpr_dm_valid``, with the block's ``seq``. It is never
valid for an unlocked block, and its data is not defined while it is not
valid. The estimator applies it ``DELAY_FREQ`` blocks later by ``seq`` in
both modes.

Slip status
~~~~~~~~~~~

``cpr_ctrl_status.slip_x`` is asserted for one cycle, together with
``cpr_dm_valid``, for every output block that holds a reference of X at
which a slip was found (a correction, ``q ≠ 0``, with ``|T(Q)| ≥ 8192``),
and ``slip_y`` likewise
for Y. A block with two slipped references of one polarization asserts its
bit once. Control counts
the cycles of each bit in ``CPR_SLIP_COUNT`` and raises ``CPR_SLIP``. Both
bits are 0 for an unlocked block.

Example
-------

One QPSK lane of X with ``z' = (300, 420)``, N = 0 and B = 8 gives
``v = (37, 52)``. The eight angles turn it to ``y`` and metrics:

=====  ======  ===========  ================  ======
j      θ_j     y            e                 m
=====  ======  ===========  ================  ======
0      0x0000  (37, 52)     (−27, −12)        873
2      0x0800  (46, 44)     (−18, −20)        724
4      0x1000  (54, 34)     (−10, −30)        1000
6      0x1800  (60, 23)     (−4, −41)         1697
8      0xE000  (−11, 63)    (53, −1)          2810
10     0xE800  (2, 64)      (−62, 0)          3844
12     0xF000  (14, 62)     (−50, −2)         2504
14     0xF800  (26, 58)     (−38, −6)         1480
=====  ======  ===========  ================  ======

so ``j* = 2`` and ``ψ_0 = 0x0800`` (the symbol lies 9.5° past the
diagonal, and the nearest test angle is 11.25°).

For the unwrapping take S = 16 and M = 0 with references at indices 64 and 80 and
offsets whose folded parts ``r`` are 0 at 64, rise to 8000 at 70, read
−8100 at 71 and settle back to 200 at 80. At 71 the step is −16100, so
``c`` goes from 0 to 1 and stays there, and ``c_run(80) = 1``. If the
pilot phases at 64 and 80 are 0x0200 and 0x0300, then ``n(80) = 0`` and
``q = 1``. The last symbol with a count other than 1 is 70, so ``x = 71``:
symbols 71 to 80 leave as ``z'' · j``, which is the same as derotating them
by ``φ + r`` without the extra quarter turn, and symbols 64 to 70 are
unchanged. The pilot turn ``T(80)`` is 0x0100, so this is a fold crossing
and no slip is reported. If instead the pilot phase at 80 is 0x4300 (a
quarter step, ``n(80) = 1``) and the offsets stay near 0
(``c_run(80) = 0``), then ``q = 3``, no symbol differs by its count, and
the first symbol with ``h = 1`` is 72 (``2 · 8 ≥ 16``), so ``x = 72``.
Symbols 72 to 80 leave as ``z'' · j³``, ``T(80)`` is 0x4100, and the block
that holds index 80 asserts ``slip_x``.

Blind mode
----------

A lane whose copy has ``blind`` set is a blind lane. The frame format does
not change in blind mode. The frame still carries its header and a pilot
every S symbols, the frame synchronizer still finds the header, and the
demapper still removes header and pilots. Only carrier recovery stops using
them for the phase, and the transmitter differentially encodes the quadrant
of every payload symbol, which the demapper decodes.

Carrier recovery changes in four places for a blind lane:

* The lane gives no reference. A header group or pilot on a blind lane adds
  nothing to the reference stream, so a lock interval of blind lanes has no
  references, no frequency pairs and no slip checks.
* The pilot phase is ``φ = 0``, so ``z'`` is ``z`` through the derotation
  formula at angle 0.
* The lane at frame index 0 is an anchor whose count is set from the
  header (below) instead of restarting at 0.
* On a known lane the decision error uses the QPSK grid decision of
  ``z''``, as on a data lane, instead of the known symbol.

Everything else is unchanged. The search uses the same test angles, which
already cover the whole quarter turn from −π/4 to π/4 around ``φ``, header
and pilot lanes are still decided on the QPSK grid by the search and the ML
stages, and the windows, ``c0``, the ML stages and the unwrapping rule work
as above. Because there is no reference, the count ``c`` is carried
across every symbol and block of the lock interval, and it restarts at 0
only at the first symbol of the lock interval, and at the header anchor.

Header anchor
~~~~~~~~~~~~~

The frame synchronizer marks the header through the frame tag, whose
``index`` and ``lock`` give every lane its frame index. At the blind lane
``h`` with frame index 0 the unit measures the angle of the first header
symbol against its known value, with ``(a, b)`` its known sign pair::

   w.re = a · z'.re + b · z'.im
   w.im = a · z'.im − b · z'.re
   A    = cordic_angle(w.re, w.im)              (IN_W = 14)
   c(h) = ((A − r(h) + 8192) mod 65536) >> 14

``A`` is the angle output of ``fd_cordic`` and ``r(h)`` the folded offset
of the lane, read as a signed value. The count of ``h`` is ``c(h)``, and
the lanes after it follow the unwrapping rule from there. So from the
header on, ``r + 16384 · c`` is the absolute phase to within the quarter
turn closest to the header symbol. This is the same quadrant that the frame
synchronizer reports for the header, measured here on the full-precision
symbol and against the offset that the unit will use for it. A single
QPSK symbol is enough, because at the operating points of the slice a
symbol error of the header is far less likely than a slip.

For example, with ``z' = (−600, 500)``, ``(a, b) = (1, 1)`` and
``r(h) = 0x0100``, ``w = (−100, 1100)`` and ``A`` is about 0x43B2 (95°),
so ``c(h) = (0x43B2 − 0x0100 + 0x2000) >> 14 = 1``.

Slips in blind mode
~~~~~~~~~~~~~~~~~~~

Without references there is nothing to check a slip against, so no symbol
is corrected and ``slip_x`` and ``slip_y`` stay 0 for blind lanes. A slip
between two headers leaves the count wrong by a quarter turn until the next
header anchor. The differential code of the payload makes this harmless,
because only the one payload symbol at the slip decodes wrongly.

Frequency error in blind mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A blind block has no reference pairs, so its frequency error comes from the
blind phase ``r + 16384 · c``. That phase is unwrapped symbol by symbol, and
the header anchor only resets its quadrant, so we take the advance of every
symbol from the folded offsets alone, before any anchor. For a blind lane
``i`` whose previous lane ``i − 1`` in the lane stream is a blind lane of
the same lock interval, with ``δ`` of the unwrapping section::

   u(i) = δ + 16384    when δ < −8192
          δ − 16384    when δ ≥ 8192
          δ            otherwise

so ``−8192 ≤ u < 8192``. Every other lane (not blind, the first lane of a
lock interval, or the first blind lane after a lane that is not blind) has
``u = 0``. The advances of a block add up to the change of the unwrapped
phase across its LANES symbols, which may be more than a turn, and the
frequency error formula above scales them like the pilot pairs, so one
integrator gain serves both modes. At LANES = 128 the sum saturates beyond
``|f| = 128`` per symbol, as the pilot error does at S = 128.

For example, with LANES = 8 and the folded offsets of X on a blind block
(after a last offset of 8000 on the previous block) at 8100, 8180, −8140,
−8060, −7990, −7900, −7820, −7750, the advances are 100, 80, 64, 80, 70,
90, 80 and 70, 634 in all. A crossing of the fold gives an advance of 64,
not −16320. With Y the same, the error is ``2 · 634 · 256`` = 324,608.

The estimator holds its integrator at zero and ignores this error until
acquisition has let the search result land and the frame synchronizer
lock, as for the pilot error (control section, step PILOT). Without that a
blind error measured on the full offset before the search would be
integrated and then added to the search result.

Mode changes
~~~~~~~~~~~~

``blind`` may change in traffic, in either direction. A commit lands on the
first symbol of a frame (index 0), so one block holds the last lanes in the
old mode and the first lanes in the new one. The change is hitless: lock,
the frame count and the output stream run on, and no slip is flagged for it.

* Pilot to blind. The reference interval ends with the last lane before
  index 0. Its last references are averaged with zeros after them, its last
  symbols take ``φ = Φ_P`` and are never checked, and its pairs end there.
  The lane at index 0 is a blind header anchor, so the blind count starts
  from the header as in a frame of a blind lock interval.
* Blind to pilot. A new reference interval starts at index 0. The count
  restarts at 0 on that lane, which is an anchor like the first lane of a
  lock interval, and the symbols before the first reference (index 15) take
  ``φ = Φ_F``. The slip check is suspended for the four header references
  of that frame (indices 15, 31, 47 and 63): each of them restarts the count
  as an anchor but gives no slip and no correction. The first reference
  that is checked is the pilot at index 64.

The suspension is needed because the windows of the search and the ML
stages run on across the change. A lane's offset depends on the lanes up to
``(1 + L) · N`` (at most 45) on either side of it, so the offsets of that
many lanes before and after index 0 mix symbols derotated in the two modes
(by ``φ`` on one side and by 0 on the other) and are not reliable. A
quarter turn that the count takes there is not a slip. In the new pilot
frame the header references restart the count, and the one at index 47 is
the first whose offset depends only on the new frame. In the new blind
frame such a quarter turn stays until the next header anchor, and the
differential code limits its cost to the first payload symbol, which the
demapper decodes against its fixed reference (demapper section,
"Differential code"). The last payload symbols of the old frame, up to
``(1 + L) · N`` of them, can be decided at a wrong offset. They are never
turned by a slip correction, because no reference of their interval follows
them.

The blind advance ``u`` starts at the second blind lane after a change, and
the pilot pairs start with the second reference of the new interval, so the
frequency error of the change block holds the part of each kind that lies
in one mode.

Microarchitecture
-----------------

The unit has three paths. The reference path takes each input block through
the masks and PRBS, the products, the header group sums, a log-depth
compaction of the references to ``CPR_REFS_MAX`` slots, the averaging and
one CORDIC per slot and polarization, and pushes the reference phases into
a queue in flops. The front of the symbol path reads a block from the delay
line, takes the phases around each lane from the head of the queue,
interpolates, derotates and runs the search, the ML stages and the
unwrapping, and forms the decision errors. The back of the symbol path
holds the front's results in a second delay line until the reference after
each symbol has been checked, and applies the slip corrections.

In blind mode the first header symbol's product ``w`` is selected from the
lanes once the third window step has shifted them into the frame of the
unwrapping, and its angle comes from a CORDIC of its own in time for the
first unwrapping stage. There the folded offset of the anchor lane is
selected and subtracted, and the anchor starts its segment of the count
scan with ``c(h)`` instead of 0.

The search and ML windows are formed from running sums over the lane
stream. Each of the three window steps shifts the stream by
``WINDOW_N_MAX`` = 15 lanes, so its halo is a fixed number of lanes carried
from block to block whatever N is set, and the steps together lag the
pilot phases by ``HALO_MAX`` = 45 lanes. The search count ``c0`` and the
unwrapping count are segmented prefix scans over the block with the last
count of the previous block added at the end. The first ML stage turns its
products at the input of its window, in the cycle in which ``c0`` is
complete.

The three derotations of a lane (by the pilot phase, by the first ML
stage's offset for the second stage's decision, and by the output phase)
are one module, ``fd_carrier_derotate``. It registers the table lookup and
the four products, and each caller rounds the sum into its own register.
The grid decisions of the second ML stage and of the decision error are one
package function.

The phase stage gives every lane its flag ``h`` and, on a reference lane,
``n(Q)`` and the flag ``|T(Q)| ≥ 8192`` of both polarizations, which
travel with the lane information through the window steps to the
unwrapping. For ``T`` the phase stage keeps the last ``2 · AVG_M_MAX`` = 4
reference steps of the reference interval from block to block, cleared with
the reference before the block, and every phase queue entry carries the M
of its reference. The crossing scan looks for
the last differing lane for each of the four values of ``c_run``. The
reference path treats a block whose lanes are all blind like an unlocked
block, so a reference interval ends and starts at block edges as a lock
interval does. A block that holds a change of ``blind`` keeps its
references in the lanes that are not blind, and the blind lanes of such a
block have their segments cleared, which gives ``φ = 0``.

The pilot part of the frequency error leaves the phase stage with the
front's block and waits, first in a delay and then for ``CPR_HALO_BLOCKS``
blocks, until that block is finished. The unwrapping sums the blind
advances ``u`` of its lanes in two parts, those before and those from the
realignment point, so that each finished block takes one part from each of
two front blocks. The two sums travel with the finished block through the
back, where the error is scaled and saturated as the block leaves.

The back keeps the slip records of each polarization in a window of its
own and compares every record with every lane of the block it reads. Each
record first makes its crossing point and reference position relative to
the block's first lane and reduces each of them to a lane bound, so that in
the next cycle each lane compares two values of ``log2(LANES + 1)`` bits
with its own constant lane number. With positions read modulo 2^16, a lane
``l`` is not before the relative crossing point ``x`` when ``x ≤ 2^15`` and
``l ≥ x``, or when ``x > 2^15`` and ``l < x − 2^15``, and it is not after
the relative reference ``p`` when ``p < 2^15`` and ``l ≤ p``, or when
``p ≥ 2^15`` and ``l > p − 2^15``. Both bounds are clamped to LANES. Only a
correction (``q ≠ 0``) makes a record, whether it is a slip or not.

==================  ==========================================================
Storage             Content
==================  ==========================================================
Control line        ``fd_ram_1r1w``, one word per block: tags, NCO tag,
                    frame tag and reference mask, read first
Symbol line         ``fd_ram_1r1w``, one word per block: symbols, tags,
                    known masks and values, per-lane format, read eight
                    cycles after the control word
Lane history        the last 15 products ``q`` per polarization
Reference history   the last four references of the lock interval
Phase queue         reference phases of both polarizations, positions, M,
                    end markers
Step history        the last four reference steps per polarization, for the
                    pilot turn ``T``
Window halos        the last 2 · 15 lanes of each window step's input
Side delays         ``fd_ram_1r1w`` behind ``fd_carrier_delay``, the lane
                    information and the final lanes on their way through the
                    search and ML stages, written every cycle
Correction line     ``fd_ram_1r1w``, one word per finished block: ``z''``,
                    errors, corrections and slips of both polarizations
Slip records        reference position, crossing point and quarter turns of
                    the corrections of the last ``CPR_BACK_BLOCKS`` + 1
                    blocks, per polarization
Tag line            ``fd_ram_1r1w``, the tag and frame tag of every block,
                    read with its finished block
==================  ==========================================================

The unit top keeps the look-ahead counts, the pilot stage lanes, the output
lanes and the realignment, and its other parts are modules of their own.

============================  ================================================
Module                        Content
============================  ================================================
``fd_carrier_frame``          input register, configuration copies, masks,
                              PRBS, known lanes, blind anchors, restarts and
                              unchecked group ends
``fd_carrier_line``           control and symbol lines, the side pipeline to
                              the pilot stage and the front, and their valid
                              copies
``fd_carrier_tags``           tag line and its pipeline through the back
``fd_carrier_front``          search, ML stages and unwrapping
``fd_carrier_front_info``     lane information through the three window
                              steps
``fd_carrier_front_anchor``   header anchor angle for blind unwrapping
============================  ================================================

The lane information is 76 bits a lane, so each of its three window-step
shifters would enable about 10,900 flops (output and halo) from one valid
at LANES = 128. We split every shifter into four slices of 19 bits, each
behind a valid copy of its own that enables about 2,700 flops, in the same
way as the level shifters are split by test angle.
The copies of the first step are made in ``fd_carrier_line`` and enter the
front as ``in_slice_valid``, because the lane information reaches the front
in the cycle of its valid. The delays between the steps have no enable and
stay whole.

Valid input blocks are numbered from 0 after reset. Input block ``m``
releases output block ``m − K``, so the first ``K`` input blocks after reset
release nothing, and the blocks still in the delay line at a reset are
never output.

Look-ahead
~~~~~~~~~~

The front of the symbol path reads block ``m − K_f`` when block ``m`` has
pushed its reference phases, with ``K_f = CPR_FRONT_BLOCKS``, and the back
releases block ``m − K``. The
look-ahead is the sum of three parts, each rounded up to whole blocks:

=====================  =============================  ===================
Part                   Symbols                        Blocks (128, 16, 8)
=====================  =============================  ===================
``CPR_FRONT_BLOCKS``   (M + 1)·S + 15                 4, 25, 50
``CPR_HALO_BLOCKS``    (1 + stages)·N = 45            1, 3, 6
``CPR_BACK_BLOCKS``    S + 15 (``CPR_INTERVAL_MAX``)  2, 9, 18
=====================  =============================  ===================

with the largest S, M, N and stages. The front part covers the pilot phase
of every symbol of the front's block: the reference after the symbol is at
most S + 15 symbols away (the last pilot of a frame and the first header
group of the next), and its average needs M more references. The halo part
is the lag of the three window steps, after which a front block is
complete. The back part holds every symbol until the reference after it
has been checked, which is at most S + 15 symbols later.

The checker asserts that a block finds the reference after it in the phase
queue when the front reads it, that no entry of a delay line is overwritten
before it is read, and that the next reference of every symbol, or the end
of its lock interval, has been written to the back when the back reads the
symbol's block.

The parts assume that no reference is missing. At LANES = 16 and 8 a drop
that removes a reference leaves the phase, slip correction and slip status
of the symbols from 45 symbols before the third reference before the removed
one up to the reference after it not specified, because the reference path
pushes a reference's phase only once the second reference after it has
arrived, whatever M. Nor is anything that is computed from those symbols,
then or later: the demapper's noise estimate and LLRs, the decision and
frequency errors fed back, the slip counts and interrupt, and the monitor's
pilot sums. The checker's look-ahead assertions do not hold after such a
drop.

At LANES = 128 this cannot happen. A drop removes a whole block, so every
block the unit receives spans 128 consecutive frame indices and holds a
reference, unless it falls in the gap of up to S + 15 symbols after the last
pilot of a frame, which holds at most one block. So when the front reads a
symbol's block, at least three of the four blocks after it hold references,
enough for the next reference and the two more that the average needs at
M = 2, and when the back reads it, one of the two blocks after it holds the
next reference.

Latency
-------

Block ``m − K`` appears on ``cpr_dm_valid`` a fixed number of cycles after
block ``m`` enters, together with its decision error, frequency error and
slip status.

==============================  ======  ==============
Path                            Cycles  Block
==============================  ======  ==============
Input to ``cpr_dm_valid``       127     ``m − K``
Input to ``cpr_eq_error``       127     ``m − K``
Input to ``cpr_foe_freq``       127     ``m − K``
==============================  ======  ==============

The figures are the same at every build size and are within ``LAT_CPR``.
The 127 cycles are 24 to the reference phases, 10 to the pilot-derotated
block, 77 through the search, ML stages and unwrapping, 7 in the output
lanes, 1 to realign the block, and 8 in the back.

Reset
-----

Reset clears every valid, the block count, the delay line pointers, the
lane history, the reference history, the phase queue, the step history,
the window halos and
the histories of the lane shifts, the unwrapping counts and carried
positions, the carried blind advance and pilot errors, the blind and
mode-change state of the last lane, the slip records and the symbol path
state. Both configuration copies load
from ``ctrl_cpr_frame_cfg`` while reset is held. Data registers and the
delay line content are not reset, because their valids and pointers are.
