# Formia-PHY

Formia-PHY is the digital training and drift-tracking subsystem of an LPDDR5/5X
mobile memory PHY. It measures how the read eye drifts as the die heats and the
supply moves, turns the measurements into delay-code steps, and writes them to
the PHY's code register file only inside a window that the memory controller
has given up over DFI. It is hand-written Verilog-2005 with a SystemVerilog
testbench.

```
  APB3 ---> fmp_csr ------------------ configuration, status, irq -------------+
                                                                               |
  DFI <---> fmp_phyupd   [ctrlupd engine]   [low-power and frequency control]  |
                  \              |                    /                        |
                   +------ fmp_upd_arbiter ----------+ <-- ages -- fmp_latency_timers
                     (owner, batch, window budget)                 (ages, pacing, due)
                         |                 |
                   apply batch      measurement grant
                         v                 v
  code bus <---- fmp_code_file <-- deltas -- fmp_rdc_tracker (gated clock)
                 (pending/active RAMs,           ^
                  update queue)                  | routed read data
  command injection <------------- fmp_cmd_inject (command table, tags)
  command monitor, read return --> fmp_cmd_inject
```

Units in brackets are specified but not built yet (see Known issues).

## Features

- APB3 register block with a programmed and an active copy of every timer and
  threshold, committed at a safe point; sticky errors with interrupt enables;
  indirect access to the command table, the pattern store and both code copies.
- PHY-initiated updates (dfi_phyupd, all four types) and PHY-master requests
  with response and window limits, clean withdrawal, and a retry gap.
- One interface-owner register; code batches by snapshot of dirty lanes,
  lane-atomic streaming at one beat per cycle, age policy with refresh-aligned
  and hard-age phyupd, phymstr escalation at AGE_MAX, separate phyupd types for
  code batches and measurements.
- Code file with pending and active copies per set point in RAM macros, a
  16-entry merging update queue, saturation flags, stale-delta drop and valid
  bits per word.
- Command injector that plays firmware-loaded sequences on all enabled channels
  in owned windows, with rank and operand insertion, write data from a pattern
  store, and per-channel read tags that drop stray, late and missing returns.
- Read-center tracker that votes per bit on early and late edge-monitor
  samples, steps one tap at a time, holds a stepped bit until its step has
  reached the PHY, and adapts its interval on the summed vote.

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
| `doc/interface.rst` | ports, registers, DFI handshakes, code bus, command and read paths, errors, reset |
| `doc/regmap.rst` | register map, generated from `regs/fmp_regs.toml` |
| `doc/microarchitecture.rst` | units and the signals between them |
| `doc/design_review.rst` | findings of the design review and the tests that cover them |
| `doc/test_plan.rst` | test plan |
| `syn/README.rst` | synthesis setup and results |
| `sw/fmp_regs.h` | register header for software, generated from `regs/fmp_regs.toml` |
| `tools/README.rst` | the tools, their versions and the steps each one runs |

## Building and testing

The test command, which CI runs through `.ci/run`:

```
make lint elab test
```

| target | what it does |
|---|---|
| `make lint` | register outputs up to date, Verilator `-Wall` and slang on both builds (waivers with reasons in `lint/verilator.vlt`) |
| `make elab` | synthesis lint of both builds: no latch other than the clock gate, no loop, no undriven or multiply driven net |
| `make test` | NumPy check of the filter reference, unit tests, top-level tests on both builds, planted faults of the units that have joined |
| `make synth` | synthesis and setup timing of both builds at the ASAP7 slow corner (not in CI) |
| `make regs` | regenerate the register header, RTL map and register table |

The tools and their versions are listed in `tools/README.rst`.

## Measured results

Figures from the last full run; each names the make target and the test run
(`name.build.seed`) that measured it.

| target | requirement | measured | make target, run |
|---|---|---|---|
| update latency, worst case over random legal controller delays | below AGE_MAX (4,096 cycles) | 4,023 cycles (large), 3,984 (small) | `make test`, `upd_latency.large.2`, `upd_latency.small.1` |
| phyupd window serving all 16 lanes | at most 64 cycles | 56 cycles with APB changes during every window, 57 with tracker deltas | `make test`, `r12_window_length.large.3`, `meas_r12.large.32` |
| tracking accuracy, ramp of 2^-15 taps per cycle with Gaussian edge noise | applied center within two taps in at least 99% of samples | 99.91% (large), 99.83% (small) | `make test`, `meas_tracking_accuracy.large.22`, `meas_tracking_accuracy.small.22` |
| idle windows with noise and no drift | at most one per 65,536 cycles | 0.75 (large), 0.56 (small) | `make test`, `meas_idle_noise.large.23`, `meas_idle_noise.small.23` |
| clock enables low in self-refresh | at least 95% | not measured (low-power controller not built) | |
| filter reference against floating point | within the bound of the specification | worst error 99.8% of the bound | `make test`, `dv/python/test_filter_ref.py` |
| setup slack at the ASAP7 slow corner, 360 MHz | no negative slack | 591 ps ideal clock, 258 ps layout estimate (large); 543 and 302 ps (small) | `make synth` |
| planted faults (30 drawn, deliberate test bugs in `mutants/mutants.tsv`) | each killed, or proved equivalent, at most two waived | 27 killed, 1 proved equivalent (M21), 2 waived (M15, M17) | `make test` (`make mutants`) |
| cells and area | | 66,936 cells, 12,448 um2 (large); 39,049 cells, 6,675 um2 (small) | `make synth` |

`make test` also prints the other `RESULT` lines of the tests (measurement
window lengths by type, ages at measurement raise) in its summary.

## Known issues

Each entry is a failing test, a missed or unmeasured target, a feature not
built yet, a tie in the top, or a weakness found by a review or a test.

Failing tests (listed in `dv/tests/known_failures.txt`, which keeps them in the
suite without failing CI): none.

Units not built yet, and the ties that stand in for them in `fmp_top`:

- ctrlupd engine: `dfi_ctrlupd_ack` is tied low, so ctrlupd windows are never
  used and piggybacking does not happen; `T_CTRLUPD` has no effect and
  `ERR_STATUS.CTRLUPD` never sets.
- Low-power and frequency-change controller: `dfi_lp_ctrl_ack` and
  `dfi_lp_data_ack` are tied low; `dfi_init_start` and `dfi_frequency` are
  ignored; `dfi_init_complete` rises once after `CTRL.INIT_DONE` and the
  initialization stream, and stays high until reset; the current set point is
  `CTRL.BOOT_FSP`; `FSP_SWITCH.GO` has no effect (the CSR block has no port for
  it yet); `FREQ_MAP`, `FREQ_VALID`, `T_LP`, `T_LP_WAKEUP` and `T_INIT` have no
  effect; `ERR_STATUS.FREQ_UNMAPPED`, `FSP_INVALID` and `LP_PROTOCOL` never set;
  the read-center tracker's clock enable comes from its own due and busy state.
- Training sequencer: `TRAIN_CTRL.START` has no effect, `TRAIN_ERR` and
  `ERR_STATUS.TRAIN` never set, and indirect reads of the training results
  (target 4) return zero.

Targets and checks not yet run:

- The self-refresh clock-enable target waits for the low-power controller.
- The tests of the test plan marked "not built yet" do not exist
  (`upd_lp_drain`, `upd_freq_order`, `upd_freq_refuse`, `upd_lp_selfrefresh`,
  `upd_lp_pending`, `upd_train_restore`, `meas_freq_mid`, `meas_lp_age_hold`,
  `meas_lp_gating`, `meas_osc_drift`, `meas_osc_lp_starve`, `meas_osc_reload`),
  so design-review findings R2, R3, R5, R6, R11 and R13, the stale-delta part
  of R4 and cases C2 to C5 are covered by the specification only.
- Line and branch coverage, `make formal` and `make pnr` are not in the
  Makefile yet. SymbiYosys proofs of the phyupd engine and the arbiter exist in
  `formal/` and were run by hand, not in CI. No layout, routed-netlist
  equivalence or gate-level simulation has been run.
- The top-level testbench compiles in Verilator, but a build takes 10 to 26
  minutes, so CI runs it only in the simulator. On earlier design snapshots the
  update-path tests gave the same results in Verilator as in the simulator; one
  Verilator build of the measurement tests hung at its first indirect access
  and was not investigated. It has not been run on the final design, and no
  coverage figure exists. The unit testbenches run in both simulators.

Weaknesses found by review or tests:

- A controller that holds a low-power request or `dfi_init_start` high without
  an acknowledge holds off phyupd, and with it an `AGE_HARD` lane, for as long.
- If `T_PHYUPD_TYPE` of the measurement type is too short for the read-center
  sequences of both ranks, every measurement phyupd is refused and raised
  again at the retry pace. Firmware must size that window.
- Captures of one sequence closer than twice `READ_TIMING.TOLERANCE` can take a
  late or extra return for the next tag. Firmware must space them, as the
  specification says.
- A return for a tag that was already failed arrives later as a stray and
  fails the tags of a later sequence on that channel.
- The oscillator tracker takes a clamped step back from the lane's reference and
  holds the lane at its limit, because it cannot tell how far the clamped step
  moved the code. After the drift turns, such a lane's code can stand up to
  seven taps from where its reference puts it.
- The oscillator tracker's window need counts declared sequence lengths only.
  The handshake between its sequences (about three cycles each) comes out of
  the slack in those lengths. In a window sized exactly to the need, sequences
  that take their full declared lengths leave the last one refused, and the
  measurement is lost.
- The flop FIFO wrapper (`fmp_fifo`) is built and has its own unit test and
  checker, but no unit uses it yet.
- Two planted faults (M15, M17) survive and are waived with reasons in
  `mutants/waivers.txt`; M21 is shown equivalent by `mutants/prove_equivalent.py`.
