Control
=======

Control holds the APB4 slave, the register file with its shadow and active
copies, the commit sequencer, loss-of-signal detection and the interrupt
status. It has no datapath arithmetic. This section gives the cycle timing
that the testbench and the reference model need. The register map and the
outcome of requests that meet on one register are in the Registers section of
the interface specification.

Cycles are counted on ``clk``. A register written at the end of cycle t shows
its new value in cycle t + 1. Control registers every unit status input once,
so an input that is high in cycle t is seen by control in cycle t + 1. An APB
write acts at the end of its access phase.

Configuration outputs
---------------------

Each ``ctrl_*_cfg`` output is the active copy, straight from its flops.
``eq_cfg_t.format`` and ``frame_cfg_t.format`` both come from
``FRAME_FORMAT.FORMAT``. After ``rst_n`` the shadow and active copies hold
the reset values of the register map.

Commit sequence
---------------

The sequencer has six states:

========  =====  =============================================================
State     Busy   Meaning
========  =====  =============================================================
START     yes    waiting 8 cycles after a reset before the automatic commit
IDLE      no     no commit in progress
PREPARE   yes    the compensator fills its idle bank
ARMED     yes    the front end marks the next block it accepts
MARKED    yes    the marker travels to the demapper
HOLD      no     ``CONTROL.SOFT_RESET`` is set
========  =====  =============================================================

``STATUS.COMMIT_BUSY`` reads 1 in START, PREPARE, ARMED and MARKED.

A software commit starts in the cycle t in which the sequencer is IDLE and
either a ``COMMIT.GO`` write completes or ``COMMIT_PENDING`` is set. At the
end of cycle t:

* every active register loads its shadow (the shadows as they are before
  any write in cycle t),
* every one-shot field of the shadows clears, unless an APB write in cycle t
  sets it again,
* ``COMMIT_PENDING`` clears,
* the state becomes PREPARE.

``ctrl_cdc_prepare`` is then high for exactly cycle p = t + 1, together with
the new active values. In each cycle c ≥ p + 4 of PREPARE, control looks at
the ``bank_ready`` it registered from cycle c − 1. The first cycle c in
which that bit is 1 ends PREPARE, and ``ctrl_fe_commit`` is high for exactly
cycle c + 1 while the state becomes ARMED. The compensator must therefore
clear ``bank_ready`` no later than cycle p + 2 and keep it clear until its
idle bank holds the new coefficients. The front end marks the first block
it accepts after cycle c + 1 and pulses ``fe_ctrl_marked`` in the cycle
after that block. When control sees that pulse the state becomes MARKED.
Because the compensator's ``bank_ready`` is low from p + 1 for
``LANES`` + 2 cycles, PREPARE always ends in cycle c = p + ``LANES`` + 4.
``ctrl_fe_commit`` is then high in cycle t + ``LANES`` + 6, and the marked
block is the first block accepted in cycle t + ``LANES`` + 7 or later (at
LANES = 16, 23 cycles after the copy).

When control sees ``dm_ctrl_status.commit_done`` in MARKED (the pulse was in
cycle d, so control acts in cycle d + 1), at the end of cycle d + 1 the state
returns to IDLE, busy clears, ``IRQ_STATUS.COMMIT_DONE`` is set and every
one-shot field of the active copy clears. A pending commit starts in cycle
d + 2. A ``commit_done`` seen in any other state is ignored.

The commit sequence is a single request at a time on purpose, because only
one marker can be in flight and every later ``COMMIT.GO`` merges into the
pending flag.

Automatic commit after a reset
------------------------------

After ``rst_n`` the state is START with its count at 0, and the count rises
by one per cycle. In the cycle in which the count is 7, control starts a
commit as above except that the active registers keep their values and the
shadows are untouched. Counting the first cycle in which control's
``rst_n`` is high as cycle 0, ``ctrl_cdc_prepare`` is high in cycle 8.

Setting ``CONTROL.SOFT_RESET`` sends the state to HOLD at the end of the
access phase, from any state. In HOLD both pulses are low, busy is clear and
``COMMIT_PENDING`` keeps its value. The soft reset cancels everything in
flight, including a commit that would start in the cycle of the write that
sets the bit. That commit copies nothing and gives no prepare pulse. A
request from ``COMMIT.GO`` or the sequencer that was waiting in
``COMMIT_PENDING`` stays there and runs after the automatic commit that
follows the release, and a same-header or scan request is dropped as below.
A commit that started in the cycle before the write keeps its copy and is
ended like any commit in progress. Clearing the bit in cycle w sends the
state to START at the end of cycle w, so the automatic commit's
``ctrl_cdc_prepare`` is high in cycle w + 9. The datapath leaves its reset in
cycle w + 3, through its two-flop synchronizer. A ``COMMIT.GO`` in START or
HOLD sets ``COMMIT_PENDING``, and that commit runs after the automatic one.

Status timing
-------------

Control sees a unit's status one cycle after the unit sends it, and every
unit sends its status with the output of the block that causes it. So each
event that starts, ends or steers a commit reaches control a fixed number of
cycles after a block that the reference model can name, whatever the idle
pattern. The figures below add up the latencies given in the unit sections.
``F`` is the cycle of a block's ``fe_cdc_valid`` and ``E`` the cycle in which
timing recovery emits a block, whose ``tr_eq_valid`` is then high in
``E`` + 17.

============================================  ==============================================
Status                                        Cycle in which control sees it
============================================  ==============================================
``fe_ctrl_status.valid``                      F + 1
``cdc_ctrl_status.scan_started``              F + 2 for scan block 0
``cdc_ctrl_status.scan_done``                 F + 2 for the reporting block
``foe_ctrl_search_busy`` rising               E + 28 for the search's block 0
``foe_ctrl_status.search_started``            E + 36 for the search's block 0
``foe_ctrl_status.search_done``               E + 36 for the landing block
``fs_ctrl_status`` (``lock``,                 E + 46 for block n + W − 1, which releases
``header_found``, ``same_header``)            block n from the synchronizer's window
``dm_ctrl_status.commit_done``                E + 197 for the block that releases, at the
                                              input of carrier recovery, the first block
                                              that uses the new copy on lane 0
============================================  ==============================================

The symbol units add 17 cycles in timing recovery, 9 in the equalizer, 9
in the frequency offset estimator, 10 in the frame synchronizer after the
block that completes its window, 127 in carrier recovery after the block
that completes its delay and 24 from ``cpr_dm_valid`` to ``commit_done``,
and control adds one cycle for its register.

The soft reset bit in control's reset domain decides which unit status is
kept. Control registers no valid or event bit of the unit status at the end
of a cycle in which ``CONTROL.SOFT_RESET`` reads 1. These bits are the
``valid`` of ``fe_ctrl_status``, ``fe_ctrl_marked``, ``scan_done``,
``overflow``, ``singularity``, ``search_done``, ``foe_ctrl_search_busy``,
``same_header``, ``locked_event``, ``unlocked_event``, ``header_found``,
the two slip bits and ``commit_done``. For a write that sets the bit with
its access phase in cycle w, an event that a unit sends in cycle w or
earlier therefore reaches control under the rules of the soft reset (the
request flags stay 0, and a ``commit_done`` in HOLD is ignored). Every
later one is lost, so it adds to no counter, sets no interrupt or request
flag and is no block for loss-of-signal detection. The datapath reset is
asserted at the edge that ends cycle w, and only its release goes through
the two-flop synchronizer, so the units send only their reset status from
cycle w + 1 (``fs_ctrl_status.lock`` is 0 from that cycle). The boundary
above does not depend on how soon that reset reaches their flops. The value
fields of the unit status, and the monitor's readbacks (performance monitor
section, Frequency and dispersion readbacks), are registered as they come at the end of a cycle in which
``CONTROL.SOFT_RESET`` reads 0, and at the end of a cycle in which it reads 1
control registers the units' reset status in their place: every field 0
except the compensator's ``bank_ready``, which is 1. The readbacks and
``STATUS.FRAME_LOCK`` therefore show the units' reset status from cycle
w + 2, whatever the delay of the datapath reset network, and no flop of
control's reset domain takes a value from a flop that the soft reset clears
while it reads 1.

Same-header reload
------------------

When the frame synchronizer finds one reference's header on both outputs,
both outputs carry the same transmitted polarization and the equalizer's Y
row has to be rebuilt from the X row. The frame synchronizer reports this
with a one-cycle ``fs_ctrl_status.same_header``. Control turns it into a
one-shot reload command that travels with a commit, so the reload lands on a
block that the reference model can name.

Control keeps one request flag, 0 after ``rst_n`` and shown as
``STATUS.RELOAD_PENDING``. A ``same_header`` pulse seen in cycle t sets it at
the end of cycle t. Further pulses while it is set merge into it.

The sequencer treats the flag as one more reason to start a commit. In IDLE
a commit starts when a ``COMMIT.GO`` write completes, ``COMMIT_PENDING`` is
set or the request flag is set. Every commit that starts while the flag is
set (the automatic one included) serves it in its copy cycle t:

* ``eq_cfg_t.y_reload`` of the active copy is set at the end of cycle t, on
  top of whatever else the commit loads,
* the request flag clears, unless a new pulse is seen in cycle t, which
  stays pending for the next commit,
* ``EQ_SINGULARITY_COUNT.HEADER`` adds one and ``IRQ_STATUS.EQ_HEADER`` is
  set at the same edge.

A commit started by the flag alone is a reload commit. It runs like the
automatic commit: the active registers keep their values apart from
``y_reload``, and the shadows are untouched. Like every commit it ends
with ``COMMIT_DONE``, and ``y_reload`` clears with the other one-shot
fields of the active copy. A software write of ``EQ_COMMAND.Y_RELOAD`` takes
the ordinary commit path and is not counted.

While ``CONTROL.SOFT_RESET`` is set the request flag is held at 0, because
the datapath it refers to is being reset.

Frequency search result
-----------------------

The frequency offset estimator loads its own base with the search result on
the landing block, and control keeps the registers in step with it so that a
later commit does not reload the old base. When control sees
``foe_ctrl_status.search_done`` in cycle t, the shadow and the active
``FOE_FREQ_BASE`` both take ``foe_ctrl_status.freq`` of that cycle, which is
the result, at the end of cycle t. No commit is started, because the
estimator already uses the result. The result wins over an APB write to
``FOE_FREQ_BASE`` in cycle t and over a commit that copies in cycle t, so
both copies hold the result afterwards. Control pulses ``ctrl_foe_copied``
in cycle t + 1, the first cycle in which ``ctrl_foe_cfg`` shows the copy,
and the estimator clears its pending result on that pulse, whatever value
software wrote.

The estimator also sends its search running flag on a wire of its own,
``foe_ctrl_search_busy``, high from the cycle after a search's block 0
enters the estimator up to and including the cycle in which its landing
block enters. The wire is not part of ``foe_status_t``, because it does not
follow the output blocks. Control registers it once like every status
input and keeps a busy flag, shown as ``STATUS.SEARCH_BUSY``::

   busy = !soft_reset && (search_busy_seen || (busy && !search_done_seen))

where ``soft_reset`` is ``CONTROL.SOFT_RESET``. The flag therefore rises
three cycles after block 0 enters and falls at the edge that copies the
result into ``FOE_FREQ_BASE``, so software that sees it clear can read the
result from either register. A search that starts on its predecessor's
landing block, or abandons a search that is still running, keeps the flag
set throughout, and the flag then falls on the new search's result. A soft
reset aborts the search without a result, and the flag clears with it.

Dispersion scan result
----------------------

The compensator does not change its own table after a scan. Control applies
the result with a commit of its own, so the new coefficients land on a
marked block like every other change.

Control keeps a scan request flag, 0 after ``rst_n`` and shown as
``STATUS.SCAN_PENDING``, and a 32-bit request value. A
``cdc_ctrl_status.scan_done`` seen in cycle t sets the flag and loads the
request value from ``cdc_ctrl_status.scan_beta`` at the end of cycle t. A
later result that arrives before the flag is served replaces the value. An
abandoned scan sends no ``scan_done``, so it requests nothing.

The commit sequencer treats the flag like the reload flag. In IDLE a commit
starts when a ``COMMIT.GO`` write completes, ``COMMIT_PENDING`` is set, the
reload flag is set or the scan flag is set. Every commit that starts while the scan
flag is set (the automatic one included) serves it in its copy cycle t:

* the shadow and the active ``CDC_BETA`` take the request value at the end
  of cycle t, on top of whatever else the commit loads. The result wins over
  the copied shadow and over an APB write to ``CDC_BETA`` in cycle t,
* the flag clears, unless a new ``scan_done`` is seen in cycle t, which
  stays pending with its own value for the next commit.

A commit started by the scan flag alone, or by the two flags together, runs
like the automatic commit apart from the fields above: the other active
registers keep their values and the shadows are untouched. Its prepare pulse
carries the new ``beta``, the compensator fills its idle bank from it, and
the marked block is the first one filtered with the scan's result. Like
every commit it ends with ``COMMIT_DONE``. The end of the scan itself sets
``IRQ_STATUS.CDC_SCAN_DONE``.

While ``CONTROL.SOFT_RESET`` is set the scan flag is held at 0, as the
reload flag is, so a result that has not been applied by then is dropped.

Acquisition sequencer
---------------------

The sequencer takes the slice from a cold start to decision-directed
tracking without software. It walks through the steps below, writes the
fields each step needs into the shadows and commits them through the
ordinary commit path, so every change it makes lands on a marked block.
After ``rst_n`` it runs (``ACQ_CONTROL.HOLD`` = 0) and waits in DETECT for
signal, so the slice acquires by itself from reset and again after every
loss of signal.

Software that steps acquisition itself sets ``HOLD`` after ``rst_n`` and
before the first block of signal reaches the front end. DETECT writes
nothing and requests no commit, so a sequencer held from DETECT leaves the
shadows, the active copy and ``COMMIT_PENDING`` exactly as software and
the automatic commit left them. Setting ``HOLD`` later does not undo the
fields that the sequencer has already written or a commit that it has
already requested.

Steps
~~~~~

Each step has a limit register ``ACQ_LIMIT_<step>`` counted in blocks. In a
step that waits for an event the limit is a timeout, and 0 means no
timeout. A timeout is compared with the step's timeout count, which leaves
out the blocks in which the step waits for a commit of its own (Restarts
below). A dwell step ends once its block count has reached the limit and
its commit has finished.

=====  ========  ======================================================  ==========================  ========
Step   Name      Shadow fields written on entry, then a commit           Leaves when                 Limit
=====  ========  ======================================================  ==========================  ========
0      OFF       none, the sequencer is held                             ``HOLD`` clears             none
1      DETECT    none                                                    ``STATUS.LOS`` is 0         timeout
2      SCAN      ``CDC_COMMAND.SCAN_START`` = 1,                         the commit that applies     timeout
                 ``TR_CONTROL.LOOP_ENABLE`` = 0,                         the step's own scan result
                 ``FOE_CONTROL.TRACK_ENABLE`` = 0                        finishes
3      TIMING    ``TR_CONTROL.LOOP_ENABLE`` = 1, ``TRACK`` = 0,          limit reached               dwell
                 ``EQ_CONTROL.FREEZE`` = 1, ``EQ_COMMAND.TAP_INIT`` = 1
4      CMA       ``EQ_CONTROL.MODE`` = CMA, ``FREEZE`` = 0               limit reached               dwell
5      SEARCH    ``FOE_CONTROL.TRACK_ENABLE`` = 0,                       the step's own search       timeout
                 ``FOE_COMMAND.SEARCH_START`` = 1                        result is copied into
                                                                         ``FOE_FREQ_BASE``
6      FRAME     none, corrections on header reports (below)             ``STATUS.FRAME_LOCK`` is 1  timeout
7      PILOT     ``FOE_CONTROL.TRACK_ENABLE`` = 1                        limit reached               dwell
8      RDE       ``EQ_CONTROL.MODE`` = RDE                               limit reached               dwell
9      DD        ``EQ_CONTROL.MODE`` = DD, ``TR_CONTROL.TRACK`` = 1      never                       none
=====  ========  ======================================================  ==========================  ========

Every field the table does not name keeps the value software wrote, so
gains, step sizes and search steps stay under software control.

SCAN stops the timing loop, and TIMING starts it again once the scan result
is applied. Until then the compensator's table does not match the fibre, and
near the ends of the scan range the dispersion cancels the clock tone, so
the loop would integrate noise. A stopped loop clears its integrator (timing
recovery specification, Loop), so TIMING always starts from a clock offset
of zero. The loop still runs in DETECT after ``rst_n``, because
``TR_CONTROL`` resets with ``LOOP_ENABLE`` = 1 for software that steps
acquisition itself.

PILOT is the tracking step. It writes ``FOE_CONTROL.TRACK_ENABLE`` = 1 and
nothing else, and it is entered only after SEARCH has seen the search result
land and FRAME has seen the frame synchronizer lock. In blind mode it starts
tracking on the blind phase in the same way, although the step keeps its
name. Before it, tracking is off from the commit of SCAN on, because SCAN is
the first step of every pass after DETECT. So every restart (timeout, loss
of signal, soft reset or a release of ``HOLD``) clears tracking again before
the slice can lock, and while ``TRACK_ENABLE`` is 0 the estimator holds its
integrator at zero and ignores the frequency error of carrier recovery.
Without this a blind frequency error that is measured before the search
would be collected by the integrator, and the NCO would end at twice the
offset once the search result is added (design review case DR-14).
``FOE_CONTROL`` still resets to ``TRACK_ENABLE`` = 1 for software that steps
acquisition itself. Whatever the integrator collects between ``rst_n`` and
the commit of SCAN is cleared when that commit lands, before the search
starts.

The sequencer changes step at the end of a cycle. The entry cycle e of a
step is the first cycle in which ``ACQ_STATUS`` shows it, and the block
count is 0 in that cycle. Every valid ``fe_ctrl_status`` that control sees
in a cycle c ≥ e, which is one per block the front end accepts, adds one to
the count at the end of cycle c. The exit conditions are looked at in every
cycle c ≥ e, and one that holds in cycle c moves the sequencer on at the
end of cycle c:

=======  ===============================================================
Step     Exit condition in cycle c
=======  ===============================================================
DETECT   ``STATUS.LOS`` is 0
SCAN     the commit that applies the step's own scan result ends in
         cycle c, at the edge that sets ``COMMIT_DONE``
SEARCH   the step's own search result was copied into ``FOE_FREQ_BASE``
         at the end of an earlier cycle of the step
FRAME    ``STATUS.FRAME_LOCK`` is 1
dwell    the block count is at least the step's limit
=======  ===============================================================

In every step but DETECT the sequencer's own commits must also have
finished, as described under Writes and commits.

A scan or search that started before a restart can still be running when
the next pass reaches SCAN or SEARCH. The step's commit starts a new one,
which abandons the old run, but a result that the old run reported before
that start can still reach control during the step. Control therefore keeps
a scan start flag and a search start flag. Both clear at every step change,
restarts included, so they are clear in the entry cycle of every step. The
scan start flag is set at the end of a cycle of SCAN in which control sees
``cdc_ctrl_status.scan_started``, and the search start flag at the end of a
cycle of SEARCH in which it sees ``foe_ctrl_status.search_started``. The
step's own result is then:

* in SCAN, a ``scan_done`` that control sees while the scan start flag is
  set. The commit that applies it is the first commit that serves the scan
  request flag (Dispersion scan result above) and starts in a later cycle
  of the step.
* in SEARCH, a ``search_done`` that control sees while the search start
  flag is set, whose result is copied into ``FOE_FREQ_BASE`` at the end of
  that cycle.

A ``scan_done`` or ``search_done`` seen before the start report, or in the
same cycle, belongs to an earlier run. Control applies it or copies it as
usual, but it does not end the step. For example, when a restart leaves a
scan running and the next pass's SCAN commit marks its block before that
scan reports, the old scan is abandoned on the marked block and reports
nothing, and SCAN ends on the commit that applies the new scan's result.
When the old scan reports first, its result is written into ``CDC_BETA``
and applied by a commit of its own, and SCAN still waits for the new
scan's result, which is applied after it.

In FRAME, a header report (``fs_ctrl_status.header_found``) seen in a
cycle c in which ``STATUS.FRAME_LOCK`` is 0 and no correction commit of
this step is in progress starts one correction, written at the end of
cycle c like an entry:

* if ``swap`` is 1, ``EQ_COMMAND.ROW_EXCHANGE`` = 1,
* otherwise, if ``lane_distance`` ``d`` is not 0 and lies in −7 … 7,
  ``EQ_COMMAND.Y_SHIFT`` = ``d``,
* otherwise nothing.

Reports during a correction commit are ignored, because the next header
after it shows whether the correction worked. Lock needs both headers on
the same symbol, so a distance beyond ±7 ends in a timeout.

The sequencer enters DD only after RDE's dwell, and it sets
``IRQ_STATUS.ACQ_DONE`` at the edge at which DD's commit sets
``COMMIT_DONE``. It then stays in DD
until loss of signal, a soft reset or ``HOLD``.

Writes and commits
~~~~~~~~~~~~~~~~~~

On entry to a step in cycle e, the sequencer writes its fields into the
shadows at the end of cycle e and sets ``COMMIT_PENDING`` at the same edge,
as a ``COMMIT.GO`` that waits would. The commit therefore starts in cycle
e + 1 at the earliest and copies the new fields. An APB write to the same
register in cycle e lands in every field the sequencer does not write, and
the sequencer's fields win. Software writes to other registers merge into
the same commit if they come before its copy cycle.

When the entry write meets the copy of a commit that starts in cycle e, the
copy takes the shadows as they were before the write, and ``COMMIT_PENDING``
stays set, so the step's fields go with the next commit. That is the order
of any write in a copy cycle, and it keeps the rule that a step's fields
are copied in cycle e + 1 at the earliest.

An APB write to a shadow register in the copy cycle t of a commit that
carries the sequencer's fields is treated like any write in a copy cycle.
The active copy takes the shadows as they were before the write, so it gets
the sequencer's fields and the earlier software values, and the write stays
in the shadow and takes effect at the next commit. A one-shot field that the
write sets stays set in the shadow for that commit, and a one-shot field that
the sequencer set is copied even when the write clears it in the shadow. We
chose this because software cannot see the copy cycle: it sees
``COMMIT_BUSY`` rise only afterwards, and the interface specification already
lets a write during a commit wait for the next one. So a write in the copy
cycle behaves exactly like a write one cycle later, it is neither lost nor
split across two commits, and the step's own fields land on the marked
block that the step table names. Note that a software value written this way
into a field the sequencer owns is carried by the next commit (usually the
next step's), unless that step writes the field again. For example, a
``FOE_COMMAND`` write of 0 in the copy cycle of SEARCH's commit still lets the
search start on that commit's marked block, and a new ``FE_POWER_TARGET``
written in the copy cycle of CMA's commit lands with SEARCH's commit.

The sequencer waits for the commit that copies its fields to finish before
it leaves a step, even when the step's condition is met earlier. That
commit is in progress from the write to the edge that sets ``COMMIT_DONE``,
and it counts as finished from the next cycle on. A step that ends on an
exit condition therefore leaves two cycles after its commit's
``commit_done`` reaches control at the earliest. Its block count runs
during the commit, and its timeout count does not (Restarts below). While
the frame synchronizer is locked a commit ends only after the first frame
start after its marker (interface specification, Commits), up to 16,384 /
LANES blocks later, and SCAN can wait for three commits: one that a
restart left running, its own and the one that applies its scan.

Restarts
~~~~~~~~

Beside its block count every step keeps a timeout count. It is 0 in the
entry cycle e and adds one at the end of every cycle c ≥ e in which control
sees a valid ``fe_ctrl_status`` and the step does not wait for a commit of
its own. A step waits for a commit of its own in cycle c when

* c is its entry cycle and the step writes fields on entry (every step but
  OFF, DETECT and FRAME),
* it wrote fields at the end of an earlier cycle of the step, on entry or as
  a FRAME correction, and the commit that copies them has not finished: c
  lies after the write and no later than the cycle at whose end that commit
  sets ``COMMIT_DONE``, or
* the step is SCAN and control saw the step's own ``scan_done`` in an
  earlier cycle of the step, so that only the commit that applies it is
  left.

The timeout count saturates at 2^24 − 1 and is not readable. A step times
out in a cycle in which it does not wait for a commit of its own, its
timeout count equals a non-zero timeout and its exit condition does not
hold. The time that a step's commits wait for a frame start therefore never
uses up its timeout, at any build size. The timeout sends the
sequencer to DETECT, adds one to ``ACQ_RESTARTS.TIMEOUTS`` and sets
``IRQ_STATUS.ACQ_TIMEOUT`` at the same edge. A change of ``LOS`` from 0 to 1
in any step after DETECT sends it to DETECT and adds one to
``ACQ_RESTARTS.LOS`` at the edge at which ``LOS`` changes, which is the edge
that sets ``IRQ_STATUS.LOS_SET``. DETECT writes nothing, and the next pass through SCAN
and TIMING scans the dispersion again and puts the taps back to their
initial values. A restart does not cancel a commit that is already pending or
running. Nor does it cancel a scan or search that is running. The next
pass's start abandons it, and SCAN and SEARCH end only on the result of the
run that their own commit started.

Setting ``HOLD`` sends the sequencer to OFF at the end of the write, from
any step, and clearing it sends it to DETECT. Setting
``CONTROL.SOFT_RESET`` sends it to DETECT at the end of the write, like
the commit sequencer. It is held there (or in OFF when held), writes
nothing and counts nothing until the end of the write that clears the bit,
so the release restarts acquisition from signal detect. The two
restart counters wrap modulo 2^16 and are cleared only by ``rst_n``.

When several of these meet in one cycle, ``HOLD`` comes first, then the
soft reset, then loss of signal, then the step's own exit and last the
timeout. A step that ``HOLD``, the soft reset or loss of signal ends in its
own entry cycle writes nothing and requests no commit, because its writes
would fall on the same edge as the restart.

After ``rst_n`` the first cycle of DETECT is the first cycle in which
control's synchronized reset is high, and after a soft reset it is the cycle
after the write that clears the bit. An APB access whose setup phase is that
cycle completes without wait states and reads ``ACQ_STATUS`` as DETECT with
its count at 0.

``ACQ_STATUS`` shows the step and its block count, saturating at
2^24 − 1, and ``STATUS`` shows the step again in bits 11:8. After ``rst_n``
the step is DETECT with its count at 0.

Default limits
~~~~~~~~~~~~~~

The limits reset to values that let every corner of the acquisition sweep
of ``make targets`` end FRAME on lock within three quarters of 2^20
symbols, so that the spread between seeds stays inside the requirement of
2^20. A dwell is the time its step needs to settle. A timeout lies well
above the longest time its step took in the sweep: at least 1.5 times it
for a step whose time is fixed by a block count (SCAN, SEARCH), and at
least twice it for a step whose time varies with the channel (FRAME). A
timeout only costs time once its step has failed, but then it costs a whole
pass, so lock within the margin is reached only on a pass without a
timeout, and the lock time is the sum of the step times below. The times
below include the waits for commits, which the timeout count leaves out.

The table gives the symbols each step of the locking pass took at
LANES = 128 in that sweep (C model, QPSK at 12 dB, three seeds at each of
eleven corners from reset, ``make targets``). SEARCH takes the same time on
every run, because its work is counted in blocks. FRAME is shortest at
small offsets, where the frame synchronizer locks before the search result
lands.

======  =============================================  =================  ===========================
Step    What sets its time                             Measured           Default limit (LANES 128)
======  =============================================  =================  ===========================
DETECT  ``LOS_COUNT`` blocks of signal                 8,192              none
SCAN    scan blocks, ``SCAN_WAIT``, bank prepare, two  97,024 to 112,128  timeout 4,096 blocks
        commits                                                           (524,288)
TIMING  dwell for the timing loop's pull-in from zero  65,664             dwell 2^16 / LANES
                                                                          (65,536)
CMA     dwell for the equalizer's convergence          262,272            dwell 2^18 / LANES
                                                                          (262,144)
SEARCH  ``SEARCH_BLOCKS``, the start commit's          94,592             timeout 2 · SEARCH_BLOCKS
        prepare, control's copy of the result                             (153,856)
FRAME   two headers on one symbol, one more frame per  128 to 65,024      timeout 8 · 16384 / LANES
        correction                                                        (131,072)
======  =============================================  =================  ===========================

CMA's dwell was 2^17 / LANES before. Near both ends of the dispersion scan
range the equalizer needs longer on some seeds, and a search on an output
that has not converged yet can return a wrong word and cost a restart. The
dwell is doubled for that, which adds 131,072 symbols to every lock, and
the sweep still ends FRAME within 593,152 symbols, and within 529,024
after a loss of signal, counted from the signal's return. The timeouts keep
their values, which meet the rule above. PILOT and RDE come after lock and
do not count.

Loss of signal
--------------

``LOS`` is 1 after ``rst_n``. Every valid ``fe_ctrl_status`` is one block.
A block holds 8·LANES ADC samples, so ``LOS_THRESHOLD`` is compared as a
mean square per sample. A block is weak when
``power < LOS_THRESHOLD · 8 · LANES`` (unsigned, exact) and strong
otherwise. The default of 64 is an ADC RMS of 8 LSB, 12 dB below the
front end's nominal input of 32 LSB.

In addition, 4,096 consecutive cycles in which control sees no valid
``fe_ctrl_status`` count as one weak block, and the idle count then starts
again from 0. The idle count also restarts at every valid block, so a
stopped input or a held soft reset raises ``LOS`` after about
``LOS_COUNT`` · 4,096 cycles.

A 16-bit run count starts at 0. For each block:

* if the block is weak and ``LOS`` is 1, or strong and ``LOS`` is 0, the run
  count returns to 0,
* otherwise, if the run count plus one is at least ``LOS_COUNT``, ``LOS``
  toggles and the run count returns to 0,
* otherwise the run count rises by one.

So ``LOS_COUNT`` = 0 acts as 1. A block seen in cycle t updates ``LOS`` at
the end of cycle t, and a change of ``LOS`` sets ``IRQ_STATUS.LOS_SET`` or
``IRQ_STATUS.LOS_CLEAR`` at the same edge. Soft reset does not touch this
state.

Interrupts
----------

Each status event is a one-cycle pulse. An event at the ``fd_ctrl`` input in
cycle t is seen in cycle t + 1 and sets its ``IRQ_STATUS`` bit at the end of
cycle t + 1. A W1C write in the same cycle does not clear a bit that is being
set. ``irq`` is a flop, high in cycle t + 1 when ``IRQ_STATUS`` and
``IRQ_ENABLE`` share a set bit in cycle t.

=================  ==================================================
Bit                Event
=================  ==================================================
LOS_SET            ``LOS`` changes from 0 to 1
LOS_CLEAR          ``LOS`` changes from 1 to 0
FRAME_LOCK         ``fs_ctrl_status.locked_event``
FRAME_UNLOCK       ``fs_ctrl_status.unlocked_event``
TR_OVERFLOW        ``tr_ctrl_status.overflow``
EQ_SINGULARITY     ``eq_ctrl_status.singularity``
EQ_HEADER          a commit serving a same-header request, as above
COMMIT_DONE        a commit ends in MARKED as above
CPR_SLIP           ``cpr_ctrl_status.slip_x`` or ``slip_y``
CDC_SCAN_DONE      ``cdc_ctrl_status.scan_done``
FOE_SEARCH_DONE    ``foe_ctrl_status.search_done``
ACQ_DONE           the sequencer's DD commit finishing
ACQ_TIMEOUT        a sequencer timeout
=================  ==================================================

The counters ``TR_OVERFLOW_COUNT``, ``EQ_SINGULARITY_COUNT`` and
``CPR_SLIP_COUNT`` add one for each pulse of their event, at the same edge as
the status bit. ``EQ_SINGULARITY_COUNT.GUARD`` counts ``eq_ctrl_status.singularity``
and ``EQ_SINGULARITY_COUNT.HEADER`` counts the commits that serve a reload
request.

Performance monitor access
--------------------------

Control forwards every APB access to the performance monitor, which decodes
the offsets from 0x400 up and returns its read word, a hit and a read-only
flag, merged into control's response like the register file's own. A write
reaches the monitor at the end of its access phase, as any other write.

A read of ``CAPTURE_DATA`` outside a capture needs the capture RAM. In its
setup phase (cycle t) control pulses ``ctrl_pm_read`` and holds
``apb_pready`` low. The monitor reads the RAM in cycle t + 1, selects and
registers the entry in cycle t + 2 and returns it with ``pm_ctrl_data_valid``
in cycle t + 3, when control registers it into ``apb_prdata`` with
``apb_pready`` high. The access phase therefore has three wait states and
completes in cycle t + 4. During a capture the monitor flags the read as
refused, and it completes without wait states and with ``apb_pslverr``.

Resets
------

``rst_n`` returns every register, the sequencer, the loss-of-signal state and
the interrupt state to their reset values, and control's outputs are low or
at their reset values while it is held. The soft reset acts on the commit
sequencer, the acquisition sequencer, the request flags and the search busy
flag as described above
and clears ``FS_STATUS.HEADER_FOUND``. The
other registers, the active copy, the interrupt state, the counters and
loss-of-signal detection keep working, and the readbacks show the units'
reset status, except ``FE_POWER``, which keeps the power of the last block
reported before the reset.
