# Khojak

This repository holds three blocks of a chip-scale atomic clock and
time-transfer controller, each usable alone, for ASAP7. Khojak-FLL is the
interrogation and frequency-lock controller of a pulsed CPT Ramsey atomic
clock, released here as 1.0. The DDMTD block is a digital dual mixer time
difference phase detector with two servo loops, for sub-nanosecond time
transfer over fiber. The GNSS block disciplines a local time scale to the 1PPS
of a GNSS receiver, with sawtooth correction and holdover learning. The blocks
share only the library units `kfl_sync`, `kfl_rst_sync`, `kfl_mul` and
`kfl_arb`, and the GNSS block also uses Khojak-FLL's time-of-day unit
`kfl_tod` (with its package `kfl_tod_pkg`) as its time scale.

## Khojak-FLL 1.0

Khojak-FLL sequences the Ramsey cycle to a sixteenth of a clock tick, reads the
photodetector ADC, demodulates a clock and a laser lock-in channel, runs a PI
servo with a drift integrator on one shared microcoded ALU (one 18x24
multiplier, one 48-bit adder), writes two 48-bit synthesizer words, keeps a
64-bit time of day with a 1PPS output, and is programmed over APB4. It runs on
one clock of 425 MHz.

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

### Features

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

The block is specified in two documents: the Khojak-FLL design specification
(`doc/design.rst`) and the Khojak-FLL interface specification
(`doc/interface.rst`), which gives the ports, protocols and registers. Its top
is `kfl_top`, its file list `rtl/kfl.f`, its constraints `syn/kfl.sdc` and its
layout settings `pnr/config.mk`.


## DDMTD phase detector and servo

The DDMTD block samples each input clock (up to 156.25 MHz) with a helper
clock at f·N/(N+1), N = 2^10 to 2^16, stamps the rising beat edges with a
20-bit helper-cycle counter, and turns the stamps into phase and frequency
errors in tag units of T/N (0.49 ps at 125 MHz and N = 2^14). A HELPER loop
steers the helper oscillator onto REF, and a MAIN loop phase-locks the local
oscillator (FB) to REF at a programmable setpoint. It has two clock domains,
the helper clock (timed at 200 MHz) and the system clock (425 MHz).

```
               helper domain (clk_dmtd_i)        |  system domain (clk_i)
                                                 |
 dd_clk_i[n] --> kfl_dd_tag --- stamp ---> kfl_dd_cdc --> kfl_dd_pd -- REF/FB updates --> kfl_dd_srv --> dac_h_*, dac_m_*
  (one per       mixer, deglitcher,      (four-phase  |   order, wrap, errors,               | HELPER, MAIN loops
   channel)      LOS timer                handshake)  |   AUX averages, watchdog            | requests, responses
                     ^                                |        | AUX sums                   v
                 kfl_dd_hctl <----- settings ---- kfl_dd_cdc <-+------ kfl_dd_reg <-- APB4   kfl_dd_mac
                 tag counter,        bundle           |        |        irq_o                 (one 18x24 multiplier,
                 tagging enable                       |        +-------------------------->   one 48-bit adder)
                     LOS and "helper ready" levels ---+--> kfl_sync
```

### Features

- Two to four channels (`NumCh`, 3 by default): REF, FB and AUX, each with a
  three-stage mixer synchronizer and a deglitcher that stamps the centroid of
  the glitch region, abandons a window after N/4 cycles and flags the next
  stamp.
- Loss of signal after `LOS_BEATS`·N helper cycles, gap, glitch and overrun
  flags on each stamp, and a stamp after a gap used only as a previous stamp.
- Four-phase crossings for stamps and for the helper-domain settings, which
  are sent again after a reset of the helper domain alone.
- Helper and main phase and 20-bit period errors, AUX block averages of 2^A
  samples unwrapped against the first of each block, and a system-domain
  watchdog that treats a stopped helper clock as a helper-domain reset.
- Two loops with OFF, FREQ, PHASE and HOLD, frequency pre-lock, a capture
  range search, PI with saturation and conditional integration, lock
  detectors, holdover on an averaged integrator with a one-LSB-per-step ramp,
  and a slewed MAIN setpoint.
- One shared multiply-add unit, one update at a time, at most 88 ticks from an
  update to its DAC strobe.
- APB4 registers with nine interrupts. The C register header is
  `sw/kfl_dd_regs.h`.

The block is specified in the Khojak DDMTD design specification
(`doc/ddmtd_design.rst`) and the Khojak DDMTD interface specification
(`doc/ddmtd_interface.rst`). Its top is `kfl_dd_top`, its file list
`rtl/kfl_dd.f`, its constraints `syn/kfl_dd.sdc` and its layout settings
`pnr/kfl_dd.mk`.

## GNSS disciplining block

The GNSS block measures the 1PPS of a GNSS timing receiver against a local
time scale, removes the receiver's sawtooth with the quantization error that
the receiver reports for each pulse, and runs a servo that steers the time
scale onto GNSS time, either digitally (the time scale advances by 1 + y per
tick) or through the oscillator (y on `freq_word_o`). While it is locked it
learns the oscillator's frequency and linear aging over windows of slots, and
when GNSS is lost it keeps time in holdover on the learned prediction. It runs
on one clock of 425 MHz and uses Khojak-FLL's time-of-day unit `kfl_tod` as
its time scale.

```
 gnss_pps_i --> kfl_gnss_pps --- accepted pulses, slot closes ---> kfl_gnss_srv --> freq_word_o, freq_load_o
               sync, width filter, stamp,                          | modes, PI, jam, learning,
               slots, checks, QERR pairing, LOS                    | holdover, load tick
                   ^        ^                                      | requests   ^ responses
                   |        | position                             v            |
                   |     kfl_tod <-- increment, jam, slew ----  kfl_gnss_mac ---+
                   |        |                                   (one 18x24 multiplier,
                   |        +--> pps_o, pps_fine_o               one 48-bit adder)
                   |
              kfl_gnss_reg <-- APB4, irq_o (settings, QERR, status, readback, counters)
```

### Features

- Synchronized 1PPS input with polarity, minimum-width qualification and a
  glitch counter, stamped from the time scale's position less the
  synchronizer latency plus half a tick, in phase units of 2^-8 tick.
- Slots of one local second that close exactly once, also across a phase
  step or jam in either direction; double-pulse, outlier-window and GNSS_OK
  checks; loss of signal after 1 to 15 empty slots.
- Sawtooth correction from QERR writes tagged with their slot, consumed only
  by an accepted pulse with a matching tag, with SAW_MISS, SAW_REQ, an
  overwrite counter, a report sign and the cable and receiver delay.
- Servo modes OFF, ACQUIRE (frequency steps on the pulse-to-pulse change,
  then one jam), TRACK (PI with the te clamp holding the integrator,
  conditional integration at the y limits, lock and loss-of-lock detectors,
  phase-jump detection) and HOLDOVER (entry on LOS or GNSS_OK low, exit after
  REACQ_CNT pulses with no step in y, or through one jam).
- Learning of the average and the aging over windows of 2^W slots with a
  smoothed slope, discarded cut windows, and a holdover prediction that adds
  the drift every slot with no multiply; learned values readable and
  writable.
- One shared multiply-add unit with its own micro-op table, one routine at a
  time. Every pulse and slot close is granted within 78 ticks and reaches its
  load tick within 125, whatever software writes, because a LOAD never runs
  ahead of a waiting event and at most four changes between routines are
  made while events wait. The pulse queue holds two pulses, so pulses of
  neighbouring slots a few ticks apart are never lost.
- APB4 registers with ten interrupts. The C register header is
  `sw/kfl_gnss_regs.h`.

The block is specified in the Khojak GNSS disciplining design specification
(`doc/gnss_design.rst`) and the Khojak GNSS disciplining interface
specification (`doc/gnss_interface.rst`). Its top is `kfl_gnss_top`, its file
list `rtl/kfl_gnss.f`, its constraints `syn/kfl_gnss.sdc` and its layout
settings `pnr/kfl_gnss.mk`.

The design review of every block, with the test or run that covers each
finding, is in `doc/design_review.rst`, and the test plan of every block in
`doc/test_plan.rst`.

## Building and testing

`make ci` runs what CI runs. `bash .ci/run` installs what it needs first and
then calls `make ci`. Targets that build one block take `BLOCK=kfl` (the
default), `BLOCK=dd` or `BLOCK=gnss`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build of each block |
| `make elab` | synthesis reads each whole block and refuses latches, loops, undriven and multiply driven nets |
| `make test` | the self-checking unit and top-level tests of `dv/tests/*.list` (the DDMTD block's lists are `dd_*.list`, the GNSS block's `gnss_*.list`) in the simulator, the longest acceptance tests at the shorter lengths of `dv/tests/short.txt` |
| `make accept` | the tests of `dv/tests/short.txt` at the full lengths of their acceptance criteria (not part of `make ci`) |
| `make formal` | SymbiYosys proofs of every block (`formal/`) |
| `make mutants` | the mutation rows of the units whose own tests pass (`dv/mutants/`) |
| `make coverage` | line and branch coverage of each block in Verilator and the test plan's cover points |
| `make synth` | synthesis of one block for ASAP7: area, multiplier count, setup slack |
| `make release` | synthesis, place and route of one block at full size, layout checks at both corners, equivalence of both netlists, netlist tests and the reset check |

The team's tools, and which one runs each step, are described in `tools/`.

## Measured results

Figures from the last runs before this release of the repository (`make ci`,
`make accept` and `make release` of each block). Simulation figures are printed by the tests
as `METRIC` lines.

### Khojak-FLL 1.0

| figure | target | measured | make target |
|---|---|---|---|
| lock from 0.2 half-width under noise and drift | within 40 patterns | 10 patterns (`lock_acq`) | `make test` |
| mean residual over the next 200 patterns against the model's mean | within 0.01 half-width | -0.00276 against -0.00271 half-width (`lock_acq`) | `make test` |
| light edges over 2,000 cycles of 20,000 ticks, tick and fine code | every edge exact | 8,000 edges, 0 mismatches; conversions per window constant over 2,000 windows (`edges_2000`) | `make accept` |
| 1PPS edges over 2,000 seconds of compressed time, tick and fine code | every edge exact | 2,000 edges, 0 mismatches (`pps_2000`) | `make accept` |
| words on time at the densest legal timing (110-tick conversions every 170 ticks, DEAD at its minimum) | no late word, no ADC fault | 400 cycles, 0 late words, 0 faults (`dense_timing`) | `make test` |
| loop step and noise response against the closed-loop transfer function | within the test's tolerance of 11.19 LSB | worst error 3.96 LSB (`loop_tf`) | `make test` |
| standard-cell area after synthesis | under 15,000 µm² | 3,250 µm² | `make synth` |
| multipliers in the synthesized design | exactly 1 | 1 | `make synth` |
| worst setup slack after synthesis at 2.353 ns, slow corner | >= 0 | +106 ps | `make synth` |
| layout of the whole block (28,807 cells, full size) | every net routed, no DRC | 0 unrouted nets, 0 router and final DRC violations, 0 antennas | `make release` |
| setup / hold worst slack after routing, slow corner | >= 0 | +74.5 ps / +88.4 ps | `make release` |
| setup / hold worst slack after routing, fast corner | >= 0 | +423.1 ps / +17.5 ps | `make release` |
| synthesized and routed netlists against the RTL | equivalent | both equivalent | `make release` |
| synthesized netlist: top-level tests and reset from unknown state | pass, outputs known | `reg_reset`, `commit_boundary` and the reset check pass | `make release` |
| ALU routine latencies (grant to done) | within the budgets of the interface specification | WORD 17, CLK_WIN 15, LAS_WIN 8, SERVO 75, DRIFT 13, SWEEP 31, LAS_SRV 30, CHECK 124 ticks | `make test` |
| mutation rows of Khojak-FLL, M01 to M31 without M06, whose line is gone (deliberate test bugs, one line each) | every row killed, proved equivalent, or at most two waived | 30 run, 30 killed, 0 proved equivalent, 0 waived | `make mutants` |
| proofs of the sequencer, shadow registers, ALU grants and latencies, ADC conversion accounting and lock-in pattern records | proved | 5 unbounded proofs pass (3 by `abc pdr`, the ALU and ADC by k-induction; the ADC at two-bit codes), their cover tasks reach every cover point | `make formal` |
| line and branch coverage of the RTL | 90% each | 99.2% of lines, 97.6% of branches, with the exclusions of `dv/cov/exclusions.txt` | `make coverage` |
| cover points of the test plan | every point hit | 33 of 36 hit; the other 3 are listed in `dv/cov/known_unhit.txt` with reasons | `make coverage` |
| drift integrator d driven into both limits with the error reversing, D_SAT, one-G-step exit | clamps, never wraps | 5 clamps, one exact landing on the limit, checked against the servo model (`srv_d_sat`) | `make test` |
| every 1PPS edge across holdover entry and exit against the exact model | every edge exact | 37 edges, 0 mismatches, 6 placed where the two readings of the increment timing differ (`holdover_pps`) | `make test` |

### DDMTD block

| figure | target | measured | make target |
|---|---|---|---|
| AUX phase stepped over one input period in 64 steps (125 MHz, N = 2^14, 3 ps rms), every 64-sample block mean | within ±2 tag units of the model and continuous across the wrap | 0 tag units from the model; at most 1.09 tag units from the ideal phase (`dd_aux_sweep_0` to `_3`) | `make accept` |
| deglitcher bias, mean stamp error over 1,000 beats per channel | within ±0.5 tag unit at 0, 2, 5 and 10 ps rms | 0.22 to 0.44 at 0 ps, -0.002 to 0.057 at 2 ps, -0.024 to 0.038 at 5 ps, -0.023 to 0.135 at 10 ps, measured from the stamp's time point (`dd_tag_bias_*`, see the known issues) | `make accept` |
| MAIN from 5 ppm with the helper exact at N = 2^14: lock, then mean phase error over 1,000 beats | within ±1 tag unit of the setpoint | lock after 128 beats, mean 0.001 tag unit, rms 3.0 (`dd_main_lock`) | `make accept` |
| MAIN from 5 ppm with HELPER locked on its oscillator at N = 2^14: lock, then mean phase error over 1,000 beats | within ±1 tag unit of the setpoint | HELPER lock after 80 beats, MAIN lock 93 beats after its enable, mean 0.009 tag unit, rms 2.76 (`dd_main_lock_helper`) | `make accept` |
| phase-step response of each loop against the SciPy response | within the test's tolerance of 8 tag units | worst 1.12 (HELPER) and 1.73 (MAIN) tag units (`dd_step_helper`, `dd_step_main`) | `make test` |
| setpoint move of half a period | no step above SLEW, MAIN locked throughout, SHIFT_DONE | largest step 8 with SLEW 8, locked, SHIFT_DONE raised (`dd_slew`) | `make test` |
| pull-in at both edges of the capture range and from beyond it where the beat period grows, N = 2^10, 2^14, 2^16 | lock | all 9 lock, within 51 to 103 beats (the nine `dd_pull_in_*` lines of `dd_top.list`) | `make test` |
| REF lost soon after lock with a large P term | HOLD within LOS_BEATS·N cycles, no DAC step above 1 LSB, relock | HOLD after 4,101 helper cycles with an LOS time of 4,096, largest step 1 LSB, relock in 24 beats (`dd_ref_loss`); REF back during the ramp: largest step 1 LSB (`dd_ref_back_mid_ramp`) | `make test` |
| helper clock stopped | HOLD and HELPER_LOST within WD_TICKS | HELPER_LOST 20,932 ticks after the last stamp with WD_TICKS 20,909 and 2 ticks of stated latency (`dd_helper_stop`) | `make test` |
| update to DAC strobe, shared unit free / busy | under 200 ticks | FREQ 27 / 70, PHASE 44 / 88 ticks, the larger of the two loops (`dd_srv_latency`) | `make test` |
| standard-cell area after synthesis | under 5,000 µm² | 2,502 µm² | `make synth BLOCK=dd` |
| multipliers in the synthesized design | exactly 1 | 1 | `make synth BLOCK=dd` |
| worst setup slack after synthesis (425 MHz and 200 MHz, slow corner) | >= 0 | +107.6 ps | `make synth BLOCK=dd` |
| layout of the whole block (22,040 cells) | every net routed, no DRC | 0 unrouted nets, 0 router and final DRC violations, 0 antennas | `make release BLOCK=dd` |
| setup / hold worst slack after routing, slow corner | >= 0 | +155.1 ps / +88.8 ps | `make release BLOCK=dd` |
| setup / hold worst slack after routing, fast corner | >= 0 | +378.2 ps / +17.1 ps | `make release BLOCK=dd` |
| `dd_clk_i` sampling instant (pin to mixer D less the clock arrival at that flop), spread across channels | under 20 ps at each corner | 0.1 ps slow (pin to D 17.6 to 21.3 ps, clock 83.5 to 83.6 ps), 0.1 ps fast (9.3 to 9.8 ps, 47.9 to 48.0 ps) | `make release BLOCK=dd` |
| paths between the two clocks, each bounded to one receiving period (half a system period into the system clock's synchronizers) | every path bounded, no negative slack at either corner | 24 paths to the helper clock, worst +4,723.0 ps slow and +4,870.8 ps fast; 79 to the system clock, worst +1,014.6 ps slow and +1,104.6 ps fast | `make release BLOCK=dd` |
| synthesized and routed netlists against the RTL | equivalent | both equivalent | `make release BLOCK=dd` |
| synthesized netlist: top-level tests and reset from unknown state | pass, outputs known | `dd_ctl_reg_reset`, `dd_stamps` and the reset check pass | `make release BLOCK=dd` |
| mutation rows M32 to M61 (deliberate test bugs, one line each) | every row killed, proved equivalent, or at most two waived | 27 run, 25 killed, 3 proved equivalent, 2 waived with reasons | `make mutants` |
| proofs of the crossings, the deglitcher, the servo's update boundaries and the settings resend | proved | 4 unbounded `abc pdr` proofs pass, their cover tasks reach every cover point | `make formal` |
| line and branch coverage of the block's RTL, cover points | 90% each, every point hit or listed | 100.0% of lines, 100.0% of branches, with the exclusions of `dv/cov/exclusions.txt`; 59 of 61 cover points, the two AVG_SAT points listed in `dv/cov/dd_known_unhit.txt` | `make coverage` |

### GNSS block

| figure | target | measured | make target |
|---|---|---|---|
| sawtooth: ±10 ns in bridges, 2 ns rms receiver noise, locked, 1,000 pulses, 1PPS output against the true second | mean within ±1 ns, rms under 2 ns, correction off outside a bound | mean 0.016 ns, rms 0.934 ns; correction off at the same seed mean 0.227 ns, rms 6.85 ns (`gnss_sawtooth`, `gnss_sawtooth_off`) | `make test` |
| acquisition from ±5 ppm equivalent (TPS 2^17) and ±0.3 s, both signs of each, and once in OSC mode | one jam, lock within 100 pulses, then within ±10 ns | one jam in each of 5 runs, lock at pulse 18 to 29, worst 1PPS error after lock 7.58 ns (`gnss_acquire_*`) | `make test` |
| phase and frequency step response against the SciPy response, DIGITAL and OSC | within the test's tolerance | worst 3 and 272 phase units for the phase step (tolerances 262 and 486), 3 and 240 for the frequency step (tolerances 190 and 414) (`gnss_step_*`, `gnss_freq_step_*`) | `make test` |
| noise response against the SciPy response, 3,000 pulses | output variance within the test's tolerance | 0.212 against 0.212 tick² (DIGITAL), 0.221 against 0.210 tick² (OSC), tolerance ±0.18 (`gnss_noise_*`) | `make test` |
| holdover learning: 16 windows learned, then 2,000 pulses of holdover, DIGITAL and OSC | drift within 5% of the aging, end error within 10% of ½·D·t², y equal to the p recursion every slot | DIGITAL: drift -0.8% from the aging, end error 90 ticks against ½·D·t² of 2,458 ticks (3.7%); OSC: drift +0.8%, end error 50 ticks (2.0%); in each 2,000 of 2,000 holdover y equal to the recursion from the read-back a and d (`gnss_hold_learn`, `gnss_hold_learn_osc`) | `make test` |
| 1PPS edges across holdover entry and exit, DIGITAL and OSC | every edge equal to the edge model, to the fine code | 34 edges across entry and exit in each mode, 0 mismatches (`gnss_hold_edges_digital`, `gnss_hold_edges_osc`) | `make test` |
| exit from holdover 60,000 ticks off at TPS 2^17, JAM_EN clear and set | slew exactly Kp·clamp per pulse, no overshoot; exactly one jam | 12 clamped pulses, mean slew -2,293.9 against Kp·clamp -2,293.8 ticks, lowest te -4,487 ticks; with JAM_EN one jam (`gnss_hold_clamp_slew`, `gnss_hold_clamp_jam`) | `make test` |
| event to grant and to load tick of a routine, with software writing at the fastest APB rate | under 256 ticks | worst cases reached exactly and never passed: pulse 77 / 124 ticks, close 56 / 74 ticks (`gnss_srv_worst`); register-rate toggling of EN, HOLD_EN, GNSS_OK and the learned values with pulses and closes, one routine per event in event order (`gnss_srv_toggle_*`, `gnss_ctl_holdoff_*`) | `make test` |
| pulses of neighbouring slots 2 to 8 ticks apart around the close, OFF and ACQUIRE | pulse N, close N, pulse N + 1, no event lost, loads and y as the model | every placement and spacing in order, no event lost, every load tick and word equal to the model's (`gnss_ctl_neighbours_off`, `gnss_ctl_neighbours_acquire`, `gnss_ctl_pair_behind_load`) | `make test` |
| standard-cell area after synthesis, time scale included | under 5,000 µm² | 3,549 µm² | `make synth BLOCK=gnss` |
| multipliers in the synthesized design | exactly 1 | 1 | `make synth BLOCK=gnss` |
| worst setup slack after synthesis at 2.353 ns, slow corner | >= 0 | +122.6 ps | `make synth BLOCK=gnss` |
| layout of the whole block (31,502 cells) | every net routed, no DRC | 0 unrouted nets, 0 router and final DRC violations, 0 antennas | `make release BLOCK=gnss` |
| setup / hold worst slack after routing, slow corner | >= 0 | +80.9 ps / +85.0 ps | `make release BLOCK=gnss` |
| setup / hold worst slack after routing, fast corner | >= 0 | +421.2 ps / +14.2 ps | `make release BLOCK=gnss` |
| synthesized and routed netlists against the RTL | equivalent | both equivalent | `make release BLOCK=gnss` |
| synthesized netlist: top-level test and reset from unknown state | pass, outputs known | `gnss_ctl_reg_reset` and the reset check pass | `make release BLOCK=gnss` |
| proofs of the slot closes, QERR use, routine accounting, routine order, both queue bounds, the grant and load-tick bounds, load ticks and holdover entries | proved | the pulse front end by k-induction (length 8) at TPS 8 to 64, the servo by k-induction (length 4) with the mac abstracted, pulses of neighbouring slots two ticks apart and every setting free in every tick; their cover tasks reach every cover point (see the known issues) | `make formal` |
| mutation rows M62 to M91 (deliberate test bugs, one line each) | every row killed, proved equivalent, or at most two waived | 27 run, 25 killed, 3 proved equivalent (`dv/mutants/equiv.py`), 2 waived with reasons | `make mutants` |
| line and branch coverage of the block's RTL, cover points | 90% each, every point hit or listed | 99.7% of lines, 99.7% of branches, with the exclusions of `dv/cov/exclusions.txt`; 70 of 70 cover points | `make coverage` |

## Known issues

### Every block

- `make test` and the mutation runs take the longest acceptance tests at the
  shorter lengths of `dv/tests/short.txt`, so that CI fits its time on two
  cores. The lengths that the acceptance criteria state run in `make accept`,
  which is not part of `make ci`, and the figures of those tests above are
  from `make accept`.

### Khojak-FLL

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
  largest lock-in sums stay below 2^35). Their cover points and SEQ_FAULT's
  are the three unhit points of the coverage figure above. D_SAT is reached
  only by the servo's own testbench (`srv_d_sat`), because from the plant the
  drift integrator needs about 2^22 patterns at the largest error.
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
- The ADC master is proved at two-bit codes and 4-bit interval counters, with
  one legal configuration held for the whole run and the sequencer replaced
  by free phases that follow the commit rules, so configuration changes at
  apply are not covered by that proof. The ALU and ADC proofs are
  k-induction proofs, because `abc pdr` had not decided them after 600 s.
- Cases that only a configuration refused by CHECK can produce are flagged
  by assertions rather than handled: an ALU routine still running when its
  pattern's mode changes, the guard-slot load falling between LAS_SRV's word
  writes, and a readout ending in the tick another conversion times out.
- `holdover_pps` separates the specified use of a new time increment from
  the use one tick later, shown on a copy of the time-of-day unit with the
  later reading. No one-line change uses the increment one tick earlier, so
  the earlier reading is separated only in the testbench's model.
- The laser tests keep the clock loop in ACQUIRE.

### DDMTD block

- The coverage run leaves out 16 long tests (`dv/cov/omitted.txt`), the
  N = 2^14 and 2^16 pull-ins, the two MAIN lock runs, the AUX sweep and the
  bias runs, because each takes 2 to 23 minutes in Verilator. A run of all 113
  tests reached the same lines, branches and cover points as the 97 that are
  kept.
- The deglitcher bias is measured from the time a stamp stands for, half a
  tag unit before the sample that closes a clean edge, as the design
  specification defines it. Measured from the true edge, the means are 0.48 to
  0.64 tag units at 2 to 10 ps rms (above 0.5 on some channels) and 0.72 to
  0.94 at 0 ps. The half unit is common to every channel and cancels in every
  phase and period.
- The layout spread of the `dd_clk_i` paths is static timing without on-chip
  variation, and nothing but the 400 ps maximum delay constrains it. The
  mixer flops also match the constraint that bounds every synchronizer's
  first flop to one helper period, and keep the 400 ps bound of their input
  pins because an exception from a pin outranks one from a clock, which the
  routed timing shows in force.
- Metastability is modelled only in simulation, by the synchronizer model
  that `dd_search_steps` turns on (a changing first-stage bit settles at that
  edge or the next, by a seeded draw), and not in the proofs. The crossing
  bounds of the interface specification count one extra cycle per
  synchronizer, and each reset must last at least three periods of the other
  domain's clock.
- The search pulse does not depend on the order in which the LOS level, the
  LOS toggle and the helper-ready level arrive only while bits launched at one
  helper edge settle at most one system edge apart, which the half-period
  bound on the synchronizer paths into the system clock gives. An expiry
  followed by a stamp one helper cycle later keeps LOS high for about two
  system ticks, so its search pulse can still be lost. No test drives that
  case.
- Hold is not timed on paths between the two clocks, because a synchronizer's
  first flop may take either value and a held word does not change while the
  other side reads it.
- A stamp taken in the tick in which its channel's LOS bit rises is still
  used, for a loop update or as an AUX sample. The interface specification
  discards a stamp that arrives in that tick or waits behind other channels'
  stamps, and does not say whether "two REF stamps taken after the LOS bit
  rose" counts a REF stamp taken in the rise tick. Found by reading the RTL.
  The model of the control testbench takes such a stamp as used, and no
  test checks that it gives an update.
- Equivalence runs with the control rule off, as for Khojak-FLL, so the
  crossings between the two clocks are not checked by equivalence.
- The settings resend after a helper-domain reset is proved in two parts (the
  register file's side, and the crossing with the helper-domain latch), joined
  by argument. The deglitcher is proved at N = 16 and 32, without its LOS
  timer.
- A ramped HOLD drops loop updates until the word reaches the hold target, up
  to the distance times HOLD_STEP ticks (about 2.6 ms for a 2,560 LSB ramp at
  the default step). A frozen HELPER HOLD and a loss of lock return to FREQ
  with i kept, so the first FREQ update drops the last P term in one step. A
  HELPER in FREQ with REF absent searches until its integrator reaches a
  limit.
- `dd_main_lock_helper` enables MAIN only after HELPER has locked, so the
  rule that MAIN enters PHASE only with HELPER locked or HELPER_EXT is
  checked by the servo's own testbench (`dd_srv_handover`) and not at the top
  level. The test runs at one seed and one helper offset.
- H_AVG_SAT and M_AVG_SAT can never be set, because an average step always
  lands between the average and i. Mutation rows M33 (the crossing's data word
  after a destination reset, never read while valid is 0) and M55 (that
  saturation bit moved to the other loop) are waived for these reasons.
- The overrun and glitch counters count stamps that carry a flag, not single
  events. A loop update that finds its queue full, and a third AUX sample
  while two wait, are dropped without a count, which cannot happen while
  updates are shorter than a beat. WD_TICKS must exceed the LOS time plus one
  beat period, or the watchdog fires on a channel that is only losing its
  signal.

### GNSS block

- The servo is proved with the mac replaced by a model of its handshake
  (any response within each routine's latency), and the pulse front end with
  a model of the time scale that makes no seconds load and takes TPS changes
  only above the tick count, so a TPS lowered below the count (a specified
  re-base) is not covered by the proof. The servo proof takes
  closes at least 128 ticks apart. Two software steps of the time scale in
  OFF may bring two closes as close as 78 ticks, and closes from 78 to 127
  ticks apart are not covered by the proof. Software must not issue two steps
  within 77 ticks that together pass a whole second, or two slot closes
  could come closer than the servo's queues allow. The servo's `reach` task
  spaces closes 8 ticks apart, so its traces are not traces of the proof's
  assumptions.
- The limit of four changes between routines acts only when changes come
  faster than one every second tick. Through the APB, with one access every
  two ticks, at most three changes are due at once in the register-rate
  toggle tests, and the limit is reached at the top level only by the
  directed `gnss_ctl_change_limit`. The worst waits of 78 and 125 ticks need
  pulse events in neighbouring ticks or commits every tick at the servo's
  own ports, so they are reached only in the servo's testbench; through the
  front end the worst is 77 and 124 ticks. That a holdover entry or a phase
  jump is never held past the close that must run after it rests on the
  same two-tick spacing of APB writes.
- A third pulse that arrives while two wait is dropped, so the order of the
  waiting ones is kept, and the `pulse_queue_no_overrun` assertion flags it.
  The front end cannot produce it while closes are at least TPS/2 apart,
  which the proof shows, and no test drives it: a servo test that did was
  taken out because the assertion stops its run.
- Mutation rows M73 and M74 (two status flags of the mac written where no
  later micro-op reads them) are waived as equivalent by reading, because a
  miter with the two multipliers had not ended after 1,200 s.
- The coverage run leaves out 13 GNSS tests (`dv/cov/omitted.txt`), the
  longest loop and holdover runs, whose points the other tests reach.
- The register file refuses three settings beyond the ranges that the plan
  names as refusals: a gain shift below -16, W outside 2 to 16 and LOS_SLOTS
  of 0. Y_MAX resets to 0. While it stays 0, y is Y_BIAS as written in OFF
  and from the change to ACQUIRE until the first routine that clamps i or y,
  which sets y to 0.
- The LEARNED interrupt, I_SAT and Y_SAT in TRACK and the negative limit of
  p are checked only in the servo's own testbench. The OSC learning test
  settles the oscillator in 64 ticks, 1.6% of its compressed second, so it
  barely exercises the settling, and it checks the time error that holdover
  adds (0.4 ticks at entry) rather than the error from the true second.
- The interface specification leaves four points of STATUS and readback
  open, and the control testbench does not check them: the tick in which
  BUSY follows an event, a grant and a load (the model compares BUSY only
  away from its transitions); whether I_SAT, Y_SAT, P_SAT and D_SAT are
  cleared when y or i is copied (OFF routines, HOLD, recovery, the change to
  OFF), which its model does not predict; Y_LO between the change to OFF and
  its load; and which stage of LOS gates STATUS.LEARNING and the refusal of
  a write of a or d in the two ticks after a close that raises LOS.
- The random order tests at the top level send no outliers, so no phase
  jump meets the write bursts there. `gnss_srv_toggle_mixed` sends outliers
  with register-rate writes at the servo's own ports.
- No test checks a pulse stamp made in the ticks in which a TPS write
  reaches the front end, or a TPS lowered so far below the count that the
  time scale wraps more than once.
- Equivalence runs with the control rule off, as for the other blocks.
  Metastability of the 1PPS synchronizer is not modelled.
