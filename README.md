# Khojak-FLL

Khojak-FLL is the interrogation and frequency-lock controller of a pulsed CPT
Ramsey atomic clock. It sequences the Ramsey cycle to a sixteenth of a clock
tick, reads the photodetector ADC, demodulates a clock and a laser lock-in
channel, runs a PI servo with a drift integrator on one shared microcoded ALU
(one 18x24 multiplier, one 48-bit adder), writes two 48-bit synthesizer words,
keeps a 64-bit time of day with a 1PPS output, and is programmed over APB4.
It targets ASAP7 at one clock of 425 MHz.

```
              APB4 --> kfl_reg -- staging, commit, status, irq --> irq_o
                          | shadows load at pattern boundaries
                          v
 light_o, light_fine_o <- kfl_seq -- phases, step index, guard-slot events
                          |
 ADC CNV/SCK/SDI/SDO <--> kfl_acq -- dark sample, window sums --> kfl_lia --> laser_dac_*
                                                                    | pattern records
                                                                    v
                               kfl_alu <-- requests -- kfl_lia, kfl_srv, kfl_syn, kfl_reg
              (microcode, one 18x24 multiplier,   --> register bus (read/write)
               one 48-bit adder, clamp)
                                                   kfl_srv -- y, modes, lock, holdover, sweep
                                                   kfl_syn --> syn_int_*, syn_out_*
                                                   kfl_tod --> pps_o, pps_fine_o
```

## Features

- Five-phase Ramsey cycle (guard, pump, dark, detect, dead) with 24.4
  durations and exact sixteenth-of-a-tick edge placement through an external
  DTC code, with no accumulated error.
- +Δ, −Δ, −Δ, +Δ detuning pattern, guard slot with the synthesizer load and a
  settle time before the pump, shadow registers loaded only at pattern
  boundaries after a checked commit.
- 18-bit SAR ADC master with busy indicator and the readout overlapped with
  the next conversion, a dark sample every cycle, and missing conversions that
  discard their cycle and drop its pattern from both lock-ins.
- Clock lock-in over 4 to 256 windows and a laser lock-in with square-wave
  dither and demodulation weights that always balance.
- PI servo with a drift integrator, saturation and conditional integration,
  lock detector, holdover, and a reacquisition sweep that moves only the
  interrogation word.
- Interrogation and output-correction words written in the guard slot. The
  output word never carries Δ.
- 64-bit time of day on the corrected period with a 1PPS edge to a sixteenth
  of a tick, phase step and bounded slew.
- APB4 registers with staging, checked commit and six interrupts. The C
  register header is `sw/kfl_regs.h`.

The block is specified in two documents: the design specification
(`doc/design.rst`) and the interface specification (`doc/interface.rst`), which
gives the ports, protocols and registers. The design review
(`doc/design_review.rst`) holds the review of the plan, and the test plan
(`doc/test_plan.rst`) lists the tests and cover points.

## Building and testing

`make ci` runs what CI runs. `bash .ci/run` installs what it needs first and
then calls `make ci`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | the self-checking unit and top-level tests of `dv/tests/*.list` in the simulator |
| `make formal` | SymbiYosys proofs of the sequencer's ordering and the shadow registers (`formal/`) |
| `make mutants` | the mutation rows of the units whose own tests pass (`dv/mutants/`) |
| `make coverage` | line and branch coverage in Verilator and the test plan's cover points |
| `make synth` | synthesis for ASAP7 at 425 MHz: area, multiplier count, setup slack |
| `make release` | synthesis, place and route of the whole block at full size, layout checks at both corners, equivalence of both netlists, netlist tests and the reset check |

The team's tools, and which one runs each step, are described in `tools/`.

## Measured results

Figures from the last runs before this release of the repository. Simulation
figures are printed by the tests as `METRIC` lines.

| figure | target | measured | make target |
|---|---|---|---|
| lock from 0.2 half-width under noise and drift | within 40 patterns | 10 patterns (`lock_acq`) | `make test` |
| mean residual over the next 200 patterns against the model's mean | within 0.01 half-width | -0.00276 against -0.00271 half-width (`lock_acq`) | `make test` |
| light edges over 2,000 cycles of 20,000 ticks, tick and fine code | every edge exact | 8,000 edges, 0 mismatches; conversions per window constant over 2,000 windows (`edges_2000`) | `make test` |
| 1PPS edges over 2,000 seconds of compressed time, tick and fine code | every edge exact | 2,000 edges, 0 mismatches (`pps_2000`) | `make test` |
| words on time at the densest legal timing (110-tick conversions every 170 ticks, DEAD at its minimum) | no late word, no ADC fault | 400 cycles, 0 late words, 0 faults (`dense_timing`) | `make test` |
| loop step and noise response against the closed-loop transfer function | within the test's tolerance of 11.19 LSB | worst error 3.96 LSB (`loop_tf`) | `make test` |
| standard-cell area after synthesis | under 15,000 µm² | 3,217 µm² | `make synth` |
| multipliers in the synthesized design | exactly 1 | 1 | `make synth` |
| worst setup slack after synthesis at 2.353 ns, slow corner | >= 0 | +123 ps | `make synth` |
| layout of the whole block (28,612 cells, full size) | every net routed, no DRC | 0 unrouted nets, 0 router and final DRC violations, 0 antennas | `make release` |
| setup / hold worst slack after routing, slow corner | >= 0 | +63.7 ps / +90.1 ps | `make release` |
| setup / hold worst slack after routing, fast corner | >= 0 | +414.1 ps / +17.1 ps | `make release` |
| synthesized and routed netlists against the RTL | equivalent | both equivalent | `make release` |
| synthesized netlist: top-level tests and reset from unknown state | pass, outputs known | `reg_reset`, `commit_boundary` and the reset check pass | `make release` |
| ALU routine latencies (grant to done) | within the budgets of the interface specification | WORD 17, CLK_WIN 15, LAS_WIN 8, SERVO 75, DRIFT 13, SWEEP 31, LAS_SRV 30, CHECK 124 ticks | `make test` |
| mutation rows (deliberate test bugs, one line each) | every row killed, proved equivalent, or at most two waived | 30 run, 30 killed, 0 proved equivalent, 0 waived | `make mutants` |
| proofs of sequencer ordering and shadow registers | proved | 2 unbounded proofs pass, their cover tasks reach every cover point | `make formal` |
| line and branch coverage of the RTL | 90% each | 99.2% of lines, 97.5% of branches, 2 of each excluded with reasons | `make coverage` |
| cover points of the test plan | every point hit | 32 of 36 hit; the other 4 are listed in `dv/cov/known_unhit.txt` with reasons | `make coverage` |

## Known issues

- The equivalence checks run with the checker's control rule off, because the
  checker finds no partner for the second reset-synchronizer stage and gives
  no answer with it on. Glitches on clocks and resets are therefore not
  checked by equivalence. Both netlists are proved equivalent otherwise.
  A synchronizer coded as two single-bit flops was tried and still gets no
  answer, so the two-bit coding was kept (details in `tools/`).
- SEQ_FAULT (a late WORD) cannot occur at the top level in a configuration
  that passed CHECK, so its top-level cover point is never hit. The unit test
  `syn_late` forces late words and checks the skipped load, the discarded
  cycle and SEQ_FAULT.
- STATUS.AC_SAT and AL_SAT can never be set in an accepted configuration (the
  largest lock-in sums stay below 2^35), and no test drives the drift
  integrator d to its limit (it needs over 4,000 updates at the largest
  error), so D_SAT is never seen set. Their cover points and SEQ_FAULT's are
  the four unhit points of the coverage figure above.
- Synthesis aims at 92% of the period, because the slack report that signs
  it off times wires by fan-out with an ideal clock and is slower than the
  estimate that synthesis builds against. The layout closes at the full
  period with the slack given above.
- The ALU's datapath registers (about 370 bits) have no reset. Outputs do not
  depend on them before a routine writes them, and the reset check of the
  synthesized netlist passes.
- Coverage runs shorten the longest tests (the lengths and reasons are in
  `dv/cov/overrides.txt`), because Verilator runs the design about ten times
  slower than the simulator.
- The ADC master formal proof is not part of `make formal`. A trial proof of
  "SCK only during a readout" gave no answer in 420 s; the property is
  checked as an assertion in every simulation.
- Cases that only a configuration refused by CHECK can produce are flagged
  by assertions rather than handled: an ALU routine still running when its
  pattern's mode changes, the guard-slot load falling between LAS_SRV's word
  writes, and a readout ending in the tick another conversion times out.
- `holdover_pps` passes under both readings of when a new time increment is
  first used, so it cannot tell them apart. `unlock_hold` drives the error
  open loop rather than through a closed-loop line step.
- The laser tests keep the clock loop in ACQUIRE.
