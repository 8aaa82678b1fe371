Frequency offset estimator
==========================

The estimator removes the carrier frequency offset that is left after the
equalizer. A 32-bit NCO advances by one frequency word per symbol, so each
block gets LANES phases, and both polarizations of a lane are derotated by
that lane's phase with the shared sine and cosine table. The frequency word
is a configured base plus a tracking integrator that carrier recovery drives
with its pilot frequency error. One block is accepted per cycle with a fixed
latency.

The captured-block minimum-distance frequency search is part of a later
release and is not built. The search fields of ``foe_cfg_t``
(``search_start``, ``search_coarse`` and ``search_fine``) are ignored, and
``foe_ctrl_status.search_done`` reads 0.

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
==================  =========  =================================================

Every sum on the frequency word, the integrator and the phases is taken
modulo 2^32 (``wrap(x, 32)``). No value saturates, so an offset near the
edge of the ±4 GHz range and a word that crosses ±2^31 both wrap the phase
cleanly. For reference, 4 GHz at 42.67 GBd is a word of about 4.03 · 10^8.

Configuration
-------------

The unit keeps one copy of ``foe_cfg_t``. A valid block whose tag has
``commit`` set loads the copy from ``ctrl_foe_cfg`` before the block is
processed, so the marked block is the first one that uses the new
``freq_base``, ``track_enable`` and ``ki_shift``. While the unit is in reset
the copy loads on every cycle.

Per-block processing
--------------------

The unit keeps two state values, the integrator ``I`` and the phase
accumulator ``A``. Both are 0 after reset. For each valid input block, in
order:

1. The copy is loaded if the block is marked.
2. The applied error ``e`` is found (see Feedback below).
3. The integrator is updated::

      I = track_enable ? wrap(I + round(e, ki_shift), 32) : 0

   ``round(e, ki_shift)`` is exact on the 24-bit error before the sign
   extension, and ``round(e, 0) = e``.
4. The block's frequency word and start phase are::

      f  = wrap(freq_base + I, 32)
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

Carrier recovery sends one ``freq_fb_t`` per block it measures, tagged with
that block's ``seq``. The error is a frequency correction in frequency-word
units. It is positive when the residual carrier phase advances from symbol
to symbol, because the unit adds it to the NCO.

A result measured on the block with sequence ``s`` is applied to the input
block whose ``seq`` is ``(s + DELAY_FREQ) mod 1024``. The applied error of a
block is that result's ``error`` if the result has arrived since reset and
has not yet been applied, and 0 otherwise. In particular the first
``DELAY_FREQ`` blocks after reset apply 0, and so does a block whose result
never came. A result that arrives in the same cycle as its block is applied.

The results wait in a buffer of ``FB_DEPTH = 2^⌈log2(DELAY_FREQ + 1)⌉``
entries (128, 128 and 256 at LANES = 128, 16 and 8), addressed by the low
bits of the target ``seq``. Each entry keeps the full target ``seq`` and a
pending flag. A block reads its entry, uses it only when the flag is set
and the stored ``seq`` equals its own, and clears the flag. A result must
arrive no later than its target block, which ``DELAY_FREQ`` guarantees, and
the checker asserts that no result is older than ``DELAY_FREQ`` blocks when
it arrives.

Outputs
-------

``foe_fs_block`` holds the derotated symbols and ``foe_fs_tag`` is the input
tag unchanged. ``foe_fs_nco`` carries ``phase = φ0 >> 16`` and
``freq = f`` of the block. With each valid output block the status register
``foe_ctrl_status.freq`` takes that block's ``f``. ``search_done`` is 0.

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
pending flag of the feedback buffer and the status. The configuration copy
loads from ``ctrl_foe_cfg`` while reset is held. Data pipeline registers and
the buffer's stored errors are not reset, because their valids and flags
are.
