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
                 (pending/active RAMs,              fmp_vref_tracker (gated clocks)  |
                  update queue)      fmp_vref_hold (always on)  ^ routed read data   |
  command injection <-------------------- fmp_cmd_inject (command table, tags) <---+
  command monitor, read return ---------> fmp_cmd_inject
```

## Features

- APB3 register block with a programmed and an active copy of every timer and
  threshold, committed at a safe point; sticky errors with interrupt enables;
  indirect access to the command table, the pattern store, both code copies
  and the training results; code writes limited to the codes of a mask
  (`IND_MASK`), which cancel the queued tracker steps of those codes.
- One interface-owner register for phyupd (all four types), phymstr, ctrlupd,
  low power and the frequency change, with response and window limits, clean
  withdrawal, a bound on a stuck acknowledge, and a retry gap.
- ctrlupd acknowledged only for work that fits before tctrlupd_max (code batch,
  then due measurements), so an idle block costs the controller nothing, and
  a request left high after its window flagged and ignored after a bound.
- Code batches by snapshot of dirty lanes, lane-atomic streaming at one beat
  per cycle, unsent lanes returned to dirty with their ages, age policy with
  refresh-aligned and hard-age phyupd, phymstr escalation at AGE_MAX.
- Low-power handshakes on both DFI paths with wakeup times, codes applied in a
  residency once the data path is idle, low power refused while a lane is at
  the hard age or a measurement or training start waits for its PHY request,
  so that short residencies cannot starve them, frequency change in DFI order with the
  target set point streamed to the PHY and the active copy in one pass,
  refusal of unmapped and untrained set points, a training set-point switch
  before initialization ends.
- Read VREF tracker that keeps each lane's read VREF (BYTE code 5) at the
  vertical center of its read eye: vertical-monitor reads flagged in the
  command table and at the port (`m_cmd_vertical`), a vote per lane over
  every bit and beat of a clean measurement, a one-code step at the
  threshold, a hold per lane on the always-on side that ends only when the
  step has reached the PHY or is dropped, clamped, overwritten or made
  void by a set-point change or a new enable, and an interval that adapts
  on the lanes not on hold.
- Measurements of one due point (read-center, oscillator, read VREF) started
  in a window only as a whole, so one due point costs one window.
- Clock gating of the three trackers and the training sequencer: each unit drains
  its pipeline and deltas before its clock stops for a residency, and the
  events meant for it are held until it runs again.
- Code file with pending and active copies per set point in RAM macros, a
  16-entry merging update queue, saturation flags, the step actually applied
  returned to each tracker, stale-delta drop, a guard that drops tracker steps
  to the words a running training program will restore, and valid bits per
  word.
- Command injector that plays firmware-loaded sequences on all enabled channels
  in owned windows, with rank and operand insertion, write data from a pattern
  store, and per-channel read tags that fail stray, late and missing returns
  and then drop the returns of the failed tags for a bounded window.
- Read-center tracker that votes per bit on early and late edge-monitor
  samples, steps one tap at a time, holds a stepped bit until its step has
  reached the PHY, adapts its interval on the summed vote of the bits not on
  hold, and clears its votes at every change of the set point.
- Oscillator drift tracker with a shared shift-and-subtract reciprocal, a
  pipelined IIR filter per set point, channel and rank, hysteresis, a
  reference per lane that follows the step the code file applied, no steps
  into a limit already reached, and an interval that follows the drift rate.
- Low-voltage set points: a flag per set point (`OSC_LV`) selects a second
  bank of oscillator parameters (`OSC_SCALE_LV`, `OSC_FILTER_LV`,
  `OSC_RATE_LV`). A measurement uses the bank of the set point it started on
  for every step it computes, and each bank keeps its own interval, which
  the tracker resumes when the current set point returns to that bank. The
  flags and both banks are committed only while the oscillator pipeline is
  idle, and a commit that changes what a count means (a flag, or the scale
  of a bank in use) discards the open run and reloads the filters of the set
  points concerned, so no code moves without drift.
- Microcoded training sequencer running write leveling, read gate, read and
  write DQ 2D eye sweeps and per-bit deskew for all taking lanes in parallel,
  with a restore step that leaves no sweep code behind, results per set
  point, a flag for a DRAM VREF left unknown by a lost window, and a bound on
  the wait of a training start (`ERR_STATUS.TRAIN_WAIT`).
- A `test_enable` input that forces the four clock gates on for scan; it must
  be low in functional mode.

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
| `doc/test_plan.rst` | test plan |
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
| `make formal` | SymbiYosys proofs of the phyupd, ctrlupd and low-power engines, the arbiter, its due-point scheduler and the worst-latency record (`formal/*.sby`, prove, bounded check and cover tasks) |
| `make coverage` | line, branch and cover-point coverage of the RTL in Verilator from the runs of the coverage list `dv/coverage/coverage_runs.txt`, each a run of the test lists, chosen to hit every point that all the runs hit; fails on a listed run that is not in the test lists, a failing run not in the known lists, a named cover point not hit, or a total below 90% (test plan, section Coverage, which tells how the list is chosen again) |
| `make test-unit-verilator` | the clock-gate unit test alone in Verilator (`make coverage` runs it too) |
| `make synth` | synthesis and setup timing of both builds at the ASAP7 slow corner (not in CI) |
| `make pnr` | synthesis, layout and equivalence check of the whole block of both builds and of every unit, at the slow and fast corners, then `make gate-sim` (release only, not in CI) |
| `make gate-sim` | gate-level simulation of both synthesized netlists (synthesized first when stale): `upd_latency_stress` on each netlist beside its RTL run with equal port traces, and the reset from unknown state with every control output known (test plan, section Gate-level simulation; not in CI) |
| `make regs` | regenerate the register header, RTL map and register table |

`ONLY='regex'` selects test runs by their id (`name.build.seed`). The tools and
their versions are listed in `tools/README.rst`.

## Release

Release 1.0 was measured on commit `3db180e`. Read VREF tracking and
low-voltage set points have been added to it since. The RTL of this tree was
synthesized (`make synth`) on commit `2f12cdc`. The whole block of both
builds and the two units whose RTL changed since commit `f043482` (the
register block and the oscillator tracker) were laid out (`make pnr`) on
commit `8a8f1f2`, which has the same RTL, and both netlists were simulated
(`make gate-sim`). The other 24 unit layouts are those of commit `f043482`,
whose RTL is the same for them. Later commits change only the formatting
and names of the oscillator tracker, which an equivalence check of its old
and new RTL found equal, and no constraint or flow setting. The test
command ran on a clean clone of commit `d69b60b` (through `.ci/run` with an
empty HOME) and passed in 23 min 34 s. Every figure below comes from those
runs.

## Measured results

Each figure names the make target and the test run (`name.build.seed`) that
measured it.

| target | requirement | measured | make target, run |
|---|---|---|---|
| update latency, worst case over random legal phyupd delays with background ctrlupd and low power | below AGE_MAX (4,096 cycles) | 1,695 cycles (large), 3,965 (small) | `make test`, `upd_latency.large.1`, `upd_latency.small.1` |
| update latency with sparse controller windows and late legal acknowledges | below AGE_MAX | 3,991 cycles (large), 3,982 (small) | `make test`, `upd_latency_stress.large.56`, `upd_latency_stress.small.56` |
| update latency with short low-power residencies back to back | below AGE_MAX | 4,054 cycles (large), 4,003 (small), counted from the APB write | `make test`, `lp_short_residencies.large.128`, `lp_short_residencies.small.128` |
| update latency with measurement phyupds raised near the hard age | below AGE_MAX | 4,011 cycles (large), 3,979 (small) | `make test`, `meas_r8.large.31`, `meas_r8.small.31` |
| update latency with random ctrlupd, low-power and frequency-change traffic | below AGE_MAX | 1,353 cycles (large), 1,501 (small) | `make test`, `lp_latency_mixed.large.122`, `lp_latency_mixed.small.122` |
| update latency with sparse and late windows, ctrlupd, low-power and frequency-change traffic, both trackers stepping and a retrain | below AGE_MAX, and within 10% of it so that the traffic is known to press | `WORST_LATENCY` 4,019 cycles (large), 3,981 (small); at the ports 3,997 to 4,158 (large) and 3,964 to 3,993 (small) from the landing of the write, which the testbench sees only within that span (see Known issues) | `make test`, `rel_latency_random.large.303`, `rel_latency_random.small.303` |
| wait of a training start, counted cycles | at most `T_START_WAIT` of the specification | 350 cycles against a bound of 3,456 (large), 350 against 2,084 (small); 184 against 2,752 and 212 against 1,380 with short residencies back to back (2,916 and 3,471 cycles in all) | `make test`, `rel_latency_random.large.302`, `rel_latency_random.small.302`, `lp_hard_train.large.135`, `lp_hard_train.small.135` |
| `dfi_init_complete` after a one-cycle `dfi_init_start` that follows a measurement window of both trackers | within `T_INIT.COMPLETE` at its lower limit (244 cycles) | 227 cycles (large), 47 (small) | `make test`, `lp_init_complete_min.large.139`, `lp_init_complete_min.small.139` |
| phyupd window serving all 16 lanes | at most 64 cycles | 56 cycles with APB changes during every window, 57 with tracker deltas | `make test`, `r12_window_length.large.3`, `meas_r12.large.32` |
| tracking accuracy, ramp of 2^-15 taps per cycle with Gaussian edge noise | applied center within two taps in at least 99% of samples | 99.89% (large), 99.96% (small) | `make test`, `meas_tracking_accuracy.large.22`, `meas_tracking_accuracy.small.22` |
| tracking accuracy, common ramp of 2^-14 taps per cycle that steps every bit at once, no noise | applied center within two taps in at least 99% of samples | 100% in both builds, with 135 measurements in which every bit was held | `make test`, `meas_rdc_common_ramp.large.41`, `meas_rdc_common_ramp.small.41` |
| idle windows with noise and no drift, read-center tracker | at most one per 65,536 cycles | 0.75 (large), 0.62 (small) | `make test`, `meas_idle_noise.large.23`, `meas_idle_noise.small.23` |
| idle windows with both trackers enabled | at most one per 65,536 cycles | 0.88 (large), 0.62 (small) | `make test`, `osc_idle_windows.large.66`, `osc_idle_windows.small.66` |
| idle windows with random ctrlupd requests | at most one per 65,536 cycles | 0.50 (both builds) | `make test`, `lp_r7_idle_windows.large.108`, `lp_r7_idle_windows.small.108` |
| clock enables low in a self-refresh residency | at least 95% of low-power cycles | read-center 100%, oscillator 99.79%, sequencer 100% (large); 100% each (small) | `make test`, `lp_selfrefresh_gating.large.116`, `lp_selfrefresh_gating.small.116` |
| read VREF tracking accuracy, ramp of every lane's vertical center of 2^-15 codes per cycle with Gaussian noise of 0.8 codes on the sampled level | applied read VREF within two codes of the true vertical center in at least 99% of samples | 100.00% (both builds) | `make test`, `vref_accuracy.large.401`, `vref_accuracy.small.401` |
| idle windows with all three trackers enabled, noise and no drift | at most one per 65,536 cycles | 0.62 (large), 0.50 (small); with true vertical centers between codes 1.00 (large), 0.50 (small) | `make test`, `vref_idle.*.402`, `vref_idle.*.407` |
| idle windows with all three trackers when the ctrlupd windows fit two measurements but not three | at most one per 65,536 cycles, and no window running part of a due point | 0.50 (both builds), no partial due point | `make test`, `vref_idle_ctrlupd_two.large.403`, `vref_idle_ctrlupd_two.small.403` |
| clock enables low in a self-refresh residency, three trackers | at least 95% of low-power cycles | read-center 100%, oscillator 99.89% (large) and 100% (small), read VREF 100%, sequencer 100% | `make test`, `vref_cg_selfref.large.404`, `vref_cg_selfref.small.404` |
| phyupd window serving all 16 lanes with all three trackers stepping | at most 64 cycles | 58 cycles (large), 15 (small) | `make test`, `vref_window_len.large.405`, `vref_window_len.small.405` |
| update latency with all three trackers and random controller traffic | below AGE_MAX | 4,049 cycles (large), 3,996 (small), counted from the APB write; `WORST_LATENCY` 4,023 and 3,981 | `make test`, `vref_latency_random.large.406`, `vref_latency_random.small.406` |
| read VREF drift past 255 and past 0 and back | saturation flags set, no wrap, code follows the center after the turn | flags set at both ends, no wrap; after the turn within 3.36 codes at 255 and 3.04 at 0 (large), 3.31 and 2.94 (small) of the true center | `make test`, `vref_saturate.large.417`, `vref_saturate.small.418` |
| oscillator tracking of a delay ramp | change of the write DQ byte code within HYSTERESIS plus one tap (3) of the true change | 2.02 taps (large), 2.00 (small) | `make test`, `osc_ramp.large.64`, `osc_ramp.small.64` |
| oscillator drift beyond the code range and back | after the turn, code within HYSTERESIS plus one tap (3) of the true change | 2.00 taps at 255 and at 0 (large), 2.01 (small) | `make test`, `rev_osc_clamp_high.*.201`, `rev_osc_clamp_low.*.202` |
| oscillator tracking across frequency changes between a nominal and a low-voltage set point, each drifting at its own rate, with a run open at every change | each set point's write DQ byte code within HYSTERESIS plus one tap (3) of its own delay change | low-voltage set point 2.06 taps, nominal 0.89 (large); 2.15 and 0.87 (small) | `make test`, `lv_freq_banks.large.451`, `lv_freq_banks.small.452` |
| oscillator tracking with set points 2 and 3 low-voltage and 0 and 1 nominal, each drifting at its own rate, visited in turn across both banks | each set point's write DQ byte code within its bank's HYSTERESIS plus one tap (3 nominal, 4 low-voltage) of its own delay change | 2.00, 2.25, 3.47 and 3.00 taps in set points 0 to 3 (large) | `make test`, `lv_upper_fsp.large.459` |
| idle windows with a set-point change between the two banks every 100,000 cycles, noise and no drift | at most one per 65,536 cycles | 0.50 (both builds) | `make test`, `lv_idle_bank_switch.large.455`, `lv_idle_bank_switch.small.456` |
| commit of a new low-voltage flag and of a new scale in the middle of a run, no drift | no code moves | no code moved, and the reference predicts no step (both builds) | `make test`, `lv_commit_no_drift.large.453`, `lv_commit_no_drift.small.454` |
| training results | every bit's edges and center as the reference predicts, best VREF chosen | all five programs, both builds, both periods | `make test`, `train_*` |
| training with Gaussian edge noise | each edge within the bound derived from sigma (test plan, section Training) | every program on both builds; worst edge 3 taps inside the true edge at sigma 1.0, none past the outward bound | `make test`, `train_noise_*` |
| filter reference against floating point | within the bound of the specification | worst error 99.8% of the bound in the nominal bank and 99.8% in the low-voltage bank | `make test`, `dv/python/test_filter_ref.py` |
| setup slack at the ASAP7 slow corner, 360 MHz, whole design | no negative slack | 242 ps ideal clock, 171 ps layout estimate (large); 246 and 97 ps (small) | `make synth` |
| layout of the whole block at the WC and BC corners | no negative setup or hold slack, no router DRC violation, every net routed, routed netlist equal to the RTL | both builds pass at full size; setup slack 134.0 ps (large) and 328.3 ps (small) at WC, hold slack 6.3 and 5.4 ps at BC | `make pnr`, rows `top.large`, `top.small` (`doc/layout.rst`) |
| layout of every unit at the WC and BC corners | as above | all 28 unit layouts pass (18 large, 10 small), the read VREF tracker included; worst setup slack 246.4 ps (`train_ctrl`, WC), worst hold slack 4.0 ps (`osc_tracker` large, BC) | `make pnr` (`doc/layout.rst`) |
| gate-level simulation | netlist passes one top-level test, and leaves reset from unknown state with every control output known | both builds pass `upd_latency_stress` with port traces equal to the RTL run (2,075 and 1,142 lines); reset from unknown state with 8 cycles and with 1 passes; the second list, `lv_scale_commit` included, passes all 24 runs with equal traces | `make pnr` (`make gate-sim`), `upd_latency_stress.large.56`, `upd_latency_stress.small.56`; `make gate-sim GATE_LIST=dv/gate/gate_more_tests.txt` |
| planted faults (deliberate test bugs in `mutants/mutants.tsv`) | each killed, or proved equivalent, at most two waived | 55 drawn: 47 killed, 8 proved equivalent without a depth bound (M21, M33, M38, M42, M45, M50, M54, M55, `mutants/equivalent.txt`), none waived; M51 to M55 drawn from the lines that the low-voltage set points changed | `make test` (`make mutants`) |
| proofs | every task passes | ctrlupd, latency timers, lp_freq, phyupd, arbiter and the due-point scheduler: prove, bounded check (depth 20 to 40) and cover pass | `make formal` |
| RTL coverage in Verilator, the 39 runs of the coverage list `dv/coverage/coverage_runs.txt` (24 top-level, 15 unit) | at least 90% of lines and branches, every named cover point hit | 99.4% of lines (805 of 810), 99.5% of branches (1,557 of 1,565), the same as from all 407 runs of the test lists; 80 of 81 cover points of the test plan, the other (`c_vref_exit_train_write`) listed as an exclusion with its reason; one branch of the oscillator tracker, reachable only with `OSC_INTERVAL.MIN` outside its limits, left out | `make coverage` |
| cells and area | | 139,497 cells, 23,832 um2 (large); 64,342 cells, 10,379 um2 (small) | `make synth` |

`make test` also prints the other `RESULT` lines of the tests (window lengths
by type, ages at measurement raise, training program lengths) in its summary.

## Known issues

Each entry is a failing test, a missed or unmeasured target, a check not run,
or a weakness found by a review or a test, each with its reason.

Failing tests (listed in `dv/tests/known_failures.txt`, which keeps them in the
suite without failing CI):

- `vref_hold_train_write` (both builds) does not reach the end of a read VREF
  hold by a training write of code 5. From `TRAIN_CTRL.START` the training
  guard drops every VREF step to the lanes of a read DQ 2D program, and a step
  that landed before `START` is sent by the code batch ahead of the program,
  so the exit cannot be reached at the ports. The hold unit's own unit test
  covers it, and its cover point is listed as an exclusion.
- `arbiter_claims.large.97` (unit test of the arbiter): an acknowledged
  ctrlupd window that waits behind a batch still settling from a low-power
  residency, and is then cut by a frequency change, is released without its
  window-close pulse. No lane had started in the window, so no code is lost,
  but the pulse that the microarchitecture gives every window is missing.
  About 2 to 4% of the random seeds of that mode reach the case.

Targets and checks not run or not met:

- Both builds are laid out whole at full size (`make pnr`, rows `top.small`
  and `top.large`), beside the 28 unit layouts. The hold slack of the whole
  block at the fast corner is thin (about 5 ps in both builds), and the
  minimum port delays leave out the far side's clock insertion delay, so hold
  repair adds many delay cells behind the inputs. Timing with `test_enable`
  high (scan shift) is not checked; the constraints hold it at 0. The layout
  checks report setup and hold slack, router faults and unrouted nets, not
  slew or capacitance limits.
- Gate-level simulation (`make gate-sim`) runs on the synthesized netlists
  with zero-delay cells, so it checks function and reset, not timing. The
  bound checkers and the clock-enable counts of the low-power tests are left
  out at gate level, and the netlist's outputs are delayed by 0.1 ns in the
  testbench wrapper so that the testbench samples them as it samples the RTL.
  Registers on the gated clocks sample correctly there only by the
  simulator's order of evaluation.
- By the synthesis estimate the latest path of both builds now runs from
  the reset synchronizer to `s_apb_prdata` (171 ps in the large build and
  97 ps in the small), where the latest paths had 239 and 220 ps before the
  low-voltage set points. Most of the drop lies in the reset buffer tree
  that synthesis built, and why it built the tree differently was not
  analysed. The path is not among the ten worst setup paths of either
  whole-block layout (`syn/README.rst`, `doc/layout.rst`).
- The large whole-block layout needed 5,327 more hold buffers than at
  commit `f043482`, most of them in the repair after global routing. The
  cause was not analysed.
- The least setup margin of the whole-block layout is on paths from the DFI
  requests and acknowledges to `m_cmd_valid`, `m_cmd_wrdata_valid` and
  `m_code_valid` in the same cycle (`doc/layout.rst`). The cut of lanes when
  a window is lost is combinational from those requests, because no lane may
  have its first beat after a request falls.
- The proofs that eight planted faults are equivalent (`mutants/equivalent.txt`)
  run by hand, not in CI, and must be run again when the file of a fault
  changes. Those of M54 and M55 ran on the small build only and take 22 and
  40 minutes.

Weaknesses found by review or tests:

- A controller that holds `dfi_init_start` high without an acknowledge holds
  off phyupd.
- The wait of a training start is bounded by `T_START_WAIT` only over counted
  cycles: residencies, ctrlupd windows and frequency changes are left out, so
  a controller that asks for such windows back to back can delay a start
  without `ERR_STATUS.TRAIN_WAIT`. The bound is a sum of modelled worst cases,
  not a proof; the longest measured wait is 350 counted cycles.
- A lane that becomes dirty after the code batch of a retraining window waits
  for the rest of the program. A program whose cost is over `AGE_HARD` can
  leave such a lane unserved at `AGE_MAX`, which sets `ERR_STATUS.LATENCY`
  (the specification says so). A read DQ 2D retrain of eight lanes in the
  large build costs about 37,000 cycles.
- Under the hard-age rule every low-power request decided while a measurement
  phyupd is due is refused. If `T_PHYUPD_TYPE` of the measurement type is too
  short for the read-center sequences of both ranks, every measurement phyupd
  is refused by the block's own fit and raised again at the retry pace, so
  low power is refused again and again. Firmware must size that window.
- While a phyupd acknowledge is stuck high, each attempt holds the owner at
  PHYUPD for `T_PHYUPD_RESP` cycles, so other handshakes get only the retry
  gaps.
- The ctrlupd engine takes no claim in the two cycles after a commit of new
  `T_CTRLUPD` limits. The ctrlupd proof holds the limits constant after
  reset, so that rule is checked only by the unit test and the checker.
- A tracker or the sequencer still finishing after its window holds no owner,
  but no window starts new work in it until it has finished, so a window that
  follows at once skips that measurement or training. No measurement starts
  while the sequencer is busy. A commit can take place meanwhile.
- A low-power request that rises while a ctrlupd request is dropped during
  its own claim (a controller error) is refused. A batch that is still
  settling when its residency ends holds no owner, and no new work starts
  until it is idle; the top-level tests do not reach that case, which the
  arbiter's unit test and proof cover.
- Training is skipped in a phymstr window whose code batch ran out of budget,
  and phymstr is raised again for it.
- The first batch of a residency is taken when the data path turns idle, not
  at the acknowledge.
- Captures of one sequence closer than twice `READ_TIMING.TOLERANCE` can take a
  late or extra return for the next tag. Firmware must space them, as the
  specification says. A return of a failed tag that comes after its drop window
  (later than `LATENCY + TOLERANCE` cycles after the failure) is a stray again
  and fails the tags of a later sequence on that channel. Inside a drop window
  a genuine extra return of a later sequence is dropped without an error, and
  the top-level reference model does not predict a return later than the
  window.
- The lower limit of `T_INIT.COMPLETE` is 244 cycles, because the oscillator
  tracker's steps of all eight channel and rank pairs land before the target
  set point's stream. The limit is a sum of specified terms, not a proved
  bound.
- Oscillator limit marks are kept for the current set point only. After a
  set-point change a lane whose drift still pushes past its limit is sent one
  more step, applied as zero, which sets `ERR_STATUS.SATURATION` and costs a
  window. What happens to an oscillator delta still in the pipeline when
  tracking is turned off is not specified or tested. Whether an oscillator
  measurement in the same phymstr window as a training program sees that
  program's reload is not specified; `osc_train_reload` sizes its window so
  that it does not arise.
- Any APB write of a WR or BYTE word invalidates the oscillator filter of its
  channel and rank, whatever its `IND_MASK`, so a write of code 6 alone still
  costs a reload.
- A delta ahead of an APB code write whose steps are partly cancelled can add
  two cycles to the 20-cycle landing bound of the write. The top-level
  reference allows exactly 20. The specification gives no bound on when a
  measurement's delta enters the update queue.
- For a training start held through a low-power residency, the guard covers
  the words of the registers both at `START` and at the release, so it drops
  more steps than needed if `LANES` or `PROGRAM` change in the residency.
- A read-center measurement with fewer than half its bits free does not halve
  the interval even when its sum is over `HIGH_MARK`, so after a common step
  on a fast ramp the first halving can come one measurement later. The
  common-ramp interval test uses a noise-free eye, because with the
  specified edge noise the bits never all step at once.
- A training read of the code file waits as long as the update queue is busy.
  Program 3's VREF choice uses all eight cycles allowed per VREF point with two
  ranks. Results bit 17 (`VREF_UNKNOWN`) is also set when the DRAM still holds
  the saved VREF (a window lost between slot 8 and the first sweep
  VREF_WRITE); writing bits 7:0 back is then harmless.
- Test weaknesses:
  - The low-power reference is certain of a lane's age only to within about 28
    cycles, so most refusals near `AGE_HARD` in `lp_short_residencies` are
    counted but not checked one by one. Low-power verdicts in
    `rel_latency_random` stay mostly open.
  - The invariant checker lets any measurement phyupd, and any phymstr once
    `START` has been written, rise over an unacknowledged low-power request.
    Only the low-power reference checks that rule exactly.
  - No cover point tells a stray PHY acknowledge from a stale one under a
    low-power request.
  - The oscillator-need tests find the smallest window that takes the
    measurement and check that the margin beyond the need is the same with and
    without an open run, not its size (16 cycles for ctrlupd, 10 for phyupd).
    The oscillator reference takes a window's deltas as delivered when the
    window closes at the ports.
  - `meas_worst_clear` checks exactly which lanes the record holds, but their
    latencies only within the 20-cycle landing span.
  - The training start wait is checked at the ports up to the phymstr
    acknowledge, because the fit decision is not visible there. No test comes
    near `T_START_WAIT`. The retrain of `rel_latency_random` is a write DQ 2D
    program placed so that no oscillator measurement follows it in its window.
  - The training noise bounds assume a sweep step of one tap, and every noise
    run uses it. The exact fit boundary of a training program is checked only
    in the unit testbench.
  - The training tests set the reference's code words directly after a
    program, so a later code-bus beat of a retrained lane would be reported as
    a mismatch. No test produces one.
  - `rev_mask_queued` relies on the step of a measurement entering the update
    queue within about 11 cycles of the window's end (small build), which the
    specification does not bound. The guard case of a delta still queued
    when `START` is taken has a unit test only.
  - The read-center reference ends a bit's hold at a masked write of its code
    even when the step had already landed; no test reaches that case.
  - `rev_test_enable` observes the gated clocks inside the design, because
    they are not at the ports.
  - No top-level test covers a dropped step on a lane with an oscillator
    limit mark, a clamp response that arrives after a set-point change, or a
    step away from one limit clamped at the other. The oscillator reference
    answers every step at the window's close, not when the response arrives.
  - The rule that a ctrlupd acknowledge falls no later than eight cycles
    after the last sequence's declared length is checked only in windows
    with no measurement.
  - `upd_pslverr` checks refused code writes with an out-of-range set point
    against the current set point's words only.
- Read VREF tracking:
  - The hold of a lane cannot tell one VREF delta from another. A late
    response to an older delta, whose hold a write, a set-point change or a
    new enable had already ended while it was queued, would count as the
    landing of a newer step. A new step needs a new measurement and window,
    so no test reaches this.
  - A lane whose vertical eye lies beyond the code range is stepped into
    the limit again at every threshold crossing, which costs a window and
    sets `ERR_STATUS.SATURATION` each time (the tracker keeps no limit mark).
  - A training program that sweeps no BYTE word (write DQ 2D, deskew) lets
    VREF steps land while it runs.
  - The oscillator need leaves out the final OSC_START of a measurement with
    no open run, so after such a measurement the VREF measurement of the same
    due point can be refused by the injector's fit in a window that just
    holds the sum, and waits for the next window.
  - A tracker that falls due in the cycle in which a window decides its due
    point waits for the next window, which can cost one more window.
  - A measurement phyupd whose window is shorter than the due point opens
    empty and is raised again. The default measurement type is now 2 (512
    cycles), because a due point of all three measurements with slots of 40
    cycles needs 328; firmware must keep `T_PHYUPD_TYPE` of that type above
    its largest due point.
  - The thresholds of the read VREF vote (`VREF_VOTE`, `VREF_INTERVAL`) are
    sized for the testbench's vertical eye (heights 48 to 60 codes, level
    noise of 0.8 codes, monitor offset of half the height less two), not for
    silicon.
  - The top-level tests take the VREF monitor offset (BYTE code 7) from the
    model's eye height instead of from a trained value.
  - The oscillator tests' finish step reads the cycle of the last window
    close in the same time step in which the monitor writes it, so under
    Verilator it can turn tracking off a few cycles early. The read VREF
    target tests wait for a quiet interface first, and the VREF reference
    fails a run that turns tracking off while steps may still be unoffered,
    instead of predicting them.
- Low-voltage set points:
  - The interval in use follows a change of the current set point between
    the banks one cycle late, because the bank of the current set point is
    registered before it selects the exponent shown in
    `STATUS.OSC_INTERVAL`.
  - A commit waits for an idle oscillator pipeline, so `COMMIT` can read 1
    until a measurement that outlives its window has been computed and its
    deltas answered.
  - A run discarded by a commit reaches the oscillator need two cycles
    late, so a window chosen in those cycles can be sized on the need of
    the old run. The tracker then declines its measurement and the window
    is spent with no oscillator measurement. This was found by reading the
    RTL, and no test reaches it.
  - The oscillator pipeline reads idle in the first cycle of a measurement.
    No commit can fall there, because the arbiter's safe point is low
    whenever a measurement can start.
  - `lv_freq_banks` checks each set point's code from 30,000 cycles after
    each change on, and `lv_upper_fsp` from 40,000 cycles on. How quickly a
    set point catches up on the drift it missed while another was current
    is not bounded by a test. In `lv_upper_fsp.large.459` set point 2 is
    3.47 taps from its drift against a bound of 4.
  - No top-level test requests a commit while an oscillator delta is still
    unanswered. The tracker's unit test checks that its pipeline never
    reads idle then. No top-level test checks that a whole-word write
    reloads the same channel and rank of a low-voltage set point that is
    not current, or that a commit which invalidates the current set point
    clears its limit marks.
- Eight planted faults survive and are proved equivalent (`mutants/equivalent.txt`);
  no fault is waived. M15 and M17, waived before, are now killed by the
  arbiter's unit tests. M53 (the filter state kept when tracking is turned
  off) is killed by one seed of the oscillator tracker's unit test only.
- In `rel_latency_random.large.303` the worst latency seen at the ports is
  between 3,997 cycles (from the latest cycle at which the write can have
  landed) and 4,158 cycles (from the APB transfer), while `WORST_LATENCY`
  reads 4,019. The upper figure passes `AGE_MAX`, because the write waits at
  the APB port while the update queue is full. The testbench does not see
  when the write lands, so it checks the lower figure and the register.
- `vref_idle.large.407`, with true vertical centers up to 0.4 codes between
  codes, uses exactly one window per 65,536 cycles: the idle target is met
  with no margin there, because such a lane steps back and forth at idle.
