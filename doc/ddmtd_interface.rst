Khojak DDMTD interface specification
====================================

This document gives everything that can be seen at the ports and registers of
``kfl_dd_top``, with the outcome of every case where two requests meet. Ticks
are periods of the system clock ``clk_i`` and helper cycles are periods of
``clk_dmtd_i``. N is 2 to the power ``TAG_CFG.NEXP``, and a tag unit is one
helper cycle of beat time, T/N of the sampled clock's period T.
``wrap(x)`` is x modulo N taken into [-N/2, N/2). The internal design is in
the Khojak DDMTD design specification.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - function
   * - ``clk_i``
     - in
     - 1
     - system clock, 425 MHz
   * - ``rst_ni``
     - in
     - 1
     - system-domain asynchronous reset, active low
   * - ``clk_dmtd_i``
     - in
     - 1
     - helper clock, f·N/(N+1), up to 200 MHz
   * - ``rst_dmtd_ni``
     - in
     - 1
     - helper-domain asynchronous reset, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control, on ``clk_i``
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, OR of the enabled raw sources, on ``clk_i``
   * - ``dd_clk_i``
     - in
     - NumCh (3)
     - sampled clocks, channel 0 REF, 1 FB, 2 and up AUX, asynchronous
   * - ``dac_h_word_o``
     - out
     - 16
     - HELPER DAC word, unsigned, on ``clk_i``
   * - ``dac_h_load_o``
     - out
     - 1
     - HELPER DAC load strobe
   * - ``dac_m_word_o``
     - out
     - 16
     - MAIN DAC word, unsigned, on ``clk_i``
   * - ``dac_m_load_o``
     - out
     - 1
     - MAIN DAC load strobe

NumCh is ``CFG.NumCh`` of ``kfl_dd_cfg_t`` (2 to 4, default 3). Every output
other than ``prdata_o`` and ``pslverr_o`` is driven from a flop.

Clocks and resets
-----------------

The block has two clock domains, each with its own asynchronous active-low
reset. The two clocks are unrelated.

.. list-table::
   :header-rows: 1

   * - domain
     - clock
     - timed at
     - reset
   * - system
     - ``clk_i``
     - 425 MHz (2.353 ns)
     - ``rst_ni``
   * - helper
     - ``clk_dmtd_i``
     - 200 MHz (5.0 ns)
     - ``rst_dmtd_ni``

The helper clock runs at f·N/(N+1) for sampled clocks of frequency f (up to
156.25 MHz). Any helper frequency up to 200 MHz is allowed, and the helper
clock may stop, which the watchdog detects. Each reset takes effect
asynchronously in its domain when its input falls, and is released at the
second rising edge of the domain's own clock after the input rises. Each
reset input must be held low for at least three periods of the other
domain's clock, so that no crossing is left with half a transfer.

A reset of either domain alone leaves the other domain running. The helper
domain keeps its tag counter running through a system reset, and a
helper-domain reset restarts the tag counter, stops the taggers and clears
the helper-domain settings until the register block sends them again. The
register-level outcome of each reset is given under Collisions and ordering.

The helper domain reports that it is out of reset through a level that the
system domain synchronizes with two flops (``STATUS.HELPER_READY``). The level
falls asynchronously when ``rst_dmtd_ni`` falls, and is 0 in the system
domain after the second ``clk_i`` edge that follows. It rises at the third
``clk_dmtd_i`` edge after ``rst_dmtd_ni`` rises, and is 1 in the system
domain after the second ``clk_i`` edge that follows that, or the third with
metastability.

Sampled clocks
--------------

``dd_clk_i[c]`` is asynchronous to both clocks and is never used as a clock.
At every rising edge of ``clk_dmtd_i`` the first flop of a three-stage
synchronizer, the mixer, samples it. Only its level at each helper edge
matters, so a testbench can compute each input's level at every helper edge
from real-valued edge times and drive it between edges.

Helper edges are numbered from the first rising edge of ``clk_dmtd_i`` after
``rst_dmtd_ni`` rises, which is edge 1, and ``rst_dmtd_ni`` must rise at least
a setup time before that edge. The mixer takes its first sample at edge 3,
and the sample taken at edge k has the tag (k - 3) mod 2^20. A sampled clock
of frequency f beats against a helper at f·N/(N+1) with a period of N helper
cycles, and a delay Δt of the input moves its beat edges by Δt·f·N helper
cycles.

The stamps of a channel are the tags of its rising beat edges as the
deglitcher finds them. The window, flag and loss-of-signal rules, with their
timing in helper cycles, are given in the Khojak DDMTD design specification,
section Deglitcher and tag. A stamp reaches the system domain by a handshake
whose timing is given in its section Crossings.

Because a difference in delay between two inputs is a phase offset between
their channels, the delay from each ``dd_clk_i`` pin to its mixer flop must
match across channels to within 20 ps at each corner.

DAC ports
---------

Each DAC word is driven from a flop and holds between loads. In every tick in
which a word is loaded its load strobe is 1 for that one tick. A word is
loaded by every loop update, even when its value does not change, by every
step of the holdover ramp, on entry to OFF, by every write to the loop's
``BIAS`` while the loop is OFF, and once in the second tick after the system
reset ends. While the system reset is asserted both strobes are 0 and both
words show 0x8000. The servo section of the design specification gives the
words of each loop mode. On entry to a ramped HOLD and on leaving it the word
never changes by more than one LSB, because the ramp moves it one LSB per load
and the loop leaves HOLD only once the ramp has reached its target.

APB4
----

The slave has no wait states. ``pready_o`` is the synchronized system
reset. It falls asynchronously with ``rst_ni`` and rises at the second rising
edge of ``clk_i`` after ``rst_ni`` rises, which is the edge at which the
system reset ends, so no transfer completes before it. An access whose access
phase is the tick after that edge, the first tick after the reset, completes
normally and sees the reset values. ``pslverr_o`` is 1 in the access phase of
a refused transfer, which has no effect. A transfer is refused when:

* its address is unmapped or not a multiple of 4;
* it writes ``TAG_CFG`` while ``CTRL.TAG_EN`` is 1;
* the value it would write is outside a field's range, as the register map
  gives.

The range check is made on the value after the byte strobes are applied. A
write updates only the byte lanes whose ``pstrb_i`` bit is 1, and a command
bit acts only if its byte lane is strobed. Writes to read-only registers and
to read-only fields are ignored without error. ``prdata_o`` is 0 except in
the access phase of a read that is not refused. A write takes effect at the
end of its access phase, and a read returns the value in its access phase.
Reads have no side effect except the ``*_LO`` reads that latch the matching
``*_HI`` word. ``pprot_i`` is ignored.

Register map
------------

Access types: RW read-write, RO read-only (writes ignored), WO write-only
(reads 0), W1C write one to clear. Offsets not listed are unmapped. Unused
bits read 0 and are ignored on writes. Signed read-only values are two's
complement and are sign-extended to 32 bits. A signed setting (``SEARCH``) is
stored in its field as written and is not sign-extended, so the bits above
the field read 0.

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
     - 0x4B444401
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0x0
     - [0] TAG_EN, [1] HOLD_EN, [2] HELPER_EXT
   * - 0x008
     - CMD
     - WO
     - 0x0
     - [0] COUNT_CLEAR
   * - 0x00C
     - STATUS
     - RO
     - 0x00870000
     - [1:0] H_MODE, [2] H_LOCKED, [3] H_I_SAT, [4] H_OUT_SAT,
       [5] H_AVG_SAT, [6] H_DAC_SAT, [9:8] M_MODE, [10] M_LOCKED,
       [11] M_I_SAT, [12] M_OUT_SAT, [13] M_AVG_SAT, [14] M_DAC_SAT,
       [19:16] LOS (one bit per channel), [20] HELPER_READY,
       [21] HELPER_LOST, [22] SLEWING, [23] HSET_BUSY
   * - 0x010
     - IRQ_RAW
     - W1C
     - 0x0
     - [0] H_LOCK, [1] H_UNLOCK, [2] M_LOCK, [3] M_UNLOCK, [4] LOS,
       [5] HOLDOVER, [6] SHIFT_DONE, [7] AUX_DONE, [8] TAG_ERR
   * - 0x014
     - IRQ_EN
     - RW
     - 0x0
     - enables, bits as IRQ_RAW
   * - 0x018
     - IRQ_STATUS
     - RO
     - 0x0
     - IRQ_RAW and IRQ_EN
   * - 0x01C
     - EVENTS
     - RO
     - 0x0
     - [15:0] OVERRUNS, [31:16] GLITCHES, both saturating
   * - 0x020
     - TAG_CFG
     - RW
     - 0x04200E07
     - [3:0] CH_EN, [12:8] NEXP (10 to 16), [23:16] GLITCH (2 to 255),
       [26:24] LOS_BEATS (2 to 7), refused while ``CTRL.TAG_EN`` is 1
   * - 0x024
     - SP_H
     - RW
     - 0x0
     - [15:0] HELPER phase setpoint, tag units
   * - 0x028
     - SP_M
     - RW
     - 0x0
     - [15:0] MAIN phase setpoint target, tag units
   * - 0x02C
     - SLEW
     - RW
     - 0x10
     - [15:0] largest setpoint move per MAIN update, tag units
   * - 0x030
     - WD_TICKS
     - RW
     - 0xFFFFFF
     - [23:0] watchdog limit in ticks, 0 disables the watchdog
   * - 0x034
     - AUX_CFG
     - RW
     - 0x206
     - [3:0] AUX_EXP (A, 0 to 10), [9:8] AUX_CH (2 to NumCh - 1)
   * - 0x040
     - H_CTRL
     - RW
     - 0x0
     - [0] ENABLE, [1] HOLD, [2] POL
   * - 0x044
     - H_BIAS
     - RW
     - 0x8000
     - [15:0] BIAS, DAC word of the loop at zero output, loaded into the
       DAC word of a loop that is OFF by every write
   * - 0x048
     - H_KP
     - RW
     - 0x0
     - [23:0] mantissa, [29:24] shift
   * - 0x04C
     - H_KI
     - RW
     - 0x0
     - as H_KP
   * - 0x050
     - H_KF
     - RW
     - 0x0
     - as H_KP
   * - 0x054
     - H_LOCK
     - RW
     - 0x00100040
     - [15:0] LOCK_THR (tag units), [23:16] LOCK_CNT (1 to 255)
   * - 0x058
     - H_UNLOCK
     - RW
     - 0x00040400
     - [15:0] UNLOCK_THR (tag units), [23:16] UNLOCK_CNT (1 to 255)
   * - 0x05C
     - H_FREQ
     - RW
     - 0x08000010
     - [19:0] FREQ_THR (tag units per beat), [31:24] FREQ_CNT (1 to 255)
   * - 0x060
     - H_SEARCH
     - RW
     - 0x0
     - [15:0] SEARCH, signed, DAC LSB per LOS time
   * - 0x064
     - H_HOLD
     - RW
     - 0x000801A9
     - [15:0] HOLD_STEP (ticks per DAC LSB, 1 to 65535), [20:16] AVG_SHIFT
   * - 0x080 to 0x0A4
     - M_CTRL to M_HOLD
     - RW
     - as HELPER
     - the MAIN loop, fields and resets as at 0x040 to 0x064
   * - 0x100 + 4c
     - STAMP0 to STAMP3
     - RO
     - 0x0
     - [19:0] latest tag of channel c, 0 for c >= NumCh
   * - 0x110
     - E_H
     - RO
     - 0x0
     - latest e_h, signed, tag units
   * - 0x114
     - F_H
     - RO
     - 0x0
     - latest f_h, signed, tag units per beat
   * - 0x118
     - E_M
     - RO
     - 0x0
     - latest e_m, signed, tag units
   * - 0x11C
     - F_M
     - RO
     - 0x0
     - latest f_m, signed, tag units per beat
   * - 0x120
     - AUX_MEAN
     - RO
     - 0x0
     - [27:0] mean of the last AUX block, signed, tag units with A fraction
       bits
   * - 0x124
     - AUX_COUNT
     - RO
     - 0x0
     - [10:0] samples in the last AUX block (2^A), 0 before the first
   * - 0x128
     - SP_M_NOW
     - RO
     - 0x0
     - [15:0] MAIN setpoint in use, sp_m
   * - 0x140
     - H_I_LO
     - RO
     - 0x0
     - HELPER integrator i [31:0], the read latches H_I_HI
   * - 0x144
     - H_I_HI
     - RO
     - 0x0
     - i [39:32] sign-extended, as latched
   * - 0x148
     - H_AVG_LO
     - RO
     - 0x0
     - HELPER average avg [31:0], the read latches H_AVG_HI
   * - 0x14C
     - H_AVG_HI
     - RO
     - 0x0
     - avg [39:32] sign-extended, as latched
   * - 0x150
     - H_DAC
     - RO
     - 0x8000
     - [15:0] HELPER DAC word
   * - 0x160 to 0x170
     - M_I_LO to M_DAC
     - RO
     - as HELPER
     - the MAIN loop, as at 0x140 to 0x150

The reset of ``TAG_CFG.CH_EN`` has one bit set for each of the NumCh
channels, and so has the reset of ``STATUS.LOS``. Bits of ``CH_EN`` and
``LOS`` at or above NumCh read 0. The reset values of TAG_CFG and STATUS in
the table are those for NumCh = 3. ``STATUS.HSET_BUSY`` is 1 from the
first tick after the system reset until the helper domain has taken the
bundle that stops tagging. When the helper domain is in reset or its clock
is stopped, the bundle waits for it and HSET_BUSY stays 1. Integrators
and averages carry 24 bits below the DAC LSB. Mode values are 0 OFF, 1 FREQ,
2 PHASE and 3 HOLD.

Tagging
~~~~~~~

``CTRL.TAG_EN`` starts and stops tagging. Each change of it sends the
helper-domain settings (``TAG_CFG`` with TAG_EN) to the helper domain as one
bundle, and the bundle is sent again whenever the helper domain leaves reset
while TAG_EN is 1. ``STATUS.HSET_BUSY`` is 1 from the change until the
helper domain has taken the bundle and the crossing is free for the next
one. A bundle sent while the
helper domain is in reset or its clock is stopped waits in the crossing, and
HSET_BUSY stays 1 until the helper domain runs again and takes it. The helper
domain does not tag
until a bundle with TAG_EN set has arrived. ``TAG_CFG`` can only be written
while TAG_EN is 0, so the helper domain never runs with settings other than
those that software reads. While TAG_EN is 0, stamps are ignored and every
channel reads LOS.

After the system reset the block sends a bundle with TAG_EN 0, so the helper
domain, which keeps running through a system reset, stops tagging until
software enables it again.

Loss of signal and the watchdog
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``STATUS.LOS[c]`` is 1 while channel c gives no stamps: it is disabled in
``CH_EN``, TAG_EN is 0, the helper domain reports LOS for it (no stamp for
``LOS_BEATS`` beat periods of N helper cycles), the helper domain is in reset
(``HELPER_READY`` 0) or ``HELPER_LOST`` is 1. A LOS interrupt is raised when
the LOS bit of a channel that stays enabled rises, and when ``HELPER_LOST``
is set.

The watchdog counts ticks since the last stamp of REF and, separately, since
the last stamp of FB. A channel is watched while ``WD_TICKS`` is not 0, it is
enabled, TAG_EN is 1, ``HELPER_READY`` is 1, the helper domain reports no LOS
for it and ``HELPER_LOST`` is 0. Otherwise its count is held at 0, so a
watchdog that is switched on counts from the write, not from an earlier
stamp. A stamp of the channel restarts the count, which is 0 in the tick
after the tick in which the stamp arrives from its crossing and rises by one
per tick. In the tick after a count reaches or exceeds ``WD_TICKS``,
``HELPER_LOST`` is set and the block acts as if the helper domain were in
reset. STATUS.HELPER_LOST therefore reads 1 from ``WD_TICKS`` + 2 ticks after
the arrival of the last stamp. A write that lowers ``WD_TICKS`` to a running
count or below it sets HELPER_LOST, which reads 1 from the second tick after
the access phase. ``HELPER_LOST`` is cleared by the next stamp of REF or FB,
while no channel is enabled (TAG_EN or CH_EN 0), and while ``HELPER_READY``
is 0. ``WD_TICKS`` must exceed the LOS time plus one beat period in ticks, or
the watchdog can fire on a channel that is only losing its signal.

Phase read-back
~~~~~~~~~~~~~~~

``STAMP0`` to ``STAMP3`` hold the latest stamp taken from each channel,
including stamps used only as a previous stamp. E_H, F_H, E_M and F_M hold
the values of the latest HELPER and MAIN updates:

.. list-table::
   :header-rows: 1

   * - value
     - on
     - definition
   * - e_h
     - REF stamp
     - ``wrap(tag_REF - SP_H)``
   * - f_h
     - REF stamp
     - ``((tag_REF - tag_REF,prev) mod 2^20) - N``
   * - e_m
     - FB stamp
     - ``wrap(tag_FB - tag_REF - sp_m)``, with the latest REF stamp
   * - f_m
     - FB stamp
     - ``((tag_FB - tag_FB,prev) mod 2^20) - ((tag_REF - tag_REF,prev) mod
       2^20)``, with the period of the latest REF stamp

A stamp gives no error and no period, and serves only as the previous stamp
of its channel, when it is the first stamp of its channel after the system
reset, after the channel's LOS bit rose, or when it carries the gap flag (its
channel's previous stamp was dropped or its deglitch window abandoned). A REF
stamp of that kind also leaves REF without a valid stamp for pairing. An FB
stamp gives an update only while REF has a valid stamp: the latest REF stamp
was not a previous stamp only, and REF's LOS bit has not risen since.

MAIN setpoint
~~~~~~~~~~~~~

``SP_M`` is the target of the MAIN phase setpoint, taken modulo N, and
``SP_M_NOW`` reads the setpoint in use, sp_m. Each MAIN FREQ or PHASE update
moves sp_m towards the target by at most ``SLEW`` tag units, the short way
modulo N, and SLEW 0 moves it to the target in one update. A target exactly
N/2 away is approached the way back, with sp_m falling. ``SHIFT_DONE`` is
raised when sp_m reaches the target, and ``STATUS.SLEWING`` is 1 while MAIN
is not OFF and sp_m differs from the target. While MAIN is OFF sp_m follows
the target without SHIFT_DONE. The per-update rule is given in the design
specification, section Setpoint slew.

AUX phase
~~~~~~~~~

Stamps of the channel ``AUX_CH`` give samples ``x = wrap(tag_AUX - tag_REF)``
with the latest valid REF stamp, under the same rules as FB. Samples are
taken in blocks of 2^A. The first sample x0 of a block is kept, and every
sample is added as ``u = x0 + wrap(x - x0)``, so a block that straddles
±N/2 sums without a jump. At the end of a block ``AUX_MEAN`` takes the sum
modulo N·2^A, taken into [-N·2^A/2, N·2^A/2), which is the block mean modulo
N in tag units with A fraction bits. Its read-back is therefore continuous
modulo N across the wrap. ``AUX_COUNT`` takes 2^A and AUX_DONE is raised.

A block is restarted, and its partial sum discarded, when ``AUX_EXP``,
``AUX_CH`` or ``NEXP`` is written with a new value, and when the LOS bit of
REF or of the AUX channel rises. One sample can wait while the previous one is being
summed, and a further sample that arrives before then is dropped. This cannot
happen while update latencies stay below the beat period.

Counters
~~~~~~~~

``EVENTS.OVERRUNS`` counts stamps that carry the overrun flag (one or more
stamps of that channel were dropped before it) and ``EVENTS.GLITCHES`` counts
stamps that carry the glitch flag (a deglitch window of that channel was
abandoned before it). Only stamps taken while the channel is enabled and
TAG_EN is 1 are counted. Both counters stop at 0xFFFF. Writing 1 to
``CMD.COUNT_CLEAR`` clears both, and they read 0 from the second tick after
the access phase unless a stamp is counted in the tick between, which is
counted after the clear.

Wide values
~~~~~~~~~~~

A read of ``H_I_LO``, ``H_AVG_LO``, ``M_I_LO`` or ``M_AVG_LO`` returns bits
[31:0] of the value in the access phase and latches its bits [39:32] into the
matching ``*_HI`` word, which a later read returns. Read the LO word first to
get a consistent 40-bit value.

Interrupts
----------

Every source sets its bit in ``IRQ_RAW``, which stays 1 until software writes
1 to it. ``irq_o`` is 1 in the tick after a tick in which any bit of
``IRQ_RAW`` and ``IRQ_EN`` is 1 in both. ``IRQ_STATUS`` reads IRQ_RAW and
IRQ_EN.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - raised when
   * - 0
     - H_LOCK
     - HELPER declares lock
   * - 1
     - H_UNLOCK
     - HELPER declares loss of lock
   * - 2
     - M_LOCK
     - MAIN declares lock
   * - 3
     - M_UNLOCK
     - MAIN declares loss of lock
   * - 4
     - LOS
     - the LOS bit of an enabled channel rises, or HELPER_LOST is set
   * - 5
     - HOLDOVER
     - MAIN enters HOLD on loss of REF
   * - 6
     - SHIFT_DONE
     - the MAIN setpoint sp_m reaches the SP_M target
   * - 7
     - AUX_DONE
     - an AUX block completes and AUX_MEAN is updated
   * - 8
     - TAG_ERR
     - a stamp with the overrun flag is taken

A raw bit reads 1 from the tick after its event. For LOS the event is
registered first, so ``IRQ_RAW.LOS`` reads 1 from the second tick after the
first tick in which a LOS bit reads 1 or HELPER_LOST is set. A write that sets an IRQ_EN
bit while its raw bit is 1 asserts ``irq_o`` from the second tick after the
access phase.

Update latencies
----------------

Every loop update runs on the shared arithmetic unit, one at a time. Counted
from the tick in which the servo takes an update from the phase detector,
the loop's DAC strobe comes after the ticks below. The first figure holds
when the unit is free, and the second is the bound while it serves the other
loop or an AUX sample.

.. list-table::
   :header-rows: 1

   * - work
     - HELPER (ticks)
     - MAIN (ticks)
   * - FREQ update
     - 27, at most 67
     - 27, at most 71
   * - PHASE update
     - 44, at most 84
     - 44, at most 88
   * - search step, from the search pulse
     - 15, at most 55
     - 15, at most 59

On entry to HOLD with a ramp, the hold target is ready 7 ticks after the mode
change when the unit is free, and the first ramp load comes
``max(HOLD_STEP, 1) + 1`` ticks after that. When REF is back and HOLD is 0
before the ramp has reached the target, the loop stays in HOLD and drops its
updates until it has. The mode then reads FREQ from the tick after the
strobe of the load that reached the target. A loop that is OFF loads BIAS in
the second tick after the access phase of a BIAS write, and a write that
clears ENABLE loads BIAS in the second tick after its access phase when no
update of the loop is running, or in the tick after that update's strobe.

Collisions and ordering
-----------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - stamps of several channels arrive in one tick
     - They are taken one per tick in channel order, REF first, so an FB or
       AUX stamp of the same tick as a REF stamp pairs with that REF stamp. A
       stamp that arrives while others wait is taken after them.
   * - FB or AUX stamp before the REF stamp of the same beat
     - It pairs with the REF stamp of the previous beat, which gives the same
       phase modulo N while the helper is locked.
   * - a HELPER or MAIN update while the previous update of that loop has not
       been taken by the servo
     - The new update is dropped, and E_H or E_M still shows it. This cannot
       happen while update latencies stay below the beat period.
   * - SP_H written while a REF stamp is being processed
     - e_h uses the value in the tick in which the stamp is taken.
   * - a loop setting written during that loop's update
     - As the servo section of the design specification states per
       parameter.
   * - TAG_CFG written while TAG_EN is 1
     - PSLVERR, no effect.
   * - TAG_EN changed while a bundle is in flight
     - A second bundle follows the first, with the register values of the
       tick in which it starts.
   * - helper-domain reset alone
     - HELPER_READY falls and every channel reads LOS. The LOS interrupt is
       raised when this makes the LOS bit of an enabled channel rise, which is
       the case unless every enabled channel already read LOS. A stamp that arrives after HELPER_READY has fallen is discarded. When
       HELPER_READY rises with TAG_EN 1 the bundle is sent again, and tagging
       resumes with the programmed settings. The first stamp of each channel
       is a previous stamp only.
   * - helper-domain reset during a bundle transfer
     - The bundle may be lost, and it is sent again when HELPER_READY rises.
   * - TAG_EN changed while the helper domain is in reset or its clock is
       stopped
     - The bundle waits in the crossing with HSET_BUSY 1, and the helper
       domain takes it when it runs again.
   * - system-domain reset alone
     - Every register returns to its reset value and a bundle with TAG_EN 0
       is sent at once. A stamp held in a crossing is taken as a previous
       stamp only.
   * - system-domain reset during a stamp transfer
     - The stamp is lost or taken as a previous stamp only, never used for an
       error.
   * - first stamp of a channel after either reset
     - Previous stamp only.
   * - LOS of REF
     - No HELPER, MAIN or AUX update until two REF stamps have been taken
       after the LOS bit rose. The AUX block restarts.
   * - watchdog expiry
     - HELPER_LOST is set, every channel reads LOS and the LOS interrupt is
       raised. The next REF or FB stamp clears HELPER_LOST and is a previous
       stamp only.
   * - LOS bit of a channel rises in the tick a stamp of that channel
       arrives, or while the stamp waits behind other channels' stamps
     - The stamp is discarded.
   * - COUNT_CLEAR and a counted stamp in one tick
     - The counter reads 1.
   * - IRQ_RAW write-one-to-clear in the tick a source fires
     - The bit stays 1.
   * - AUX_EXP or AUX_CH changed during a block
     - The block restarts when the write takes effect. A sample from a stamp
       taken before then is discarded, also while its sum is in flight, and
       a stamp taken from then on is judged by the new value.
