Khojak GNSS disciplining interface specification
================================================

This document gives everything that can be seen at the ports and registers of
``kfl_gnss_top``, with the timing and the outcome of each case where two
requests meet. Ticks are periods of ``clk_i``. Edge n is a rising edge of
``clk_i``, tick n is the period that begins at edge n, and a registered output
shows a value in a tick when it holds that value throughout the tick. A phase
unit is 2^-8 tick. The internal design is in the Khojak GNSS disciplining
design specification.

Ports
-----

Each port is on ``clk_i``, except ``rst_ni`` and ``gnss_pps_i``, which are
asynchronous. The reset column gives the value while the reset is asserted.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset
     - function
   * - ``clk_i``
     - in
     - 1
     -
     - clock, 425 MHz
   * - ``rst_ni``
     - in
     - 1
     -
     - asynchronous reset, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     -
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     -
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     -
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     -
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     -
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - 0
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - 0
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - 0
     - APB4 error
   * - ``irq_o``
     - out
     - 1
     - 0
     - level interrupt, OR of the enabled raw sources
   * - ``gnss_pps_i``
     - in
     - 1
     -
     - 1PPS of the GNSS receiver, asynchronous, polarity set by ``CTRL.POL``
   * - ``pps_o``
     - out
     - 1
     - 0
     - 1PPS of the time scale
   * - ``pps_fine_o``
     - out
     - 4
     - 0
     - delay of the ``pps_o`` rising edge for an external delay line, in
       sixteenths of a tick
   * - ``freq_word_o``
     - out
     - 48
     - 0
     - y, signed, LSB 2^-52
   * - ``freq_load_o``
     - out
     - 1
     - 0
     - load strobe of ``freq_word_o``

The widths of ``paddr_i``, ``pwdata_i`` and ``pstrb_i`` follow ``CFG.AddrW``
and ``CFG.DataW`` of ``kfl_gnss_cfg_t`` and are given for the defaults. Each
output other than ``prdata_o`` and ``pslverr_o`` is driven from a flop.

Reset
-----

``rst_ni`` low resets the whole block asynchronously, time scale included.
The internal reset is released at the second rising edge of ``clk_i`` after
``rst_ni`` rises. While it is asserted ``pready_o`` is 0, so no APB transfer
completes, and ``freq_load_o``, ``pps_o`` and ``irq_o`` are 0. An access
whose access phase is the first tick after the release completes normally
and sees the reset values.

After reset the servo is OFF, the time scale stands at second 0, tick 0 with
increment 0, no slot has a pulse, the reference is void, QERR is not fresh,
LOS is 0 and the registers hold their reset values. The last closed slot is
-1, and the first close is that of slot 0, when the position first reaches
``TPS/2``. The pulse synchronizer is cleared, and a ``gnss_pps_i`` that is
already high when the reset ends is detected as a rising edge once it has
passed the synchronizer (with ``CTRL.POL`` at 0).

Time scale position
-------------------

X(n) is the position of the time scale right after edge n, in ticks within
the current second plus the fraction of a tick. In tick n the pulse front end
sees X(n) floored to a phase unit, as ``ticks·256 + frac`` with the top 8
fraction bits.

The time scale advances once per tick. With ``inc(n)`` the increment in
effect in tick n (y in DIGITAL, 0 in OSC), ``X(n+1) = X(n) + 1 + inc(n-1)``
plus any step, modulo ``TPS``. An increment loaded in load tick t therefore
first counts in X(t+2), and X(t+1) still advances by the previous increment.
A jam or software step whose step pulse falls in tick t is included in
X(t+1). The increment, the step and the slew are those of the time-of-day
unit described in the Khojak-FLL design specification, section Time of day.

1PPS input
----------

``gnss_pps_i`` is asynchronous and is never used as a clock. It passes a
synchronizer of ``CFG.SyncStages`` flops (2) and is then inverted when
``CTRL.POL`` is 1. Only its level at each rising edge of ``clk_i`` matters,
and a testbench can compute the level at each edge from a real-valued edge
time and drive it between edges. An edge at time t with k - 1 < t <= k, in
ticks, is first sampled at edge k.

If the polarity-corrected input is first sampled high at edge k, the
detection tick is tick k + L with L = ``CFG.SyncStages`` - 1 = 1, and the
stamp is

``s = X(k + L) - (L·256 + 128)`` phase units,

with X(k + L) floored to a phase unit. The stamp thus removes the 1 to 2
ticks by which the detection lags the edge, 1.5 ticks on average. s is taken
modulo the second (``s = s + TPS·256`` when s < 0), and

``te = s`` when ``s < TPS·128``, else ``te = s - TPS·256``.

te is 40 bits signed, in [-TPS·128, TPS·128) phase units, and a positive te
means that the time scale is ahead of GNSS time.

The pulse is qualified when the polarity-corrected synchronized input has
been high for ``MIN_HIGH`` consecutive ticks, counting the detection tick.
The qualification tick is q = k + L + ``MIN_HIGH`` - 1, and a ``MIN_HIGH`` of
0 acts as 1. A level that falls earlier is a glitch, which ``GLITCH_CNT``
counts and which has no other effect. A write of ``CTRL.POL`` makes no edge
by itself.

The pulse belongs to the last closed slot plus one, with the last closed slot
taken after any close in tick q. The slot rule and the checks that a qualified
pulse passes are given in the design specification, section Pulses and slots.

1PPS output
-----------

``pps_o`` rises in the tick after the update in which the time scale's tick
count wraps at ``TPS``, that is, in the first tick n whose X(n) lies in the
new second. It stays 1 for ``PPS_WIDTH`` ticks, and a wrap during a pulse
restarts it. In the rising tick ``pps_fine_o`` shows

``pps_fine_o = 15 - floor(16·r)`` when r < 1, else 0,

with r = X(n) the position past the second, fraction included. It holds that
value until the next 1PPS. The edge is meant to be delayed externally by
``pps_fine_o`` sixteenths of a tick from the rising edge of ``clk_i`` that
starts tick n.

The rule ignores the 1 + y divisor of the crossing in DIGITAL mode, where the
time scale advances by 1 + y per tick. The delayed edge therefore differs
from the exact crossing time, plus a fixed latency of 15/16 tick, by up to
1/16 tick of quantization and at most ``r·|y|/(1 + y)``, which is below ``|y|``
tick. At an offset of 15 ppm that is 1.5e-5 tick, but in compressed-time
tests with y near 0.016 it changes about one edge in eight by a sixteenth.
A testbench edge model must apply the same rule. In OSC mode the increment is
0 and the rule is exact.

No 1PPS is emitted for a second boundary that a step or jam passes over,
nor in the update of the step itself. A backward step across a boundary makes
that boundary recur, and it emits its 1PPS again.

Steering outputs
----------------

In each load tick ``freq_load_o`` is 1 for that one tick and
``freq_word_o`` shows y. The word holds between loads. The word is loaded
at the end of each pulse routine and each close routine, in all modes and
also when y does not change. In DIGITAL mode the same y becomes the
increment of the time scale in the load tick. In OSC mode the increment is 0
and the oscillator follows ``freq_word_o``. y is 48 bits signed with its LSB
at 2^-52 (fractional frequency). The frequency step of ACQUIRE and the TRACK
and HOLDOVER routines saturate the i and y that they compute to ±``Y_MAX``.
``Y_BIAS`` is taken as written in OFF and at the change to ACQUIRE, and y
keeps that value until one of these routines writes it. In OFF each
routine loads ``Y_BIAS`` as it stands in the routine's grant tick, and a write
of Y_BIAS in OFF reaches ``freq_word_o`` at the next load tick, which is at
most one slot away. The change from OFF to ACQUIRE sets the servo's y to
Y_BIAS without a load, so ``Y_LO`` reads the new y at once while
``freq_word_o`` keeps the old word until the next load tick.

APB4
----

The slave has no wait states. ``pready_o`` is the synchronized reset, so it
is 0 while the internal reset is asserted and 1 otherwise. ``pslverr_o`` is 1
in the access phase of a refused transfer, which has no effect. A write
updates only the byte lanes whose ``pstrb_i`` bit is 1, and a command bit acts
only if its byte lane is strobed. The refusal checks are made on the value
after the byte strobes are applied. ``prdata_o`` is 0 except in the access
phase of a read that is not refused. A write takes effect at the end of its
access phase, and a read returns the value in its access phase.
``pprot_i`` is ignored.

In the rules below the servo is off while ``STATUS.MODE`` is OFF and
``CTRL.EN`` is 0. A transfer is refused when:

* its address is unmapped or not a multiple of 4;
* it writes a read-only register;
* it writes ``CTRL`` with a ``STEER`` other than the current one while the
  servo is not off;
* it writes ``CTRL`` with ``EN`` at 1 while a slew is armed or running
  (``STATUS.SLEW_ACTIVE``);
* it writes ``TPS`` while the servo is not off, or with a value below
  ``CFG.MinTps`` (4,096);
* it writes ``CMD`` or ``SEC_SET`` while the servo is not off;
* it writes ``A_LO``, ``A_HI``, ``D_LO`` or ``D_HI`` while learning runs
  (``STATUS.LEARNING``);
* it writes ``KP``, ``KI`` or ``KF`` with a shift below -16;
* it writes ``LEARN`` with W outside 2 to 16;
* it writes ``PULSE_CFG`` with ``LOS_SLOTS`` at 0.

A write is taken or refused whole. Because EN must be 0 for the servo to be
off, software clears EN and waits for ``STATUS.MODE`` to read OFF before it
changes STEER or TPS, steps, slews or loads the seconds. A command accepted
while EN is 1 could otherwise meet the servo leaving OFF in the tick of the
step, where the jam takes over the step operands.

Register map
------------

Access types: RW read-write, RO read-only (writes refused), WO write-only
(reads 0), W1C write one to clear. Offsets not listed are unmapped. Unused
bits read 0 and are ignored on writes. Signed read-only values are two's
complement and are sign-extended to 32 bits. A signed setting (``DELAY``,
``Y_BIAS_HI``, the gain shifts) is stored in its field as written and is not
sign-extended, and the bits above the field read 0. A write with no byte strobe
set changes nothing, except that it clears a counter, and the refusals of the
APB4 section still apply to it.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4B474E01
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0x0
     - [0] EN, [1] STEER (0 DIGITAL, 1 OSC), [2] POL (1 active low),
       [3] GNSS_OK, [4] SAW_REQ, [5] SAW_SIGN, [6] JAM_EN, [7] HOLD_EN,
       [8] LEARN_EN
   * - 0x008
     - STATUS
     - RO
     - 0x0
     - [1:0] MODE (0 OFF, 1 ACQUIRE, 2 TRACK, 3 HOLDOVER), [2] LOCKED,
       [3] LOS, [4] CLAMP, [5] I_SAT, [6] Y_SAT, [7] reserved, [8] P_SAT,
       [9] D_SAT, [10] LEARNED, [11] QERR_FRESH, [12] REF_VALID,
       [13] SLEW_ACTIVE, [14] BUSY, [15] LEARNING
   * - 0x00C
     - IRQ_RAW
     - W1C
     - 0x0
     - [0] PULSE, [1] LOCK, [2] UNLOCK, [3] LOS, [4] HOLDOVER, [5] RECOVER,
       [6] JAM, [7] PHASE_JUMP, [8] LEARNED, [9] SAW_MISS
   * - 0x010
     - IRQ_EN
     - RW
     - 0x0
     - enables, bits as IRQ_RAW
   * - 0x014
     - IRQ_STATUS
     - RO
     - 0x0
     - IRQ_RAW and IRQ_EN
   * - 0x018
     - QERR
     - RW
     - 0x0
     - [17:0] ERR, quantization error of the next pulse (signed, ps),
       [27:24] TAG, low bits of the slot number of that pulse, [31] FRESH
       (read only)
   * - 0x01C
     - CMD
     - WO
     - 0x0
     - [0] TOD_STEP, [1] SLEW_START, [2] SLEW_STOP
   * - 0x020
     - TPS
     - RW
     - 0x1954FC40
     - ticks per second (425,000,000), at least 4,096
   * - 0x024
     - PPS_WIDTH
     - RW
     - 0x02887FA0
     - ``pps_o`` width in ticks (42,500,000)
   * - 0x028
     - PULSE_CFG
     - RW
     - 0x00030004
     - [15:0] MIN_HIGH (ticks), [19:16] LOS_SLOTS (1 to 15)
   * - 0x02C
     - WIN
     - RW
     - 0x00004000
     - outlier window, phase units, unsigned
   * - 0x030
     - DELAY
     - RW
     - 0x0
     - [23:0] antenna, cable and receiver delay, signed, phase units
   * - 0x034
     - TICK_RECIP
     - RW
     - 0x001BDA51
     - [23:0] phase units per ps, 24 fraction bits
   * - 0x038
     - KP
     - RW
     - 0x0
     - [17:0] mantissa, [29:24] shift k, signed (-16 to 31)
   * - 0x03C
     - KI
     - RW
     - 0x0
     - as KP
   * - 0x040
     - KF
     - RW
     - 0x0
     - as KP
   * - 0x044
     - LOCK_THR
     - RW
     - 0x0
     - [23:0] lock threshold on ``|te_c|``, phase units
   * - 0x048
     - UNLOCK_THR
     - RW
     - 0x0
     - [23:0] unlock threshold on ``|te_c|``, phase units
   * - 0x04C
     - COUNTS
     - RW
     - 0x0
     - [7:0] LOCK_CNT, [15:8] UNLOCK_CNT, [23:16] OUTLIER_CNT,
       [31:24] REACQ_CNT
   * - 0x050
     - FREQ
     - RW
     - 0x0
     - [23:0] FREQ_THR (phase units per slot), [31:24] FREQ_CNT
   * - 0x054
     - JAM_THR
     - RW
     - 0x0
     - jam threshold on ``|te_c|``, phase units, unsigned
   * - 0x058
     - Y_MAX_LO
     - RW
     - 0x0
     - Y_MAX [31:0]
   * - 0x05C
     - Y_MAX_HI
     - RW
     - 0x0
     - [14:0] Y_MAX [46:32], unsigned
   * - 0x060
     - Y_BIAS_LO
     - RW
     - 0x0
     - Y_BIAS [31:0]
   * - 0x064
     - Y_BIAS_HI
     - RW
     - 0x0
     - [15:0] Y_BIAS [47:32], signed
   * - 0x068
     - LEARN
     - RW
     - 0x00000008
     - [4:0] W (2 to 16), [11:8] D_SHIFT
   * - 0x06C
     - SLEW_RATE
     - RW
     - 0x0
     - slew rate, signed, LSB 2^-52 of a tick per tick
   * - 0x070
     - SLEW_TICKS
     - RW
     - 0x0
     - slew length in ticks
   * - 0x074
     - STEP_TICKS
     - RW
     - 0x0
     - software phase step, whole ticks, signed
   * - 0x078
     - STEP_FINE
     - RW
     - 0x0
     - [3:0] software phase step, sixteenths, added to STEP_TICKS
   * - 0x07C
     - SEC_SET
     - WO
     - 0x0
     - loads the seconds count of the time scale
   * - 0x080
     - TOD_TICKS
     - RO
     - 0x0
     - ticks of the time scale, the read snapshots TOD_SEC
   * - 0x084
     - TOD_SEC
     - RO
     - 0x0
     - seconds, as snapshot by the last TOD_TICKS read
   * - 0x088
     - TE_LO
     - RO
     - 0x0
     - te [31:0] of the latest pulse that passed the GNSS_OK check, the read
       snapshots TE_HI
   * - 0x08C
     - TE_HI
     - RO
     - 0x0
     - te [39:32], sign-extended
   * - 0x090
     - TEC_LO
     - RO
     - 0x0
     - te_c [31:0] of the latest pulse routine, the read snapshots TEC_HI
   * - 0x094
     - TEC_HI
     - RO
     - 0x0
     - te_c [39:32], sign-extended
   * - 0x098
     - Y_LO
     - RO
     - 0x0
     - y [31:0], the read snapshots Y_HI
   * - 0x09C
     - Y_HI
     - RO
     - 0x0
     - y [47:32], sign-extended
   * - 0x0A0
     - I_LO
     - RO
     - 0x0
     - integrator i [31:0], the read snapshots I_HI
   * - 0x0A4
     - I_HI
     - RO
     - 0x0
     - i [47:32], sign-extended
   * - 0x0A8
     - A_LO
     - RW
     - 0x0
     - learned average a [31:0], the read snapshots A_HI, a write stages
       the low word
   * - 0x0AC
     - A_HI
     - RW
     - 0x0
     - a [47:32], sign-extended, a write commits a with the staged low word
   * - 0x0B0
     - D_LO
     - RW
     - 0x0
     - learned drift d [31:0], as A_LO
   * - 0x0B4
     - D_HI
     - RW
     - 0x0
     - d [47:32], as A_HI
   * - 0x0B8
     - WIN_COUNT
     - RO
     - 0x0
     - [15:0] complete learning windows
   * - 0x0BC
     - SLOT
     - RO
     - 0x0
     - slot number of the latest pulse that passed the GNSS_OK check
   * - 0x0C0
     - GLITCH_CNT
     - RW
     - 0x0
     - [15:0] glitches
   * - 0x0C4
     - DOUBLE_CNT
     - RW
     - 0x0
     - [15:0] double pulses
   * - 0x0C8
     - OUTLIER_CNT
     - RW
     - 0x0
     - [15:0] outliers
   * - 0x0CC
     - OVERWRITE_CNT
     - RW
     - 0x0
     - [15:0] QERR overwrites
   * - 0x0D0
     - SAW_MISS_CNT
     - RW
     - 0x0
     - [15:0] pulses without a fresh, matching QERR
   * - 0x0D4
     - PULSE_CNT
     - RW
     - 0x0
     - [15:0] accepted pulses
   * - 0x0D8
     - EMPTY_CNT
     - RW
     - 0x0
     - [15:0] empty slots

Counters
~~~~~~~~

The seven event counters are 16 bits and stop at 0xFFFF. Any write to a
counter clears it, whatever the data and strobes. An event in the tick of
the write's access phase is counted after the clear, so the counter then
reads 1. The Latencies section gives the tick from which each counter shows
its event.

Wide values
~~~~~~~~~~~

A read of ``TE_LO``, ``TEC_LO``, ``Y_LO``, ``I_LO``, ``A_LO`` or ``D_LO``
returns bits [31:0] in the access phase and snapshots the upper bits into the
matching ``*_HI`` word, which a later read returns sign-extended to 32 bits.
Read the LO word first to get a consistent value.

Learned values
~~~~~~~~~~~~~~

While ``STATUS.LEARNING`` is 0, software may load a and d. A write of
``A_LO`` stages the low word, and a write of ``A_HI`` commits
``{A_HI[15:0], staged}`` as a. Bytes that a write does not strobe keep the
servo's present value of that word. The stage is 0 after reset and is kept
after a commit, so an ``A_HI`` write without an ``A_LO`` write since reset
commits a low word of 0. ``D_LO`` and ``D_HI`` work in the same way with a
stage of their own. The commit reaches the servo in the tick after the access
phase and waits there for a change between routines (section Collisions and
ordering). Because LEARNING is checked in the access phase, a commit accepted
in the tick before learning starts is still applied. Reads of ``A_LO`` and
``D_LO`` show the servo's present a and d.

Y_MAX and Y_BIAS
~~~~~~~~~~~~~~~~

The low and high words of ``Y_MAX`` and ``Y_BIAS`` are separate registers,
and each counts from the tick after its own write. A routine granted between
the two writes uses one new and one old half. Software therefore writes them
while the servo is off, or accepts that one routine may do so.

Time scale commands
~~~~~~~~~~~~~~~~~~~

While the servo is off, software sets the time scale through ``SEC_SET``,
``CMD.TOD_STEP`` with ``STEP_TICKS`` and ``STEP_FINE`` (a step of less than
half a second in magnitude), and ``CMD.SLEW_START`` and ``CMD.SLEW_STOP``
with ``SLEW_RATE`` and ``SLEW_TICKS``. They act as the time-of-day commands
of Khojak-FLL, given in the Khojak-FLL design specification, section Time of
day, and each command acts in the tick after its access phase. A slew starts
at the next load tick, and in OFF the close routine loads once per second.
The slew word takes ``SLEW_RATE`` in each routine's grant tick, not at the
command. The update at the end of the tick after the access phase of
SLEW_STOP is the last to add the slew rate.
``STATUS.SLEW_ACTIVE`` reads 1 from tick a + 2 while the slew is armed or
running. A SLEW_START with ``SLEW_TICKS`` at 0 arms the slew in the same way,
and at the next load tick the slew is disarmed without starting, the
increment stays y, and SLEW_ACTIVE reads 0 from the tick after that load
tick. While a slew is armed, also one of length 0, a CTRL write that sets EN
is refused.
Two TOD_STEP commands that together move the position by a whole second or
more must be more than 77 ticks apart, to keep two slot closes further
apart than the grant bound (section Latencies). ``TOD_TICKS`` reads the tick
count of the access tick and latches the seconds of that tick for ``TOD_SEC``.

Interrupts
----------

Each source sets its bit in ``IRQ_RAW`` in the tick after its event, and the
bit stays 1 until software writes 1 to it. ``irq_o`` is registered and in
each tick equals the OR of ``IRQ_STATUS``, which reads ``IRQ_RAW & IRQ_EN``.
A write to ``IRQ_EN`` or a clear of ``IRQ_RAW`` therefore shows on ``irq_o``
from the tick after its access phase, and so does a raw bit from the tick
after its event. When an event sets a bit in the tick of a write that clears
it, the bit stays 1.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - raised when
   * - 0
     - PULSE
     - a pulse routine ends, so te, te_c and y may be read
   * - 1
     - LOCK
     - the servo declares lock
   * - 2
     - UNLOCK
     - a locked servo loses lock, also by a phase jump
   * - 3
     - LOS
     - LOS rises
   * - 4
     - HOLDOVER
     - the servo enters HOLDOVER
   * - 5
     - RECOVER
     - the servo leaves HOLDOVER after ``REACQ_CNT`` pulses
   * - 6
     - JAM
     - the servo steps the time scale
   * - 7
     - PHASE_JUMP
     - ``OUTLIER_CNT`` consecutive outliers in TRACK
   * - 8
     - LEARNED
     - the first slope after reset sets d (not a software write of d)
   * - 9
     - SAW_MISS
     - a pulse has no fresh QERR with its slot's tag

PULSE does not pace the QERR writes. Software writes each report when the
receiver sends it, whatever the state of PULSE.

Latencies
---------

Ticks are counted from these reference ticks:

* q, the qualification tick of a pulse (section 1PPS input);
* c, the tick in which a slot closes by the slot rule of the design
  specification, normally the first tick whose position X(c) has
  ``ticks >= TPS/2``;
* a, the access phase of an APB write;
* t, the load tick of a routine, in which ``freq_load_o`` is 1.

The pulse front end judges a pulse with the state of tick q and a close with
the state of tick c, and its decisions take effect three ticks later. The
QERR write, GNSS_OK, SAW_REQ and a jam are delayed to match, and the order of
events within one tick is kept.

.. list-table::
   :header-rows: 1

   * - what
     - shows from tick
   * - te (``TE_LO``, and ``TE_HI`` after a ``TE_LO`` read) and ``SLOT`` of a
       pulse that passes the GNSS_OK check
     - q + 3
   * - ``STATUS.LOS`` falling, ``STATUS.REF_VALID`` rising,
       ``STATUS.QERR_FRESH`` falling, after an accepted pulse
     - q + 3
   * - ``PULSE_CNT``, ``DOUBLE_CNT``, ``OUTLIER_CNT``, ``SAW_MISS_CNT``
       counting, ``IRQ_RAW.SAW_MISS``
     - q + 4
   * - ``OVERWRITE_CNT`` counting, for a QERR write
     - a + 5
   * - ``STATUS.LOS`` rising, ``STATUS.REF_VALID`` falling
     - c + 3
   * - ``EMPTY_CNT`` counting, ``IRQ_RAW.LOS``
     - c + 4
   * - ``GLITCH_CNT`` counting, for a level first seen low in tick f
       (first sampled low at edge f - L)
     - f + 4
   * - ``QERR`` and ``STATUS.QERR_FRESH`` after a QERR write
     - a + 2
   * - a QERR write as seen by the pulse checks
     - as if written in tick a + 1
   * - the step of ``CMD.TOD_STEP``, in the position
     - X(a + 2)
   * - the seconds of ``SEC_SET``, in ``TOD_SEC`` after a ``TOD_TICKS`` read
     - a + 2
   * - a new setting, for the servo and the front end
     - a + 1
   * - ``freq_word_o``, the increment and the slew word of a routine
     - t (the increment counts in X(t + 2))
   * - a jam's step, in the position
     - X(t + 1)
   * - ``TEC_LO``, ``Y_LO``, ``I_LO``, ``A_LO``, ``D_LO``, ``WIN_COUNT``,
       ``STATUS.MODE``, ``LOCKED`` and the saturation bits after a routine
     - t
   * - ``IRQ_RAW`` bits of a routine (PULSE, LOCK, UNLOCK, JAM, RECOVER,
       LEARNED)
     - t + 1

The load tick of a routine follows its event as the design specification
gives under Shared arithmetic, Timing. The pulse event is in tick q + 3 and
the close event in tick c + 3. With the shared unit free, the load tick is:

.. list-table::
   :header-rows: 1

   * - routine
     - load tick t
   * - pulse in OFF or HOLDOVER, first pulse after a jam (MEAS)
     - q + 34
   * - pulse in ACQUIRE (ACQ)
     - q + 51
   * - pulse in TRACK (TRACK)
     - q + 43
   * - close in OFF (LOAD)
     - c + 10
   * - close in ACQUIRE, or in TRACK without learning (ADVANCE)
     - c + 14
   * - close while learning, window not ending (LEARN)
     - c + 18
   * - close that ends a learning window (WINDOW)
     - c + 39
   * - close in HOLDOVER (HOLD)
     - c + 19

When the unit is busy a routine waits for the running one to reach its load
tick, and is granted in that load tick unless a change between routines is
due. Each change takes one idle tick. The servo counts the changes made in
idle ticks in which an event waits in either queue, and clears the count only
in a tick in which no event waits. Events that wait one after another with no
such tick between them share one count, and changes made in an event tick are
not counted. In an idle tick in which an event waits and the count is four,
no change is made and the routine is granted. The queued load after EN is
cleared is granted only while no event waits (section Collisions and
ordering).

Whatever software writes, a routine is granted at most 77 ticks after its
event tick (q + 3 or c + 3), and its load tick follows the event tick by at
most 124 ticks, under the limit of 256 ticks that the design budgets. The
longest wait is that of the second of two pulses of neighbouring slots when
it and the close between them arrive in the tick after the first pulse is
granted. It waits for the rest of the first pulse's TRACK routine, the
window-ending close and four changes, and the changes can make its own
routine an ACQ. A close is granted at most 56 ticks after its event, and its
load tick follows that event by at most 74 ticks. These bounds assume closes
more than 77 ticks apart, which the slot rule gives with ``TPS`` at least
4,096. The design specification derives them under Shared arithmetic,
Timing.

Changes between routines (enable, disable, a waiting write of a or d, a
phase jump, holdover entry) are made one in each idle tick, in the order that
the design specification gives under Servo, Modes, while the count allows
them, and show in ``STATUS`` from the next tick. Their interrupt bits read 1
one tick after that. For a write of ``CTRL`` that sets EN while the servo is
idle and the count is below four, ``STATUS.MODE`` reads ACQUIRE from tick
a + 2. For a write that clears EN under the same conditions, MODE reads OFF
from a + 2, and ``freq_load_o`` loads ``Y_BIAS`` in tick a + 8, by a LOAD
routine or by the routine of a waiting close. A pulse that waits in tick
a + 2 ahead of any close, its event in a + 1 or earlier, is granted in a + 2
instead, and its MEAS routine loads ``Y_BIAS`` in a + 32. A holdover entry
by LOS with the servo idle reads HOLDOVER from c + 4.

Collisions and ordering
-----------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a pulse is qualified in the tick in which its slot closes
     - The close goes first and the pulse belongs to the next slot, whose
       number is the closed slot plus one.
   * - QERR written around the qualification tick q of an accepted pulse
     - A write with its access phase in tick q - 2 or earlier is used by
       the pulse if its tag matches. A write in tick q - 1 or later belongs
       to the next pulse, and it is not counted as an overwrite when the
       pulse consumed the report before it.
   * - QERR written while the stored report is still fresh
     - The new report replaces it and ``OVERWRITE_CNT`` counts. Two writes in
       neighbouring ticks count once.
   * - a pulse rejected as a double pulse or an outlier, with a fresh QERR
     - QERR stays fresh for the next pulse.
   * - a fresh QERR whose tag does not match the pulse's slot
     - The pulse is a sawtooth miss, and the report stays fresh until it is
       used by a pulse of its own slot or overwritten.
   * - a jam or software step moves the position forward past ``TPS/2``,
       or from below ``TPS/2`` across the end of the second
     - The slot passed closes in the first tick after the step (c = t + 1
       for a jam).
   * - a jam or software step moves the position back before ``TPS/2`` after
       the close
     - The slot does not close again.
   * - ``SEC_SET`` while the servo is off
     - The last closed slot is re-based without a close, to the new second
       minus one before ``TPS/2`` and to the new second after it.
   * - a close raises LOS and a pulse of the next slot is accepted in the
       same tick
     - ``IRQ_RAW.LOS`` is set, the pulse is accepted without the window check,
       and ``STATUS.LOS`` stays 0.
   * - a jam and an accepted pulse in the same tick of the front end
     - The reference becomes the pulse's te plus J·16.
   * - a jam between a pulse's detection and its qualification
     - The pulse keeps the te of its detection tick.
   * - ``CTRL.POL`` written while a pulse waits for qualification
     - The pulse is dropped without a glitch, and no edge is made.
   * - ``LOS_SLOTS`` lowered below the present run of empty slots
     - LOS rises at the next empty close.
   * - ``TPS`` written, while the servo is off
     - ``TPS/2`` moves and one slot can close. A TPS below the present tick
       count makes the time scale wrap at every update, with a 1PPS each
       time, until the count is below TPS again, and during those ticks the
       last closed slot is re-based every tick and no slot closes.
   * - ``SEC_SET`` that leaves the seconds where the time scale would have
       had them
     - Not seen by the slot rule, and nothing changes.
   * - a pulse event and a close event in the same tick
     - The close is for the slot before the pulse's slot, and its routine is
       granted first.
   * - a close event while a pulse routine runs, or a pulse event while a
       close routine runs
     - The event waits in its queue, which holds two pulses or one close,
       and its routine is granted in the load tick of the running one, or
       after the changes between routines that the count still allows then.
   * - a pulse of slot N, the close of slot N and a pulse of slot N + 1
       within a few ticks
     - The routines run in event order: pulse N, close N, pulse N + 1, and
       none is lost. Pulse N + 1 waits behind pulse N in the pulse queue. The
       three share one count, so at most four changes go ahead of them all,
       and pulse N + 1 is granted at most 77 ticks after its event.
   * - a pulse event in the tick in which the pulse ahead of it is granted
     - The new pulse waits first in the pulse queue, or second when two
       pulses waited.
   * - a pulse event while two pulses wait
     - Cannot occur while closes are more than 77 ticks apart, because the
       third pulse needs a later close. The new pulse would be dropped, and
       the waiting routines keep their order.
   * - five or more changes between routines due while events wait, as
       when software writes ``CTRL`` or a learned value every few ticks
     - The first four are made in consecutive idle ticks, and the waiting
       routines are then granted one after another with no change between
       them. The others wait and are made in their order once a tick in
       which no event waits has cleared the count.
   * - a setting written while a routine runs
     - The routine uses the settings of its grant tick, and a write whose
       access phase is in the grant tick or later counts from the next
       routine. Learning, holdover entry and the outlier limit use the
       settings of every tick.
   * - ``CTRL.EN`` cleared while a routine runs
     - The routine completes in its mode and loads its y. The mode reads OFF
       from the tick after its load tick. With no event queued, or with a
       queued close whose event came no later than any queued pulse,
       ``Y_BIAS`` is loaded 7 ticks after that load tick by a LOAD routine
       (the close's own routine when a close waits). A queued pulse whose
       event came before any queued close is granted first instead, in OFF,
       and its routine is the load: ``Y_BIAS`` is loaded 31 ticks after that
       load tick, and the queued load is dropped. A LOAD never runs ahead of
       a waiting event.
   * - ``CTRL.EN`` cleared and set again before the queued load is granted
     - The change to ACQUIRE is made first, and the queued load then runs as
       a LOAD routine in ACQUIRE, which loads the y of ACQUIRE (``Y_BIAS``).
       A routine granted before it drops it, as in OFF.
   * - ``CTRL.EN`` set while a routine runs in OFF
     - The routine completes and loads ``Y_BIAS``. The mode reads ACQUIRE
       from the tick after its load tick.
   * - ``CTRL.GNSS_OK`` cleared
     - Pulses qualified from tick a + 1 are ignored. A locked TRACK with
       HOLD_EN enters HOLDOVER in the first idle tick from a + 1 in which no
       earlier change of their order is due, and the next close routine is
       the first close in HOLDOVER.
   * - a close raises LOS while TRACK is locked with HOLD_EN
     - The servo enters HOLDOVER before it grants that close's routine, in
       the first idle tick from c + 3 in which no earlier change of their
       order is due. That close routine is therefore the
       first close in HOLDOVER: it cuts the open window and loads y from the
       prediction.
   * - ``A_HI`` or ``D_HI`` written while learning is off
     - The commit is applied in the first idle tick from a + 2 in which no
       earlier change of their order is due and the count allows a change.
       ``A_LO`` or ``D_LO`` reads the new value from the tick after, which is
       a + 3 when the servo is idle in a + 2 with no earlier change due and
       the count below four. A waiting write of a and a waiting write of d are
       held separately, and one change applies both. A later write of a
       replaces a waiting write of a, and a later write of d replaces a
       waiting write of d. A write of one never replaces a waiting write of
       the other. A write that reaches the servo in the tick in which a
       change applies an earlier waiting write of the same value waits for
       the next change.
   * - ``A_LO``, ``A_HI``, ``D_LO`` or ``D_HI`` written while learning runs
     - PSLVERR, no effect.
   * - ``STEER``, ``TPS``, ``CMD`` or ``SEC_SET`` written while the servo is
       not off, or EN set while a slew is armed or running
     - PSLVERR, no effect.
   * - ``IRQ_RAW`` write-one-to-clear whose access phase is the tick before
       the bit is set (the load tick t for a routine's bits, q + 3 for
       SAW_MISS, c + 3 for LOS)
     - The bit stays 1.
   * - a counter written with its access phase in the tick before it counts
       (q + 3 or c + 3)
     - The counter reads 1 after the write.
   * - ``CMD.TOD_STEP`` and a wrap in one update
     - Both apply, and the wrap emits no 1PPS.
   * - ``rst_ni`` asserted during traffic
     - All units return to their reset state at once, time scale included.
       A routine in progress is lost without a load, a transfer in progress
       does not complete, and a pulse in the synchronizer is lost.
   * - an APB access in the first tick after the reset ends
     - It completes normally and sees the reset values.
