Performance monitor
===================

The performance monitor watches the corrected symbols that carrier recovery
hands to the demapper. For every pilot it adds the signal power, the error
power against the known pilot and a decision error to per-polarization
accumulators, and it counts the slips that carrier recovery reports. A
snapshot copies all of them, together with the frequency and dispersion
readbacks, into one set of registers, so software always reads values that
belong to the same instant. Beside this runs a capture buffer that stores
4,096 symbols of each polarization in a single-port RAM for a constellation
plot, started by a register write, at a frame start or on a slip.

The registers are listed in the Registers section of the interface
specification (Performance monitor). This section gives the arithmetic and
the cycle timing that the reference model needs.

Tap
---

The monitor takes the carrier recovery output as the demapper does:
``cpr_dm_valid``, ``cpr_dm_block``, ``cpr_dm_tag``, ``cpr_dm_frame`` and the
slip bits of ``cpr_ctrl_status``, which are asserted with ``cpr_dm_valid``.
With the same block comes ``cpr_pm_pilots`` (``pilot_refs_t``), which
carries for every lane the pilot flag and the known bits that carrier
recovery found for that symbol:

============  =========  ==========================================================
Field         Width      Meaning
============  =========  ==========================================================
``pilot``     LANES      the lane is a pilot by the rule of the carrier recovery
                         section (Known symbols), with the spacing of the lane's copy
``x_re``      LANES      PRBS bit ``bre`` of the X polarization for the lane's index
``x_im``      LANES      PRBS bit ``bim`` of the X polarization
``y_re``      LANES      PRBS bit ``bre`` of the Y polarization
``y_im``      LANES      PRBS bit ``bim`` of the Y polarization
============  =========  ==========================================================

Carrier recovery takes these from its own frame mask and PRBS modules when
the block enters, with its own configuration copies, and stores them with
the block's tags, so they are presented in the cycle of the block itself.
The monitor therefore keeps no copy of the configuration and builds no
frame mask or PRBS generator. The flags and bits are those of single
symbols. The grouped header references and the averaged pilot references
of carrier recovery are never used, because a group of g symbols carries
g² times the signal power of one symbol but only g times its noise, so an
SNR formed from them would read high by a factor that depends on the
spacing.

A block presented on these ports in cycle t is called block t below.

Pilot measurements
------------------

Only pilot symbols are measured. A lane is measured when its block has
``lock`` set and its ``pilot`` flag is set. Header symbols are not
measured. Blind lanes are measured like any other, because their pilots
stay QPSK symbols with their PRBS values.

For a pilot lane with symbol ``z`` (12-bit components) and known sign pair
``(a, b)`` from the PRBS bits ``(bre, bim)`` of its polarization,
``a = 1 − 2·bre`` and ``b = 1 − 2·bim``, the monitor forms::

   e.re = z.re − UNIT_QPSK · a          13 bits signed
   e.im = z.im − UNIT_QPSK · b
   s    = z.re² + z.im²                 24 bits, at most 2^23
   p    = e.re² + e.im²                 24 bits, below 2^24
   d    = 1 when (z.re < 0) ≠ bre or (z.im < 0) ≠ bim, else 0

``d`` is a wrong hard decision of the pilot in its QPSK grid. A coordinate of
0 counts as positive, as in the demapper's labels.

Per polarization and block the monitor sums these over the block's pilot
lanes to ``S``, ``P``, the pilot count ``c`` and the decision error count
``D``. It then updates its live values, each of which saturates at its
largest value and stays there until it is cleared:

=================  =====  ========================================  ==========
Live value         Width  Update per block                          Saturates
=================  =====  ========================================  ==========
signal             48     ``+ S``                                   2^48 − 1
error              48     ``+ P``                                   2^48 − 1
pilots             32     ``+ c``                                   2^32 − 1
decision errors    32     ``+ D``                                   2^32 − 1
slips              16     ``+ 1`` when the block's slip bit is set  2^16 − 1
=================  =====  ========================================  ==========

Saturation is exact: the value becomes ``min(value + increment, limit)``.
Every block updates all ten values at one clock edge, so a snapshot never
splits a block. An unlocked block adds nothing but its slip bit, which
carrier recovery keeps at 0 for unlocked blocks.

Software finds the signal-to-noise ratio of a polarization from the
snapshot as ``(signal − error) / error``, or against the nominal pilot power
as ``2 · UNIT_QPSK² · pilots / error``, and the pilot symbol error ratio as
``decision errors / pilots``. The divisions are left to software.

Signal-to-noise ratio
~~~~~~~~~~~~~~~~~~~~~

On a channel with additive white Gaussian noise the pilot symbol is
``z = k + n``, with ``k`` the known point and ``n`` complex Gaussian noise of
variance ``σ²``. Then ``p`` estimates ``σ²`` and ``s − p`` estimates ``|k|²``,
so ``(signal − error) / error`` estimates the SNR per symbol, Es/N0, at the
carrier recovery output. It does not depend on the gain of the chain. For N
pilots ``|n|²`` is exponential, so ``error`` has a relative standard
deviation of 1/√N. ``signal − error`` adds ``sqrt(2/SNR)/√N``, which is
below 0.4/√N at 12 dB, so the estimate has a relative standard deviation of
at most 1.1/√N there.

The top-level tests ``top_perfmon_snr_16`` and ``top_perfmon_snr_128``
compare this estimate with the channel's SNR at S = 16 and S = 128, at
LANES = 16 and 12 dB, over at least N = 2,048 pilots per polarization. The
estimate ``R`` of each polarization must satisfy::

   SNR · 10^(−0.1) · (1 − 5/√N)  ≤  R  ≤  SNR · (1 + 5/√N)

The factor 5/√N is about 4.5 standard deviations. The 1 dB below the
channel is the implementation margin that the other channel tests allow.
The upper bound has no margin beyond the statistical one, because the chain
cannot remove noise. At N = 2,048 it lies 0.46 dB above the channel, so an
estimate from grouped references, 1.5 dB high at S = 16 and 5.2 dB high at
S = 128 (design review, DR-15), fails it.

Timing
~~~~~~

Block t updates the live values at the end of cycle t + 7. Idle cycles
change nothing.

Snapshot and clear
------------------

``PM_CONTROL`` has two one-shot bits. A write that completes in cycle w
acts at the end of cycle w:

* ``SNAPSHOT`` copies the ten live values into the snapshot registers, as
  they are before the update of that edge. It also copies the frequency
  word and integrator and the two dispersion values (below), as
  ``FOE_FREQ``, ``CDC_SCAN_BETA`` and the active ``CDC_BETA`` would read in
  cycle w.
* ``CLEAR`` restarts the live values. A block that updates the live values
  at the same edge is not lost: the live value becomes that block's
  increment alone.

Both bits in one write take the snapshot and clear together, so every block
lands in exactly one snapshot interval. The ``PM_*`` registers read the
snapshot only. Between two snapshots a read returns the last snapshot,
whatever the live values have done, and after ``rst_n`` every snapshot
register reads 0.

Frequency and dispersion readbacks
----------------------------------

Control already shows the unit status live (``FOE_FREQ``,
``CDC_SCAN_BETA``, ``CPR_SLIP_COUNT``), with counters that wrap at 2^16 and
clear only on ``rst_n``. The monitor adds snapshot copies, taken with the
pilot values:

=====================  ================================================================
Register               Source
=====================  ================================================================
``PM_FOE_FREQ``        the frequency word ``f`` of the estimator's last output block,
                       the value of ``FOE_FREQ``
``PM_FOE_INTEGRATOR``  the tracking integrator ``I`` after the update of that same
                       block (frequency offset estimator section, step 3)
``PM_CDC_BETA``        the active ``CDC_BETA``, the dispersion that the last commit
                       copied, including a scan result applied by control's own commit
``PM_CDC_SCAN_BETA``   the best dispersion of the last scan, the value of
                       ``CDC_SCAN_BETA``
``PM_SLIP_COUNT``      the saturating slip counts of the monitor, not the wrapping
                       ``CPR_SLIP_COUNT``
=====================  ================================================================

The estimator reports ``I`` with each output block, together with ``f``,
and control and the monitor register both one cycle after the estimator, so
``PM_FOE_FREQ`` equals the ``FOE_FREQ`` of the snapshot cycle. Like
control, the monitor registers ``f``, ``I`` and the scan result at the end of
a cycle in which ``CONTROL.SOFT_RESET`` reads 0 and the units' reset status,
0, at the end of a cycle in which it reads 1 (control section, Status
timing).

Capture buffer
--------------

The capture stores the symbols of ``CL = min(LANES, 16)`` lanes of each
block, lanes 0 to CL − 1, of both polarizations, for 4,096 / CL consecutive
valid blocks, so 4,096 symbols per polarization. At LANES = 16 and 8 these
are 4,096 consecutive symbols. At LANES = 128 they are 16 consecutive
symbols out of every 128, which keeps the RAM at a width that the PDK's
macros map to. Every valid block counts, locked or not, marked or not.

Capture entry k (0 … 4,095) is lane ``k mod CL`` of captured block
``k / CL``. The RAM holds one captured block per word, 256 words of 768 bits
(LANES = 128 and 16) or 512 words of 384 bits (LANES = 8). Lane ``l`` of a
word sits at bits ``48·l + 47 … 48·l``, as ``{x.re, x.im, y.re, y.im}`` from
the most significant end, 12 bits each.

States
~~~~~~

========  ======  ==============================================================
State     BUSY    Meaning
========  ======  ==============================================================
IDLE      no      no capture, the RAM can be read over APB
ARMED     yes     waiting for the trigger
RUNNING   yes     writing one RAM word per valid block
========  ======  ==============================================================

``CAPTURE_STATUS.RUNNING`` is 1 in RUNNING. A write of ``CAPTURE_CONTROL``
with ``START`` = 1 in IDLE moves to ARMED, latches ``TRIGGER`` as written by
that same write, and clears ``COUNT``, ``DONE``, ``ABORTED`` and
``MARKED``. ``START`` in ARMED or RUNNING is ignored.

The trigger is looked for on every valid block presented while ARMED,
starting with block w when the ``START`` write completes in cycle w. The
first block that meets it is the first captured block:

========  ================  ====================================================
TRIGGER   Name              First captured block
========  ================  ====================================================
0         immediate         the first valid block t ≥ w
1         frame start       the first valid block t ≥ w with ``lock`` set that
                            holds frame index 0 on some lane, that is
                            ``(16384 − index) mod 16384 < LANES``
2         slip              the first valid block t ≥ w with ``slip_x`` or
                            ``slip_y`` set
========  ================  ====================================================

``TRIGGER`` = 3 stores 2, by the range rule of the register map.
``CAPTURE_CONTROL`` reads the stored ``TRIGGER``, and a write that changes it
while a capture is armed or running takes effect at the next ``START``. At
LANES = 128 the frame start trigger captures lanes 0 to 15 of the block that
holds index 0, which need not include index 0 itself.
``CAPTURE_FIRST`` gives the frame index and lock of lane 0 of the first
captured block, so software can place every entry in the frame. ``START``
clears it, and the first write of the capture sets it.

Block t of a capture is written into the RAM at the end of cycle t + 1.
``COUNT`` rises by CL with every write and shows the number of entries per
polarization written so far. The write of the last block ends RUNNING at
the same edge: the state becomes IDLE, ``DONE`` sets and ``COUNT`` reads
4,096. ``MARKED`` sets when a captured block has ``commit`` set in its tag,
so software can see that the capture spans a configuration change.

Reading the buffer
~~~~~~~~~~~~~~~~~~

The RAM is read one entry at a time. ``CAPTURE_INDEX`` holds
``2·k + pol``, with ``pol`` = 0 for X and 1 for Y, so consecutive reads of
``CAPTURE_DATA`` return X0, Y0, X1, Y1 and so on. Each read of
``CAPTURE_DATA`` returns the entry named by ``CAPTURE_INDEX`` and then
advances it by 1, modulo 8,192. The data word holds ``re`` in bits 15:0 and
``im`` in bits 31:16, each sign-extended from 12 bits. An entry with
``k`` ≥ ``COUNT`` reads 0, so after ``rst_n``, or after an abort, no stale
or undefined RAM content is returned.

A read of ``CAPTURE_DATA`` has three wait states: the RAM is read in the
first, and its word is selected and registered in the second and third.
Software that reads the whole buffer needs 8,192 reads of five cycles
each (about 123 µs at 333.3 MHz, not counting the bus).

Requests that meet on the RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RAM has one port. A read of ``CAPTURE_DATA`` whose setup phase falls in
ARMED or RUNNING does not touch the RAM: it completes without wait states,
with ``apb_pslverr`` high and data 0, and ``CAPTURE_INDEX`` is unchanged.
Only an APB write can leave IDLE, and APB transfers do not overlap, so a
RAM read that has started always finishes before a capture can write. The
bound checker asserts that the RAM is never written and read in one cycle.

Aborts
~~~~~~

A capture in ARMED or RUNNING is aborted by any of:

* a write of ``CAPTURE_CONTROL`` with ``ABORT`` = 1,
* ``CONTROL.SOFT_RESET`` being set,
* ``STATUS.LOS`` being set.

The state becomes IDLE at the end of the ``ABORT`` write's access phase, or
at the end of the first cycle in which ``CONTROL.SOFT_RESET`` or
``STATUS.LOS`` reads 1. ``ABORTED`` sets and ``DONE`` stays 0. A block that
would be written at that edge is not written. ``COUNT`` keeps the entries
written so far, and they can be read. While ``CONTROL.SOFT_RESET`` or
``STATUS.LOS`` is set, a ``START`` is ignored, judged by their values in
the ``START`` write's access phase. ``ABORT`` and ``START`` in one
write abort a capture in progress and start nothing. ``ABORT`` in IDLE has
no effect.

A commit does not affect a capture. The symbols on both sides of the
configuration change are captured as carrier recovery delivers them, and
``MARKED`` shows that it happened.

Reset
-----

The monitor's registers, its live values, its snapshot and the capture
state are in control's reset domain. ``rst_n`` sets them to 0 and the
capture to IDLE. The RAM is not reset, and ``COUNT`` = 0 hides its content.

The tap pipeline, from the input registers to the accumulator inputs, is
in the datapath's reset domain, as the units whose output it takes. A soft
reset clears its valids, so the blocks inside it are not counted and not
captured.

The soft reset bit in control's reset domain decides which blocks are kept.
The live values and the capture RAM take no block at the end of a cycle in
which ``CONTROL.SOFT_RESET`` reads 1, and the bit is set at the end of the
write's access phase w. A block whose live update (end of cycle t + 7) or
RAM write (end of cycle t + 1) falls at the end of cycle w or earlier is
therefore kept, and every later one is lost. The datapath reset is asserted
at the same edge, but the boundary does not depend on how soon it reaches
the tap's flops. A ``CLEAR`` or ``SNAPSHOT`` written while the bit is set
still acts.

A soft reset does not clear the live values, the snapshot or the capture
RAM, and the monitor's APB registers keep working through it. Carrier
recovery presents no block while it is in reset, so the tap accepts nothing
then either.

Pipeline
--------

=====  ===============================================================
Cycle  Work
=====  ===============================================================
0      block t and its pilot flags on the carrier recovery output
1      input registers, capture trigger and RAM write
2      pilot select: at most one pilot in each group of 16 lanes
3      pilot errors and decision errors
4      squares
5      ``s`` and ``p`` per group
6      sums over groups, two adder levels
7      last adder level, live values updated at the end of the cycle
=====  ===============================================================

The bound checker asserts the six cycles from the input registers to the
accumulator inputs, and that the pilot flags of every block presented fit
its frame index: no pilot in the header and at most one in each aligned
group of 16 lanes.

Because the spacing is at least 16 and the header is 64 symbols long, no two
pilots are closer than 16 symbols, so an aligned group of 16 lanes holds at
most one pilot. The select stage takes it with an OR over the masked lanes
instead of an adder, and only LANES / 16 symbols per polarization reach the
multipliers.
