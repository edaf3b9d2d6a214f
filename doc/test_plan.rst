Formia-PHY test plan
====================

The block is verified at the top level against the interface specification.
The testbench (``tb_top``) holds the DFI controller model, the PHY and DRAM
model, an APB driver, the scoreboard and the transaction-level reference
models of the update path, the read-center vote and the oscillator filter.
Every test is self-checking, has a cycle watchdog, runs with assertions on
and starts the design from random register state. A test is selected with
``+TEST=<name>`` and ends with ``TEST PASSED`` or ``TEST FAILED``. Measured
targets are printed as ``RESULT <name> <value>`` lines.

The invariants are checked in every test by bound checkers: no code bus beat
outside an owned window, one interface owner at a time, withdrawal within the
response time, window length per type, every change served or escalated
within ``AGE_MAX``, and idle outputs with ``pready`` low in reset.

The model and the arithmetic of the oscillator filter are also checked
outside the simulator: ``python3 dv/python/test_filter_ref.py`` runs the
filter reference model in the simulator over the committed vectors in
``dv/tests/cases`` and compares it with a floating-point model within the
bound the specification states.

Status "exists" means the test is in the suite. Whether it passes on the
current RTL is recorded in the known-issues list, not here.

Measurement path
----------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``meas_smoke``
     - One read-center measurement in a phyupd window with the eye centered:
       the sequence on every channel and rank, read returns accepted, no
       code change, no error.
     - measurement path
     - exists
   * - ``meas_tracking_accuracy``
     - Eye ramping at 2^-15 taps per cycle with Gaussian edge noise: the RD
       code at the PHY is within two taps of the true center in at least 99%
       of samples (``RESULT tracking_accuracy``). Every delta is compared with
       the read-center reference model.
     - R9, accuracy target
     - exists
   * - ``meas_idle_noise``
     - Noise and no drift: after the interval has backed off, windows per
       65,536 cycles (``RESULT idle_windows_per_65536``) are at most one.
     - R7, R9, idle target
     - exists
   * - ``meas_saturation``
     - Drift beyond the code range: the code stops at 255, ``SAT_LANE`` bit,
       ``ERR_STATUS.SATURATION`` and ``irq`` set, no wrap.
     - drift beyond range
     - exists
   * - ``meas_rd_drop``
     - The DRAM drops a read return: ``ERR_STATUS.RD_RETURN``, no code moves
       on that measurement, later measurements resume.
     - R10
     - exists
   * - ``meas_rd_delay``
     - A return delayed past the tolerance: the tag fails, the late data is
       dropped, no code moves.
     - R10
     - exists
   * - ``meas_rd_duplicate``
     - A duplicated return: stray data dropped, ``ERR_STATUS.RD_RETURN``,
       no code moves on the measurement.
     - R10
     - exists
   * - ``meas_r10``
     - Drops and duplicates at random during tracking with a skewed eye: every
       code change agrees with the reference model fed only the clean
       measurements.
     - R10
     - exists
   * - ``meas_seq_overrun``
     - A sequence longer than its declared length: ``ERR_STATUS.SEQ_OVERRUN``,
       no command after the declared length, no code change.
     - sequence overrun
     - exists
   * - ``meas_table_lock``
     - Command table and pattern writes refused with PSLVERR while
       ``RDC_EN`` is set, contents unchanged, accepted again after it clears.
       Reads are accepted.
     - PSLVERR rules
     - exists
   * - ``meas_r8``
     - Random controller delays, tracking on and lanes held near
       ``AGE_HARD``: worst latency below ``AGE_MAX`` and every phyupd window
       within its type's limit (``RESULT worst_latency``,
       ``RESULT max_window_type<N>``).
     - R8, latency target
     - exists
   * - ``meas_r12``
     - A fast ramp on every lane so that trackers produce deltas in every
       window: every code-batch window at most 64 cycles
       (``RESULT max_code_window``).
     - R12, window target
     - exists
   * - ``meas_one_tap``
     - A bit one tap off with a slow code-batch path: no second step on the
       bit before its first step has been sent on the code bus.
     - case 6, R1
     - exists
   * - ``meas_init_commit``
     - A commit requested during initialization completes before
       ``INIT_DONE``.
     - commit rule
     - exists
   * - ``meas_init_race``
     - ``INIT_DONE`` set right after the last code write: no code bus beat
       after ``dfi_init_complete`` rises.
     - code changes only in windows
     - exists
   * - ``meas_rdc_interval``
     - After every measurement ``STATUS.RDC_INTERVAL`` equals the reference
       model's exponent, through back-off without drift and halving on a
       ramp.
     - R9
     - exists
   * - ``meas_lp_age_hold``
     - Low-power residency while a measurement is due: the measurement age
       holds, no ``LATENCY`` error, a measurement only after its interval.
     - case 3, R5
     - not built yet (low-power controller)
   * - ``meas_lp_gating``
     - Low-power entry with a measurement in flight: its delta is taken once,
       the clock enable falls only after, enables low in 95% of residency.
     - case 2, clock-gating target
     - not built yet (low-power controller)
   * - ``meas_osc_drift``
     - Different oscillator drift on each channel: deltas to BYTE code 4 per
       channel and rank as the filter reference model predicts.
     - R13
     - not built yet (oscillator tracker)
   * - ``meas_osc_lp_starve``
     - Low-power entry in every oscillator run: measurements still complete.
     - R11
     - not built yet (oscillator tracker)
   * - ``meas_osc_reload``
     - A write DQ byte delay write by APB or training: filter state reloaded
       from the next clean measurement with no delta.
     - case 5
     - not built yet (oscillator tracker)
   * - ``meas_freq_mid``
     - A frequency change one cycle after an oscillator read-back and in the
       middle of a read-center measurement: stale deltas dropped, votes
       discarded.
     - R4, frequency change mid-measurement
     - not built yet (frequency controller)

Update path and handshakes
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``upd_latency``
     - Random code writes with random legal controller delays: every change
       served before ``AGE_MAX``, worst latency reported.
     - latency target
     - exists
   * - ``r12_window_length``
     - Every lane dirty: the code-batch window serving all lanes holds the
       interface at most 64 cycles.
     - R12, window target
     - exists
   * - ``upd_no_ack``
     - A controller that never acknowledges: withdrawal in cycle
       tphyupd_resp + 1, retry gap, escalation to phymstr, no hang.
     - phyupd rules
     - exists
   * - ``r1_write_during_stream``
     - APB code writes in every cycle of an apply stream reach the PHY in a
       later window.
     - R1
     - exists
   * - ``r4_write_other_fsp``
     - APB writes to every non-current set point go to both copies and never
       dirty a lane.
     - R4
     - exists
   * - ``upd_commit_safe_point``
     - Shadowed registers take effect only at the commit point.
     - commit rule
     - exists
   * - ``case1_short_window``
     - A window closing with lanes unsent: they return to dirty with their
       original age, and a change landing after the stream read a lane gets a
       fresh age.
     - case 1
     - exists
   * - ``upd_reset_mid_traffic``
     - Reset in mid-traffic and an access in the first cycle after reset.
     - reset
     - exists
   * - ``upd_ctrl_protocol``
     - Collisions: ctrlupd in the cycle phyupd_req rises, low power while
       phyupd is outstanding, acknowledges with no request.
     - collision table
     - exists
   * - ``upd_ack_stuck``
     - A controller that keeps its phyupd acknowledge high after a window:
       ``PROTOCOL`` once the wait reaches tphyupd_resp, owner back to NONE,
       no request raised over the stuck acknowledge while a lane is due, and
       the lane served once the acknowledge falls.
     - phyupd rules, collision table
     - exists
   * - ``upd_lp_drain``
     - Reads in flight at lp_ctrl entry (no code change before the drain
       time), and a long lp_data-only residency (served before AGE_MAX).
     - R2
     - not built yet (low-power controller)
   * - ``upd_freq_order``
     - dfi_init_start falling before, during and after the stream: full
       target code set at the PHY and DFI order of the handshake.
     - R3, R12
     - not built yet (frequency controller)
   * - ``upd_freq_refuse``
     - Unmapped dfi_frequency and an invalid target record: init_complete
       held high through tinit_start, codes and set point unchanged. Training
       switch before INIT_DONE to an invalid set point.
     - case 4
     - not built yet (frequency controller, training)
   * - ``upd_lp_selfrefresh``
     - Long self-refresh residency: no latency error, no interrupt, no
       phymstr.
     - R5
     - not built yet (low-power controller)
   * - ``upd_lp_pending``
     - Low-power entry requested while an update is pending.
     - collision table
     - not built yet (low-power controller)
   * - ``upd_pslverr``
     - Every PSLVERR case of the register section, and no state change.
     - PSLVERR rules
     - not built yet

Training
--------

The training tests run against the training eyes of the PHY and DRAM model:
a read gate region of BYTE code 2 and a write leveling region of BYTE code 3
per lane, and per bit a read eye whose sides shrink with the distance of the
lane's read VREF (BYTE code 5) from the bit's best VREF and a write eye that
does the same against the DRAM VREF in the model's mode register 14. Written
data is stored per bit as the WR codes and the DRAM VREF allow and read back
through the read path. The training reference (``dv/ref/fmp_ref_train.sv``)
predicts from these regions and the sweep grid every bit's edges and center,
the chosen VREF, the failed lanes, the results-store words, the words at the
PHY and in both copies after the restore, and ``TRAIN_ERR``. A monitor
records the point that the PHY holds at the start of every training
sequence and compares the whole order of points with the grid. Unless a row
says otherwise, each program test runs on both builds, before ``INIT_DONE``
and in a phymstr window, with step 1 and no edge noise, where the results
must equal the reference exactly.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``train_model_ref``
     - The model's pass and fail at every point of every program equals the
       reference's rule, with no program in the block.
     - testbench
     - exists
   * - ``train_wrlvl``, ``train_rgate``, ``train_read_2d``,
       ``train_write_2d``, ``train_deskew``
     - Edges and centers of every bit (lane for programs 0 and 1), the
       chosen VREF, results store, both copies, the PHY's codes and the DRAM
       VREF after the restore, the order of sweep points and VREF writes,
       the number of beats in the window, the run no longer than its cost,
       no dirty lane afterwards. Also with step 2 to 5, a lane subset, a
       disabled channel, and edge noise of 0.25 taps (edges within one tap).
     - Training sequencer
     - exists
   * - ``train_closed_eye``
     - One bit with no passing point: its lane's ``TRAIN_ERR`` bit,
       ``ERR_STATUS.TRAIN`` and ``irq``, saved words at the PHY and in both
       copies for that lane, the other lanes trained (programs 2 and 3).
     - R6
     - exists
   * - ``train_abort_readfail``
     - A read return lost in the middle of a sweep: abort, saved words
       restored before the window closes, DRAM VREF restored (program 3),
       every taking lane failed, zero edges in the results store.
     - R6, R10
     - exists
   * - ``train_abort_freq``
     - ``dfi_init_start`` in the middle of a sweep in a phymstr window: no
       sweep code at the PHY when the window closes, then the target set
       point's record at the PHY, the old set point's copies hold the saved
       words, ``ERR_STATUS.LP_PROTOCOL`` and ``TRAIN``.
     - R6
     - exists
   * - ``train_abort_reset``
     - Reset in the middle of a sweep: no beat, command or phymstr request
       afterwards, ``START``, ``TRAIN_BUSY`` and ``TRAIN_ERR`` clear, and after
       firmware brings the block up again the PHY holds its words only.
     - R6, reset
     - exists
   * - ``train_fsp_switch_init``
     - ``FSP_SWITCH`` to a set point without RD codes before ``INIT_DONE``,
       read 2D fills them, ``STATUS.FSP_VALID`` sets, and a frequency change
       to that set point after ``INIT_DONE`` loads the trained record.
     - C4
     - exists
   * - ``train_retrain_phymstr``
     - Retraining in a phymstr window while the read-center and oscillator
       trackers run: results as the reference, tracking continues, no error.
     - phymstr windows
     - exists
   * - ``train_no_fit``
     - ``T_PHYMSTR_WINDOW`` equal to the program's cost: not started,
       ``TRAIN_ERR``, ``ERR_STATUS.TRAIN``, no beat, no training command,
       results store unchanged. Then with room, the program runs.
     - window budget
     - exists
   * - ``train_refused``
     - ``PROGRAM`` 5 to 7 and zero-length slots refused with no phymstr
       request, ``LANES`` with no taking lane ends with no error, ``START``
       while running ignored, command table and pattern writes refused while
       ``STATUS.TRAIN_BUSY`` is high.
     - PSLVERR rules
     - exists
   * - ``train_seq`` (unit)
     - The same rules at the sequencer's ports with models of the injector,
       the code file and the window: random eyes per bit, lane sets, ranges,
       steps and slot lengths, and aborts by a failed sequence, a frequency
       change, reset and a lost window at random points. One run raises
       ``dfi_init_start`` while slot 8 plays or early in the sweep.
     - Training sequencer
     - exists
