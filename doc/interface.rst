Interface specification
=======================

Fulton-DSP is one dual-polarization coherent receiver slice on one clock,
``clk``. It takes four ADC tributaries at two samples per symbol, one block of
2·LANES samples per tributary per cycle, and delivers max-log soft bits to an
external FEC decoder, one word of LANES symbols per polarization per cycle at
most. Nothing stalls. Software controls it through one APB4 port and one
level interrupt. This document gives everything that can be seen at those
ports. The arithmetic behind them is in the datapath specification.

Ports
-----

All inputs are sampled and all outputs are driven from flops on the rising
edge of ``clk``. Vector index 0 is the earliest sample or symbol.

=================  =====  ===================  ==============================================
Port               Dir    Width                Meaning
=================  =====  ===================  ==============================================
clk                in     1                    clock, 333.3 MHz in the product
rst_n              in     1                    asynchronous reset, active low
adc_valid          in     1                    the four ADC vectors hold a block
adc_xi             in     2·LANES × 8          X in-phase samples, two's complement
adc_xq             in     2·LANES × 8          X quadrature samples
adc_yi             in     2·LANES × 8          Y in-phase samples
adc_yq             in     2·LANES × 8          Y quadrature samples
apb_psel           in     1                    APB4 select
apb_penable        in     1                    APB4 enable
apb_pwrite         in     1                    APB4 write
apb_paddr          in     12                   byte address, bits 1:0 ignored
apb_pwdata         in     32                   write data
apb_pstrb          in     4                    write byte strobes
apb_pprot          in     3                    ignored
apb_pready         out    1                    transfer completes
apb_prdata         out    32                   read data
apb_pslverr        out    1                    error response
fec_valid          out    1                    the FEC word is valid
fec_llr            out    ``llr_block_t``      LLRs, X then Y, LANES symbols each
fec_lane_mask      out    LANES                lanes that hold a symbol
fec_frame_start    out    1                    the word holds the first payload symbol of a frame
fec_start_lane     out    log2(LANES)          lane of that symbol
fec_damaged        out    1                    the word holds a symbol damaged by a drop
irq                out    1                    level interrupt
=================  =====  ===================  ==============================================

ADC input
~~~~~~~~~

A block is accepted on every cycle with ``adc_valid`` high, outside reset.
Sample ``2k`` and ``2k + 1`` of a block belong to nominal symbol ``k``. The
ADC gearbox must leave ``adc_valid`` low at least once in every 6,666
consecutive cycles (150 ppm, spread evenly as a gearbox running 150 ppm fast
does), because timing recovery needs idle cycles to insert the surplus
samples of a transmitter that is up to 100 ppm fast. The rate alone is not
enough: the repacker absorbs about one block of surplus, which a 100 ppm
transmitter builds up in 10,000 blocks, so random idles at 200 ppm with
an occasional gap over 10,000 cycles can still overflow. The testbench
drives one idle cycle every 5,000 cycles (200 ppm) with a random jitter of
10% by default. If an integration breaks this rule, the repacker drops a
whole block, sets ``TR_OVERFLOW`` in the interrupt status and marks the
frame.

FEC output
~~~~~~~~~~

A word is valid when ``fec_valid`` is high. It holds the payload symbols of
both polarizations in transmission order, packed to the low lanes, with
header and pilot symbols removed. Both polarizations have the same layout,
so lane ``l`` of X and lane ``l`` of Y are the same symbol time. Each symbol
has six 6-bit LLR fields. Field ``j`` is the LLR of bit ``j`` of the symbol's
label (see the demapper section for labels), positive means bit 0 is more
likely, and unused fields (fields 2 to 5 in QPSK, 4 and 5 in 16QAM) are zero.
64QAM uses all six.

Every word is full (``fec_lane_mask`` all ones) except on a flush, when the
frame synchronizer loses lock. The flush word holds the symbols left in the
packing buffer in its low lanes. A datapath reset (``rst_n`` or the soft
reset) discards the packing buffer without a flush, because no port may
present a transfer while the logic behind it is in reset. The word's marks
(``fec_lane_mask``, ``fec_frame_start``, ``fec_start_lane`` and
``fec_damaged``) reset to zero and then hold the last word's, and the LLRs
are undefined until the first word. While the
frame synchronizer is unlocked no word is produced. The FEC decoder can never
stall the slice.

``fec_frame_start`` marks the word that holds the first payload symbol of a
frame (frame index 65, right after the header and the pilot at 64) and
``fec_start_lane`` gives its lane. ``fec_damaged`` is high on every word
that holds a symbol from a drop to the end of the frame in which the
repacker dropped a block, or a symbol that was still in the packing buffer
at the drop.

Symbol accounting: over any span that starts and ends on frame boundaries,
payload symbols out plus pilots plus header symbols equals symbols in, per
polarization, with none lost or duplicated.

Interrupt
~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS`` is set whose bit in
``IRQ_ENABLE`` is set. It is a flop output.

Frame format
------------

A frame is 16,384 symbols per polarization, numbered 0 to 16,383. Both
polarizations share the layout.

* Symbols 0 to 63 are the QPSK header.
* Symbol ``i`` ≥ 64 is a QPSK pilot when ``(i − 64) mod S = 0``, where S is
  the pilot spacing (16 to 128). With S = 128 a frame has 128 pilots.
* Every other symbol is payload in the frame's format.

Header and pilot values come from one PRBS per polarization, x^15 + x^14 + 1,
restarted at symbol 0 of every frame with that polarization's seed. The
generator holds a 15-bit state ``s``. Each step forms ``b = s[14] xor
s[13]``, shifts ``s = {s[13:0], b}`` and outputs ``b``. Symbol ``i`` takes
output bits ``2i`` and ``2i + 1`` (counting from 0 after the restart), the
first for the in-phase and the second for the quadrature component. Bit 0
maps to +``UNIT_QPSK`` and bit 1 to −``UNIT_QPSK``. The generator runs over
every symbol of the frame, so a pilot at index ``i`` takes the bits of index
``i`` whatever the pilot spacing.

===========  ========  ==========================================
Seed         Default   Note
===========  ========  ==========================================
SEED_X       0x6EDD    X header and pilots
SEED_Y       0x521D    Y header and pilots
===========  ========  ==========================================

With the default seeds the largest sidelobe of either header's
autocorrelation and of their cross-correlation at any lag is 25.6, against a
peak of 128 (in units of UNIT_QPSK², for 64 symbols).

Commits
-------

Configuration registers are shadowed. Software writes the shadows, which take
no effect, and then writes ``COMMIT.GO``. The commit proceeds in steps:

1. The shadows are copied into the active registers in one cycle and
   ``STATUS.COMMIT_BUSY`` is set.
2. The dispersion compensator fills its idle coefficient bank from the new
   active dispersion. This takes ``FFT_N``/4 + 2 cycles.
3. The next block that the front end accepts after the bank is ready is the
   marked block. The marker travels with the data. Each unit from the front
   end to the frequency offset estimator switches to the new configuration at
   the marked block (timing recovery moves the marker to its output block
   holding the marked block's first sample).
4. The frame synchronizer takes the new frame configuration into the idle
   copy at the marker and applies it from the first frame start after the
   marker while locked, or from the marker itself while unlocked. Units after
   it select the copy per lane, so a format or pilot spacing change lands
   exactly on the first symbol of a frame.
5. ``COMMIT_BUSY`` clears when the first block that uses the new copy on
   lane 0 has passed the demapper's LLR stage. At that point no symbol that
   uses the old copy is left in the slice, and ``IRQ_STATUS.COMMIT_DONE`` is
   set.

A ``COMMIT.GO`` written while busy is held pending and starts when busy
clears. Further writes while one is pending are merged into it. A write to a
shadow register while busy is accepted and takes effect at the next commit.
The dispersion compensator's bank swap, one-shot commands and any other
action taken at the marker therefore always land on a block that the
reference model can name, whatever the idle pattern.

Control also starts commits of its own. A dispersion scan result is
written into ``CDC_BETA`` and applied by the next commit, which control
starts at once when it is idle, and a same-header report is served the same
way with the equalizer's Y-row reload. Such a commit keeps the other active
registers and the shadows, and it ends with ``COMMIT_DONE`` like any other.
The control section of the datapath specification gives the cycles.

If the repacker drops the marked block, the marker moves to the next output
block. A soft reset ends a commit in progress: the active registers keep the
values it copied, the marker state and busy clear, and the units load both
copies from the active registers.

Resets
------

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer. It resets every register of the slice to the reset values in
the register map. While it is low the APB slave completes no transfer
(``apb_pready`` stays low), ADC blocks are ignored and ``fec_valid`` is low.

The datapath soft reset, ``CONTROL.SOFT_RESET``, holds every datapath unit
(front end to demapper) in reset while the APB slave, the registers, the
interrupt state, loss-of-signal detection and the performance monitor's
registers and capture buffer keep working. While it is held,
ADC blocks are ignored, ``fec_valid`` is low, every configuration copy loads
from the active registers, and the feedback buffers, loops, taps, counters
and the frame synchronizer's lock return to their reset state. Its release
is synchronized like ``rst_n``, and the first block accepted after it is
sequence 0. An APB access in the first cycle after either reset ends
completes normally. For ``rst_n`` the end is the release of control's
synchronized reset, two clock edges after the pin rises, so an access whose
setup phase starts earlier than that waits with ``apb_pready`` low (up to two
wait states).

Registers
---------

The register map, access types, reset values and the outcome of requests
that meet on one register are given below.

Every register is 32 bits wide at a word-aligned byte address. Bits 1:0 of
``apb_paddr`` are ignored, so an unaligned address reaches the word that
contains it. Reserved bits and fields read as 0 and ignore writes.

The access types are:

======  ==================================================================
Access  Meaning
======  ==================================================================
RW      read and write
RO      read only, a write completes with ``apb_pslverr`` and no effect
W1C     read, and writing 1 to a bit clears it
WO      write only, a read returns 0 without an error
======  ==================================================================

Configuration registers (0x100 to 0x2FF) are shadowed. A read returns the
shadow, and the units see the active copy, which changes only at a commit
(see Commits). Registers outside that range are not shadowed and act
at once.

Register map
~~~~~~~~~~~~

The reset value of ``LANES`` is the build's LANES (0x80, 0x10 or 0x08), and
the scan range and sequencer limit registers reset to values that depend on
the build, given with their fields. The registers from 0x400 up belong to
the performance monitor.

======  ======================  ======  ===========  ========
Offset  Name                    Access  Reset        Shadowed
======  ======================  ======  ===========  ========
0x000   ID                      RO      0x46440100   no
0x004   LANES                   RO      LANES        no
0x008   CONTROL                 RW      0x00000000   no
0x00C   COMMIT                  WO      0x00000000   no
0x040   STATUS                  RO      0x00000105   no
0x044   IRQ_STATUS              W1C     0x00000000   no
0x048   IRQ_ENABLE              RW      0x00000000   no
0x04C   LOS_THRESHOLD           RW      0x00000040   no
0x050   LOS_COUNT               RW      0x00000040   no
0x080   ACQ_CONTROL             RW      0x00000000   no
0x084   ACQ_STATUS              RO      0x00000001   no
0x088   ACQ_RESTARTS            RO      0x00000000   no
0x0A0   ACQ_LIMIT_DETECT        RW      0x00000000   no
0x0A4   ACQ_LIMIT_SCAN          RW      0x00001000   no
0x0A8   ACQ_LIMIT_TIMING        RW      by size      no
0x0AC   ACQ_LIMIT_CMA           RW      by size      no
0x0B0   ACQ_LIMIT_SEARCH        RW      by size      no
0x0B4   ACQ_LIMIT_FRAME         RW      by size      no
0x0B8   ACQ_LIMIT_PILOT         RW      by size      no
0x0BC   ACQ_LIMIT_RDE           RW      by size      no
0x100   FE_CONTROL              RW      0x00088807   yes
0x104   FE_SKEW_INT             RW      0x00000000   yes
0x108   FE_SKEW_FRAC            RW      0x00000000   yes
0x10C   FE_POWER_TARGET         RW      0x00040000   yes
0x140   CDC_BETA                RW      0x00000000   yes
0x144   CDC_SCAN_BLOCKS         RW      0x00000010   yes
0x148   CDC_COMMAND             RW      0x00000000   yes
0x14C   CDC_SCAN_MIN            RW      by size      yes
0x150   CDC_SCAN_MAX            RW      by size      yes
0x154   CDC_SCAN_COARSE         RW      by size      yes
0x158   CDC_SCAN_FINE           RW      by size      yes
0x180   TR_CONTROL              RW      0x00000001   yes
0x184   TR_GAIN                 RW      0x0C050803   yes
0x1C0   EQ_CONTROL              RW      0x00000060   yes
0x1C4   EQ_MU                   RW      0x000B0808   yes
0x1C8   EQ_GUARD                RW      0x00408000   yes
0x1CC   EQ_COMMAND              RW      0x00000000   yes
0x200   FOE_FREQ_BASE           RW      0x00000000   yes
0x204   FOE_CONTROL             RW      0x00000801   yes
0x208   FOE_SEARCH_COARSE       RW      0x00451EB5   yes
0x20C   FOE_SEARCH_FINE         RW      0x0006E978   yes
0x210   FOE_COMMAND             RW      0x00000000   yes
0x240   FS_LOCK                 RW      0x00400302   yes
0x244   FRAME_FORMAT            RW      0x00002000   yes
0x248   FRAME_SEED_X            RW      0x00006EDD   yes
0x24C   FRAME_SEED_Y            RW      0x0000521D   yes
0x250   FRAME_CPR               RW      0x00000071   yes
0x254   FRAME_DEMAP             RW      0x00000044   yes
0x300   FE_POWER                RO      0x00000000   no
0x304   CDC_STATUS              RO      0x00000000   no
0x308   CDC_SCAN_BETA           RO      0x00000000   no
0x30C   TR_CLOCK_OFFSET         RO      0x00000000   no
0x310   TR_OVERFLOW_COUNT       RO      0x00000000   no
0x314   EQ_CENTROID             RO      0x00000000   no
0x318   EQ_SINGULARITY_COUNT    RO      0x00000000   no
0x31C   FOE_FREQ                RO      0x00000000   no
0x320   FS_STATUS               RO      0x00000000   no
0x324   CPR_SLIP_COUNT          RO      0x00000000   no
0x400   PM_CONTROL              WO      0x00000000   no
0x404   PM_SLIP_COUNT           RO      0x00000000   no
0x408   PM_FOE_FREQ             RO      0x00000000   no
0x40C   PM_FOE_INTEGRATOR       RO      0x00000000   no
0x410   PM_CDC_BETA             RO      0x00000000   no
0x414   PM_CDC_SCAN_BETA        RO      0x00000000   no
0x420   PM_PILOTS_X             RO      0x00000000   no
0x424   PM_DECISION_ERRORS_X    RO      0x00000000   no
0x428   PM_SIGNAL_X_LO          RO      0x00000000   no
0x42C   PM_SIGNAL_X_HI          RO      0x00000000   no
0x430   PM_ERROR_X_LO           RO      0x00000000   no
0x434   PM_ERROR_X_HI           RO      0x00000000   no
0x440   PM_PILOTS_Y             RO      0x00000000   no
0x444   PM_DECISION_ERRORS_Y    RO      0x00000000   no
0x448   PM_SIGNAL_Y_LO          RO      0x00000000   no
0x44C   PM_SIGNAL_Y_HI          RO      0x00000000   no
0x450   PM_ERROR_Y_LO           RO      0x00000000   no
0x454   PM_ERROR_Y_HI           RO      0x00000000   no
0x480   CAPTURE_CONTROL         RW      0x00000000   no
0x484   CAPTURE_STATUS          RO      0x00000000   no
0x488   CAPTURE_FIRST           RO      0x00000000   no
0x48C   CAPTURE_INDEX           RW      0x00000000   no
0x490   CAPTURE_DATA            RO      0x00000000   no
======  ======================  ======  ===========  ========

Every other address below 0x1000 is unmapped.

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

======================  =====  ==================================================
Register, field         Bits   Meaning
======================  =====  ==================================================
ID                      31:16  0x4644, the characters "FD"
ID                      15:8   release, 0x01
ID                      7:0    revision, 0x00
LANES                   15:0   symbols per cycle per polarization of this build
CONTROL.SOFT_RESET      0      holds the datapath in reset while set
COMMIT.GO               0      writing 1 requests a commit, writing 0 has no effect
======================  =====  ==================================================

Interrupts and status
~~~~~~~~~~~~~~~~~~~~~

``STATUS`` reads 0x00000105 after ``rst_n``, because the automatic commit is
busy, no signal has been seen yet and the acquisition sequencer waits in
DETECT.

======================  =====  ==================================================
Register, field         Bits   Meaning
======================  =====  ==================================================
STATUS.COMMIT_BUSY      0      a commit is in progress, including the automatic one
STATUS.COMMIT_PENDING   1      a ``COMMIT.GO`` waits for the current commit
STATUS.LOS              2      loss of signal, 1 after ``rst_n``
STATUS.FRAME_LOCK       3      the frame synchronizer is locked
STATUS.SOFT_RESET       4      copy of ``CONTROL.SOFT_RESET``
STATUS.RELOAD_PENDING   5      a same-header reload waits for the next commit
STATUS.SEARCH_BUSY      6      a frequency search runs or its result is not yet
                               in ``FOE_FREQ_BASE``
STATUS.SCAN_PENDING     7      a dispersion scan result waits for the next commit
STATUS.ACQ_STEP         11:8   step of the acquisition sequencer, as ``ACQ_STATUS.STEP``
LOS_THRESHOLD           15:0   mean square ADC sample below which a block is weak
LOS_COUNT               15:0   consecutive blocks that set or clear ``LOS``
======================  =====  ==================================================

``IRQ_STATUS`` and ``IRQ_ENABLE`` share one bit layout. A status bit is set
by its event and stays set until software writes 1 to it. Bits 31:13 are
reserved.

=====  ===============  =============================================================
Bit    Name             Set by
=====  ===============  =============================================================
0      LOS_SET          ``STATUS.LOS`` rising
1      LOS_CLEAR        ``STATUS.LOS`` falling
2      FRAME_LOCK       the frame synchronizer locking
3      FRAME_UNLOCK     the frame synchronizer losing lock
4      TR_OVERFLOW      the timing recovery repacker dropping a block
5      EQ_SINGULARITY   the equalizer reloading its Y row after a singularity
6      COMMIT_DONE      a commit finishing, the automatic and reload ones included
7      CPR_SLIP         a cycle slip corrected on either polarization
8      CDC_SCAN_DONE    the dispersion scan finishing
9      FOE_SEARCH_DONE  the frequency search finishing
10     ACQ_DONE         the acquisition sequencer reaching decision-directed tracking
11     ACQ_TIMEOUT      an acquisition sequencer step timing out
12     EQ_HEADER        a commit taking a same-header reload of the equalizer's Y row
=====  ===============  =============================================================

An event that reaches control in cycle t sets its status bit at the end of
cycle t + 1, and ``irq`` follows the status and enable registers one cycle
later. The loss-of-signal rule is given in the control section of the
datapath specification.

Acquisition sequencer
~~~~~~~~~~~~~~~~~~~~~

The sequencer's registers act at once. Its steps, the fields it writes and
its timing are given in the control section of the datapath specification.
Limits count blocks, as the front end accepts them.

===========================  =====  ==============================================
Register, field              Bits   Meaning
===========================  =====  ==============================================
ACQ_CONTROL.HOLD             0      sequencer held in step OFF, 0 after ``rst_n``
ACQ_STATUS.STEP              3:0    0 OFF, 1 DETECT, 2 SCAN, 3 TIMING, 4 CMA,
                                    5 SEARCH, 6 FRAME, 7 PILOT, 8 RDE, 9 DD
ACQ_STATUS.BLOCKS            31:8   blocks since the step began, saturating,
                                    0 in OFF
ACQ_RESTARTS.TIMEOUTS        15:0   restarts after a timeout
ACQ_RESTARTS.LOS             31:16  restarts after loss of signal
ACQ_LIMIT_DETECT             23:0   timeout of DETECT, 0 for none
ACQ_LIMIT_SCAN               23:0   timeout of SCAN, 0 for none
ACQ_LIMIT_TIMING             23:0   dwell of TIMING
ACQ_LIMIT_CMA                23:0   dwell of CMA
ACQ_LIMIT_SEARCH             23:0   timeout of SEARCH, 0 for none
ACQ_LIMIT_FRAME              23:0   timeout of FRAME, 0 for none
ACQ_LIMIT_PILOT              23:0   dwell of PILOT
ACQ_LIMIT_RDE                23:0   dwell of RDE
===========================  =====  ==============================================

The limits that depend on the build reset to a number of symbols divided by
LANES, or to twice the frequency search's ``SEARCH_BLOCKS``:

=================  ===================  ==========  ==========  ==========
Register           Reset                LANES 128   LANES 16    LANES 8
=================  ===================  ==========  ==========  ==========
ACQ_LIMIT_TIMING   2^16 / LANES         0x00000200  0x00001000  0x00002000
ACQ_LIMIT_CMA      2^18 / LANES         0x00000800  0x00004000  0x00008000
ACQ_LIMIT_SEARCH   2 · SEARCH_BLOCKS    0x000004B2  0x00002210  0x000043A0
ACQ_LIMIT_FRAME    8 · 16384 / LANES    0x00000400  0x00002000  0x00004000
ACQ_LIMIT_PILOT    16384 / LANES        0x00000080  0x00000400  0x00000800
ACQ_LIMIT_RDE      2^16 / LANES         0x00000200  0x00001000  0x00002000
=================  ===================  ==========  ==========  ==========

Front end
~~~~~~~~~

Tributary t of the skew registers is XI, XQ, YI and YQ for t = 0, 1, 2 and 3,
and it maps to index t of ``skew_int`` and ``skew_frac`` in ``fe_cfg_t``.

===========================  =========  ==============================================
Register, field              Bits       Meaning
===========================  =========  ==============================================
FE_CONTROL.DC_ENABLE         0          DC removal loop on
FE_CONTROL.GAIN_ENABLE       1          gain normalization loop on
FE_CONTROL.ORTH_ENABLE       2          Gram-Schmidt loop on
FE_CONTROL.DC_SHIFT          11:8       DC loop gain shift
FE_CONTROL.GAIN_SHIFT        15:12      gain loop gain shift
FE_CONTROL.ORTH_SHIFT        19:16      orthogonalization loop gain shift
FE_SKEW_INT.TRIB\ *t*        8t+2:8t    integer skew of tributary t in samples
FE_SKEW_FRAC.TRIB\ *t*       8t+5:8t    fractional skew of tributary t, in 1/64 sample
FE_POWER_TARGET              23:0       gain loop power target
===========================  =========  ==============================================

Dispersion compensator
~~~~~~~~~~~~~~~~~~~~~~

===========================  =====  ==============================================
Register, field              Bits   Meaning
===========================  =====  ==============================================
CDC_BETA                     31:0   dispersion coefficient ``beta``, signed
CDC_SCAN_BLOCKS              15:0   blocks accumulated per scan
CDC_COMMAND.SCAN_START       0      one-shot, starts a dispersion scan, abandoning one that runs
CDC_SCAN_MIN                 31:0   lowest scan candidate, signed
CDC_SCAN_MAX                 31:0   highest scan candidate, signed
CDC_SCAN_COARSE              23:0   coarse scan step, unsigned
CDC_SCAN_FINE                23:0   fine scan step, unsigned
===========================  =====  ==============================================

The scan range registers reset to values that scale with ``FFT_N`` =
4·LANES, because ``beta`` is given per squared bin of the FFT:

=================  ====================  ==========  ==========  ==========
Register           Reset                 LANES 128   LANES 16    LANES 8
=================  ====================  ==========  ==========  ==========
CDC_SCAN_MIN       −2^30 / FFT_N         0xFFE00000  0xFF000000  0xFE000000
CDC_SCAN_MAX       31 · 2^25 / FFT_N     0x001F0000  0x00F80000  0x01F00000
CDC_SCAN_COARSE    2^25 / FFT_N          0x00010000  0x00080000  0x00100000
CDC_SCAN_FINE      2^22 / FFT_N          0x00002000  0x00010000  0x00020000
=================  ====================  ==========  ==========  ==========

When a scan finishes, control writes its result into ``CDC_BETA`` and
applies it with a commit of its own (see Commits). A scan that a new start
abandons reports nothing, so it sets no ``IRQ_STATUS.CDC_SCAN_DONE`` and
leaves ``CDC_SCAN_BETA`` and ``CDC_BETA`` as they were.

Timing recovery
~~~~~~~~~~~~~~~

===========================  =====  ==============================================
Register, field              Bits   Meaning
===========================  =====  ==============================================
TR_CONTROL.LOOP_ENABLE       0      timing loop on
TR_CONTROL.TRACK             1      tracking gains instead of acquisition gains
TR_CONTROL.CENTROID_ENABLE   2      whole-symbol tap centering from the equalizer main lobes
TR_GAIN.KP_SHIFT_ACQ         4:0    proportional gain shift, acquisition
TR_GAIN.KI_SHIFT_ACQ         12:8   integral gain shift, acquisition
TR_GAIN.KP_SHIFT_TRK         20:16  proportional gain shift, tracking
TR_GAIN.KI_SHIFT_TRK         28:24  integral gain shift, tracking
===========================  =====  ==============================================

The gain shifts are those of LANES = 128. The unit adds ``K`` to the
proportional shifts and ``2·K`` to the integral shifts, with ``K`` = 3 at
LANES = 16 and 4 at LANES = 8, so the same word gives the same loop
bandwidth in symbols at every size.

Equalizer
~~~~~~~~~

The equalizer takes its constellation from ``FRAME_FORMAT.FORMAT``, which
drives both ``eq_cfg_t.format`` and ``frame_cfg_t.format``.

===========================  =====  ==============================================
Register, field              Bits   Meaning
===========================  =====  ==============================================
EQ_CONTROL.MODE              1:0    0 CMA, 1 RDE, 2 decision-directed LMS
EQ_CONTROL.FREEZE            4      taps held
EQ_CONTROL.GUARD_ENABLE      5      singularity guard on
EQ_CONTROL.CENTER_ENABLE     6      tap centering on
EQ_MU.MU_SHIFT_CMA           4:0    step size shift, CMA
EQ_MU.MU_SHIFT_RDE           12:8   step size shift, RDE
EQ_MU.MU_SHIFT_DD            20:16  step size shift, decision-directed
EQ_GUARD.THRESHOLD           15:0   cross-correlation threshold of the guard
EQ_GUARD.BLOCKS              23:16  blocks above the threshold that trigger a reload
EQ_COMMAND.TAP_INIT          0      one-shot, taps back to their initial values
EQ_COMMAND.ROW_EXCHANGE      1      one-shot, swaps the X and Y rows
EQ_COMMAND.Y_RELOAD          2      one-shot, reloads the Y row from the X row
EQ_COMMAND.Y_SHIFT           7:4    one-shot, signed shift of Y against X in symbols, 0 is none
===========================  =====  ==============================================

Frequency offset estimator
~~~~~~~~~~~~~~~~~~~~~~~~~~

Frequency words are in turns per symbol times 2^32. The default steps are
45 MHz and 4.5 MHz at 42.67 GBd. The search tests 179 coarse trials, which
reach ±89 coarse steps, and then 11 fine trials within ±5 fine steps of the
best coarse one, as the frequency offset estimator section of the unit
specification describes. Its result becomes the base frequency in use on
the landing block, which ``FOE_FREQ`` shows, and control then writes it into
``FOE_FREQ_BASE`` as well, so a later commit keeps it. ``STATUS.SEARCH_BUSY``
clears at the same edge. A search that a new start abandons loads no result
and sets no ``IRQ_STATUS.FOE_SEARCH_DONE``, and ``STATUS.SEARCH_BUSY`` stays
set until the new search's result is in ``FOE_FREQ_BASE``.

===========================  =====  ==============================================
Register, field              Bits   Meaning
===========================  =====  ==============================================
FOE_FREQ_BASE                31:0   base frequency word, signed
FOE_CONTROL.TRACK_ENABLE     0      frequency tracking loop on
FOE_CONTROL.KI_SHIFT         12:8   tracking loop gain shift
FOE_SEARCH_COARSE            23:0   coarse search step, unsigned word
FOE_SEARCH_FINE              23:0   fine search step, unsigned word
FOE_COMMAND.SEARCH_START     0      one-shot, starts a frequency search, abandoning one that runs
===========================  =====  ==============================================

Frame synchronizer and frame configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FS_LOCK`` maps to ``fs_cfg_t``, and the ``FRAME_*`` registers map to
``frame_cfg_t``, which the frame synchronizer applies at a frame start.

===========================  =====  ==============================================
Register, field              Bits   Meaning
===========================  =====  ==============================================
FS_LOCK.LOCK_HITS            3:0    consecutive header hits to lock (K), 1 to 15
FS_LOCK.UNLOCK_MISSES        11:8   consecutive misses to unlock (M), 1 to 15
FS_LOCK.THRESHOLD            23:16  header detection threshold
FRAME_FORMAT.FORMAT          1:0    0 QPSK, 1 16QAM, 2 64QAM
FRAME_FORMAT.SPACING         15:8   pilot spacing S, 16 to 128
FRAME_FORMAT.BLIND           16     blind mode, may change in traffic
FRAME_SEED_X                 14:0   X polarization PRBS seed
FRAME_SEED_Y                 14:0   Y polarization PRBS seed
FRAME_CPR.AVG_M              1:0    pilot reference averaging M, 0 to 2
FRAME_CPR.WINDOW_N           7:4    phase search window half-width N
FRAME_CPR.ML_STAGES          9:8    ML stages, 0 to 2
FRAME_CPR.BPS_16             12     16 test angles instead of 8
FRAME_CPR.TRIANGULAR         13     triangular window instead of rectangular
FRAME_DEMAP.NOISE_SHIFT      3:0    noise estimate averaging shift
FRAME_DEMAP.LLR_SHIFT        7:4    LLR scaling shift
===========================  =====  ==============================================

A field with a range keeps its value inside it. A write of a value above
the range stores the largest legal value and one below it stores the
smallest, so ``FORMAT`` = 3 stores 2, ``SPACING`` = 200 stores 128 and
``LOCK_HITS`` = 0 stores 1. ``EQ_CONTROL.MODE``, ``AVG_M`` and
``ML_STAGES`` follow the same rule, and a read returns the stored value.

Status readbacks
~~~~~~~~~~~~~~~~

The readbacks show each unit's status one cycle after it reaches control.
A signed value alone in a register is sign-extended to 32 bits. The
counters count events modulo 2^16, are cleared only by ``rst_n`` and keep
counting through a soft reset.

===============================  =====  ==============================================
Register, field                  Bits   Meaning
===============================  =====  ==============================================
FE_POWER                         31:0   power of the last block the front end reported
CDC_STATUS.BANK_READY            0      the idle coefficient bank is filled
CDC_SCAN_BETA                    31:0   best dispersion of the last scan, signed
TR_CLOCK_OFFSET                  31:0   timing loop integrator, signed, 0 while the loop is off
TR_OVERFLOW_COUNT                15:0   repacker overflows
EQ_CENTROID                      31:0   midpoint of the rows' main lobes, signed, 1/32 symbol
EQ_SINGULARITY_COUNT.GUARD       15:0   reloads triggered by the singularity guard
EQ_SINGULARITY_COUNT.HEADER      31:16  same-header reloads taken by a commit
FOE_FREQ                         31:0   frequency word in use, signed
FS_STATUS.LOCK                   0      frame lock
FS_STATUS.HEADER_FOUND           1      a header pair was reported since the last reset
FS_STATUS.SWAP                   2      X header found on the Y output
FS_STATUS.QUADRANT_X             5:4    quadrant of the X header
FS_STATUS.QUADRANT_Y             7:6    quadrant of the Y header
FS_STATUS.LANE_DISTANCE          15:8   lane distance between the headers, signed
CPR_SLIP_COUNT.X                 15:0   slips corrected on X
CPR_SLIP_COUNT.Y                 31:16  slips corrected on Y
===============================  =====  ==============================================

Performance monitor
~~~~~~~~~~~~~~~~~~~

The monitor's arithmetic, snapshot, capture states and timing are given in
the performance monitor section of the unit specification. Its registers
act at once. The ``PM_*`` registers other than ``PM_CONTROL`` read the
snapshot that the last ``PM_CONTROL.SNAPSHOT`` took, and they read 0 after
``rst_n``. A signed value alone in a register is sign-extended to 32 bits.
The 48-bit values are read as a ``_LO`` word (bits 31:0) and a ``_HI`` word
(bits 47:32 in bits 15:0).

==============================  =====  ==============================================
Register, field                 Bits   Meaning
==============================  =====  ==============================================
PM_CONTROL.SNAPSHOT             0      one-shot, copies the live values into the
                                       snapshot
PM_CONTROL.CLEAR                1      one-shot, restarts the live values from 0
PM_SLIP_COUNT.X                 15:0   slips on X, saturating
PM_SLIP_COUNT.Y                 31:16  slips on Y, saturating
PM_FOE_FREQ                     31:0   frequency word in use, signed
PM_FOE_INTEGRATOR               31:0   tracking integrator, signed
PM_CDC_BETA                     31:0   active dispersion coefficient, signed
PM_CDC_SCAN_BETA                31:0   best dispersion of the last scan, signed
PM_PILOTS_X, _Y                 31:0   pilots measured, saturating
PM_DECISION_ERRORS_X, _Y        31:0   pilots with a wrong hard decision, saturating
PM_SIGNAL_X_LO, _Y_LO           31:0   pilot signal energy, bits 31:0
PM_SIGNAL_X_HI, _Y_HI           15:0   pilot signal energy, bits 47:32, saturating
                                       at 2^48 − 1
PM_ERROR_X_LO, _Y_LO            31:0   pilot error energy, bits 31:0
PM_ERROR_X_HI, _Y_HI            15:0   pilot error energy, bits 47:32, saturating
                                       at 2^48 − 1
CAPTURE_CONTROL.TRIGGER         1:0    0 immediate, 1 frame start, 2 slip
CAPTURE_CONTROL.START           4      one-shot, arms a capture, reads 0
CAPTURE_CONTROL.ABORT           5      one-shot, aborts a capture, reads 0
CAPTURE_STATUS.BUSY             0      a capture is armed or running
CAPTURE_STATUS.RUNNING          1      the capture writes the RAM
CAPTURE_STATUS.DONE             2      the last capture filled the buffer
CAPTURE_STATUS.ABORTED          3      the last capture was aborted
CAPTURE_STATUS.MARKED           4      a captured block carried a commit marker
CAPTURE_STATUS.COUNT            28:16  entries per polarization written, 0 to 4,096
CAPTURE_FIRST.INDEX             13:0   frame index of lane 0 of the first captured
                                       block
CAPTURE_FIRST.LOCK              16     lock of the first captured block
CAPTURE_INDEX                   12:0   next entry to read, 2·k for X and 2·k + 1
                                       for Y of entry k
CAPTURE_DATA.RE                 15:0   in-phase component, sign-extended
CAPTURE_DATA.IM                 31:16  quadrature component, sign-extended
==============================  =====  ==============================================

A read of ``CAPTURE_DATA`` returns the entry that ``CAPTURE_INDEX`` names
and advances ``CAPTURE_INDEX`` by 1 modulo 8,192. An entry at or beyond
``COUNT`` reads 0. ``CAPTURE_FIRST`` reads 0 until a capture has written its
first block.

Access timing and errors
~~~~~~~~~~~~~~~~~~~~~~~~

``apb_pready`` is high in every access phase except in a read of
``CAPTURE_DATA`` outside a capture, which has three wait states while the
capture RAM is read, and after ``rst_n`` (below). A write takes effect at
the end of its access phase, so the next transfer already sees it. A read
returns the register contents at the end of the cycle before its access
phase completes, which is the setup phase except in these two cases. A read
of ``CAPTURE_DATA`` returns the RAM entry that ``CAPTURE_INDEX`` named in its
setup phase. When both cases meet, a read of ``CAPTURE_DATA`` whose setup
phase fell in the last cycle of the synchronized reset, the RAM is asked in
the first cycle after the reset and the access phase has four wait states.
``apb_prdata`` is 0 outside a read access phase.

A transfer to an unmapped address, or a write to an RO register, completes
with ``apb_pslverr`` high and has no effect, and an unmapped read returns 0.
``apb_pprot`` is ignored.

Requests that meet
~~~~~~~~~~~~~~~~~~

========================================  ==============================================================
Case                                      Outcome
========================================  ==============================================================
W1C write and event on one bit            the event wins and the bit stays set
``COMMIT.GO`` while busy                  ``COMMIT_PENDING`` is set and further writes merge into it.
                                          The pending commit starts in the cycle after
                                          ``COMMIT_BUSY`` clears and copies the shadows as they are then.
``COMMIT.GO`` during soft reset           held pending until the automatic commit after the release ends
Write to a shadow while busy              accepted, and taken by the next commit
Write to a shadow in the copy cycle       stored in the shadow, not part of that copy
One-shot fields                           cleared in the shadow in the copy cycle, unless the same cycle
                                          writes them, and cleared in the active copy when the commit
                                          finishes
Partial write (``apb_pstrb``)             only the strobed bytes change, range rules apply to the merged
                                          field, and W1C and ``GO`` act only in strobed bytes.
                                          A write with no strobe changes nothing and completes normally.
Write to an RO register                   ``apb_pslverr``, no effect
Unmapped address                          ``apb_pslverr``, no effect, a read returns 0
Read of ``COMMIT``                        returns 0, no error
Access right after ``rst_n`` ends         completes normally. Its access phase has one wait state if its
                                          setup phase fell in the last cycle of the synchronized reset.
Access right after soft reset ends        completes normally with no wait state
Soft reset during a commit                the active copy keeps the copied values, busy and the marker
                                          state clear, ``COMMIT_DONE`` is not set and a pending request
                                          stays pending. The automatic commit runs after the release.
Soft reset as a commit finishes           soft reset wins and ``COMMIT_DONE`` is not set
Write to ``LOS_*`` during a run           used from the next block, the run count is kept
Search result and a write to              the result wins, in the shadow and in the active copy
``FOE_FREQ_BASE`` or a commit copy in
the same cycle
Commit whose marked block enters the      the estimator keeps the result pending until control's copy
estimator after the search's landing      and loads it in place of the old base, so the result is
block and before the copy (at most 10     kept. The commit's other fields load as usual.
cycles)
Write of the search result itself to      the result is in the shadow and the active copy afterwards,
``FOE_FREQ_BASE`` in the copy cycle       the estimator's pending result clears on control's copy, and
                                          a commit loads the result
Write of another value to                 the same as a write of the result. The written value is lost
``FOE_FREQ_BASE`` in the copy cycle       and must be written again after the copy to take effect.
Scan result and a write to ``CDC_BETA``   the scan result wins, in the shadow and in the active copy
in the copy cycle that serves it
Second scan result before the first is    the later result replaces the earlier one, and one commit
applied                                   applies it
Soft reset with a scan result pending     the request is dropped and no commit applies it
Sequencer shadow write and an APB write   the sequencer's fields win, the other fields of the APB write
to one register in the same cycle         land
Sequencer commit while busy               merged into ``COMMIT_PENDING`` like a ``COMMIT.GO``
``HOLD`` set during a sequencer commit    the commit runs to its end, and the sequencer is OFF at once
Soft reset during a sequencer step        the sequencer is in DETECT at the end of the write, a commit
                                          it requested stays pending, and acquisition starts again from
                                          DETECT after the release
``PM_CONTROL.CLEAR`` and a block update   the live value becomes that block's increment alone
in the same cycle
``PM_CONTROL.SNAPSHOT`` and a block       the snapshot takes the live value before that block
update in the same cycle
``CAPTURE_CONTROL.START`` while a         ignored, the capture in progress goes on with its own trigger
capture is armed or running
``START`` and ``ABORT`` in one write      a capture in progress is aborted and nothing starts
Read of ``CAPTURE_DATA`` while a          ``apb_pslverr``, data 0, no wait state, no RAM access and
capture is armed or running               ``CAPTURE_INDEX`` unchanged
Soft reset or ``STATUS.LOS`` during a     the capture is aborted (``ABORTED`` set), its entries so far
capture                                   stay readable, and ``START`` is ignored while either is set
Commit during a capture                   the capture goes on and ``CAPTURE_STATUS.MARKED`` sets
Soft reset and the monitor                the live values, snapshot and capture RAM are kept, and the
                                          blocks inside the monitor's tap pipeline are lost
========================================  ==============================================================
