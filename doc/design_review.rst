Design review
=============

The specification was read against the requirements before any RTL was
written, and concrete cases were worked through it. A second reading later
added the cases S1 to S6. Each finding below was fixed in the specification
before the affected unit was built. The last column names the test or run that
covers the case.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A conversion lost in step 2 leaves C0 and -C1 already summed into the
       lock-in sum, so the next update sees about two window levels of error
       and the loop unlocks.
     - high
     - Per-pattern registers for both channels, added into the lock-in sums
       only when step 3 closes with all four cycles valid. Lock-in periods
       count valid patterns.
     - ``conv_lost_s0`` .. ``conv_lost_s3``
   * - R2
     - With four patterns per lock-in period the drift learned per period was
       applied every pattern in holdover, so holdover ramped at four times the
       aging.
     - high
     - DRIFT runs once per pattern in every servo mode, dropped patterns
       included, and d is a rate per pattern.
     - ``holdover_p1``, ``holdover_p4``
   * - R3
     - A 2-tick GUARD was accepted: the word load fell into DARK and the dark
       conversion collided with the previous cycle's last conversion.
     - high
     - Commit rules C1, C2, C6 and C7 in ticks, checked by CHECK.
     - ``commit_rules``, ``dense_dead_min``; assertion in ``kfl_syn`` that the
       load strobes fall only in GUARD
   * - R4
     - The sweep left sweep levels in the lock-in sum and ended mid-pattern,
       and with Δ = 0 the lock detector declared lock during the sweep.
     - high
     - Entry to SWEEP and ACQUIRE clears the sums, counts and lock counters
       and starts at step 0. Dwell in whole valid patterns. Lock detector held
       in SWEEP.
     - ``sweep_step`` (no LOCK during the sweep, relock), ``sweep_restart``
   * - R5
     - After a step of three half-widths the loop integrated onto the side
       fringe and never declared loss of lock.
     - high
     - No integration on updates above ``UNLOCK_THR``. Last-good i and d
       restored on loss of lock. The sweep finds the central fringe by peak
       level with Δ = 0.
     - ``sweep_step``: UNLOCK, sweep and relock on the central fringe
   * - R6
     - With a fractional DETECT length the window held 10 or 11 samples
       depending on the fine code, which biased the lock-in.
     - medium
     - Sample counts ``N_DET`` and ``N_LAS`` are configured and scheduled from
       the window's coarse start. C4 and C5 check that the last conversion
       fits the shorter length.
     - ``edges_2000`` and ``edges_rand`` (conversions per window counted)
   * - R7
     - The dark correction of the laser sum counted weighted samples instead
       of the signed weight sum.
     - medium
     - Superseded by S6: the weights always balance, so no dark term is
       subtracted.
     - ``las_acquire`` (dark offset), ``las_unbalanced``
   * - R8
     - Conversion (about 110 ticks) plus readout (about 80) exceeded the
       170-tick interval, so 2.5 MSPS faulted.
     - high
     - The readout of one conversion overlaps the next conversion. C8 and C9
       bound timeout and readout. ``DEAD_MIN`` adds one interval.
     - ``dense_timing`` (110-tick conversion at a 170-tick interval, no
       faults, every word on time)
   * - R9
     - A 48-bit add with a per-micro-op clamp and flags in one stage needed
       about the whole 2.35 ns period.
     - medium
     - Clamp, range test and flags sit in the write stage, taken from the
       exact sum.
     - ``make synth`` and ``make release`` setup slack
   * - S1
     - Loss of lock restored i but kept the large proportional term P, and
       holdover entry then folded it into i, so holdover ran off frequency.
     - high
     - P is set to 0 at loss of lock, after every fold and on entry to SWEEP
       and ACQUIRE.
     - ``unlock_hold`` (forced error), ``unlock_hold_closed`` (line step of
       three half-widths on the plant model)
   * - S2
     - One lost conversion during the sweep shortened the central candidate's
       sum, so a side fringe won.
     - high
     - The dwell counts valid patterns only, so dropped patterns are repeated
       at the same offset and every compared sum has the same length.
     - ``sweep_conv_lost``
   * - S3
     - The sweep stepped y itself, which moved the output word and the 1PPS
       by the sweep offset.
     - high
     - The sweep offset is a register of its own that only the interrogation
       word carries. y keeps the last-good value and its drift, and the
       winning offset is added to i at the end.
     - ``sweep_step`` (the output word moves by the drift alone)
   * - S4
     - A commit in mid lock-in period left sums and counts of the old
       configuration in use.
     - medium
     - Apply clears both lock-in sums, both pattern registers and both
       valid-pattern counts.
     - ``commit_locked``
   * - S5
     - Subtracting ``N_DET`` times one dark sample added that sample's noise
       ``N_DET`` times to every window.
     - medium
     - Outside SWEEP the clock error uses the window sum alone, since the
       weights cancel a constant or linear dark level. The sweep level keeps
       the dark correction.
     - ``dark_noise``
   * - S6
     - With ``MOD_HALF`` = 5 and 15 samples the laser weights did not balance,
       and the mean light level pulled the laser off the line.
     - high
     - Samples outside complete +/- group pairs get weight 0, so the weights
       always balance and the laser sum needs no dark term.
     - ``las_unbalanced``, ``las_lag_blank``

Findings during design and verification
---------------------------------------

The specification was also corrected where building or testing a unit showed
a case that the review had not worked through. Each correction below came
with a change to the design or its models and is covered by the test named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - Rule C1 accepted ``GUARD = LOAD_OFFSET`` with ``SETTLE = 0``, which put
       the port load tick in the first PUMP tick.
     - medium
     - ``SETTLE >= 1`` is a range check of the commit.
     - ``commit_rules``
   * - F2
     - A readout that ended on a 0 bit left that 0 in the data-line
       synchronizer, and the next conversion took it for its end of
       conversion.
     - high
     - The select line stays high until the synchronized data line shows the
       released level.
     - ``commit_boundary`` with a mid-scale code whose last bit is 0
   * - F3
     - Rules C8 and C9 accepted settings for which no converter conversion
       time fits between the timeout and the overlapped readout.
     - medium
     - C9 requires three ticks of margin over the readout time.
     - ``commit_rules``, ``alu_check``
   * - F4
     - A loss of lock soon after lock restored i and d from an older lock or
       from reset, because the last-good copy was only taken on later good
       updates.
     - medium
     - Entry to LOCKED primes the last-good registers.
     - ``sweep_step``
   * - F5
     - A mode change out of IDLE or by command kept a stale proportional term,
       so the first DRIFT of the new mode stepped y.
     - medium
     - Every mode change except loss of lock and sweep success folds P into
       i.
     - ``sweep_restart``, ``stop_idle``
   * - F6
     - The order of the loss-of-lock restore and that pattern's DRIFT was not
       stated, and the reference model and the design took opposite orders.
     - low
     - Loss of lock takes effect at the end of the pattern, after its DRIFT,
       and the restore discards it.
     - ``sweep_step``, ``sweep_conv_lost``
   * - F7
     - A mode command written in the tick before a pattern's last tick, or
       in any tick with the sequencer stopped, reached the servo in a
       boundary tick and was held for the next boundary.
     - medium
     - A boundary decides from the held commands together with the one that
       arrives in its tick.
     - ``mode_cmd_boundary``, ``srv_cmd_boundary``
   * - F8
     - WORD added the SLEW_RATE register as it read at each boundary, so a
       rate written during a slew changed it, and a SLEW_START after WORD
       started at that load with the old rate.
     - medium
     - The rate is latched at SLEW_START and added to the y of WORD beside
       the time-of-day unit.
     - ``slew_rate_latch``
   * - F9
     - ``pps_fine_o`` read bit 0 of the wrapped count for r < 1, so a TPS
       written below the count gave a fine code where r was hundreds of
       ticks.
     - low
     - The whole wrapped count is tested for zero (in both blocks that use
       the time-of-day unit).
     - ``pps_fine_wrap``, ``gnss_ctl_pps_fine_wrap``
   * - F10
     - A TOD_SEC write was applied one update late in place of that
       update's wrap, and one with no strobe lost the wrap.
     - medium
     - The strobed lanes load at the end of the access phase and the others
       follow that update.
     - ``tod_sec_write``
   * - F11
     - The assertion on the 1PPS width fired when PPS_WIDTH 0 restarted a
       running pulse, which the port handled as specified.
     - low
     - The assertion checks the level of ``pps_o`` in every tick against the
       width taken at the last wrap.
     - ``pps_width_zero``, ``gnss_ctl_pps_width_zero``
   * - F12
     - WORD_SAT missed a word held at a limit by the clamp of NOMINAL + y
       alone.
     - medium
     - WORD_SAT is set when either clamp acts.
     - ``word_sat_inner``, ``syn_word_sat``

DDMTD block
-----------

The specification of the DDMTD block was read in the same way before its RTL
was written. Each finding below was fixed in the specification before the
units were built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - With the helper 35 ppm high at N = 2^14 the beat period exceeded the
       loss-of-signal limit, so every REF stamp followed LOS and HELPER never
       pulled in. At N = 2^16 a 16-bit period difference had the wrong sign,
       and near +2/N the beat reversed and FREQ handed over to a PHASE loop of
       the wrong sign.
     - high
     - 20-bit tag counter and period differences, LOS after LOS_BEATS·N
       helper cycles (4N by default), a stated capture range of 1/(4N), and a
       search that steps i by SEARCH towards the shorter beat period once per
       LOS time while a loop in FREQ has no stamps.
     - ``dd_pull_in_*`` (both edges of the capture range at N = 2^10, 2^14
       and 2^16, and from outside it on the side where the beat period grows)
   * - D2
     - A reset of the helper domain alone put NEXP, GLITCH and the channel
       enables back to their reset values while the system side still showed
       tagging enabled and refused rewrites.
     - high
     - The settings bundle is sent again whenever the synchronized "helper
       domain ready" level rises while tagging is enabled, and the helper
       domain does not tag until a bundle has arrived.
     - ``dd_helper_reset``, ``dd_ctl_helper_reset``,
       ``dd_ctl_helper_reset_stamp``, ``dd_ctl_bundle_collisions``
   * - D3
     - REF lost soon after lock with a slow average stepped the holdover DAC
       word by thousands of LSB, and the last P term made the step larger.
     - medium
     - The average is set to i when lock is declared, and on entry to HOLD
       the word moves towards the hold target by one LSB every HOLD_STEP
       ticks.
     - ``dd_ref_loss``
   * - D4
     - A reset of the system domain alone took a stale stamp at reset exit
       and kicked the helper integrator full scale. One lost beat while
       locked raised LOS about half the time.
     - medium
     - A gap flag travels with each stamp and such a stamp is used only as a
       previous stamp. LOS is declared after 4N cycles by default.
     - ``dd_system_reset``, ``dd_drop_beat``
   * - D5
     - A stopped helper clock left MAIN locked with no updates, no LOS and no
       interrupt, because every loss indication runs on the helper clock.
     - medium
     - A system-domain watchdog on REF and FB stamps (WD_TICKS) acts as a
       helper-domain reset on expiry, with HELPER_LOST and the LOS interrupt.
     - ``dd_helper_stop``

Findings during DDMTD verification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DF1
     - The LOS level and the LOS toggle cross through separate synchronizer
       bits. A toggle that settled a tick before the level lost its search
       pulse, and one that fell first at a helper-domain reset gave a search
       step that no expiry caused.
     - medium
     - The toggle edge is judged a tick after it, and the synchronizer paths
       into the system clock are bounded to half a period, so bits launched
       together settle at most one tick apart.
     - ``dd_search_steps`` with the synchronizer model, the crossing rows of
       ``make release BLOCK=dd``
   * - DF2
     - The clock group of the constraints left the handshake data, req and
       ack paths untimed, and the channel matching check left out the clock
       arrival at the mixer flops.
     - medium
     - Every crossing path has a maximum delay, and the matching check takes
       the D arrival less the clock arrival.
     - ``make release BLOCK=dd``
   * - DF3
     - With four channels, a stamp of the old AUX channel taken in the tick
       after an AUX_CH write opened the new block, and a stamp of the new
       channel taken in that tick was no sample, because the detector chose
       AUX samples with AUX_CH registered a tick later than the restart.
     - high
     - AUX samples, the AUX loss restart, the REF frequency difference and
       the wrap mask use the AUX_CH and NEXP of the take tick.
     - ``dd_aux_ch_change``, ``dd_ctl_aux_ch_change``, ``dd_ctl_aux_ch_los``,
       ``dd_ctl_aux_nexp_change``

GNSS block
----------

The specification of the GNSS disciplining block was read in the same way
before its RTL was written. Each finding below was fixed in the
specification before the units were built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - At ``TPS`` = 4,096 with a loop gain of 0.07 and te = +100 ticks (time
       scale ahead), TRACK's P = +Kp·e raised y, so te grew to 107, 115 and on
       to the clamp and Y_MAX, while ACQUIRE and the jam used the opposite
       sign.
     - high
     - te > 0 means that the time scale is ahead. TRACK uses
       ``P = -T(Kp, kp, e)`` and ``i - T(Ki, ki, e)`` with unsigned gains,
       the same sense as ACQUIRE and the jam.
     - ``gnss_step_digital``, ``gnss_step_osc``, ``gnss_acquire_fast_ahead``,
       ``gnss_acquire_fast_behind``, ``gnss_acquire_slow_ahead``,
       ``gnss_acquire_slow_behind``, ``gnss_srv_gains``
   * - G2
     - QERR writes paced by the PULSE interrupt: a rejected double pulse
       raised a PULSE, or an outlier withheld one, so the next pulse took the
       report of the pulse after it, about 20 ns off in a bridge. With
       SAW_REQ set one missed write emptied a slot, no routine ran, no PULSE
       came, and every later slot stayed empty, which held the block in
       holdover on healthy GNSS.
     - high
     - Software writes each report as it arrives, with a 4-bit tag holding
       the low bits of the slot number of its pulse. Only an accepted pulse
       with a matching tag consumes QERR, and PULSE only cues the read-back.
     - ``gnss_ctl_saw_pairing``, ``gnss_ctl_saw_pairing_req`` (late,
       missing, doubled and wrongly tagged reports, a write in each tick
       around the qualification tick, a rejected pulse between two reports),
       ``gnss_sawtooth``
   * - G3
     - Holdover exit with te = 60,000 ticks at ``TPS`` = 2^17 and gains of
       0.07 and 0.0025: i integrated the clamped error, so after 10 pulses the
       slew was 39% above the clamp rate and te overshot to -12,611 ticks.
     - medium
     - i holds while the clamp is active, so a loop far off slews at exactly
       Kp·clamp. The clamp test runs at ``TPS`` of 2^17 or more, since at
       4,096 te never reaches the clamp.
     - ``gnss_hold_clamp_slew``, ``gnss_hold_clamp_jam``, ``gnss_srv_clamp``
   * - G4
     - With 2 ns rms of receiver noise the synchronizer sees each edge 0 to 1
       tick late, 0.5 tick (1.18 ns) on average. A latency removed in whole
       ticks left the loop nulling a biased te, and the 1PPS output lagged by
       1.18 ns, outside the ±1 ns bound.
     - medium
     - The stamp removes the latency plus half a tick, L·256 + 128 phase
       units.
     - ``gnss_sawtooth`` (mean within ±1 ns), ``gnss_ctl_stamps_digital``,
       ``gnss_ctl_stamps_edge``, ``gnss_ctl_stamps_boundary``
   * - G5
     - The fine code of ``kfl_tod`` ignores the 1 + y divisor, an error of up
       to ``|y|`` tick. At a compressed-time y of 0.016, 13% of the 1PPS edges
       differed from an exact model by a sixteenth, so the check that holdover
       makes no phase step could not pass in DIGITAL mode.
     - medium
     - The undivided fraction is the specified fine-code rule, with its error
       of at most ``|y|`` tick stated, and the testbench's edge model applies
       the same rule.
     - ``gnss_hold_edges_digital``, ``gnss_hold_edges_osc``

Findings during GNSS design and verification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The GNSS specification was also corrected where building or testing a unit
showed a case that the reading had not worked through, or that it left open.
Each correction below came with a change to the design or its models and is
covered by the test named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - GF1
     - The front end's latencies were not stated. Read with the check order,
       the specification put the counters, TE, SLOT, STATUS.LOS and their
       interrupt bits one tick after the qualification tick or the close,
       while the pipelined front end shows them three ticks later.
     - low
     - The interface specification gives each register's tick after q, c, an
       access or a load tick, and the QERR write boundary at q - 2 and q - 1.
     - ``gnss_ctl_front_timing``, ``gnss_ctl_latency``,
       ``gnss_ctl_irq_collision``, ``gnss_ctl_saw_pairing``
   * - GF2
     - A routine bound of 80 ticks assumed one routine ahead. A pulse of the
       next slot can wait for a running pulse routine and then a queued
       window-ending close, 114 ticks.
     - low
     - The bound is 114 ticks, and 118 with the changes between routines,
       under the budget of 256.
     - ``gnss_srv_order``, ``gnss_srv_latency``, every line of
       ``dv/tests/gnss_srv.list`` (each load tick checked against 118)
   * - GF3
     - A close could reach the servo while the pulse of its own slot still
       waited, and the close port's priority would run it first. Only
       software steps in OFF could bring two closes that near, two of them
       within 80 ticks that together pass a whole second.
     - low
     - The order is stated to rest on closes more than 80 ticks apart, and
       such steps must be at least 80 ticks apart.
     - ``gnss_srv_order`` (pulses and closes in one tick and behind each
       other), ``gnss_ctl_slots_step``
   * - GF4
     - Setting EN moved ``freq_word_o`` to Y_BIAS in the tick after the
       change, with no load strobe, so in OSC mode the oscillator would
       follow a word outside a load.
     - medium
     - ``freq_word_o`` and the increment change only in load ticks. The
       change to ACQUIRE moves the servo's y and its read-back only.
     - ``gnss_srv_basic``, ``gnss_srv_enable``
   * - GF5
     - A slope whose d_new was clipped left D_SAT at 0 while d stood at its
       limit, and the specification did not say when the saturation bits
       clear, how "the last y at Y_MAX" reads after Y_MAX is lowered, or that
       SUM_SAT cannot be reached.
     - medium
     - A slope sets D_SAT when d_new or the new d was clipped. The clearing
       of each bit, the reading y >= Y_MAX and the bound on the sum are
       stated.
     - ``gnss_srv_learn_sat``, ``gnss_srv_sat``, ``gnss_hold_sat_iy``,
       ``gnss_hold_sat_dp``
   * - GF6
     - Left open: whether the first slope of each learning run or only the
       first after reset sets d and raises LEARNED, whether the pulse after a
       jam counts towards lock, whether a close that waits when EN is cleared
       gives a second load, and whether the close whose LOS starts HOLDOVER is
       already a holdover close. The models took one reading and the design
       another in places.
     - low
     - The first slope after reset sets d, later chains filter. The pulse
       after a jam measures only and moves no lock count. The waiting close
       runs as the load of Y_BIAS. The close that raises LOS is the first
       holdover close.
     - ``gnss_srv_learn``, ``gnss_hold_cut``, ``gnss_srv_jam``,
       ``gnss_phase_jump``, ``gnss_srv_enable``,
       ``gnss_hold_edges_digital``, ``gnss_hold_learn``
   * - GF7
     - A slew word loaded only in the load tick started a slew one routine
       late, because the time scale starts a slew from the word it already
       holds. A SLEW_START of length 0 had no stated outcome.
     - low
     - The slew word is also loaded in the tick before the load tick. A slew
       of length 0 is armed until the next load tick and disarmed there, and
       EN is refused while it is armed.
     - ``gnss_ctl_slew_loads``, ``gnss_ctl_slew_empty``
   * - GF8
     - A pulse accepted one tick before its slot closes waits while a change
       between routines (a learned-value write, or a LOAD routine still
       running) takes the servo's idle tick. The close then arrives, both
       queues hold an event, and the close port, which wins the arbiter, ran
       the slot's close routine before its pulse routine.
     - medium
     - The close request steps aside while a pulse that came before the
       close waits, so routines run in the order their events came.
     - the ``prove`` task of ``formal/gnss_srv.sby`` (unbounded), the
       ``pulse_before_close`` and ``close_before_later_pulse`` assertions of
       ``kfl_gnss_srv`` in every GNSS test, ``gnss_srv_pulse_older``
   * - GF9
     - Software that clears and sets ``CTRL.EN`` every few ticks makes a
       LOAD routine after each clearing, and the LOAD, which wins the
       arbiter, ran ahead of a waiting pulse. With a change between routines
       in every other idle tick a waiting pulse could be held off until the
       next pulse overwrote it.
     - medium
     - A LOAD is requested only while no event waits, and a waiting pulse's
       routine in OFF makes the load. At most four changes between routines
       are made while events wait. Every event is granted within a stated
       number of ticks whatever software writes, and the servo asserts it.
     - ``gnss_srv_toggle_en``, ``gnss_srv_toggle_hold``,
       ``gnss_srv_toggle_ok``, ``gnss_srv_toggle_write``,
       ``gnss_srv_toggle_mixed``, ``gnss_ctl_holdoff_en``,
       ``gnss_ctl_holdoff_en_learned``, ``gnss_ctl_holdoff_ctrl``,
       ``gnss_ctl_en_off_queued``, and ``pulse_granted_in_time``,
       ``close_granted_in_time`` and ``event_loaded_in_time`` in the
       ``prove`` task of ``formal/gnss_srv.sby``
   * - GF10
     - STATUS.SUM_SAT could never be set: a window adds at most 2^16 values
       of i, each inside Y_MAX < 2^47, so the sum stays below 2^63.
     - low
     - The flag and the sum's saturation are removed. STATUS bit 7 reads 0
       and is reserved, and the mac asserts that the sum never leaves 64
       bits.
     - bit 7 read in every ``gnss_ctl`` and ``gnss_hold`` test, the
       ``window_sum_inside`` assertion of ``kfl_gnss_mac``
   * - GF11
     - Writes with no byte strobe to A_LO, A_HI, D_LO, D_HI, QERR and
       SEC_SET staged, committed, reported or loaded from present values.
     - medium
     - These actions need at least one strobe, and the unstrobed lanes of
       SEC_SET follow the update of its load tick.
     - ``gnss_ctl_nostrobe_learned``, ``gnss_ctl_nostrobe_qerr``,
       ``gnss_ctl_nostrobe_sec``
   * - GF12
     - TPS raised in OFF in the last quarter of the second was taken for a
       seconds load, and the slot closed a second time.
     - medium
     - The seconds-load test judges the previous count against the present
       quarter bound.
     - ``gnss_ctl_tps_raise``, ``a_tps_change_no_rebase`` in the ``prove``
       task of ``formal/gnss_pps.sby``

Review of the routine-order change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The change that fixed GF9 changes the servo's order of routines, so it was
read in the same way before it was taken into the specification, by a reader
who had only the requirements, the plan and the change. The change as read
cleared the change count at every grant and kept a one-deep pulse queue.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - GR1
     - Pulses of neighbouring slots two ticks apart with the close between
       them (P1, C, P2). Software clears EN one tick before P1's event, so a
       LOAD is granted in P1's own event tick, when P1 is not yet waiting.
       P1 waits six ticks, P2 overwrites it, and P1's routine is lost. Four
       change ticks alone do the same. This held before the change too.
     - high
     - The pulse queue holds two pulses, each marked when it came before the
       waiting close, and the close steps aside while the head came first.
       A third pulse cannot arrive while closes are at least TPS/2 apart, and
       the servo asserts that none does.
     - ``gnss_ctl_pair_behind_load``, ``gnss_srv_pulse_tail``,
       ``gnss_srv_toggle_tail``, ``gnss_ctl_neighbours_off``,
       ``gnss_ctl_neighbours_acquire``, and ``pulse_queue_no_overrun`` and
       ``pulse_queue_in_order`` in the ``prove`` task of
       ``formal/gnss_srv.sby`` at pulses two ticks apart
   * - GR2
     - The change count was cleared by every grant, so the second event of a
       cluster could wait for eight changes, four before the first routine
       and four after it.
     - low
     - One count, cleared only in a tick in which no event waits, so at most
       four changes are made ahead of all the events of a cluster.
     - ``gnss_srv_worst``, ``gnss_ctl_change_limit``,
       ``changes_ahead_capped`` in the ``prove`` task
   * - GR3
     - Writes of a and d at the full rate, applied as two changes, could
       use up the count and push a holdover entry past the close that must
       run in HOLDOVER.
     - low
     - No change to the design: one change applies every waiting write of a
       and d, and with one APB access every two ticks at most three changes
       can come before a holdover entry or phase jump. The specification now
       says so.
     - ``gnss_srv_toggle_write``, ``gnss_srv_toggle_mixed``,
       ``gnss_ctl_learned_replace``
   * - GR4
     - Statements that no longer held: Y_BIAS loaded at a + 8 after EN is
       cleared (a + 32 when a pulse waits), changes made in the first idle
       tick in which they are due, and the bounds of 114 and 118 ticks, which
       missed changes after a window-ending close that turn the waiting
       pulse's TRACK routine into ACQ.
     - low
     - The Latencies and ordering sections were rewritten with the bounds of
       77 ticks to the grant and 124 to the load tick for pulses from the
       front end (78 and 125 at the servo's own port).
     - ``gnss_ctl_en_off_queued``, ``gnss_ctl_latency``,
       ``gnss_srv_worst``
