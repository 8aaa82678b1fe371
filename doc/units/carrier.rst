Carrier phase recovery
======================

Carrier recovery removes the laser phase that is left after the frequency
offset estimator. In this release it is the pilot stage. Every header group
and every pilot gives a reference, the references are averaged with their
neighbours and turned into phases by a CORDIC, and each symbol is derotated
by a phase interpolated linearly between the references on either side of
it. Each block waits in a delay line until the references after it are
known, so block ``n`` leaves the unit when block ``n + K`` has been
processed, with ``K = CPR_LOOKAHEAD_BLOCKS`` (6, 36 and 71 at LANES = 128,
16 and 8).

The look-ahead is sized for the complete unit, (M + 2)·S + 3N symbols with
the halo of the blind phase search and ML stages, so those stages can be
added later without changing any delay. The blind phase search, the ML
stages, slip correction and blind mode are not built. ``blind``,
``window_n``, ``ml_stages``, ``bps_16`` and ``triangular`` are ignored, and
``slip_x`` and ``slip_y`` of ``cpr_ctrl_status`` are always 0.

The unit also returns two results upstream. The decision error of every
symbol, rotated back into the equalizer's frame, goes to the equalizer
(``cpr_eq_error``), and a frequency error from the phase steps between
references goes to the frequency offset estimator (``cpr_foe_freq``).

Formats
-------

===================  =========  ===============================================
Quantity             Width      Format
===================  =========  ===============================================
Known product ``q``  14 signed  per component, symbol times known sign pair
Reference ``r``      18 signed  per component, one pilot or a header group
Average ``A``        20 signed  per component, sum of 2M + 1 references
Reference phase      16         CORDIC angle of ``A``, fraction of a turn
Position             14         frame index of the reference's symbol
Spacing reciprocal   17         ``RS[g]``, 1.0 is 2^16
Symbol phase ``φ``   16         fraction of a turn
Error                12 signed  per component, equalizer frame
Frequency error      24 signed  frequency word units
===================  =========  ===============================================

Configuration
-------------

The unit keeps two copies of ``frame_cfg_t``. A valid block whose tag has
``commit`` set loads copy ``cfg_epoch`` from ``ctrl_cpr_frame_cfg`` when it
enters the unit, before the block is processed. Lane ``l`` of a block uses
the copy named by ``epoch[l]`` of its frame tag, and every per-lane choice
below (format, spacing, seed, M) is made when the block enters. While the
unit is in reset both copies load on every cycle. From a copy the unit takes
``format``, ``spacing``, ``seed_x``, ``seed_y`` and ``avg_m`` with these
limits:

* ``S = min(max(spacing, 16), 128)``, the spacing limits of the frame format;
* ``M = min(avg_m, 2)``;
* format code 3 is treated as QPSK.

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
blocks between unlocked ones. Each reference ``j`` is averaged with its
neighbours using the M of its own lane::

   A_j = Σ r_k        k = j − M … j + M

where a reference outside the lock interval of ``j`` counts as zero. The
reference phase ``Φ_j`` is the angle output of ``fd_cordic`` with
``IN_W = 20`` for ``(A_j.re, A_j.im)``.

Symbol phase
------------

Each lane of a locked block gets a phase from the two references around it
in its lock interval:

* ``P`` is the last reference at or before the lane (earlier lanes of the
  block, the lane itself, or an earlier block);
* ``N`` is the first reference after the lane (later lanes of the block or a
  later block).

When both exist::

   g  = min((pos_N − pos_P) mod 16384, 255)
   d  = min((i − pos_P) mod 16384, g)
   w  = d · RS[g]
   Δ  = wrap(Φ_N − Φ_P, 16)
   φ  = (Φ_P + round(Δ · w, 16)) mod 65536

with the reciprocal table ``RS[0] = 0`` and
``RS[g] = floor((131072 + g) / (2g))``, which is ``65536 / g`` rounded half
up, for ``g = 1 … 255``. The RTL computes the table from this formula when
it is elaborated. Because Δ is the wrapped difference, the phase takes the
short way between the references, and a crossing of ±π anywhere, including
between lane LANES−1 and the next block's lane 0, needs no special case.

When only ``P`` exists the phase is ``Φ_P``. When only ``N`` exists it is
``Φ_N``. When neither exists (a lock interval without references) it is 0.
At a reference lane ``d = 0``, so the lane gets exactly that reference's
phase. The distance ``g`` is clamped only when references go missing
around a dropped block.

For example at S = 16, with ``Φ_P = 0xFF00`` at index 80 and
``Φ_N = 0x0100`` at index 96, the symbol at index 84 has ``g = 16``,
``d = 4``, ``w = 16384``, ``Δ = 512`` and ``φ = 0xFF80``.

Outputs
-------

For a locked block, each symbol is derotated by its phase with the table
read at ``φ`` and the sign of ``sin`` reversed::

   z'.re = sat(round(z.re · cos + z.im · sin, 12), 12)
   z'.im = sat(round(z.im · cos − z.re · sin, 12), 12)

``cpr_dm_block`` holds ``z'``. For an unlocked block ``cpr_dm_block`` is the
input block unchanged, bit for bit. ``cpr_dm_tag`` and ``cpr_dm_frame`` are
the input tag and frame tag of the block unchanged, in both cases.

Decision error
~~~~~~~~~~~~~~

For every lane of a locked block the decision ``D`` is the known symbol on a
known lane. On any other lane each component ``x`` of ``z'`` is decided on
the grid of the lane's format, with ``u`` its unit and ``n`` levels per
dimension (2, 4 or 8)::

   k = min(max(floor(x / (2u)), −n/2), n/2 − 1)
   D = (2k + 1) · u

so a value on a threshold goes to the upper level. The error is
``e = D − z'`` (13 bits per component, exact) and is rotated back through
the carrier and NCO phases of its lane into the equalizer's frame::

   ν   = (nco.phase + ((l · nco.freq) mod 2^32 >> 16)) mod 65536
   θ   = (φ + ν) mod 65536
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

For a locked block, a pair is two consecutive references of one lock
interval whose later reference lies in the block. With ``Δx`` and ``Δy`` the
wrapped phase differences ``wrap(Φ_later − Φ_earlier, 16)`` of a pair in the
two polarizations::

   cpr_foe_freq.error = sat((Σ_pairs (Δx + Δy)) · 2^(15 − LANE_W), 24)

Over many blocks the phase advance between references adds up to LANES
symbols per block, so the result is the residual frequency in frequency word
units, averaged over both polarizations. A locked block without a pair sends
0. ``cpr_foe_freq`` is valid once for every locked block with the block's
``seq``, and never for an unlocked one.

Neither feedback output needs to appear in the cycle of its ``cpr_dm``
block. Each is valid at most once per block, in block order.

Microarchitecture
-----------------

The unit has two paths. The reference path takes each input block through
the masks and PRBS, the products, the header group sums, a log-depth
compaction of the references to ``CPR_REFS_MAX`` slots, the averaging and
one CORDIC per slot and polarization, and pushes the reference phases into
a queue in flops. The symbol path reads the delayed block from the delay
line, takes the phases around each lane from the head of the queue,
interpolates, derotates and forms the errors.

When block ``m`` has pushed its phases, block ``m − K`` is read from the
delay line. The look-ahead guarantees that every reference a lane of block
``m − K`` needs has been pushed by then, or that the end of its lock
interval has been seen. When a lock interval ends, its last two averages
are completed with zero neighbours and an end marker follows them in the
queue.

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
Phase queue         reference phases of both polarizations, positions, end
                    markers
==================  ==========================================================

Valid input blocks are numbered from 0 after reset. Input block ``m``
releases output block ``m − K``, so the first ``K`` input blocks after reset
release nothing, and the blocks still in the delay line at a reset are
never output.

Latency
-------

Block ``m − K`` appears on ``cpr_dm_valid`` a fixed number of cycles after
block ``m`` enters, and its two feedback results at their own fixed offsets.

==============================  =====
Path                            Cycles
==============================  =====
Input to ``cpr_dm_valid``       35
Input to ``cpr_foe_freq``       30
Input to ``cpr_eq_error``       38
==============================  =====

The figures are the same at every build size and are within ``LAT_CPR``.

Reset
-----

Reset clears every valid, the block count, the delay line pointers, the
lane history, the reference history, the phase queue and the symbol path
state. Both configuration copies load from ``ctrl_cpr_frame_cfg`` while
reset is held. Data registers and the delay line content are not reset,
because their valids and pointers are.
