Khojak-FLL interface specification
===================================

This document gives everything that can be seen at the ports and registers of
``kfl_top``, with the timing and the outcome of every case where two requests
meet. Ticks are periods of ``clk_i``. "Tick n" is the clock period between two
rising edges, and a registered output "shows" a value in a tick when it holds
that value throughout the tick. The internal design is in the Khojak-FLL
design specification.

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
     - block clock, 425 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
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
     - level interrupt, OR of enabled raw sources
   * - ``adc_cnv_o``
     - out
     - 1
     - ADC conversion start
   * - ``adc_sck_o``
     - out
     - 1
     - ADC serial clock
   * - ``adc_sdi_o``
     - out
     - 1
     - ADC select, active low
   * - ``adc_sdo_i``
     - in
     - 1
     - ADC serial data and busy indicator, asynchronous
   * - ``light_o``
     - out
     - 1
     - light gate, 1 during PUMP and DETECT
   * - ``light_fine_o``
     - out
     - 4
     - DTC delay of the current ``light_o`` edge in sixteenths
   * - ``laser_dac_word_o``
     - out
     - 16
     - laser current DAC word
   * - ``laser_dac_load_o``
     - out
     - 1
     - laser DAC load strobe
   * - ``syn_int_word_o``
     - out
     - 48
     - interrogation synthesizer word, unsigned
   * - ``syn_int_load_o``
     - out
     - 1
     - interrogation word load strobe
   * - ``syn_out_word_o``
     - out
     - 48
     - output correction word, two's complement
   * - ``syn_out_load_o``
     - out
     - 1
     - output word load strobe
   * - ``pps_o``
     - out
     - 1
     - 1PPS pulse
   * - ``pps_fine_o``
     - out
     - 4
     - DTC delay of the 1PPS rising edge in sixteenths

Every output other than ``prdata_o`` and ``pslverr_o`` is driven from a flop.
During reset every output is 0 except ``adc_sdi_o``, which is 1.

Reset
-----

``rst_ni`` low resets the whole block asynchronously. The internal reset is
released in the second rising edge of ``clk_i`` after ``rst_ni`` rises. While
the internal reset is asserted ``pready_o`` is 0, so no APB transfer completes.
An access whose access phase falls in the first tick after release completes
normally. After reset the sequencer is stopped, the servo is in IDLE, every
register holds its reset value and the shadows equal the staging reset values.

Light gate and DTC
------------------

``light_o`` is 1 exactly in the ticks of PUMP and DETECT (design
specification, the Ramsey cycle). In the first tick of every phase
``light_fine_o`` shows the fine code ``f`` of that phase's start, and it holds
until the next phase starts. The physical light edge is ``f / 16`` of a tick
after the start of the tick in which ``light_o`` changes. With a phase starting
in tick ``t`` with fine code ``f`` and duration ``d`` sixteenths, the next
phase starts in tick ``t + floor((f + d) / 16)`` with fine code
``(f + d) mod 16``.

The first GUARD after ``CTRL.ENABLE`` is set starts with fine code 0 in the
second tick after the access phase of the write. The first ``syn_int_load_o``
of a run is asserted ``LOAD_OFFSET`` ticks after that tick.

ADC
---

The ADC is an 18-bit SAR converter with straight binary codes on a four-wire
interface with busy indicator.

* A conversion starts at the rising edge of ``adc_cnv_o``. The tick in which
  ``adc_cnv_o`` first shows 1 is the sample instant. ``adc_cnv_o`` stays 1 for
  ``CNV_HIGH`` = 4 ticks.
* ``adc_sdi_o`` low selects the converter. The block drives it low from the
  tick in which ``adc_cnv_o`` falls until the end of that conversion's readout
  or timeout, then high for at least two ticks, and until the synchronized
  ``adc_sdo_i`` reads 1, before it is driven low for the next conversion. The
  converter may therefore take any time to release ``adc_sdo_i``, but a
  conversion whose line is not released within ``CONV_TIMEOUT`` is missing.
* While ``adc_sdi_o`` is high the converter releases ``adc_sdo_i`` (pulled to
  1). While it is low and a conversion is running, ``adc_sdo_i`` is 1. At the
  end of conversion with ``adc_sdi_o`` low, or when ``adc_sdi_o`` falls after
  the end of conversion, ``adc_sdo_i`` goes to 0 (the busy indicator).
* The block sees the end of conversion as the first tick in which its
  synchronized copy of ``adc_sdo_i`` (two flops) shows 0 while it awaits one.
  In the next tick it starts 18 pulses of ``adc_sck_o``, each ``SCK_HALF``
  ticks high and ``SCK_HALF`` ticks low.
* The converter shifts on every falling edge of ``adc_sck_o``: after the j-th
  falling edge (j = 1..18) ``adc_sdo_i`` carries bit ``18 - j``, MSB first.
* The block captures its synchronized copy ``CAPTURE_DELAY`` ticks after the
  tick in which ``adc_sck_o`` falls (2 <= ``CAPTURE_DELAY`` <=
  ``2 * SCK_HALF + 1``).
* The readout of a conversion may continue past the start of the next
  conversion. It takes at most ``36 * SCK_HALF + CAPTURE_DELAY + 4`` ticks from
  the end of conversion (the readout time).
* When the end of conversion has not been seen ``CONV_TIMEOUT`` ticks after
  the sample instant, the conversion is missing. The block raises ``adc_sdi_o``
  and ignores the converter until the next conversion.

The converter must finish a conversion within ``CONV_TIMEOUT - 3`` ticks and
must not finish one sooner than ``CONV_TIMEOUT + readout - CONV_INTERVAL``
ticks, so that each readout ends before the next end of conversion. At the
default settings (interval 170, timeout 150, readout 79) a conversion time of
59 to 147 ticks is accepted.

Synthesizer ports
-----------------

In the ``load`` tick of every cycle (``LOAD_OFFSET`` ticks after the cycle
boundary) ``syn_int_word_o`` and ``syn_out_word_o`` show their new values and
``syn_int_load_o`` and ``syn_out_load_o`` are 1 for that one tick. Both words
hold until the next load. The interrogation word is
``sat_u48(sat_u48(NOMINAL + y) + x)`` with ``x = w * DELTA`` (w = +1, -1, -1,
+1 for steps 0 to 3) outside SWEEP and the sweep offset in SWEEP. The output
word is y, sign-extended. Both use the LSB 2^-52 of the carrier. When WORD is
late (never in a configuration that passed CHECK), neither strobe is asserted
in that cycle.

Laser DAC
---------

``laser_dac_load_o`` is 1 in every tick in which ``laser_dac_word_o`` takes a
value: the tick after the first PUMP tick (HI), the tick after the sample
instant of every ``MOD_HALF``-th conversion slot of the pump (toggle), the tick
after the first DARK tick (MID), and the port load tick of every guard slot
(MID, with the newest LAS_SRV result).

Time of day and 1PPS
--------------------

``pps_o`` rises in the tick after the update in which the tick count wraps at
``TPS`` and stays 1 for ``PPS_WIDTH`` ticks (a wrap during a pulse restarts
it). ``pps_fine_o`` shows ``15 - floor(16 * r)`` in the rising tick, with r
the corrected time past the second just after the wrap, or 0 when ``r >= 1``.

The time of day is updated at the end of every tick by the increment in
effect during that tick. An output word loaded in a port load tick (the tick in
which ``syn_out_load_o`` is 1), together with the slew rate of a slew that
starts there, is first added in the update at the end of the next tick. The
update at the end of the port load tick still adds the previous increment.
The design specification gives the counter, the phase step and the slew.

APB4
----

The slave has no wait states: in an access phase ``pready_o`` is 1 unless the
internal reset is asserted. ``pslverr_o`` is 1 in the access phase of a
refused transfer, which has no effect. A transfer is refused when its address
is unmapped or not a multiple of 4, when it writes a staging register or
``CMD.COMMIT`` while ``STATUS.PENDING`` is 1, and when it writes ``SLEW_RATE``
with a magnitude above ``SLEW_MAX``. A write updates only the byte lanes whose
``pstrb_i`` bit is 1, and a command bit acts only if its byte lane is strobed.
Writes to read-only registers are ignored without error. ``prdata_o`` is 0
except in the access phase of a read that is not refused. Reads have no side
effect except ``TOD_TICKS``, which snapshots ``TOD_SEC``. A write takes effect
at the end of its access phase.

Register map
------------

Access types: RW read-write, RO read-only, WO write-only (reads 0), W1C write
one to clear, ST staged (RW, loads into its shadow at apply, refused while a
commit is pending).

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
     - 0x4B464C01
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0x0
     - [0] ENABLE, [1] AUTO_HOLD, [2] AUTO_SWEEP
   * - 0x008
     - CMD
     - WO
     - 0x0
     - [0] COMMIT, [1] GO, [2] HOLD, [3] SWEEP, [4] STOP, [8] TOD_STEP,
       [9] SLEW_START, [10] SLEW_STOP
   * - 0x00C
     - STATUS
     - RO
     - 0x0
     - [0] PENDING, [1] ARMED, [2] RUNNING, [5:3] MODE (0 IDLE, 1 ACQUIRE,
       2 LOCKED, 3 HOLDOVER, 4 SWEEP), [7:6] STEP, [8] Y_SAT, [9] I_SAT,
       [10] D_SAT, [11] AC_SAT, [12] AL_SAT, [13] LZ_SAT, [14] WORD_SAT,
       [15] SLEW_ACTIVE
   * - 0x010
     - IRQ_RAW
     - W1C
     - 0x0
     - [0] LOCK, [1] UNLOCK, [2] ADC_FAULT, [3] HOLDOVER, [4] CFG_ERR,
       [5] SEQ_FAULT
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
     - FAULTS
     - RO
     - 0x0
     - [15:0] missing conversions, [31:16] late words, both saturating
   * - 0x040
     - T_GUARD
     - ST
     - 0x0001000
     - [27:4] ticks, [3:0] sixteenths (256.0)
   * - 0x044
     - T_PUMP
     - ST
     - 0x0008000
     - as T_GUARD (2048.0)
   * - 0x048
     - T_DARK
     - ST
     - 0x0020000
     - as T_GUARD (8192.0)
   * - 0x04C
     - T_DETECT
     - ST
     - 0x0004000
     - as T_GUARD (1024.0)
   * - 0x050
     - T_DEAD
     - ST
     - 0x0003000
     - as T_GUARD (768.0)
   * - 0x054
     - GUARD_CFG
     - ST
     - 0x00640040
     - [15:0] SETTLE (64), [31:16] DARK_LEAD (100)
   * - 0x058
     - ADC_CONV
     - ST
     - 0x009600AA
     - [9:0] CONV_INTERVAL (170), [25:16] CONV_TIMEOUT (150)
   * - 0x05C
     - ADC_SPI
     - ST
     - 0x00000302
     - [2:0] SCK_HALF (2), [11:8] CAPTURE_DELAY (3)
   * - 0x060
     - DET_WIN
     - ST
     - 0x000A0005
     - [9:0] N_DET (5), [25:16] DET_DELAY (10)
   * - 0x064
     - LAS_WIN
     - ST
     - 0x00640008
     - [9:0] N_LAS (8), [25:16] LAS_DELAY (100)
   * - 0x068
     - LAS_MOD
     - ST
     - 0x00000002
     - [7:0] MOD_HALF, [15:8] MOD_LAG, [23:16] MOD_BLANK
   * - 0x06C
     - LAS_DAC
     - ST
     - 0x01008000
     - [15:0] BIAS, [31:16] DEPTH
   * - 0x070
     - LAS_GAIN
     - ST
     - 0x12000000
     - [23:0] mantissa, [29:24] shift, [31] POL
   * - 0x074
     - LIA_CFG
     - ST
     - 0x00000101
     - [6:0] P, [14:8] P_LAS, [16] CLK_POL
   * - 0x078
     - NOMINAL_LO
     - ST
     - 0x0
     - nominal word [31:0]
   * - 0x07C
     - NOMINAL_HI
     - ST
     - 0x0
     - [15:0] nominal word [47:32]
   * - 0x080
     - DELTA
     - ST
     - 0x0
     - detuning Δ, unsigned, LSB 2^-52
   * - 0x084
     - KP
     - ST
     - 0x12000000
     - [23:0] mantissa, [29:24] shift
   * - 0x088
     - KI
     - ST
     - 0x12000000
     - as KP
   * - 0x08C
     - KD
     - ST
     - 0x12000000
     - as KP
   * - 0x090
     - LOCK_THR
     - ST
     - 0x0
     - lock threshold on ``|e|``
   * - 0x094
     - UNLOCK_THR
     - ST
     - 0xFFFFFFFF
     - unlock threshold on ``|e|``
   * - 0x098
     - COUNTS
     - ST
     - 0x00040404
     - [7:0] LOCK_CNT, [15:8] UNLOCK_CNT, [23:16] FAULT_CNT
   * - 0x09C
     - SWEEP_STEP
     - ST
     - 0x0
     - sweep step s, unsigned, LSB 2^-52
   * - 0x0A0
     - SWEEP_CFG
     - ST
     - 0x00000101
     - [7:0] SPAN, [15:8] DWELL
   * - 0x0A4
     - SWEEP_MIN
     - ST
     - 0x0
     - minimum best level, signed
   * - 0x100
     - Y_LO
     - RO
     - 0x0
     - y [31:0]
   * - 0x104
     - Y_HI
     - RO
     - 0x0
     - y [32] sign-extended
   * - 0x108
     - I_LO
     - RO
     - 0x0
     - i [31:0]
   * - 0x10C
     - I_HI
     - RO
     - 0x0
     - i [32] sign-extended
   * - 0x110
     - D_LO
     - RO
     - 0x0
     - d [31:0]
   * - 0x114
     - D_HI
     - RO
     - 0x0
     - d [47:32] sign-extended
   * - 0x118
     - ERR_LO
     - RO
     - 0x0
     - last e [31:0]; in SWEEP, the level of the last valid pattern
   * - 0x11C
     - ERR_HI
     - RO
     - 0x0
     - last e [35:32] sign-extended
   * - 0x120
     - LAS_INT
     - RO
     - 0x0
     - z sign-extended
   * - 0x124
     - LAS_WORD
     - RO
     - 0x8000
     - current MID word
   * - 0x180
     - TOD_TICKS
     - RO
     - 0x0
     - ticks; the read snapshots TOD_SEC
   * - 0x184
     - TOD_SEC
     - RW
     - 0x0
     - read: snapshot; write: loads the seconds count
   * - 0x188
     - TPS
     - RW
     - 0x1954FC40
     - ticks per second (425,000,000)
   * - 0x18C
     - PPS_WIDTH
     - RW
     - 0x02887FA0
     - pulse width in ticks (42,500,000)
   * - 0x190
     - STEP_TICKS
     - RW
     - 0x0
     - phase step, whole ticks, signed
   * - 0x194
     - STEP_FINE
     - RW
     - 0x0
     - [3:0] phase step sixteenths, added to STEP_TICKS
   * - 0x198
     - SLEW_RATE
     - RW
     - 0x0
     - slew rate, signed, LSB 2^-52 of a tick per tick
   * - 0x19C
     - SLEW_TICKS
     - RW
     - 0x0
     - slew length in ticks

The saturation bits of STATUS show whether the last write of that quantity was
clamped (Y_SAT, I_SAT also when the value sits at a limit). WORD_SAT is set when
either clamp of the interrogation word ``sat_u48(sat_u48(nominal + y) + x)``
acts.

Commit rules
------------

CHECK refuses a commit unless every rule holds on the staging values. G, P,
K, E and X are the tick fields of T_GUARD, T_PUMP, T_DARK, T_DETECT and
T_DEAD, and CI is CONV_INTERVAL.

.. list-table::
   :header-rows: 1

   * - rule
     - condition
   * - C0
     - every duration is at least 2.0 ticks
   * - C1
     - ``G >= LOAD_OFFSET + SETTLE`` and ``SETTLE >= 1``, so the port load
       tick lies inside GUARD
   * - C2
     - ``G >= DARK_LEAD + 2`` and ``DARK_LEAD >= 1``
   * - C3
     - ``X >= 2 * CI + ALU_CHAIN`` (``DEAD_MIN``)
   * - C4
     - ``1 <= N_DET <= 1000``, ``DET_DELAY >= 1`` and
       ``E >= DET_DELAY + (N_DET - 1) * CI + 1``
   * - C5
     - ``N_LAS <= 1000``; when ``N_LAS > 0``: ``LAS_DELAY >= 1`` and
       ``P >= LAS_DELAY + (N_LAS - 1) * CI + 1``
   * - C6
     - when ``N_LAS > 0``: ``DARK_LEAD + LAS_DELAY >= CI``
   * - C7
     - when ``N_LAS > 0``: ``P - LAS_DELAY - (N_LAS - 1) * CI + K + DET_DELAY
       >= CI``; when ``N_LAS = 0``: ``DARK_LEAD + P + K + DET_DELAY >= CI``
   * - C8
     - ``CI >= CONV_TIMEOUT + 1``
   * - C9
     - ``CI >= 36 * SCK_HALF + CAPTURE_DELAY + 7`` (the readout time plus
       three ticks, so that the converter's accepted conversion times below
       are never an empty range), ``SCK_HALF >= 1``,
       ``2 <= CAPTURE_DELAY <= 2 * SCK_HALF + 1``
   * - C10
     - ``MOD_HALF >= 1``, ``MOD_BLANK < MOD_HALF``
   * - C11
     - every gain shift (KP, KI, KD, LAS_GAIN) is at least 18
   * - C12
     - ``1 <= P <= 64``, ``1 <= P_LAS <= 64``
   * - C13
     - LOCK_CNT, UNLOCK_CNT, FAULT_CNT, SPAN and DWELL are at least 1

A conversion always lies at least CI ticks from the one before it, across
phases and cycles: C6 and C7 cover the pump, and C2 with C3 cover the gap from
the last detection sample to the next dark sample.

The bounds on single fields are checked in the tick after the access phase of
the COMMIT write, without running CHECK. They are C0, C10 to C13,
``SETTLE >= 1``, ``DARK_LEAD >= 1``, the bounds of N_DET, DET_DELAY, N_LAS
and LAS_DELAY in C4 and C5, ``SCK_HALF >= 1`` and ``CAPTURE_DELAY >= 2``. A
commit that fails one of them is refused in that tick, and PENDING clears at
its end. A commit that fails one of the other conditions is refused when
CHECK completes, which is when PENDING clears.

Constants
---------

.. list-table::
   :header-rows: 1

   * - constant
     - value
   * - ``LOAD_OFFSET``
     - 160 ticks
   * - ``ALU_CHAIN``
     - 320 ticks
   * - ``DEAD_MIN``
     - ``2 * CONV_INTERVAL + 320`` ticks
   * - ``CNV_HIGH``
     - 4 ticks
   * - ``SLEW_MAX``
     - 2^28 (about 6e-8)
   * - ALU routine latencies
     - in the table below

Routine latencies
-----------------

Latency is counted from the tick in which the ALU grants a request to the tick
of the routine's last write, in which ``done`` is asserted. Every routine has a
fixed latency whatever its flags. The first operand read is in the tick after
the grant.

.. list-table::
   :header-rows: 1

   * - routine
     - latency (ticks)
   * - WORD
     - 17
   * - CLK_WIN
     - 15
   * - LAS_WIN
     - 8
   * - SERVO
     - 75
   * - DRIFT
     - 13
   * - SWEEP
     - 31
   * - LAS_SRV
     - 30
   * - CHECK
     - 124

The longest chain after the last detection record (CHECK already granted,
then CLK_WIN, SERVO, DRIFT and LAS_SRV, one grant tick each) is 262 ticks,
under ``ALU_CHAIN``. CHECK followed by WORD with two ticks of arbitration is
143 ticks, under ``LOAD_OFFSET``.

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - COMMIT while a commit is pending
     - PSLVERR, no effect
   * - staging write while a commit is pending
     - PSLVERR, no effect
   * - CHECK completes in the last tick of a pattern
     - ARMED is set at its end, so the apply waits for the next pattern's last
       tick
   * - CHECK completes before the last tick of a pattern
     - apply in that last tick
   * - staging write in the last tick of a pattern, no commit pending
     - staging changes, shadows do not
   * - ``CTRL.ENABLE`` cleared
     - the sequencer stops after the DEAD of the cycle in whose last tick
       ENABLE reads 0
   * - two ALU requests in one tick
     - the higher-priority port is granted; the other waits, its valid held
   * - two mode commands at one boundary
     - the highest-priority command that applies to the current mode wins
       (STOP, HOLD, SWEEP, GO), and the others are dropped
   * - a mode command written in the last tick of a pattern
     - it takes effect at the end of the next pattern
   * - a mode command that does not apply to the current mode
     - dropped; SWEEP while in SWEEP restarts the search from candidate 0
   * - a mode command and loss of lock or sweep end at one boundary
     - the command wins
   * - IRQ_RAW write-one-to-clear in the tick a source fires
     - the bit stays 1
   * - TOD_STEP and a wrap in one update
     - both apply; a wrap in the step's update emits no 1PPS
   * - TOD_SEC write and a wrap in one update
     - the strobed lanes of the seconds count take the written value, and the
       others keep the wrap
   * - SLEW_START while a slew runs
     - the slew restarts at the next ``load`` with the new rate and length
   * - TPS written below the current tick count
     - the count wraps at every update, with a 1PPS each time, until it is
       below TPS again
   * - read of TOD_TICKS
     - returns the ticks of the access tick and snapshots the seconds of that
       tick for the next TOD_SEC read
