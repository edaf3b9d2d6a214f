# Formia-PHY

Formia-PHY is the digital training and drift-tracking subsystem of an LPDDR5/5X
mobile memory PHY. It trains the delay codes and VREF values of the PHY,
measures how the eye drifts as the die heats and the supply moves, turns the
measurements into delay-code steps, and writes them to the PHY's code register
file only inside a window that the memory controller has given up over DFI. It
is hand-written Verilog-2005 with a SystemVerilog testbench.

```
  APB3 ---> fmp_csr ------------------ configuration, status, irq ---------------+
                                                                                 |
  DFI <---> fmp_phyupd     fmp_ctrlupd     fmp_lp_freq (low power, frequency,    |
                  \             |           /            set point, clock enables)
                   +---- fmp_upd_arbiter --+ <-- ages -- fmp_latency_timers      |
                     (owner, batch, budget)               (ages, pacing, due)    |
                        |          |      |                                      |
                  apply batch  measure  train                                    |
                        v          v      v                                      |
  code bus <---- fmp_code_file <-- deltas, words -- fmp_rdc_tracker  fmp_osc_tracker  fmp_train_seq
                 (pending/active RAMs,              fmp_vref_tracker        |           ^     |
                  lane and CA units,                (gated clocks)    filter events   starts   |
                  update queue)                     fmp_vref_hold           v           |     |
                                                    (always on)       fmp_retrain ------+     |
                                                                      (always on)             |
  command injection <-------------------- fmp_cmd_inject (command table, tags) <-------------+
  command monitor, read return ---------> fmp_cmd_inject (routed read data to the trackers)
```

## Features

- APB3 registers with programmed and active copies committed at a safe point,
  sticky errors with interrupt enables, and indirect access with masked code
  writes (`IND_MASK`).
- One interface owner for phyupd, phymstr, ctrlupd, low power and frequency
  change, with response and window limits, withdrawal and a retry gap.
- ctrlupd acknowledged only for work that fits before tctrlupd_max, so an
  idle block costs the controller nothing.
- Code batches from a snapshot of dirty lanes, streamed lane by lane, with
  refresh-aligned and hard-age phyupd and phymstr escalation at AGE_MAX.
- Low-power handshakes on both DFI paths, with codes applied once the data
  path is idle and low power refused while hard-age work waits.
- Frequency change in DFI order, streaming the target set point in one pass
  and refusing unmapped and untrained set points.
- Read-center tracker with a vote per bit, one-tap steps held until they
  reach the PHY, and an adaptive interval.
- Read VREF tracker that keeps each lane's read VREF (BYTE code 5) at the
  vertical center of its eye, with an always-on hold per lane.
- Oscillator drift tracker with a pipelined IIR filter per set point, channel
  and rank, hysteresis, limit marks and a drift-rate interval.
- Low-voltage set points (`OSC_LV`) with a second bank of oscillator
  parameters and its own interval. A commit reloads the filters concerned,
  so no code moves without drift.
- Measurements of one due point started only as a whole, so a due point
  costs one window.
- Clock gating of the three trackers and the training sequencer, each of
  which drains before its clock stops in a residency.
- Code file with pending and active copies per set point in RAM macros, a
  16-entry merging update queue, stale-delta drop and a training guard.
- Command injector that plays firmware-loaded sequences in owned windows,
  with read tags that fail and then drop stray, late and missing returns.
- Microcoded training sequencer for write leveling, read gate, 2D eye sweeps,
  per-bit deskew and command/address training (program 5, CA codes per bit
  over every rank and both CS codes), with a restore and a bound on the
  start wait.
- Command/address drift tracking: a CA code word per channel and set point
  (group 3) with its own update unit, applied in every window but a
  residency, and a retrain scheduler (`fmp_retrain`) that starts program 5
  around the codes in use when the oscillator's filtered delay has drifted
  `CA_TRACK.DRIFT` taps, periodically or on request, with held firmware
  starts, strikes, backoff, a commit-time fit check and a raise rule that
  keeps the update-latency bound.
- A `test_enable` input that forces the clock gates on for scan and must be
  low in functional mode.

## Builds

| build | channels | ranks | set points | lanes | file list |
|---|---|---|---|---|---|
| large | 4 | 2 | 4 | 16 | `rtl/fmp_large.f` |
| small | 1 | 1 | 2 | 2 | `rtl/fmp_small.f` |

Both builds are the same RTL; `rtl/fmp_small.f` defines `FMP_BUILD_SMALL`,
which changes only parameter defaults. Arrays over 4,096 bits are placed as
ASAP7 `fakeram7_256x32` tiles; `dv/models/` holds their simulation models.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, registers, DFI handshakes, code bus, command and read paths, trackers, training, errors, reset |
| `doc/regmap.rst` | register map, generated from `regs/fmp_regs.toml` |
| `doc/microarchitecture.rst` | units, the signals between them, and the proofs of the handshake engines |
| `doc/design_review.rst` | findings of the design review and the tests that cover them |
| `doc/test_plan.rst` | test plan and the measured figures that are not targets |
| `doc/known_issues.rst` | failing tests, targets and checks not met or not run, and weaknesses, each with its reason |
| `syn/README.rst` | synthesis setup and results |
| `doc/layout.rst` | layout scope, settings, constraints and results of the whole block and by unit |
| `sw/fmp_regs.h` | register header for software, generated from `regs/fmp_regs.toml` |
| `tools/README.rst` | the tools, their versions and the steps each one runs |

## Building and testing

The test command, which CI runs through `.ci/run`:

```
make lint elab test formal coverage
```

| target | what it does |
|---|---|
| `make lint` | register outputs up to date, Verilator `-Wall` and slang on both builds (waivers with reasons in `lint/verilator.vlt`) |
| `make elab` | synthesis lint of both builds: no latch other than the clock gate cell, no loop, no undriven or multiply driven net, and no warning that `lint/elab_waivers.txt` does not list |
| `make test` | NumPy check of the filter reference, unit tests, top-level tests on both builds, planted faults |
| `make formal` | SymbiYosys proofs of the phyupd, ctrlupd and low-power engines, the arbiter, its update policy and due-point scheduler, the ages and worst-latency record, and the retrain scheduler (`formal/*.sby`, prove, bounded check and cover tasks) |
| `make coverage` | line, branch and cover-point coverage of the RTL in Verilator from the runs of the coverage list `dv/coverage/coverage_runs.txt`, each a run of the test lists, chosen to hit every point that all the runs hit; fails on a listed run that is not in the test lists, a failing run not in the known lists, a named cover point not hit, or a total below 90% (test plan, section Coverage, which tells how the list is chosen again) |
| `make test-idle-sweep` | the idle-window target over 50 seeds of each build (`dv/tests/idle_sweep.txt`, not in CI) |
| `make test-unit-verilator` | the clock-gate unit test alone in Verilator (`make coverage` runs it too) |
| `make synth` | synthesis and setup timing of both builds at the ASAP7 slow corner (not in CI) |
| `make pnr` | synthesis, layout and equivalence check of the whole block of both builds and of every unit, at the slow and fast corners, then `make gate-sim` (release only, not in CI) |
| `make gate-sim` | gate-level simulation of both synthesized netlists (synthesized first when stale): `upd_latency_stress` on each netlist beside its RTL run with equal port traces, and the reset from unknown state with every control output known (test plan, section Gate-level simulation; not in CI) |
| `make regs` | regenerate the register header, RTL map and register table |

`ONLY='regex'` selects test runs by their id (`name.build.seed`). The tools and
their versions are listed in `tools/README.rst`.

## Release

Release 1.0 was measured on commit `3db180e`, and read VREF tracking,
low-voltage set points, command/address drift tracking and the design mends
after it have been added since. The layouts (`make pnr`) of the whole block
of both builds and of the units whose RTL changed since command/address drift
tracking, synthesis (`make synth`) and both gate-level lists (`make gate-sim`)
come from commit `c4c3ad5`, whose RTL is that of this release. The other
units keep their layouts of commits `f41c5a9` and `f043482`
(`doc/layout.rst`). The test command passed on a clean clone of commit
`a81956c` through `.ci/run` with an empty HOME, on six cores
(`taskset -c 2-7`), in 33 min 2 s wall time with 168 CPU-minutes (user plus
system), and every target passed. Other simulations shared the machine
during that run, and each test run took about 2.4 times as long as in the
run that wrote `dv/run_seconds.txt`, so the CPU time is over the 150
minutes that CI allows (known issues). Earlier, on a clean clone of commit
`f9d5b72` on an unloaded machine, the same command took 17 min 35 s wall
time with 78 CPU-minutes on six cores, and 35 min 43 s with 69 CPU-minutes
with `JOBS=2` on two cores (commit `38460dc`). Later commits than `a81956c`
change only documents. Every other figure below comes from the run of
`a81956c`.

## Measured results

Each figure names the make target and the test run (`name.build.seed`) that
measured it.

| target | requirement | measured | make target, run |
|---|---|---|---|
| update latency, worst case over random legal phyupd delays with background ctrlupd and low power | below AGE_MAX (4,096 cycles) | 1,695 cycles (large), 3,965 (small) | `make test`, `upd_latency.large.1`, `upd_latency.small.1` |
| update latency with sparse controller windows and late legal acknowledges | below AGE_MAX | 3,991 cycles (large), 3,982 (small) | `make test`, `upd_latency_stress.large.56`, `upd_latency_stress.small.56` |
| update latency with short low-power residencies back to back | below AGE_MAX | 4,054 cycles (large), 4,009 (small), counted from the APB write | `make test`, `lp_short_residencies.large.128`, `lp_short_residencies.small.128` |
| update latency with tracking on and lanes held near the hard age | below AGE_MAX | 4,009 cycles (large), 3,979 (small) | `make test`, `meas_r8.large.31`, `meas_r8.small.31` |
| update latency with random ctrlupd, low-power and frequency-change traffic | below AGE_MAX | 1,353 cycles (large), 1,501 (small) | `make test`, `lp_latency_mixed.large.122`, `lp_latency_mixed.small.122` |
| update latency with sparse and late windows, ctrlupd, low-power and frequency-change traffic, both trackers stepping and a retrain | below AGE_MAX, and within 10% of it so that the traffic is known to press | `WORST_LATENCY` 4,017 cycles (large), 3,981 (small); at the ports 4,000 to 4,034 (large) and 3,964 to 3,992 (small) from the landing of the write, which the testbench sees only within that span (see `doc/known_issues.rst`) | `make test`, `rel_latency_random.large.303`, `rel_latency_random.small.303` |
| phyupd window serving all 16 lanes | at most 64 cycles | 56 cycles with APB changes during every window, 57 with tracker deltas | `make test`, `r12_window_length.large.3`, `meas_r12.large.32` |
| tracking accuracy, ramp of 2^-15 taps per cycle with Gaussian edge noise | applied center within two taps in at least 99% of samples | 99.89% (large), 99.88% (small) | `make test`, `meas_tracking_accuracy.large.22`, `meas_tracking_accuracy.small.22` |
| tracking accuracy, common ramp of 2^-14 taps per cycle that steps every bit at once, no noise | applied center within two taps in at least 99% of samples | 100% in both builds, with 135 measurements in which every bit was held | `make test`, `meas_rdc_common_ramp.large.41`, `meas_rdc_common_ramp.small.41` |
| idle windows with noise and no drift, read-center tracker | at most one per 65,536 cycles | 0.50 (both builds) | `make test`, `meas_idle_noise.large.23`, `meas_idle_noise.small.23` |
| idle windows with both trackers enabled | at most one per 65,536 cycles | 0.62 (large), 0.50 (small) | `make test`, `osc_idle_windows.large.66`, `osc_idle_windows.small.66` |
| idle windows with random ctrlupd requests | at most one per 65,536 cycles | 0.50 (both builds) | `make test`, `lp_r7_idle_windows.large.108`, `lp_r7_idle_windows.small.108` |
| clock enables low in a self-refresh residency | at least 95% of low-power cycles | read-center 100%, oscillator 99.79%, sequencer 100% (large); 100% each (small) | `make test`, `lp_selfrefresh_gating.large.116`, `lp_selfrefresh_gating.small.116` |
| read VREF tracking accuracy, ramp of every lane's vertical center of 2^-15 codes per cycle with Gaussian noise of 0.8 codes on the sampled level | applied read VREF within two codes of the true vertical center in at least 99% of samples | 100.00% (both builds) | `make test`, `vref_accuracy.large.401`, `vref_accuracy.small.401`, `vref_accuracy.small.5006` |
| idle windows with all three trackers enabled, noise and no drift | at most one per 65,536 cycles | 0.50 (large), 0.62 (small); with true vertical centers between codes 0.75 (large), 0.50 (small) | `make test`, `vref_idle.*.402`, `vref_idle.*.407` |
| idle windows with all three trackers when the ctrlupd windows fit two measurements but not three | at most one per 65,536 cycles, and no window running part of a due point | 0.50 (both builds), no partial due point | `make test`, `vref_idle_ctrlupd_two.large.403`, `vref_idle_ctrlupd_two.small.403` |
| clock enables low in a self-refresh residency, three trackers | at least 95% of low-power cycles | read-center 100%, oscillator 99.89% (large) and 100% (small), read VREF 100%, sequencer 100% | `make test`, `vref_cg_selfref.large.404`, `vref_cg_selfref.small.404` |
| phyupd window serving all 16 lanes with all three trackers stepping | at most 64 cycles | 58 cycles (large), 15 (small) | `make test`, `vref_window_len.large.405`, `vref_window_len.small.405` |
| update latency with all three trackers and random controller traffic | below AGE_MAX | 4,036 cycles (large), 3,992 (small), counted from the APB write; `WORST_LATENCY` 4,023 and 3,980 | `make test`, `vref_latency_random.large.406`, `vref_latency_random.small.406` |
| idle windows with a set-point change between the two banks every 100,000 cycles, noise and no drift | at most one per 65,536 cycles | 0.50 (both builds) | `make test`, `lv_idle_bank_switch.large.455`, `lv_idle_bank_switch.small.456` |
| update latency with CA tracking on, random controller traffic and retrains raised while lanes and CA words are dirty | below AGE_MAX | 4,017 cycles (large), 3,973 (small) | `make test`, `ca_upd_latency.large.531`, `ca_upd_latency.small.532` |
| idle windows with CA tracking and the oscillator tracker on, no drift | at most one per 65,536 cycles | 0.50 (both builds) | `make test`, `ca_idle.large.533`, `ca_idle.small.534` |
| idle windows with all three trackers, CA tracking and random ctrlupd requests, 50 seeds per build (some with every true read center 0.45 tap from its code, some with a ctrlupd request about every 200 cycles) | at most one per 65,536 cycles | worst 1.00, mean 0.84 (large); worst 1.00, mean 0.70 (small) | `make test-idle-sweep` (not in CI; `make test` runs `ca_idle_all.small.1015`, `.1021`, `.1022`, and `.3023`, `.3102` with the VREF monitor offset one code inside half the eye height, 0.75 each) |
| clock enables low in a self-refresh residency with CA tracking on | at least 95% of low-power cycles | 100% for each tracker and the sequencer (both builds; read-center and read VREF trackers off, see `doc/known_issues.rst`) | `make test`, `ca_selfrefresh_gating.large.535`, `ca_selfrefresh_gating.small.536` |
| phyupd window serving all 16 lanes and four CA words | at most 64 cycles | 60 cycles for one window that sent all 52 beats, at the default `T_PHYUPD_TYPE0` of 67 (`RESULT ca_full_batch_window`) | `make test`, `ca_window_64.large.537` |
| filter reference against floating point | within the bound of the specification | worst error 99.8% of the bound in the nominal bank and 99.8% in the low-voltage bank | `make test`, `dv/python/test_filter_ref.py` |
| setup slack at the ASAP7 slow corner, 360 MHz, whole design | no negative slack | 71 ps ideal clock, 3 ps layout estimate (large); 119 and 88 ps (small); earlier runs on nearly the same RTL gave 173 and 1 ps, and 48 and 40 ps (large), so the figures vary widely from run to run (`syn/README.rst`) | `make synth` |
| layout of the whole block at the WC and BC corners | no negative setup or hold slack, no router DRC violation, every net routed, routed netlist equal to the RTL | both builds pass at full size; setup slack 125.6 ps (large) and 204.1 ps (small) at WC, hold slack 2.3 and 4.6 ps at BC | `make pnr`, rows `top.large`, `top.small` (`doc/layout.rst`) |
| layout of every unit at the WC and BC corners | as above | all 30 unit layouts pass (19 large, 11 small), the retrain scheduler included; worst setup slack 137.5 ps (`upd_arbiter` small, WC), worst hold slack 5.5 ps (`osc_tracker` large, BC) | `make pnr` (`doc/layout.rst`) |
| gate-level simulation | netlist passes one top-level test, and leaves reset from unknown state with every control output known | both builds pass `upd_latency_stress` with port traces equal to the RTL run (2,075 and 1,142 lines); reset from unknown state with 8 cycles and with 1 passes; the second list passes its 24 runs with equal traces | `make pnr` (`make gate-sim`), `upd_latency_stress.large.56`, `upd_latency_stress.small.56`; `make gate-sim GATE_LIST=dv/gate/gate_more_tests.txt` |
| planted faults (deliberate test bugs in `mutants/mutants.tsv`) | each killed, or proved equivalent, at most two waived | 72 rows: 59 killed, 11 proved equivalent without a depth bound (M17, M21, M33, M38, M42, M45, M50, M54, M55, M59, M66, `mutants/equivalent.txt`), 2 waived with their reasons (M64, M67, `mutants/waivers.txt`); M57 to M75 drawn from the lines that command/address drift tracking added or changed, M18, M51 and M56 left the table with their lines | `make test` (`make mutants`) |
| proofs | every task passes | ctrlupd, latency timers and their ages, lp_freq, phyupd, arbiter, its update policy and the due-point scheduler: prove, bounded check (depth 12 to 40) and cover pass; the retrain scheduler: prove and cover pass; the arbiter's one close per window, the retrain raise rule, the scheduler's one program at a time and its held firmware start proved unbounded, the due-point scheduler's bound on the oscillator need by the bounded check to depth 20 only | `make formal` |
| RTL coverage in Verilator, the 53 runs of the coverage list `dv/coverage/coverage_runs.txt` (33 top-level, 20 unit) | at least 90% of lines and branches, every named cover point hit | 99.4% of lines (904 of 909), 99.3% of branches (1,770 of 1,783); 90 of 91 cover points of the test plan, the other (`c_vref_exit_train_write`) listed as an exclusion with its reason; `dv/coverage/exclusions.txt` leaves out no line or branch | `make coverage` |
| cells and area | | 150,296 cells, 25,432 um2 (large); 69,921 cells, 11,158 um2 (small) | `make synth` |

The figures that are not targets (training, oscillator tracking, read VREF
saturation, the training start wait, `dfi_init_complete` at its lower limit
and the low-voltage set points) are listed in `doc/test_plan.rst`, section
Measured figures. `make test` also
prints the other `RESULT` lines of the tests (window lengths by type, ages at
measurement raise, training program lengths) in its summary.

## Known issues

Every failing test, every target not met or not measured, every check not
run and every weakness found is listed with its reason in
`doc/known_issues.rst`.
