Formia-PHY design review
========================

The architecture was reviewed before design work against the requirements and
the plan alone, by working concrete cases through it: requests that meet on
one state, full queues, errors and resets in mid-operation, and the budgets of
the targets. A second reading of the plan added six cases
(C1 to C6). Every finding below held for the plan as it was reviewed. The fix
is the one now in the interface specification.

A covering test named here is in a test list (``dv/tests/tests.txt``,
``lp_tests.txt``, ``osc_tests.txt`` or ``train_tests.txt``), unless the row
says otherwise. Whether it passes on the current design is recorded in the
known-issues list, not here. Every unit of the plan is built.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - A code change reaches a lane after the stream has read it but before
       its dirty bit is cleared. The clear loses the change, and the tracker
       later steps the same bit again, two taps in one window.
     - high
     - Dirty and in-flight bits per lane. The batch moves dirty to in flight,
       the end of a lane clears in flight only, and a change that lands after
       the lane was read makes it dirty again. The stream owns the pending
       copy and changes wait in the update queue.
     - ``r1_write_during_stream`` (APB writes completing at every cycle
       offset of a stream), ``meas_one_tap``
   * - R2
     - Codes applied in low power with only ``dfi_lp_ctrl`` acknowledged
       while read data is in flight corrupt a burst. With only
       ``dfi_lp_data`` acknowledged, dirty lanes could neither be applied nor
       escalated.
     - high
     - Codes are applied in a residency only once the data path is idle:
       ``dfi_lp_data`` acknowledged, or ``dfi_lp_ctrl`` acknowledged for
       ``T_LP.DRAIN`` cycles.
     - ``lp_r2_drain`` (reads in flight at lp_ctrl entry, lp_data alone, an
       lp_data residency of three times ``AGE_MAX`` with changes in it)
   * - R3
     - The frequency change raised ``dfi_init_complete`` before
       ``dfi_init_start`` fell and called the fall mid-stream an error, which
       left the PHY half loaded.
     - high
     - DFI order: ``dfi_init_complete`` falls within tinit_start, the target
       set point streams while the controller changes clocks, and it rises
       after ``dfi_init_start`` has fallen and the stream is done.
     - ``lp_r3_freq_order`` (``dfi_init_start`` falling before, during and
       after the stream)
   * - R4
     - Dirty bits carried no set point. An APB write to another set point
       dirtied a live lane, and a delta finishing after a frequency change
       landed in the new set point.
     - high
     - Only lanes of the current set point are dirty. Writes to another set
       point go to both of its copies. Deltas carry the set point of their
       measurement and are dropped when it is no longer current.
     - ``r4_write_other_fsp`` (APB part); ``lp_freq_mid_measurement``
       (measurement discarded at a change; a stale delta is allowed there
       but not forced)
   * - R5
     - Interval timers and measurement ages ran in self-refresh, where
       nothing can serve them, so every standby raised a latency error and a
       phymstr escalation.
     - high
     - Measurements never raise the latency error or escalate. The
       measurement age holds during low power (see C3).
     - ``lp_r5_selfrefresh``
   * - R6
     - A failed or aborted training sweep left sweep codes in the PHY and a
       sweep VREF in the DRAM while the code file held the old values.
     - high
     - Every program ends with a restore step, aborts jump to it, and its
       length is reserved in the window budget.
     - ``train_closed_eye``, ``train_abort_readfail``, ``train_abort_freq``,
       ``train_abort_reset``
   * - R7
     - Six windows per 65,536 cycles at idle, against a target of one.
     - high
     - One pacing counter with power-of-two intervals, so due work coincides,
       all ranks in one window, oscillator read-back and restart in one
       window, maximum intervals of at least 2^17 cycles.
     - ``meas_idle_noise`` (read-center tracker), ``osc_idle_windows`` (both
       trackers), ``lp_r7_idle_windows`` (random ctrlupd traffic)
   * - R8
     - A measurement phyupd carrying the code batch exceeded 64 cycles, and
       one without it could delay a lane at ``AGE_HARD`` past ``AGE_MAX``.
     - high
     - Separate phyupd types for code batches and measurements. A
       measurement phyupd is raised only while every dirty lane's age leaves
       room for its response, its window or retry gap, and the code batch.
     - ``meas_r8``
   * - R9
     - The read-center interval rule doubled under a steady ramp and stayed
       at its minimum under noise, missing both the accuracy and the idle
       target.
     - high
     - The interval adapts on the summed signed vote of all bits, with the
       threshold and limits sized in the specification for the modelled
       ramp and noise.
     - ``meas_tracking_accuracy``, ``meas_idle_noise``, ``meas_rdc_interval``
   * - R10
     - One missing or extra read return shifted every later tag on the
       channel and routed data to the wrong requester.
     - medium
     - Tags hold their expected arrival cycle, data outside the tolerance is
       dropped, any loss fails every tag of the channel, and trackers commit
       a measurement only when it completed cleanly.
     - ``meas_rd_drop``, ``meas_rd_delay``, ``meas_rd_duplicate``,
       ``meas_r10``
   * - R11
     - Low-power entries between oscillator start and read-back discarded
       every run, so the oscillator tracker starved.
     - medium
     - After a discard the next measurement starts, waits and reads back
       inside one window.
     - ``osc_r11_lp_starve``
   * - R12
     - The one-port pending RAM was oversubscribed: deltas between beats
       pushed a 16-lane window to 72 cycles.
     - medium
     - The stream owns the RAM and the merging update queue drains
       afterwards; the frequency change streams pending to the PHY and the
       active copy in one pass.
     - ``r12_window_length`` (APB changes during every window),
       ``meas_r12`` (tracker deltas during every window)
   * - R13
     - Oscillator filter state per rank only, while counts come back per
       channel.
     - medium
     - Filter state per set point, channel and rank, deltas per channel and
       rank.
     - ``osc_r13_per_channel`` (channels and ranks), ``osc_freq_mid_run``
       (set points), ``osc_predict``
   * - C1
     - Sixteen lanes are batched and the window closes after three. The
       thirteen unsent lanes are in flight but no longer dirty, so nothing
       serves them, and a later change gives them a fresh age.
     - high
     - Lanes of the batch not sent when a window closes return to dirty with
       their original age. Only a change landing after the stream read a lane
       gets a fresh age.
     - ``case1_short_window`` (a phyupd window type too short for the batch),
       ``lp_case1_unsent_lanes`` (a residency released in the third lane, a
       ctrlupd window too short for the batch)
   * - C2
     - Low-power entry stops a tracker's clock while a delta is valid, and the
       always-on code file takes the same delta in every cycle.
     - high
     - After low-power entry each gated unit keeps its clock until its
       pipeline is empty and every delta it sent has been accepted and
       answered, and starts no new work meanwhile. Events meant for a stopped
       unit are held in always-on registers and given to it when its clock
       runs again.
     - ``lp_case2_delta_once``, ``lp_selfrefresh_gating``
   * - C3
     - Restarting measurements at each low-power exit either starves the
       trackers or raises a window at every exit.
     - high
     - The pacing counter never stops. The measurement age holds in low power
       and keeps its value, and after exit a measurement is raised only when
       its interval has elapsed.
     - ``lp_case3_exit_pacing``, ``lp_r5_selfrefresh``
   * - C4
     - A change to an untrained set point completes with the old codes, and
       training then overwrites the good record of the old set point.
     - high
     - A change to an unmapped value or an invalid record is refused by
       holding ``dfi_init_complete`` high through tinit_start. Before
       ``INIT_DONE``, ``FSP_SWITCH`` makes a mapped but invalid set point
       current for training.
     - ``lp_case4_untrained_fsp`` (refusals and the switch),
       ``train_fsp_switch_init`` (switch, training and change to the trained
       set point)
   * - C5
     - Retraining or a firmware write moves the write DQ byte delay, but the
       oscillator tracker's reference stays, so drift is corrected twice.
     - medium
     - Such a write invalidates that channel and rank's filter state and
       reference, which reload from the next clean measurement without a
       delta.
     - ``osc_case5_reload`` (APB writes of the BYTE and WR groups),
       ``osc_train_reload`` (training programs that write the BYTE and WR
       groups)
   * - C6
     - A read-center bit votes again before its step has reached the PHY, so
       one update moves it several taps.
     - high
     - Once a bit has stepped, its samples are ignored until its lane has
       been sent after the delta landed. Its vote then restarts from zero.
     - ``meas_one_tap``

Code review
-----------

A review of the RTL and the testbench, once the update and measurement paths
were built, found the cases below. Each was worked through the design as it
then stood.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - K1
     - The controller drops its phyupd acknowledge in mid-window. Lanes whose
       start was decided up to three cycles earlier still send their beats
       after the acknowledge has fallen.
     - high
     - Only the lane whose first beat was sent before the first cycle with
       the acknowledge low finishes. Every other lane of the batch is
       withdrawn and returns to dirty with its original age, and the request
       falls within four cycles.
     - ``upd_ack_drop``, ``upd_ack_stuck``
   * - K2
     - The elaboration check warned of a same-edge race for every register
       that feeds a clock-gate enable, and nothing explained the warnings.
     - high
     - The warnings came from the check reading the gate wrapper as a black
       box with plain logic through it. The check now reads the gate as the
       ICG cell that synthesis places, and a second pass reads the latch
       model itself. ``make elab`` fails on any warning not listed with its
       reason in ``lint/elab_waivers.txt``, on a stale waiver and on a
       truncated log.
     - ``clock_gate`` unit test (a value moved from the ``clk`` domain to
       the gated clock and back, checked cycle by cycle, in the simulator and
       in Verilator), ``make elab``
   * - K3
     - The top-level testbench took 10 to 26 minutes to build in Verilator,
       the tool that measures coverage, so the top-level suite had never run
       there.
     - high
     - The bus tasks of the testbench are called from one process per test
       list instead of being inlined into one block thousands of times, and
       loops are unrolled at most twice.
     - ``make coverage`` (every top-level and unit run in Verilator, both
       builds)
   * - K4
     - A return for a tag that was already failed arrives later as a stray
       and fails the tags of the next sequence on the channel, so one late
       return costs two measurements.
     - medium
     - After a channel's tags fail, returns outside the oldest tag's range
       are dropped without error for ``READ_TIMING.LATENCY + TOLERANCE``
       cycles (the drop window of the interface specification, section Read
       return).
     - ``meas_rd_late_stray``, ``cmd_inject`` unit test
   * - K5
     - Planted faults covered only the six units built first.
     - low
     - Every later unit had its rows drawn and added to the table in the
       landing where its own tests first passed, with no row redrawn.
     - ``make test`` (``make mutants``), 46 rows over every unit
   * - K6
     - A ctrlupd request is pending without an acknowledge when
       ``dfi_init_start`` rises. The frequency change is served, and the
       ctrlupd is then acknowledged inside its ``T_CTRLUPD.MIN`` cycles,
       although the collision table says it is not.
     - medium
     - The ctrlupd engine counts the FREQ owner as a collision, so a request
       that meets it is never acknowledged.
     - ``lp_ctrlupd_across_freq``
   * - K7
     - With ``dfi_lp_ctrl_req`` acknowledged, a lane reaches ``AGE_HARD`` and
       ``dfi_lp_data_req`` is refused. When the first request ends, the owner
       returns to NONE and a phyupd rises while the refused request is still
       high, which the specification's end of the LOWPOWER owner did not
       allow.
     - low
     - The specification now ends the LOWPOWER owner when both acknowledges
       are low. A request that is not acknowledged owns nothing.
     - ``lp_refuse_at_hard`` (second request)
   * - K8
     - The owner was kept one cycle past the end that Interface ownership
       gives, and after a window that carried a measurement until the
       tracker had finished it. A low-power request that rose then was
       decided late, or never acknowledged when the owner came back after
       ``T_LP.RESP``. ``STATUS.OWNER`` also read CTRLUPD one cycle before
       the acknowledge.
     - medium
     - The owner is NONE from the cycle after each handshake's last owned
       cycle, which the specification now gives in a table. A tracker or the
       sequencer that finishes after its window keeps itself busy, not the
       owner, and gets no new work until it ends.
     - ``own_status_cycles`` (every ``STATUS`` read checked against the
       owner derived from the ports), the arbiter unit test and proof
   * - K9
     - The controller holds a phyupd acknowledge high past the bound after
       its request fell. The handshake ends and the owner is NONE, but a
       later low-power request is never acknowledged because the raw
       acknowledge still blocks it.
     - medium
     - The PHY engine marks such an acknowledge stale from the last owned
       cycle until it falls, and the low-power controller counts a stale
       acknowledge as low.
     - ``lp_freq`` unit test (stale acknowledge case), the low-power proof;
       no top-level test puts a low-power request under a stale
       acknowledge
   * - K10
     - A residency ends while a batch started in its last cycles is still
       settling. The owner stays LOWPOWER up to four cycles past the last
       owned cycle, and ``STATUS.OWNER`` reads it.
     - medium
     - The low-power owner ends in the cycle after both acknowledges are
       low. The settling batch keeps only the batch logic busy, and no new
       batch, measurement or training starts until it is idle.
     - arbiter unit test (requests dropped one to four cycles after a
       batch) and proof; no top-level test reaches the case
   * - K11
     - The arbiter waits for a settling batch in a ctrlupd window, and one
       acknowledged ctrlupd adds two to ``WIN_COUNT``.
     - low
     - One window event per ctrlupd window.
     - arbiter unit test and its checker
   * - K12
     - ``dfi_init_start`` rises while a phyupd or phymstr request waits for
       its acknowledge. ``dfi_init_complete`` falls in the next cycle, one
       cycle before the request is withdrawn, so two handshakes own that
       cycle.
     - medium
     - A change that meets a raised PHY request holds ``dfi_init_complete``
       high until the request is withdrawn, as for a window that must close
       first.
     - ``lp_init_against_phy_request``

Later findings
--------------

Reviews and tests after the code review found the cases below. Each was
fixed in the RTL, and its test was written from the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - K13
     - The controller enters lp_ctrl residencies shorter than ``T_LP.DRAIN``
       back to back with no lane dirty. The owner is NONE only in cycles in
       which the next low-power request is already high, so a due
       measurement phyupd and a training phymstr never rise.
     - medium
     - The hard-age condition also holds while a measurement phyupd is due
       or a training start waits for its phymstr, so the low-power request
       decided then is refused and the PHY request rises under it.
     - ``lp_hard_meas``, ``lp_hard_train``
   * - K14
     - The controller raises a PHY acknowledge with no request while a
       low-power request rises. The acknowledge refuses low power, although
       the event is to be ignored.
     - low
     - With the owner NONE a PHY acknowledge holds off no low-power request.
     - ``lp_stray_ack``
   * - K15
     - The controller keeps ``dfi_ctrlupd_req`` high after the acknowledge
       falls. The owner stays CTRLUPD for as long, no error is set, and no
       other handshake is served.
     - medium
     - A request still high 16 cycles after the acknowledge fell sets
       ``ERR_STATUS.CTRLUPD``, releases the owner and is ignored until it
       falls.
     - ``lp_ctrlupd_release_bound``
   * - K16
     - Read-center votes taken against one set point's codes count toward a
       step at the next set point after a frequency change.
     - medium
     - The accumulators and staged votes are cleared when the current set
       point changes.
     - ``meas_rdc_fsp_freq``, ``meas_rdc_fsp_switch``
   * - K17
     - The oscillator need counts declared sequence lengths only. A window
       sized to it refuses the last sequence, and the measurement is lost.
     - low
     - The need adds three cycles per sequence for its request and
       completion, and the tracker requests its read-back as soon as the
       run's wait is over.
     - ``osc_need_fit``, ``osc_need_fit_phyupd``
   * - K18
     - A commit that lowers ``T_CTRLUPD.MAX`` just before a ctrlupd request.
       The fit is judged against the old limit, and the window is
       acknowledged with nothing in it.
     - low
     - No claim or acknowledge is decided unless the limits are those of the
       two cycles before, and the fit is compared in the claim's own cycle.
     - ``osc_need_fit``, unit test ``ctrlupd``
   * - K19
     - A ``WORST_LATENCY.CLEAR`` write two cycles after a lane's last beat.
       The lane's latency is lost from both the old and the new record.
     - low
     - The clear reaches the timer bank in the cycle the write completes,
       and the new record takes the latency that shows in the next cycle.
     - ``meas_worst_clear``, unit test ``latency_timers``, proof
       ``fmp_latency_timers.sby``
   * - K20
     - ``dfi_init_start`` rises just after an oscillator read-back. The set
       point changes while the code file still queues one of the two
       deltas of a channel and rank, which is then dropped as stale, so the
       two byte lanes of the pair part.
     - medium
     - The set point changes only once no tracker delta is staged, queued or
       landing in the code file.
     - ``osc_freq_after_read``

Release review
--------------

A code review of the complete block before the release found the cases
below. Each fix is in the interface specification, and each covering test
was written from it.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - K21
     - A ramp drives the write DQ byte code into 255 and then turns back.
       The oscillator tracker took the clamped step back from the lane's
       reference and held the lane, so after the turn the code stood up to
       seven taps from where the reference put it.
     - high
     - The code file returns with every delta response the step it
       applied to each code. The tracker moves each lane's reference by that
       step, so the reference minus the code stays constant. A lane whose
       step was clamped is marked with the direction, and no further step
       in that direction is sent until the drift turns.
     - ``rev_osc_clamp_high``, ``rev_osc_clamp_low``, ``osc_saturation``,
       unit tests ``osc_tracker`` and ``code_file``
   * - K22
     - A read-center or oscillator step lands on a word that a training
       program saved at ``TRAIN_CTRL.START``. The lane fails, the restore
       writes the saved word over the step, and the tracker believes the
       step applied.
     - high
     - From ``START`` to the end of the program every tracker delta to a
       word that the program restores is dropped and reported to its source
       as stale, also when it was queued before ``START``. The tracker keeps
       its reference and sends the step again after training.
     - ``rev_train_guard``, unit test ``code_file``
   * - K23
     - Program 3 loses its window before slot 8 returns or after a sweep
       VREF_WRITE, or its restore VREF_WRITE is cut. The results showed an
       undefined VREF or one that was only tried, with no flag.
     - medium
     - Results word 2 bit 17 (``VREF_UNKNOWN``) is set for every taking lane
       of a rank whose restore VREF_WRITE did not end cleanly, with bit 16,
       ``TRAIN_ERR`` and ``ERR_STATUS.TRAIN``. Bits 7:0 then hold the saved
       DRAM VREF if slot 8 of the rank ended cleanly, and zero otherwise.
     - ``rev_vref_lost_read``, ``rev_vref_restore_cut``,
       ``rev_vref_restore_late``, unit test ``train_seq`` (``+vref_lost``)
   * - K24
     - ``CTRL.BOOT_FSP`` is written twice during initialization, back to the
       first set point, while the read-center tracker's clock is stopped.
       The votes of the first set point survive and a step comes early.
     - medium
     - A change of the current set point is an always-on event that wakes
       the tracker, is held through a residency, and clears the votes at the
       tracker's next edge.
     - ``rev_rdc_boot_fsp``, unit test ``rdc_tracker``
   * - K25
     - Under back-to-back short residencies a training start waits 2,874
       cycles (``lp_hard_train``, large build), and the specification gives
       no bound.
     - medium
     - The bound ``T_START_WAIT`` is stated as a sum of register values and
       build constants. A wait counter outside residencies, ctrlupd windows
       and frequency changes sets ``ERR_STATUS.TRAIN_WAIT`` with its
       interrupt when a start passes it.
     - ``lp_hard_train``, ``rel_latency_random``, unit test ``train_wait``
   * - K26
     - Three planted faults (M33, M38, M42) were called equivalent after a
       check of 12 to 20 cycles from reset, which does not show that they
       can never change an output. Two more (M21, M45) were described as
       bounded although their proofs were inductive.
     - medium
     - Each is proved equivalent without a depth bound in the small build:
       M33 and M42 by property-directed reachability on a miter that starts
       from reset, M38 the same way through the clock-enable view together
       with a proof that the oscillator tracker ignores the word-set lane
       while its valid is low, and M21 and M45 by partitioned induction.
     - the commands in ``mutants/equivalent.txt`` (run by hand), ``make
       mutants``
   * - K27
     - No layout of the whole block. Paths between units, and the DFI inputs
       that reach 20 to 27 logic levels into five units, were timed only by
       synthesis with ideal wires and no hold check.
     - high
     - The whole block of both builds is laid out at full size against the
       port timing of the specification, with the clock gates and the reset
       synchronizer. Both close at both corners with no RTL change.
     - ``make pnr`` rows ``top.small`` and ``top.large``
   * - K28
     - The test enables of the three clock gates were tied low inside
       ``fmp_top``, so a scan chain through the gated units could not shift.
     - low
     - A top-level input ``test_enable`` forces all three gates on. It must
       be low in functional mode, and the testbenches hold it low.
     - ``rev_test_enable``, unit test ``clock_gate``
   * - K29
     - The test that mixes all controller traffic stayed below 1,501 cycles
       of latency, and the runs near ``AGE_MAX`` each used one kind of
       pressure.
     - medium
     - A random test combines sparse and late legal windows, ctrlupd, low
       power, frequency changes, both trackers stepping, code writes and a
       retrain, and drives lanes to within 10% of ``AGE_MAX``.
     - ``rel_latency_random``
   * - K30
     - Gaussian edge noise was used only in the deskew training test.
     - low
     - Every training program runs with noise on both builds, and each edge
       and center is checked against the model's eye within a bound derived
       from sigma and the pass rule (test plan, section Training).
     - ``train_noise_wrlvl``, ``train_noise_rgate``, ``train_noise_read_2d``,
       ``train_noise_write_2d``, ``train_noise_deskew``
   * - K31
     - Firmware changes BYTE code 6 by read-modify-write while tracking runs.
       The whole-word write erases an oscillator step on code 4 that landed
       between its read and its write, and a step still queued lands on top
       of the value just written.
     - medium
     - ``IND_MASK`` selects the codes that an APB code write sets. A write to
       the current set point cancels the masked codes' steps of every delta
       for the word that has not landed, and reports them to their source as
       dropped.
     - ``rev_mask_osc``, ``rev_mask_queued``, unit tests ``code_file`` and
       ``csr``
   * - K32
     - Under a common ramp every read-center bit steps at once and is held.
       The next measurements sum to zero, count as quiet, and double the
       interval while the drift is fastest.
     - low
     - ``HIGH_MARK`` and ``QUIET`` count only bits not on hold, and a
       measurement with fewer than half its bits free leaves the exponent
       and the quiet count unchanged.
     - ``meas_rdc_interval``, ``meas_rdc_common_ramp``, unit test
       ``rdc_tracker``

Read VREF tracking review
-------------------------

The plan of read VREF tracking and of the low-voltage set point was reviewed
against the requirements and the plan alone, before their design work. Both
are built, and the covering tests were written from the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - L1
     - A VREF step is dropped by training or as stale and nothing ends the
       lane's hold, so the lane never votes again. A served report sent
       while the tracker's clock is stopped is missed, with the same result.
       A served report of a stream that read the lane before the step landed
       ends the hold early, so two codes move in one update.
     - high
     - The holds live in ``fmp_vref_hold`` on the free-running clock. A hold
       starts when the code file takes the step. After the landing it ends
       only at the last beat of a stream that took the lane after the
       landing. It also ends at a clamp, a stale, guard or cancel drop, a
       training or APB write of code 5 in the current set point, every
       change of the current set point and every rise of ``CTRL.VREF_EN``.
       Clears and restarts meant for the tracker are held until its clock
       has run.
     - ``vref_hold_served``, ``vref_hold_clamp``, ``vref_hold_stale``,
       ``vref_hold_train_drop``, ``vref_hold_train_write`` (a listed known
       failure, see below), ``vref_hold_apb_write``, ``vref_hold_fsp``,
       ``vref_hold_reenable``, one cover point each, the one-code-per-update
       invariant, unit tests ``vref_hold`` and ``vref_tracker``
   * - L2
     - Three measurements do not fit a ctrlupd window that fits two, so the
       third takes a second window per due point, which spends the margin
       of the idle target. Restarting the oscillator interval at ``MIN`` on
       every change between a nominal and a low-voltage bank adds six
       windows per change.
     - medium
     - Each tracker keeps its own due flag, and a window starts the
       measurements of a due point only when the sum of their needs fits
       its remaining budget, in ctrlupd, measurement phyupd and phymstr
       windows alike, and otherwise none of them. The oscillator tracker
       keeps one interval exponent per bank. A measurement steps the
       exponent of its own bank, and the exponent in use is that of the
       current set point's bank, so a return to a bank resumes its back-off.
     - ``vref_idle_ctrlupd_two``, ``vref_idle``, unit test
       ``arbiter_point``, proof ``fmp_meas_sched``; ``lv_idle_bank_switch``
       (idle target with a change between the banks every 100,000 cycles),
       ``lv_freq_banks`` (each bank's exponent against the reference), unit
       test ``osc_tracker``
   * - L3
     - Marking a set point low-voltage, or committing a new ``OSC_SCALE``
       for a bank in use, makes the next read-back of an unchanged count
       larger, and the filter walks the write DQ byte delay with no drift.
     - medium
     - The flags (``OSC_LV``) and both banks are shadowed, and the commit
       also waits for an idle oscillator pipeline. A commit that changes a
       set point's flag, or the ``OSC_SCALE`` of a bank that a set point
       uses, discards the open run and invalidates the filter state and
       references of every set point concerned, so their next clean count
       reloads them and sends no step. The set points concerned are held
       on the free-running side until the tracker's clock runs.
     - ``lv_commit_no_drift``, ``lv_scale_commit``, ``lv_reset_mid_meas``,
       unit tests ``osc_tracker`` and ``csr``
   * - L4
     - Firmware rewrites a whole BYTE word to change code 7 and erases an
       oscillator step on code 4 and a VREF step on code 5 that landed
       between its read and its write. A VREF step stalled in the queue
       lands after a firmware write of code 5 and moves the new value.
     - medium
     - APB code writes carry a per-code mask (``IND_MASK``), and a write
       cancels the queued deltas to the codes it overwrites, VREF steps
       included, and reports them as dropped. The training guard drops the
       steps of every tracker to the words a program restores.
     - ``vref_hold_apb_write``, ``vref_hold_train_drop``,
       ``rev_mask_osc``, ``rev_mask_queued``, unit test ``code_file``
   * - L5
     - Under a common ramp every lane steps together and is held. The
       following measurements sum to zero and count as quiet, so the
       interval doubles while the drift is fastest.
     - medium
     - ``HIGH_MARK`` and ``QUIET`` count only lanes not on hold, and a
       measurement with fewer than half its lanes free leaves the exponent
       and the quiet count unchanged.
     - ``vref_accuracy`` (a ramp of every lane's vertical center),
       unit test ``vref_tracker``

The training-write exit of L1 is not reached at the ports. From
``TRAIN_CTRL.START`` the training guard drops every VREF step to the lanes of
a read DQ 2D program, and a step that landed before ``START`` is sent by the
code batch that comes before the program in its window. The exit stays in
the hold unit as a safety case and is checked by its unit test, and
``vref_hold_train_write`` remains in the suite as a known failure.

Review after the low-voltage set points
---------------------------------------

A review of the RTL, the top-level VREF tests, the constraints and the
known-issues list after read VREF tracking and the low-voltage set points,
with a clean run of the test command, found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - C7
     - The test command took 291 CPU-minutes, so on a two-core machine it
       would run for about two and a half hours, past the two hours allowed
       to a landing. Every run was simulated twice, once in ``make test`` and
       again with coverage.
     - high
     - Coverage is measured from a list of runs chosen to make and hit every
       point that all the runs make and hit, and every run still passes in
       ``make test``. Simulator builds use one thread, each run is held to
       one CPU, the longest runs start first, planted faults compile once
       and stop at their first failing run, and the proofs run side by side.
     - ``.ci/run`` on a clean clone: 137 CPU-minutes and 40 min wall on six
       cores, 70 min 56 s wall with ``JOBS=2`` on two cores (README, section
       Release)
   * - C8
     - An acknowledged ctrlupd window that waits behind a batch still
       settling from a residency, and is then cut by a frequency change, is
       released without its close pulse. A window acknowledged in the wait
       phase that then falls by itself, and an initialization window that a
       set-point switch reopens while a measurement drains, miss it too.
     - medium
     - The arbiter remembers an acknowledge seen in the wait phase and
       closes the window when it is cut or falls, and a reopened
       initialization window gets its own close. One close per acknowledged
       window is a property of the arbiter's proof and of its bound checker.
     - ``arbiter_claims`` seeds 97, 110 and 116, ``upd_ack_drop``, arbiter
       proof (PDR, unbounded)
   * - C9
     - A commit that discards the oscillator run reaches the oscillator need
       two cycles late, and the due-point sum two cycles later again, so a
       window can be sized on the old run's need and spent with no
       oscillator measurement.
     - low
     - The tracker shows a fresh run's need from the first cycle of any
       discard. The scheduler holds back a point that holds the oscillator
       in the cycle of a rise of its need and the next, until the sum holds
       the new need.
     - unit tests ``osc_tracker`` and ``arbiter_point``, scheduler proof
       (BMC to depth 20)
   * - C10
     - The interval exponent in use follows a change of the current set
       point between the banks one cycle late.
     - low
     - The exponent in use is selected by the flag of the current set point
       itself, from both banks' clamped exponents.
     - unit test ``osc_tracker``, ``lv_idle_bank_switch``
   * - C11
     - No top-level test covers a commit requested while an oscillator delta
       is unanswered, a whole-word write to a low-voltage set point that is
       not current, or a commit that invalidates the current set point while
       it holds limit marks.
     - low
     - Three top-level tests, checked against the reference model on both
       builds.
     - ``lv_commit_delta_open``, ``lv_write_reload_other``,
       ``lv_commit_clears_marks``
   * - C12
     - The README ran past 400 lines, and most known issues were paragraphs.
     - low
     - The README keeps the diagram, features, builds, documents, test
       command, release and measured results. The known issues are a list of
       their own, one line and a reason each.
     - the known-issues list

Review of the remaining later-work plan
---------------------------------------

Three reviewers worked cases through the plan of command/address drift
tracking, per-bit write-side tracking, DRAM write VREF tracking and the
link-ECC retraining trigger, one in ordinary operation, one at limits, errors
and mode changes, and one against the budgets. The rows below are those of
the features built so far. Each fix is in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - L6
     - Firmware writes a CA word and the controller enters self-refresh. A
       CA unit is never served in a residency, but its age runs, so a long
       residency ends in a latency error.
     - high
     - A dirty CA unit raises the code-batch phyupd at once, and a low-power
       request is refused while a CA unit is dirty or a write that makes one
       dirty is queued.
     - ``ca_dirty_selfrefresh``, unit tests ``code_file_ca`` and
       ``arbiter_*``
   * - L12
     - A CA retrain that reaches both edges of a drifted eye costs more than
       a phymstr window of 1,024 cycles, so the fit fails every time and no
       CA code ever moves.
     - high
     - Retrains sweep ``CA_TRACK.SPAN`` around the codes in use in steps of
       ``CA_TRACK.STEP``, both CS codes in one beat. The cost is a formula of
       the specification, a commit checks the largest retrain against
       ``T_PHYMSTR_WINDOW`` (default now 2,048), and a retrain's phymstr is
       raised only while every pending unit's age is below ``AGE_HARD`` less
       ``T_PHYMSTR_RESP`` and the handshake.
     - ``ca_default_sizes``, ``ca_nofit``, ``ca_upd_latency``, unit test
       ``retrain``, arbiter proof
   * - L13
     - A CA eye further than the span from the codes in use fails every
       retrain, which is retried after every backoff without end, each time
       with a phymstr window.
     - medium
     - Every failed, aborted or unfitting retrain counts a strike, and at
       ``RETRAIN.STRIKES`` the channel is disarmed with
       ``ERR_STATUS.RETRAIN`` until firmware re-arms it.
     - ``ca_strikes``, unit test ``retrain``
   * - L16
     - A low-voltage commit invalidates the oscillator filter, and a CA
       reference retaken at the present delay forgets the drift so far, so
       the bus can drift nearly twice ``CA_TRACK.DRIFT`` before a retrain.
     - medium
     - A filter reload keeps the drift measured so far, and a channel with no
       reference after reset is due as soon as tracking is on.
     - ``ca_scale_commit``, unit test ``retrain``
   * - L17
     - The oldest-age selection over 20 units needs five compare levels,
       which do not fit two stages at 360 MHz.
     - low
     - The 16-lane tree keeps its two stages, and the CA units have
       registered threshold flags of their own that join at the flag stage.
     - ``make synth``, ``make pnr``
