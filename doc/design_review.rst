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
