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
                 (pending/active RAMs,                  (gated clocks)               |
                  update queue)                          ^ routed read data          |
  command injection <-------------------- fmp_cmd_inject (command table, tags) <---+
  command monitor, read return ---------> fmp_cmd_inject
```

## Features

- APB3 register block with a programmed and an active copy of every timer and
  threshold, committed at a safe point; sticky errors with interrupt enables;
  indirect access to the command table, the pattern store, both code copies
  and the training results.
- One interface-owner register for phyupd (all four types), phymstr, ctrlupd,
  low power and the frequency change, with response and window limits, clean
  withdrawal, a bound on a stuck acknowledge, and a retry gap.
- ctrlupd acknowledged only for work that fits before tctrlupd_max (code batch,
  then due measurements), so an idle block costs the controller nothing.
- Code batches by snapshot of dirty lanes, lane-atomic streaming at one beat
  per cycle, unsent lanes returned to dirty with their ages, age policy with
  refresh-aligned and hard-age phyupd, phymstr escalation at AGE_MAX.
- Low-power handshakes on both DFI paths with wakeup times, codes applied in a
  residency once the data path is idle, low power refused while a lane is at
  the hard age so that short residencies cannot starve the code batch, frequency change in DFI order with the
  target set point streamed to the PHY and the active copy in one pass,
  refusal of unmapped and untrained set points, a training set-point switch
  before initialization ends.
- Clock gating of both trackers and the training sequencer: each unit drains
  its pipeline and deltas before its clock stops for a residency, and the
  events meant for it are held until it runs again.
- Code file with pending and active copies per set point in RAM macros, a
  16-entry merging update queue, saturation flags, stale-delta drop and valid
  bits per word.
- Command injector that plays firmware-loaded sequences on all enabled channels
  in owned windows, with rank and operand insertion, write data from a pattern
  store, and per-channel read tags that fail stray, late and missing returns
  and then drop the returns of the failed tags for a bounded window.
- Read-center tracker that votes per bit on early and late edge-monitor
  samples, steps one tap at a time, holds a stepped bit until its step has
  reached the PHY, and adapts its interval on the summed vote.
- Oscillator drift tracker with a shared shift-and-subtract reciprocal, a
  pipelined IIR filter per set point, channel and rank, hysteresis, and an
  interval that follows the drift rate.
- Microcoded training sequencer running write leveling, read gate, read and
  write DQ 2D eye sweeps and per-bit deskew for all taking lanes in parallel,
  with a restore step that leaves no sweep code behind, and results per set
  point.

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
| `make test` | NumPy check of the filter reference, unit tests, top-level tests on both builds, planted faults of the units that have joined |
| `make formal` | SymbiYosys proofs of the phyupd, ctrlupd and low-power engines and of the arbiter (`formal/*.sby`, prove, bounded check and cover tasks) |
| `make coverage` | line, branch and cover-point coverage of the RTL in Verilator from every top-level and unit run; fails on a failing run not in the known lists, a named cover point not hit, or a total below 90% (test plan, section Coverage) |
| `make test-unit-verilator` | the clock-gate unit test alone in Verilator (`make coverage` runs it too) |
| `make synth` | synthesis and setup timing of both builds at the ASAP7 slow corner (not in CI) |
| `make regs` | regenerate the register header, RTL map and register table |

`ONLY='regex'` selects test runs by their id (`name.build.seed`). The tools and
their versions are listed in `tools/README.rst`.

## Measured results

Figures from the last full run; each names the make target and the test run
(`name.build.seed`) that measured it.

| target | requirement | measured | make target, run |
|---|---|---|---|
| update latency, worst case over random legal phyupd delays with background ctrlupd and low power | below AGE_MAX (4,096 cycles) | 1,696 cycles (large), 3,965 (small) | `make test`, `upd_latency.large.1`, `upd_latency.small.1` |
| update latency with sparse controller windows and late legal acknowledges | below AGE_MAX | 3,991 cycles (large), 3,982 (small) | `make test`, `upd_latency_stress.large.56`, `upd_latency_stress.small.56` |
| update latency with short low-power residencies back to back | below AGE_MAX | 4,051 cycles (large), 4,004 (small), counted from the APB write | `make test`, `lp_short_residencies.large.128`, `lp_short_residencies.small.128` |
| update latency with measurement phyupds raised near the hard age | below AGE_MAX | 4,017 cycles (large), 3,979 (small) | `make test`, `meas_r8.large.31`, `meas_r8.small.31` |
| update latency with random ctrlupd, low-power and frequency-change traffic | below AGE_MAX | 1,353 cycles (large), 1,501 (small) | `make test`, `lp_latency_mixed.large.122`, `lp_latency_mixed.small.122` |
| phyupd window serving all 16 lanes | at most 64 cycles | 56 cycles with APB changes during every window, 57 with tracker deltas | `make test`, `r12_window_length.large.3`, `meas_r12.large.32` |
| tracking accuracy, ramp of 2^-15 taps per cycle with Gaussian edge noise | applied center within two taps in at least 99% of samples | 99.89% (large), 99.96% (small) | `make test`, `meas_tracking_accuracy.large.22`, `meas_tracking_accuracy.small.22` |
| idle windows with noise and no drift, read-center tracker | at most one per 65,536 cycles | 0.75 (large), 0.62 (small) | `make test`, `meas_idle_noise.large.23`, `meas_idle_noise.small.23` |
| idle windows with both trackers enabled | at most one per 65,536 cycles | 0.88 (large), 0.62 (small) | `make test`, `osc_idle_windows.large.66`, `osc_idle_windows.small.66` |
| idle windows with random ctrlupd requests | at most one per 65,536 cycles | 0.50 (both builds) | `make test`, `lp_r7_idle_windows.large.108` |
| clock enables low in a self-refresh residency | at least 95% of low-power cycles | read-center 100%, oscillator 99.79%, sequencer 100% (large); 100% each (small) | `make test`, `lp_selfrefresh_gating.large.116`, `lp_selfrefresh_gating.small.116` |
| oscillator tracking of a delay ramp | change of the write DQ byte code within HYSTERESIS plus one tap (3) of the true change | 2.02 taps (large), 2.00 (small) | `make test`, `osc_ramp.large.64`, `osc_ramp.small.64` |
| training results | every bit's edges and center as the reference predicts, best VREF chosen | all five programs, both builds, both periods | `make test`, `train_*` |
| filter reference against floating point | within the bound of the specification | worst error 99.8% of the bound | `make test`, `dv/python/test_filter_ref.py` |
| setup slack at the ASAP7 slow corner, 360 MHz | no negative slack | 252 ps ideal clock, 109 ps layout estimate (large); 299 and 201 ps (small) | `make synth` |
| planted faults (deliberate test bugs in `mutants/mutants.tsv`) | each killed, or proved equivalent, at most two waived | 46 drawn: 39 killed, 5 shown equivalent by bounded checks (M21, M33, M38, M42, M45), 2 waived (M15, M17) | `make test` (`make mutants`) |
| proofs | every task passes | ctrlupd, lp_freq, phyupd and arbiter: prove, bounded check (depth 30 to 40) and cover pass | `make formal` |
| RTL coverage in Verilator, all 263 runs | at least 90% of lines and branches, every named cover point hit | 99.4% of lines (682 of 686), 98.5% of branches (1,326 of 1,346); 34 of 34 cover points | `make coverage` |
| cells and area | | 127,065 cells, 22,030 um2 (large); 58,854 cells, 9,524 um2 (small) | `make synth` |

`make test` also prints the other `RESULT` lines of the tests (window lengths
by type, ages at measurement raise, training program lengths) in its summary.

## Known issues

Each entry is a failing test, a missed or unmeasured target, a check not run,
or a weakness found by a review or a test, each with its reason.

Failing tests (listed in `dv/tests/known_failures.txt`, which keeps them in the
suite without failing CI): none.

Targets and checks not run or not met:

- `make pnr` does not exist yet: no layout, routed-netlist equivalence or
  gate-level simulation has been run.
- The tightest paths of the large build run from the DFI request inputs into
  the ctrlupd engine and the code file (252 ps of setup slack with an ideal
  clock, `syn/README.rst`). The cut of lanes when a window is lost is
  combinational from those requests, because no lane may have its first beat
  after a request falls. Hold and layout have not been timed.
- Branch coverage of `fmp_ctrlupd.v` (84.6%), `fmp_lp_handshake.v` (85.0%)
  and `fmp_osc_need.v` (83.3%) is below 90%. The missed branches of the first
  and last are saturations, clamps and one lost claim that no test drives;
  those of `fmp_lp_handshake.v` were not examined.

Weaknesses found by review or tests:

- With short low-power residencies back to back and no lane at `AGE_HARD`, no
  PHY request can rise, because the owner is NONE only in cycles in which the
  next low-power request is already high. A due measurement phyupd and a
  training phymstr then wait as long as the controller goes on. The
  specification allows it (measurements raise no latency error), but tracking
  accuracy and `TRAIN_CTRL.START` depend on the controller pausing. A
  controller that holds `dfi_init_start` high without an acknowledge holds off
  phyupd in the same way.
- While a phyupd acknowledge is stuck high, each attempt holds the owner at
  PHYUPD for `T_PHYUPD_RESP` cycles, so other handshakes get only the retry
  gaps.
- With `T_CTRLUPD.MIN` below 3 no ctrlupd is acknowledged. A request held high
  after the acknowledge falls keeps the owner at CTRLUPD and is not flagged.
- A tracker or the sequencer still finishing after its window holds no owner,
  but no window starts new work in it until it has finished, so a window that
  follows at once skips that measurement or training. A commit can take place
  meanwhile.
- A low-power request that rises while a ctrlupd request is dropped during
  its own claim (a controller error) is refused. A batch that is still
  settling when its residency ends holds no owner, and no new work starts
  until it is idle; the top-level tests do not reach that case, which the
  arbiter's unit test and proof cover.
- A PHY acknowledge raised with no request still holds off low power, although
  the specification says the event is ignored. No top-level test puts a
  low-power request under a stale PHY acknowledge; the low-power unit test
  and proof do, for phyupd only.
- Training is skipped in a phymstr window whose code batch ran out of budget,
  and phymstr is raised again for it.
- The first batch of a residency is taken when the data path turns idle, not
  at the acknowledge.
- `WORST_LATENCY` loses a latency served in the two cycles before a clear.
- The read-center accumulators are kept across a frequency change, so votes
  taken at the old set point count toward a step at the new one.
- If `T_PHYUPD_TYPE` of the measurement type is too short for the read-center
  sequences of both ranks, every measurement phyupd is refused and raised
  again at the retry pace. Firmware must size that window.
- Captures of one sequence closer than twice `READ_TIMING.TOLERANCE` can take a
  late or extra return for the next tag. Firmware must space them, as the
  specification says. A return of a failed tag that comes after its drop window
  (later than `LATENCY + TOLERANCE` cycles after the failure) is a stray again
  and fails the tags of a later sequence on that channel. Inside a drop window
  a genuine extra return of a later sequence is dropped without an error, and
  the top-level reference model does not predict a return later than the
  window.
- The oscillator tracker takes a clamped step back from the lane's reference and
  holds the lane at its limit, because it cannot tell how far the clamped step
  moved the code. After the drift turns, such a lane's code can stand up to
  seven taps from where its reference puts it.
- The oscillator tracker's window need counts declared sequence lengths only,
  while the training sequencer adds three cycles per sequence. In a window sized
  exactly to the need, sequences that take their full declared lengths leave
  the last one refused, and the measurement is lost. What happens to an
  oscillator delta still in the pipeline when tracking is turned off is not
  specified or tested. Whether an oscillator measurement in the same phymstr
  window as a training program sees that program's reload is not specified;
  `osc_train_reload` sizes its window so that it does not arise.
- The training sequencer saves the codes of its taking lanes at `START`. A
  tracker step that lands on those groups before the window is lost when a lane
  fails and is restored, so firmware must not write those codes while
  `TRAIN_BUSY` is high (the specification says so). A training read of the code
  file waits as long as the update queue is busy. Program 3's VREF result is
  undefined when the window is lost before the VREF read returns, and its VREF
  choice uses all eight cycles allowed per VREF point with two ranks. For a
  rank whose restore VREF_WRITE was cut by the window, the results report the
  VREF that the sequencer tried to write.
- Test weaknesses:
  - `lp_latency_mixed` does not push lanes near `AGE_MAX` (its worst is 1,501
    cycles) and `upd_latency.large` reaches 1,696 cycles; `upd_latency_stress`,
    `lp_short_residencies`, `meas_r8` and `upd_latency.small` come within 135
    cycles of `AGE_MAX`.
  - The low-power reference is certain of a lane's age only to within about 28
    cycles, so most refusals near `AGE_HARD` in `lp_short_residencies` are
    counted but not checked one by one. No test has a phymstr answered while a
    refused low-power request is held.
  - Writes made during a residency are checked only at the window's end.
  - Edge noise is used only in the deskew training test, and the exact fit
    boundary of a training program is checked only in the unit testbench.
  - A stale oscillator step is modelled, but no test provokes it.
  - The training tests set the reference's code words directly after a
    program, so a later code-bus beat of a retrained lane would be reported as
    a mismatch. No test produces one.
  - `upd_pslverr` checks refused code writes with an out-of-range set point
    against the current set point's words only.
- `fmp_code_file.v` (about 740 lines) and `fmp_upd_arbiter.v` (about 770
  lines) are past the guideline of splitting a module at about 600 lines of
  logic.
- The flop FIFO wrapper (`fmp_fifo`) is built and has its own unit test and
  checker, but no unit uses it.
- Two planted faults (M15, M17) survive and are waived with reasons in
  `mutants/waivers.txt`. Five (M21, M33, M38, M42, M45) are shown equivalent
  by bounded checks of depth 10 to 20 (`mutants/equivalent.txt`), not by
  unbounded proofs.
