Khojak GNSS disciplining design specification
=============================================

The GNSS disciplining block measures the 1PPS of a GNSS timing receiver
against a local time scale and steers that time scale onto GNSS time. It
removes the receiver's sawtooth, the quantization of each pulse to the
receiver's own clock, using the correction that the receiver reports with
each pulse. While GNSS is good it learns the frequency and the linear aging
of the local oscillator, and when GNSS is lost it keeps time in holdover on
what it learned. It is the second companion block of Khojak-FLL and is used
alone. It shares no state with the Khojak-FLL or DDMTD top levels, only the
library units ``kfl_sync``, ``kfl_rst_sync``, ``kfl_mul``, ``kfl_arb`` and the
time scale ``kfl_tod``. Temperature compensation is not part of the block.
Ports, registers, timing and the outcome of each collision are given in the
Khojak GNSS disciplining interface specification.

Principle
---------

The time scale counts seconds and ticks of ``clk_i`` (425 MHz, one tick is
2.353 ns) with ``TPS`` ticks per second, and emits its own 1PPS. The
receiver's 1PPS is stamped with the time scale's position, and the time
error te of a pulse is that position taken relative to the nearest local
second, in phase units of 2^-8 tick (9.19 ps). A positive te means that the
local second came before the GNSS second. The time scale is then ahead and
its rate must fall.

The servo's output is a fractional frequency word y, 48 bits signed with its
LSB at 2^-52, in the format of Khojak-FLL's y. The routines that compute it
saturate it at ±``Y_MAX`` (``Y_BIAS``, taken in OFF and at the change to
ACQUIRE, is not clamped), and ``Y_MAX`` may be set up to the full range of the
word because compressed-time tests scale frequency offsets. The block steers in one of two ways, chosen by
``CTRL.STEER`` while the servo is off (mode OFF and EN at 0):

* DIGITAL: the oscillator behind ``clk_i`` runs free, and the time scale
  advances by 1 + y ticks per tick, with y as its increment. The 1PPS output
  and the time of day follow GNSS without any change to the oscillator.
* OSC: y leaves the block on ``freq_word_o`` with a one-tick ``freq_load_o``
  to steer the oscillator or synthesizer that makes ``clk_i``, or to be added
  by software to Khojak-FLL's output correction. The time scale then counts
  whole ticks (increment 0).

``freq_word_o`` carries y in both modes and is loaded at each servo update,
and can be monitored in DIGITAL mode too.

The servo first pulls the frequency in (ACQUIRE), may then step the time
scale once onto GNSS time (a jam), and then tracks the phase with a PI loop
(TRACK). While it is locked it averages its integrator over windows of
slots, and the slope between windows gives the aging. On loss of GNSS it
predicts y from the last average and the aging (HOLDOVER).

Clocks and reset
----------------

The block has one clock, ``clk_i``, and one asynchronous active-low reset,
``rst_ni``. ``kfl_rst_sync`` asserts the internal reset asynchronously and
releases it at the second rising edge of ``clk_i`` after ``rst_ni`` rises.
With one clock domain, a reset always returns the whole block,
time scale included, to its reset state. ``gnss_pps_i`` is the only
asynchronous input and enters a ``kfl_sync``. There are no RAMs.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``kfl_gnss_pps``
     - pulse front end: synchronizer, polarity, edge detection, minimum-width
       qualification, stamp and te, slot assignment and close, pulse checks,
       reference, QERR store, empty-slot count and loss of signal
   * - ``kfl_tod``
     - the time scale, shared with Khojak-FLL
   * - ``kfl_gnss_srv``
     - modes, pulse and close routines as requests to the shared unit, lock
       detector, frequency acquisition, jam, PI loop, learning, holdover,
       load tick
   * - ``kfl_gnss_mac``
     - the one multiplier (``kfl_mul``, 18 x 24 bits) and the one 48-bit
       adder, micro-sequenced from a constant table, two request ports
       arbitrated by ``kfl_arb``, one routine at a time
   * - ``kfl_gnss_reg``
     - APB4 slave, settings, status, read-back, counters, interrupts
   * - ``kfl_gnss_top``
     - connects the units by name and selects the step operands of the time
       scale

``kfl_gnss_pkg`` holds the configuration struct ``kfl_gnss_cfg_t``, the
widths, the register offsets and bit positions, the reset values of the
settings, and the settings, event, status, request and response structs that
pass between the units. Each unit takes ``parameter kfl_gnss_cfg_t CFG``
(except ``kfl_gnss_mac``, which needs only its port count) and its struct
types as type parameters.

.. list-table::
   :header-rows: 1

   * - ``kfl_gnss_cfg_t`` field
     - default
     - use
   * - ``SyncStages``
     - 2
     - flops in the ``kfl_sync`` of ``gnss_pps_i``
   * - ``MinTps``
     - 4,096
     - smallest ``TPS`` that a write may set
   * - ``AddrW``
     - 12
     - APB address width
   * - ``DataW``
     - 32
     - APB data width

Time scale
----------

``kfl_tod`` is the time scale of Khojak-FLL, used here as a library unit. It
keeps a 64-bit count ``{sec, ticks}`` with a 52-bit fraction of a tick below
it. Each tick the fraction adds the increment (signed, LSB 2^-52 tick) and
``ticks`` advances by one plus the fraction's carry or borrow. When ``ticks``
reaches ``TPS`` it wraps and ``sec`` counts up. The unit places a 1PPS edge
with a 4-bit fine code for an external delay line, takes a signed phase step
of ticks and sixteenths, and runs a bounded slew. Its behaviour is given in
the Khojak-FLL design specification, section Time of day. The timing that
this block relies on, the position seen by the pulse front end and the
fine-code rule, is given in the interface specification, sections Time
scale position and 1PPS output.

The unit's ports were generalized once for both blocks, and Khojak-FLL uses
the same ports. Its types come from ``kfl_tod_pkg`` rather than from a block
package, the slew word arrives on ``slew_load_i`` and ``slew_word_i`` rather
than from Khojak-FLL's register bus, and ``stat_o.frac`` reports the top 8
fraction bits that belong with ``stat_o.ticks``, for the pulse front end to
stamp to a phase unit.

In this block the servo owns the increment and the phase step. At the end
of each routine it loads the increment (y in DIGITAL, 0 in OSC) and the slew
word ``(DIGITAL ? y : 0) + SLEW_RATE``, and a jam drives the step. Software
sets the seconds count and may step or slew the time scale only while the
servo is off. ``kfl_gnss_top`` therefore takes the step operands from the
servo's jam while the mode is not OFF and from the registers while it is
OFF. Both sources hold the operands from at least one tick before the step
pulse, because ``kfl_tod`` registers the step offsets a tick early.

The fine code of the 1PPS is taken from the fraction without dividing by
1 + y, as in Khojak-FLL. The edge is therefore off the exact crossing by at
most ``|y|`` tick, which is 1.5e-5 tick at an offset of 15 ppm but reaches a
sixteenth in compressed-time tests where y is about 0.016. This is the
specified rule, and the testbench's edge model applies it too.

Pulses and slots
----------------

``kfl_gnss_pps`` turns the receiver's pulse into events for the servo.
``gnss_pps_i`` passes a ``kfl_sync`` of ``CFG.SyncStages`` flops and is
inverted when ``CTRL.POL`` is 1 (active-low pulse). A rising edge of the
result opens a candidate pulse in its detection tick, and the position of
the time scale in that tick gives the stamp. The stamp removes the
synchronizer latency and half a tick more, because an asynchronous edge
arrives between 0 and 1 tick before the clock edge that first samples it,
half a tick on average. The stamp rule, with L and the wrap into te, is
given in the interface specification, section 1PPS input.

The pulse is qualified when the synchronized input has stayed high for
``MIN_HIGH`` consecutive ticks, the detection tick included (0 acts as 1). The
qualification tick is the detection tick plus ``MIN_HIGH`` - 1. A high level
that falls earlier is a glitch, which is counted and otherwise ignored. A
qualified pulse keeps the stamp of its detection tick. A change of POL finds
no edge in its own tick and drops a pulse that is waiting for qualification
without a glitch. A POL write alone makes neither a pulse nor a glitch. Two
qualification ticks are at least two ticks apart.

Slots
~~~~~

Time is cut into slots, one per local second. Slot S covers the positions
from ``TPS/2`` (``TPS >> 1`` ticks) in second S - 1 up to just before
``TPS/2`` in second S, and the pulse that marks second S falls in the middle
of slot S. The slot number is 32 bits. The slot open at a position with
second s and tick count t is therefore s when ``t < TPS/2`` and s + 1
otherwise.

The unit keeps the last closed slot C, which is -1 after reset. In each tick
in which the slot before the open one is later than C, compared as a signed
32-bit difference, that slot closes and becomes C. Normally this is slot s,
in the first tick with ``t >= TPS/2``. A forward step from just below
``TPS/2`` across the end of the second lands below ``TPS/2`` of the next
second, and then the slot it passed closes in the tick of the step instead of
being skipped. A step back before ``TPS/2`` after a close does not close that
slot again. Because a step is less than half a second, at most one slot
closes in a tick, and each slot closes once.

A seconds load (``SEC_SET``, only while the servo is off) is recognized from
the position alone. In each tick the change of seconds must be explained by
no change, a forward wrap (+1 with the tick count falling) or a backward wrap
(-1 with the count moving from the lower half to the upper half). Any other
change, a tick count at or above ``TPS``, or unchanged seconds while the
count moves from the last quarter of the second to the first, re-bases C to
s - 1 when ``t < TPS/2`` and to s otherwise, without a close. The quarter
test compares the previous and the present count with the quarters of the
TPS that made the present count. In a tick in which TPS changes, both counts
are therefore judged against the new TPS, and the change is not taken for a
load. A load that leaves the seconds where the time scale would have had them
is not seen and changes nothing. A re-base keeps the state of the open slot
(a pulse already seen or accepted, and ``follows``). While the tick count is
at or above ``TPS``, after TPS was lowered, each tick re-bases and no burst
of closes is issued. A change of TPS moves ``TPS/2`` and can close one slot.

A qualified pulse belongs to slot C + 1, with C as it stands after any close
in its qualification tick. When a slot closes in that tick, the close
therefore goes first and the pulse belongs to the next slot. C + 1 is the slot
open at the position, except after a step back across ``TPS/2`` that follows a
close, where pulses belong to the next slot. The close event carries the slot
number and whether an accepted pulse belonged to it. A slot without an
accepted pulse is empty and is counted (``EMPTY_CNT``).

Pulse checks
~~~~~~~~~~~~

A qualified pulse is checked with the state of its qualification tick, in
this order, and the first check that applies decides:

#. ``CTRL.GNSS_OK`` is 0: the pulse is ignored. No counter moves and the slot
   stays as it is.
#. An earlier qualified pulse of the same slot passed check 1: the pulse is
   rejected as a double pulse (``DOUBLE_CNT``).
#. The servo is in TRACK or HOLDOVER, the reference is valid and
   ``|te - ref| > WIN``: the pulse is rejected as an outlier
   (``OUTLIER_CNT``), and the servo is told.
#. QERR is fresh and its tag equals bits [3:0] of the slot number: the
   correction is used and QERR is consumed. Otherwise the pulse is a sawtooth
   miss (``SAW_MISS_CNT`` and the SAW_MISS interrupt). With ``CTRL.SAW_REQ``
   set it is then rejected, the slot stays empty and QERR is left as it is.
   With SAW_REQ clear it goes on uncorrected.
#. The pulse is accepted. The reference takes its te, the slot is filled,
   LOS falls, the run of empty slots restarts, ``PULSE_CNT`` counts, and the
   servo gets a pulse event.

A rejected pulse leaves its slot empty, and a later pulse of that slot is
still a double pulse. The pulse event carries te, the slot number, the QERR
value and whether it is used, and ``follows``, which is 1 when the previous
slot was filled. ``TE`` and ``SLOT`` read back the te and the slot of the
latest pulse that passed check 1, accepted or rejected.

Pipeline
~~~~~~~~

The stamp is taken in the detection tick, and the wrap into te needs one more
tick, and te is ready two ticks after detection. To serve a ``MIN_HIGH`` of 1
the unit makes its decisions two ticks after the tick they belong to, and
each input that changes the pulse state (the qualification, GNSS_OK,
SAW_REQ, the window enable, the QERR write and the jam) passes the same two
registers. In each decision tick the close of the frame is handled first,
then the checks of a pulse, then the QERR write and then the jam. The checks
therefore see the state of the qualification tick. The pulse and
close events, the counter events, te and the slot leave the unit from
registers, three ticks after the tick they belong to. QERR and its fresh flag
are read back ahead of the delay. The ticks named elsewhere in this section
are the ticks that the decisions belong to, and the interface specification
gives when each result shows.

The settings are sampled as follows: GNSS_OK, SAW_REQ, WIN and the window
enable in the qualification tick, MIN_HIGH and POL in each tick as the input
is filtered, LOS_SLOTS in the tick that handles the close (two ticks after
it), and TPS one tick late through a register.

Reference and loss of signal
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference is the te of the last accepted pulse. It is void after reset
and when LOS rises, and the next pulse is then accepted without the window
check. Pulses that return after a long holdover, with the time error that it
built up, are therefore not taken for outliers. A jam of J sixteenths moves a
valid reference by J·16 phase units in the tick of the jam, and the
reference follows the time scale.

LOS rises in the tick of an empty close that brings the run of empty slots
to ``LOS_SLOTS`` (1 to 15) or more, and raises the LOS interrupt. The run
saturates at 15. Lowering LOS_SLOTS below the present run raises LOS at the
next empty close. LOS falls in the tick of the next accepted pulse. With
GNSS_OK at 0 all slots are empty, and LOS rises after ``LOS_SLOTS`` closes.
When a close raises LOS and a pulse of the next slot is accepted in the same
tick, the LOS interrupt is raised, the pulse is accepted without the window
check because the reference is void, and LOS stays 0.

When a jam and an accepted pulse fall in the same tick, the reference becomes
te + J·16, because the pulse was stamped before the step. A jam between a
pulse's detection and its qualification does not move that pulse's te.

Sawtooth correction
-------------------

Before each pulse the receiver reports the quantization error of that pulse
and the second that the pulse will mark. Software writes both to ``QERR`` as
the report arrives, independently of the PULSE interrupt: the error in ps (18
bits signed, ±131 ns) and a 4-bit tag, the low bits of the local second number
of the slot that the pulse will fall in. The write sets the fresh flag. Only
an accepted pulse consumes QERR, and only a fresh one with a matching tag,
which clears the flag. A pulse that checks 1 to 3 ignore or reject leaves QERR
for the next one. A fresh QERR whose tag does not match is not used. A missed
or late report thus cannot correct the wrong pulse.

A write in the qualification tick of an accepted pulse belongs to the next
pulse, because the pulse uses the state from before the write. A write that
finds the flag still set after this tick's consumption replaces the stored
report and is counted (``OVERWRITE_CNT``).

The servo converts the reported error to phase units with one multiply on
the shared unit, ``TICK_RECIP`` being the phase units per ps with 24 fraction
bits (2^32 / 2,352.94 = 0x1BDA51 at 425 MHz). It then subtracts the
correction, or adds it with ``CTRL.SAW_SIGN`` set because receivers differ
in the sign of their report, and subtracts ``DELAY``, the antenna, cable and
receiver delay in phase units. The arithmetic is given under Servo,
Measurement. An accepted pulse without a fresh, matching report is used
uncorrected, and with SAW_REQ set it does not reach the servo at all.

Servo
-----

``kfl_gnss_srv`` runs two routines on the shared unit: the pulse routine,
once per accepted pulse, and the close routine, once per slot close, in all
modes. The values below are computed on ``kfl_gnss_mac``. The
servo itself keeps the mode, the counts, the queues and the state registers,
and makes only small compares and selections.

Arithmetic
~~~~~~~~~~

* ``x >>> k`` for k >= 0 is an arithmetic shift right, a floor. For k < 0 it
  is a shift left by -k.
* A gain is an 18-bit unsigned mantissa K and a 6-bit signed shift k (-16 to
  31), and stands for K·2^-k. A negative k reaches gains above the
  mantissa's range, which compressed-time tests need.
* ``T(K, k, x) = sat48((K·x) >>> k)`` is a gain term. The shifted product is
  saturated to the signed 48-bit range before anything else is done with it,
  and the negation and add that follow are exact.
* ``clamp(x)`` limits x to [-2^23, 2^23 - 1] phase units (±32,768 ticks,
  77 µs at 425 MHz).
* ``sat(x)`` limits x to [-Y_MAX, Y_MAX]. ``sat40``, ``sat48`` and ``sat64``
  limit to the signed ranges of that many bits. Values saturate and never
  wrap.
* ``round_k(x) = (x + 2^(k-1)) >>> k`` rounds to the nearest value with halves
  rounded up. It is used for the correction (k = 24), the jam (k = 4) and the
  holdover y (k = 16).

Measurement
~~~~~~~~~~~

A pulse routine starts with the corrected time error:

#. ``corr = round_24(qerr · TICK_RECIP)`` when the pulse uses its QERR, else
   0.
#. ``te_c = sat40(te - DELAY - corr)`` with ``CTRL.SAW_SIGN`` at 0, and
   ``te_c = sat40(te - DELAY + corr)`` with SAW_SIGN at 1.
#. ``e = clamp(te_c)``, and CLAMP records whether te_c was outside the clamp.

The routine also forms the jam that the mode may take,
``J = -round_4(te_c)`` sixteenths limited to ±(TPS·8 - 1), and compares
``|te_c|`` with JAM_THR, LOCK_THR and UNLOCK_THR.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - mode
     - pulse routine
     - close routine
     - y
   * - OFF
     - te_c only
     - load only
     - ``Y_BIAS``
   * - ACQUIRE
     - frequency steps, jam at the hand-over
     - p advances
     - i
   * - TRACK
     - PI loop, lock detector
     - p advances, learning
     - ``sat(i + P)``
   * - HOLDOVER
     - te_c only, reacquisition count
     - p advances, y from p
     - from the prediction

OFF is the reset state. The mode changes in two ways. A routine's own results
can change it in the routine's apply tick (lock, loss of lock, the hand-over
from ACQUIRE and the recovery from HOLDOVER). The other changes are made
between routines, in a tick in which the servo is idle. In such a tick at most
one change is made, the first of this list that applies, and no routine is
granted:

#. ``CTRL.EN`` is 0 and the mode is not OFF: OFF. The lock, the counts, the
   stored previous te_c and the first-pulse-after-jam mark are cleared, and a
   load of ``y = Y_BIAS`` is queued on the close port. The queued load runs
   as a LOAD routine only when neither queue holds an event. A waiting close
   runs as this load, because the close routine in OFF is a load. A waiting
   pulse is granted instead, and its routine in OFF loads the ``Y_BIAS`` of
   its grant tick. Any grant drops the queued load, so one load tick is made
   and not two. When EN is set again before the queued load is granted, the
   change to ACQUIRE is made first and the load then runs as a LOAD routine
   in ACQUIRE, which loads the new y (``Y_BIAS``).
#. ``CTRL.EN`` is 1 and the mode is OFF: ACQUIRE with ``i = y = Y_BIAS``,
   I_SAT and Y_SAT cleared and no stored previous te_c. This change loads
   nothing, and the next routine loads the new y.
#. Software writes of a or d wait: one change applies every waiting write
   (section Learning and holdover).
#. A phase jump is pending in TRACK: ACQUIRE, lock cleared, PHASE_JUMP event
   (and UNLOCK if the loop was locked), no stored previous te_c.
#. TRACK, locked, ``CTRL.HOLD_EN`` at 1, and LOS at 1 or GNSS_OK at 0:
   HOLDOVER, with the HOLDOVER event. The reacquisition and outlier counts
   are cleared, and ``p = i·2^16`` when no complete window exists.

At most four changes are made while events wait. The servo counts the
changes made in idle ticks in which an event (a pulse or a close) waits in
its queue, and clears the count only in a tick in which no event waits.
Events that wait one after another with no such tick between them therefore
share the four. In an idle tick in which an event waits and the count is
four, no change is made and the routine is granted. A change held back in
this way is made once the count has been cleared, and the order of the list
is kept. Without software writes fewer than four changes can be due while
events wait, so the limit only acts when software writes ``CTRL`` or a
learned value in that time.

The limit never holds a holdover entry or a phase jump back past the next
close routine. Both need TRACK, which every change other than a write of a or
d leaves. One change applies every waiting write of a and d, and the APB bus
carries at most one access in two ticks, so at most three changes can go
ahead of the entry or the jump while events wait.

A count reaches its limit N when count + 1 >= N, and a limit of 0 acts as 1.
Counts are 8 bits and saturate. An empty slot moves no count except the
reacquisition count.

The first accepted pulse after any jam runs the measurement only. Its te_c
is read back and CLAMP is updated, in ACQUIRE it becomes te_c_prev, and
nothing else changes. In TRACK it moves neither lock count.

ACQUIRE
~~~~~~~

For an accepted pulse with ``follows`` set and a stored previous te_c, the
routine makes a frequency step:

#. ``D = te_c - te_c_prev`` and ``Dc = clamp(D)``.
#. When ``|D| > FREQ_THR``: ``i = sat(i - T(Kf, kf, Dc))`` and the count
   restarts at 0. Otherwise the count goes up by one.

An ACQUIRE pulse sets ``y = i``, also one without a step, and its te_c
becomes te_c_prev. A pulse without ``follows`` or without a stored previous
makes no step and keeps the count. When the count reaches ``FREQ_CNT`` the
servo jams if ``CTRL.JAM_EN`` is set and ``|te_c| > JAM_THR``, and enters
TRACK in either case with the lock, unlock and outlier counts cleared. A
frequency error moves te_c by D each slot, and ACQUIRE removes it before
TRACK starts on the phase.

Jam
~~~

A jam steps the time scale by J sixteenths of a tick, te_c rounded to the
nearest sixteenth, negated and limited so that ``|J| < TPS·8`` (half a
second). The step is taken in the routine's load tick, the reference of the
pulse front end moves by J·16 phase units, and the JAM interrupt is raised.
The next accepted pulse measures only, as above.

TRACK
~~~~~

For each accepted pulse:

#. ``i = sat(i - T(Ki, ki, e))``, except that i holds while CLAMP is 1, while
   the last y is at or above +Y_MAX and the term would raise i, and while it
   is at or below -Y_MAX and the term would lower i.
#. ``y = sat(i - T(Kp, kp, e))``, which makes P = -T(Kp, kp, e).

The last y is the y loaded by the previous routine, compared with the Y_MAX
of the current routine's grant tick. An empty slot changes nothing. Because
i holds while the error is clamped, a loop far off slews at exactly
``Kp·clamp`` per pulse and does not wind up, and the integrator stops at the
output limit.

Lock is declared after ``LOCK_CNT`` consecutive TRACK pulses with
``|te_c| <= LOCK_THR`` (LOCK interrupt), and the unlock count then starts at
0. A locked loop loses lock after ``UNLOCK_CNT`` consecutive pulses with
``|te_c| > UNLOCK_THR`` (UNLOCK interrupt), the lock count restarts and the
mode stays TRACK.

Outliers reported by the front end are counted as they arrive, in TRACK
only, and an accepted pulse restarts that count. When it reaches
``OUTLIER_CNT`` the block takes GNSS time to have jumped, and the change to
ACQUIRE is made between routines.

HOLDOVER
~~~~~~~~

The servo enters HOLDOVER from TRACK when it is locked, ``HOLD_EN`` is set,
and LOS is 1 or GNSS_OK is 0. y stays as it is until the first close in
HOLDOVER, and the lock stays set. The close that raises LOS reaches the
servo together with LOS, and the entry is made before that close is granted,
so that close is already the first close in HOLDOVER.

In HOLDOVER the pulse routine measures only, and the window check of the
front end stays on. Each pulse routine counts one towards ``REACQ_CNT``, and
the close of an empty slot and an outlier restart the count. When the
count is reached the servo leaves HOLDOVER in that routine (RECOVER
interrupt). It jams if JAM_EN is set and ``|te_c| > JAM_THR``, and enters
TRACK with ``i = y`` and P = 0, and y does not step. The lock, unlock and
outlier counts are cleared and the lock is kept. Without a jam, the clamped
te_c brings the time back at a bounded slew.

LOS or GNSS_OK at 0 in any other case changes nothing. i and y hold, and the
mode stays until pulses return.

Learning and holdover
---------------------

Learning runs while the mode is TRACK, the loop is locked, ``CTRL.LEARN_EN``
is set, LOS is 0 and GNSS_OK is 1 (``STATUS.LEARNING``). It is judged in
each tick, and in each tick in which it does not run the window is cut:
the sum and the slot count are cleared and the slope chain is broken. Loss of
lock, LOS, GNSS_OK at 0, a phase jump, entry to HOLDOVER and a disable
therefore all cut it. A jam is made only on the way into TRACK, before the
loop can lock, and it always falls outside a window.

A close routine learns when learning runs in its grant tick, with n the count
of slots in the window and W from ``LEARN.W`` (2 to 16) of the grant tick:

#. ``sum = sum + i``, and n goes up by one. The sum needs no saturation,
   because a window adds at most 2^16 values with ``|i| <= 2^47``, so it
   stays within the signed 64-bit range.
#. When n reaches 2^W the window ends, and ``a_new = sat48(sum >>> W)``.
#. When the slope chain is intact, that is, the previous window ended in the
   slot just before this one began and learning ran throughout,
   ``d_new = sat48((a_new - a) << (16 - W))``. While ``STATUS.LEARNED`` is 0
   the slope sets ``d = d_new`` and sets LEARNED with its interrupt. This is
   the first slope after reset. Otherwise
   ``d = sat48(d + ((d_new - d) >>> D_SHIFT))``.
#. ``a = a_new``, ``p = sat64(a·2^16 + d·2^(W-1))``, the window count goes up
   by one (saturating at 2^16 - 1), and sum and n restart at 0.

The first window after a cut only sets a and p, and its slope waits for the
window after it. LEARNED stays set until reset, and a slope chain that starts
again after a cut filters into the existing d. When learning stops during a
close routine, the routine's sum and count are dropped by the cut, and a, d,
p and the window count keep its results.

a is in y LSB, d is in 2^-16 y LSB per slot, and p is in 2^-16 y LSB. p
predicts y at the current slot as a plus d times the slots since the middle
of the last complete window, which is 2^(W-1) slots at the window's end.
A close in ACQUIRE, TRACK or HOLDOVER that does not end a window adds the
drift, ``p = sat64(p + d)``. p does not move in OFF.

In HOLDOVER the close then sets ``y = sat(round_16(p))`` and ``i = y``, and y
follows the aging with no multiply. Without a complete window, HOLDOVER
starts from ``p = i·2^16`` and holds the last i, plus d if software loaded
one. A complete window exists from the first window end or the first write
of a until reset.

Software may write a and d while learning is not running, for example from a
store of an earlier run. The write waits in the servo and is applied at the
next change between routines, where it cannot meet a routine that reads the
same value. A waiting write of a and a waiting write of d are held
separately. A later write of a replaces a waiting write of a, and a later
write of d replaces a waiting write of d, but a write of one never replaces
a waiting write of the other. One change applies every waiting write, so a
waiting a and a waiting d are applied in the same tick. A write of a sets a,
``p = a·2^16``, clears P_SAT, adds one to the window count (WIN_COUNT) and
starts no slope chain. A write of d sets d, clears D_SAT and sets LEARNED
without an interrupt.

.. list-table::
   :header-rows: 1

   * - value
     - width
     - unit
   * - i, y
     - 48
     - y LSB, 2^-52
   * - sum
     - 64
     - y LSB
   * - a
     - 48
     - y LSB
   * - d
     - 48
     - 2^-16 y LSB per slot
   * - p
     - 64
     - 2^-16 y LSB
   * - window count
     - 16
     - complete windows

Each of I_SAT, Y_SAT, P_SAT and D_SAT shows whether the last write of its
value was clamped, and a routine that does not write the value leaves the
bit. A slope sets D_SAT when d_new or the new d was clamped and clears it
when neither was. A first slope whose d_new was clipped thus shows D_SAT.
The ACQUIRE write ``y = i`` clears Y_SAT, the change from OFF to ACQUIRE
clears I_SAT and Y_SAT, a write of a clears P_SAT and a write of d clears
D_SAT. CLAMP shows whether the te_c of the last pulse routine, in any mode,
was outside the clamp. BUSY is 1 while a routine runs or an event or
the queued load waits.

When ``Y_MAX`` is lowered below the present ``|y|``, the limit flags of the
last y are set. i then holds while the error pushes further out and can stay
outside ±Y_MAX until the error reverses. y itself is clamped to the new limit
at the next TRACK routine.

Load tick
---------

Each routine ends with one load tick. In it ``freq_load_o`` is 1 with y on
``freq_word_o``, the time scale takes its increment (y in DIGITAL, 0 in OSC)
and the slew word ``sat48((DIGITAL ? y : 0) + SLEW_RATE)``, and a jam's step
pulse falls in the same tick. Routines that leave y unchanged still load it.
The slew word is also loaded in the tick before the load tick, because
``kfl_tod`` starts a slew from the slew word it already holds, and a word
loaded only in the load tick would act one routine late.

Shared arithmetic
-----------------

``kfl_gnss_mac`` holds the block's one multiplier (``kfl_mul``, 18 x 24
bits) and one 48-bit adder with carry in and out, and runs one routine at a
time to completion. The servo requests it on two ports by valid and ready,
the close routine on port 0 and the pulse routine on port 1, and ``kfl_arb``
grants the lower port first while the unit is idle. A request carries all
operands, the settings of the grant tick and the servo's state, and the
response returns all results with the compare flags and J. The state thus
stays in ``kfl_gnss_srv``.

Micro-ops
~~~~~~~~~

Each routine is a fixed sequence from a constant micro-op table. Each
micro-op computes ``dst = range(C ± shift(X))``, where X is an operand or the
product of ``kfl_mul``, the shift is a constant, a gain shift, W, 16 - W,
W - 1 or D_SHIFT (left for negative amounts, saturating), and the range is
signed 24, 40, 48 or 64 bits, ±Y_MAX, the jam limit, or none for the window
sum, which cannot leave 64 bits. A rounding micro-op
shifts by k - 1, adds one and halves, which equals ``round_k``. Each clamp
and flag is taken from the exact sum. One micro-op is in flight at a time
through the stages read, multiply (only with a product), align (only with a
product or a shift), add (two passes for a 64-bit value) and clamp-and-write,
so a micro-op takes 3 to 5 ticks.

.. list-table::
   :header-rows: 1

   * - routine
     - used for
     - micro-ops
   * - MEAS
     - a pulse in OFF or HOLDOVER, the first pulse after a jam
     - corr, ``te - DELAY``, te_c, e and CLAMP, the JAM_THR compare, the
       rounded te_c, J, slew word
   * - ACQ
     - a pulse in ACQUIRE
     - the MEAS steps up to J, D, Dc, the FREQ_THR compare, the gated
       frequency step of i, ``y = i``, slew word
   * - TRACK
     - a pulse in TRACK
     - corr, ``te - DELAY``, te_c, e and CLAMP, the LOCK_THR and UNLOCK_THR
       compares, the limit flags of the last y, the gated integral step, y,
       slew word
   * - LOAD
     - a close in OFF, the load after EN is cleared
     - slew word
   * - ADVANCE
     - a close in ACQUIRE, or in TRACK without learning
     - ``p = p + d``, slew word
   * - LEARN
     - a close while learning that does not end the window
     - ``sum = sum + i``, ``p = p + d``, slew word
   * - WINDOW
     - a close that ends a learning window
     - ``sum = sum + i``, a_new, the slope, d_new, the gated filter of d, p,
       slew word
   * - HOLD
     - a close in HOLDOVER
     - ``p = p + d``, y rounded from p, slew word

Timing
~~~~~~

A routine runs through these ticks:

#. Event tick E: the front end's pulse or close event is 1, and the event
   enters its queue at the end of the tick.
#. Grant tick G: the servo is idle and makes no change between routines. It
   raises the request and the idle unit grants it in the same tick, so
   G = E + 1 when the unit is free and no change is due. The settings of this
   tick are the routine's settings.
#. Response tick R = G + L, with L the unit's latency below. The jam and the
   slew word are taken from the response.
#. Apply tick R + 1: the servo writes the results to its state and makes the
   routine's mode change.
#. Load tick R + 2: the loads, a jam's step, the routine's events, and the
   new mode and state on the status. The servo is idle again in this tick and
   may grant the next routine in it.

.. list-table::
   :header-rows: 1

   * - routine
     - L
     - grant to load tick
     - event to load tick, unit free
   * - MEAS
     - 28
     - 30
     - 31
   * - ACQ
     - 45
     - 47
     - 48
   * - TRACK
     - 37
     - 39
     - 40
   * - LOAD
     - 4
     - 6
     - 7
   * - ADVANCE
     - 8
     - 10
     - 11
   * - LEARN
     - 12
     - 14
     - 15
   * - WINDOW
     - 33
     - 35
     - 36
   * - HOLD
     - 13
     - 15
     - 16

Settings are read at these points:

.. list-table::
   :header-rows: 1

   * - settings
     - read
   * - gains, DELAY, TICK_RECIP, SAW_SIGN, LOCK_THR, UNLOCK_THR, FREQ_THR,
       JAM_THR, Y_MAX, SLEW_RATE, W, D_SHIFT, TPS, STEER, JAM_EN, FREQ_CNT,
       LOCK_CNT, UNLOCK_CNT, REACQ_CNT, and Y_BIAS for a routine in OFF
     - in the grant tick of the routine
   * - EN, HOLD_EN, GNSS_OK, LOS, and Y_BIAS for the change from OFF to
       ACQUIRE
     - in every idle tick, for the changes between routines
   * - LEARN_EN, GNSS_OK, LOS
     - in every tick, for the learning condition
   * - OUTLIER_CNT
     - at each outlier

A setting written while a routine runs is therefore used from the next
routine on.

Routines run in the order of their events. A slot's pulse routine always
runs before its close routine. A pulse and the close of the slot before it can
arrive in the same tick, and the close is then granted first, because the
close port wins the arbiter. A pulse that arrives before its own slot's close
can still be waiting when the close arrives, if the servo's idle ticks went to
changes between routines or a LOAD routine was running. The close request then
steps aside until that pulse is granted. The queued load is requested only
while neither queue holds an event, so a LOAD routine never runs ahead of a
waiting event. It can still be granted in the event tick itself, because the
event enters its queue at the end of that tick.

An event is granted within 78 ticks of its event tick, and its load tick
follows the event tick by at most 125 ticks, whatever software writes.
Because closes are far apart, the events that share one count of changes are
at most a pulse of slot N, the close of slot N and a pulse of slot N + 1,
P(N), C(N) and P(N+1). The longest wait is that of P(N+1) when it arrives in
the grant tick of P(N) and P(N) was granted in the tick after its own event.
P(N+1) then waits for the TRACK routine of P(N) (39 ticks), a window-ending
close (35 ticks) and four changes, so it is granted 78 ticks after its
event. Through the register file no change can go ahead of a window-ending
close, because a write of a or d is refused while learning runs and every
other change stops learning. Writes of a or d at the servo's own port can go
ahead of it, and they then use up the changes that would follow it. The four
changes after the close can take the servo through OFF to ACQUIRE, and the
ACQ routine of P(N+1) then has its load tick 78 + 47 = 125 ticks after the
event. An ACQ routine of P(N) is followed at most by an ADVANCE close,
because the hand-over from ACQUIRE leaves the loop unlocked and no change
sets the lock, so that path is shorter. The front end keeps two pulse events
at least two ticks apart, so P(N+1) can only arrive in the grant tick of
P(N) when a change went ahead of P(N). Through the front end both bounds are
therefore one tick lower, 77 and 124 ticks, as the interface specification
states.

A close is granted at most 56 ticks after its event, behind a LOAD granted in
the event tick of P(N), four changes and the ACQ routine of P(N). Its load
tick follows its event by at most 74 ticks, for a TRACK routine of P(N)
granted in the close's event tick and a window-ending close, or by 78 ticks
with four writes of a or d at the servo's port between them. A pulse with no
event ahead of it waits at most 10 ticks, for a LOAD granted in its event
tick and four changes. All these are under the budget of 256 ticks.
``kfl_gnss_pkg`` holds the bounds at the servo's port, 78 and 125 ticks, as
``GrantBound`` and ``LoadBound``, with the limit of four as ``MaxChanges``.

The close queue is one deep, and the pulse queue holds two pulses, a head
and a tail. Each entry records whether its pulse arrived before the waiting
close, and the close request steps aside while the head did. The head feeds
the pulse request. A pulse that arrives in the tick in which the head is
granted takes the head when the tail is empty, and the tail otherwise. The
tail fills only when P(N+1) arrives while P(N) still waits behind a LOAD or
changes, which is at most 10 ticks. Closes are at least ``TPS/2`` ticks apart,
because the position must pass ``TPS/2`` between closes and a jam moves it by
less than half a second. With ``TPS`` at least 4,096 a close is therefore
granted long before the next one arrives, and a third pulse, which needs that
next close, cannot arrive while two pulses wait. A pulse that found both
entries full would be dropped, which keeps the order of the waiting routines,
and an assertion of the servo flags it.
Only software steps in OFF, two of them within 77 ticks that together pass a
whole second, could bring two closes closer, and software must not issue
them.

Registers
---------

``kfl_gnss_reg`` is the APB4 slave. Each read-write setting is one slot of a
word array with a constant mask and reset value per slot, so a write stores
the merged, masked word and unused bits stay 0. The refusal checks are made on
the merged word in the access phase, and a refused write changes nothing.
Read data and PSLVERR are combinational from the address, so a read in the
first tick after reset needs no state from the setup phase. PREADY is the
synchronized reset.

The settings leave the block as ``kfl_gnss_pps_cfg_t``, ``kfl_gnss_srv_cfg_t``
and the settings fields of ``kfl_tod_ctrl_t``, straight from the slots. The
strobes that act once are registered and shown in the tick after the access
phase: the QERR write with its value and tag, the commit of a or d, the time
scale commands and the seconds load. A QERR write or a write of a high word
merges its lanes with the value the front end or servo holds, so a partial
write keeps the other bytes. The seconds load writes only its strobed lanes,
and the other lanes follow the update of the load tick, so a wrap at the end
of the access tick or of the load tick is kept.

The seven event counters take the front end's one-tick events. An interrupt
event sets its ``IRQ_RAW`` bit in the tick after it, and a set wins over a
write-one-to-clear of the same bit in the same tick. ``irq_o`` is registered
from the next state of IRQ_RAW and IRQ_EN, and in each tick it equals the OR
of ``IRQ_STATUS``. A read of a low word latches the upper bits of the same
value for the high word, and a read of ``TOD_TICKS`` latches the seconds.

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - response
   * - pulse shorter than ``MIN_HIGH``
     - ignored, ``GLITCH_CNT``
   * - second qualified pulse in a slot
     - rejected, ``DOUBLE_CNT``
   * - te off the reference by more than ``WIN`` in TRACK or HOLDOVER
     - rejected, ``OUTLIER_CNT``. ``OUTLIER_CNT`` in a row in TRACK:
       PHASE_JUMP, ACQUIRE
   * - ``LOS_SLOTS`` consecutive empty slots
     - LOS status and interrupt, reference void. HOLDOVER when locked with
       ``HOLD_EN``
   * - ``GNSS_OK`` at 0
     - pulses ignored, slots empty
   * - no fresh QERR with the slot's tag
     - used uncorrected with SAW_MISS, or an empty slot with ``SAW_REQ``
   * - QERR written twice before a pulse
     - the last write is used, ``OVERWRITE_CNT``
   * - te_c beyond the clamp
     - clamped, ``STATUS.CLAMP``, integrator held
   * - i, y, p or d at a limit
     - saturates, never wraps, status bit
   * - a refused register write or an unmapped address
     - PSLVERR, no effect
   * - reset
     - ``pready_o``, ``freq_load_o`` and ``pps_o`` are 0 while it is asserted

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - clock
     - 425 MHz (2.353 ns), ASAP7 slow corner
   * - phase unit
     - 2^-8 tick (9.19 ps)
   * - te_c clamp
     - ±2^23 phase units (±32,768 ticks)
   * - QERR range
     - ±2^17 ps
   * - routine latency
     - under 256 ticks each, from event to load tick, waiting included
   * - ``TPS``
     - at least 4,096
   * - area
     - under 5,000 µm² of standard cells for the block, time scale included,
       exactly one multiplier
