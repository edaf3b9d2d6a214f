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
   * - ``upd_train_restore``
     - Retraining with a lane that has no passing point and with an abort
       mid-sweep: PHY codes and DRAM VREF restored.
     - R6
     - not built yet (training)
   * - ``upd_lp_pending``
     - Low-power entry requested while an update is pending.
     - collision table
     - not built yet (low-power controller)
   * - ``upd_pslverr``
     - Every PSLVERR case of the register section, and no state change.
     - PSLVERR rules
     - not built yet
