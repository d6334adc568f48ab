Khojak DDMTD design specification
=================================

The DDMTD block measures the phase between clocks of the same nominal
frequency with a digital dual mixer time difference detector, and runs two
servo loops that phase-lock a local oscillator to a recovered link clock with
a programmable phase setpoint. It is the first companion block of Khojak-FLL
and is used alone. It shares no state with the Khojak-FLL top level, only the
library units ``kfl_sync``, ``kfl_rst_sync``, ``kfl_mul`` and ``kfl_arb``. Ports,
registers and the outcome of every collision are given in the Khojak DDMTD
interface specification.

Principle
---------

Each input clock of frequency f (up to 156.25 MHz) is sampled by a helper
clock at f·N/(N+1), with N = 2^NEXP and NEXP from 10 to 16 (14 by default).
The sampled signal is a square wave at the beat frequency f/(N+1), whose
period is N helper cycles when the helper sits at its nominal offset. A delay
Δt of an input clock moves its beat edge by Δt·f·N helper cycles, so one
helper cycle of beat time, the tag unit, stands for T/N of input time (0.49 ps
at 125 MHz and N = 2^14). A free-running 20-bit helper-cycle counter stamps
each beat edge, and the difference of two channels' stamps modulo N is their
phase difference in tag units.

Channel 0 is REF, the clock to follow or to measure against. Channel 1 is FB,
the local oscillator fed back. Channels 2 and up (``CFG.NumCh`` is 2 to 4, 3
by default) are AUX and are measured against REF only. The HELPER loop steers
the helper clock's oscillator (``dac_h_word_o``) so that REF's beat edge sits
at the setpoint SP_H, and the MAIN loop steers the local oscillator
(``dac_m_word_o``) so that FB's beat edge sits at sp_m from REF's.

Clocks and resets
-----------------

The block has two clock domains that are asynchronous to each other.

.. list-table::
   :header-rows: 1

   * - domain
     - clock
     - timed at
     - holds
   * - helper
     - ``clk_dmtd_i``
     - 200 MHz
     - mixers, deglitchers, tag counter, loss-of-signal timers, the helper
       side of the crossings
   * - system
     - ``clk_i``
     - 425 MHz
     - APB registers, phase detector, servo, shared arithmetic, DAC outputs

Each domain has its own asynchronous active-low reset (``rst_dmtd_ni``,
``rst_ni``), synchronized inside its domain by ``kfl_rst_sync``. The input
clocks ``dd_clk_i`` are never used as clocks. Each enters a three-stage
``kfl_sync`` in the helper domain whose first flop is the mixer. Stamps cross
to the system domain through one four-phase handshake per channel, the
helper-domain settings cross the other way through one more, and the
loss-of-signal levels and the "helper domain ready" level cross through
``kfl_sync``. Nothing else crosses. The interface specification gives what a
reset of each domain alone does.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - domain
     - job
   * - ``kfl_dd_hctl``
     - helper
     - settings latch, tagging enable, 20-bit tag counter, ready level
   * - ``kfl_dd_tag``
     - helper
     - one per channel: mixer synchronizer, deglitcher, stamp and its flags,
       loss-of-signal timer
   * - ``kfl_dd_cdc``
     - both
     - four-phase handshake, one per channel for stamps and one for the
       settings bundle
   * - ``kfl_dd_pd``
     - system
     - stamp order, wrapped phase and period errors, pairing with REF, AUX
       block averages, watchdog, loss indications
   * - ``kfl_dd_srv``
     - system
     - HELPER and MAIN loops: modes, lock detectors, holdover, search,
       setpoint slew, DAC words
   * - ``kfl_dd_mac``
     - system
     - the one multiplier (``kfl_mul``) and the one 48-bit adder, one
       micro-sequenced update at a time
   * - ``kfl_dd_reg``
     - system
     - APB4 slave, settings, status, counters, interrupts
   * - ``kfl_dd_top``
     - both
     - connects the units by name

``kfl_dd_pkg`` holds the configuration struct ``kfl_dd_cfg_t``, the settings,
stamp, update, request and response structs, and the register-bus types.
Every unit takes ``parameter kfl_dd_cfg_t CFG`` and its struct types as type
parameters.

Helper-domain control
---------------------

``kfl_dd_hctl`` holds the helper-domain settings, the tag counter and the
level that tells the system domain that the helper domain is out of reset.
It latches the settings bundle ``kfl_dd_hset_t`` at every edge at which
``set_valid_i`` is 1, and ``set_o`` shows it from the next cycle on.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - reset
     - use
   * - ``run``
     - 1
     - 0
     - tagging enabled (``CTRL.TAG_EN``)
   * - ``ch_en``
     - 4
     - 0
     - channel enables, bit c for channel c
   * - ``nexp``
     - 5
     - 14
     - N = 2^nexp, taken as 10 below 10 and as 16 above 16
   * - ``glitch``
     - 8
     - 32
     - deglitch run length G, taken as 2 below 2
   * - ``los_beats``
     - 3
     - 4
     - LOS time in beat periods, taken as 2 below 2

``run_o[c]`` is 1 when a bundle has arrived since the helper-domain reset and
the latest bundle has ``run`` and ``ch_en[c]`` set. A tagger therefore never
runs on the reset values. The register block refuses setting changes while
tagging is enabled, so a bundle that changes ``nexp``, ``glitch`` or
``los_beats`` arrives only with ``run`` at 0, or together with the rise of
``run``. A bundle that arrives while a channel runs acts from its first
cycle in ``set_o`` and does not restart the channel.

``count_o`` is the 20-bit tag counter. It is 0 in reset and in the first
cycle after it, and it advances by one at every helper edge, modulo 2^20.
``up_o`` is 0 in reset and 1 from the first helper edge after it. The reset
clears it asynchronously, and it reaches the system domain through a
two-stage ``kfl_sync`` as ``helper_ready``, with the timing that the interface
specification gives for ``STATUS.HELPER_READY``.

Deglitcher and tag
------------------

One ``kfl_dd_tag`` serves each channel. The channel input ``clk_in_i`` enters
a ``kfl_sync`` of ``CFG.MixStages`` (3) stages in the helper domain, whose
first flop is the mixer. The deglitcher finds the rising beat edges in the
sampled sequence and stamps each with the tag counter.

Samples and tags
~~~~~~~~~~~~~~~~

x_k is ``clk_in_i`` as sampled by the mixer at helper edge k, and c_k is
``count_i`` as sampled at the same edge. The deglitcher handles x_k at edge
k + 3, with ``run_i`` and ``set_i`` as sampled at that edge. Because
``count_i`` advances by one every cycle, the tagger takes c_k as ``count_i``
at edge k + 3 minus 3, so the tag of a sample is the counter value at the
edge at which the mixer took it. A unit testbench must drive ``count_i`` in
the same way. G is the ``glitch`` setting and N is 2^``nexp``, both after the
range limits of the table above.

Deglitch window
~~~~~~~~~~~~~~~

Outside a window the deglitcher counts the run of consecutive zero samples,
up to 255.

* A window opens at a one whose zero run is at least G. That sample, x_j, is
  the first sample of the window, with index 0. Any other one outside a window
  sets the zero run to 0.
* While the window is open the deglitcher counts the zero samples z in it and
  the current run of ones r in it. The first sample counts as a run of one.
* The window closes at the first sample whose run of ones reaches G. Its stamp
  is ``(c_j + z) mod 2^20``, where z counts every zero of the window, all of
  which precede the closing run.
* A window that has not closed at its sample of index N/4 - 1 is abandoned
  there, with no stamp. A window therefore holds at most N/4 samples.
* After a close or an abandonment the zero run starts at 0 with the next
  sample. Samples inside a window never count towards it.

For a clean edge z is 0 and the stamp is the tag of the first one. A stamp s
therefore places the edge in the helper cycle that ends at sample s, and the
time it stands for is the middle of that cycle, s - 1/2 tag unit. Where ones
before the edge and zeros after it are equally likely, the stamp is unbiased
about that point. The half unit is common to every channel, so it cancels in
every phase and period the block computes.
A second window needs G zeros after the G ones that closed the first, so only
rising edges are stamped and stamps are at least 2G cycles apart. An input
held low for G cycles or more and released while the beat is high looks like
a rising edge, and is stamped at the release. Only a hold longer than the LOS
time gives that stamp the gap flag.

G should be longer than the noisy region of an edge, which for Gaussian jitter
spans several times its rms value in tag units. With a shorter G, a stray one
in the tail of the falling edge can follow G zeros. It opens a window that
waits through the low half of the beat and is abandoned, and the next stamp
then carries the glitch and gap flags.

Stamp output
~~~~~~~~~~~~

A window that closes at sample x_k sets ``stamp_valid_o`` to 1 for the one
cycle that follows edge k + 3, with the stamp in ``stamp_o``. ``stamp_o``
holds its value until the next stamp. The crossing takes the stamp if
``stamp_ready_i`` is 1 at the edge that ends that cycle. Otherwise the stamp
is dropped, which happens only when the crossing is still busy with the
previous stamp.

Every stamp carries three flags. Each flag is set by the events below and is
cleared by a stamp that the crossing takes, and a stamp carries the flags as
they stand at the edge at which its window closes. A dropped stamp thus passes
its flags on to the next stamp.

.. list-table::
   :header-rows: 1

   * - flag
     - set by
   * - ``gap``
     - the helper-domain reset, an edge with ``run_i`` at 0, a LOS expiry,
       an abandoned window, a dropped stamp
   * - ``glitch``
     - an abandoned window
   * - ``overrun``
     - a dropped stamp

The first stamp after reset, after ``run_i`` rises and after LOS therefore
carries ``gap``. The flags say that at least one such event occurred, not how
many.

Loss of signal
~~~~~~~~~~~~~~

L is ``los_beats`` times N helper cycles (2N to 7N). A LOS timer restarts in
every cycle in which ``stamp_valid_o`` is 1 and in the first cycle in which
``run_i`` is 1 after a cycle in which it was 0. If the timer restarts in cycle
t and ``stamp_valid_o`` is 0 in cycles t + 1 to t + L, ``los_o`` rises in
cycle t + L, and ``los_toggle_o`` changes in cycles t + L, t + 2L and so on
until the next stamp. ``los_o`` is 0 in the cycle in which ``stamp_valid_o``
is 1, so a stamp that ends LOS is seen together with the fall of ``los_o``.
Each LOS expiry sets the gap flag. An abandoned window is not a stamp and
does not restart the timer. With ``los_beats`` at its default of 4, one
missed beat never raises LOS inside the capture range, where a beat period
is at most 1.34N. At 2, one missed beat can, because the next stamp then
falls about 2N cycles after the last.

``los_toggle_o`` is not reset by ``run_i`` falling, so the system domain sees
a change of it only at an expiry. It is cleared by the helper-domain reset,
during which the system domain treats every channel as LOS.

Idle channel
~~~~~~~~~~~~

At an edge at which ``run_i`` is 0 the deglitcher closes any open window
without a stamp and without the glitch flag, sets its zero run and the LOS
timer to 0, and sets the gap flag. ``los_o`` is 0 in the cycle after such an
edge. A stamp whose window closed at the last edge with ``run_i`` at 1 is
still presented.

Crossings
---------

Two clock domains meet in the block, and only these signals cross between
them:

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - by
   * - settings bundle ``kfl_dd_hset_t``
     - system
     - one ``kfl_dd_cdc``
   * - stamp ``kfl_dd_stamp_t`` of each channel
     - helper
     - one ``kfl_dd_cdc`` per channel
   * - ``up_o``, ``los_o`` and ``los_toggle_o`` of each channel
     - helper
     - one two-stage ``kfl_sync``

Handshake
~~~~~~~~~

``kfl_dd_cdc`` carries one word of ``data_t`` at a time with a four-phase
req/ack handshake. Each of req and ack passes a two-stage ``kfl_sync`` in the
receiving domain.

#. The source accepts a word at an edge at which ``src_valid_i`` and
   ``src_ready_o`` are both 1. It loads the word into its holding register and
   raises req at that edge.
#. When the destination sees req high and its ack is low, it loads the held
   word into ``dst_data_o`` and raises ack at the same edge.
   ``dst_valid_o`` is 1 in the one cycle that follows that edge.
#. When the source sees ack high it drops req.
#. When the destination sees req low it drops ack.

``src_ready_o`` is 1 while req is low and the synchronized ack is low. It is
therefore 0 from the accept until the source has seen ack fall.
``dst_data_o`` holds the latest word until the next one arrives. The holding
register does not change while req or the synchronized ack is high.

Counted in edges, with one further cycle of the receiving clock for each
synchronizer that goes metastable, a transfer takes from accept to the next
possible accept:

.. list-table::
   :header-rows: 1

   * - crossing
     - source
     - at most
   * - stamp
     - helper, 200 MHz or slower
     - 10 helper cycles
   * - settings bundle
     - system, 425 MHz
     - 58.8 ns, under 12 helper cycles of 5 ns

A slower helper clock takes the same number of helper cycles or fewer. Both
figures are far below the shortest beat period of 1,024 helper cycles, so
while both domains run a stamp is never dropped. For a stamp accepted at a
helper edge, ``dst_valid_o`` is 1 in the tick that follows the third system
edge after it, or the fourth with metastability.

Reset of one side
~~~~~~~~~~~~~~~~~

Each side resets to idle on its own reset: req or ack low, and
``dst_valid_o`` 0. The holding register of the source has no reset, so that a
source reset cannot change a word that the destination may still be loading.
The synchronizer of ack in the source leaves reset at 1, so ``src_ready_o`` is
0 in reset and stays 0 after it until the source has seen ack low for two
cycles. A new transfer therefore never starts while the destination still
holds the ack of a transfer that the reset cut short.

.. list-table::
   :header-rows: 1

   * - reset
     - when
     - outcome
   * - source
     - req high, destination has not yet seen it
     - the word is delivered once or not at all
   * - source
     - after the destination loaded the word
     - the word was delivered once, and ack falls when the destination sees
       req low
   * - destination
     - req high, source has not yet seen ack
     - after the reset the destination sees req high and delivers the word
       (again, if it had already delivered it before the reset)
   * - destination
     - source has already seen ack
     - the source drops req and no word is delivered after the reset. The
       word is lost if the reset cut its ``dst_valid_o`` cycle.
   * - destination
     - req low
     - nothing is delivered, and the source becomes ready once it sees ack
       low

In every case the destination delivers a word at most once after its reset,
and a word accepted after a source reset is delivered once unless the
destination is reset in turn. These outcomes hold when each reset input is
held low for at least three cycles of the other domain's clock, as the
interface specification requires. With a shorter reset the source can load
its next word while the destination is still loading the word of the cut
transfer.

Stamp and settings crossings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tagger presents each stamp for one cycle and never waits, so the stamp
crossing always has a free slot for the next beat. A system-domain reset
alone leaves the stamp crossing able to accept one stamp, which is held in
the source and delivered when the system domain leaves reset. The register
block treats it, like every first stamp after that reset, as a previous stamp
only. Further stamps of that channel are dropped until the held stamp is
delivered, and the first one after that carries the overrun and gap flags.

The settings crossing is fed by the register block, which holds its request
until ``src_ready_o`` is 1. A bundle sent while the helper domain is in reset
waits in the source and is delivered when the helper domain leaves reset.
``src_ready_o`` stays 0 while it waits.

Phase and frequency detector
----------------------------

``kfl_dd_pd`` turns stamps into loop updates. Each crossing delivers a stamp
as a one-tick pulse, and a stamp is accepted while its channel is enabled and
the helper domain is ready. An accepted stamp waits in its channel's register
with a two-bit age that counts the ticks it has waited. It stands there from
the tick after its arrival, and the SP_H, sp_m, NEXP, AUX_CH and COUNT_CLEAR
that it meets are those of the tick in which it is taken. Every tick the oldest
waiting stamp is taken, and among stamps of equal age the lowest channel, so
stamps of one tick are taken REF first and a later stamp never overtakes an
earlier one. A stamp waits at most NumCh - 1 ticks, far below the shortest
beat period, so no register is ever overwritten.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - take
     - select the stamp, period ``tag - prev`` modulo 2^20, phase and
       frequency differences, update the channel's history
   * - wrap
     - fold the phase difference into [-N/2, N/2) and load the update queue,
       the read-back registers or the AUX sample register
   * - AUX
     - unwrap the sample against the first of its block and send one
       micro-op to ``kfl_dd_mac``

The take stage keeps, per channel, the latest tag ``prev`` and a history bit
that says whether ``prev`` may start a period. For REF it also keeps the
period of the latest stamp and a valid bit, which is set by a REF stamp that
was not a previous stamp only and cleared by every other REF stamp and by a
rise of REF's loss. The differences formed in this stage are:

.. list-table::
   :header-rows: 1

   * - channel
     - phase difference
     - frequency difference
   * - REF
     - ``tag - SP_H``
     - ``period - N``
   * - FB
     - ``tag - prev_REF - sp_m``
     - ``period - period_REF``
   * - AUX
     - ``tag - prev_REF``
     - none

All tag arithmetic is modulo 2^20, and the wrap stage keeps the low NEXP bits
and sign-extends them from bit NEXP - 1. The mask and sign bit are registered
from the NEXP of the take stage, so a stamp is wrapped with the NEXP of the
tick in which it was taken. A take is a previous stamp only when the
channel's history bit is 0 or the stamp carries the gap flag. The history bit
is set by every take and cleared when the channel's loss rises. An FB update
and an AUX sample also need the REF valid bit.

A channel is lost while it is disabled, the helper domain reports LOS for it,
the helper domain is not ready or HELPER_LOST is set. The rise of that level
clears the history bit, drops a waiting stamp of the channel, and for REF
clears the valid bit. ``loss_o`` carries the lost levels of REF and FB one tick
later. A search pulse is given in the tick after an edge of the synchronized
LOS toggle when the channel's own LOS is 1 and the helper domain is ready in
that tick. The LOS level, the toggle and the ready level pass separate
synchronizer bits, which can arrive a tick apart, so by then every bit that
changed at the same helper edge as the toggle has arrived. The first expiry
of a loss therefore gives its pulse, and the toggle's fall at a helper-domain
reset gives none. Toggle edges are ignored until the helper domain has been
ready for one tick, so the synchronizers' reset values never make a pulse.

Each loop has a one-deep update queue. An update is loaded when the queue is
empty or is being emptied in the same tick, and is otherwise dropped. The
queue's valid is 1 from the third tick after the tick in which the stamp
arrived, one tick later for each stamp taken before it. Both
``phase_ok`` and ``freq_ok`` are 1 in every update that this detector sends,
because a stamp that cannot give both errors gives no update.

AUX averaging
~~~~~~~~~~~~~

The AUX stage holds one sample. The first sample of a block is sent as
``MOP_AUX_FIRST`` and kept as the block's reference x0. Each later sample x is
sent as ``MOP_AUX_ADD`` with ``u = x0 + wrap(x - x0)``, 18 bits signed, in
``err`` and the running sum in ``acc``. Every other request field is 0. The
stage sends the next micro-op only after the response to the last one, so the
sum in ``acc`` is always current. The sum needs 27 bits for 2^10 samples at
N = 2^16 and is kept in 28. When the response to the block's last sample
arrives, the mean register takes the sum with its low NEXP + A bits kept and
sign-extended, which is the block mean modulo N with A fraction bits. A
restart (new AUX_EXP, AUX_CH or NEXP, loss of REF or of the AUX channel)
clears the block and marks a micro-op still in flight as stale, because its
request must stay valid until the mac takes it. A stale response is
discarded. A restart by a new setting acts in the tick in which the value
reaches the detector. A sample taken before that tick is discarded, and a
stamp taken in that tick is selected by the new AUX_CH and belongs to the new
block.

Watchdog and counters
~~~~~~~~~~~~~~~~~~~~~

Two 24-bit counters count ticks since the last accepted stamp of REF and of
FB. A counter is held at 0 while its channel is not watched (WD_TICKS 0,
channel disabled, helper domain not ready, LOS reported or HELPER_LOST set).
Holding the counts while WD_TICKS is 0 keeps a 24-bit count from wrapping
while the watchdog is off. HELPER_LOST is set in the tick after either
counter reaches or exceeds WD_TICKS, which makes every channel lost,
and it is cleared by the next REF or FB stamp. The LOS event is registered from
the rise of the lost level of a channel that was enabled in both ticks, or of
HELPER_LOST.

The overrun and glitch counters count flags of taken stamps and saturate at
2^16 - 1. A clear in the same tick as a count leaves 1. TAG_ERR is a one-tick
pulse, registered, for every taken stamp with the overrun flag.

Servo
-----

``kfl_dd_srv`` runs two loops: HELPER, which drives ``dac_h`` from REF
updates, and MAIN, which drives ``dac_m`` from FB updates. Each loop has the
modes OFF, FREQ, PHASE and HOLD. The loops keep their own state, and every
update runs on ``kfl_dd_mac`` as one request that carries all its operands.
All servo quantities are two's complement integers.

.. list-table::
   :header-rows: 1

   * - name
     - width
     - LSB
     - range
   * - phase error e
     - 17
     - tag unit
     - -N/2 .. N/2-1, from the detector
   * - frequency error f
     - 21
     - tag unit per beat
     - -2^20 .. 2^20-1, from the detector
   * - multiplier error e'
     - 18
     - as e or f
     - -2^17 .. 2^17-1
   * - integrator i, output u, average avg
     - 40
     - 2^-24 DAC LSB
     - -2^39 .. 2^39-1
   * - terms P and I
     - at most 42
     - 2^-24 DAC LSB
     - never clamped
   * - DAC word
     - 16, unsigned
     - DAC LSB
     - 0 .. 65535

Each gain is a 24-bit unsigned mantissa K and a 6-bit shift k (0 to 63), and
the term of an error x is ``T(K, k, x) = floor(x * K / 2^k)``. Every shift
right in this section is a floor, the arithmetic shift of two's complement.
``sat40``, ``sat18`` and ``satu16`` clamp to the ranges of the table, and

* ``e' = sat18(POL ? -x : x)``, where x is the error of the update and POL the
  loop's ``CTRL.POL``, so a frequency error beyond 18 bits is clamped before
  the multiply;
* ``dac(u) = satu16(BIAS + floor(u / 2^24))``.

Updates
~~~~~~~

A FREQ update takes f:

1. ``e' = sat18(POL ? -f : f)``; the update passes when ``|f| <= FREQ_THR``.
2. ``i = sat40(i + T(Kf, kf, e'))``.
3. ``u = i`` and the word is ``dac(u)``.

A PHASE update takes e:

1. ``e' = sat18(POL ? -e : e)``; the lock test passes when
   ``|e| <= LOCK_THR``, and the unlock test fails when ``|e| > UNLOCK_THR``.
2. ``I = T(Ki, ki, e')`` and ``P = T(Kp, kp, e')``.
3. ``i = sat40(i + I)``, except that i keeps its value when HI is 1 and I > 0,
   or LO is 1 and I < 0.
4. ``u = sat40(i + P)`` and the word is ``dac(u)``.
5. When the loop was locked before this update,
   ``avg = sat40(avg + floor((i - avg) / 2^AVG_SHIFT))`` with the new i.

A search step, in FREQ only, is ``i = sat40(i + (POL ? -S : S) * 2^24)`` with
S the signed 16-bit ``SEARCH``, then ``u = i`` and the word is ``dac(u)``.

The tests of ``|f|`` and ``|e|`` use the detector's error before polarity and
clamp. HI and LO hold whether the output was at a limit after the loop's last
FREQ, PHASE or search update. HI is 1 when u was at least 2^39 - 1 before its
clamp, or when ``BIAS + floor(u / 2^24)``, formed with the clamped u, was at
least 65535 before its clamp. LO is 1 when u was at most -2^39 before its
clamp, or that sum was at most 0. Both are 0 after reset and on entry to OFF.
Integration therefore stops while the word sits at either end of the DAC
range.

Every FREQ, PHASE and search update loads the DAC word, also when its value
does not change. The status bits I_SAT, OUT_SAT and DAC_SAT show whether the
last such update clamped i, u and the word, and AVG_SAT whether the last
average step clamped avg. They are cleared on entry to OFF.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - mode
     - what runs
     - DAC word
   * - OFF
     - nothing, updates are dropped. Reset state.
     - BIAS
   * - FREQ
     - FREQ updates and search steps
     - ``dac(i)``
   * - PHASE
     - PHASE updates and the lock detector
     - ``dac(u)``
   * - HOLD
     - nothing, updates are dropped
     - ramp towards the hold target

An update whose ``freq_ok`` (FREQ) or ``phase_ok`` (PHASE) is 0 is dropped
and changes no count.

Every mode change, and every change of ENABLE or HOLD, takes effect between
updates, in a tick in which the loop has no request at the mac or waiting
for its response. In such a tick the first rule of this list that applies
changes the mode:

1. ENABLE is 0 and the mode is not OFF: OFF. i, avg, HI, LO, the counts, the
   lock and the status bits are cleared, and the word is loaded with BIAS.
2. The mode is OFF and ENABLE is 1: FREQ.
3. The mode is FREQ or PHASE and the loop's HOLD bit is 1: HOLD, ramping to
   the average.
4. The mode is PHASE and REF is lost. HELPER enters HOLD with its word frozen.
   MAIN enters HOLD, ramping to the average, when it is locked and
   ``CTRL.HOLD_EN`` is 1.
5. The mode is HOLD, the HOLD bit is 0, REF is not lost, and the hold target
   is known and equals the word: FREQ. i is set to avg when the HOLD ramped to the average,
   and is kept after a frozen HOLD.

REF is lost while the detector reports it (LOS of REF, helper domain in
reset or HELPER_LOST). A HELPER in FREQ stays in FREQ while REF is lost and
searches. A MAIN that is not locked, or has HOLD_EN at 0, keeps its mode and
word while REF is lost, because it gets no updates.

The other changes take effect with the response of an update:

* FREQ to PHASE, after a FREQ update that passes and is the FREQ_CNT-th
  consecutive one to pass. MAIN changes only while HELPER is locked, or while
  ``CTRL.HELPER_EXT`` is 1 and HELPER is OFF. Otherwise it stays in FREQ, its
  count saturates at 255, and it changes at the first passing update at
  which that holds.
* Lock, after the LOCK_CNT-th consecutive PHASE update that passes the lock
  test. ``LOCK`` is raised and avg is set to i after that update.
* Loss of lock, after the UNLOCK_CNT-th consecutive update of a locked loop
  that fails the unlock test. ``UNLOCK`` is raised, the lock is cleared and
  the mode returns to FREQ with i kept. The word keeps the value of that
  update until the next FREQ update.

Every mode change clears the three counts. A count limit of 0 acts as 1.
Entry to HOLD clears the lock without ``UNLOCK``. Every entry of MAIN to HOLD
raises ``HOLDOVER``, whether REF loss or the HOLD bit caused it. The events
``LOCK``, ``UNLOCK`` (per loop), ``HOLDOVER`` and ``SHIFT_DONE`` are one-tick
pulses in the tick after the change.

Hold
~~~~

On entry to HOLD with a ramp, the loop sends a HOLD request, whose response
gives the hold target ``satu16(BIAS + floor(avg / 2^24))``. A frozen HOLD
takes the current word as the target and sends nothing. From the tick of the
response a ramp timer counts ticks. In every tick in which the timer plus one
reaches ``max(HOLD_STEP, 1)`` the timer restarts from 0, and the word moves by
one LSB towards the target if it is not there yet. Successive loads in HOLD
are therefore exactly ``max(HOLD_STEP, 1)`` ticks apart, the first one
``max(HOLD_STEP, 1) + 1`` ticks after the response, and no load changes the
word by more than one LSB. A change of HOLD_STEP acts from the next tick.
Entry to OFF stops the ramp. A ramped HOLD is left for FREQ only once the
word has reached the target, which is ``dac(avg)``, so the restart from
``i = avg`` does not step the word. When REF returns or the HOLD bit is
cleared during the ramp, the ramp therefore runs to its end first, and the
updates that arrive meanwhile are dropped. The word then holds until the
next FREQ update, which moves it as any FREQ update does. A frozen HOLD
takes the word as its target, so it can be left at once. A BIAS written
during HOLD is not in the target and moves the word at the first FREQ update.

Search
~~~~~~

The capture range of each loop is a frequency offset of at most 1/(4N) at the
loop's bias, the helper offset for HELPER and the FB offset from REF for
MAIN (15 ppm at N = 2^14). Inside it the beat period lies between 0.8N and
1.34N and the sign of f is right. Towards the side on which the beat period
grows (helper fast for HELPER, FB slow for MAIN), f is positive until the
period passes the LOS time and the channel gives no stamps.

The detector then gives a search pulse (REF for HELPER, FB for MAIN) once per
LOS time. A loop in FREQ takes the rising edge of each pulse as one search
step. The step waits, one deep, behind an update waiting in the queue, and a
pending step is dropped by a mode change. A pulse in another mode is
ignored. A positive SEARCH steps i as a positive f does, which is towards
the shorter beat period, so SEARCH is given with the sign of Kf.

Setpoint slew
~~~~~~~~~~~~~

``sp_m`` is the MAIN phase setpoint in use, in [0, N), with the target
``t = SP_M mod N``. Each MAIN update that runs on the mac (FREQ or PHASE)
moves it once, with SP_M, SLEW and NEXP as they were at the grant:

1. ``d = (t - sp_m) mod N``, and the way back is taken when ``d >= N/2``,
   with distance ``N - d``, else the way forward with distance d.
2. When SLEW is 0 or the distance is at most SLEW, ``sp_m = t``, and
   ``SHIFT_DONE`` is raised if sp_m changed.
3. Otherwise ``sp_m = (sp_m + SLEW) mod N`` forward or ``(sp_m - SLEW) mod N``
   back.

The new sp_m is shown to the detector from the tick after the update's
response, so the next FB stamp uses it. A new target during a slew redirects
it from the current sp_m. In HOLD sp_m holds. While MAIN is OFF, sp_m follows
the target one tick after each change, without ``SHIFT_DONE``. SLEWING is 1
while MAIN is not OFF and sp_m differs from the target.

DAC words
~~~~~~~~~

Both words reset to 0x8000. A word is loaded, with its strobe 1 for one tick,
in the tick after each of these:

* the response of a FREQ, PHASE or search update, with ``dac(u)``;
* entry to OFF, and the BIAS strobe of the register block while the loop is
  OFF, with BIAS;
* the first tick after the system reset, with BIAS;
* a ramp step in HOLD.

Queue and settings
~~~~~~~~~~~~~~~~~~

Each loop holds one update in its queue while another runs, and its ready is
1 while the queue is empty. In a tick between updates the loop does the first
of: a mode change, the HOLD request, the waiting update, a search step. The
loop's request to the mac is valid from the next tick until it is granted.

Settings are read at different points:

.. list-table::
   :header-rows: 1

   * - settings
     - read
   * - gains and shifts, POL, LOCK_THR, UNLOCK_THR, FREQ_THR, SEARCH,
       AVG_SHIFT, BIAS of the update or hold target, SP_M, SLEW, NEXP
     - in the tick in which the mac grants the request
   * - LOCK_CNT, UNLOCK_CNT, FREQ_CNT, HELPER_EXT
     - in the tick of the response
   * - ENABLE, HOLD, HOLD_EN, REF lost
     - in every tick between updates
   * - HOLD_STEP
     - every tick in HOLD
   * - BIAS in OFF
     - with the BIAS strobe and on entry to OFF

A setting written while an update runs is therefore used from the next
update, and a setting written between an update's acceptance and its grant
may or may not be used by it.

Shared arithmetic
-----------------

``kfl_dd_mac`` holds the block's one multiplier (``kfl_mul``, 18 x 24 bits)
and one 48-bit adder, and runs one request at a time to completion. Three
ports request it by valid and ready with a ``kfl_dd_mac_req_t``, with fixed
priority HELPER, MAIN, AUX, decided by ``kfl_arb`` while the mac is idle. Ready is 1 for the granted port in the tick of
the grant, which can be the response tick of the previous request. Every
operand is captured at the grant, so the owner keeps its own state and may
change the request once it is granted. ``rsp_valid_o`` of the port is 1 for
one tick, the response tick, and ``rsp_o`` holds the results in that tick.

Micro-ops
~~~~~~~~~

Each operation is a fixed sequence of micro-ops from a constant table, and
each micro-op computes ``dst = clamp(C + g * s * floor(X / 2^sh))``:

* X is an operand, or the product of an 18-bit signed operand and a 24-bit
  unsigned gain;
* sh is 0, a shift of the request, or 24;
* s is +1, -1, -1 when ``neg`` is set, or the sign that gives ``-|X|``;
* g is 1, or 0 when the micro-op's gate is closed (integration held, or no
  average update);
* the clamp is to signed 18 or 40 bits, unsigned 16 bits, or none.

No operand is wider than 44 bits, so the 48-bit sum is exact, and every clamp
and flag is taken from the exact sum. One micro-op is in flight at a time
through the stages read, multiply, align, add and clamp. A micro-op without a
product skips the multiply stage, and one without shift or sign also skips
the align stage, so a micro-op takes 5, 4 or 3 ticks.

.. list-table::
   :header-rows: 1

   * - operation
     - micro-ops (ticks)
   * - MOP_PHASE
     - ``e' = sat18(±err)`` (4); lock test ``LOCK_THR - |err|`` (4); unlock
       test ``UNLOCK_THR - |err|`` (4); ``T0 = T(gain_i, shift_i, e')`` (5);
       ``acc = sat40(acc + g T0)``, g closed when ``stop_hi`` and T0 > 0 or
       ``stop_lo`` and T0 < 0 (3); ``T0 = T(gain_p, shift_p, e')`` (5);
       ``out = sat40(acc + T0)`` (3); ``dac = satu16(bias + floor(out / 2^24))``
       (4); ``T0 = acc - avg`` (4);
       ``avg = sat40(avg + g floor(T0 / 2^avg_shift))``, g closed when
       ``upd_avg`` is 0 (4)
   * - MOP_FREQ
     - ``e' = sat18(±err)`` (4); lock test ``lock_thr - |err|`` (4);
       ``T0 = T(gain_i, shift_i, e')`` (5); ``acc = sat40(acc + T0)`` (3);
       ``out = sat40(acc)`` (3); ``dac`` as in PHASE (4)
   * - MOP_SEARCH
     - ``acc = sat40(acc ± search * 2^24)`` (4); ``out = sat40(acc)`` (3);
       ``dac`` as in PHASE (4)
   * - MOP_HOLD
     - ``dac = satu16(bias + floor(avg / 2^24))`` (4)
   * - MOP_AUX_FIRST
     - ``acc = sat40(err)`` (3)
   * - MOP_AUX_ADD
     - ``acc = sat40(acc + err)`` (3)

``±`` is the sign given by ``neg``, and ``err`` is sign-extended from 21
bits. FREQ passes Kf and FREQ_THR in ``gain_i``, ``shift_i`` and
``lock_thr``. The latency from the grant tick to the response tick is fixed
per operation:

.. list-table::
   :header-rows: 1

   * - operation
     - latency (ticks)
   * - MOP_PHASE
     - 41
   * - MOP_FREQ
     - 24
   * - MOP_SEARCH
     - 12
   * - MOP_HOLD
     - 5
   * - MOP_AUX_FIRST, MOP_AUX_ADD
     - 4

Response
~~~~~~~~

A field that the operation does not write holds its value from the grant
(``acc`` and ``avg`` as requested, the others 0).

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``acc``, ``out``, ``avg``, ``dac``
     - the results of the table above
   * - ``err_sat``
     - e' was clamped
   * - ``acc_sat``, ``out_sat``, ``avg_sat``, ``dac_sat``
     - the value was clamped
   * - ``acc_held``
     - the integration gate was closed
   * - ``out_hi``, ``out_lo``
     - the exact out was at least 2^39 - 1 (at most -2^39), or the exact
       DAC sum was at least 65535 (at most 0)
   * - ``lock_ok``
     - ``|err| <= lock_thr``
   * - ``unlock_hit``
     - ``|err| > unlock_thr``

A HELPER request waits at most 40 ticks for the operation in flight. A MAIN
request waits at most 44, for an AUX operation in flight and one HELPER
operation after it. The HELPER, MAIN and AUX work of one beat takes 86 ticks
of the mac, far below the shortest beat period of 2,700 ticks.

Registers
---------

``kfl_dd_reg`` is the APB4 slave. Every read-write register is one slot of a
word array with a constant mask and reset value per slot, so a write stores
the merged, masked word and unused bits stay 0. The loop registers are ten
slots per loop at the same offsets from the loop's base, and a function maps
each loop's slots onto ``kfl_dd_loop_cfg_t``. The range checks are made on the
merged word in the access phase, and a refused write changes nothing. Read
data and PSLVERR are combinational from the address, as in Khojak-FLL, so a
read in the first tick after reset needs no state from the setup phase.
PREADY is the synchronized system reset.

The helper-domain settings leave through a pending bit and a valid register.
The pending bit is set by a write that changes TAG_EN, by the rise of the
synchronized HELPER_READY while TAG_EN is 1, and by reset, so that a helper
domain that ran through a system reset stops tagging. When the bit is set and
no bundle is in flight, the bundle is loaded from the registers and held
valid until the crossing takes it. A change during a transfer is therefore
carried by the next bundle. HSET_BUSY is 1 while the pending bit or the
valid register is 1 or the crossing's ``src_ready_o`` is 0. The last term
covers a bundle that the crossing has accepted but the helper domain has not
yet taken, which waits there while the helper domain is in reset or its
clock is stopped. ``pd_cfg_o.ch_en`` is 0 while TAG_EN is 0, so the
detector ignores stamps from the first tick after the write, even before the
helper domain has stopped.

Interrupt sources set IRQ_RAW one tick after their event pulse, a set wins over
a clear in the same tick, and ``irq_o`` is registered from IRQ_RAW and
IRQ_EN. A read of a 40-bit integrator or average low word latches bits [39:32]
into an eight-bit register that the high word returns. The BIAS and
COUNT_CLEAR strobes are registered and shown in the tick after the access,
together with the new BIAS value.
