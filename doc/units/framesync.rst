Frame synchronizer
==================

The frame synchronizer finds the 64-symbol headers of both polarizations,
keeps frame lock with a flywheel and attaches the frame sideband that every
later unit uses. Each received polarization is correlated against both
header references at every lane offset of a block, on reduced-precision
symbols and with adders only. Because a header that starts late in a block
reaches into the following blocks, block n is decided when block
n + W − 1 arrives, where W is ``FS_WINDOW_BLOCKS``, and the data is delayed
to match.

In the RTL, ``fd_framesync`` holds only instances: the window, delay line
and block sideband (``fd_framesync_window``), one correlator per lane offset
(``fd_framesync_offset``) and the flywheel (``fd_framesync_flywheel``).

Window and numbering
--------------------

Valid input blocks are numbered n = 0, 1, 2 … from reset. Lane ``l`` of
block n sits at stream position ``n·LANES + l``. A candidate ``(n, o)`` is a
header that starts at lane ``o = 0 … LANES−1`` of block n, and its 64
symbols are the stream positions ``n·LANES + o + j`` for ``j = 0 … 63``,
which lie in blocks n to n + W − 1. All LANES candidates of block n are
evaluated once block n + W − 1 has arrived, and then block n leaves the
unit. The window ignores drops: after a dropped block the stream positions
simply continue.

=========================  =====  =====  =====
Quantity                   8      16     128
=========================  =====  =====  =====
``FS_WINDOW_BLOCKS`` (W)   9      5      2
Look-ahead blocks (W − 1)  8      4      1
=========================  =====  =====  =====

Reduced precision
-----------------

Each symbol component ``x`` (12 bits) is cut to its top two bits and read as
a midrise level::

   q(x) = 2 · rshift(x, 10) + 1        (one of −3, −1, 1, 3)

The reduced symbol is ``ρ = q(re) + i·q(im)``. A QPSK header symbol at the
nominal ±512 becomes ±1 ± i exactly.

Header references
-----------------

The references come from the PRBS of the frame format in the interface
specification, restarted with the polarization's seed. With ``b[0] …
b[127]`` the first 128 output bits, header symbol ``j`` is::

   h[j] = (1 − 2·b[2j]) + i·(1 − 2·b[2j + 1])

``hX`` uses ``seed_x`` and ``hY`` uses ``seed_y``.

Correlation and hit
-------------------

For candidate ``(n, o)``, received polarization ``p`` (X or Y) and reference
``r`` (X or Y)::

   c[p, r] = Σ ρp[n·LANES + o + j] · conj(hr[j])
   E[p]    = Σ |ρp[n·LANES + o + j]|²

with both sums over ``j = 0 … 63``. All values are exact integers, so
``|c.re|`` and ``|c.im|`` are at most 384 and ``E`` lies between 128 and
1152. The candidate is a hit for ``(p, r)`` when::

   2 · |c[p, r]|² > threshold · E[p]

with the 8-bit ``threshold`` of ``fs_cfg_t``. By the Cauchy–Schwarz bound
``|c|² ≤ 128·E``, so the threshold is the normalized correlation
``|c|² / (128·E)`` in units of 1/256. For example a clean header in
quadrant 0 gives ``c = 128`` and ``E = 128``, which is a hit for every
threshold up to 255. Noise alone gives a normalized correlation of about
1/64 on average, and the largest sidelobe of the default headers about 0.04.

The quadrant of a correlation follows the signs of ``u = c.re − c.im`` and
``v = c.re + c.im``:

=========  =========  ========
u < 0      v < 0      quadrant
=========  =========  ========
no         no         0
yes        no         1
yes        yes        2
no         yes        3
=========  =========  ========

Quadrant ``k`` means the received header is turned by about ``k`` quarter
turns against its reference.

Per-block results
-----------------

The four pairs are called X-on-X (``hX`` against the X output), Y-on-Y,
X-on-Y and Y-on-X. For each pair and block the unit finds whether any of
the LANES candidates is a hit, the lowest such lane, and the quadrant of
the correlation at that lane. A candidate is aligned when it is a hit for
both X-on-X and Y-on-Y, because both headers then start on the same
symbol. The lowest aligned lane of the block is called ``a``.

Flywheel
--------

The flywheel holds ``lock``, a hit count, a miss count and ``next``, the
frame index for lane 0 of the next block (14 bits). All are 0 after reset.
With ``K = max(lock_hits, 1)`` and ``M = max(unlock_misses, 1)``, each
block n is processed in this order:

1. ``idx = (next + (drop ? LANES : 0)) mod 16384``. A dropped block before
   this one moves the frame on by LANES symbols.
2. The expected header lies in this block when ``e = (16384 − idx) mod
   16384`` is below LANES, and ``expected_hit`` is true when candidate
   ``(n, e)`` is aligned.
3. While locked, at an expected header a miss raises the miss count and a
   hit clears it. When the raised count is M or more, ``lock`` and the
   miss count clear.
4. While unlocked with a non-zero hit count, at an expected header a hit
   raises the hit count, and when the raised count is K or more, ``lock``
   sets and the hit count clears. A miss clears the hit count.
5. The search runs when the unit was unlocked at the start of the block and
   either its hit count was 0 then or step 4 missed. If the block has an
   aligned lane ``a``, then ``idx = (16384 − a) mod 16384``, the hit count
   becomes 1, and with K = 1 ``lock`` sets at once and the hit count clears.
6. ``next = (idx + LANES) mod 16384``.

The block leaves with ``lock`` and ``idx`` as they are after these steps,
so the block that holds the K-th header is already locked and carries the
index 0 at the header's lane. Between searches the index rises by exactly
LANES per block, plus LANES on a drop, whether locked or not.

As an example at LANES = 16 with K = 2, suppose block 100 is the first
block with an aligned candidate, at lane 5. Block 100 gets index 16379 and
block 101 index 11. The next expected header is in block 1124 at lane 5,
and if that is a hit, block 1124 is the first locked block.

Frame sideband
--------------

``fs_cpr_frame`` carries ``lock``, ``index = idx``, one epoch bit per lane
and ``cfg_epoch``. The unit keeps two more state bits, ``epoch`` (the copy
in use at the end of the last block) and ``newest`` (the copy that the last
marker loaded). Both are 0 after reset. After the flywheel step of block n:

1. ``cfg_epoch = not newest``. If the block is marked, ``newest`` is
   inverted, so the marked block tells the later units to load the idle
   copy.
2. If ``epoch`` equals ``newest``, every lane gets ``epoch``.
3. Otherwise, if the block is unlocked, every lane gets ``newest`` and
   ``epoch = newest``. This is the unlocked case of a commit, where the
   marked block itself switches, and it also ends a pending switch when
   lock is lost.
4. Otherwise, if the block holds frame index 0 at lane ``s = (16384 − idx)
   mod 16384 < LANES``, lanes below ``s`` get ``epoch``, lanes from ``s``
   up get ``newest``, and ``epoch = newest``. A frame start inside the
   marked block counts.
5. Otherwise every lane gets ``epoch``.

``cfg_epoch`` is driven on every block, and the later units use it only on
a marked block. ``fs_cpr_block``, ``fs_cpr_tag`` and ``fs_cpr_nco`` are the
input block, tag and NCO tag unchanged.

Configuration
-------------

The unit uses ``threshold``, ``lock_hits``, ``unlock_misses`` and the two
seeds. It loads them from ``ctrl_fs_cfg`` and ``ctrl_fs_frame_cfg`` when a
marked block arrives, and it applies them to the first window that contains
that block. So a marker on block m changes the candidates of blocks
m − W + 1 and later, while the sideband switches by the epoch rule above
from block m on. Only the seeds of the newest copy are needed here, because
a header after a commit always belongs to the new copy, so the unit keeps
one set of references and no second copy. The later units keep both copies
of ``frame_cfg_t``. Reset sets the settings to the register reset values
and the references to those of the default seeds, and both load from the
active configuration in the first cycle after reset.

Header report
-------------

``fs_ctrl_status`` reports a pair of headers, one from each reference on
opposite outputs, so that control can correct a swap or a skew. There are
two orientations. Straight pairs X-on-X (called A) with Y-on-Y (called B),
and swapped pairs X-on-Y (A) with Y-on-X (B). For each orientation the unit
remembers an unpaired A and an unpaired B of the previous block (lane and
quadrant). With ``la`` and ``lb`` the lowest hit lanes of block n, a pair
is formed at block n by the first rule that applies:

1. A and B both in block n, with ``d = lb − la``.
2. A in block n and a remembered B with lane above ``la``, with
   ``d = lb − LANES − la``.
3. B in block n and a remembered A with lane above ``lb``, with
   ``d = lb + LANES − la``.

So the two headers of a pair are less than LANES symbols apart, and ``d``
is the position of the Y reference's header minus that of the X
reference's. When a pair forms, both memories of that orientation clear.
Otherwise each memory takes the hit of block n for its side, or is empty
when there is none. Each orientation keeps its own memories whatever the
other one does.

When a pair forms in block n, ``header_found`` is high for one cycle with
that block's output, and the held fields are updated. If both orientations
pair in one block the straight pair is reported.

==================  ================================================================
Field               Meaning
==================  ================================================================
same_header         one cycle, with an unlocked block where a same-header pair formed
lock                ``lock`` of the last output block
locked_event        one cycle, with the first locked block
unlocked_event      one cycle, with the first unlocked block after lock
header_found        one cycle, with the block where a pair formed
swap                held, 1 when the last pair was swapped
lane_distance       held, ``d`` of the last pair
quadrant_x          held, quadrant of the last pair's header on the X output
quadrant_y          held, quadrant of the last pair's header on the Y output
==================  ================================================================

The header on the X output is A for a straight pair and B for a swapped
pair. Only aligned straight pairs can lock, and the report carries no
weight in the flywheel.

Same-header report
------------------

When both outputs carry the same transmitted polarization, one header
reference correlates on both outputs and the other on neither. The unit
reports this with ``same_header``, and control answers it with a reload of
the equalizer's Y row (see the control and equalizer sections).

Two more orientations are paired by the rules of the header report, each
with its own two memories. Same-X pairs X-on-X (A) with X-on-Y (B), and
same-Y pairs Y-on-X (A) with Y-on-Y (B). So ``d`` is the position of the
header on the Y output minus its position on the X output. On top of its
own condition, each of the three rules needs ``−7 ≤ d ≤ 7``, the largest
lag that the 15 T/2 taps of the equalizer can put between its outputs. A
rule whose ``d`` lies outside does not apply, and the next rule is tried.
As in the header report, both memories of the orientation clear when a pair
forms, and otherwise each takes the hit of block n for its side or is empty.
The hits are the ones defined above, at every lane offset and with the same
``threshold``.

``same_header`` is high for one cycle with the output of block n when all
of these hold:

* a same-X or a same-Y pair forms in block n,
* no straight and no swapped pair forms in block n,
* block n leaves unlocked (``lock`` after the flywheel step is 0).

Because the memories clear when a pair forms, one header seen on both
outputs gives at most one pulse, also when its two hits fall into different
blocks. While the outputs stay on one polarization, every following header
gives one more pulse, one frame apart. A block that also pairs the two
references shows both polarizations. That is typically a mixture before CMA
has separated the outputs (at a 45° rotation every output carries both
headers at half power), and a reload would not cure it. A locked block
never raises the pulse, because its X and Y headers were found aligned at
the expected lane, so a sidelobe hit on a working slice cannot start a
reload.

For example, at LANES = 16 the X output may carry the X header from lane
15 of block 200 and the Y output the same header one symbol later, from
lane 0 of block 201. Block 200 leaves its X-on-X hit in memory A of same-X,
block 201 pairs it by rule 3 with ``d = 0 + 16 − 15 = 1``, and
``same_header`` is raised with block 201.

The same-header orientations carry no weight in the flywheel, and they
change neither ``header_found`` nor the held fields. The reload builds
the Y row as the orthogonal of the X row, so the Y output takes the
polarization that the X output does not carry. With the X header on both
outputs the slice then runs straight. With the Y header on both it runs
swapped, and the next header gives a swapped pair, which software corrects
with a row exchange as for any swap. A row exchange alone cannot cure a
same-header state, because both rows carry one polarization.

The rule does not keep out every mixture. Before CMA has separated the
outputs, one reference can pair on both outputs in a block where the other
forms no straight or swapped pair. In ``top_e2e_rotation_dgd_half`` this
happens at 45° with half a symbol of DGD (channel seed 5): the pulse comes
with block 20, right after the reset, and control reloads the Y row on block
358 while CMA is still running. The reload then rebuilds the Y row from a
half-converged X row, and in that run the slice still locked after two
corrections, like every other angle of the sweep.

Pipeline
--------

Block n enters in cycle 0 of its own arrival and waits in the window. The
cycles below count from the arrival of block n + W − 1. Each correlation
component is formed from population counts. With the terms written as
``2v + 1`` for a two-bit level ``v``, a reference sign only inverts ``v``,
so a component is ``2·(P0 − 2·P1) + 128`` where ``P0`` and ``P1`` count
the ones among the low and the sign bits of its 128 terms. The full-precision
block, tag and NCO tag wait in an ``fd_ram_1r1w`` delay line of
``2^⌈log2(W + 9)⌉`` entries (16, 16 and 32 at LANES = 128, 16 and 8), and
only the reduced symbols and the ``drop`` and ``commit`` bits of the window
are kept in flops.

=====  ===================================================================
Cycle  Work
=====  ===================================================================
0      input, window shift, settings and references
1      sign of each term, bit counts over 8 terms
2      bit counts over 32 terms
3      bit counts over 128 terms
4      correlation and energy from the counts
5      squares, threshold times energy, quadrant
6      hit compare
7      lowest lanes, quadrant select, expected lane select
8      flywheel, sideband, header and same-header reports, delay line read
9      output registers
=====  ===================================================================

``fs_cpr_valid`` and the status follow the arrival of block n + W − 1 by 10
cycles at every size, against a budget of ``LAT_FS`` = 16. The first W − 1
blocks after reset leave no block when they arrive.

Reset
-----

Reset clears every valid, the window count, the flywheel, ``epoch``,
``newest``, the pair memories of all four orientations and the status. Blocks that were waiting in
the window are lost. The settings and references reset to the register
reset values and load from the active configuration in the first cycle
after reset. The window symbols, the delay line and
the data pipeline registers are not reset, because their valids are.
