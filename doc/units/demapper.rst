Demapper
========

The demapper turns the corrected symbols of carrier recovery into max-log
LLRs for the FEC decoder. Each dimension of a symbol gives its LLRs as a
piecewise linear function of the coordinate, scaled by the reciprocal of a
noise power that the unit estimates per polarization from the pilot errors.
Header and pilot symbols are then removed, the payload of each block is
compacted to the low lanes, and the symbols are packed across blocks into
full words of LANES symbols, at most one word per cycle.

QPSK, 16QAM and 64QAM are supported. In blind mode the quadrant of every
payload symbol is differentially coded, and the unit decodes it across
lanes and blocks and estimates the noise from decisions.

In the RTL, ``fd_demapper`` holds only instances: the input state, frame
masks and alignment (``fd_demapper_align``), one noise estimate per
polarization (``fd_demapper_noise``), the gains, ranks and symbol line
(``fd_demapper_scale``), one LLR module per lane (``fd_demapper_lane``), and
the differential decoding inputs with the compaction and packing
(``fd_demapper_output``).

Formats
-------

==================  =========  ================================================
Quantity            Width      Format
==================  =========  ================================================
Pilot error         13 signed  per component, symbol minus known symbol
Error energy        27         sum over the block's pilots
Noise power ``P``   24         mean squared pilot error magnitude
Gain ``G``          16         per copy and polarization
LLR                 6 signed   ``sat(x, 6)``, positive means bit 0
==================  =========  ================================================

Configuration
-------------

The unit keeps two copies of ``frame_cfg_t`` and loads and selects them as
carrier recovery does: a valid block whose tag has ``commit`` set loads copy
``cfg_epoch`` from ``ctrl_dm_frame_cfg`` before the block is processed, lane
``l`` uses the copy named by ``epoch[l]``. Both copies reset to the
register reset values and load from ``ctrl_dm_frame_cfg`` in the first
cycle after reset. From a copy the unit takes ``format``, ``spacing`` (limited
to 16 … 128), the seeds, ``noise_shift``, ``llr_shift`` and ``blind``. Format
code 3 is treated as QPSK.

Header, pilot and payload lanes follow the carrier recovery section (Known
symbols), with the same shared modules. A lane is payload when its block has
``lock`` set and the lane is neither a header nor a pilot symbol. An
unlocked block has no payload.

Labels
------

A symbol's label has 2 bits in QPSK, 4 in 16QAM and 6 in 64QAM. The in-phase
component carries the first half of the label and the quadrature component
the second half, and the bits of one dimension are numbered from 0 within
their half. Bit 0 of a dimension is the sign (0 for a positive coordinate).
The other bits name the magnitude level ``(2k + 1)·u`` of the coordinate, with
``k`` = 0 for the innermost level: bit ``1 + i`` is bit ``i`` of the Gray code
``k xor (k >> 1)``. This is the mapping of the channel generator.

======  ==========================  ==============================================
Format  Field                       Bit
======  ==========================  ==============================================
QPSK    0, 1                        sign of re, sign of im
16QAM   0, 1, 2, 3                  sign, magnitude bit 1 of re, then of im
64QAM   0, 1, 2, 3, 4, 5            sign, magnitude bits 1 and 2 of re, then of im
======  ==========================  ==============================================

Fields that a format does not use are zero. Along one dimension the labels of
neighbouring levels differ in one bit (bits 0, 1 and 2 of a dimension, from the
most negative level to the most positive):

======  ======================================================================
Format  Bits of each level
======  ======================================================================
16QAM   11, 10, 00, 01
64QAM   101, 111, 110, 100, 000, 010, 011, 001
======  ======================================================================

So in 64QAM bit 1 is 1 on the levels ±3u and ±5u, and bit 2 is 1 on ±5u and
±7u.

Noise estimate
--------------

For each pilot lane of a locked block the error is ``e = z − UNIT_QPSK · (a
+ jb)`` with the known sign pair of the lane. Per polarization and block::

   E = Σ (e.re² + e.im²)          over the pilot lanes
   c = number of pilot lanes

When ``c > 0`` the noise power is updated::

   m = round(E · RC[c], 16)
   P = P + rshift(m − P, noise_shift)

with ``RC[c] = floor((131072 + c) / (2c))``, that is ``65536 / c`` rounded
half up, and ``noise_shift`` from the copy of lane 0. A block without pilots
leaves ``P`` unchanged. ``P`` is 16384 after reset. The LLRs of a block use
``P`` after the update by that same block.

Gain
----

For each polarization, block and copy the unit finds a gain from ``P``
without a divider. With ``Q = max(P, 1)``:

1. ``x`` is the position of the leading one of ``Q`` (0 … 23);
2. the mantissa is ``n = floor(Q · 2^(7 − x))`` (128 … 255);
3. ``RP[n] = floor((131072 + n) / (2n))``, ``65536 / n`` rounded half up;
4. ``v = 4u · RP[n]``, with ``u`` the grid unit of the copy's format
   (``UNIT_QPSK`` = 512, ``UNIT_16QAM`` = 229, ``UNIT_64QAM`` = 112);
5. ``s = x − 7 − llr_shift``, and ``G = round(v, s)`` when ``s > 0``,
   otherwise ``G = v · 2^(−s)``;
6. ``G = min(G, 65535)``.

``G / 2^20`` is close to ``4u · 2^(llr_shift − 4) / P``, so with
``llr_shift`` = 4 one LLR step is one nat, and each further step of
``llr_shift`` halves it.

LLRs
----

Each lane uses the gain of its own copy and polarization. For a coordinate
``y`` (``re`` or ``im`` of the symbol) with magnitude ``a = |y|`` the unit
first finds the region ``r``, the number of thresholds that ``a`` exceeds
(strictly). The thresholds are ``2u`` in 16QAM and ``2u``, ``4u`` and ``6u``
in 64QAM, and ``r`` is 0 in QPSK. It then forms one term per used bit:

============  ==========  =========================================================
Bit           Format      ``t``
============  ==========  =========================================================
0 (sign)      all         ``sgn(y) · ((r + 1) · a − r · (r + 1) · u)``
1             16QAM       ``2u − a``
1             64QAM       ``|a − 4u| − 2u``
2             64QAM       ``6u − 2a`` for ``r`` = 0, ``4u − a`` for ``r`` = 1 or 2,
                          ``10u − 2a`` for ``r`` = 3
============  ==========  =========================================================

with ``sgn(y)`` = −1 for ``y < 0`` and +1 otherwise. The field is ``sat(round(t
· G, 20), 6)``, computed exactly on integers. The sign term is ``y`` in QPSK
and, in 16QAM, ``y`` when ``a ≤ 2u`` and ``2 · (y ∓ u)`` beyond.

The terms are the max-log LLRs ``(d1² − d0²) / P`` of a Gray-mapped
dimension at the scale of the gain, with ``d0`` and ``d1`` the distances to
the nearest level whose bit is 0 and 1. ``d1² − d0²`` is ``4u · t``, and it
is linear in ``a`` between two thresholds. Every term is continuous at the
thresholds, so a coordinate on a threshold gives the same field in either
region.

For example, take 64QAM, ``llr_shift`` = 4 and ``P`` = 16384, its value after
reset. Then ``x`` = 14, ``n`` = 128, ``RP[128]`` = 512, ``v`` = 4 · 112 · 512
= 229376, ``s`` = 3 and ``G`` = 28672. A coordinate ``y`` = 300 lies between
``2u`` = 224 and ``4u`` = 448, so ``r`` = 1:

======  ===========================  ============  =====
Bit     ``t``                        ``t · G``     Field
======  ===========================  ============  =====
0       2 · 300 − 2 · 112 = 376      10780672      10
1       \|300 − 448\| − 224 = −76    −2179072      −2
2       448 − 300 = 148              4243456       4
======  ===========================  ============  =====

The hard decisions 0, 1, 0 name the level +3u. A coordinate ``y`` = −700 has
``r`` = 3 and gives ``t`` = −1456, 28 and −280, so the fields −32 (saturated),
1 and −8, which name −7u.

Blind mode
----------

A lane whose copy has ``blind`` set is a blind lane. Header, pilot and
payload lanes are the same as in pilot mode, and the pilots stay QPSK
symbols with their PRBS values. Only the payload is differentially coded.

Differential code
~~~~~~~~~~~~~~~~~

The quadrant of a point follows the signs of its coordinates, with the sign
bits ``(s_re, s_im)`` of the labels:

==========  ========  ========
Quadrant    re        im
==========  ========  ========
0           ≥ 0 (0)   ≥ 0 (0)
1           < 0 (1)   ≥ 0 (0)
2           < 0 (1)   < 0 (1)
3           ≥ 0 (0)   < 0 (1)
==========  ========  ========

so a quarter turn adds one to the quadrant. ``G(s_re, s_im)`` is the
quadrant of the row with those bits.

In blind mode the transmitter takes the two sign bits of a payload label as
data. For the payload symbols of one polarization in frame order, skipping
header and pilots, it sends quadrant::

   Q(k) = (Q(k − 1) + G(s_re(k), s_im(k))) mod 4

with ``Q = 0`` before the first payload symbol of each frame (index 65).
The magnitude bits place the point in quadrant 0, at the levels they name
on re and im, and that point is turned by ``Q(k)`` quarter turns. So in
quadrants 1 and 3 the in-phase coordinate carries the level of the
quadrature magnitude bits and the other way round.

The demapper reverses this on every blind payload lane. With ``y`` the
received symbol, its quadrant is ``R(k) = G(y.re < 0, y.im < 0)``, and
the LLR fields are first formed as in pilot mode. Then:

1. When ``R(k)`` is odd, the magnitude fields of re (bits 1 and 2 of the
   first half) and of im (bits 1 and 2 of the second half) change places.
2. The difference ``D = (R(k) − R(p)) mod 4`` against the reference ``p``
   gives the hard bits ``(d_re, d_im)`` of the row of quadrant ``D``.
3. With ``μ`` the least of 31 and the magnitudes of the sign fields of ``k``
   and ``p`` (four fields), the sign field of re becomes ``μ`` when
   ``d_re = 0`` and ``−μ`` when ``d_re = 1``, and that of im likewise.

The reference ``p`` of a payload lane is the previous payload lane in
arrival order, in the same block or an earlier one, which is the previous
symbol of the packed output stream. A fixed reference with ``R(p) = 0``
and sign field magnitudes of 31 (so only ``k`` limits ``μ``) takes its place
for the payload symbol of frame index 65, and for the first payload symbol
after reset or after an unlocked block. The first payload symbol of a frame
is therefore decoded against quadrant 0, which carrier recovery sets at the
header, and the first one after a loss of lock or a lock in the middle of a
frame against the same fixed reference, which may cost that one symbol. A
dropped block needs no special case, because the frame is marked damaged.
Both polarizations decode in the same way, each with its own quadrants and
magnitudes.

``blind`` may change in traffic. The change lands on frame index 0, so the
first blind payload symbol after a change from pilot mode is the one of
index 65, which is decoded against the fixed reference, and the payload
symbols of the last blind frame before a change to pilot mode are decoded
as usual. No other state is needed for the change.

A quarter-turn error of the carrier phase turns ``R`` of a symbol and of
its reference alike, so it costs nothing, and a slip between two symbols
costs the quadrant bits of one symbol. The magnitude LLR ``μ`` is the
max-log bound of the least reliable of the four sign decisions.

For example, take 16QAM with two consecutive payload symbols ``p`` at
``(−250, 40)`` and ``k`` at ``(−30, −400)``, both with field magnitudes
below 31. ``R(p) = 1`` and ``R(k) = 2``, so ``D = 1`` and the quadrant bits
of ``k`` are (1, 0). ``R(k)`` is even, so the magnitude fields stay.

Noise estimate in blind mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On a blind pilot lane the known symbol of the noise estimate is replaced by
the QPSK decision of the symbol, ``UNIT_QPSK · (sgn(z.re) + j·sgn(z.im))``
with ``sgn(0) = +1``. The pilot lanes, the count ``c`` and the update are
the same as in pilot mode. A decision does not depend on the quadrant of
the carrier phase, which in blind mode is only known up to the header
anchor and its slips.

Payload packing
---------------

The payload lanes of a block keep their order and move to the low lanes of
a compacted vector, whose length ``c`` is the payload count. A packing
buffer of fewer than LANES symbols holds what is left from earlier blocks.
The block's symbols are appended after them. When the buffer then holds at
least LANES symbols, the first LANES leave as one word with
``dm_fec_lane_mask`` all ones, and the rest stay. A block therefore gives at
most one word. The X and Y LLRs of a symbol sit in the same lane of
``dm_fec_llr.x`` and ``dm_fec_llr.y``.

``dm_fec_frame_start`` is set on the word that holds the payload symbol of
frame index 65, and ``dm_fec_start_lane`` is its lane in the word (0 when
the flag is clear).

Damaged frames
--------------

Each payload symbol carries a damaged bit, and ``dm_fec_damaged`` is the OR
of the damaged bits of the symbols in the word. The unit keeps one state bit
``D`` for the frame in progress, which is 0 after reset. For each locked
block, in order:

1. ``D`` clears if lane 0 has frame index 0, and then sets if the block's tag
   has ``drop`` set.
2. Every payload symbol on a lane before the block's next frame index 0 takes
   ``D`` as its damaged bit. If the block holds a frame index 0 on a later
   lane, ``D`` clears there, and the symbols from that lane on are not
   damaged.
3. If ``drop`` is set, every symbol that is still in the packing buffer when
   the block's symbols join it becomes damaged as well.

An unlocked block clears ``D``. So the frame in which the drop was seen is
marked from the drop to its end, including what was still waiting in the
buffer, while words that left before the drop are not marked.

Flush and lock
--------------

No word is produced while the frame synchronizer is unlocked. The first
valid block with ``lock`` clear after a locked one flushes the buffer: if it
holds ``b > 0`` symbols they leave as one word in lanes 0 … b−1 with
``dm_fec_lane_mask`` set on those lanes, with the frame start and damaged
flags by the rules above, and the buffer empties. Lanes outside the mask are
not defined. The reset of the datapath clears the buffer at once, and its
content is lost, because the interface specification holds ``fec_valid`` low
while reset is asserted.

Commit done
-----------

A marked block (``commit`` set) arms the unit with its ``cfg_epoch``. The
first block, the marked block included, whose ``epoch[0]`` equals the armed
copy is the first block that uses the new copy on lane 0. When its LLRs
leave the LLR stage, ``dm_ctrl_status.commit_done`` is 1 for one cycle and
the unit disarms. The marker alone is not enough, because lanes before a
frame start in a later block may still use the old copy. A new marker
re-arms the unit with its own copy.

``dm_ctrl_status.frame_out`` is 1 for one cycle with every word that has
``dm_fec_frame_start`` set.

Microarchitecture
-----------------

Stages are counted from the input registers, which are stage 1. Every stage
follows the stage rules of the datapath section at LANES = 128, and the
stage count is the same at every build size.

==============  ==============================================================
Stages          Work
==============  ==============================================================
2 to 6          frame masks and PRBS bits
7               pilot errors, pilot count levels 0 and 1
8               squared errors, count levels 2 and 3
9 to 12         block energy over 2·LANES squares, two adder levels per stage,
                count levels 4 to 6 and the count reciprocal ``RC[c]`` (stage 11)
13              mean ``m``, one multiply
14              ``m`` split at ``noise_shift``
15              noise power update
16, 17          leading one and mantissa, first by byte, then within the byte
18, 19          ``4u · RP[n]`` from a constant table per format, first by
                ``n[3:0]``, then by ``n[6:4]``, and the exponent ``s``
20, 21          ``v`` shifted right by ``s − 1``, then the rounding add and the
                clamp, which give ``G``
22 to 24        lane stages: the products ``y · G`` and the regions, the terms,
                the saturation and placing of the fields
25 to 28        compaction and packing
==============  ==============================================================

The noise update is a loop of one cycle, because every block with pilots
updates ``P`` and the next block reads it. We form it as::

   P = P − (P >> k) + (m >> k) − b

where ``b`` is 1 when the low ``k`` bits of ``m`` are below those of ``P``.
This equals ``P + rshift(m − P, k)`` exactly, and it keeps one selection and
one carry chain in the loop, with ``m >> k`` and the low bits of ``m`` taken a
stage earlier.

``s`` is at most 16 (``x`` ≤ 23), so ``round(v, s)`` is formed as ``((v >>
(s − 1)) + 1) >> 1``, a 16:1 selection and then an add. When ``s ≤ 0`` the
gain clamps, because ``v`` is at least 4 · 112 · 257.

In stage 22, while the lanes multiply by ``G``, each copy and polarization
forms the level products ``c·u·G`` for ``c`` = 2, 4, 6, 10 and 12 (only ``c``
= 2 in 16QAM), one constant multiply each. A lane then forms each term as its
product ``y · G`` times 1 to 4, plus or minus one level product, plus the
rounding half ``2^19``, and keeps bits 31:20. The 64QAM bit 1 term folds the
magnitude of ``y · G ∓ 4u·G`` first, so it takes two adder levels.

The symbols and their sideband (copy per lane, damaged and start bits, payload
mask, flush, drop and commit marks, copy fields) wait in an ``fd_ram_1r1w``
delay line from stage 6 to stage 21. A second, narrower delay line holds the
copy fields and the payload mask from stage 6 to stage 17, where the gains
need the fields. There the payload ranks start: for each lane the number of
non-payload lanes before it, a prefix sum in log depth with a register after
every two adder levels, which is ready at stage 21 and travels with the
sideband to the packing stages.

The blind quadrants ``R`` are formed from the symbol signs when the symbols
leave the delay line, and travel with the lane sideband. At the packing
input each blind symbol gets its magnitude fields turned back and its
``min(31, |sign re|, |sign im|)`` per polarization, which travel through the
network with the symbol. Consecutive payload symbols are neighbours in the
packed stream, so the merge stage decodes every lane of the word against
the lane before it, and lane 0 against the last lane of the previous word,
which it keeps. No stage is added for it.

The compaction network works on a vector of 2·LANES positions. Payload symbols
start in the upper half and each moves down by LANES minus the packing offset
plus its rank, so a single pass both compacts the block and places it behind
the symbols already in the buffer. The first packing stage adds the offset,
the next two run four network levels each, and the last merges the block with
the buffer and sends a word.

Latency
-------

==============================================  =======
Path                                            Cycles
==============================================  =======
``cpr_dm_valid`` to ``dm_fec_valid``            28
``cpr_dm_valid`` to ``commit_done``             24
==============================================  =======

The first figure is counted from the block that completes the word, or from
the unlocked block that flushes it. Both are the same at every build size and
within ``LAT_DM``.

Reset
-----

Reset clears every valid, the packing buffer and its flags, the damaged
state, the commit arming and the lock history, and sets ``P`` to 16384. Both
configuration copies reset to the register reset values and load from
``ctrl_dm_frame_cfg`` in the first cycle after reset.
