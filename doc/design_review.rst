Design review
=============

The plan was reviewed before any RTL was written, by reading it against the
requirements and working concrete cases through it. A second reading later
added the cases S1 to S6. Each finding below was fixed in the specification
before the affected unit was built. The last column names the test or run that
covers the case; where that test does not exist yet, the row says so.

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
     - holdover test at P = 1 and P = 4 (not written yet)
   * - R3
     - A 2-tick GUARD was accepted: the word load fell into DARK and the dark
       conversion collided with the previous cycle's last conversion.
     - high
     - Commit rules C1, C2, C6 and C7 in ticks, checked by CHECK.
     - ``commit_rules``; assertion that load strobes fall only in GUARD
   * - R4
     - The sweep left sweep levels in the lock-in sum and ended mid-pattern,
       and with Δ = 0 the lock detector declared lock during the sweep.
     - high
     - Entry to SWEEP and ACQUIRE clears the sums, counts and lock counters
       and starts at step 0. Dwell in whole valid patterns. Lock detector held
       in SWEEP.
     - sweep tests (not written yet)
   * - R5
     - After a step of three half-widths the loop integrated onto the side
       fringe and never declared loss of lock.
     - high
     - No integration on updates above ``UNLOCK_THR``. Last-good i and d
       restored on loss of lock. The sweep finds the central fringe by peak
       level with Δ = 0.
     - plant-step test (not written yet)
   * - R6
     - With a fractional DETECT length the window held 10 or 11 samples
       depending on the fine code, which biased the lock-in.
     - medium
     - Sample counts ``N_DET`` and ``N_LAS`` are configured and scheduled from
       the window's coarse start. C4 and C5 check that the last conversion
       fits the shorter length.
     - ``edges_2000`` (counts conversions per window)
   * - R7
     - The dark correction of the laser sum counted weighted samples instead
       of the signed weight sum.
     - medium
     - Superseded by S6: the weights always balance, so no dark term is
       subtracted.
     - laser test with a dark offset (not written yet)
   * - R8
     - Conversion (about 110 ticks) plus readout (about 80) exceeded the
       170-tick interval, so 2.5 MSPS faulted.
     - high
     - The readout of one conversion overlaps the next conversion. C8 and C9
       bound timeout and readout. ``DEAD_MIN`` adds one interval.
     - ``lock_acq`` (110-tick conversion at 170-tick interval, no faults)
   * - R9
     - A 48-bit add with a per-micro-op clamp and flags in one stage needed
       about the whole 2.35 ns period.
     - medium
     - Clamp, range test and flags sit in the write stage, taken from the
       exact sum.
     - ``make synth`` setup slack
   * - S1
     - Loss of lock restored i but kept the large proportional term P, and
       holdover entry then folded it into i, so holdover ran off frequency.
     - high
     - P is set to 0 at loss of lock, after every fold and on entry to SWEEP
       and ACQUIRE.
     - holdover-after-unlock test (not written yet)
   * - S2
     - One lost conversion during the sweep shortened the central candidate's
       sum, so a side fringe won.
     - high
     - The dwell counts valid patterns only, so dropped patterns are repeated
       at the same offset and every compared sum has the same length.
     - sweep test with a lost conversion (not written yet)
   * - S3
     - The sweep stepped y itself, which moved the output word and the 1PPS
       by the sweep offset.
     - high
     - The sweep offset is a register of its own that only the interrogation
       word carries. y keeps the last-good value and its drift, and the
       winning offset is added to i at the end.
     - sweep test checking the output word (not written yet)
   * - S4
     - A commit in mid lock-in period left sums and counts of the old
       configuration in use.
     - medium
     - Apply clears both lock-in sums, both pattern registers and both
       valid-pattern counts.
     - ``commit_boundary`` (partly); loop test with a commit while locked
       (not written yet)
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
     - laser test with unbalanced settings (not written yet)
