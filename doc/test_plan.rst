Khojak-FLL test plan
====================

Khojak-FLL is verified by simulation at three levels. Unit testbenches drive
one unit through its own ports against a reference model. The control
testbench drives ``kfl_top`` over APB with a converter model and checks
registers, commits, phase edges, the time of day and the interrupts. The loop
testbench closes the frequency loop through a model of the atoms, the local
oscillator and the laser, and checks the servo against a reference model of
the design specification.

Tests are listed in ``dv/tests/*.list``, one test a line, as name, testbench
top, file list, seed and plusargs. The token ``randinit`` asks for a random
initial state of the design. ``make test`` runs every line in the simulator
at its full length, and ``make coverage`` runs every line again in Verilator to
measure coverage, with a few tests shortened as described under Code coverage.
A test passes when it prints ``TEST PASSED`` and exits with 0. A test that is
known to fail is listed with its cause in ``dv/tests/known_fail.txt``, and it
does not fail either target.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - testbench
     - design under test
     - stimulus and checks
   * - ``tb_alu``
     - ``kfl_alu`` with ``kfl_mul``
     - random and corner requests on all six ports, routine results, flags,
       clamps, latencies and arbitration against a model of the microcode
   * - ``tb_seq``
     - ``kfl_seq``, default and with a 4-bit tick counter
     - random durations, apply, enable and disable, phase edges, fine codes
       and guard-slot events against a model of the edge rule
   * - ``tb_syn``
     - ``kfl_syn``
     - WORD requests, grants and load ticks on time, late by zero, one and many
       ticks, and still running at the next boundary, with ``seq_fault_o``
       and the discarded cycle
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
     - ``servo_sat_reverse``, ``alu_extremes``
   * - holdover and the drift integrator
     - Holdover
     - ``holdover_p1``, ``holdover_p4``, ``irq_all``
   * - reacquisition sweep
     - Reacquisition sweep
     - ``sweep_step``, ``sweep_conv_lost``
   * - microcode routines, clamps, flags, latencies, arbitration
     - Shared arithmetic, Routine latencies
     - ``alu_random``, ``alu_extremes``, ``alu_edges``, ``alu_multi``
   * - synthesizer words and their load tick
     - Synthesizer words, Synthesizer ports
     - ``syn_ontime``, ``edges_2000`` and every ``tb_loop`` test
   * - late WORD, discarded cycle and SEQ_FAULT
     - Synthesizer words, Errors
     - ``syn_late``, ``syn_late_inside``
   * - time of day and 1PPS with fine code
     - Time of day, Time of day and 1PPS
     - ``pps_2000``, ``tod_ops``
   * - phase step, seconds load, slew and the snapshot
     - Time of day
     - ``tod_ops``
   * - interrupts, enables and write-one-to-clear
     - Errors, Register map
     - ``irq_all``

Cover points
------------

The cover points are ``cover property`` statements in ``dv/cov/kfl_cover.sv``,
which is bound into ``kfl_top`` in the coverage build. They observe the ports
of ``kfl_top`` and the nets between its units, never a unit's internal state.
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
plusargs in parallel, merges the data and writes ``build/cov/report.txt``
with the annotated sources in ``build/cov/annotated``. A list line with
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
waits keep its timing scheduler busy (``edges_2000`` takes about 0.8 s a
cycle). The coverage run gives them shorter lengths, listed in
``dv/cov/overrides.txt`` one test a line as name, plusargs and reason. A
plusarg given there replaces the list line's own plusarg of the same name, or
is added to the line. Only the length plusargs that the testbench already
reads are used (``CYCLES``, ``SECONDS`` and ``CONFIGS``), and no check is
changed. ``make test`` runs every test at its full length. A name in the file
that is in no test list, or a plusarg that its testbench never reads, fails
the run.

The tasks of the APB interface (``kfl_apb_if``) are compiled out of line in
the coverage build. Verilator inlines a task at every call, and each inlined
nonblocking assignment adds a flag that is tested at every edge, so the
thousands of APB calls in ``tb_loop`` made it about 18 times slower. The build
therefore compiles a copy of ``kfl_apb_if.sv`` in which every task is marked
``no_inline_task``, and it fails if a task header is not recognised.
``conv_lost_s0``, the one test that was run in both builds, printed the same
log in each. Verilator counts a combinational block at every evaluation, and
the two builds evaluate the blocks of ``kfl_reg`` that decode APB a different
number of times. In ``conv_lost_s0`` one branch (``kfl_reg.sv`` line 288, the
refusal of a staging write while a commit is pending) was hit once in the
out-of-line build and never in the inlined one, so whether a point of such a
block is hit can depend on the build.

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

The figures below were measured by ``make coverage`` from an empty build
folder, with ``JOBS=8`` on 8 cores that other jobs shared, and with ``JOBS=2``
under ``taskset`` on 2 of those cores. The 2-core run was made before the
last RTL commits and gave the same percentages to within 0.1 point.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - line points
     - 90%
     - 99.2% (379 of 382, 2 excluded)
   * - branch points
     - 90%
     - 97.5% (517 of 530, 2 excluded)
   * - cover points hit
     - all 36
     - 32, the other four listed as known unhit
   * - wall time, ``JOBS=8``
     - half an hour in CI
     - 3 min 27 s
   * - wall time, ``JOBS=2``
     - half an hour in CI
     - 10 min 2 s

The longest runs are ``tod_ops`` (about 150 s), which has no length plusarg,
and the shortened ``edges_2000`` (about 100 s). The build of ``tb_loop`` takes
about 95 s on 8 cores and 410 s on 2.

The shorter lengths were compared once with longer runs of the same tests in
Verilator (``edges_2000`` with 500 cycles, ``pps_2000`` with its full 2,000
seconds and both ``edges_rand`` lines with their full 40 configurations). The
two sets of runs hit the same line, branch and cover points. ``edges_2000`` was
not run at its full 2,000 cycles in Verilator, which would take about half an
hour.

In that run ``syn_late`` failed with "WORD requested while the previous WORD
is still running", so ``make coverage`` exits with an error. The test fails
in the same way in the simulator with seeds 1 and 4, and it passes there with
its listed seed 22. It is not yet listed as a known failure.
