Frequency offset estimator
==========================

The estimator removes the carrier frequency offset that is left after the
equalizer. A 32-bit NCO advances by one frequency word per symbol, so each
block gets LANES phases, and both polarizations of a lane are derotated by
that lane's phase with the shared sine and cosine table. The frequency word
is a configured base plus a tracking integrator that carrier recovery drives
with its frequency error, taken from the pilots or, in blind mode, from the
advance of the blind phase. One block is accepted per cycle with a fixed
latency.

For acquisition the unit also has a minimum-distance frequency search. A
``search_start`` captures 128 symbols of the X polarization, and a search
engine beside the datapath scores trial frequencies across the ±4 GHz range
on that capture, first with the coarse step and then with the fine step
around the best coarse trial. The winning word becomes the base frequency
on a block a fixed count after the start. Traffic keeps flowing and keeps
being derotated while the engine runs, and without a ``search_start`` the
search changes nothing.

In the RTL, ``fd_freq`` holds only instances: the word, NCO and block
pipeline (``fd_freq_nco``), the search engine (``fd_freq_search``), the
feedback buffer (``fd_freq_feedback``) and one derotation module per lane
(``fd_freq_lane``).

Formats
-------

==================  =========  =================================================
Quantity            Width      Format
==================  =========  =================================================
Frequency word      32 signed  turns per symbol times 2^32
Integrator          32 signed  same unit as the frequency word
Phase accumulator   32         unsigned fraction of a turn, modulo 2^32
Lane phase          16         top 16 bits of the lane's accumulator value
Frequency error     24 signed  ``cpr_foe_freq.error``, frequency word units
Search steps        24         unsigned, frequency word units
Trial word          32 signed  exact, never beyond ±94 · (2^24 − 1)
Captured symbol     12 signed  per component, as received
Symbol distance     23         unsigned, exact
Pass sum            30         unsigned, exact sum of 128 distances
==================  =========  =================================================

Phases are taken modulo 2^32 and wrap freely. The frequency word and the
integrator saturate instead (``sat32(x)`` clamps to −2^31 … 2^31 − 1), so a
base near the edge of the range plus a large tracked correction stays at
the edge rather than jumping to the opposite sign. For reference, 4 GHz at
42.67 GBd is a word of about 4.03 · 10^8, and the word saturates at
±21.3 GHz. Note that the integrator has its own limit, so while the word is
held at the edge the integrator can keep winding up, and it must unwind by
the same amount before the word leaves the edge.

Configuration
-------------

The unit keeps one copy of ``foe_cfg_t``. A valid block whose tag has
``commit`` set loads the copy from ``ctrl_foe_cfg`` before the block is
processed, so the marked block is the first one that uses the new
``freq_base``, ``track_enable`` and ``ki_shift``. Reset sets the copy to
the register reset values (``freq_base`` 0, tracking on, ``ki_shift`` 8),
and the copy then loads from ``ctrl_foe_cfg`` in the first cycle after
reset, so it starts from the active registers without sampling the reset
as data.

Per-block processing
--------------------

The unit keeps two state values, the integrator ``I`` and the phase
accumulator ``A``. Both are 0 after reset. For each valid input block, in
order:

1. The copy is loaded if the block is marked, with ``freq_base`` taken
   from the search result instead while a landed result is pending (see
   "Result and commits that meet"). On the landing block of a search,
   ``freq_base`` of the copy then takes the search result, so the result
   wins over a commit on the same block.
2. The applied error ``e`` is found (see Feedback below).
3. The integrator is updated::

      I = track_enable ? sat32(I + round(e, ki_shift)) : 0

   ``round(e, ki_shift)`` is exact on the 24-bit error before the sign
   extension, and ``round(e, 0) = e``. On the landing block of a search
   ``I = 0`` instead, and that block's error is discarded.
4. The block's frequency word and start phase are::

      f  = sat32(freq_base + I)
      φ0 = A

5. The accumulator advances to the next block::

      A = (A + LANES · f) mod 2^32

6. Lane ``k = 0 … LANES−1`` gets the phase::

      p[k] = ((φ0 + k · f) mod 2^32) >> 16

7. Each symbol ``z`` of lane ``k``, X and Y alike, is derotated with
   ``(cos, sin)`` from ``fd_trig`` at ``p[k]``::

      out.re = sat(round(z.re · cos + z.im · sin, 12), 12)
      out.im = sat(round(z.im · cos − z.re · sin, 12), 12)

   This is the rotation rule of the datapath specification with the sign of
   ``sin`` reversed, so the table is read at ``p[k]`` and never at
   ``−p[k]``.

Idle cycles change no state. While ``track_enable`` is 0 the integrator is
held at zero, so the word equals ``freq_base`` exactly. Software that wants
to freeze a tracked frequency reads the word from the status and writes it
to ``freq_base`` before it clears ``track_enable``.

Feedback
--------

Carrier recovery sends one ``freq_fb_t`` per locked block, tagged with that
block's ``seq``, in pilot and in blind mode alike. The error is a frequency correction in frequency-word
units. It is positive when the residual carrier phase advances from symbol
to symbol, because the unit adds it to the NCO.

A result measured on the block with sequence ``s`` is applied to the input
block whose ``seq`` is ``(s + DELAY_FREQ) mod 1024``. The applied error of a
block is that result's ``error`` if the result has arrived since reset and
has not yet been applied, and 0 otherwise. In particular the first
``DELAY_FREQ`` blocks after reset apply 0, and so does a block whose result
never came. A result that arrives in the same cycle as its block is applied.

The results wait in a buffer of ``FB_DEPTH = 2^⌈log2(DELAY_FREQ + 1)⌉``
entries (256 at every build size), addressed by the low bits of the target
``seq``. Each entry keeps the full target ``seq`` and a
pending flag. A block reads its entry, uses it only when the flag is set
and the stored ``seq`` equals its own, and clears the flag. A result must
arrive no later than its target block, which ``DELAY_FREQ`` guarantees, and
the checker asserts that no result is older than ``DELAY_FREQ`` blocks when
it arrives.

Frequency search
----------------

Start and capture
~~~~~~~~~~~~~~~~~

A search starts on every marked block whose loaded copy has
``search_start`` set. The marked block is search block 0, and every later
valid input block counts one up. A search that is still running on that
block is abandoned. It has no landing block, so it loads no result into the
NCO and gives no ``search_done``, on that block or later, and the new search
captures and scores as if no search had run. A result that has already
landed and waits for control's copy (Result and commits that meet, below)
stays pending. The capture holds the X symbols of the first 128
symbol slots from block 0 on, as received on ``eq_foe_block.x`` before
derotation::

   z[n] = x of lane (n mod LANES) of search block ⌊n / LANES⌋,  n = 0 … 127

This is one block at LANES = 128, 8 blocks at 16 and 16 blocks at 8. The
search also keeps ``search_coarse``, ``search_fine`` and the frame format
as loaded on block 0, so a commit during the search does not change its
steps or its grid. The format comes on ``ctrl_foe_format``, the
``FRAME_FORMAT.FORMAT`` field of the active registers.

While the capture fills, the unit also sums the magnitudes of its
components::

   A = Σ (|z[n].re| + |z[n].im|)  over n = 0 … 127

with ``|−2048| = 2048``, so ``A`` is below 2^20. It sets the grid of the
16QAM and 64QAM metric below.

A search is running from block 0 up to the block before its landing block.
A ``search_start`` on the landing block itself starts a new search, whose
block 0 is that landing block, and the earlier search still lands there.

Trials
~~~~~~

With coarse step ``C`` and fine step ``F`` there are 179 coarse trials and
11 fine trials, 190 in all, tested in this order::

   coarse trial i = 0 … 178:   w = (i − 89) · C
   fine trial   j = 0 … 10:    w = c* + (j − 5) · F

where ``c*`` is the word of the winning coarse trial. Every trial word is
exact in 32 bits. The default ``C`` of 45 MHz reaches ±4.005 GHz and the 11
fine trials cover ±22.5 MHz, one coarse step, around ``c*``.

Because the capture is taken before the NCO, a trial word is a total
frequency word in the same unit as ``f``, and the winning word can be used
as the base directly.

Metric of one trial
~~~~~~~~~~~~~~~~~~~

For trial word ``w`` the ramp phase of symbol ``n`` is the top 16 bits of
``n · w`` taken modulo 2^32. The common phase of the capture is then found
by a search over the quarter turn with ``A`` test angles ``b = 0 … A−1``,
spaced 2^14 / ``A`` apart. The coarse trials use ``A`` = 4 (1/16 turn) and
the fine trials ``A`` = 32 (1/128 turn)::

   r[n]    = ((n · w) mod 2^32) >> 16
   q[n, b] = (r[n] + (16384 / A) · b) mod 2^16

Each captured symbol is derotated by ``q[n, b]`` with exactly the rule of
step 7 above (``fd_trig`` at ``q[n, b]``, rounding by 12 bits and saturation
to 12 bits) into ``v[n, b]``. The distance is taken to the nearest point of
a grid of the frame's format, one component at a time::

   d[n, b] = e(|v.re|)^2 + e(|v.im|)^2

with ``|−2048| = 2048``. For QPSK the grid is fixed at ±``UNIT_QPSK``, and
``e(a) = a − 512``. For 16QAM and 64QAM it is measured from the capture,
with unit ``g = A >> 9`` for 16QAM and ``g = A >> 10`` for 64QAM (the mean
component magnitude is ``2g`` and ``4g`` on the nominal grid). The points
lie at the odd multiples of ``g``, up to ``3g`` and ``7g``, and::

   k    = number of j = 1 … K with a ≥ 2 · j · g     (K = 1 or 3)
   e(a) = a − (2 · k + 1) · g

For example, 64QAM with ``A = 114688`` gives ``g = 112``, and a component
``a = 530`` passes the thresholds 224 and 448 but not 672, so ``k = 2`` and
``e = 530 − 560 = −30``. Each error lies in −1024 … 2048, so ``d`` is below
2^23 for every format.

We measure the 16QAM and 64QAM grid because CMA leaves their output gain off
nominal by up to about 15% in noise (see the equalizer section), which puts
the outer points half a grid step from a fixed grid and lets the wrong trial
win. The mean magnitude follows that gain and needs no multiplier or
square root. QPSK keeps its fixed grid, because its constant modulus holds
the gain at the grid. The reference paper, Hardware Efficient Carrier
Recovery Algorithms for Single-Carrier QAM Systems (section Two-stage MDE
based blind frequency recovery algorithm), likewise takes its decisions in
the signal's own format. The pass sum and the trial metric are::

   S[b] = Σ d[n, b]  over n = 0 … 127
   M    = min(S[0], S[1], … S[A−1])

No step rounds or saturates apart from the derotation itself.

The fine trials need the finer angles because one fine step turns the ramp
by only 128 · ``F`` / 2^32 over the capture, about 1/74 turn at the default
``F``. With angles 1/16 turn apart, the right trial held up to 1/32 turn
away from its best phase scores worse than a neighbour whose ramp passes
through that phase, so the result can be several fine steps off. At 1/128
turn the angle error stays below the ramp of one fine step. The coarse
trials only have to bring the right word within the fine range, and four
angles are enough for that.

Winner and result
~~~~~~~~~~~~~~~~~

Among the coarse trials the least ``M`` wins, and on equal ``M`` the
earlier trial in the order above wins. ``c*`` is its word. The fine trials
are ranked the same way, and the word of the winning fine trial is the
search result ``R``. Note that fine trial 5 repeats ``c*``, so ``R`` is
never worse than ``c*`` on the capture at the fine angles.

The result lands on search block ``SEARCH_BLOCKS``::

   SEARCH_BLOCKS = 128 / LANES + 134 · 512 / LANES + 64

which is 601, 4360 and 8656 at LANES = 128, 16 and 8. At LANES = 128 the
whole search, capture included, therefore takes 76,928 symbols, about 7% of
the 2^20 that acquisition may take. On the landing block the copy's
``freq_base`` takes ``R`` and the integrator is cleared, so that block's
word is ``f = R`` (steps 1 and 3 above). From then on the tracking loop
works around ``R`` as it does around a configured base. Control copies
``R`` into ``FOE_FREQ_BASE`` when it sees ``search_done``, so a later
commit keeps it.

Blocks arrive at most one per cycle, so ``SEARCH_BLOCKS`` is at least the
engine's cycle count below plus the capture, and the result is always ready
when the landing block arrives, whatever the valid pattern.

Result and commits that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Control's copy into ``FOE_FREQ_BASE`` comes a few cycles after the landing
block, because it follows ``search_done`` at the output. A marked block
that enters in between would load the old base from ``ctrl_foe_cfg``, so
the unit keeps the result pending until control reports the copy.

Control pulses ``ctrl_foe_copied`` for one cycle, the first cycle in which
``ctrl_foe_cfg.freq_base`` shows the copy. The pending flag is set at the
end of the cycle of the landing block and cleared at the end of the cycle
of the pulse, with or without a valid block. The flag follows the pulse
alone and never compares values, so a result equal to the old base is
held pending like any other. A marked block loaded while the flag is set
takes ``R`` as ``freq_base`` in place of ``ctrl_foe_cfg.freq_base``, and
its other fields from ``ctrl_foe_cfg`` as usual. The flag is read before
it is cleared, so a marked block in the cycle of the pulse also takes
``R``, which is then the same value. Reset and soft reset clear the flag.

Software can write ``FOE_FREQ_BASE`` in control's copy cycle. The write
lands in the shadow and the result overwrites it there and in the active
copy (interface specification, requests that meet), so the copy holds
``R`` whether software wrote ``R`` or another value, and the pulse comes
in the same cycle either way. A write in a later cycle stays in the shadow
until a commit, which the estimator loads as usual once the flag is
clear.

Every order of a landing block and a marked block therefore keeps ``R``:

==========================================  =================================================
Marked block enters the estimator           Base of the blocks from the later of the two on
==========================================  =================================================
before the landing block                    ``R``, taken on the landing block, with the
                                            commit's other fields
on the landing block itself                 ``R``, the result wins over the commit (step 1)
after the landing block, while the result   ``R`` from the pending flag, with the commit's
is pending                                  other fields
after control's copy is visible             ``R`` from ``ctrl_foe_cfg``, unless software has
                                            since written ``FOE_FREQ_BASE`` and committed it
==========================================  =================================================

In the RTL the copy is visible 11 cycles after the landing block enters
(9 cycles to ``search_done`` at the output, one for control's status
register and one for the copy itself), and ``ctrl_foe_copied`` comes in
that cycle. The flag is therefore high for 11 cycles, and only marked
blocks in the 10 cycles before the last of them would have lost the
result. The checker asserts this bound, that the flag holds until the
pulse, that the active base holds ``R`` at the pulse and that a marked
block loaded while the flag is set holds ``R`` afterwards.

Accuracy and pull-in range
~~~~~~~~~~~~~~~~~~~~~~~~~~

The search only has to leave a residual ``δ = R − w`` (``w`` the offset of
the received signal as a frequency word) that the pilot tracking loop of
carrier recovery can pull in. That loop sums wrapped phase differences of
consecutive references, so its error has the sign of ``δ`` as long as no
difference wraps. Each reference is averaged with ``M`` neighbours on each
side, spaced up to ``S`` symbols apart, and the average keeps the phase of
its centre reference while every member lies within a quarter turn of it.
With ``δ`` in turns per symbol the loop therefore pulls in when::

   M · S · |δ| < 1/4     (M ≥ 1)
   S · |δ|     < 1/2     (M = 0)

In frequency-word units this is ``|δ| < 2^30 / (M · S)``, or ``2^31 / S``
for M = 0. At the defaults (S = 32, M = 1) the range is ±2^25, about
±333 MHz at 42.67 GBd, and at the largest legal values (S = 128, M = 2) it
is ±2^22 = ±4,194,304, about ±41.7 MHz or 9.26 default fine steps. The
error saturates at ``|δ| = 2^30 / S``, which lies outside both ranges, so
saturation only slows the pull-in.

We design for the smaller range. The capture length of 128 symbols and the
32 fine angles are kept because they meet it at the acquisition SNR with a
wide margin, and a longer capture would cost the search time in direct
proportion.

The sweep of ``make targets`` checks this on the model's search alone. It
draws at least 1,000 captures, each with:

* an offset ``ν`` uniform over ±4 GHz at 42.67 GBd (±0.09375 turns per
  symbol) and ``w = round(ν · 2^32)``;
* a start phase uniform over the full turn;
* independent uniform QPSK symbols ``512 · (±1 ± j)``, turned by
  ``2π · (ν · n + phase)``;
* complex Gaussian noise at Es/N0 = 12 dB, that is a standard deviation of
  ``512 / sqrt(10^1.2)`` (about 128.6) per component;
* each component rounded to the nearest integer and saturated to 12 bits.

It runs the search with the default steps (``C`` = 0x451EB5, ``F`` =
0x06E978). A capture passes when ``|c* − w| < C`` (one of the two coarse
trials around the offset won) and ``|R − w| < 2^22``. The sweep passes
only when every capture passes, and it reports the worst ``|R − w|`` in
fine steps and the worst ``|c* − w|`` in coarse steps.

Engine
~~~~~~

The engine evaluates ``E = 8`` trial-and-angle pairs on ``Q = LANES / 4``
symbols per cycle, so it has ``8 · Q = 2 · LANES`` symbol paths (256, 32
and 16). One pass covers all 128 symbols for eight pairs in ``128 / Q =
512 / LANES`` beats (4, 32 and 64). In beat ``t`` the paths of row ``k``
handle symbol ``n = t · Q + k`` for all eight columns. The capture sits in
flops as ``128 / Q`` rows of ``Q`` symbols and rotates by one row per beat,
so no path selects among stored symbols.

The pairs are placed in the columns in the order of trials and angles:

* A coarse pass ``p = 0 … 89`` holds coarse trial ``2p`` in columns 0 to 3
  and trial ``2p + 1`` in columns 4 to 7, column ``c`` at angle
  ``b = c mod 4``. Trial 179 does not exist, so columns 4 to 7 of pass 89
  are ignored.
* A fine pass ``p = 0 … 43`` holds fine trial ``j = ⌊p / 4⌋`` in all eight
  columns, column ``c`` at angle ``b = 8 · (p mod 4) + c``.

There are 90 + 44 = 134 passes, issued back to back, one beat per cycle,
except that the first pass waits for ``A`` and the fine passes wait for
``c*`` to leave the pipeline. ``A`` comes from a stage that forms
``|re| + |im|`` per lane, an adder tree over the lanes of each captured
block at two levels per stage, an accumulator and a grid stage, so the first
pass starts ``⌈log2(LANES) / 2⌉ + 2`` cycles later than it would without
the grid (6, 4 and 4 cycles at LANES = 128, 16 and 8). Each
column keeps its own pass sum. After a coarse pass the least of columns 0
to 3 and of columns 4 to 7 are the metrics of its two trials, and the
earlier trial wins a tie between them before the pair meets the best so
far. After a fine pass the least of its eight sums joins the least of the
trial's earlier passes, and after the fourth the trial meets the best so
far. Every comparison is strict, so the earlier trial keeps a tie as the
ranking above requires.

======  ===========================================================
Stage   Work
======  ===========================================================
e0      pass, beat, trial words and column angles from the sequencer
e1      ramp bases ``t · Q · w`` and row offsets ``k · w`` of both words
e2      ramp phases ``r`` plus the column's test angle
e3      sine and cosine, capture row
e4      complex products
e5      sums, rounding and saturation
e6      grid error ``e(|v|)`` per component
e7      squares
e8      distance
e9 …    adder tree over the rows of each column, two levels per stage
then    pass sums, then least over the columns in three compare
        stages, the least over a fine trial's passes and the ranking
======  ===========================================================

The two words of a coarse pass are ``(2p − 89) · C`` and that plus ``C``.
The two words of a fine pass are both ``c* + (j − 5) · F``.

Issue takes 134 · 512 / LANES cycles (536, 4288 and 8576), and the wait
for ``A`` and each of the two waits for the pipeline add their depths, so
the result is ready well
within the ``SEARCH_BLOCKS − 128 / LANES`` blocks that the landing rule
allows at every size. A start that abandons a search also stops the
engine and drops the passes and captured blocks in its pipeline, so the new
search runs on the timing above. The checker asserts that the result is
written before the landing block arrives.

Example
~~~~~~~

At the default coarse step ``C`` = 0x451EB5 (4,529,845), coarse trial 0 has
``w`` = −89 · C = −403,156,205, which is −4.005 GHz at 42.67 GBd. Its ramp
phases start ``r[0]`` = 0, ``r[1]`` = 59384 and ``r[2]`` = 53232, and
``r[127]`` = 5169. For ``b`` = 2 symbol 1 is therefore derotated by
``q`` = (59384 + 8192) mod 2^16 = 2040. A derotated symbol ``v`` = (600, −450)
gives ``d`` = 88^2 + 62^2 = 11588. If coarse trials 100 and 120 both reach
the least ``M``, trial 100 wins and ``c*`` = 11 · C = 49,828,295. A fine
trial tests its angle ``b`` = 5 at 512 · 5 = 2560 above the ramp, so the
same symbol 1 of a fine trial with ``r[1]`` = 59384 would be derotated by
61944.

Outputs
-------

``foe_fs_block`` holds the derotated symbols and ``foe_fs_tag`` is the input
tag unchanged. ``foe_fs_nco`` carries ``phase = φ0 >> 16`` and
``freq = f`` of the block. With each valid output block the status register
``foe_ctrl_status.freq`` takes that block's ``f``, and
``foe_pm_integrator`` takes the integrator ``I`` after that block's update
(step 3) for the performance monitor. ``search_done`` is high
for exactly the cycle in which the landing block's output is valid, so it
rises together with the first ``freq`` equal to ``R``, and it is 0
otherwise. Control turns it into ``IRQ_STATUS.FOE_SEARCH_DONE``.
``search_started`` is high for exactly the cycle in which the output of
search block 0 is valid and 0 otherwise, so it has the latency of
``search_done`` and control sees the two in the order of their blocks. When
a search starts on its predecessor's landing block, both are high in that
cycle, and the ``search_done`` belongs to the earlier search.

Pipeline
--------

=====  ==========================================================
Cycle  Work
=====  ==========================================================
0      input, copy load, feedback buffer read
1      feedback select, ``round(e, ki_shift)``
2      integrator, frequency word
3      phase accumulator
4      lane offsets ``k · f``
5      lane phases
6      sine and cosine
7      complex products
8      sums, rounding and saturation into the output registers
=====  ==========================================================

The output valid follows the input valid by 9 cycles at every size, against
a budget of ``LAT_FOE`` = 12.

Reset
-----

Reset clears every valid, the integrator, the phase accumulator, every
pending flag of the feedback buffer and the status. It also aborts a
running search, which then produces no result and no ``search_done``, and
the soft reset does the same because it holds the unit in reset. Both
also clear the pending flag of a landed result. The configuration copy
resets to the register reset values and loads from ``ctrl_foe_cfg`` in the
first cycle after reset. Data pipeline registers, the
capture and the buffer's stored errors are not reset, because their valids,
flags and search state are.
