Formia-PHY known issues
=======================

This list holds every test that fails, every target of the requirements that
is not met or not measured, every check that is not run, and every weakness
of the design or of its tests that a review or a test has found. Each entry
names the item and gives its reason. A failing test stays in the suite and is
listed in ``dv/tests/known_failures.txt``, which lets ``make test`` and
``make coverage`` report the run without failing CI. A run that fails and is
not listed there fails CI.

Failing tests
-------------

* ``vref_hold_train_write`` (both builds) fails, because a training write of
  code 5 cannot end a read VREF hold as seen from the ports. From
  ``TRAIN_CTRL.START`` the training guard drops every VREF step to the lanes
  of the program, and a step that landed earlier is sent by the code batch
  ahead of the program.

Features not yet built
----------------------

The later work of the requirements is added one item at a time, and three
items that follow command/address drift tracking are not built yet.

* Per-bit write-side tracking is not built. The WR group changes only by
  training (program 3) and APB code writes, so write timing follows drift
  only through the oscillator tracker's byte delay (BYTE code 4).
* DRAM write VREF tracking is not built. BYTE code 8 stays spare, and the
  DRAM's write VREF is set only by program 3.
* Link-ECC error counts as a retraining trigger are not built. The block has
  no link-ECC sideband input, and retrains are raised only by
  command/address drift tracking.

Targets and checks not run or not met
-------------------------------------

* The test command took 168 CPU-minutes (33 min wall time on six cores) in
  its last run, over the limit of 150 that CI allows. Other simulations
  shared the machine during that run, and each test run took about 2.4
  times as long as in the run that wrote ``dv/run_seconds.txt``. On an
  unloaded machine an earlier commit took 78 CPU-minutes on six cores and
  69 on two. The command has no headroom on a slow or loaded machine, and
  the features still to come must bring their own savings. Most of it is
  the top-level runs of ``make test`` (each run builds the testbench again,
  because the simulator keeps no build once its two-state random start is
  on) and the two coverage builds of ``tb_top``.
* ``make coverage`` reaches a test added to a list only once the test is
  added to the coverage list or the list is chosen again, because the list
  is fixed (test plan, section Coverage).
* The units whose RTL did not change since command/address drift tracking
  keep their layouts of commits ``f41c5a9`` and ``f043482`` (Layout, section
  Units), and were not laid out again on ``c4c3ad5``.
* No gate-level list runs a test of command/address drift tracking, so the
  CA logic is checked at gate level only through the equivalence of the
  routed netlists with the RTL.
* The arbiter's proof of one close per window assumes that the phyupd
  engine's last-cycle flag never falls in a window cycle and that a ctrlupd
  window never meets its cut or opens after one, because those rules follow
  from the engines' output logic but are not proved by the engines' own
  proofs.
* The close of an initialization window that a set-point switch reopens
  while a measurement or training drains, and the close of a ctrlupd window
  cut while it waits for the stream, are reached only by the arbiter's proof,
  because no simulation reaches them.
* The worst latency of ``rel_latency_random.large.303`` at the ports lies
  between 4,000 and 4,034 cycles (``WORST_LATENCY`` 4,017), because the
  testbench does not see when the write lands, so it checks the lower figure
  and the register. The upper figure is counted from the APB transfer, and
  the write can wait at the APB port while the update queue is full.
* ``vref_idle.large.407`` meets the idle-window target with little margin
  (0.75 windows per 65,536 cycles, and exactly one in an earlier run),
  because a lane whose true vertical center lies up to 0.4 codes between
  codes steps back and forth at idle.
* Both builds meet the idle-window target with all three trackers, CA
  tracking and random ctrlupd requests with no margin: over the 50 seeds of
  each build in ``make test-idle-sweep`` (some with every true read center
  0.45 tap from its code, some with a ctrlupd request about every 200
  cycles) the worst run gave exactly one window per 65,536 cycles (mean 0.84
  in the large build, 0.70 in the small). The sweep is not part of
  ``make test``, which runs five small-build seeds of ``ca_idle_all``.
* In ``ca_idle_all`` on the small build the read VREF interval is still at
  2^16 when the windows are counted, because the test's back-off time of
  900,000 cycles is shorter than the 1,040,000 cycles that ``QUIET`` 8 takes,
  so the count includes measurements of the back-off.
* The reset value of ``RDC_INTERVAL.HIGH_MARK`` (24) suits the large build
  only, and the small build's firmware must write 8, because the spread of
  the summed vote grows with the square root of the bit count.
* The hold slack of the whole-block layout at the fast corner is only 2.3 ps
  (large) and 4.6 ps (small), and that of the large oscillator tracker's
  unit layout 5.5 ps, so they leave little margin for a later change.
* Hold repair places many delay cells behind the inputs, because the minimum
  port delays of the whole block leave out the far side's clock insertion
  delay.
* The whole-block layouts need many hold buffers (21,406 in the large
  build, 5,151 in the small), most of them in the repair after clock-tree
  synthesis, and where they go was not analysed.
* Timing with ``test_enable`` high (scan shift) is not checked, because the
  constraints hold ``test_enable`` at 0.
* Slew and capacitance limits are not checked after layout, because the
  layout checks report only slack, router faults and unrouted nets.
* By the synthesis estimate the latest path of the large build has 3 ps of
  slack, from the current set point of the low-power controller to
  ``s_apb_prdata[25]``, and earlier runs on nearly the same RTL had 1 ps and
  40 ps on other paths. Synthesis results vary by up to about 200 ps from
  run to run, and the cause was not analysed. The whole-block layouts close
  with 125.6 ps (large) and 204.1 ps (small) of setup slack.
* The least setup margin of the whole-block layout is on paths from the DFI
  requests and acknowledges to ``m_cmd_valid``, ``m_cmd_wrdata_valid`` and
  ``m_code_valid``, because the cut of lanes when a window is lost must be
  combinational so that no lane starts after a request falls.
* Gate-level simulation checks function and reset but not timing, because
  the netlist cells have zero delay and no SDF is loaded.
* The bound checkers and the clock-enable counts of the low-power tests are
  not run at gate level, because the checkers read internal RTL signals and
  the netlist has no clock-gate wrappers.
* The testbench wrapper delays every netlist output by 0.1 ns, so that the
  testbench samples the netlist as it samples the RTL.
* Registers on the gated clocks sample correctly in gate-level simulation
  only by the simulator's order of evaluation, so those runs check no hold
  at the clock gates.
* A bounded or unbounded proof on ABC that finds a counterexample ends as an
  error with no trace, because the trace conversion of the proof tool fails
  on ABC's output. The target still fails and its log names the failing
  assertion and step, and a trace needs a rerun of that task on smtbmc.
* The proofs of M54 and M55 were not repeated after command/address drift
  tracking added registers to ``fmp_csr_shadow.v``, because with the larger
  block they did not finish within 67 minutes (about 1,900 of their
  partitions had passed, none had failed). M17, M21, M38 (its proof of the
  unread lane) and M45, whose files changed too, were proved again then, and
  M17, M21, M33, M38 (both of its proofs) and M59, whose files the design
  mends changed, were proved again on ``c4c3ad5``.
* The proofs of the eleven equivalent planted faults are not run in CI,
  because M54 and M55 take 22 and 40 minutes and M17 27 minutes, and they must be run again by
  hand when the file of a fault changes.

Weaknesses found by review or tests
-----------------------------------

* The reset values do not meet the low-power relation of the update-latency
  bound (interface specification, section Update path, Ages and latency) in
  the large build: it needs ``AGE_MAX - AGE_HARD`` of at least 226 cycles
  with wakeup code 0, and the reset values give 192. The small build meets it
  for wakeup codes 0 to 2 only. The case needs a residency acknowledged in
  the third cycle after a unit reaches ``AGE_HARD`` that ends just before the
  unit's beat, and the lanes ahead of it made dirty again before the next
  window. A run built for that case, not kept in the suite, reached a
  ``WORST_LATENCY`` of 4,095 cycles. Firmware that uses such residencies must
  lower ``AGE_HARD``, and the reset values were not changed.

* A controller that holds ``dfi_init_start`` high without an acknowledge
  holds off phyupd, because the owner stays FREQ until ``dfi_init_start``
  falls.
* ``T_START_WAIT`` bounds only counted cycles, so a controller that asks for
  residencies, ctrlupd windows or frequency changes back to back can delay a
  start without ``ERR_STATUS.TRAIN_WAIT``. The bound is a sum of modelled
  worst cases, not a proof, and the longest wait measured is 350 counted
  cycles.
* A lane that becomes dirty after the code batch of a retraining window waits
  for the whole program, so a program costing more than ``AGE_HARD`` (a read
  DQ 2D retrain of eight lanes in the large build costs about 37,000 cycles)
  can set ``ERR_STATUS.LATENCY``.
* Low power is refused again and again when ``T_PHYUPD_TYPE`` of the
  measurement type is too short for the read-center sequences of both ranks,
  because the hard-age rule refuses low power while a measurement phyupd is
  due and the block's own fit refuses every such window.
* While a phyupd acknowledge is stuck high, other handshakes get only the
  retry gaps, because each attempt holds the owner at PHYUPD for
  ``T_PHYUPD_RESP`` cycles.
* The rule that the ctrlupd engine takes no claim in the two cycles after a
  commit of new ``T_CTRLUPD`` limits is checked only by the unit test and the
  checker, because the ctrlupd proof holds the limits constant after reset.
* A window that follows at once on one whose tracker or sequencer is still
  finishing skips that measurement or training, because no new work starts
  in a busy unit.
* A low-power request that rises while a ctrlupd request is dropped during
  its own claim is refused. Only a controller error leads to that case.
* A batch still settling when its residency ends holds no owner and delays
  new work until it is idle, and no top-level test reaches the case, which
  only the arbiter's unit test and proof cover.
* Training is skipped in a phymstr window whose code batch runs out of budget
  and phymstr is raised again, so ``T_PHYMSTR_WINDOW`` must cover the code
  batch of every unit (67 cycles in the large build, the default
  ``T_PHYUPD_TYPE0``).
* The first code batch of a residency is taken when the data path turns
  idle, not at the acknowledge, because no code may change while read data is
  in flight (design review, finding R2).
* Captures of one sequence closer than ``2 * READ_TIMING.TOLERANCE`` can take
  a late or extra return for the next tag, so firmware must space them as
  the specification requires.
* A return of a failed tag that comes after its drop window is a stray again
  and fails the tags of a later sequence on that channel, because the drop
  window ends ``LATENCY + TOLERANCE`` cycles after the failure.
* Inside a drop window a genuine extra return of a later sequence is dropped
  without an error, because the window drops every return outside the oldest
  tag's range. The top-level reference predicts no return later than the
  window, so such a return is not checked at the top level.
* The lower limit of ``T_INIT.COMPLETE`` is 248 cycles, because the
  oscillator steps of all eight channel and rank pairs land before the
  target's stream, and it is a sum of specified terms, not a proved bound.
* After a set-point change a lane whose oscillator drift still pushes past
  its limit is sent one more step, applied as zero, which sets
  ``ERR_STATUS.SATURATION`` and costs a window, because limit marks are kept
  for the current set point only.
* What happens to an oscillator delta still in the pipeline when tracking is
  turned off is neither specified nor tested.
* Whether an oscillator measurement sees the reload of a training program in
  the same phymstr window is not specified, so ``osc_train_reload`` sizes its
  window to avoid the case.
* A write of code 6 alone still costs an oscillator reload, because any APB
  write of a WR or BYTE word invalidates the filter of its channel and rank
  whatever ``IND_MASK`` holds.
* A delta ahead of an APB code write whose steps are partly cancelled can add
  two cycles to the write's 20-cycle landing bound, while the top-level
  reference allows exactly 20.
* The specification gives no bound on when a measurement's delta enters the
  update queue, so no test can check it.
* For a training start held through a residency the guard covers the words
  of ``LANES`` and ``PROGRAM`` both at ``START`` and at the release, so it
  drops more steps than needed if they change in the residency.
* After a common step on a fast ramp the read-center interval can halve one
  measurement late, because a measurement with fewer than half its bits free
  does not halve it even above ``HIGH_MARK``.
* A training read of the code file waits as long as the update queue is
  busy, so each saved-word read can be delayed by the drain of a full queue.
* Program 3's VREF choice uses all eight cycles that the cost allows per VREF
  point with two ranks, so it has no margin.
* Results bit 17 (``VREF_UNKNOWN``) is also set when a window lost between
  slot 8 and the first sweep VREF_WRITE leaves the saved VREF in the DRAM,
  which is harmless because writing bits 7:0 back restores the same value.

Test weaknesses
---------------

* Most low-power refusals near ``AGE_HARD`` in ``lp_short_residencies`` are
  counted but not checked one by one, and most low-power verdicts in
  ``rel_latency_random`` stay open, because the low-power reference knows a
  lane's age only to within about 28 cycles.
* The invariant checker lets any measurement phyupd, and any phymstr once
  ``START`` has been written, rise over an unacknowledged low-power request,
  so only the low-power reference checks that rule exactly.
* No cover point tells a stray PHY acknowledge from a stale one under a
  low-power request, so coverage cannot show that both are reached.
* The oscillator-need tests check that the margin beyond the need is the same
  with and without an open run but not its size (16 cycles for ctrlupd, 10
  for phyupd), because the specification does not give the cycle of the
  comparison.
* The oscillator reference takes a window's deltas as delivered when the
  window closes at the ports, and it answers every step then rather than when
  the response arrives.
* ``meas_worst_clear`` checks the latencies of the lanes in the record only
  within the 20-cycle landing span, because the testbench does not see when
  a write lands.
* The training start wait is checked at the ports only up to the phymstr
  acknowledge, because the fit decision is not visible there, and no test
  comes near ``T_START_WAIT``.
* The retrain of ``rel_latency_random`` is a write DQ 2D program placed so
  that no oscillator measurement follows it in its window, because that case
  is not specified.
* The training noise bounds assume a sweep step of one tap, so every noise
  run uses that step and a larger step is not checked under noise.
* The exact fit boundary of a training program is checked only in the unit
  testbench, because the top level cannot see the fit decision.
* A later code-bus beat of a retrained lane would be reported as a mismatch,
  because the training tests set the reference's code words directly after a
  program, and no test produces such a beat.
* ``rev_mask_queued`` relies on a measurement's step entering the update
  queue within about 11 cycles of the window's end (small build), which the
  specification does not bound.
* The training guard's case of a tracker delta still queued when ``START``
  is taken has only a unit test, because no top-level test reaches it.
* The read-center reference ends a bit's hold at a masked write of its code
  even when the step had already landed, and no test reaches that case.
* ``rev_test_enable`` observes the gated clocks inside the design, because
  they are not at the ports.
* No top-level test covers a dropped step on a lane with an oscillator limit
  mark, a clamp response that arrives after a set-point change, or a step
  away from one limit clamped at the other, because no test was written for
  them.
* The rule that a ctrlupd acknowledge falls no later than eight cycles after
  the last sequence's declared length is checked only in windows with no
  measurement, so with measurements the fall is bounded only by
  ``T_CTRLUPD.MAX``.
* The guard that keeps the oscillator walk's ``exp_down`` at zero counts as
  covered only because ``lp_handshake.large.115`` reaches it from the random
  start before the reset synchronizer has taken the reset. Out of reset it
  needs an ``OSC_INTERVAL.MIN`` outside its limits, which no test writes.
* ``upd_pslverr`` checks refused code writes with an out-of-range set point
  against the current set point's words only, so a write into another set
  point would go unseen.
* The bound on how long a write of ``CTRL`` or of a ``SLOT`` word waits
  during a ctrlupd window (``T_CTRLUPD.MAX + 17``) is checked only in
  ``window_ctrlupd_work``, whose windows are short, and the CSR checker
  checks only that such a write waits exactly while the hold is high.
* The bound checkers' checks that look back or span cycles are not made at
  the edge that samples the internal reset low nor at the first edge after
  any reset, because after a reset of one cycle those edges still sample
  values from before the clear. Checks of the reset values themselves still
  run there.
* Only two points of a reset pulse of one cycle are tested
  (``port_reset_pulse_train`` and ``port_reset_pulse_meas``), in a training
  program and in a read-center measurement.

Read VREF tracking
------------------

* A late response to an older VREF delta whose hold had already ended would
  count as the landing of a newer step, because a lane's hold cannot tell one
  delta from another. A new step needs a new measurement and window, so no
  test reaches the case.
* A lane whose vertical eye lies beyond the code range is stepped into the
  limit again at every threshold crossing, costing a window and setting
  ``ERR_STATUS.SATURATION`` each time, because the tracker keeps no limit
  mark.
* A training program that sweeps no BYTE word (write DQ 2D, deskew) lets VREF
  steps land while it runs, because the guard covers only the words that the
  program restores.
* After a measurement with no open run, the VREF measurement of the same due
  point can be refused by the injector's fit in a window that just holds the
  sum, because the oscillator need leaves out that measurement's final
  OSC_START.
* A tracker that falls due in the cycle in which a window decides its due
  point waits for the next window, which can cost one more window.
* A measurement phyupd whose window is shorter than its due point opens empty
  and is raised again, so firmware must keep ``T_PHYUPD_TYPE`` of the
  measurement type above its largest due point. The default type 3 gives
  1,024 cycles. A due point of all three measurements with no oscillator run
  open needs 776 cycles in the large build and 662 in the small build at the
  reset ``OSC_RUN`` of 512 with slots of 40 cycles for RDC_READ and
  VREF_TRACK, 4 for OSC_START and 24 for OSC_READ, and 264 and 150 with a run
  open whose wait has passed.
* The read VREF vote thresholds (``VREF_VOTE``, ``VREF_INTERVAL``) are sized
  for the testbench's vertical eye (test plan, section Read VREF targets),
  not for silicon, and must be sized again for silicon.
* The top-level tests take the VREF monitor offset (BYTE code 7) from the
  model's eye height instead of from a trained value, because code 7 is set
  by firmware, which the testbench does not model.
* Under Verilator the oscillator tests can turn tracking off a few cycles
  early, because their finish step reads the cycle of the last window close
  in the same time step in which the monitor writes it.
* The read VREF target tests wait for a quiet interface before they finish,
  because the VREF reference fails a run that turns tracking off while steps
  may still be unoffered instead of predicting them.

Low-voltage set points
----------------------

* ``COMMIT`` can read 1 until a measurement that outlives its window has been
  computed and its deltas answered, because a commit waits for an idle
  oscillator pipeline.
* A measurement phyupd or phymstr window that opens in the two cycles after
  the need of a tracker of its due point rises (an oscillator run discarded
  or closed, a longer slot length or ``OSC_RUN``) is released without its due
  point, because the arbiter decides a window's measurements once and the
  scheduler holds the point back while its sum is older than the rise.
  The point stays due and takes a later window. A ctrlupd request is decided
  again within ``T_CTRLUPD.MIN`` instead.
* The scheduler's bound that no point is sized on an oscillator need older
  than its rise is shown by BMC to depth 20 and by the unit test only,
  because PDR does not decide two helper invariants of it.
* The scheduler's need registers reset to all ones, so their sum wraps in the
  first cycle after reset. The wrapped value is still larger than any window,
  which keeps it harmless, but the sum is not saturated.
* The oscillator pipeline reads idle in the first cycle of a measurement,
  which is harmless because the arbiter's safe point is low whenever a
  measurement can start, so no commit falls there.
* How quickly a set point catches up on the drift it missed while another was
  current is not bounded by a test, because ``lv_freq_banks`` and
  ``lv_upper_fsp`` check only from 30,000 and 40,000 cycles after each change.
  In ``lv_upper_fsp.large.459`` set point 2 is 3.31 taps from its drift
  against a bound of 4.
* ``lv_commit_delta_open`` sees a step land only through
  ``LANE_STATE.DIRTY``, read every few cycles, so a commit up to about four
  cycles before the last landing, or between a landing and its answer to the
  tracker, is caught only by the tracker's unit test.
* ``lv_commit_clears_marks`` catches limit marks kept over a reload only
  through its 200,000-cycle watchdog, because such a lane never leaves its
  limit and the test then waits for a mark that does not come.
* ``lv_write_reload_other.small.465`` cannot check that the other channels
  and ranks keep their filter state, because the small build has only the
  written pair.

Command/address drift tracking
------------------------------

* ``arbiter_ca_lp.small.3`` fails, because a CA word written during a long
  self-refresh residency ages through it (a residency never serves a CA
  unit) and reaches ``AGE_MAX``. The specification leaves this to firmware,
  which must not write CA words of the current set point while low power
  owns the interface, so the block does not prevent it.
* A setting that passes the commit-time check can still fail to fit its
  window, because the check leaves out the code batch of up to 62 cycles
  that opens every phymstr window. Each such failure costs a strike, so
  firmware should keep ``T_PHYMSTR_WINDOW`` 64 cycles above the largest
  retrain.
* The commit-time check reads the slot lengths as they stand at the commit,
  so a later write of slots 10 to 12 without a commit is not checked.
* A frequency change before a retrain's fit ends the retrain unstarted and
  counts a strike, so frequent set-point changes can disarm channels and set
  ``ERR_STATUS.RETRAIN`` with no fault on the bus.
* A retrain of one channel plays CA_ENTER and CA_EXIT on every enabled
  channel, because the injector plays a sequence on all enabled channels,
  so the ranks of channels that are not swept enter and leave command-bus
  training too.
* Program 5 writes its results in the entries of the channel's rank 0 byte 0
  lane, so it overwrites the results that another program left there, and
  bits 10:8 of word 2 tell which program wrote them.
* ``T_START_WAIT`` counts three beats per lane only, so it assumes that no
  CA unit is dirty when the wait begins.
* The lower limit of ``T_INIT.COMPLETE`` with every CA word valid (248
  cycles) is a sum of specified terms. ``ca_init_complete_min`` runs the
  change at that limit with every CA word valid, but with no tracker deltas
  queued, so it sees the rise after 64 cycles (large) and 19 (small), far
  from the worst case, and it checks the small build against 248 rather
  than 77.
* The retrain proof covers a two-channel, one-rank, one-set-point build with
  ``train_start_held`` tied low and a simple sequencer model, and it proves
  the no-lost-start rule in its bounded form (a held start is kept until the
  retrain ends and presented in the next cycle).
* Measurement phyupd and a retrain's phymstr are not raised while a
  ``COMMIT`` waits for its commit point, so a commit that waits for a busy
  oscillator pipeline delays them by that wait.
* While a retrain waits for its phymstr, low power is refused, as for any
  training start, also while the raise rule or a waiting ``COMMIT`` holds
  the phymstr back.
* The oscillator filter export to the retrain scheduler is checked only
  through the top-level tests and the retrain unit test, not by the
  oscillator tracker's unit test or checker.
* In ``ca_scale_commit`` the true drift at the retrain is about 6 taps for
  ``CA_TRACK.DRIFT`` 4, because the filter lags the ramp by about 2 taps,
  and the test allows ``DRIFT`` -1.5 to +3 taps of true drift.
* With the default sizes (``DRIFT`` 4, ``SPAN`` 4, ``STEP`` 1) the
  testbench's CA eye is as wide as the sweep, so ``ca_default_sizes`` checks
  the fit and the results only, and the recentering is checked with
  ``DRIFT`` 2, ``SPAN`` 6 and 7-tap eyes.
* The new top-level tests run one seed per build.
* ``ca_selfrefresh_gating`` runs with the oscillator tracker, the sequencer
  and CA tracking on but the read-center and read VREF trackers off, so
  their enables are low trivially there. Their gating with every tracker on
  is measured by ``lp_selfrefresh_gating`` and ``vref_cg_selfref``, which
  run with CA tracking off.
* Training reads, beats and writes of group 3 at a lane that is not a
  channel's rank 0 byte 0 lane reach the channel's CA word, because the code
  file refuses such indexes only for APB. The sequencer never sends them.
* ``ca_lost_window`` does not check the edges in the results after a loss
  between the CA_EXITs of the two ranks, or after the small build's only
  restore beat, because the specification does not say what they hold once
  every restore beat is out. That the write-back of the saved words leaves
  the channel's reference as it was is checked by the retrain unit test
  only, because ``ca_lost_window`` runs with the oscillator tracker off.

Planted faults
--------------

* Thirteen planted faults survive. Eleven (M17, M21, M33, M38, M42, M45,
  M50, M54, M55, M59, M66) are proved equivalent to the RTL without a depth
  bound. M64 and M67 are waived: M64 differs only in the first cycle after
  reset, where no due measurement can reach it, and M67 changes a compare
  only where both sides give the same span, but neither proof closes in the
  project's script.
* M53 (the filter state kept when tracking is turned off) is killed by the
  oscillator tracker's unit test only, so a change to that test can leave it
  alive.
