Front end
=========

The front end takes the four ADC tributaries (XI, XQ, YI, YQ) and hands the
dispersion compensator two polarizations of 12-bit complex samples at a
nominal RMS of 512 per component. Each tributary is first deskewed by a
whole and a fractional number of samples. Then each tributary loses its DC
offset and is scaled, and within each polarization Q loses its projection
on I. The three corrections are slow first-order loops that update once per
valid block from sums over an earlier block, so no divider is needed. One
block is accepted per cycle with a fixed latency of 9 cycles.

Formats
-------

=====================  =========  =============================================
Quantity               Width      Format
=====================  =========  =============================================
ADC sample ``s``       8 signed   integer
Deskew tap ``C``       14 signed  times 2^12
Deskewed sample ``d``  13 signed  ADC LSB times 16
DC state ``dc``        21 signed  ``d`` LSB times 2^8
DC-free sample         14 signed  ``d`` LSB
Gain ``g``             16         unsigned, times 2^12 (4096 is unity)
Projection ``ρ``       16 signed  times 2^14
Projected Q ``b'``     16 signed  ``d`` LSB
Output component       12 signed  ``DATA_W``, nominal RMS 512
=====================  =========  =============================================

``SPB_LOG`` below is ``log2(SPB)`` (8, 5 and 4 at LANES = 128, 16 and 8).
A unity gain maps an ADC RMS of 32 LSB to the nominal output RMS of 512.
Tributary index ``t`` of ``skew_int[t]`` and ``skew_frac[t]`` is 0 for XI,
1 for XQ, 2 for YI and 3 for YQ.

Configuration and sideband
--------------------------

A ``ctrl_fe_commit`` pulse arms the unit. The first block accepted in a
later cycle is the marked block. Its tag has ``commit`` set, the unit loads
its copy of ``fe_cfg_t`` from ``ctrl_fe_cfg`` before processing it, and
``fe_ctrl_marked`` is high for one cycle in the cycle after it was accepted.
A block accepted in the cycle of the pulse is not marked. While ``rst_n`` is
low the copy loads from ``ctrl_fe_cfg`` on every cycle. In the text below
every configuration field is the one of the block being processed.

Accepted blocks are numbered from 0 after reset, and ``fe_cdc_tag.seq`` is
that number modulo 1024. ``fe_cdc_tag.drop`` is always 0.

Deskew
------

Each tributary is delayed by ``skew_int + skew_frac/64`` samples, plus one
sample of bulk delay common to all four. ``skew_int`` values 5 to 7 act as 4.
Let ``x[i]`` be the tributary's sample stream over valid blocks (index 0 is
the first sample after reset, and samples before it are 0). Block ``m``
holds ``x[m·SPB + n]`` for ``n = 0 … SPB−1``, and the deskewed sample is::

   d[n] = round(Σ_{j=0…3} C_j[f] · x[m·SPB + n − k − j], 8)

with ``k = min(skew_int, 4)`` and ``f = skew_frac``. The unit keeps the last
seven samples of the previous valid block for this. The taps are the cubic
Lagrange weights for the points −1, 0, 1, 2 evaluated at ``μ = f/64``, so
``d[n]`` approximates ``16·x(m·SPB + n − 1 − k − μ)``::

   C_0[f] = R(2^12 · (−f·(f − 64)·(f − 128)) / (6 · 64^3))
   C_1[f] = R(2^12 · ((f + 64)·(f − 64)·(f − 128)) / (2 · 64^3))
   C_2[f] = R(2^12 · (−(f + 64)·f·(f − 128)) / (2 · 64^3))
   C_3[f] = R(2^12 · ((f + 64)·f·(f − 64)) / (6 · 64^3))

where ``R`` is round half away from zero of the exact rational value. For
``f = 0`` the taps are (0, 4096, 0, 0). For ``f = 32`` they are (−256, 2304,
2304, −256). The table is a constant function in the RTL, evaluated at
elaboration.

Corrections
-----------

Per polarization, with ``dI`` and ``dQ`` the deskewed I and Q samples::

   a  = dI − round(dc_I, 8)
   b  = dQ − round(dc_Q, 8)
   b' = b − round(ρ · a, 14)
   I  = sat(round(a · g_I, 12), 12)
   Q  = sat(round(b' · g_Q, 12), 12)

``I`` is the output ``re`` and ``Q`` the output ``im`` of the polarization.
The Q gain sits after the projection, so one gain both normalizes Q and
restores its power after the projection. None of ``a``, ``b`` and ``b'`` can
overflow its width.

Loops
-----

Each polarization has five state values, ``dc_I``, ``dc_Q``, ``g_I``,
``g_Q`` and ``ρ``. After reset ``dc`` and ``ρ`` are 0 and ``g`` is 4096.
The state used for block ``m`` is found from the state of block ``m − 1``
and the sums of block ``m − 16``. The loop delay of 16 blocks is local to
the unit. Blocks 0 to 15 use the reset state unchanged.

The sums of a block, per polarization, are::

   S_I = Σ a      S_Q = Σ b
   P_I = Σ I²     P_Q = Σ Q²
   K   = Σ I · Q

over the block's ``SPB`` samples, all exact. For block ``m ≥ 16`` with the
sums of block ``m − 16``:

DC, per tributary, when ``dc_enable`` is set::

   dc = sat(dc + round(S · 2^8, SPB_LOG + dc_shift), 21)

Gain, per tributary, when ``gain_enable`` is set. With ``T = power_target``
and ``M = rshift(P, SPB_LOG)`` (the mean square)::

   e = M − T
   hold if e = 0 or |e| < rshift(T, 7)
   otherwise k    = the least k in 0 … 7 with |e| ≥ rshift(T, k)
             step = rshift(g, gain_shift + k) + 1
             g    = e > 0 ? max(g − step, 0) : min(g + step, 65535)

so the relative step halves with each halving of the relative power error
and the loop stops inside a dead zone of ±1/128 of the target. The nominal
target is 262144 (RMS 512).

Projection, per polarization, when ``orth_enable`` is set::

   ρ = sat(ρ + round(K, SPB_LOG + 4 + orth_shift), 16)

The shift assumes both outputs near the nominal power 2^18, so ``ρ`` moves by
``2^−orth_shift`` of the measured correlation coefficient per block.

A loop whose enable bit is clear holds its state, and the held value is
still applied. The 16-block delay makes small shifts unstable. A linear
model of the loops (not the RTL) is stable for DC and projection shifts of
4 or more and gain shifts of 5 or more. At LANES = 16 the block sums are
noisy, and shifts of 6 (DC), 8 (gain) and 7 (projection) settled a random
test signal within 3,000 blocks with the output RMS within 1% of 512.

The loops are split into modules that are small enough to be laid out on
their own at LANES = 8. ``fd_fe_offset_sums`` forms the four offset sums and
holds them until the power sums of the same block are ready, one
``fd_fe_power_sums`` per polarization forms ``P_I``, ``P_Q`` and ``K``, and
``fd_fe_loop_state`` steps the state from the buffered sums. The raw input
power of the power report is formed in ``fd_fe_input_power``.

Power report
------------

``fe_ctrl_status.power`` is the sum of ``s²`` over the raw ADC samples of
all four tributaries of a block (before deskew). ``fe_ctrl_status.valid`` is
high for one cycle in the cycle that the block's output is valid, and
``power`` holds until the next report.

Latency
-------

``fe_cdc_valid`` follows ``adc_fe_valid`` by 9 cycles and
``fe_ctrl_marked`` follows it by 1. The nine registers are: input, deskew
window and taps, deskew products, deskew sum, DC subtraction, gain and
projection products, I rounding and projection difference, Q gain product,
and output. The loop buffer (``fd_ram_1r1w``, 16 words addressed by
``seq``) is read in the cycle the block is accepted, the steps are formed
over the next two cycles, and the state of a block is in place by the time
its DC subtraction is computed. The sums of a block are written 5 cycles
after its output at LANES = 128 (4 at 16, 3 at 8), far inside the 16-block
delay. The checker compares the ``seq`` stored with each
word with the one expected at the read.

Resets
------

``rst_n`` clears every valid bit, the arming flag, the pending marker and
the block counters, zeroes the deskew history and sets the loop state to its
reset values. The
configuration copy loads from ``ctrl_fe_cfg`` on every cycle while it is
low. The loop buffer is not cleared, because no word is read before it is
written.
