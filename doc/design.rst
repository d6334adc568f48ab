Khojak-FLL design specification
================================

Khojak-FLL interrogates the atoms of a pulsed CPT Ramsey clock and steers the
local oscillator's synthesizer onto the atomic line. Every Ramsey cycle it gates
the light through pump, dark time and detection, reads the photodetector ADC and
demodulates a four-cycle detuning pattern. Once per lock-in period it updates a
frequency servo, and in the guard slot of every cycle it writes two 48-bit
synthesizer words. A time-of-day counter runs on the corrected period and emits
a 1PPS edge placed to a sixteenth of a tick. Software sees the block through
32-bit APB4 registers, which are specified with every port in the Khojak-FLL
interface specification.

The block has one clock, ``clk_i`` (425 MHz, one tick is 2.353 ns, one fine
step is a sixteenth of a tick) and one asynchronous active-low reset,
``rst_ni``. The reset is asserted asynchronously inside the block and released
two ticks after ``rst_ni`` rises. There is one clock domain, so a reset always
returns the whole block to its reset state. There are no RAMs.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - function
     - arithmetic of its own
   * - ``kfl_seq``
     - Ramsey phase machine, edges to 1/16 tick, step index, guard-slot events,
       apply pulse
     - tick countdown, 4-bit fine carry
   * - ``kfl_acq``
     - ADC master, conversion schedule, dark sample, window integration,
       missing-conversion detection
     - one 30-bit accumulator
   * - ``kfl_lia``
     - clock and laser lock-in channels, laser modulation, laser DAC word
     - none
   * - ``kfl_alu``
     - microcoded routines on one 18x24 multiplier and one 48-bit adder
     - the shared datapath
   * - ``kfl_srv``
     - servo state, modes, lock detector, holdover, reacquisition sweep
     - none
   * - ``kfl_syn``
     - next-word registers and the guard-slot load of both synthesizer ports
     - none
   * - ``kfl_tod``
     - 64-bit time of day, 1PPS with fine code, phase step, slew
     - per-tick 52-bit fraction add, tick incrementer
   * - ``kfl_reg``
     - APB4 slave, staging and shadow registers, commit, status, interrupts
     - constant range checks only

``kfl_top`` connects the units by name. ``kfl_sync`` (two-flop synchronizer),
``kfl_rst_sync`` (reset synchronizer) and ``kfl_mul`` (the multiplier) are
wrappers. ``kfl_arb`` is the fixed-priority request arbiter that the ALU
shares with the DDMTD block. It takes the request struct as a type parameter
and gives ready to the lowest-numbered valid port while its enable is high. ``kfl_pkg`` holds the configuration struct ``kfl_cfg_t``, the request,
response and record structs, the register-bus structs and the operand address
enum. Every unit takes ``parameter kfl_cfg_t CFG`` and its request and response
struct types as type parameters.

The Ramsey cycle
----------------

A cycle is five phases in fixed order. Each duration is programmed in 24.4
format, a 24-bit tick count and a 4-bit count of sixteenths.

.. list-table::
   :header-rows: 1

   * - phase
     - ``light_o``
     - activity
   * - GUARD
     - 0
     - WORD runs, both synthesizer words load at ``LOAD_OFFSET``, the
       synthesizer settles, the dark sample is converted ``DARK_LEAD`` ticks
       before the pump
   * - PUMP
     - 1
     - laser dither runs, laser-window samples are taken
   * - DARK
     - 0
     - Ramsey free evolution for T
   * - DETECT
     - 1
     - detection-window samples are taken
   * - DEAD
     - 0
     - the last conversion is read out, lock-in and servo routines run

The sequencer keeps the position of the current phase edge in sixteenths. A
phase that starts in tick ``t`` with fine code ``f`` and has duration ``d``
(in sixteenths) lasts ``n = floor((f + d) / 16)`` ticks, and the next phase
starts in tick ``t + n`` with fine code ``(f + d) mod 16``. No rounding is ever
made, so the edge times never accumulate an error. The first cycle after enable
starts with fine code 0. ``light_o`` is 1 exactly in the ticks of PUMP and
DETECT, and ``light_fine_o`` takes the fine code of the new phase in the first
tick of each phase and holds it. The external DTC delays each ``light_o`` edge
by ``light_fine_o`` sixteenths. Every duration is at least 2.0 ticks, so every
phase lasts at least two ticks and edges never reorder.

Cycles are numbered by a step index 0 to 3 with detuning weights +1, -1, -1,
+1. Four cycles make a pattern. The step index is 0 in the first cycle after
enable and after every apply.

Guard-slot events
~~~~~~~~~~~~~~~~~

The first tick of GUARD is the cycle boundary ``b``. With ``nG`` the length of
this GUARD in ticks:

* ``cycle_start`` is asserted in tick ``b``, and ``kfl_syn`` requests WORD in
  the same tick.
* ``load`` is asserted in tick ``b + LOAD_OFFSET - 1``, so that both
  synthesizer ports and the laser DAC show their new words in tick
  ``b + LOAD_OFFSET`` (the port load tick). The time-of-day increment changes
  at the end of the port load tick.
* ``dark_cnv`` is asserted in tick ``b + nG - DARK_LEAD - 1``, so that the dark
  sample instant is tick ``b + nG - DARK_LEAD``, ``DARK_LEAD`` ticks before the
  first PUMP tick.
* ``pump_start``, ``dark_start``, ``detect_start`` and ``dead_start`` are
  asserted in the first tick of their phase.
* The last tick of DEAD in step 3 is the last tick of the pattern
  (``pattern_last``). Shadow registers load, modes change and pattern-level
  clears take effect at the end of that tick.

With the sequencer stopped there are no pattern boundaries: apply and mode
commands then take effect at the end of the tick after they are requested.
A mode command still held, or a commit still armed, when the sequencer stops
takes effect at the end of the first tick after that cycle's DEAD.

Enable and disable
~~~~~~~~~~~~~~~~~~

Setting ``CTRL.ENABLE`` starts the sequencer. The first GUARD tick is the
second tick after the access phase of the write, with step 0 and fine code 0.
Clearing ``ENABLE`` stops the sequencer at the end of the current cycle (after
its DEAD). A stopped sequencer holds ``light_o`` at 0 and ``light_fine_o`` at
0. An incomplete pattern left by a stop is dropped.

Commit and apply
~~~~~~~~~~~~~~~~

Operating parameters are written to staging registers. Writing ``CMD.COMMIT``
sets ``STATUS.PENDING``, checks the bounds on single fields, and requests CHECK
on the ALU when they hold. While a commit is pending, a write to a staging
register or to ``CMD.COMMIT`` is refused with PSLVERR and has no effect. CHECK
evaluates the other commit rules of the interface specification on the staging
values.

* If a rule fails, PENDING clears, ``CFG_ERR`` is raised and the shadows keep
  their values.
* If every rule holds, ``STATUS.ARMED`` is set at the end of the tick in which
  CHECK completes. With the sequencer running, the apply pulse is asserted in
  the last tick of the first pattern whose last tick begins with ARMED set.
  With the sequencer stopped, apply is asserted in the tick after ARMED is set.
  Every shadow register loads from staging at the end of the apply tick, and
  PENDING and ARMED clear there.

The cycle that follows an apply tick runs entirely on the new values, with
step index 0. A staging write in the tick before a pattern boundary without a
pending commit changes only staging. Apply also clears both lock-in sums, both
pattern registers and both valid-pattern counts, so every lock-in period is
summed under one configuration.

Detector front end
------------------

``kfl_acq`` owns the ADC (protocol in the interface specification). It starts
one conversion at each scheduled tick and reads each result out while the next
conversion may already be running. A conversion whose end is not seen within
``CONV_TIMEOUT`` ticks of its start is missing. A missing conversion discards
its cycle: the cycle's records carry ``ok = 0``, ``ADC_FAULT`` is raised, and
the fault counter advances. A missing result is never added to any sum.

Each cycle has these conversions, all counted from coarse ticks so that the
number of samples never depends on the fine codes:

* the dark sample D at ``dark_cnv``;
* ``N_LAS`` laser-window samples at ``p0 + LAS_DELAY + j * CONV_INTERVAL``,
  ``j = 0 .. N_LAS-1``, where ``p0`` is the first PUMP tick;
* ``N_DET`` detection samples at ``q0 + DET_DELAY + j * CONV_INTERVAL``, where
  ``q0`` is the first DETECT tick.

The detection sum W is the plain sum of the ``N_DET`` codes (28 bits, never
wraps: 1,000 codes of 2^18 - 1 fit). The laser sum L is the sum of the laser
samples times their demodulation weights (signed, 30 bits).

Laser demodulation weights
~~~~~~~~~~~~~~~~~~~~~~~~~~

The laser current carries a square-wave dither (see the laser channel). Sample
``j`` of the laser window has the lagged index ``k = j - MOD_LAG``. Its weight
is 0 when ``k < 0``. Otherwise, with group ``g = floor(k / MOD_HALF)`` and
position ``r = k mod MOD_HALF``, its sign is +1 for even ``g`` and -1 for odd
``g``. The weight is 0 when ``r < MOD_BLANK``, and 0 for every sample of a
group pair (groups ``2m`` and ``2m+1``) that does not fit wholly in the window,
that is when ``N_LAS - MOD_LAG < 2 * MOD_HALF * (m + 1)``. The + and - weights
therefore always balance, the signed weight sum is 0, and the laser sum needs
no dark correction. The hardware derives the weights with counters, never with
a divider.

Each window ends with one record to ``kfl_lia`` (``kfl_win_rec_t``) carrying
the window kind, ``ok``, the step index, the sum and the dark sample. The laser
record is sent after the last laser conversion has been read out (none when
``N_LAS = 0``), and the detection record after the last detection conversion.
Every running cycle sends exactly one detection record.

Lock-in channels
----------------

Clock channel
~~~~~~~~~~~~~

For each detection record ``kfl_lia`` runs CLK_WIN. Outside SWEEP the cycle
value is ``C = W``: the pattern weights sum to zero, so a constant or linearly
drifting dark level cancels within the pattern, and subtracting ``N_DET * D``
would only add the dark sample's noise ``N_DET`` times. In SWEEP the weights are
all +1 and the value is the dark-corrected level ``C = W - N_DET * D``. The
per-pattern register becomes ``R_c = w * C`` at step 0 and ``R_c + w * C`` at
steps 1 to 3 (36 bits, saturating).

A pattern is valid when all four cycles produced a detection record with
``ok = 1`` (and, with ``N_LAS > 0``, a laser record with ``ok = 1``), and no
cycle of it was discarded by a late WORD. At step 3 of a valid pattern CLK_WIN
also adds ``R_c`` into the 36-bit saturating lock-in sum ``A_c`` and the
valid-pattern count advances. When the count reaches ``P`` (``LIA_CFG.P``,
1 to 64, so 4 to 256 windows), ``kfl_lia`` sends ``kfl_srv`` a pattern record
with ``period = 1`` and ``value = A_c``, and clears ``A_c`` and the count. In
SWEEP, P is taken as 1. Every pattern, valid or not, ends with exactly one
pattern record (``valid`` tells which), sent after step 3's record has been
processed. A pattern that is invalid is dropped whole: nothing of it enters
``A_c``.

Laser channel
~~~~~~~~~~~~~

The laser DAC word is ``bias + (z >>> 8)`` plus the dither, where ``z`` is the
24-bit laser integrator. ``LAS_SRV`` precomputes three words, each clamped to
0 .. 65535: ``MID = bias + floor(z / 256)``, ``HI = MID + depth`` and
``LO = MID - depth`` (both from the clamped MID). ``laser_dac_word_o`` shows
HI from the tick after the first PUMP tick, alternates between LO and HI in
the tick after the start of every ``MOD_HALF``-th conversion slot of the pump
(slots at ``p0 + LAS_DELAY + j * CONV_INTERVAL`` counted through the whole
pump, whether sampled or not; the toggle follows slot ``j`` when
``(j + 1) mod MOD_HALF = 0``), and returns to MID in the tick after the first
DARK tick. A toggle that falls in the tick of the HI load (``LAS_DELAY`` 0
with ``MOD_HALF`` 1, allowed only with ``N_LAS`` 0) is not made.
New words from LAS_SRV wait in next registers and take effect in the
port load tick of the guard slot, where the DAC takes MID in every cycle.
``laser_dac_load_o`` is asserted in every tick in which ``laser_dac_word_o``
takes a value. Apply runs LAS_SRV once with the cleared ``A_l``, so new bias
and depth values reach the words without waiting for a lock-in period.

For each laser record LAS_WIN adds ``L`` into the per-pattern register ``R_l``
(``R_l = L`` at step 0). At step 3 of a valid pattern ``R_l`` is added into the
36-bit saturating ``A_l``. Every ``P_LAS`` valid patterns LAS_SRV runs:
``z = sat24(z + s * floor(floor(A_l * K_las / 2^18) / 2^(k_las - 18)))`` with
``s = -1`` when ``LAS_GAIN.POL`` is set, then the three words; ``A_l`` and its
count clear at the end of LAS_SRV.

Servo
-----

All servo quantities are two's complement integers.

.. list-table::
   :header-rows: 1

   * - name
     - width
     - LSB
     - range
   * - error e
     - 36
     - ADC code
     - -2^35 .. 2^35-1
   * - frequency state y, integrator i
     - 33
     - 2^-52 (fractional frequency)
     - -2^32 .. 2^32-1
   * - drift integrator d
     - 48
     - 2^-68 per pattern
     - -2^47 .. 2^47-1
   * - proportional term P, terms I and G
     - 48
     - as y, y, d
     - never clamped (at most 2^41 in magnitude)
   * - drift residue r
     - 16
     - 2^-68
     - 0 .. 65535

Each gain is a 24-bit unsigned mantissa K and a 6-bit shift k, 18 <= k <= 63.
The product of a term is ``T(K, k) = floor(floor(e * K / 2^18) / 2^(k - 18))``,
which equals ``floor(e * K / 2^k)``.

SERVO runs for each pattern record with ``period = 1`` in ACQUIRE and LOCKED:

1. ``e = sat36(pol ? -value : value)``, where pol is ``LIA_CFG.CLK_POL``.
2. ``P = T(Kp, kp)``, ``I = T(Ki, ki)``, ``G = T(Kd, kd)``.
3. lock test ``|e| <= LOCK_THR`` and unlock test ``|e| > UNLOCK_THR``.
4. The update integrates when ``|e| <= UNLOCK_THR`` and not (y = 2^32-1 and
   I > 0) and not (y = -2^32 and I < 0), using y from before this update. When
   it integrates, ``i = sat33(i + I)`` and ``d = sat48(d + G)``. Otherwise both
   keep their values.
5. ``y = sat33(i + P)``. P is kept until the next SERVO.

DRIFT runs once for every pattern record, valid or not, in ACQUIRE, LOCKED,
HOLDOVER and SWEEP, after SERVO or SWEEP where both fall on one record:

1. ``s = r + d[15:0]``, ``r = s mod 2^16``, carry ``c = floor(s / 2^16)``.
2. ``i = sat33(i + floor(d / 2^16) + c)``.
3. ``y = sat33(i + P)``.

The drift is therefore a rate per pattern in every mode.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - mode
     - what runs
   * - IDLE
     - nothing; y holds. Reset state.
   * - ACQUIRE
     - SERVO, DRIFT, lock detector
   * - LOCKED
     - SERVO, DRIFT, lock and loss-of-lock detector, last-good copies
   * - HOLDOVER
     - DRIFT only; errors are not used
   * - SWEEP
     - SWEEP for each valid pattern, DRIFT; lock detector held

Every mode change takes effect at the end of the last tick of a pattern. Every
change except a loss of lock and the end of a successful sweep folds the
proportional term into the integrator (``i = y``, which equals
``sat33(i + P)``) and sets P to 0, so y does not step and no stale P reaches
the first DRIFT of the new mode. Mode
commands (``CMD.GO``, ``CMD.HOLD``, ``CMD.SWEEP``, ``CMD.STOP``) are held until
then. GO enters ACQUIRE from IDLE or HOLDOVER. HOLD enters HOLDOVER from
ACQUIRE, LOCKED or SWEEP. SWEEP enters SWEEP from any mode but IDLE. STOP
enters IDLE from any mode. A command that does not apply to the current mode is
ignored. When two commands are pending at one boundary, STOP wins over HOLD,
HOLD over SWEEP and SWEEP over GO.

Lock detector. In ACQUIRE a counter counts consecutive SERVO updates that pass
the lock test and clears on one that fails. When it reaches ``LOCK_CNT`` the
mode becomes LOCKED and ``LOCK`` is raised. In LOCKED a second counter counts
consecutive updates that fail the unlock test. When it reaches ``UNLOCK_CNT``,
loss of lock takes effect at the end of that pattern: ``UNLOCK`` is raised, i
and d are restored from the last-good registers (which discards the DRIFT of
that pattern with them), P is set to 0 and y to i. The next mode is HOLDOVER
when ``CTRL.AUTO_HOLD`` is set, else SWEEP when ``CTRL.AUTO_SWEEP`` is set,
else ACQUIRE. Every LOCKED update that passes the lock test copies i and d
into the last-good registers as SERVO leaves them, before that pattern's
DRIFT, and entry to LOCKED copies them after the fold, so a loss of lock never
restores a value older than the current lock. Both counters clear
on every mode change. A mode command that takes effect at the same boundary
wins, and then there is no restore and no ``UNLOCK``.

The detector sees only e, so a step of the line or of the oscillator is taken
for a loss of lock only when ``|e| > UNLOCK_THR`` in ``UNLOCK_CNT``
consecutive updates. These updates do not integrate, so until then y follows
the step by the proportional term alone, and the first update with
``|e| <= UNLOCK_THR`` clears the count and lets i follow the step. A step past
two fringe half-widths, where the error has its unstable zero, is then
followed onto the neighbouring fringe, and the servo stays LOCKED there. A
step of three half-widths therefore loses lock only when each of the first
``UNLOCK_CNT`` updates after it finds ``|e| > UNLOCK_THR``, the later ones
with the step reduced only by the proportional term of the update before. The
loop test ``sweep_step`` (``make test``) requires the loss, a sweep and
relock on the central fringe after such a step with ``UNLOCK_CNT`` 2,
``UNLOCK_THR`` at the error of a quarter half-width and a proportional gain
of 0.3 (Kp times the error slope at the lock point).

Holdover. Entry raises ``HOLDOVER`` and folds the proportional term into the
integrator, so y does not step. From then on only DRIFT runs, which gives ``y = i``. Holdover is
also entered automatically, with ``CTRL.AUTO_HOLD`` set, after ``FAULT_CNT``
consecutive invalid patterns in ACQUIRE or LOCKED. A count that has reached
``FAULT_CNT`` is kept until a valid pattern or a mode change, and
``AUTO_HOLD`` is judged at each boundary (with the sequencer stopped, in every
tick). GO leaves HOLDOVER for ACQUIRE with i and d as they are.

Reacquisition sweep. The sweep searches with the interrogation frequency only.
The sweep offset o is a register of its own that WORD adds to the
interrogation word in place of the detuning; y stays on the output word and
keeps its drift. On entry the proportional term is folded into i, or, when the entry
follows loss of lock, i, d and y come from the last-good restore. Candidate offsets are taken in the order
0, +s, -s, +2s, -2s, ... , +span*s, -span*s (``SWEEP_STEP`` = s,
``SWEEP_CFG.SPAN``). Each candidate is held for ``SWEEP_CFG.DWELL`` valid
patterns, so dropped patterns are repeated at the same offset, and the levels
of its valid patterns are summed (36 bits, saturating). The candidate with the
largest sum wins; on equal sums the earlier candidate stays. An apply during
SWEEP does not restart the search. Each later magnitude is the one before
plus the new ``SWEEP_STEP``, each dwell, the present one included, ends at
the first valid pattern that brings its count to at least the new ``DWELL``,
and the sweep ends after the first candidate whose place in the order,
counted from 0, is at least twice the new ``SPAN``. After the last
candidate, when the best sum is at least ``SWEEP_MIN``, ``i = sat33(i + o_best)``,
``y = i``, o returns to 0, and the mode becomes ACQUIRE. Otherwise the sweep
restarts from candidate 0 and ``UNLOCK`` is raised again. Entry to SWEEP and to
ACQUIRE clears both lock-in sums (``A_c`` and ``A_l``), both pattern
registers, both valid-pattern counts and the lock counters, and starts at
step 0.

The sweep works because the central fringe is the brightest one under the CPT
envelope. The level at the +/-Δ operating point cannot tell the central fringe
from a side fringe, so the lock detector never uses it.

Synthesizer words
-----------------

WORD runs at every cycle boundary and computes:

* interrogation word ``sat_u48(sat_u48(nominal + y) + x)``, where x is ``w * Δ``
  outside SWEEP and the sweep offset o in SWEEP;
* output correction word ``y``, as a 48-bit two's complement value, so it never
  carries Δ;
* the slew word ``y``, to which the time-of-day path adds the slew rate
  (section Time of day).

The word LSB is the y LSB, 2^-52 of the carrier frequency. ``sat_u48`` clamps
to 0 .. 2^48-1. Both ports load together in the port load tick with one-tick
strobes. WORD is on time when its ``done`` came before the tick of the ``load``
event. A WORD still requested or running at the next cycle boundary (its ``done``
not seen by that tick) is not requested again in that cycle, whose load is
then late as well. When a WORD is
late, neither port loads,
the cycle is discarded (its pattern becomes invalid) and ``SEQ_FAULT`` is
raised. This cannot happen in a configuration that passed CHECK, and an
assertion says so.

Time of day
-----------

``kfl_tod`` keeps ``{sec[31:0], ticks[31:0]}`` and a 52-bit fraction of a tick
below them. Every tick the fraction adds the increment ``inc`` (sign-extended,
LSB 2^-52 of a tick) and ``ticks`` advances by 1 plus the fraction's carry or
borrow (so by 0, 1 or 2). Corrected time thus advances by exactly ``1 + y``
nominal ticks per tick. When ``ticks`` reaches ``TPS`` it wraps by subtracting
``TPS`` and ``sec`` increments. ``inc`` takes the output word's y at every
``load`` event, or ``y + s`` while a slew runs.

1PPS. Let ``r`` be the amount by which the corrected time passed the second in
the update that wrapped (``r = ticks + frac / 2^52`` just after the wrap). The
1PPS edge is placed one tick after the crossing: ``pps_o`` rises in the tick
after the wrapping update, for ``PPS_WIDTH`` ticks, and ``pps_fine_o`` is
``15 - floor(16 * r)`` when ``r < 1`` and 0 otherwise. The 1 + y divisor of the
crossing position is ignored, an error below 2^-20 tick.

Phase step. ``CMD.TOD_STEP`` adds ``STEP_TICKS + STEP_FINE / 16`` (ticks
signed, ``|step| < TPS / 2``) to the corrected time in one update, the one at
the end of the tick after the access phase of the CMD write, together with
that tick's normal advance and with the second carried or borrowed as needed. No 1PPS is emitted for a second boundary that a
step jumps over. A backward step across a boundary makes that boundary recur,
and it emits its 1PPS again.

Slew. ``CMD.SLEW_START`` arms a slew of rate ``SLEW_RATE`` (signed, LSB 2^-52,
``|s| <= SLEW_MAX``) for ``SLEW_TICKS`` ticks, both latched at the command. A
SLEW_START whose access phase is at least two ticks before a port load tick
starts at that load, and a later one at the next (a length of 0 starts no
slew, and a running slew then ends at that load). While the slew runs, ``inc``
becomes ``y + s`` at every ``load`` event. The sum is registered in every tick
from the y of the last SLEW_NEXT write and the latched rate, so it is ready in
the port load tick. The slew ends after ``SLEW_TICKS`` ticks or at
``CMD.SLEW_STOP``, where ``inc`` returns to y. The update at the end of the
tick after the access phase of SLEW_STOP is the last to add the slew rate.
SLEW_STOP also cancels an armed slew and wins over a SLEW_START in the same
write. The increment therefore changes only at a ``load`` event and at the end
of a slew, so mode changes, holdover included, never step the phase.

Shared arithmetic
-----------------

``kfl_alu`` runs one routine at a time to completion. Requests arbitrate in
``kfl_arb``, which is enabled while no routine runs, by fixed priority: WORD, CLK_WIN, LAS_WIN, the servo group (SERVO, DRIFT, SWEEP),
LAS_SRV, CHECK. Each request is a valid/ready handshake with a
``kfl_alu_req_t`` (routine and four flags). The ALU asserts ready in the tick
in which it grants, and ``done`` in the response of that port in the tick of
the routine's last write.

Micro-ops. Each micro-op computes
``dst = clamp(C + s * floor(X / 2^sh) + cin)`` where X is operand A, or the
product A x B of ``kfl_mul`` (A 18 bits, B 24 bits, signedness per operand),
s is +1 or -1, sh comes from the micro-op or from the gain shift minus 18, C is
a third operand, and terms may be zeroed by a request flag. The exact sum is
clamped to the micro-op's range (signed 24, 33, 36 or 48 bits, unsigned 16 or
48 bits) and flags (negative, zero, saturated, carry) are taken from the exact
sum. One micro-op is in flight at a time through the stages read, multiply
(skipped when there is no product), align, add, and clamp-and-write.

Register bus. Operands are read and results written over the register bus
(``kfl_rbus_req_t``, ``kfl_rbus_rsp_t``). The ALU drives three read addresses,
and the unit that owns each address returns its value on the matching lane,
sign- or zero-extended to 48 bits (zero on every lane it does not own, so the
top ORs the lanes). Gain operands return ``{shift, mantissa}`` packed as in
their register. A write broadcasts address, data and flags, and the owner
latches it, or ignores it when its own state says so. State therefore stays in
the unit that owns it.

Routines
~~~~~~~~

Each step is one micro-op. ``[F]`` marks a term kept only when request flag F
is set. ``lat`` is the latency from grant to ``done`` in ticks.

WORD (``kfl_syn``; Neg: w < 0 outside SWEEP):

1. ``T0 = sat_u48(NOMINAL + Y)``
2. ``INT_NEXT = sat_u48(T0 + (Neg ? -DETUNE : DETUNE))``; ``kfl_srv`` returns
   Δ (unsigned) outside SWEEP and the offset o (signed) in SWEEP.
3. ``OUT_NEXT = sat48(Y)``
4. ``SLEW_NEXT = sat48(Y)``

CLK_WIN (``kfl_lia``; Neg: w < 0; First: step 0; Close: step 3 of a valid
pattern; Aux: SWEEP):

1. ``T0 = WIN_SUM - [Aux](WIN_DARK x N_DET)``
2. ``RC = sat36([not First]RC + (Neg ? -T0 : T0))``
3. ``AC = sat36(AC + [Close]RC)``

LAS_WIN (``kfl_lia``; First, Close as above):

1. ``RL = sat36([not First]RL + WIN_SUM)``
2. ``AL = sat36(AL + [Close]RL)``

LAS_SRV (``kfl_lia``; Neg: ``LAS_GAIN.POL``):

1. ``T0 = floor(AL_LO x Kl / 2^18)`` (AL_LO unsigned)
2. ``T0 = T0 + AL_HI x Kl`` (AL_HI signed)
3. ``LZ = sat24(LZ + (Neg ? -1 : 1) * floor(T0 / 2^(kl - 18)))``
4. ``LDAC_MID = sat_u16(LAS_BIAS + floor(LZ / 2^8))``
5. ``LDAC_HI = sat_u16(LDAC_MID + LAS_DEPTH)``
6. ``LDAC_LO = sat_u16(LDAC_MID - LAS_DEPTH)``

SERVO (``kfl_srv``; Neg: ``CLK_POL``):

1. ``ERR = sat36(Neg ? -ERR : ERR)``
2. ``T0 = floor(ERR_LO x Kp / 2^18)``
3. ``T0 = T0 + ERR_HI x Kp``
4. ``PTERM = floor(T0 / 2^(kp - 18))``
5. ``T0 = floor(ERR_LO x Ki / 2^18)``
6. ``T0 = T0 + ERR_HI x Ki``
7. ``ITERM = floor(T0 / 2^(ki - 18))``
8. ``T0 = floor(ERR_LO x Kd / 2^18)``
9. ``T0 = T0 + ERR_HI x Kd``
10. ``GTERM = floor(T0 / 2^(kd - 18))``
11. ``LOCK_CMP = LOCK_THR - |ERR|`` (flags only; negative fails the lock test)
12. ``UNLOCK_CMP = UNLOCK_THR - |ERR|`` (flags only; negative fails the unlock
    test)
13. ``FINT = sat33(FINT + ITERM)`` (latched only when the update integrates)
14. ``DRIFT = sat48(DRIFT + GTERM)`` (latched only when the update integrates)
15. ``Y = sat33(FINT + PTERM)``

DRIFT (``kfl_srv``):

1. ``RESIDUE = RESIDUE + DRIFT_LO16`` (the owner keeps bits 15:0, the ALU keeps
   bit 16 as the carry of step 2)
2. ``FINT = sat33(FINT + floor(DRIFT / 2^16) + carry)``
3. ``Y = sat33(FINT + PTERM)``

SWEEP (``kfl_srv``; First: first pattern of a dwell; Close: last pattern of a
dwell; Aux: the next candidate's magnitude grows; Neg: the next candidate is
negative):

1. ``LEVEL = sat36([not First]LEVEL + ERR)``
2. ``BEST_CMP = LEVEL - BEST`` (flags only)
3. ``BEST = LEVEL`` (latched on Close when this is candidate 0 or the sum is
   larger; ``BEST_OFF`` copies the offset then)
4. ``MAG = sat33(MAG + [Aux]SWEEP_STEP)`` (latched on Close)
5. ``OFFSET = sat33(Neg ? -MAG : MAG)`` (latched on Close)
6. ``MIN_CMP = BEST - SWEEP_MIN`` (flags only)
7. ``FINT = sat33(FINT + BEST_OFF)`` (latched on the last candidate's Close
   when ``MIN_CMP`` is not negative)

CHECK (``kfl_reg``; Aux: ``N_LAS > 0``) evaluates each commit timing rule of
the interface specification as a difference written to ``CHK``, whose owner
records a failure for every negative result.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - clock
     - 425 MHz (2.353 ns), ASAP7 slow corner
   * - ``LOAD_OFFSET``
     - 160 ticks: the longest routine that can hold the ALU at a boundary
       (CHECK) plus WORD and arbitration
   * - ALU chain after the last detection record
     - under ``ALU_CHAIN`` = 320 ticks, including one lower-priority routine
   * - ``DEAD_MIN``
     - ``2 * CONV_INTERVAL + ALU_CHAIN`` ticks (660 at the default interval)
   * - multiplier stage
     - registered 18x24 product, about 1.7 ns
   * - add stage
     - operand select and 48-bit add; clamp and flags in the write stage
   * - area
     - under 15,000 µm² of standard cells, exactly one multiplier

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - response
   * - end of conversion not seen within ``CONV_TIMEOUT``
     - cycle discarded, pattern dropped from both lock-ins, ``ADC_FAULT``,
       fault counter
   * - ``FAULT_CNT`` consecutive invalid patterns with ``AUTO_HOLD``
     - HOLDOVER
   * - WORD late at ``load``
     - no load, cycle discarded, ``SEQ_FAULT``
   * - commit breaks a rule
     - refused, ``CFG_ERR``
   * - y, i, d, A_c, A_l, z or a synthesizer word at a limit
     - saturates, never wraps, status bit
   * - unmapped APB address
     - PSLVERR, no effect
