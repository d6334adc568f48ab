Khojak-FLL test plan
====================

Khojak-FLL is tested by simulation at three levels. Unit testbenches drive
one unit through its own ports against a reference model. The control
testbench drives ``kfl_top`` over APB with a converter model and checks
registers, commits, phase edges, the time of day and the interrupts. The loop
testbench closes the frequency loop through a model of the atoms, the local
oscillator and the laser, and checks the servo against a reference model of
the design specification.

Tests are listed in ``dv/tests/*.list``, one test a line, as name, testbench
top, file list, seed and plusargs. The token ``randinit=MODULE`` asks for a
random initial state of that module. ``make test`` runs every line in the
simulator, the longest acceptance lines at the shorter lengths described
under Shortened runs, and ``make accept`` runs those lines at their full
length. ``make coverage`` runs every line again in Verilator to measure
coverage, with a few tests shortened as described under Code coverage. A
test passes when it prints ``TEST PASSED`` and exits with 0. A test that is
known to fail is listed with its cause in ``dv/tests/known_fail.txt``, and it
does not fail ``make test``, ``make accept`` or ``make coverage``.

Shortened runs
--------------

CI has two cores, so ``make test`` runs the longest acceptance lines at the
shorter lengths of ``dv/tests/short.txt``, one test a line as name, plusargs
and reason, and prints a ``shortened:`` line for each. A plusarg given there
replaces the list line's own plusarg of the same name. Only the length
plusargs that the testbenches already read are used (``CYCLES``,
``SECONDS``, ``STEPS`` and ``BEATS``), and no check is changed. A name that
is in no list, or a plusarg that its testbench never reads, fails the run.
The mutation runs take the same lengths. ``make accept`` runs only these
lines, at the lengths their lists give, which are the lengths of the
acceptance criteria, and prints their METRIC lines. It is not part of
``make ci``.

Without jitter the stamp error is the same in every beat, so 50 beats give
the mean of 1,000 exactly. With jitter the shortened bias runs place the
0.5 tag unit limit about three standard deviations of the mean out. The
shortened MAIN runs still lock and check the mean against 1 tag unit over
100 beats. The three N = 2^16 pull-in lines run until lock and keep their
full length.

.. list-table::
   :header-rows: 1

   * - test
     - ``make test``
     - ``make accept``
   * - ``dd_main_lock``, ``dd_main_lock_helper``
     - 100 measured beats
     - 1,000 measured beats
   * - ``dd_aux_sweep_0`` to ``_3``
     - 2 steps each
     - 17 steps each, so that each part repeats the first phase of the next
   * - ``dd_tag_bias_0``, ``_2``, ``_5``, ``_10``
     - 50, 100, 250 and 400 beats
     - 1,000 beats each
   * - ``edges_2000``
     - 200 cycles
     - 2,000 cycles
   * - ``pps_2000``
     - 500 seconds
     - 2,000 seconds

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - testbench
     - design under test
     - stimulus and checks
   * - ``tb_alu``
     - ``kfl_alu`` with ``kfl_arb`` and ``kfl_mul``
     - random and corner requests on all six ports, routine results, flags,
       clamps, latencies and arbitration against a model of the microcode
   * - ``tb_seq``
     - ``kfl_seq``, default and with a 4-bit tick counter
     - random durations, apply, enable and disable, phase edges, fine codes
       and guard-slot events against a model of the edge rule
   * - ``tb_syn``
     - ``kfl_syn``
     - WORD requests, grants and load ticks on time, late by zero, one and many
       ticks, and still running at the next boundary, with ``seq_fault_o``,
       the discarded cycle and the saturation bit of either clamp
   * - ``tb_srv``
     - ``kfl_srv`` with ``kfl_alu``, ``kfl_arb`` and ``kfl_mul``
     - pattern records with errors up to the 36-bit limit, mode commands,
       pattern boundaries, sequencer stops and resets, with the operands of
       ``kfl_reg`` served on the register bus and WORD requests that read y
       and the detuning, against a model of the servo sections of the design
       specification. Where the specification leaves a point open, the model
       also tries the other reading, and the log names the one the design
       follows
   * - ``tb_ctl``
     - ``kfl_top``
     - APB register map, commit rules and their timing, phase edges and
       conversion instants, 1PPS, phase step, slew, interrupts, reset
   * - ``tb_dense``
     - ``kfl_top``
     - the densest legal timing, with DEAD at DEAD_MIN and repeated commits
   * - ``tb_loop``
     - ``kfl_top``
     - closed frequency and laser loops, missing conversions, saturation,
       holdover, the reacquisition sweep and the loop transfer function

Features and tests
------------------

Sections are those of the design specification and the interface
specification.

.. list-table::
   :header-rows: 1

   * - feature
     - section
     - tests
   * - reset values, release and the first access after reset
     - Reset
     - ``reg_reset``, ``reset_mid``, ``rand_init``, ``alu_reset``
   * - access types, byte lanes, refused transfers
     - APB4, Register map
     - ``reg_reset``
   * - commit rules C0 to C13 at, inside and outside each limit
     - Commit rules
     - ``commit_rules``, ``alu_check``
   * - commit, ARMED and apply against the pattern boundary
     - Commit and apply, When requests meet
     - ``commit_boundary``, ``seq_apply``, ``seq_stopped``
   * - phase order, edge positions and fine codes
     - The Ramsey cycle
     - ``edges_2000``, ``seq_random``, ``seq_min``, ``seq_max``
   * - enable and disable of the sequencer
     - Enable and disable
     - ``seq_disable``, ``seq_stopped``, ``edges_2000``
   * - conversion schedule, readout and window sums
     - Detector front end, ADC
     - ``edges_2000`` and every ``tb_loop`` test
   * - missing conversions and discarded cycles
     - Detector front end, Errors
     - ``conv_lost_s0`` to ``conv_lost_s3``, ``las_conv_lost``,
       ``sweep_conv_lost``, ``irq_all``
   * - clock lock-in channel, SERVO, lock detector
     - Clock channel, Servo
     - ``lock_acq``, ``lock_acq_laser``, ``dark_noise``, ``temp_step``
   * - closed-loop transfer function
     - Servo
     - ``loop_tf``
   * - laser lock-in channel, LAS_SRV, DAC words and dither
     - Laser channel, Laser DAC
     - ``las_acquire``, ``las_track``, ``las_conv_lost``, ``lock_acq_laser``
   * - saturation of y, i and d and reversal out of it
     - Servo
     - ``servo_sat_reverse``, ``alu_extremes``, ``srv_d_sat``,
       ``srv_iy_sat``, ``srv_random_sat``, ``srv_random_sat_2``
   * - servo modes, command priorities, lock detector, loss of lock,
       faults and the sweep search at the servo's own ports
     - Servo, Modes
     - ``srv_modes``, ``srv_cmd_boundary``, ``srv_random``, ``srv_random_2``,
       ``srv_random_block``, ``srv_reset``, ``srv_randinit``
   * - a mode command written two ticks, one tick and zero ticks before a
       pattern's last tick, and with the sequencer stopped
     - Modes, When requests meet
     - ``mode_cmd_boundary``
   * - holdover and the drift integrator
     - Holdover
     - ``holdover_p1``, ``holdover_p4``, ``irq_all``
   * - loss of lock into holdover, last-good restore, no P term left
     - Modes, Holdover
     - ``unlock_hold`` with a forced error, and ``unlock_hold_closed``, which
       locks on the plant model with ``AUTO_HOLD`` set, steps the line by
       three half-widths and compares every holdover pattern with the
       last-good i plus the drift since, where the last P term (about 500
       LSBs) would show
   * - reacquisition sweep
     - Reacquisition sweep
     - ``sweep_step``, ``sweep_conv_lost``
   * - microcode routines, clamps, flags, latencies, arbitration
     - Shared arithmetic, Routine latencies
     - ``alu_random``, ``alu_extremes``, ``alu_edges``, ``alu_multi``
   * - synthesizer words and their load tick
     - Synthesizer words, Synthesizer ports
     - ``syn_ontime``, ``edges_2000`` and every ``tb_loop`` test
   * - WORD_SAT from the clamp of nominal + y, of the sum with x, or both
     - Synthesizer words, Errors
     - ``syn_word_sat``, and at the top level ``word_sat_inner`` (NOMINAL
       near either end of the word, DELTA 0 and nonzero)
   * - late WORD, discarded cycle and SEQ_FAULT
     - Synthesizer words, Errors
     - ``syn_late``, ``syn_late_inside``
   * - time of day and 1PPS with fine code
     - Time of day, Time of day and 1PPS
     - ``pps_2000``, ``tod_ops``
   * - first use of a new time-of-day increment, across holdover entry
       and exit
     - Time of day, Time of day and 1PPS
     - ``holdover_pps`` checks every 1PPS edge. Adding each word one update
       early or late moves the time by at most 2^-20 tick, so TPS is
       rewritten from the model to place six edges where that would change
       the tick or the fine code. A copy of the RTL whose time-of-day unit
       adds the word one update late was run with this test and failed at
       the three edges planned against that reading.
   * - phase step, seconds load, slew and the snapshot
     - Time of day
     - ``tod_ops``
   * - slew rate latched at SLEW_START, also when the command follows WORD
       or the rate is rewritten during the slew
     - Time of day
     - ``slew_rate_latch``
   * - TOD_SEC written next to a wrap, with every strobe, none, or one lane
     - Time of day, When requests meet
     - ``tod_sec_write``
   * - 1PPS fine code when a TPS below the count leaves more than one tick,
       and a pulse restarted with PPS_WIDTH 0
     - Time of day and 1PPS
     - ``pps_fine_wrap``, ``pps_width_zero``
   * - interrupts, enables and write-one-to-clear
     - Errors, Register map
     - ``irq_all``

Cover points
------------

The cover points are ``cover property`` statements in ``dv/cov/kfl_cover.sv``,
which is bound into ``kfl_top`` in the coverage build. They observe the ports
of ``kfl_top`` and the nets between its units, never a unit's internal state.
``cp_sat_d`` is bound into ``kfl_srv`` instead, on its ``d_sat_o`` port,
because no top-level test runs long enough for d to reach its limit and
``tb_srv`` does.
Each must be hit at least once over all tests. Where the event has no net of
its own, the cover module derives it from the ports as the table states.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``cp_mode_acquire``
     - the servo mode becomes ACQUIRE
   * - ``cp_mode_locked``
     - the servo mode becomes LOCKED
   * - ``cp_mode_holdover``
     - the servo mode becomes HOLDOVER
   * - ``cp_mode_sweep``
     - the servo mode becomes SWEEP
   * - ``cp_mode_idle_again``
     - the servo mode returns to IDLE from another mode
   * - ``cp_irq_lock``
     - the LOCK source fires
   * - ``cp_irq_unlock``
     - the UNLOCK source fires
   * - ``cp_irq_adc_fault``
     - the ADC_FAULT source fires
   * - ``cp_irq_holdover``
     - the HOLDOVER source fires
   * - ``cp_irq_cfg_err``
     - a commit is refused (either of the two refusal points below), which
       raises CFG_ERR
   * - ``cp_irq_seq_fault``
     - the SEQ_FAULT source fires (a late WORD), listed as known unhit
   * - ``cp_commit_armed_running``
     - ARMED is set while the sequencer runs
   * - ``cp_commit_armed_stopped``
     - ARMED is set while the sequencer is stopped
   * - ``cp_commit_refused_range``
     - an accepted COMMIT is followed two ticks later by no CHECK request,
       because a constant range check failed
   * - ``cp_commit_refused_check``
     - CHECK completes and ARMED stays 0 in the next tick, because a timing
       rule failed
   * - ``cp_stage_write_refused``
     - a write to a staging register gets PSLVERR while a commit is pending
   * - ``cp_apply_pattern_last``
     - apply is asserted in the last tick of a pattern
   * - ``cp_apply_stopped``
     - apply is asserted with the sequencer stopped
   * - ``cp_miss_dark``
     - a missing conversion whose sample instant was in GUARD (the dark
       sample)
   * - ``cp_miss_pump``
     - a missing conversion whose sample instant was in PUMP
   * - ``cp_miss_detect``
     - a missing conversion whose sample instant was in DETECT
   * - ``cp_sat_y``, ``cp_sat_i``, ``cp_sat_d``
     - Y_SAT, I_SAT or D_SAT rises
   * - ``cp_sat_ac``, ``cp_sat_al``, ``cp_sat_lz``
     - AC_SAT, AL_SAT or LZ_SAT rises
   * - ``cp_sat_word``
     - WORD_SAT rises
   * - ``cp_pps``
     - ``pps_o`` rises
   * - ``cp_tod_step``
     - a phase step is applied
   * - ``cp_slew_start``
     - SLEW_ACTIVE rises
   * - ``cp_slew_end``
     - SLEW_ACTIVE falls, at the end of its length or by SLEW_STOP
   * - ``cp_laser_toggle``
     - a dither toggle in PUMP is followed by a laser DAC load
   * - ``cp_sweep_restart_search``
     - UNLOCK fires in SWEEP without a mode change, because the best level of
       a finished search stayed under SWEEP_MIN
   * - ``cp_sweep_restart_command``
     - a SWEEP command in SWEEP clears the lock-in and restarts the search
   * - ``cp_alu_collision``
     - two or more ALU ports request in the same tick

Code coverage
-------------

``make coverage`` builds each testbench top once in Verilator with line
coverage and the cover points, runs every list line with its own seed and
plusargs in parallel, merges the data and writes ``report.txt`` with the
annotated sources in ``annotated`` into a folder per block (``build/cov/kfl``
and ``build/cov/dd``). A list line with
``randinit`` runs with a random initial state of every variable
(``--x-initial unique`` and ``+verilator+rand+reset+2``).

Only the files in ``rtl/`` are counted. Verilator marks each coverage point
as a line point (a block of statements, including the arms of an ``if`` or
``case`` that hold statements) or a branch point (an arm of an ``if`` or of a
conditional operator). Lines and branches are reported as those two counts of
points. A point is hit when any test hits it in any instance, so a unit that
is instantiated by both a unit testbench and ``kfl_top`` is counted once.

The targets are 90% of the line points and 90% of the branch points, and every
cover point hit at least once. A cover point listed as known unhit (see below)
does not fail the run, but it still misses the target. A point may be excluded
only with a reason in ``dv/cov/exclusions.txt``, one line each as
``rtl/FILE:LINE reason``. An exclusion that no longer matches a point fails
the run, so that exclusions are revisited when the RTL moves. An excluded
point that is hit is counted as covered and reported.

Verilator 5.052 never counts a ``case`` arm that returns from a function,
although it counts the same arm when it assigns a variable, so the decode
functions of ``kfl_alu`` assign their result in every arm.

Each run is given a large error limit, so that a test that reports an error
still runs to its end and writes its data. Any error line in its log fails the
run, as does a missing ``TEST PASSED``. The coverage run fails when a target
is missed, when a build fails, when a test that is not a known failure fails
or times out, or when a run writes no data. A known failure is merged when it
runs to its end, and the report names it.

Shorter runs
~~~~~~~~~~~~

Some ``tb_ctl`` tests run slowly in Verilator, because their many concurrent
waits keep its timing scheduler busy (``edges_2000`` takes about 0.4 s a
cycle). The coverage run gives them shorter lengths, listed in
``dv/cov/overrides.txt`` one test a line as name, plusargs and reason, in the
format and with the checks of ``dv/tests/short.txt`` (Shortened runs). Only
the length plusargs ``CYCLES``, ``SECONDS`` and ``CONFIGS`` are used there,
and the coverage lengths are separate from those of ``make test``.

Out-of-line tasks
~~~~~~~~~~~~~~~~~

Every testbench task is compiled out of line in the coverage build. Verilator
inlines a task at every call, and each inlined nonblocking assignment adds a
flag that is tested at every edge. The thousands of APB calls in ``tb_loop``
made it about 18 times slower, and the tests of ``tb_dd_ctl`` inlined into
one function of about 60 MB of C++, whose build took 20 to 55 minutes. The
build therefore compiles a copy of every testbench source outside ``rtl/`` in
which each task is marked ``no_inline_task``, and it fails if a task header
is not recognised. No generated file of any top is larger than 1.5 MB.

An out-of-line task that uses the variables of its module raises the
Verilator error IMPURE, and a variable that such a task writes while a
nonblocking assignment elsewhere also writes it raises BLKANDNBLK, which
Verilator does not raise in the initial block that the task was inlined into.
Both are waived in the copies alone. Every test of ``tb_dd_tag``,
``tb_dd_srv``, ``tb_dd``, ``tb_dd_ctl`` and ``tb_ctl`` was run in both builds,
and each hit the same line, branch and cover points in both, except
``dd_ctl_rand_init``, whose random initial state differs between the builds
(13 of 670 points). ``dd_main_lock_helper`` was added later and was run in the
out-of-line build alone, as were the tests of ``tb_loop``, ``tb_dense`` and
the unit testbenches of the first block. Verilator counts a combinational
block at every evaluation, so whether a point of such a block is hit can
depend on the build.

Each top is compiled at ``-O1`` with precompiled headers. The Verilator
run-time objects are the same for every top, so the first build of a block
compiles them and the other builds take copies.

Tests left out
~~~~~~~~~~~~~~

A test whose lines, branches and cover points are all reached by the other
runs can be left out of the coverage run. It is listed in
``dv/cov/omitted.txt`` one a line as name and reason, and the report names it
as "left out of coverage". A test is listed only when a coverage run without
every listed test hit the same points as a run with them. ``make test`` still
runs every test. A name in the file that is in no test list, or that is also
shortened in ``dv/cov/overrides.txt``, fails the run.

The listed tests are the 16 DDMTD lines that took more than 90 s each in the
coverage build. Each N = 2^16 pull-in takes about 12 min, because a beat at
N = 2^16 lasts 64 times as long as at N = 2^10, while NEXP enters the
detector and servo only as masks and shifts, so the pull-ins at N = 2^10
reach the same points. The others are the N = 2^14 pull-ins, ``dd_main_lock``,
``dd_main_lock_helper``, the four parts of the AUX sweep and the four
deglitcher bias lines, each of whose points is reached by one or two shorter
lines named in the file. A run of all 113 DDMTD lines
(``python3 dv/coverage.py --block dd --jobs 3``) took 6,150 s of run time,
and its merged data and that of the 97 lines left gave the same figures: 262
of 262 line points, 299 of 299 branch points and 59 of 61 cover points. No
line of the first block is left out, because none takes more than about 45 s.

Known unhit cover points
~~~~~~~~~~~~~~~~~~~~~~~~

A cover point that no test reaches yet is listed in ``dv/cov/known_unhit.txt``
with its reason, one a line as ``cp_NAME reason``. It is reported as a known
issue and does not fail the run, in the same way as a test in
``dv/tests/known_fail.txt``. A listed point that is hit is reported, so that
it can be taken off the list. A point that is neither hit nor listed fails the
run, as does a listed name that is not a cover point.

SEQ_FAULT cannot be raised at the top level in an accepted configuration,
because a late WORD needs a configuration that CHECK refuses (design
specification, Synthesizer words). ``cp_irq_seq_fault`` is kept and listed as
known unhit. The late WORD, the discarded cycle and ``seq_fault_o`` are checked
at the unit level by ``syn_late`` and ``syn_late_inside`` in ``tb_syn``.

Coverage results
~~~~~~~~~~~~~~~~

Measured by ``python3 dv/coverage.py --block kfl --jobs 2``, the first step of
``make coverage``, from an empty build folder under ``taskset`` on 2 cores of
an otherwise lightly loaded machine.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - line points
     - 90%
     - 99.0% (388 of 392, 1 excluded)
   * - branch points
     - 90%
     - 97.6% (533 of 546, 2 excluded)
   * - cover points hit
     - all 36
     - 33, the other three listed as known unhit
   * - wall time, ``JOBS=2``
     - half an hour in CI for every step
     - 449 s (860 s of processor time)

The longest runs are ``tod_ops`` (about 45 s) and the shortened
``edges_2000`` and ``lock_acq_laser`` (about 35 s each).

The shorter lengths were compared once with longer runs of the same tests in
Verilator (``edges_2000`` with 500 cycles, ``pps_2000`` with its full 2,000
seconds and both ``edges_rand`` lines with their full 40 configurations). The
two sets of runs hit the same line, branch and cover points. ``edges_2000`` was
not run at its full 2,000 cycles in Verilator.

DDMTD block
-----------

The DDMTD block is tested at the top level by ``tb_dd``, which drives
``kfl_dd_top`` over APB and closes both loops through oscillator models. No
sampled clock is toggled in the simulation. At every helper edge the
testbench computes each channel's level from real-valued phases, as a square
wave of the channel's phase plus Gaussian jitter on fixed seeds. REF has its
own frequency offset and phase steps, FB comes from an oscillator tuned by
the MAIN DAC word with a first-order response (100 ns), and AUX is REF delayed
by a programmed time. The helper clock is either exactly f·N/(N+1) or comes
from an oscillator tuned by the HELPER DAC word, and it can be stopped. A
plant gain G gives each oscillator's tuning in tag units per DAC LSB per beat.

The reference model (``dv/ddmtd/kfl_dd_model_pkg.sv``) is written from the
design and interface specifications. It runs the deglitcher of each channel
on the very samples that the testbench drove, and the pairing, errors,
periods and AUX blocks of the phase detector, so stamps, E_H, F_H, E_M, F_M
and AUX_MEAN are predicted exactly, with jitter included. The only constant
taken from the design is the offset of its tag counter, learned once from
STAMP0 and then predicted from each helper reset release. Loop behaviour is
judged against the oscillator phases that the model measures and against the
closed-loop response that ``dv/ddmtd/dd_loop_tf.py`` computes with SciPy.
The model of ``tb_dd`` does not predict DAC words. They are predicted tick
by tick by the servo's own testbench (Servo unit below).

Tests are in ``dv/tests/dd_top.list`` and run with ``--block dd``. Unless a
line says otherwise the input clocks are at 125 MHz, N = 2^10, GLITCH is 8
and there is no jitter.

Simulation has no metastability. A line that passes ``+define+KFL_SYNC_JITTER``
compiles every ``kfl_sync`` with a model of it, in which a first-stage bit
whose input has changed settles at that edge or, by a random draw from the
run's seed, at the next one. The progress assertions of ``kfl_dd_cdc`` then
allow one more edge for each synchronizer. The coverage build compiles a
line's defines into a build of its own, so such a line runs there with the
model too. ``+define+KFL_DD_FOUR_CH`` builds the testbench and the block with
four channels.

.. list-table::
   :header-rows: 1

   * - feature or finding
     - section
     - tests
     - checks
   * - register reset values
     - Register map
     - ``dd_reg_reset``
     - every register, both DAC ports and STATUS with the helper domain in
       reset and after it
   * - refused transfers, byte lanes, reserved bits, read-only and write-only
       registers
     - APB4, Register map
     - ``dd_reg_access``
     - PSLVERR on unmapped and misaligned addresses, on each field range and on
       TAG_CFG while tagging, with no effect; range check after the strobes
   * - stamps, errors, periods and AUX blocks
     - Phase read-back, AUX phase
     - ``dd_stamps``, ``dd_stamps_jitter``, ``dd_stamps_randinit``
     - every beat's STAMP0 to STAMP2, E_H, F_H, E_M, F_M and each AUX_MEAN
       exactly as the model gives them
   * - AUX phase over one period, 3 ps rms at N = 2^14
     - AUX phase
     - ``dd_aux_sweep_0`` to ``dd_aux_sweep_3``
     - every 64-sample block mean within ±2 tag units of the ideal phase,
       equal to the model's block mean, and continuous across the wrap
   * - MAIN lock from 5 ppm and phase error over 1,000 beats at N = 2^14
     - Servo
     - ``dd_main_lock``, ``dd_main_lock_randinit``
     - lock declared and M_LOCK raised, mean phase error within ±1 tag unit
       of SP_M, no loss of lock
   * - MAIN lock from 5 ppm with HELPER locked on its oscillator, 1,000 beats
       at N = 2^14
     - Servo
     - ``dd_main_lock_helper``
     - HELPER locks from 0.65 of its capture range with HELPER_EXT 0, then
       MAIN is enabled and declares lock. H_LOCK and M_LOCK raised, stamps and
       errors exact over four beats, mean phase error within ±1 tag unit of
       SP_M, both loops locked in PHASE throughout with no H_UNLOCK, M_UNLOCK,
       LOS or HOLDOVER, SP_M_NOW at the target
   * - phase-step response of each loop
     - Servo
     - ``dd_step_helper``, ``dd_step_main``
     - each error after a 100 tag unit REF step within 3 tag units plus 5% of
       the step of the SciPy response
   * - setpoint move of half a period
     - Servo, Interrupts
     - ``dd_slew``
     - no move of SP_M_NOW above SLEW, MAIN locked throughout, SHIFT_DONE,
       mean error against the new setpoint within ±1 tag unit
   * - D1, pull-in at the edges of the capture range and beyond it
     - Servo
     - ``dd_pull_in_*`` for N = 2^10, 2^14 and 2^16
     - HELPER locks from ±0.95 of 1/(4N), and from 3.6 times beyond it with
       the helper fast, through SEARCH
   * - D2, helper-domain reset alone mid-traffic
     - Collisions and ordering
     - ``dd_helper_reset``
     - NEXP 11, GLITCH 6 and LOS_BEATS 3: HELPER_READY falls with every
       channel LOS, stamps and errors exact again after it, both loops relock
   * - D3, REF lost soon after lock with a large P term
     - Loss of signal and the watchdog
     - ``dd_ref_loss``
     - HOLD within LOS_BEATS·N helper cycles of the last REF stamp, HOLDOVER
       and LOS raised, no MAIN DAC step above one LSB, relock after REF returns
   * - REF back while the MAIN holdover ramp still runs
     - Servo, Update latencies
     - ``dd_ref_back_mid_ramp``
     - a FB phase jump of N/8 before the last MAIN update ahead of the REF
       loss leaves the word at least 30 LSB from the hold target, with
       HOLD_STEP 250, and REF returns a third of the way down the ramp: MAIN
       stays in HOLD with REF's LOS clear and at least one FB update dropped,
       every load from the last PHASE update on moves one LSB towards
       BIAS + avg / 2^24, with avg as M_AVG reads it in HOLD, ramp loads
       exactly HOLD_STEP ticks apart, M_MODE FREQ from the tick after the
       strobe of the load that reaches the target, relock
   * - search while REF is lost, with helper-domain resets in LOS
     - Search, Loss of signal
     - ``dd_search_steps``
     - HELPER in FREQ with REF stopped, LOS_BEATS 2 and the metastability
       model on: in each of nine rounds of three LOS times exactly three
       search steps, the k-th within 64 helper cycles after the last REF
       stamp plus k·LOS_BEATS·N in the first round, or within 256 after the
       helper reset release plus k·LOS_BEATS·N in the others, none during a
       helper-domain reset taken after the third expiry with REF in LOS, and
       HELPER in FREQ with REF's LOS bit set at the end of each round
   * - AUX_CH changed during a block, four channels
     - AUX phase, Collisions and ordering
     - ``dd_aux_ch_change``
     - AUX_EXP 1 and 0, channels 2 and 3 at 2 ppm from REF and a third of a
       cycle apart, AUX_CH from 2 to 3 and back with the access phase stepped
       from 10 ticks before to 24 after the predicted arrival of an
       old-channel stamp: no AUX_MEAN from the old stamp when the write comes
       before its arrival, and the next three blocks equal to the model's
       blocks of the new channel's own stamps
   * - D4, system reset alone mid-traffic, one dropped beat while locked
     - Collisions and ordering
     - ``dd_system_reset``, ``dd_drop_beat``
     - registers back to reset with the helper domain running, HELPER in FREQ
       at once moves its word by at most 8 LSB; after a dropped REF beat no
       LOS, no HOLD, no interrupt and no DAC step above the steady ones
   * - D5, helper clock stopped mid-traffic
     - Loss of signal and the watchdog
     - ``dd_helper_stop``
     - HELPER_LOST within WD_TICKS of the last stamp, MAIN in HOLD, every
       channel LOS, LOS and HOLDOVER raised, relock after the clock returns
   * - access in the first tick after the system reset
     - APB4
     - ``dd_apb_first_tick``
     - no transfer completes during the reset, and a write whose access phase
       is the first tick after the release completes and takes effect
   * - integrator saturation with the error reversing sign
     - Servo
     - ``dd_sat_helper``, ``dd_sat_main``
     - each integrator reaches 2^39 - 1 in FREQ with I_SAT, the DAC word
       stops at 65535, and both leave the limit on the updates after the
       error reverses

Two checks are narrowed on purpose. E_M is compared only while SP_M_NOW
equals the SP_M target, because the model does not step sp_m update by
update. A DAC strobe is not checked at the first clock edge of a reset,
because a flop of the random initial state whose reset net starts low sees
no reset edge before it.

At full length ``dd_main_lock``, ``dd_main_lock_helper`` and each part of
the AUX sweep are the longest lines, at 1.5 to 2.5 minutes of processor time
each, so ``make test`` shortens them (Shortened runs). There the longest
lines are the three N = 2^16 pull-in lines, at about 40 to 60 s each.

The step tests need the responses written by
``python3 dv/ddmtd/dd_loop_tf.py --loop helper --out build/dd_loop_tf/helper.txt``
and the same with ``--loop main``. A test that cannot read its file fails.

``tb_dd`` does not predict DAC words or check the saturation bits, the first
ramp load after a HOLD entry, the counters or the interrupt enables. The
servo's own testbench predicts DAC words and ramp loads tick by tick
(``dd_srv_*``), and ``tb_dd_ctl`` checks the saturation bits
(``dd_ctl_loop_corners``), the overrun and glitch counters with TAG_ERR and
COUNT_CLEAR (``dd_ctl_counters``, ``dd_ctl_count_clear``), the interrupt
enables and ``irq_o`` (``dd_ctl_irq_los``, ``dd_ctl_irq_loops``) and an access
in the first tick after the helper-domain reset (``dd_ctl_helper_reset``).

Control plane
~~~~~~~~~~~~~

``tb_dd_ctl`` drives ``kfl_dd_top`` over APB with the loops off, or with zero
gains where a loop event is needed, so every DAC word is predicted exactly.
Each input is a plain toggling clock whose period is ``BEAT`` units of 7 ps,
and the helper clock has ``BEAT + 1`` units, so every input beats against the
helper with a period of exactly ``BEAT`` helper cycles (1,000 unless a line
says otherwise). Input edges sit 3 ps off the helper lattice and never meet a
helper edge. Each channel has its own phase and high time, can be stopped
low, and the helper clock can be stopped while it keeps its lattice. With a
beat of 1,000 cycles the registers read a frequency error of 1,000 - N, so
NEXP is visible in F_H.

The register model (``dv/ddmtd/kfl_dd_reg_model_pkg.sv``) is written from the
interface specification. It holds the register map with masks, reset values
and access types, applies byte strobes and the field ranges to the merged
word, and decides each PSLVERR. It runs the deglitcher, flags and LOS timer of
each channel on the samples that the mixer took, tags each sample at helper
edge k as (k - 3) mod 2^20 from the helper reset release, models the stamp
crossing through a system reset, and pairs stamps into E_H, F_H, E_M, F_M and
AUX blocks. Read-back is compared at helper slots where no stamp is in
flight. Monitors check ``pready_o`` against the system reset release in every
tick, both DAC ports against the modelled loads in every tick, ``prdata_o`` at
0 outside a read access phase and after a refused transfer, and ``irq_o``
in the tick after every IRQ_STATUS read and whenever IRQ_EN has been 0 for two
ticks.

Tests are in ``dv/tests/dd_ctl.list``. Each runs in a few seconds.

.. list-table::
   :header-rows: 1

   * - test
     - section
     - stimulus and checks
   * - ``dd_ctl_reg_reset``
     - Register map
     - every register at its reset value with the helper domain in reset and
       after it, DAC words 0x8000, ``irq_o`` low
   * - ``dd_ctl_hset_busy``
     - Tagging
     - HSET_BUSY as reset value, while a bundle waits for the helper domain
       in reset, and two and five ticks after each change of TAG_EN
   * - ``dd_ctl_reg_access``
     - APB4, Register map, DAC ports
     - all ones, all zeros, every single bit flip and each byte lane alone on
       every read-write register, 800 random writes with random strobes, writes
       to read-only registers, CMD and IRQ_RAW with nothing set, BIAS loads
       of each DAC word in the second tick after the access, SP_M_NOW against
       SP_M modulo N, ``pprot_i`` ignored; with both loops enabled but no
       update, no load on entry to FREQ or on a BIAS write, SP_M_NOW held with
       SLEWING, and BIAS loaded in the second tick after ENABLE clears
   * - ``dd_ctl_reg_errors``
     - APB4, Register map
     - a read of every byte address and a write to every unmapped or
       misaligned one with no effect, each field range just outside and at
       its limits with lanes that do and do not cover the field, TAG_CFG
       refused while tagging with the helper domain still on the old N
   * - ``dd_ctl_apb_reset``
     - APB4, Collisions and ordering
     - system resets with a read and a write held in the access phase through
       the reset, and with a read, a refused read and a write whose setup is
       the last tick of the reset, each completing in the first tick after it
   * - ``dd_ctl_sys_reset``
     - Collisions and ordering
     - system reset alone for two beats with tagging at NEXP 11: DAC ports at
       0x8000 without a load during it, one load of 0x8000 after it,
       HELPER_READY right after it, STAMP registers 0 until tagging is enabled
       again, tags that continue the helper count, the dropped stamps counted
       as OVERRUNS with TAG_ERR, no update from a stale stamp, W1C of TAG_ERR
       on its own byte lane with ``irq_o`` falling two ticks later
   * - ``dd_ctl_helper_reset``
     - Collisions and ordering, Clocks and resets
     - helper-domain reset alone mid-beat with NEXP 11, GLITCH 20 and
       LOS_BEATS 3, and an AUX input of 25 ones per beat that gives stamps only
       with GLITCH at most 25: LOS of every channel with the interrupt,
       register traffic and a refused TAG_CFG write during the reset,
       HELPER_READY timing, exact stamps and errors after it, LOS of FB
       3·2048 cycles after its last stamp, HELPER_READY 0 in the tick before
       the second system edge after helper edge 3 and 1 from that edge, and
       TAG_EN written in the first tick in which HELPER_READY is 1
   * - ``dd_ctl_helper_reset_stamp``
     - Collisions and ordering
     - helper-domain resets 2.5 to 9.5 helper cycles after the edge of the
       sample that closed a REF window: STAMP0, E_H and F_H either with that
       stamp or without it, never in between, and no update from the first
       stamp after the reset
   * - ``dd_ctl_helper_reset_in_los``
     - Loss of signal and the watchdog, Collisions and ordering
     - REF and FB stopped until both read LOS, AUX disabled with its input
       running, the LOS interrupt cleared, then a helper-domain reset: no LOS
       interrupt and ``irq_o`` low, exact read-back after the release
   * - ``dd_ctl_bundle_collisions``
     - Tagging, Collisions and ordering
     - TAG_EN set, cleared, TAG_CFG changed and TAG_EN set again within nine
       ticks, and a helper-domain reset two ticks after TAG_EN is set: the
       helper domain ends with the latest settings, seen in the LOS time of a
       stopped input (LOS_BEATS·N)
   * - ``dd_ctl_irq_los``
     - Loss of signal and the watchdog, Interrupts
     - LOS of AUX without input and of REF stopped mid-traffic against the
       model's LOS time, IRQ_EN set while the raw bit is set with ``irq_o``
       two ticks later, W1C without and with the bit's lane, no interrupt when
       TAG_EN is cleared or for a channel disabled in CH_EN
   * - ``dd_ctl_counters``
     - Counters, Interrupts
     - GLITCH 200 against AUX high times of 100 cycles, so windows are
       abandoned, three times, then overruns from a long system reset with
       TAG_ERR, COUNT_CLEAR without its lane and with it, EVENTS at 0 in the
       second tick after the clear
   * - ``dd_ctl_count_clear``
     - Counters, Collisions and ordering
     - the tick in which a glitch stamp is counted, found from the first
       EVENTS read that shows it and checked on a second stamp, then
       COUNT_CLEAR with the tick between its access phase and its effect one
       before, on and one after that tick: the count reads 1, 1 and 0
   * - ``dd_ctl_irq_aux``
     - AUX phase, Interrupts
     - AUX blocks of 4 and 8 samples with AUX_DONE, a block restarted by a new
       AUX_EXP and not by the same value, and an AUX phase of -N/2
   * - ``dd_ctl_aux_ch_change``
     - AUX phase, Collisions and ordering
     - four channels, AUX_EXP 0, 1 and 3, channel 3 at 0, +1, -1 and 340
       helper cycles from channel 2, AUX_CH from 2 to 3 and from 3 to 2 with
       the write stepped over nine ticks around an old-channel stamp (216
       cases): AUX_MEAN, AUX_COUNT and AUX_DONE against the model at every
       beat until the first block after the change is done, whose samples
       are the new channel's stamps taken from the tick the write takes effect
   * - ``dd_ctl_aux_ch_los``
     - AUX phase, Loss of signal
     - four channels, the new or the old AUX channel stopped and AUX_CH
       written at ticks stepped around its LOS rise, with the other channel's
       stamp near that tick (128 cases): the AUX blocks and AUX_DONE against
       the model, and ``irq_o`` three ticks after the LOS rise
   * - ``dd_ctl_aux_nexp_change``
     - Collisions and ordering
     - four channels, TAG_EN cleared at ticks stepped around a REF or a
       channel-3 stamp and NEXP toggled between 10 and 11 two ticks later,
       while stamps still arrive from the crossing: read-back with tagging
       off, then E_H, F_H, E_M, F_M, the STAMP registers and the AUX blocks
       at the new N against the model
   * - ``dd_ctl_helper_lost``
     - Loss of signal and the watchdog
     - helper clock stopped for six beats with WD_TICKS 12,000: ``irq_o``
       for HELPER_LOST against the last REF stamp, every channel LOS,
       HELPER_LOST cleared by the next REF stamp, which gives no update; no
       HELPER_LOST with WD_TICKS 0, nor with REF stopped while FB runs;
       HELPER_LOST cleared by a helper-domain reset during the stop and by
       clearing TAG_EN
   * - ``dd_ctl_wd_enable``
     - Loss of signal and the watchdog
     - WD_TICKS 700 written while the watchdog is off and the helper clock
       has been stopped for 2,100 ticks: HELPER_LOST reads 0 three and
       WD_TICKS + 1 ticks after the access phase and 1 from WD_TICKS + 2,
       IRQ_RAW.LOS 0 at WD_TICKS + 3 and 1 at WD_TICKS + 4, ``irq_o`` from
       WD_TICKS + 5
   * - ``dd_ctl_wd_lower``
     - Loss of signal and the watchdog
     - helper clock stopped, then WD_TICKS lowered below the count since the
       last stamp, and to one below, equal to, one above and two above a
       count started by the write that enabled the watchdog: HELPER_LOST
       reads 1 in the second tick after the access phase, except at two
       above, where it reads 0 there because the count reaches the limit one
       tick later, and ``irq_o`` rises three ticks after HELPER_LOST
   * - ``dd_ctl_irq_loops``
     - Interrupts
     - H_LOCK, H_UNLOCK, M_LOCK with HELPER_EXT, SHIFT_DONE with SLEW 0,
       M_UNLOCK and HOLDOVER from the HOLD bit, with zero gains and wide
       thresholds, each with its enable, ``irq_o`` and W1C
   * - ``dd_ctl_wide_values``
     - Wide values, DAC ports
     - HELPER in FREQ with Kf of 2^24 - 1 at N = 2^12, so i moves by more
       than 2^32 per update until it saturates: H_I_HI returns the word
       latched by the previous H_I_LO read, also after a refused read of and a
       write to H_I_LO, H_I_LO and H_I_HI match i, H_DAC and the DAC port match
       BIAS plus i / 2^24, I_SAT, and all cleared when HELPER goes off; MAIN in
       FREQ integrates one F_M of 300 from a step of FB, and its reads leave
       H_I_HI alone
   * - ``dd_ctl_w1c_collision``
     - Collisions and ordering, Interrupts
     - LOS raised by helper resets at a fixed phase of the system clock: the
       raw bit reads 0 and 1 around the tick that ``irq_o`` gives, a W1C in
       the event tick leaves it set and one a tick later clears it;
       HELPER_READY reads 1 in the tick after the reset falls and 0 from the
       second system edge after it
   * - ``dd_ctl_same_tick``
     - Collisions and ordering
     - REF, FB and AUX on one phase, so their stamps arrive in one tick: E_M
       and AUX_MEAN of the same beat's REF stamp; FB and AUX moved ahead of
       REF then pair with the previous REF stamp
   * - ``dd_ctl_tagging_n10``, ``dd_ctl_tagging_n13``, ``dd_ctl_tagging_n16``
     - Phase read-back
     - stamps, errors, periods and AUX blocks on every beat at N = 2^10,
       2^13 and 2^16, SP_H and SP_M changed every five beats, tagging off and
       on again
   * - ``dd_ctl_rand_init``
     - Clocks and resets
     - random initial state of ``kfl_dd_top``, then every reset value and
       five beats of exact read-back

A few points are open in the specification and are tested as read here.
Clearing TAG_EN is taken as no LOS interrupt, because a channel counts as
enabled only while TAG_EN is 1. A stamp delivered after a system reset while
TAG_EN is 0 is ignored, so STAMP registers stay 0. While MAIN is off, SP_M_NOW
follows a change of NEXP. A TAG_CFG write with no byte lane strobed while
tagging, and a BIAS write with no lane strobed, are not made. Not covered
here: the saturation of the event counters at 0xFFFF, an SP_H write in the
tick in which a REF stamp is taken, and a stamp arriving while others wait.

Tagger unit
~~~~~~~~~~~

``tb_dd_tag`` tests the helper-domain units without the rest of the block.
It holds ``kfl_dd_hctl``, one ``kfl_dd_tag`` and one stamp ``kfl_dd_cdc`` per
channel towards the system clock, the settings ``kfl_dd_cdc`` in the other
direction, both reset synchronizers and the ``kfl_sync`` of the levels, all
wired as in ``kfl_dd_top``. The testbench stands in for the register block.
It sends the settings bundle after its reset, on every change and when the
synchronized ``helper_ready`` rises while tagging is enabled, and holds it
valid until the crossing takes it. Each input is a 125 MHz square wave with
its own phase and Gaussian edge jitter on a fixed seed, and the helper clock
is exactly f·N/(N+1). The level at every helper edge is computed from these
parameters and driven between edges. Unless a test says otherwise the helper
clock has a period of 8 ns and the system clock one of 2.353 ns.

The reference model (``dv/ddmtd/kfl_dd_tag_model_pkg.sv``) is written from
the design specification. It runs the deglitch window, the flags and the LOS
timer of each channel on the samples that were driven, with the run level,
settings, counter and crossing ready that the tagger sampled at each edge. It
predicts ``stamp_valid_o``, ``stamp_o``, ``los_o`` and ``los_toggle_o`` in
every helper cycle, and ``stamp_o`` is also checked while it holds. The helper
control is checked on its own, with the tag counter against the helper edge
numbering of the interface specification and ``up_o``, ``set_o`` and
``run_o`` against the bundles delivered. Further checks do not depend on the
model. Every clean stamp is the first sample at or after the jitter-free edge
that the clock parameters give, and clean stamps are N apart. The tag of
every stamp is (k - 3) mod 2^20 for its sample at helper edge k, and the flags
of every stamp are exactly those of the events since the latest stamp taken.

Each crossing is checked against the outcomes that its section gives. Every
accepted word arrives once, whole and in order. Only a word in flight at a
reset of either side may be lost. After a destination reset the latest word
may arrive once more, and it must arrive again when the reset came before
any source clock edge after the edge that delivered it or cut its valid
cycle. Outside resets a stamp arrives in the tick after the third or fourth
system edge after its accept, and the stamp crossing is ready again within 10
helper cycles. The settings crossing is ready again within 58.8 ns at a 5 ns
helper clock and within the same number of helper cycles at a slower one.
Neither crossing is ready in its reset or in the first two cycles after it,
neither delivers while its destination is in reset, and the synchronized
levels follow the helper levels two system edges later.

Tests are in ``dv/tests/dd_tag.list``. Unless a line says otherwise N is
2^10 and there is no jitter. Every test ends by printing its cover counts,
and a test fails when its own scenario was not reached.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked and reached
   * - ``dd_tag_clean_n10``, ``dd_tag_clean_n14``, ``dd_tag_clean_n10_200m``,
       ``dd_tag_clean_n10_50m``
     - clean edges at N = 2^10 and 2^14, and with the helper clock at
       200 MHz and 50 MHz
     - exact stamps N apart on every beat, gap flag on the first stamp only,
       crossing timing
   * - ``dd_tag_clean_short_beat``, ``dd_tag_clean_long_beat``
     - helper offsets of +240 and -244 ppm at N = 2^10, beat periods of 0.8N
       and 1.33N at the edges of the capture range
     - exact stamps on every beat
   * - ``dd_tag_jitter_1`` to ``dd_tag_jitter_4``
     - 20 to 60 ps rms jitter with GLITCH drawn from 2 to 24 by the seed, N up
       to 2^12
     - stamps equal to the model through repeated windows
   * - ``dd_tag_abandon``
     - single ones placed in the low half of the beat and at both sides of
       the N/4 limit
     - abandoned windows, glitch and gap flags on the next stamp, a window
       that closes at index N/4 - 1 and one abandoned there one sample short
   * - ``dd_tag_los``, ``dd_tag_los_2``, ``dd_tag_los_7``,
       ``dd_tag_los_long_beat``, ``dd_tag_los_2_long_beat``
     - one missed beat, then one channel stopped low and one high for several
       LOS times, LOS_BEATS drawn by the seed, 2, 4 and 7, beat periods of N
       and 1.33N
     - LOS exactly LOS_BEATS·N cycles after the last stamp, a toggle every
       LOS time, LOS cleared with the next stamp, which carries gap. One
       missed beat gives LOS only when two beat periods exceed the LOS time
   * - ``dd_tag_overrun_slow``
     - system clock slowed to 300 helper cycles, so a handshake spans beats
     - dropped stamps, overrun and gap flags on the next stamp taken, flags
       cleared after it
   * - ``dd_tag_overrun_reset``
     - system reset held for six beats
     - exactly one stamp per channel taken during the reset and delivered
       after it, the others dropped, overrun and gap on the first stamp after
       tagging is enabled again
   * - ``dd_tag_reset_sys``
     - system reset alone, 0 to 12 ticks after a stamp accept and right after
       a delivery
     - no half transfer, no word twice except the allowed second delivery,
       which is required and seen when the reset comes before the source
       could see ack
   * - ``dd_tag_reset_hlp``
     - helper reset alone, 0 to 11 cycles after a stamp, with NEXP 11,
       GLITCH 6 and LOS_BEATS 3
     - counter restart, settings at their reset values and no stamp until the
       resent bundle arrives, then the programmed settings, gap on each first
       stamp
   * - ``dd_tag_reset_hset``
     - resets of either side while a bundle is in flight and right after its
       delivery
     - bundle lost only when in flight, delivered again when required, and
       the programmed settings in use after each reset
   * - ``dd_tag_enable``
     - random channel enables and TAG_EN while other channels run, GLITCH 200
     - windows cut by run falling without a stamp or glitch flag, LOS low after
       an idle edge, gap after run low, running channels not restarted
   * - ``dd_tag_limits_low``, ``dd_tag_limits_high``
     - NEXP 3 and 31, GLITCH 1 and 255, LOS_BEATS 1 and 7
     - settings taken at their range limits, N = 2^16 at the top
   * - ``dd_tag_randinit_tag``, ``_hctl``, ``_cdc``, ``_sync``
     - 15 ps rms jitter, a system reset and a helper reset, each from a random
       initial state of one module
     - as above
   * - ``dd_tag_bias_0``, ``_2``, ``_5``, ``_10``
     - 0, 2, 5 and 10 ps rms at N = 2^14, GLITCH 32, 48, 96 and 192, 1,000
       beats on each channel
     - mean stamp error within ±0.5 tag unit

The deglitcher bias is the mean, over 1,000 beats, of the stamp error against
the jitter-free beat edge that the model computes from the clock parameters.
A clean stamp k is the first sample at or after the edge, so it places the
edge in the helper cycle that ends at sample k. The error is measured from
the middle of that cycle, k - 1/2. Measured from the edge itself, every mean
is larger by 0.5 tag unit (``mean_from_edge`` on each METRIC line), because a
clean edge then gives an error between 0 and 1. GLITCH is at least eight
times the rms jitter in tag units, so that no stray one opens a window. The
figures below were measured by ``make accept`` (``make test`` runs 50, 100,
250 and 400 beats).

.. list-table::
   :header-rows: 1

   * - jitter (ps rms)
     - mean error, channels 0, 1 and 2 (tag units)
     - rms error (tag units)
   * - 0
     - 0.223, 0.438, 0.351
     - 0.22 to 0.44
   * - 2
     - 0.009, 0.057, -0.002
     - 1.47 to 1.53
   * - 5
     - 0.038, -0.020, -0.024
     - 2.36 to 2.51
   * - 10
     - -0.023, 0.029, 0.135
     - 3.33 to 3.50

At 0 ps the error of every beat is the same, set by the input phase that the
seed draws.

Where the specification leaves a point open, the testbench takes the
following readings. The helper-domain reset leaves only the gap flag set. A
flag that an event sets at the edge where a taken stamp clears the flags
stays set, as the rule for the first stamp after ``run_i`` rises requires.
``run_o`` changes in the same cycle as ``set_o``. The LOS timer counts from
the last edge with ``run_i`` at 0 as from a stamp.

Servo unit
~~~~~~~~~~

``tb_dd_srv`` tests ``kfl_dd_srv`` together with ``kfl_dd_mac``, wired as in
``kfl_dd_top``. The testbench stands in for the phase detector and the
register block. It sends update records on the HELPER and MAIN ports, drives
the loss levels and search pulses, changes the settings between and during
updates and gives BIAS strobes. The AUX port of the mac is idle or carries
random AUX micro-ops, so that the loops meet back-pressure at the grant.

The reference model (``dv/ddmtd/kfl_dd_srv_model_pkg.sv``) is written from
the Servo and Shared arithmetic sections of the design specification and the
Update latencies and DAC ports sections of the interface specification. It
runs both loops and the mac tick by tick: the update queue, the action taken
in each tick between updates, the grant by priority, the fixed latency of
each operation, the results of its micro-ops, the mode rules with their
counts, the hold ramp and the setpoint slew. In every tick the testbench
compares the following with the model:

* both DAC words and load strobes, the update ready outputs and the mac
  request valids and grants;
* mode, lock, i, avg, the status DAC word and I_SAT, OUT_SAT, AVG_SAT and
  DAC_SAT of each loop;
* the LOCK, UNLOCK, HOLDOVER and SHIFT_DONE events, ``sp_m_o`` and SLEWING.

At each grant the request fields that the operation uses are compared with
the settings of that tick. Each mac response, AUX included, is compared with
the result computed from the request that was granted. Two checks do not use
the model. No load in HOLD moves the word by more than one LSB, and loads in
HOLD are at least HOLD_STEP ticks apart while HOLD_STEP is unchanged. Each
move of ``sp_m_o`` is at most SLEW tag units the short way modulo N, or ends
on the target.

Tests are in ``dv/tests/dd_srv.list``. Every test prints its scenario counts
and fails when its own scenario was not reached.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked and reached
   * - ``dd_srv_basic``
     - BIAS after reset and by strobe in OFF, updates in OFF, dropped updates
       with ``freq_ok`` or ``phase_ok`` at 0, both loops and back-to-back
       updates, ENABLE cleared during an update and while idle
     - first load after reset, BIAS loads, drops, queue ready, grant order
   * - ``dd_srv_handover``
     - FREQ_THR ± 1 with both signs, FREQ_CNT - 1 passes and a miss, FREQ_CNT
       of 0, 1 and 255, FREQ_CNT lowered during an update, MAIN with HELPER
       unlocked, locked, OFF, and with and without HELPER_EXT
     - FREQ to PHASE exactly at the FREQ_CNT-th pass, MAIN only with HELPER
       locked or with HELPER_EXT and HELPER OFF, count held at 255
   * - ``dd_srv_lock``
     - LOCK_THR and UNLOCK_THR ± 1 with both signs, LOCK_CNT and UNLOCK_CNT
       - 1 hits and a miss, limits of 0 and 1, thresholds of 0 and 65535 with
       errors of ±2^16, LOCK_CNT lowered during an update, for each loop
     - lock and unlock exactly at the counts, LOCK and UNLOCK events, avg set
       to i at lock, FREQ with i and the word kept after unlock
   * - ``dd_srv_sat``
     - each loop with both polarities: i driven to both limits in FREQ and in
       PHASE and the error reversed, u clamped by P with i inside its range,
       the word at 0 and 65535 by BIAS, avg brought to both limits
     - I_SAT, OUT_SAT and DAC_SAT at both ends, integration held while HI or
       LO pushes further and resumed when the error reverses
   * - ``dd_srv_hold``
     - HOLD by its bit with HOLD_STEP of 0, 1, 2, 3, 7 and 425, HOLD_STEP
       changed during a ramp, REF lost during a ramp, holdover on REF loss,
       REF lost during an update, no holdover unlocked or with HOLD_EN 0,
       HELPER frozen, ENABLE cleared during a ramp, a target clamped at 65535
     - hold target 7 ticks after the mode change, first load HOLD_STEP + 1
       ticks after it, one LSB per load towards ``dac(avg)``, HOLDOVER, FREQ
       from i = avg at the end
   * - ``dd_srv_hold_exit``
     - HOLD bit cleared or REF back during a ramp and before the hold target,
       updates sent meanwhile
     - HOLD kept and updates dropped until the word reaches the target, then
       FREQ from i = avg
   * - ``dd_srv_search``
     - search pulses for each loop with both polarities and signs of SEARCH,
       long pulses, pulses behind a running and a waiting update, before a
       mode change, in PHASE, HOLD and OFF, SEARCH of 0x7FFF and 0x8000
     - one step per rising edge, 15 ticks from the pulse, one deep, dropped
       by a mode change, ignored outside FREQ, i clamped at both limits
   * - ``dd_srv_slew``
     - SP_M targets forward, back across 0, N/2 away and above N, redirects,
       SLEW of 0 and above N, SP_M and SLEW changed during an update, HOLD and
       OFF, N from 2^10 to 2^16
     - sp_m per update, SHIFT_DONE, no move in HOLD or on a dropped update,
       target followed in OFF
   * - ``dd_srv_pol``
     - POL 0 and 1 on FREQ, PHASE and search updates of each loop
     - signs of every term
   * - ``dd_srv_latency``
     - one HELPER and one MAIN update per 200 ticks in either order, AUX
       requests in half the ticks, loops in FREQ and then locked
     - the latencies of the interface specification, below
   * - ``dd_srv_random_*``, ``dd_srv_burst_*``, ``dd_srv_early_exit``
     - random updates, settings, ENABLE, HOLD, loss, search pulses, BIAS
       strobes, SP_M and NEXP on fixed seeds; updates spaced or back to back;
       AUX in none to 80 % of the ticks; in ``dd_srv_early_exit`` HOLD and REF loss
       are cleared while a ramp runs
     - everything above
   * - ``dd_srv_reset``
     - random sequence with the reset falling inside a tick, also during
       updates and ramps, and released after two or more edges
     - reset values while the reset is asserted and the first BIAS load after
       it
   * - ``dd_srv_randinit``, ``dd_srv_randinit_mac``
     - random initial state of ``kfl_dd_srv`` or ``kfl_dd_mac``, then resets
     - as above; the test fails when no random state is seen before the first
       reset

The latencies below, from the tick in which the servo takes an update or the
search pulse rises to its DAC strobe, were measured by ``make test`` in
``dd_srv_latency`` and ``dd_srv_search``. The shared figures are the largest
seen, with the other loop and AUX on the mac.

.. list-table::
   :header-rows: 1

   * - work
     - HELPER, free and shared (ticks)
     - MAIN, free and shared (ticks)
   * - FREQ update
     - 27, 50
     - 27, 70
   * - PHASE update
     - 44, 84
     - 44, 88
   * - search step
     - 15
     - 15

Where the specification leaves a point open, the design was seen to take one
reading throughout, and the testbench accepts only that one. A ramp step that
finds the word already at the target loads nothing. SLEWING is registered, so
it follows sp_m and the target one tick late. A BIAS load that falls in the
tick in which the loop leaves OFF (the first tick after reset with ENABLE
already 1, or a BIAS strobe in the tick in which ENABLE takes effect) does not
happen. Neither case can occur behind the register block, which resets ENABLE
and cannot present both in one tick. The model drops a search pulse that
rises in the tick of a response that changes the mode, a case that the random
runs did not reach. AVG_SAT stays 0 in every test, because an average step
always lies between avg and i and so never clamps. Not covered here: NEXP
outside 10 to 16, which the register block refuses, and updates while REF is
lost, which the detector does not send.

The testbench also builds in Verilator with ``--timing --assert``, and every
test passes there. Verilator 5.052 sampled the local nets of the MAIN
instance's assertions at the wrong time and reported failures that the
simulator did not, so each of the servo's properties keeps the history it
needs in registers of its own.

Block coverage
~~~~~~~~~~~~~~

``make coverage`` measures the DDMTD block with ``dv/coverage.py --block dd``
over the lines of ``dv/tests/dd_*.list``, less the 16 long lines of
``dv/cov/omitted.txt`` (Tests left out). It counts only the files of
``rtl/kfl_dd.f`` and follows the rules and targets of Code coverage above:
90% of the line points, 90% of the branch points and every cover point hit
once. Exclusions share ``dv/cov/exclusions.txt`` with the first block, and
the cover points that no test reaches are listed in
``dv/cov/dd_known_unhit.txt``.

The cover points are in ``dv/cov/kfl_dd_cover.sv``, which is bound into
``kfl_dd_top`` in the coverage build, so ``tb_dd`` and ``tb_dd_ctl`` reach
them and the unit testbenches do not. They observe the nets between the units
of ``kfl_dd_top``: the settings of the register block, the stamps and levels
after their crossings, the status and events of the detector and the servo,
the mac requests and the outputs. A mode change is a loop's STATUS mode that
differs from its value in the tick before.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``cp_dd_h_off_freq``, ``cp_dd_m_off_freq``
     - the loop leaves OFF for FREQ
   * - ``cp_dd_h_freq_phase``, ``cp_dd_m_freq_phase``
     - FREQ hands over to PHASE
   * - ``cp_dd_h_phase_freq``, ``cp_dd_m_phase_freq``
     - loss of lock returns the loop from PHASE to FREQ
   * - ``cp_dd_h_freq_hold``, ``cp_dd_m_freq_hold``
     - the loop enters HOLD from FREQ
   * - ``cp_dd_h_phase_hold``, ``cp_dd_m_phase_hold``
     - the loop enters HOLD from PHASE
   * - ``cp_dd_h_hold_freq``, ``cp_dd_m_hold_freq``
     - the loop leaves HOLD for FREQ
   * - ``cp_dd_h_freq_off``, ``cp_dd_h_phase_off``, ``cp_dd_h_hold_off``
     - HELPER returns to OFF from FREQ, PHASE or HOLD
   * - ``cp_dd_m_freq_off``, ``cp_dd_m_phase_off``, ``cp_dd_m_hold_off``
     - MAIN returns to OFF from FREQ, PHASE or HOLD
   * - ``cp_dd_h_hold_frozen``
     - HELPER enters HOLD from PHASE with its HOLD bit at 0, so REF is lost
       and the word is frozen
   * - ``cp_dd_m_hold_ref_loss``
     - MAIN enters HOLD from PHASE with its HOLD bit at 0, on loss of REF
   * - ``cp_dd_h_hold_bit``, ``cp_dd_m_hold_bit``
     - the loop enters HOLD with its HOLD bit set
   * - ``cp_dd_h_hold_target``, ``cp_dd_m_hold_target``
     - the mac grants the loop's HOLD request
   * - ``cp_dd_h_ramp_step``, ``cp_dd_m_ramp_step``
     - a DAC load in HOLD moves the word
   * - ``cp_dd_irq_h_lock``, ``cp_dd_irq_h_unlock``, ``cp_dd_irq_m_lock``,
       ``cp_dd_irq_m_unlock``
     - the lock or loss-of-lock event of the loop
   * - ``cp_dd_irq_los``, ``cp_dd_irq_holdover``, ``cp_dd_irq_shift_done``,
       ``cp_dd_irq_aux_done``, ``cp_dd_irq_tag_err``
     - the event of the LOS, HOLDOVER, SHIFT_DONE, AUX_DONE or TAG_ERR source
   * - ``cp_dd_irq_out``
     - ``irq_o`` rises
   * - ``cp_dd_los_ref``, ``cp_dd_los_fb``, ``cp_dd_los_aux``
     - the helper domain's LOS of the channel rises after its synchronizer
   * - ``cp_dd_helper_lost``
     - HELPER_LOST is set
   * - ``cp_dd_flag_gap``, ``cp_dd_flag_glitch``, ``cp_dd_flag_overrun``
     - a stamp with the flag arrives from its crossing
   * - ``cp_dd_stamps_same_tick``
     - stamps of two or more channels arrive in one tick
   * - ``cp_dd_h_sat_i``, ``cp_dd_h_sat_out``, ``cp_dd_h_sat_avg``,
       ``cp_dd_h_sat_dac``
     - H_I_SAT, H_OUT_SAT, H_AVG_SAT or H_DAC_SAT rises
   * - ``cp_dd_m_sat_i``, ``cp_dd_m_sat_out``, ``cp_dd_m_sat_avg``,
       ``cp_dd_m_sat_dac``
     - M_I_SAT, M_OUT_SAT, M_AVG_SAT or M_DAC_SAT rises
   * - ``cp_dd_mac_wait_helper``, ``cp_dd_mac_wait_main``,
       ``cp_dd_mac_wait_aux``
     - a request of the port waits for the mac
   * - ``cp_dd_h_search``, ``cp_dd_m_search``
     - the mac grants a search step of the loop
   * - ``cp_dd_slew_start``
     - SLEWING rises
   * - ``cp_dd_aux_done_single``, ``cp_dd_aux_done_block``
     - an AUX block completes with A = 0, or with A > 0
   * - ``cp_dd_bundle_resend``
     - the first bundle that the settings crossing takes within 64 ticks of
       the rise of HELPER_READY has TAG_EN set

``cp_dd_h_sat_avg`` and ``cp_dd_m_sat_avg`` are listed as known unhit.
AVG_SAT cannot rise, because an average step lies between avg and i, which
are both within 40 bits, so its clamp never acts.

The excluded DDMTD points are defaults of case statements: the operation and
range decodes of ``kfl_dd_mac``, whose valid codes all have arms, its
sequencing state and the servo's job state outside their enums, the servo's
loop mode, whose four values all have arms, a microcode address past the end
of the table and a destination that only the idle entry of the table has,
which never runs.

Tests for coverage
^^^^^^^^^^^^^^^^^^

``dv/tests/dd_cov.list`` holds the tests that reach what the other lists do
not. Each runs in ``make test`` as well.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``dd_ctl_loop_corners``
     - in ``tb_dd_ctl``: HELPER locked with a P term alone and then held with
       its HOLD bit, ENABLE cleared in PHASE for each loop, both loops in FREQ
       with FB on the edge of REF and three helper cycles ahead of it, MAIN in
       FREQ with SEARCH 16 while FB is stopped, and at N = 2^16 the clamps of
       both loops with BIAS 0x7FFF
     - HELPER ends the ramp at BIAS, STATUS clear after each loop is
       disabled, every read-back of every beat against the model, H_I_SAT,
       H_DAC_SAT and H_DAC 0 after one FREQ update, H_OUT_SAT within 70 beats
       as e_h moves by 1,000 a beat, M_OUT_SAT and M_DAC_SAT on the first
       PHASE update with e_m = -30000
   * - ``dd_ctl_aux_restart``
     - in ``tb_dd_ctl``: AUX_EXP rewritten with a new value at offsets of -4
       to 16 ticks from the predicted delivery of an AUX stamp, one offset a
       beat
     - read-back against the model after the writes, between which no
       block can close, and the AUX blocks after them equal to the model
   * - ``dd_pull_in_10_slow_sys``, ``dd_main_lock_slow_sys``
     - the pull-in of ``dd_pull_in_10_fast``, and a MAIN lock with 100
       measured beats, both at N = 2^10 without jitter and with the system
       clock at 200 ns, so that a PHASE update outlasts the beat period and
       the detector drops updates, as Collisions and ordering allows
     - the checks of the two tests, pull-in, lock and the mean phase error
       within their limits

Verilator points
^^^^^^^^^^^^^^^^

Three testbench points are set for Verilator and change nothing in the
simulator. ``dv/ddmtd/tb_dd_ctl.f`` passes ``-O0``, which the simulator passes
over with a note, from a time when the inlined tests of ``tb_dd_ctl`` took 43
minutes to verilate. In ``tb_dd_ctl`` the wait for an abandoned AUX window
polls the tagger model at helper edges, because Verilator evaluated a wait on
a class member from time 0, before the object existed, and stopped every
test.

In ``tb_dd_tag`` both resets fall 1 ps after time 0 and the system clock
leaves out its rising edge at time 0. Verilator sees no edge at time 0, so a
reset that fell there never acted on a random initial state, and the
assertions saw that state at the clock edge. The later clock edges keep their
times. Every ``dd_tag`` line passes in the simulator with this change, the
cover counts of ``dd_tag_reset_sys``, ``dd_tag_reset_hlp``,
``dd_tag_reset_hset``, ``dd_tag_overrun_slow`` and ``dd_tag_overrun_reset``
are unchanged, and the bias means moved to the values given under Tagger
unit.

Block coverage results
^^^^^^^^^^^^^^^^^^^^^^

Measured by ``python3 dv/coverage.py --block dd --jobs 2``, the DDMTD step of
``make coverage``, from an empty build folder under ``taskset`` on 2 cores of
an otherwise lightly loaded machine.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - line points
     - 90%
     - 100.0% (262 of 262, 6 excluded)
   * - branch points
     - 90%
     - 100.0% (299 of 299, 1 excluded)
   * - cover points hit
     - all 61
     - 59, the two AVG_SAT points listed as known unhit
   * - wall time, ``JOBS=2``
     - half an hour in CI for every step
     - 432 s (855 s of processor time)

97 of the 113 lines ran, and the 16 lines of ``dv/cov/omitted.txt`` were left
out. The four builds took 78 to 197 s running together, and the longest runs
were ``dd_sat_helper``, ``dd_tag_limits_high``, ``dd_stamps_jitter`` and
``dd_sat_main`` (48 to 55 s each).

GNSS block
----------

The GNSS disciplining block is tested by four testbenches. ``tb_gnss``
closes the loop at the top level through an oscillator and a receiver model,
``tb_gnss_ctl`` drives ``kfl_gnss_top`` over APB with its own pulses and
checks the registers and the pulse front end, and ``tb_gnss_hold`` checks
holdover, learning, saturation and every 1PPS edge at the top level. The
servo and the shared arithmetic unit get a testbench of their own,
``tb_gnss_srv``. The models are written from the design and interface
specifications.

Simulation keeps ``clk_i`` at its nominal period (2,353 ps) and maps true
time onto ticks through the oscillator model (``dv/gnss/kfl_gnss_plant_pkg.sv``),
which has a frequency offset, linear aging and a temperature step, and in
OSC mode follows ``freq_word_o`` from each ``freq_load_o`` with a first-order
settling. The receiver model places each pulse at the true second plus a
delay, quantized to its own 48 MHz clock with a small offset so that the
sawtooth hangs in bridges, plus Gaussian noise on fixed seeds, and drives
``gnss_pps_i`` between clock edges with a programmable width, glitches,
double pulses, gaps and phase jumps. The software model writes QERR with its
tag when the receiver reports the next pulse, and can be late, miss, write
twice or use a wrong tag. Tests compress the second to ``TPS`` = 4,096 ticks,
or 2^17 where a criterion needs the clamp or a 5 ppm offset, and scale the
offsets and aging by the compression, so the loop sees per pulse what it
would see in real time.

The per-pulse model (``dv/gnss/kfl_gnss_model_pkg.sv``) runs the stamp,
slot, check and QERR rules and the servo arithmetic for each pulse and gives
the expected te, te_c, mode, lock, y and jams. ``dv/gnss/gnss_loop_tf.py``
computes the closed-loop step, frequency-step and noise responses of each
steering mode with SciPy from the same gains, with the sign of the loop as
te > 0 meaning the time scale is ahead, and writes them to
``build/gnss_loop_tf``. A test that cannot read its file fails.

Tests are in ``dv/tests/gnss_top.list``. The step, frequency-step and noise
tests need the responses written by
``python3 dv/gnss/gnss_loop_tf.py --mode digital --out build/gnss_loop_tf/digital.txt``
and the same with ``--mode osc``, which ``make loop-tf`` runs before the
tests.
The cover points of the block, which ``tb_gnss``, ``tb_gnss_ctl`` and
``tb_gnss_hold`` reach, are listed under Block coverage below.

.. list-table::
   :header-rows: 1

   * - feature or finding
     - section
     - tests
     - checks
   * - G4, sawtooth acceptance with ±10 ns of sawtooth in bridges and 2 ns
       rms of receiver noise
     - Sawtooth correction, 1PPS input
     - ``gnss_sawtooth``, ``gnss_sawtooth_off``, ``gnss_sawtooth_sign``
     - locked, over 1,000 pulses the 1PPS output's mean time error against
       the true second within ±1 ns and its rms under 2 ns, with no SAW_MISS.
       The same seed with the correction off lies outside at least one bound.
       The opposite report sign with SAW_SIGN set passes the same bounds over
       300 pulses
   * - G1, acquisition from a 5 ppm offset and a 0.3 s phase error at
       ``TPS`` = 2^17, each sign of both
     - Servo
     - ``gnss_acquire_fast_ahead``, ``gnss_acquire_fast_behind``,
       ``gnss_acquire_slow_ahead``, ``gnss_acquire_slow_behind``,
       ``gnss_acquire_osc``
     - exactly one jam and one JAM interrupt, lock within 100 pulses with one
       LOCK interrupt, then every 1PPS edge within ±10 ns, in DIGITAL mode and
       in OSC mode
   * - G1, loop step response in both steering modes
     - Servo, Steering outputs
     - ``gnss_step_digital``, ``gnss_step_osc``, ``gnss_step_randinit``
     - after a receiver delay step while locked, te and y of each pulse
       within the stated tolerance of the SciPy response
   * - loop frequency-step response in both steering modes
     - Servo
     - ``gnss_freq_step_digital``, ``gnss_freq_step_osc``
     - after an oscillator frequency step while locked, te of each pulse
       within the stated tolerance of the SciPy response
   * - loop noise response in both steering modes
     - Servo
     - ``gnss_noise_digital``, ``gnss_noise_osc``
     - over 3,000 pulses the variance of the 1PPS output and of te each
       within a tolerance of 3.5 standard deviations of the model's
   * - phase jump of GNSS time while locked
     - Pulse checks, TRACK
     - ``gnss_phase_jump``
     - OUTLIER_CNT outliers counted, one PHASE_JUMP and one UNLOCK
       interrupt, ACQUIRE, one jam and relock within 80 pulses
   * - LOS while locked with HOLD_EN clear
     - HOLDOVER, Reference and loss of signal
     - ``gnss_los_track``
     - LOS after LOS_SLOTS empty slots, i and y hold and the mode stays
       TRACK

Each test prints its figures as METRIC lines. The time error of the 1PPS
output is taken at each edge against the true second of the oscillator
model, and te, te_c, the mode and the lock read back after each pulse
routine are compared with the per-pulse model.

Control plane and pulse front end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_gnss_ctl`` drives ``kfl_gnss_top`` over APB at ``TPS`` = 8,192 with the
servo OFF, or with gains and thresholds that give known events, so every
stamp is predicted exactly. Pulses are placed within a tick, so the tick in
which the synchronizer first samples them is known. The register and front
end model (``dv/gnss/kfl_gnss_ctl_model_pkg.sv``) is written from the
interface specification. It holds the register map with masks, reset values
and access types, applies the byte strobes and the refusal rules to the
merged word, runs the time scale position from the increments loaded at the
ports, and applies the stamp rule, the slot rule, the check order, the QERR
pairing, the counters, LOS and the interrupts with the latencies of the
interface specification. A write of TPS or PPS_WIDTH counts in the time
scale from the update at the end of the tick after its access phase, and the
front end judges each position against the TPS of the update that gave it.
It also runs the servo tick by tick from the
specification's order rules (the two-deep pulse queue, the close queue, the
changes between routines and their limit, the LOAD rule, the routine
latencies and the arithmetic of every routine, window closes included), and
``freq_load_o`` and ``freq_word_o`` are compared with it in every tick of
every test. Every read is compared with the model.

Tests are in ``dv/tests/gnss_ctl.list``.

.. list-table::
   :header-rows: 1

   * - feature or finding
     - section
     - tests
     - checks
   * - register reset values and ID
     - Register map
     - ``gnss_ctl_reg_reset``
     - every register after reset
   * - read-write masks, byte strobes, counters cleared by any write, QERR,
       learned values and partial writes
     - APB4, Register map
     - ``gnss_ctl_reg_access``
     - every read-write register with random data and strobes
   * - unmapped, misaligned and read-only accesses
     - APB4
     - ``gnss_ctl_reg_errors``
     - PSLVERR with no effect
   * - each refusal, then the same write where it is allowed
     - APB4
     - ``gnss_ctl_refusals``
     - STEER, EN with a slew, TPS, CMD, SEC_SET, A and D while learning,
       gain shift, W and LOS_SLOTS
   * - slews against the load ticks of the OFF close routines, and a slew of
       length 0
     - Time scale commands
     - ``gnss_ctl_slew_loads``, ``gnss_ctl_slew_empty``
     - SLEW_ACTIVE over a slew of two loads and over slews of one second
       that end from four ticks before to four ticks after a load, TOD_TICKS
       against the model, the empty slew armed until the next load tick and
       disarmed there, EN refused while it is armed
   * - interrupts
     - Interrupts
     - ``gnss_ctl_irq``, ``gnss_ctl_irq_collision``
     - write-one-to-clear, enables and ``irq_o`` for each source; a clear of
       IRQ_RAW and of PULSE_CNT in the ticks around the event
   * - stamps at random positions, servo OFF, DIGITAL with a nonzero Y_BIAS
       and OSC, both polarities
     - 1PPS input, Time scale position
     - ``gnss_ctl_stamps_digital``, ``gnss_ctl_stamps_osc``,
       ``gnss_ctl_stamps_polarity``
     - TE, SLOT and TE_C after each PULSE exactly as the stamp rule gives
   * - stamps near ±TPS/2 and around the close
     - 1PPS input, Pulses and slots
     - ``gnss_ctl_stamps_edge``
     - te and the slot of pulses qualified on either side of a close
   * - G4, stamps exactly on the edges of te
     - 1PPS input
     - ``gnss_ctl_stamps_boundary``
     - with y = 2^-8 and software steps of single sixteenths, stamps placed
       on each side of the wrap into te and of the latency term
   * - MIN_HIGH qualification and glitches
     - 1PPS input
     - ``gnss_ctl_min_high``
     - qualification tick and GLITCH_CNT for widths around MIN_HIGH
   * - slots across software steps and seconds loads
     - Pulses and slots, Collisions and ordering
     - ``gnss_ctl_slots_step``
     - each slot closes once, watched through EMPTY_CNT, LOS and the slot of
       each pulse, with steps forward past TPS/2 and back before it
   * - slots across a jam of each sign
     - Jam, Collisions and ordering
     - ``gnss_ctl_jam_forward``, ``gnss_ctl_jam_back``
     - one close per slot across the jam, the reference moved with it
   * - a pulse checked in the ticks around a jam
     - Jam, Pulse checks, Collisions and ordering
     - ``gnss_ctl_jam_window``
     - a holdover exit jams by about half a second while the next slot's
       pulse is checked one tick before to three ticks after the jam; the
       window check uses the reference before or after the move as the model
       says
   * - double pulse
     - Pulse checks, Errors
     - ``gnss_ctl_err_double``
     - DOUBLE_CNT, slot filled once
   * - counter saturation
     - Counters
     - ``gnss_ctl_count_saturate``
     - GLITCH_CNT stops at 0xFFFF under one-tick glitches at MIN_HIGH 2
   * - outliers in TRACK and HOLDOVER
     - Pulse checks, TRACK, HOLDOVER
     - ``gnss_ctl_err_outlier_track``, ``gnss_ctl_err_outlier_holdover``
     - OUTLIER_CNT, OUTLIER_CNT in a row giving PHASE_JUMP and ACQUIRE,
       outliers restarting the reacquisition count
   * - EN cleared in HOLDOVER after a holdover close
     - Modes, Collisions and ordering
     - ``gnss_ctl_holdover_off``
     - HOLDOVER by GNSS_OK low, a holdover close, then OFF with LOCKED
       cleared, and pulses measured again while OFF
   * - LOS, its clearing and the void reference
     - Reference and loss of signal
     - ``gnss_ctl_los``
     - LOS after LOS_SLOTS empty slots, cleared by the next pulse, a far
       pulse accepted after LOS
   * - GNSS_OK low
     - Pulse checks
     - ``gnss_ctl_gnss_ok_low``
     - pulses ignored with no counter, every slot empty
   * - G2, sawtooth pairing with SAW_REQ clear and set
     - Sawtooth correction, Collisions and ordering
     - ``gnss_ctl_saw_pairing``, ``gnss_ctl_saw_pairing_req``
     - QERR late, missing, written twice, with a wrong tag, and a rejected
       pulse between two reports: every pulse corrected by its own report or
       flagged with SAW_MISS, OVERWRITE_CNT, no lock-up; a write in each tick
       around the qualification tick; te_c exact with SAW_SIGN either way
   * - reset during traffic and an access in the first tick after it
     - Reset
     - ``gnss_ctl_reset_mid``
     - PREADY, ``freq_load_o`` and ``pps_o`` low while the reset is asserted,
       reset values after it, traffic resumes
   * - random initial state
     - Reset
     - ``gnss_ctl_rand_init``
     - every register after reset, then pulses
   * - routine latency with the shared unit free and busy
     - Latencies
     - ``gnss_ctl_latency``
     - qualification to PULSE and to ``freq_load_o`` in each mode, a pulse
       right after a close and a close alone, against the stated load ticks
   * - front end latencies
     - Latencies
     - ``gnss_ctl_front_timing``
     - the tick from which TE, SLOT, the counters, STATUS.LOS and IRQ_RAW show
       a pulse and a close
   * - GR1, pulses of neighbouring slots a few ticks apart
     - Collisions and ordering
     - ``gnss_ctl_neighbours_off``, ``gnss_ctl_neighbours_acquire``,
       ``gnss_ctl_pair_behind_load``, ``gnss_ctl_pair_window``
     - pulses of slots N and N + 1 qualified 2 to 8 ticks apart (MIN_HIGH 0,
       1 and 3) at every placement around close N, alone, with a commit that
       holds pulse N a tick, behind a LOAD granted in pulse N's event tick,
       and around a window-ending close: routines pulse N, close N, pulse
       N + 1, no event lost, every load tick, word, TE_C and Y equal to the
       model's, waits within the stated bounds
   * - GF9, software writing at the fastest APB rate
     - Latencies, Collisions and ordering
     - ``gnss_ctl_holdoff_en``, ``gnss_ctl_holdoff_en_learned``,
       ``gnss_ctl_holdoff_ctrl``, ``gnss_ctl_order_random``,
       ``gnss_ctl_order_random_track``
     - back-to-back writes toggling EN, committing a and d, or toggling
       HOLD_EN and GNSS_OK from locked TRACK, with pulses and closes (the
       random tests with random pulse pairs and bursts of 1 to 40 writes):
       one routine per event, in event order, every load tick and word equal
       to the model's, waits within the stated bounds
   * - changes between routines and their limit
     - Latencies, Collisions and ordering
     - ``gnss_ctl_en_off_queued``, ``gnss_ctl_change_limit``,
       ``gnss_ctl_load_after_enable``, ``gnss_ctl_change_timing``
     - EN cleared while a routine runs with a pulse or a close queued (the
       pulse runs first in OFF as the load); five changes due behind a TRACK
       routine (four made, the close runs as HOLD, the fifth after it); a
       LOAD still due when EN is set again runs in ACQUIRE; the first tick in
       which each change shows, the Y_BIAS load at a + 8, or a + 32 when a
       pulse event falls in a or a + 1
   * - GR3, waiting writes of a and d
     - Learning and holdover
     - ``gnss_ctl_learned_replace``, ``gnss_ctl_learned_same``
     - commits of a and d during a routine both applied in one change; a
       later commit replaces only a waiting commit of its own kind
   * - te_c clamp
     - Servo
     - ``gnss_ctl_clamp_status``
     - DELAY at ±2^23 drives te_c past each end of the clamp in OFF and in
       locked TRACK: CLAMP, TE_C and y with i held
   * - TPS changed in OFF in the last quarter of the second
     - Slots, Collisions and ordering
     - ``gnss_ctl_tps_raise``
     - TPS raised from 4,096 to 16,384 at a count from 3,100 to 4,000 after
       the slot closed, with LOS_SLOTS 1 and 2, and lowered back at such a
       count before the slot closed: one close per slot, seen in the
       ``freq_load_o`` strobes of the close routines, EMPTY_CNT, STATUS.LOS
       and the LOS interrupt
   * - writes with no byte strobe to the learned values, QERR and SEC_SET
     - Register map, Learned values, APB4
     - ``gnss_ctl_nostrobe_learned``, ``gnss_ctl_nostrobe_qerr``,
       ``gnss_ctl_nostrobe_sec``
     - an unstrobed A_LO or D_LO leaves the stage and an unstrobed A_HI or
       D_HI commits nothing; an unstrobed QERR leaves the report, its FRESH
       bit and OVERWRITE_CNT, so a fresh report is still used and a used one
       is not used again 16 slots later; an unstrobed SEC_SET from two ticks
       before to one tick after a wrapping update leaves TOD_SEC at the
       wrapped second
   * - PPS_WIDTH above TPS, then 0 during a pulse
     - 1PPS output
     - ``gnss_ctl_pps_width_zero``
     - at TPS 4,096 a width of 6,000 keeps ``pps_o`` high across wraps, a
       width of 0 written during the pulse ends it in the tick after the
       next wrap and gives no pulse at later wraps, and no assertion of the
       time scale fires
   * - 1PPS fine code after TPS is written below the tick count
     - 1PPS output, Collisions and ordering
     - ``gnss_ctl_pps_fine_wrap``
     - servo OFF at TPS 8,192, TPS written 300 to 500 ticks below a count
       near 5,000, twelve times with wrapped counts of both parities:
       ``pps_fine_o`` 0 at each 1PPS rise

Holdover, learning and 1PPS edges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_gnss_hold`` runs ``kfl_gnss_top`` on the oscillator and receiver models
of ``tb_gnss``, with an aging oscillator. Its edge model
(``dv/gnss/kfl_gnss_edge_pkg.sv``) is an exact integer model of the time
scale from the increment words seen at the ports, with the 52-bit fraction,
jams and software steps, and places each 1PPS edge and fine code by the rule
of the interface specification, without the 1 + y divisor. Every 1PPS edge of
every test is compared with it. The same package holds the learning model:
window sums, a, the slope, d with D_SHIFT, the prediction p and the holdover
y, bit-exact, run on the values read back after each routine.

Tests are in ``dv/tests/gnss_hold.list``.

.. list-table::
   :header-rows: 1

   * - feature or finding
     - section
     - tests
     - checks
   * - holdover learning acceptance
     - Learning and holdover
     - ``gnss_hold_learn``, ``gnss_hold_learn_osc``
     - at least 8 windows learned while locked, learned drift within 5% of the
       model's aging, then 2,000 slots of holdover with the time error at the
       end within 10% of ½·D·t², and y equal to the p recursion from the a
       and d read back, to the LSB, at every slot, in DIGITAL mode and in
       OSC mode, where the oscillator follows ``freq_word_o``
   * - G5, holdover entry and exit with no 1PPS phase step
     - 1PPS output, HOLDOVER
     - ``gnss_hold_edges_digital``, ``gnss_hold_edges_osc``
     - entry by LOS and by GNSS_OK and exit after REACQ_CNT pulses, every
       1PPS edge equal to the edge model to the fine code, in DIGITAL mode
       with at least one edge where the divisor changes the fine code, and in
       OSC mode from a random initial state
   * - G3, holdover exit far off at ``TPS`` = 2^17
     - TRACK, HOLDOVER
     - ``gnss_hold_clamp_slew``, ``gnss_hold_clamp_jam``
     - with JAM_EN clear, every clamped pulse slews at Kp·clamp and i holds,
       no overshoot past the far clamp and no jam; with JAM_EN set exactly one
       jam at the exit and no clamped pulse after it; y does not step at the
       exit
   * - saturation of i and y with the error reversing sign
     - Arithmetic, ACQUIRE
     - ``gnss_hold_sat_iy``
     - in ACQUIRE, i and y held at +Y_MAX with I_SAT and Y_SAT as the
       specification gives them, no wrap, leaving the limit when the
       frequency error reverses and resting at -Y_MAX after it
   * - saturation of d and p, a and d written by software
     - Learning and holdover
     - ``gnss_hold_sat_dp``
     - d at its limit with D_SAT under an aging beyond the drift word, and
       leaving it when the aging reverses; writes of a and d refused while
       learning runs; a and d loaded near the top with learning off, p and y
       at their limits in holdover with P_SAT and Y_SAT, and leaving them
       when software reverses d
   * - window cut
     - Learning and holdover
     - ``gnss_hold_cut``
     - a window cut by loss of lock, LOS without holdover, holdover, a phase
       jump with its jam, and a disable is discarded, and the next complete
       window only sets a

Servo and shared arithmetic unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_gnss_srv`` tests ``kfl_gnss_srv`` together with ``kfl_gnss_mac``, wired
as in ``kfl_gnss_top``. The testbench stands in for the pulse front end and
the register file. It drives the settings, pulse and close events, outliers,
LOS and the writes of a and d, and places pulses and closes at random within
their slots, sometimes in one tick. The reference model
(``dv/gnss/kfl_gnss_srv_model_pkg.sv``) is written from the Servo, Learning
and holdover, Load tick and Shared arithmetic sections of the design
specification. It is bit-exact and runs the queues, the changes between
routines, the grant, the fixed latency of each routine and its arithmetic.
At every load tick the testbench compares ``freq_word_o``, the increment and
slew words, the jam, the events and the status (te_c, y, i, a, d, window
count, mode, lock and the saturation bits) with the model. It also checks
every routine's op, grant tick and load tick against the model, that every
event runs exactly one routine in the order of the specification, and each
wait against the bounds of ``kfl_gnss_pkg`` (``GrantBound`` and
``LoadBound``, 78 and 125 ticks at the servo's own port, 77 and 124 for
pulses spaced as the front end sends them, 56 and 74 for a close) and the
budget of 256.

Tests are in ``dv/tests/gnss_srv.list``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``gnss_srv_basic``
     - OFF, enable, routines in each mode
   * - ``gnss_srv_gains``
     - random gains including negative shifts, so the left shifts and their
       saturation are used
   * - ``gnss_srv_qerr``
     - QERR correction of both signs with TICK_RECIP and DELAY
   * - ``gnss_srv_clamp``
     - a far-off loop that slews at the clamp's rate with i held
   * - ``gnss_srv_sat``
     - i and y at ±Y_MAX with the error reversing sign, Y_MAX of 0
   * - ``gnss_srv_acquire``
     - ACQUIRE frequency steps, FREQ_THR and FREQ_CNT, pulses without
       ``follows``
   * - ``gnss_srv_jam``
     - rounding of J around each sixteenth of both signs, the TPS·8 limit at
       the least TPS, te_c saturated to 40 bits at the widest TPS, a jam on
       the way out of HOLDOVER, the measuring pulse after a jam
   * - ``gnss_srv_lock``
     - lock and unlock runs broken and complete, at the thresholds
   * - ``gnss_srv_outlier``
     - outlier runs cut by an accepted pulse, OUTLIER_CNT to PHASE_JUMP,
       outliers in HOLDOVER
   * - ``gnss_srv_holdover``
     - entry by LOS and by GNSS_OK, with and without windows, exit with and
       without a jam, LOS without HOLD_EN or unlocked
   * - ``gnss_srv_learn``
     - windows at W = 2 to 4 with D_SHIFT, the slope chain, cuts by unlock,
       LOS, LEARN_EN, EN and GNSS_OK, holdover entered mid-window
   * - ``gnss_srv_learn_sat``
     - slopes that saturate d, p at both limits, holdover from a prediction
       beyond Y_MAX
   * - ``gnss_srv_learn_write``
     - a and d written while OFF and used in holdover, d alone with no window
   * - ``gnss_srv_win_count``
     - the window count held at 65,535 by writes of a while learning is off
   * - ``gnss_srv_order``
     - a pulse and a close in one tick, a close behind a pulse routine and a
       pulse behind a close routine
   * - ``gnss_srv_settings``
     - settings written around the grant tick
   * - ``gnss_srv_enable``
     - EN set and cleared during routines and while idle
   * - ``gnss_srv_reset``
     - reset during routines
   * - ``gnss_srv_latency``
     - each routine from an idle unit and behind the other one
   * - ``gnss_srv_random_1`` to ``_3``, ``gnss_srv_random_reset``
     - random sequences in every mode with random settings, with resets in
       the last
   * - ``gnss_srv_randinit``, ``gnss_srv_randinit_mac``
     - random sequences from a random initial state of the servo or of the
       mac; ``gnss_srv_randinit`` then forces a frequency step, a hand-over
       from ACQUIRE to TRACK without a jam, and lock, whatever its random
       sequence drew
   * - ``gnss_srv_pulse_older``
     - a pulse one tick before its own slot's close while the idle tick goes
       to a learned-value write, EN set or cleared or a holdover entry, or
       while a LOAD runs: the close steps aside and the pulse runs first; EN
       flipped every tick: four changes, then the grant
   * - ``gnss_srv_toggle_en``, ``gnss_srv_toggle_hold``,
       ``gnss_srv_toggle_ok``, ``gnss_srv_toggle_write``,
       ``gnss_srv_toggle_mixed``
     - EN, HOLD_EN or GNSS_OK toggled, or a and d committed, every second
       tick (all of them in the mixed run, with outliers), around pulses and
       closes that include a pulse one tick before its close and pulses of
       neighbouring slots a few ticks apart: one routine per event, in order,
       within the bounds, one change applying waiting writes of a and d
       together, and no holdover entry or phase jump held past a close
   * - ``gnss_srv_pulse_tail``, ``gnss_srv_toggle_tail``
     - a pulse held back by a LOAD or by four changes, its slot's close, and
       the next slot's pulse in the second queue entry, directed and under
       register-rate toggles: no pulse lost, routines in the order pulse N,
       close N, pulse N + 1
   * - ``gnss_srv_worst``
     - the worst cases that the specification derives, each reached exactly:
       pulses spaced as from the front end (77 and 124 ticks), pulses in
       neighbouring ticks at the servo's port (78 and 125), a close (56 and
       74, 78 with commits ahead of a window close), a pulse with no event
       ahead of it (10), and a fifth change held back

Block coverage
~~~~~~~~~~~~~~

``make coverage`` measures the GNSS block with ``dv/coverage.py --block gnss``
over the lines of ``dv/tests/gnss_*.list``, less the 13 lines of
``dv/cov/omitted.txt`` named ``gnss_*`` (see Tests left out). It counts only
the files of ``rtl/kfl_gnss.f`` and follows the rules and targets of Code
coverage above: 90% of the line points, 90% of the branch points and every
cover point hit once or listed with its reason. Exclusions share
``dv/cov/exclusions.txt`` with the other blocks, and the cover points that no
test reaches are listed in ``dv/cov/gnss_known_unhit.txt``.

The cover points are in ``dv/cov/kfl_gnss_cover.sv``, which is bound into
``kfl_gnss_top`` in the coverage build, so ``tb_gnss``, ``tb_gnss_ctl`` and
``tb_gnss_hold`` reach them and ``tb_gnss_srv`` does not. They observe the
nets between the units of ``kfl_gnss_top``: the APB request and response, the
settings of the register file, the time-scale commands and status, the
pulses, closes, events and status of the front end, the events and status of
the servo and the mac requests, and ``gnss_pps_i`` itself. A mode change is a
STATUS mode that differs from its value in the tick before. A refusal is a
PSLVERR, and its kind is told by the address and the state in the access
tick.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``cp_gnss_mode_off``, ``cp_gnss_mode_acquire``,
       ``cp_gnss_mode_track``, ``cp_gnss_mode_holdover``
     - the servo is in the mode
   * - ``cp_gnss_off_acquire``
     - EN set, OFF to ACQUIRE
   * - ``cp_gnss_acquire_track``, ``cp_gnss_acquire_track_jam``
     - ACQUIRE hands over to TRACK without a jam, or with a jam in the same
       routine
   * - ``cp_gnss_track_holdover_los``, ``cp_gnss_track_holdover_gnss_ok``
     - TRACK to HOLDOVER with LOS high, or with GNSS_OK low
   * - ``cp_gnss_holdover_track``, ``cp_gnss_holdover_track_jam``
     - HOLDOVER to TRACK after REACQ_CNT pulses, without or through a jam
   * - ``cp_gnss_track_acquire_jump``
     - OUTLIER_CNT outliers in a row take TRACK to ACQUIRE with PHASE_JUMP
   * - ``cp_gnss_acquire_off``, ``cp_gnss_track_off``,
       ``cp_gnss_holdover_off``
     - EN cleared in ACQUIRE, TRACK or HOLDOVER
   * - ``cp_gnss_lock``, ``cp_gnss_unlock``
     - LOCKED rises with the LOCK event, or falls in TRACK with the UNLOCK
       event
   * - ``cp_gnss_pulse_ignored``
     - ``gnss_pps_i`` stays high for MIN_HIGH + 4 ticks with GNSS_OK low
       throughout, so a pulse that qualifies is ignored
   * - ``cp_gnss_pulse_glitch``, ``cp_gnss_pulse_double``
     - a pulse shorter than MIN_HIGH, or a second qualified pulse in a slot
   * - ``cp_gnss_outlier_track``, ``cp_gnss_outlier_holdover``
     - an outlier in TRACK or in HOLDOVER
   * - ``cp_gnss_saw_miss_req``, ``cp_gnss_saw_miss_used``
     - SAW_MISS on a pulse that is rejected (SAW_REQ set) or used
       uncorrected (SAW_REQ clear)
   * - ``cp_gnss_qerr_used``
     - an accepted pulse carries a fresh QERR with a matching tag
   * - ``cp_gnss_qerr_overwrite``
     - a QERR write finds the last one still fresh
   * - ``cp_gnss_qerr_write_accept``
     - a QERR write in the qualification tick of an accepted pulse
   * - ``cp_gnss_slot_empty``
     - a slot closes with no accepted pulse
   * - ``cp_gnss_step_close_forward``, ``cp_gnss_step_close_back``
     - within three ticks of a step or jam the position passes TPS/2
       forward by more than three ticks, or goes back before TPS/2, in one
       second
   * - ``cp_gnss_los_rise``, ``cp_gnss_los_clear``
     - LOS rises, or clears with an accepted pulse
   * - ``cp_gnss_clamp``
     - CLAMP rises
   * - ``cp_gnss_sat_i``, ``cp_gnss_sat_y``, ``cp_gnss_sat_p``,
       ``cp_gnss_sat_d``
     - I_SAT, Y_SAT, P_SAT or D_SAT rises
   * - ``cp_gnss_window_first``, ``cp_gnss_window_slope``
     - the mac grants a WINDOW routine without a slope (the first window
       after a cut), or with one
   * - ``cp_gnss_window_cut``
     - learning stops after a LEARN routine of a window that has not ended
   * - ``cp_gnss_a_write``, ``cp_gnss_d_write``
     - the register file passes a write of a or d to the servo
   * - ``cp_gnss_refuse_unaligned``, ``cp_gnss_refuse_unmapped``,
       ``cp_gnss_refuse_read_only``
     - an access to an address that is not word aligned or past the map, or
       a write to a read-only register
   * - ``cp_gnss_refuse_steer``, ``cp_gnss_refuse_en_slew``
     - a CTRL write that changes STEER while the servo is not off, or sets EN
       while a slew is armed or running
   * - ``cp_gnss_refuse_tps_on``, ``cp_gnss_refuse_tps_low``
     - a TPS write while the servo is not off, or one below 4,096 while off
   * - ``cp_gnss_refuse_cmd``, ``cp_gnss_refuse_sec_set``
     - CMD or SEC_SET written while the servo is not off
   * - ``cp_gnss_refuse_a``, ``cp_gnss_refuse_d``
     - a or d written while learning runs
   * - ``cp_gnss_refuse_gain``, ``cp_gnss_refuse_w_exp``,
       ``cp_gnss_refuse_los_slots``
     - a gain shift below -16, W outside 2 to 16, or LOS_SLOTS of 0
   * - ``cp_gnss_close_with_pulse``
     - a close and an accepted pulse leave the front end in one tick
   * - ``cp_gnss_close_waits``, ``cp_gnss_pulse_waits``
     - a close arrives while a pulse routine runs, or a pulse while a close
       routine runs
   * - ``cp_gnss_irq_pulse``, ``cp_gnss_irq_lock``, ``cp_gnss_irq_unlock``,
       ``cp_gnss_irq_los``, ``cp_gnss_irq_holdover``,
       ``cp_gnss_irq_recover``, ``cp_gnss_irq_jam``,
       ``cp_gnss_irq_phase_jump``, ``cp_gnss_irq_learned``,
       ``cp_gnss_irq_saw_miss``
     - the event of the interrupt source (a JAM event with its step pulse)
   * - ``cp_gnss_irq_out``
     - ``irq_o`` rises

The excluded GNSS points are defaults of case statements whose codes all
have arms (the routine, sign, range and condition decodes of
``kfl_gnss_mac``) or which only codes outside an enum reach (the mac's
sequencing state, the servo's job state and the mac destinations without an
arm, of which only the idle entry of the micro-op table has one), a
micro-op address past the end of the table, the body of the register file's
constant function ``field()``, which runs only at elaboration, a mode count
held at 255, which its limit of at most 255 stops first, W above 16, which
the register file refuses, and a close routine that ends while learning runs
and is neither LEARN nor WINDOW, which cannot be granted. The taken branch of
``if (fits(...))`` in the mac's ``limit()`` ends in an early return, which
Verilator 5.052 never counts (a two-line function built on its own shows the
same), so it is excluded although it runs.

Two points are left uncovered. The loop of ``kfl_sync`` over its middle
stages has no pass at the block's two stages. The branch of ``kfl_gnss_srv``
that marks the tail pulse as older than a close that arrives needs two
pulses waiting when a close arrives, and the second of them needs the close
of the first one's slot, so only a close of the slot after next could find
it, which the front end cannot send while closes are at least ``TPS/2``
apart.

Tests for coverage
^^^^^^^^^^^^^^^^^^

``gnss_ctl_holdover_off``, ``gnss_ctl_slew_loads``, ``gnss_ctl_slew_empty``
and ``gnss_srv_win_count`` were written to reach what the other lines did
not: EN cleared in HOLDOVER, the time scale's slew branches at the OFF load
ticks, and the window count held at its limit. They are described with the
other tests of their testbenches above, and each runs in ``make test`` as
well.

Tests left out
^^^^^^^^^^^^^^

The 13 longest lines of ``tb_gnss`` and ``tb_gnss_hold`` are left out of the
coverage run (``gnss_noise_*``, ``gnss_acquire_*``, ``gnss_sawtooth*``,
``gnss_hold_learn``, ``gnss_hold_learn_osc`` and ``gnss_hold_clamp_slew``).
The first 12 took 22 to 212 s each in the coverage build on 2 cores, 1,270 s
together, and ``gnss_hold_learn_osc`` took 110 s alone. The merged data of a run
without them and that of the same run with their data added hit the same
line, branch and cover points, and ``dv/cov/omitted.txt`` names the shorter
lines that reach each one's points.

Verilator points
^^^^^^^^^^^^^^^^

Two constructs of ``tb_gnss_hold`` are written for Verilator and change
nothing in the simulator, where every ``gnss_hold`` line passes with them.
The routine watcher drops the paired requests from its queue with
``pop_front`` instead of the slice ``q[n+1:$]``, because Verilator returns
one entry where the slice is empty, and every close then seemed to have no
load. The edge model of the time scale gets its steering mode after it is
built, because Verilator passed ``!osc`` to the constructor as an 8-bit value
without its mask, so the OSC runs applied the frequency word to the time
scale model and every 1PPS edge after the first load was off.

Block coverage results
^^^^^^^^^^^^^^^^^^^^^^

Measured by ``python3 dv/coverage.py --block gnss --jobs 5``, the GNSS step
of ``make coverage`` with five jobs, from an empty build folder on 8 cores.
Other work was running on the machine.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - line points
     - 90%
     - 99.7% (294 of 295, 9 excluded)
   * - branch points
     - 90%
     - 99.7% (337 of 338, 4 excluded)
   * - cover points hit
     - all 70
     - 70
   * - wall time, ``JOBS=5``
     - half an hour in CI for every step
     - 172 s

94 of the 107 lines ran, and the 13 GNSS lines of ``dv/cov/omitted.txt`` were
left out. The longest run was ``gnss_hold_clamp_jam`` (95 s).
