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

Each run of ``make test`` compiles the testbench for itself and draws the
random start state from its own seed. The simulator keeps no compiled model
of a design that starts from random two-state values, and its batch mode
refuses such a start, so the compile cannot be shared by the runs of a build
without giving up the random start.

The invariants are checked in every test by bound checkers: no code bus beat
outside an owned window, one interface owner at a time, withdrawal within the
response time, window length per type, every change served or escalated
within ``AGE_MAX``, and idle outputs with ``pready`` low in reset. The
controller-initiated handshakes add theirs: ctrlupd acknowledged only in
cycles 1 to ``T_CTRLUPD.MIN`` and released by ``T_CTRLUPD.MAX``, low-power
acknowledges within ``T_LP.RESP`` that stay high with their request and fall
within the wakeup time of the code sampled as they rose, no acknowledge
against a PHY request or another owner, no command injected in a residency,
and ``dfi_init_complete`` falling only on ``dfi_init_start`` and rising only
after it, within ``T_INIT.COMPLETE``.

A reset of one cycle clears the registers at the single edge that samples it
low, and that edge and the next still sample values from before the clear.
Checks that look back or span cycles therefore start only from the second
edge after a reset, on each checker's own clock. The port checker restarts
its counters for the two edges in which the block has not yet taken a port
reset.

The model and the arithmetic of the oscillator filter are also checked
outside the simulator: ``python3 dv/python/test_filter_ref.py`` runs the
filter reference model in the simulator over the committed vectors in
``dv/tests/cases`` and compares it with a floating-point model within the
bound the specification states, and its state, steps and interval exponents
with an integer model of the specification, for both filter banks.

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
   * - ``meas_rd_late_stray``
     - Both trackers at one interval and a read latency of 64 cycles, with a
       ramp and an eye off center: the last read-center capture of a window
       returns 20 to 60 cycles late, after its tag has failed and while the
       oscillator reads that follow are queued. ``ERR_STATUS.RD_RETURN`` is
       set for the tag and cleared before the late return arrives, which
       must set it no more. Exactly that read-center measurement is
       discarded, and every delta, step and oscillator count of the later
       measurements follows the references (the drop window of the
       interface specification, section Read return).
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
       ramp of 2^-13 taps per cycle, on which some measurements find fewer
       than half of their bits free.
     - R9
     - exists
   * - ``meas_rdc_common_ramp``
     - A noise-free eye with one center for every bit, an edge-monitor offset
       of 15 taps, ``MEAS_AGE_HARD`` 16 and ``AGE_HARD`` 7,000, on a ramp of
       2^-14 taps per cycle. Every bit then steps in the same measurement and
       stays on hold for up to six measurements. After every measurement
       ``STATUS.RDC_INTERVAL`` equals the reference model's exponent, and it
       never grows in a measurement with every bit on hold. The run fails
       unless every step is common to all bits, at least four common steps
       occur, and some run of held measurements is longer than
       ``RDC_VOTE.QUIET``. Every accuracy sample, taken as in
       ``meas_tracking_accuracy``, is within two taps
       (``RESULT common_ramp_accuracy``). The eye is noise-free because with
       the specified edge noise the bits never all step at once.
     - Read-center tracker, interval
     - exists
   * - ``meas_rdc_fsp_freq``
     - No edge noise and the eye late by five taps at one set point and six
       at another, so that every clean measurement adds 8 votes per bit, with
       ``RDC_VOTE.THRESHOLD`` 20. Two measurements at the first set point,
       then a frequency change: no step after the first and second
       measurements at the new set point (pending RD words read back), every
       bit steps once after the third, and the read-center reference clears
       its votes at the change.
     - Read-center tracker, votes per set point
     - exists
   * - ``meas_rdc_fsp_switch``
     - As ``meas_rdc_fsp_freq``, with tracking on during initialization and
       ``FSP_SWITCH`` in place of the frequency change. The measurements of
       initialization are told apart by their read count.
     - Read-center tracker, votes per set point
     - exists
   * - ``rev_rdc_boot_fsp``
     - As ``meas_rdc_fsp_switch``, with ``CTRL.BOOT_FSP`` written to another
       set point and back between two measurements of initialization, while
       the tracker waits for its next due point. No read is seen between the
       writes. The read-center reference clears its votes at each write, so
       no bit steps after the first and second measurements (pending RD words
       read back) and every bit steps once after the third. Votes kept across
       the writes would step at the first.
     - Read-center tracker, votes per set point
     - exists
   * - ``rev_mask_queued``
     - Every bit at its eye center without noise but one random RD bit five
       taps late, so that the first measurement steps that bit alone, and
       ``RDC_INTERVAL`` fixed at 2^11. Every lane is made dirty by a WR write
       with an empty mask before that measurement, whose phyupd window carries
       no code. A ctrlupd is requested as the window closes, and the code is
       written to 120 by ``IND_MASK``, with other values in the other codes,
       so that the write enters the queue at the first beat of the lane before
       the last. The test fails unless the ctrlupd is acknowledged, the bit's
       RD beat in that stream still carries 128 and the write entered the
       queue before the last beat, so the step was held in the queue and is
       cancelled. The read-center reference ends the bit's hold at the write.
       After the stream a ctrlupd sends 120 to the PHY, the next measurement
       steps the bit from 120, and the PHY and the pending copy then hold 121,
       with every beat agreeing with the update and read-center references
       and no ``ERR_STATUS`` bit set. A step that landed on the written code
       would show 121 before that measurement. The specification does not
       bound when a delta enters the queue after its window, so the test
       relies on the step being queued before the write enters, 11 cycles
       after the close in the small build and 53 in the large one.
     - Update path, masked code writes
     - exists
   * - ``meas_worst_clear``
     - ``WORST_LATENCY.CLEAR`` written at every offset from 2 to 25 cycles
       after the acknowledge of a ctrlupd that serves two or four lanes of
       distinct ages: after the window the register holds the largest latency
       of the lanes whose last beat came two cycles before the write
       completed or later, or zero, as the update reference computes it.
       Every offset from three cycles before to three after a last beat is
       reached.
     - Ages and latency, worst-latency clear
     - exists
   * - ``meas_lp_writes``
     - An lp_data residency and an lp_ctrl residency of 12,000 cycles each,
       with APB code writes to random words every 20 to 200 cycles and in
       bursts: every write reaches the PHY with its value in a later batch of
       the same residency, within the landing time plus two streams of every
       lane from the write or from the end of the drain time, checked write
       by write while the residency lasts
       (``RESULT lp_write_to_beat_cycles``).
     - Low power, batches in a residency
     - exists

Oscillator tracker
------------------

The oscillator tests check every delta against the oscillator reference model
(``dv/ref/fmp_ref_osc.sv``), which pairs each OSC_READ that the DRAM model
decoded with the run it reads, discards runs and measurements by the rules of
the specification, and feeds its predicted deltas to the update-path
scoreboard. It takes back the part of a step that the update path would clamp
or drop, and keeps the limit mark of every lane from those responses, so a
step toward a mark is held back and never predicted. The DRAM model's counts
come from a true delay per channel and rank, with an optional ramp, Gaussian
count noise and count faults. The reference computes each measurement with the
filter bank of its set point and keeps one interval exponent per bank, so with
every ``OSC_LV`` flag clear it behaves as a single-bank tracker.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``osc_smoke``
     - Constant count: the first clean measurement of each channel and rank
       loads the filter with no delta, no delta follows, and
       ``STATUS.OSC_INTERVAL`` climbs as the reference predicts.
     - oscillator tracker
     - exists
   * - ``osc_predict``
     - Random delays, ramps that turn around, count noise and random filter
       settings: every write DQ byte delta and every interval exponent as the
       reference predicts.
     - oscillator arithmetic
     - exists
   * - ``osc_ramp``
     - A ramp of about 2^-16 taps per cycle on every channel and rank: the
       change of the write DQ byte code at the PHY follows the change of the
       true delay within ``HYSTERESIS`` plus one tap
       (``RESULT osc_ramp_worst_error_taps``).
     - tracking
     - exists
   * - ``osc_noise_backoff``
     - Count noise and no drift: the interval backs off to
       ``OSC_INTERVAL.MAX`` and stays there (``RESULT osc_backoff_cycles``).
     - interval rule
     - exists
   * - ``osc_idle_windows``
     - Both trackers on, noise and no drift: at most one window per 65,536
       cycles once both intervals have backed off
       (``RESULT osc_idle_windows_per_65536``).
     - R7, idle target
     - exists
   * - ``osc_r13_per_channel``
     - A different drift on each channel and rank, some rising, some falling,
       some flat: each gets its own deltas of the right sign. The set-point
       part is in ``osc_freq_mid_run``.
     - R13
     - exists
   * - ``osc_r11_lp_starve``
     - A low-power entry after every window that leaves a run in flight: the
       interrupted runs give no delta, the next measurement starts, waits and
       reads back in one window, and every channel and rank keeps using
       counts.
     - R11
     - exists
   * - ``osc_case5_reload``
     - A retrained write DQ byte delay (APB BYTE write to the current and to
       another set point, and a WR write) together with a step of the true
       delay: the filter reloads and no delta follows. The training part
       waits for the training sequencer.
     - C5
     - exists
   * - ``osc_train_reload``
     - Retraining in phymstr windows with the oscillator tracker on, after a
       drift has moved the write DQ byte codes, and a step of the true delay
       at each window: per-bit deskew (RD only) reloads nothing and the step
       is tracked; write leveling on a lane subset (BYTE) and write DQ 2D
       (WR) reload exactly the channels and ranks of their taking lanes from
       the next measurement with no delta. The write DQ byte code at the PHY
       after the restore equals its value before the program, and the codes
       of both copies and the PHY follow the update reference, which takes
       the restore's words as delivered, to the end.
     - C5, Training sequencer
     - exists
   * - ``osc_freq_mid_run``
     - Frequency changes between OSC_START and OSC_READ, alternating between
       two set points: the runs are discarded, no delta comes from them, the
       next runs complete in one window, and each set point keeps its own
       filter state.
     - frequency change mid-run, R13
     - exists
   * - ``osc_start_budget``
     - ``OSC_RUN`` of 400 cycles in a measurement window of 512: a start and
       read-back of both ranks fits and measurements complete.
     - start and read-back budget
     - exists
   * - ``osc_need_fit``, ``osc_need_fit_phyupd``
     - Sequences that take about their declared lengths and only ctrlupd
       windows, or only measurement phyupd windows: ``T_CTRLUPD.MAX`` or
       ``T_PHYUPD_TYPE`` of the measurement type is raised one cycle per
       window from two below the need. No window below the need is acknowledged, the first
       acknowledged one plays every sequence of the need and uses every
       count, the refused requests leave the measurement due in the same
       interval, and the window beyond the need is the same with a run open
       and with none (``RESULT osc_need_ctrlupd_overhead``,
       ``RESULT osc_need_phyupd_overhead``). The interface specification
       does not give the cycle in which the need is compared with the
       remaining budget, so the size of that overhead is printed and not
       checked.
     - Oscillator tracker, need
     - exists
   * - ``osc_stale_step``
     - One lane booted without a BYTE word: the steps of its channel and rank
       reach the other lane, while its own are dropped as stale with
       ``ERR_STATUS.DELTA_STALE`` and no beat, and the reference takes them
       back.
     - stale delta
     - exists
   * - ``osc_freq_after_read``
     - A frequency change requested in the cycle after a measurement
       handshake whose read-back predicts steps: no
       ``ERR_STATUS.DELTA_STALE``, the steps land in the old set point and
       its stream carries them when it is current again.
     - frequency change after a read-back
     - exists
   * - ``osc_lost_count``
     - A lost and a late count return: ``ERR_STATUS.RD_RETURN``, no delta
       from that measurement, later measurements recover.
     - R10
     - exists
   * - ``osc_saturation``
     - Channel 0 rank 0 starts at 250 and its delay drifts up from 40 taps
       at 2^-12 taps per cycle, and the last channel and rank (large build)
       starts at 5 and its delay drifts down from 100 taps. BYTE code 4
       clamps and never wraps. Once the reference marks every drifting lane
       and its clamped step has been sent, ``SAT_LANE`` bit 22,
       ``ERR_STATUS.SATURATION`` and ``irq`` must be set, and the flags are
       then cleared. For the next 30,000 cycles the
       drift pushes on, and every 500 cycles ``LANE_STATE.DIRTY`` of the
       marked lanes and ``ERR_STATUS.SATURATION`` must read 0. At the end
       of that stretch no beat must have reached a marked lane, no window
       that carries codes must have been requested, ``SAT_LANE`` must read
       0, ``irq`` must be low, the codes must hold 255 and 0 and the
       reference must have held back a step of every marked lane. A
       frequency change then moves to a second set point holding the same
       codes and, after two counts per channel and rank, back again. That
       clears the marks, so every marked lane must be sent exactly one more
       step, which sets ``SAT_LANE`` and ``ERR_STATUS.SATURATION`` again and
       marks the lane, and the checks above then hold for 10,000 cycles.
       Lane 0 is then written six taps back from 255 with a whole BYTE word.
       The reload clears the marks of its channel and rank, so both of its
       lanes must step up and clamp exactly once more, and the checks hold
       again for 10,000 cycles. The drift then turns for 200,000 cycles,
       after which every marked lane must have left its limit and its mark.
       Every delta and beat is checked against the oscillator and update
       references throughout.
     - drift beyond range, limit marks, set-point change, reload
     - exists
   * - ``rev_osc_clamp_high``, ``rev_osc_clamp_low``
     - Every write DQ byte code starts at 250 (or 5), and the delay of every
       channel and rank ramps at about 2^-14 taps per cycle towards the limit,
       with no count noise, ``COEF`` 0x8000, ``HYSTERESIS`` 2, a fixed
       interval of 2^11 cycles and ``AGE_HARD`` 300. The last step of two
       taps is clamped after one. Once every lane is marked on the side of
       its limit and has been sent, the flags are checked and cleared as in
       ``osc_saturation``, and the same checks hold for 60,000 cycles while
       the drift pushes on. The ramps then turn for 280,000 cycles. Every
       delta is checked against the oscillator reference, which sets ``A``
       from the applied step and sends no step toward a mark, and after the
       turn every code stays within ``HYSTERESIS`` plus one tap of the true
       change since its filter loaded, clamped to the code range
       (``RESULT rev_osc_turn_error_taps_255``, ``_0``). ``SAT_LANE`` is not
       set again. No code jumps by more than 100 between two cycles.
     - drift beyond range, applied step, limit marks
     - exists
   * - ``rev_mask_osc``
     - ``IND_MASK`` reads 0x1FF after reset. With the oscillator tracker
       stepping the write DQ byte codes on a ramp, a random lane's BYTE word
       is written six times, each time after a window, with ``IND_MASK``
       selecting code 6 alone and random values in the other codes. Code 6
       reads back as written, code 4 keeps its value and steps, and every
       beat and both copies agree with the update reference, which takes only
       code 6 from the write. Because an oscillator delta not yet landed may
       enter the queue after the write, the reference also accepts the
       written word without that step in between. A WR write with an empty mask changes no code
       and its lane is sent. A write of codes 0, 2, 5 and 7 to another set
       point leaves the other codes in both copies.
     - Update path, masked code writes
     - exists
   * - ``osc_zero_count``
     - A zero count on one channel and rank, then on all: those runs are
       discarded with no error, the others are used.
     - zero count
     - exists

Low-voltage set point
---------------------

The low-voltage tests run the oscillator block of the oscillator tests with a
second set point that holds the same codes and is reached by frequency
changes (``FREQ_MAP`` entries 5 and 6 map to set points 0 and 1). The
oscillator reference latches the bank of a measurement when its window opens
and shows the exponent of the current set point's bank as the one in use. At
a commit it reloads every set point whose flag changed or whose bank (by the
new flags) received a new ``OSC_SCALE``, and it discards the open runs when
any set point is reloaded. The reference takes the commit once ``COMMIT``
reads 0, which orders it exactly against the windows because a commit never
falls inside a window.

The DRAM model counts each run with the set point that was current at its
start. Per set point it adds a delay, scales the ramp of every channel and
rank and scales the count gain. A low-voltage set point of these tests has a
true delay 16 taps longer than the nominal one and counts 0.75 times as fast,
so ``OSC_SCALE_LV`` is 0x01800000 against ``OSC_SCALE`` 0x02000000 with
``OSC_RUN`` 64. With those knobs at their defaults every set point counts as
before, which leaves the other tests unchanged. The tests are listed in
``dv/tests/lv_tests.txt`` and run on both builds, except ``lv_upper_fsp``,
which needs four set points.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``lv_filter_banks``
     - Part of ``make test-python``. Besides the single-bank sequences, the
       vectors hold six pairs of bank settings in which two set points are
       measured in turn, in runs of 1 to 12 counts with their own count
       shapes. The flags put the two set points in different banks, or both
       in the low-voltage bank, and also use set points 2 and 3. Eight more
       sequences commit a new ``COEF`` twice without a reload, in either
       bank. The filter reference's delay, state, reference, step and both
       exponents must equal the integer model, and the state of each set
       point must stay within ``(1 + a) / a`` of the floating-point filter of
       its own bank, with ``a`` the smallest coefficient since the load.
       The oscillator reference also runs six scenarios with both banks,
       set-point changes and commits of flags and scales, compared exactly
       with the Python model of the specification.
     - filter banks, interval per bank, invalidation at a commit
     - exists
   * - ``lv_freq_banks``
     - Set point 0 is nominal (``COEF`` 0x4000) and set point 1 low-voltage
       (``COEF`` 0x6000), both with ``HYSTERESIS`` 2 and an interval from
       2^11 to 2^13. Every delay ramps at 2^-16 taps per cycle in the nominal
       set point and three times as fast in the low-voltage one. Six
       frequency changes alternate between the two every 60,000 cycles, each
       with the runs of the last measurement open, either at the close of
       its window or 100 cycles later, and each must interrupt the runs. From
       30,000 cycles after a change until the next one, the write DQ byte
       code of every lane at the PHY is sampled every 61 cycles against the
       change of its own set point's delay since that filter loaded, and
       must be within ``HYSTERESIS`` plus one tap
       (``RESULT lv_freq_banks_worst_error_taps_nominal``,
       ``_low_voltage``). ``STATUS.OSC_INTERVAL`` is compared with the
       reference after every window. The low-voltage code must move at least
       twice as far as the nominal one.
     - bank choice, drift per set point, frequency change in a run,
       interval per bank
     - exists
   * - ``lv_commit_no_drift``
     - Constant delay, no count noise, interval from 2^11 to 2^12. Five
       commits, each 200 cycles after a measurement with its runs open: a
       new ``OSC_SCALE`` with every set point nominal, the flag of the
       current set point, a new ``OSC_SCALE_LV``, a new ``OSC_SCALE`` with
       the current set point low-voltage, and new ``COEF``, ``HYSTERESIS``
       and ``RATE_MARK`` in both banks. A commit that reloads any set point
       must be followed by a measurement that starts fresh runs, and it must
       reload every channel and rank of the current set point exactly when
       that set point is concerned. After the filter settings alone the open
       runs must be read back and nothing reloaded. ``STATUS.OSC_INTERVAL``
       must show the exponent of the current set point's bank right after
       each commit, which for the flag is the low-voltage exponent at
       ``MIN`` while the nominal one has backed off. A sixth commit, of a new ``OSC_SCALE_LV``, is written
       during a low-power residency. ``COMMIT`` must read 1 until the
       residency has ended, and the reload must still reach the tracker. No
       write DQ byte code may move and no step may be predicted.
     - invalidation at a commit, safe point, bank change held for a gated
       clock
     - exists
   * - ``lv_idle_bank_switch``
     - As ``osc_idle_windows``, with set point 1 low-voltage and a frequency
       change between the two set points every 100,000 cycles, outside
       windows. Once the read-center interval and the exponents of both
       oscillator banks are at 2^17, the windows of 8 x 65,536 cycles at the
       ports are counted against ``WIN_COUNT`` and must be at most one per
       65,536 cycles (``RESULT lv_idle_bank_switch_windows_per_65536``), with
       at least five changes in that span. ``STATUS.OSC_INTERVAL`` is
       compared with the reference after every window.
     - idle target with set-point changes between banks
     - exists
   * - ``lv_reset_mid_meas``
     - Set point 0 is low-voltage. Twice, a reset of 4 and then 5 cycles cuts
       a measurement window up to 20 cycles after its first OSC_READ. The
       first access in the cycle after the reset must read ``OSC_LV`` at its
       reset value, and ``OSC_SCALE_LV``, ``OSC_FILTER_LV``,
       ``OSC_RATE_LV``, ``STATUS.OSC_INTERVAL`` and ``CTRL.OSC_EN`` must then
       read theirs. After the resets the same settings are programmed again
       with a ramp of 2^-13 taps per cycle: every channel and rank loads
       once, and the steps follow the reference.
     - reset in a measurement, access after reset
     - exists
   * - ``lv_upper_fsp``
     - Large build. Set points 2 and 3 are low-voltage (``COEF`` 0x6000,
       ``HYSTERESIS`` 3) and set points 0 and 1 nominal (``COEF`` 0x4000,
       ``HYSTERESIS`` 2), with an interval from 2^11 to 2^13. ``FREQ_MAP``
       entries 8 to 11 map to set points 0 to 3. Every delay ramps at 2^-16
       taps per cycle times 1, 2, 3 and 4 in set points 0 to 3, and set point
       3 is 8 taps longer than set point 2. The set points are visited for
       80,000 cycles each in the order 0, 2, 3, 1, 0, 3, 2, 1, so changes
       stay within a bank and cross it both ways. Each change comes with the
       runs of the last measurement open, at the close of its window or 100
       cycles later, and must interrupt them. From 40,000 cycles into each
       stay the write DQ byte code of every lane is sampled every 61 cycles
       against the change of its own set point's delay since that filter
       loaded, and must be within the bank's ``HYSTERESIS`` plus one tap
       (``RESULT lv_upper_fsp_worst_error_taps_fsp0`` to ``_fsp3``). Every
       delta goes to the update-path scoreboard, the code of every lane must
       have moved at least two taps in every set point, and
       ``STATUS.OSC_INTERVAL`` is compared with the reference after every
       window. At the end the BYTE pending copies of the set points that are
       not current are read back against the scoreboard.
     - bank choice of set points 2 and 3, drift per set point, changes
       within and between banks
     - exists
   * - ``lv_scale_commit``
     - Constant delays with no count noise, set point 1 low-voltage
       (``COEF`` 0x8000, nominal 0x6000) and an interval from 2^11 to 2^12.
       After each commit or frequency change below, the true delay of every
       channel and rank jumps by 12 or 24 taps. The first clean count of the
       current set point on every channel and rank must then either reload
       the filter with no delta or send a delta, as the reference predicts
       and the test expects. The steps must reach the PHY, and no code may
       move on a reload. A change to set point 1 loads it and a change back
       to set point 0 sends a delta. A new ``OSC_SCALE_LV`` committed with
       set point 0 current discards the open runs and leaves set point 0
       stepping, and set point 1 reloads when it is next current. Its
       following step must use the new ``K``. A new ``OSC_SCALE`` committed
       from set point 1 is checked the same way. New ``COEF``,
       ``HYSTERESIS`` and ``RATE_MARK`` of the other bank, committed from
       each set point in turn, must keep the open runs and reload neither
       set point. ``CTRL.OSC_EN`` is then cleared and set again with both
       exponents above ``MIN``. ``STATUS.OSC_INTERVAL`` must read ``MIN`` in
       both set points, and both reload. Last, the flag of set point 1 is
       cleared from set point 0, which must step on while set point 1
       reloads when it is next current. The small build also sets the flags
       of set points 2 and 3 and then commits a new ``OSC_SCALE_LV`` with
       only those flagged. Neither commit may reload a set point or discard
       a run. ``STATUS.OSC_INTERVAL`` is compared with the reference after
       every window and every change.
     - invalidation per bank at a commit, filter settings alone, tracking
       enabled again, flags of absent set points
     - exists
   * - ``lv_commit_delta_open``
     - Constant delays with no count noise and a fixed interval of 2^11.
       Before each of three commits the true delay of every channel and rank
       jumps by 24 taps, so that the next measurement steps every lane, and
       ``COMMIT`` is written while the deltas of that measurement are on
       their way: in the window after the last read-back or, in the large
       build, once the first step has made its lane dirty while the walk
       still visits the other pairs. ``COMMIT`` and ``LANE_STATE`` are then
       read in turn. ``COMMIT`` must read 1 while a stepped lane is still
       clean, and may read 0 only after the window has closed and every
       stepped lane is dirty. The pending copy must then hold each step
       exactly once. The first commit carries new ``COEF``, ``HYSTERESIS``
       and ``RATE_MARK`` in both banks: the open runs must be kept and the
       next count must step every pair with the new ``COEF``. The second
       sets the flag of the current set point. The third commits a new
       ``OSC_SCALE_LV`` of the bank now in use, and a ctrlupd is requested
       once the first step has landed (22 cycles after the close in the small
       build), so that the later deltas meet its code stream. ``COMMIT`` must
       then read 0 only after that window, which must have sent beats. After
       either reloading commit the next count must reload every channel and
       rank with no delta, and for three more counts no code may move and no
       step may be predicted. ``STATUS.OSC_INTERVAL`` is compared with the
       reference after every commit.
     - commit with oscillator deltas unanswered, safe point
     - exists
   * - ``lv_write_reload_other``
     - Set point 1 low-voltage, ``COEF`` 0x4000 in both banks, constant
       delays, an interval from 2^11 to 2^12 and ``IND_MASK`` written to
       0x1FF. Both set points are loaded and stepped first. With set point 0
       current, a whole BYTE word of one lane of set point 1 (channel 3
       rank 0 in the large build) is written with its write DQ byte code
       moved by 5, and the true delays jump by 16 taps. The first clean count
       of set point 0 must reload that channel and rank, because the write
       invalidates it in every set point, and step every other pair. After a
       change to set point 1 and another jump, the first count there must
       reload that channel and rank with no delta and no code move, where
       its old filter state would have stepped, and must step every other
       pair from its kept state. The same sequence is then run with a whole
       WR word of lane 0. The codes at the PHY must follow the update
       reference, including the written code streamed at the change, and the
       pending copies of the set point that is not current are read back at
       the end. In the small build the written pair is the only one, so both
       set points reload and nothing steps at those counts.
     - whole-word write to a low-voltage set point that is not current
     - exists
   * - ``lv_commit_clears_marks``
     - The codes and drifts of ``osc_saturation``, in one set point with an
       interval from 2^11 to 2^12. Once every drifting lane is marked, the
       flags are checked and cleared and the drift pushes on for 10,000
       cycles with no step. The flag of the current set point is then
       committed, and later a new ``OSC_SCALE_LV`` of the bank it now uses.
       After each commit the first clean count must reload every marked pair
       and leave no mark in the reference. Every marked lane must then be
       sent exactly one more step toward its limit, which is applied as zero,
       sets ``SAT_LANE`` and ``ERR_STATUS.SATURATION`` and marks the lane
       again, and the checks of ``osc_saturation`` hold for 10,000 cycles.
       The drift then turns, and within 200,000 cycles every marked lane must
       have left its limit and its mark with no further clamp, while
       ``SAT_LANE`` reads 0.
     - limit marks cleared by a commit
     - exists

Read VREF tracker
-----------------

The read VREF tests check the tracker against the read VREF reference model
(``dv/ref/fmp_ref_vref.sv``), which is fed from the ports alone. A monitor
pushes a read tag for every injected read, mode-register read and oscillator
read with the ``m_cmd_vertical`` flag of its cycle, matches ``s_rd_valid``
to the tags by ``READ_TIMING`` as the interface specification, section Read
return, orders them, and fails the tags of a channel on a stray or missing
return, with the drop window that follows. The accepted vertical returns cast
the votes, the window that carried the measurement ends it (initialization
ends it by its read count), and the steps of a clean measurement go to the
update-path scoreboard as BYTE deltas of code 5. The monitor takes the
registers from the APB writes it sees, the shadowed ones at the commit, and
an APB code write of code 5 from ``IND_ADDR``, ``IND_DATA`` and
``IND_MASK``. The reference keeps the hold of every lane and ends it for the
exits of the specification: the BYTE beat that carries the step, a clamp at
0 or 255, a stale or guarded drop, a write of code 5 by training or APB, a
change of the current set point and a rise of ``CTRL.VREF_EN``. A BYTE beat
with the old code shows a stream that read the lane before its step landed,
which leaves the hold in place. The reference also checks every test of
other lists that loads the read VREF firmware of the testbench.

Every test runs the read VREF tracker alone, with its sequence (slot 9, two
vertical pattern captures per rank) on every channel and rank, ``VREF_INTERVAL``
fixed at 2^11 and ages high enough that a stepped lane waits for the ctrlupd a
test requests. The PHY model's vertical eye has no noise and a height of twice
the monitor offset (BYTE code 7, 12 codes) plus five, so that a lane three or
more codes below its eye center gains 72 votes in a measurement (nine bits,
four beats, two captures) and steps at once with ``THRESHOLD`` 32, and a lane
within two codes gains none. ``VREF_STATUS`` is read at quiet points and
``HOLD`` and ``INTERVAL`` must equal the reference. At the end ``SAT_LANE``
(bit 23) and ``ERR_STATUS.SATURATION`` must equal the clamps the reference
predicted, ``ERR_STATUS.RD_RETURN`` must be set exactly when the monitor failed
a tag, and the PHY model and both code copies must hold the update reference's
words.

The invariant of ``fmp_tb_invariants`` checks in every test that code 5 of a
lane moves by at most one code between two BYTE beats of the lane, or by the
number of steps the reference predicted in between where a hold ended without
a stream. The code an APB write of code 5 brings is accepted, training beats
are skipped and a change of the set point lets the next beat take any code.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``vref_hold_served``
     - One random lane four codes below its eye steps once, casts no vote
       and steps no more in two measurements on hold, and its step does not
       reach the PHY before a window. A ctrlupd sends it and ends the hold,
       and the next measurement steps the lane again. Then every lane is made
       dirty and a ctrlupd is requested as each measurement window closes, up
       to eight rounds, until a stream reads the stepped lane before its step
       lands. ``HOLD`` must stay set after that stream and clear after the
       next (``RESULT vref_early_stream_rounds``).
     - hold exit served
     - exists
   * - ``vref_hold_clamp``
     - A lane at 254 below an eye at 280 steps to 255, is sent, and its next
       step is clamped: the hold ends with no stream, ``SAT_LANE`` bit 23
       and ``ERR_STATUS.SATURATION`` are set, and the code stays at 255
       through further clamped steps.
     - hold exit clamp
     - exists
   * - ``vref_hold_stale``
     - Tracking in initialization. After a measurement that steps a lane,
       ``CTRL.BOOT_FSP`` moves the current set point to a copy of the words,
       0 cycles after the monitor ends the measurement in the first round and
       one more in each next round, up to 47, and back again 400 cycles
       later. The monitor ends a measurement at its last return, a few cycles
       before the tracker does, so a round may end in one of three ways. A
       change before the tracker's end discards the measurement and leaves
       both copies as they were, a step taken later is dropped with
       ``ERR_STATUS.DELTA_STALE``, and a step that landed first shows in the
       old set point's pending copy. The new set point's copy never moves,
       and ``HOLD`` must be clear 400 cycles after each change. The test
       fails unless a round drops the step as stale
       (``RESULT vref_stale_delay``). The streams of initialization during
       the rounds are not checked, and every BYTE word is written again
       before the update reference checks beats again.
     - hold exit stale
     - exists
   * - ``vref_hold_train_drop``
     - Read DQ 2D retraining (program 2, every lane) started inside a VREF
       measurement window that steps one lane, so that the step reaches a
       guarded word. The step is dropped and the hold ends before the
       program's window, the program's results are as the training reference
       predicts, and code 5 is then the trained VREF. This is also the case
       of read DQ 2D retraining while the tracker runs.
     - hold exit training drop
     - exists
   * - ``vref_hold_train_write``
     - Program 2 on one lane in initialization, started 0 to 31 cycles after
       a measurement that steps the lane, with tracking switched off 200
       cycles later. ``VREF_STATUS.HOLD`` is read without pause while the program
       runs, and the lane's BYTE beats are watched. A round ends the hold by
       a stream (a beat with the stepped code came first), by the training
       guard (the hold fell with no such beat) or by the restore's write (the
       hold outlived the restore beat). The test fails unless a round reaches
       the last case (``RESULT vref_train_write_delay``).
     - hold exit training write
     - exists
   * - ``vref_hold_apb_write``
     - On a lane on hold, an ``IND_MASK`` write of code 7 alone leaves the
       hold and the step in place, and a masked write of code 5 to 120 ends
       the hold and clears the lane's votes. The next measurement steps the
       lane from 120, and the PHY then holds 121.
     - hold exit APB write
     - exists
   * - ``vref_hold_fsp``
     - ``THRESHOLD`` 100, so a lane needs two measurements to step. One lane
       is on hold and another has voted once when a frequency change moves to
       a set point with the same words. The hold ends, no lane steps at the
       first measurement after the change and both step at the second, with
       the pending copy read back after each.
     - hold exit set-point change, votes per set point
     - exists
   * - ``vref_hold_reenable``
     - ``CTRL.VREF_EN`` cleared and set while a step waits for its stream:
       the hold ends, ``INTERVAL`` restarts at ``MIN``, and the lane may step
       again before the first step is sent, which the invariant allows by the
       reference's count.
     - hold exit enable
     - exists
   * - ``vref_saturate``
     - ``VREF_INTERVAL`` at 2^9, ``MEAS_AGE_HARD`` 16 and ``AGE_HARD`` 300,
       so that every due point measures and every step is sent soon. Every
       eye drifts up at 2^-10 codes per cycle from 250, then, after a write of
       code 5 to 5, down from 5. At each limit ``SAT_LANE`` bit 23
       and ``ERR_STATUS.SATURATION`` are set and no code wraps. The drift
       then turns, and over 40,000 cycles every code at the PHY stays within
       four codes of its eye center (``RESULT vref_saturate_follow_255``,
       ``RESULT vref_saturate_follow_0``).
     - drift beyond range
     - exists
   * - ``vref_freq_mid_meas``
     - A frequency change a few cycles into a VREF measurement window, twice:
       the measurement is discarded and steps nothing, and the next clean one
       steps the lane.
     - measurement discard
     - exists
   * - ``vref_lp_pending``
     - A low-power request as each of three measurement windows that step a
       lane closes (lp_data with and without lp_ctrl): the step is taken
       once, lands and is sent in the residency, whose stream ends the hold.
       ``VREF_CG_LOW`` counts (``RESULT vref_cg_low_cycles``).
     - low power, drain before gating
     - exists
   * - ``vref_stray_return``
     - A duplicated vertical return, twice: ``ERR_STATUS.RD_RETURN``, the
       measurement discarded, no code moves, the next measurement steps.
     - read return
     - exists
   * - ``vref_missing_return``
     - As ``vref_stray_return`` with a dropped vertical return.
     - read return
     - exists
   * - ``vref_reset_mid_meas``
     - Reset while the VREF sequence plays, twice, and an APB read of
       ``VREF_STATUS`` in the first cycle after reset: the registers read
       their reset values, and tracking set up again steps as the reference
       predicts.
     - reset
     - exists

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
   * - ``upd_latency_stress``
     - Random code writes, some during windows, with phyupd acknowledged
       late in its legal range and ctrlupd and low power only every 4,000 to
       12,000 cycles, so that most lanes wait for ``AGE_HARD``: every change
       served before ``AGE_MAX`` with no ``LATENCY`` error, worst latency
       reported (``RESULT worst_update_latency``) and required to exceed half
       of ``AGE_MAX``.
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
   * - ``upd_pslverr``
     - Every PSLVERR case of the register section, each with zero read data:
       reads of the low 4 KB, writes to every unmapped word, misaligned and
       above-the-map writes to every register, read-only registers,
       ``SAT_LANE`` of absent lanes, every refused ``IND_CTRL`` and
       ``FSP_SWITCH`` case, and table writes with either tracker on. Every
       register is read back unchanged, ``IND_ADDR`` and ``IND_DATA`` keep
       their values, aliased table, code and results entries are compared
       on both sides of the refusal, and the code store is checked against
       the update reference at the end. Refused transfers are mixed with
       code writes and register traffic, some of them during code-bus
       streams, and one is made in the first cycle after each of four
       resets.
     - PSLVERR rules
     - exists

Controller-facing handshakes
----------------------------

These tests run with a reference of the controller-initiated handshakes
beside the update-path reference. For every ctrlupd and low-power request it
decides from the ports and the dirty lanes whether the block must, may or
must not acknowledge, and it follows every frequency change through its
close, deferral or refusal and the stream of the target set point. The
update-path reference checks residency beats against the data-path-idle rule
and the frequency-change stream against the target's pending copy. Every
test ends with every change delivered and ``ERR_STATUS`` compared with the
errors its traffic must and may set.

The ports give a lane's age only within the landing span of its changes and
the lag of the hard-age condition, taken as 8 cycles. An APB code write lands
within 20 cycles of its transfer, counted from the end of the stream that
holds the pending copy at that time. A tracker step has no such bound, so it
counts as landed only once every window that might have held it back has
ended. A low-power request whose cycle 1 finds the oldest lane past
``AGE_HARD`` by more than that must be refused, one that cannot meet
``AGE_HARD`` before its cycle ``T_LP.RESP`` must be acknowledged, and one in
between may go either way. A PHY request may rise over a high,
unacknowledged low-power request only while a lane can be at ``AGE_HARD``,
a measurement can be due (measurement phyupd) or a training start can wait
(phymstr).

The update reference takes a read-center delta as landed within 20 cycles of
the close of its window. ``rel_latency_random`` allows 64, because its
measurements step up to every lane at once and such deltas were seen to land
one every two cycles from about 13 cycles after the close. An oscillator
delta is allowed 1,024 cycles, because the tracker computes one channel and
rank after another once the window has closed. The specification bounds only
the landing of APB code writes.

Each change keeps the slack it was made with. A change held back by an open
window settles 20 cycles after that window closes, or at the end of its own
slack if that comes later. A delta predicted in the cycle its window closes
therefore gets the same bound whether or not the window monitor has already
seen the close.

The wait of a training start is counted at the ports as the interface
specification counts it (section Training sequencer), from the cycle after
the ``START`` write to the acknowledge of the phymstr window, which the fit
decision follows. Cycles from the first low-power acknowledge to the first
cycle with both acknowledges low are not counted, nor cycles with
``dfi_ctrlupd_ack`` high, and the count restarts from zero while
``dfi_init_start`` is high or ``dfi_init_complete`` is low. A ctrlupd claim
before its acknowledge is counted, so the count at the ports is never below
the block's own.
The bound is ``T_START_WAIT`` of the active copies, and no APB code write is
made during the wait.

The other two cases of the hard-age rule are followed in the same way. With
the trackers' interval exponents and ``MEAS_AGE_HARD`` given by the test, the
reference takes the pacing counter from the end of reset, within five
cycles, and counts the measurement age in every cycle that low power does
not own, from the first cycle a tracker can be due, and from the first it
must be due. A window that injects commands ends the measurement. The
ports give the age within four cycles of lag. A request decided at or past
``MEAS_AGE_HARD`` for certain, with the room rule and the retry gap of
phyupd met, must be refused, and the measurement phyupd must rise in the
cycle after its decision cycle. A request decided near that age may go
either way, but a refusal must come with the measurement phyupd in that
cycle, and a measurement phyupd must not rise before the age can have been
reached. A training start is taken as waiting from ``TRAIN_CTRL.START`` and
for certain 12,000 cycles later, until its phymstr window opens. Without
exponents from the test a measurement counts as possibly due whenever a
tracker is on.

The reference also follows the interface owner from the ports, with the first
and last owned cycle of every handshake as the interface specification gives
them (section Interface ownership). A ctrlupd request still high in the
16th cycle after its acknowledge fell ends its handshake in that cycle, sets
``CTRLUPD`` and counts as low until it falls, and a second acknowledge of it
is a mismatch. It does not know the owner after a stray PHY acknowledge
while the block may have PHY work, which can hide a hold, after an
acknowledge left high for
more than one cycle after its request, or when two handshakes claim one cycle,
as a deferred frequency change does, until the interface has been quiet for
two cycles. Every ``STATUS`` read completing in a low-power test is compared
with it. Each low-power request takes its decision cycle from it: cycle 1, or
cycle 2 for a request that rises in the last owned cycle of a PHY or ctrlupd
handshake. A request decided in or after cycle ``T_LP.RESP``, or against
another owner, a raised PHY request, a ctrlupd rising with it or a frequency
change, must not be acknowledged. Any other request must be acknowledged
exactly in the cycle after its decision cycle. The verdict stays open near
``AGE_HARD``, while a ctrlupd request is high (the block may be about to
acknowledge it), while the other low-power request is high and not
acknowledged, and while the other request's residency is being released. An
acknowledge of such a request must still rise in the cycle after its decision
cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``lp_ctrlupd_phyupd_collision``
     - ctrlupd rising with ``dfi_phyupd_req`` or ``dfi_phymstr_req``, or
       while the PHY request is raised: not acknowledged, the PHY request
       goes on and serves its lanes.
     - collision table
     - exists
   * - ``lp_entry_update_pending``
     - Low-power entry with dirty lanes and no PHY request: acknowledged
       within ``T_LP.RESP``, lanes applied once the data path is idle. Entry
       while a phyupd request is raised, or in the cycle it rises: not
       acknowledged.
     - collision table
     - exists
   * - ``lp_freq_mid_measurement``
     - ``dfi_init_start`` in a read-center measurement window:
       ``LP_PROTOCOL``, the window closes, the measurement is discarded and
       moves no code, the change is served in DFI order.
     - R4, collision table
     - exists
   * - ``lp_no_ack_age_max``
     - No phyupd or phymstr acknowledge, low-power requests only against
       PHY requests or shorter than the drain time: withdrawal,
       ``LATENCY``, phymstr escalation, no hang, service once answered.
     - latency rules
     - exists
   * - ``lp_r2_drain``
     - No beat before lp_ctrl has been acknowledged for ``T_LP.DRAIN``
       cycles or while controller reads are in flight; lp_data alone starts
       the stream at once; an lp_data residency of three times ``AGE_MAX``
       with changes in it keeps the latency below ``AGE_MAX``.
     - R2
     - exists
   * - ``lp_r3_freq_order``
     - ``dfi_init_start`` falling before, during and after the stream: the
       full target code set at the PHY, ``dfi_init_complete`` falling within
       ``T_INIT.START`` and rising within ``T_INIT.COMPLETE`` after the
       stream.
     - R3, R12
     - exists
   * - ``lp_r5_selfrefresh``
     - Residencies over a due point and after it: no measurement raised in
       a residency, the measurement age held, a measurement only once its
       interval has elapsed; a self-refresh residency of six intervals with
       no ``LATENCY``, interrupt or phymstr.
     - R5, case 3
     - exists
   * - ``lp_r7_idle_windows``
     - Idle block at the longest interval with random ctrlupd traffic: no
       acknowledge without work, at most one window per 65,536 cycles
       (``RESULT idle_windows_ctrlupd_per_65536``).
     - R7, idle target
     - exists
   * - ``lp_case1_unsent_lanes``
     - Residency released in the third lane: that lane finishes, no new one
       starts, the unsent lanes are dirty again and served later with their
       original age in ``WORST_LATENCY``. The same with ctrlupd windows too
       short for the batch.
     - case 1
     - exists
   * - ``lp_case2_delta_once``
     - Low-power entry right behind a measurement: every predicted step
       applied exactly once, the read-center clock enable low and staying
       low once it has fallen in the residency.
     - case 2
     - exists
   * - ``lp_case3_exit_pacing``
     - Code traffic and random residencies without ctrlupd: measurements
       neither starve nor exceed one per interval
       (``RESULT lp_exit_pacing_measurements``).
     - case 3
     - exists
   * - ``lp_case4_untrained_fsp``
     - Change to an unmapped value or an invalid record: refused,
       ``FREQ_UNMAPPED`` or ``FSP_INVALID``, no beat, set point kept.
       ``FSP_SWITCH`` before ``INIT_DONE`` to an invalid set point, ``GO``
       until done, refused with PSLVERR after ``INIT_DONE``.
     - case 4
     - exists
   * - ``lp_ctrlupd_work``
     - ctrlupd never acknowledged by an idle block, acknowledged within
       ``T_CTRLUPD.MIN`` with dirty lanes, released when the batch is sent;
       a due measurement is work and follows the batch.
     - ctrlupd rules
     - exists
   * - ``lp_ctrlupd_protocol``
     - Request dropped under the acknowledge (``CTRLUPD``, lane finished,
       lanes dirty again), requests shorter than ``T_CTRLUPD.MIN``, ctrlupd
       and low power rising together, ctrlupd in a residency and in a
       frequency change.
     - collision table
     - exists
   * - ``lp_handshake``
     - lp_ctrl, lp_data and both, with wakeup codes changed in residency;
       the second request of a residency; low power against a phyupd window,
       a ctrlupd window and a frequency change; ``dfi_init_start`` in a
       residency, a phyupd window and a ctrlupd window (``LP_PROTOCOL``).
     - low-power rules, collision table
     - exists
   * - ``lp_selfrefresh_gating``
     - Self-refresh residency with both trackers on: ``LP_CYCLES`` and the
       three ``*_CG_LOW`` counters against the testbench's own count of the
       clock enables, each enable low in at least 95% of the residency
       (``RESULT cg_low_<unit>_percent``).
     - clock-gating target
     - exists
   * - ``rev_test_enable``
     - Three self-refresh residencies of 6,000 cycles with both trackers on,
       ``test_enable`` low, high and low again, with 64 idle cycles before
       each. The test counts the edges of the three gated clocks inside the
       top, the only test that looks there. With ``test_enable`` high every
       gated clock has an edge in every idle and low-power cycle. With it low
       each clock runs in at most 5% of the residency and the idle
       sequencer's clock has no edge. The references check every port
       throughout, so the block behaves the same either way.
     - scan mode of the clock gates
     - exists
   * - ``lp_ctrlupd_drop_sweep``
     - ctrlupd request dropped under the acknowledge at every offset of a
       full batch window: lane in progress finished, acknowledge low within
       four cycles, ``ERR_STATUS.CTRLUPD``.
     - collision table, ctrlupd
     - exists
   * - ``lp_ctrlupd_blind_drop``
     - ctrlupd requests held 1 to 14 cycles without waiting for the
       acknowledge, some falling as it rises.
     - ctrlupd
     - exists
   * - ``lp_osc_disable_gating``
     - Clearing ``CTRL.OSC_EN``: the oscillator clock enable falls within 64
       cycles and stays low while the tracker is idle.
     - clock gating
     - exists
   * - ``ctrlupd`` (unit)
     - The ctrlupd engine alone with an arbiter model that can leave a claim
       waiting or give its grant edge to another owner, ``T_CTRLUPD.MIN``
       from 3 to 12 and ``MAX`` from 16: every cycle of each request checked
       against values computed from the round's stimulus. Acknowledge in the
       expected cycle with work (also with ``MIN`` of 3), none without work,
       after a PHY request or a lost claim; low after the release or at
       ``MAX``, within four cycles of a request dropped under it; requests
       kept 1 to 22 cycles after the acknowledge fell, with the error, the
       claim's end and the ignored request at the release bound; a request
       raised again under the acknowledge; a commit of a new ``MAX`` in the
       first three cycles of a request; room and remaining counts with their
       clamps, and a request held past 65,535 cycles.
     - ctrlupd
     - exists
   * - ``lp_latency_mixed``
     - Random legal ctrlupd, low-power and frequency-change traffic with
       random phyupd answers and code writes: worst latency below
       ``AGE_MAX`` (``RESULT worst_update_latency_mixed``). Two seeds per
       build.
     - latency target
     - exists
   * - ``lp_random_stress``
     - Every request kind at random, legal and not, resets in mid-traffic,
       every invariant throughout. Two seeds per build.
     - all handshakes
     - exists
   * - ``lp_short_residencies``
     - A legal controller that enters lp_ctrl residencies shorter than
       ``T_LP.DRAIN`` and lp_data residencies of one or two cycles back to
       back, each requested in the cycle after the last acknowledge fell,
       with WR-group writes and read-center steps keeping lanes dirty and
       ctrlupd only in some phases. Every acknowledge and refusal against the
       reference, the hard-age refusal and the phyupd over a held request
       seen, no ``LATENCY`` and worst latency below ``AGE_MAX``
       (``RESULT worst_update_latency_short_residencies``). Two seeds per
       build.
     - hard-age rule, latency target
     - exists
   * - ``lp_refuse_at_hard``
     - A lane held past ``AGE_HARD`` by an lp_ctrl residency shorter than
       its drain time, then the second request of that residency, and a
       first request in the retry gap of a withdrawn phyupd: neither is
       acknowledged, and the code-batch phyupd is raised and acknowledged
       while the refused request is high. A request is acknowledged again
       once every lane is served.
     - hard-age rule
     - exists
   * - ``own_status_cycles``
     - ``STATUS`` read back to back through at least eight handshakes of
       each kind, so that every cycle from three before to three after the
       last owned cycle is read at least once: a code-batch phyupd, a phymstr
       escalation, an acknowledged ctrlupd, a residency, and a measurement
       phyupd and a ctrlupd that each carry both trackers with read-center
       steps in flight. Each read is compared with the
       owner the reference follows. A
       low-power request rising in the cycle before the last owned cycle
       (refused), in it (acknowledged in cycle 3) and in the two cycles after
       it (acknowledged in cycle 2), and after a residency in the two cycles
       after its last owned cycle. The reads of a round start in a cycle the
       round sets, and the work of a window moves its last owned cycle
       against them, so up to eight more rounds of a kind are run while an
       offset is unread, each one that reached no new offset moving the start
       of the next by a cycle. The test fails if an offset is still unread.
     - Interface ownership, low-power decision cycle
     - exists
   * - ``lp_init_against_phy_request``
     - ``dfi_init_start`` rising under a code-batch phyupd that the
       controller model leaves unanswered, then under a phymstr escalation
       at ``AGE_MAX``. The request is withdrawn before its own timeout with
       no error, ``dfi_init_complete`` falls after the withdrawal and within
       ``T_INIT.START`` of it, and a second change back to the first set
       point puts the withdrawn lanes at the PHY. A lane written after the
       changes raises its phyupd no earlier than ``T_RETRY_GAP`` (2000) cycles
       after a phyupd withdrawal and within 16 cycles of the gap's end, and
       at ``AGE_HARD`` after a phymstr withdrawal, whose gap it ignores.
     - collision table, retry gap
     - exists
   * - ``lp_stale_ack``
     - The controller model holds ``dfi_phyupd_ack`` high after a
       code-batch window, past the wait of ``T_PHYUPD_RESP`` (24) cycles.
       An lp_ctrl request rising three cycles after the last cycle of that
       wait, with the acknowledge still high, is acknowledged in its cycle 2,
       and an lp_data request rising in the last cycle of the wait is
       acknowledged in its cycle 3. ``ERR_STATUS.PROTOCOL`` is set.
     - phyupd, low-power decision cycle
     - exists
   * - ``lp_hard_meas``
     - Both trackers on at a fixed interval of 2^11, ``MEAS_AGE_HARD`` 48, no
       lane dirty and a noise-free eye. The controller model enters lp_ctrl
       residencies shorter than ``T_LP.DRAIN`` back to back and holds a
       refused request through the PHY handshake it lets through. In each of
       three rounds a request is refused once the measurement age, counted
       outside low power, reaches ``MEAS_AGE_HARD``, the measurement phyupd
       rises over it in the next cycle and is served, and both trackers
       measure. Requests decided before the measurement can be due are
       acknowledged in their cycle 2.
     - hard-age rule, measurement age
     - exists
   * - ``lp_hard_train``
     - The same controller with ``TRAIN_CTRL.START`` (write leveling, step
       8) after ``INIT_DONE``: the training phymstr rises over a held,
       refused request and is answered while it is held, the program's
       points, results and restore match the training reference. The wait
       of the start, counted at the ports up to the phymstr acknowledge, is
       at most ``T_START_WAIT`` and ``ERR_STATUS.TRAIN_WAIT`` stays clear
       (``RESULT train_start_wait_counted_short_residencies``).
     - hard-age rule, phymstr under a refused request, start wait
     - exists
   * - ``rel_latency_random``
     - Random legal ctrlupd, low-power and frequency-change traffic in
       phases of 30,000 cycles, two of three with requests 3,000 to 9,000
       cycles apart and half with every phyupd acknowledged in its last
       legal cycle. Both trackers step on a drifting eye and oscillator
       delay that turn back halfway (the delay by 2^-13 taps per cycle, so
       that it stays above zero), write-group code writes come in some
       phases, and one write DQ 2D retrain (step 12, three VREF points) runs
       in a phymstr window after ``INIT_DONE``. No lane reaches
       ``AGE_MAX``: ``ERR_STATUS.LATENCY`` clear, the reference's latencies
       from landing below ``AGE_MAX``, ``WORST_LATENCY`` within two cycles
       of the reference's span, and the worst latency at least
       ``AGE_MAX - AGE_MAX / 10`` (3,687 cycles) so that the traffic is
       known to press (``RESULT worst_update_latency_random``). The retrain
       matches the training reference, and its start wait is checked as in
       ``lp_hard_train`` (``RESULT train_start_wait_counted_random``). Every
       delta, beat, handshake verdict and ``ERR_STATUS`` bit is checked by
       the update, read-center, oscillator and low-power references, and the
       read-center reference ends its holds on the RD beats that the update
       reference is given. Three seeds per build.
     - latency target, start wait
     - exists
   * - ``lp_stray_ack``
     - ``dfi_phyupd_ack``, then ``dfi_phymstr_ack``, raised with no request
       zero to three cycles before an lp_ctrl or lp_data request rises and
       held one to 40 cycles: the request is acknowledged in its cycle 2,
       ``STATUS.OWNER`` reads NONE meanwhile, ``ERR_STATUS.PROTOCOL`` is set.
     - collision table
     - exists
   * - ``lp_ctrlupd_release_bound``
     - ctrlupd request held 14 to 600 cycles after its acknowledge fell,
       ``STATUS`` read back to back. Up to 15 cycles: no error, last owned
       cycle the first with both low. From 16: last owned cycle the 16th, so
       ``STATUS.OWNER`` reads NONE from the 17th, ``irq`` of
       ``ERR_STATUS.CTRLUPD`` from the 18th, no second acknowledge, a
       low-power request rising in the 16th cycle acknowledged in its cycle
       3 and later ones in their cycle 2, and a code-batch phyupd at
       ``AGE_HARD`` raised and served while the request is still high.
     - ctrlupd, Interface ownership
     - exists
   * - ``lp_ctrlupd_min3``
     - ``T_CTRLUPD.MIN`` at its lower limit of 3: every request with dirty
       lanes acknowledged by its cycle 3 and served, an idle block's
       request not acknowledged.
     - ctrlupd
     - exists
   * - ``lp_init_complete_min``
     - ``T_INIT.COMPLETE`` and ``T_INIT.START`` at their lower limits, every
       lane dirty at the old set point, every group valid at the target, and
       a one-cycle ``dfi_init_start`` zero to three cycles after a
       measurement window in which both trackers stepped, so that their
       deltas are still computed or queued. In eight changes the rise of
       ``dfi_init_complete`` is checked against ``T_INIT.COMPLETE``
       (``RESULT init_complete_low_after_start_fell``) and the target's whole
       code set at the PHY against the reference.
     - Initialization and frequency change
     - exists
   * - ``lp_reset_mid_residency``
     - Reset in a residency stream and in a residency, then a DFI request
       and an APB access in the first cycle after reset.
     - reset
     - exists
   * - ``lp_reset_mid_freq``
     - Reset in a frequency-change stream and at ``dfi_init_start``, then a
       DFI request and an APB access in the first cycle after reset.
     - reset
     - exists

Code windows, ctrlupd work and raise limits
-------------------------------------------

These tests place requests, writes and commits at exact cycles against the
rules of the code-bus stream, the ctrlupd acknowledge and the raise limits.
They are listed in ``dv/tests/window_tests.txt``.

In the code-window tests every lane word and every CA word is dirty before a
code window opens. The lanes are written first, because they raise nothing
below ``AGE_HARD``. The first CA word raises a code-batch phyupd at once,
which the controller model lets lapse, so the other words land during its
response time and the retry gap. The window then opens on the next phyupd,
acknowledged in its cycle 2, or on a ctrlupd raised in the gap. A window that
opens before every word was written, or whose request follows the last write
by 20 cycles or less, fails the run.

The remaining budget of a phyupd window in cycle ``c`` is
``T_PHYUPD_TYPE[N] - (c - a)``, and that of a ctrlupd window is
``T_CTRLUPD.MAX`` minus the request's cycle number. From the budget at the
window's first beat, with one beat per cycle in stream order, the test
computes how many lanes and CA words the unit rule lets the window send. A
unit is started only with its beats plus eight cycles (the drain and the
release margin) left. The margin, and a separate one for the last unit of
the batch, are constants of the test. The CA
count is compared only when every lane fits, because the specification does
not say whether the stream passes over a lane that does not fit. Every unit
sent must also have had its budget in the cycle it started.

In the large build the first beat comes in cycle ``a + 5``, so the 48 lane
beats take cycles ``a + 5`` to ``a + 52`` and CA word ``k`` starts in cycle
``a + 53 + k`` with a budget of ``T - 53 - k``. The rule then allows
``min(max(T - 61, 0), 4)`` CA words, that is 1, 2, 3, 4 and 4 for
``T_PHYUPD_TYPE0`` from 62 to 66. At 64 it sends three, so one window serves
all 52 beats only when ``T_PHYUPD_TYPE0`` is at least 65 or the margin at most
seven, and the default of 67 also covers a first beat delayed by a landing.

The raise limits are checked from the active copies that the ports give. The
commit cycle is taken as the first cycle after a ``COMMIT`` write in which the
owner is NONE and no PHY request is raised, because no sequence, read tag,
stream or oscillator work is left over at a commit in these tests. A
``COMMIT`` read that returns 1 after that cycle fails the run. At every raise
of a measurement phyupd or of a retrain's phymstr, the oldest dirty unit's
age comes from the update and CA references, less 20 cycles for the landing
of its write and 8 for the lag of the raise condition, and a raise with that
age at or above the limit of the copies in use fails the run.

A monitor counts the code beats and injected commands of every acknowledged
ctrlupd window while its acknowledge is high. A window with neither is empty,
each run prints the count (``RESULT empty_ctrlupd_windows``), and any empty
window fails it. Where a request races an APB write, the delays of the APB
driver and the controller model are measured first, and the run fails unless
it reached every relative timing it names.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``window_phyupd_budget``
     - ``T_PHYUPD_TYPE`` of the code type swept around the boundary of the
       last CA words (60 to 68 in the large build, 16 to 23 in the small
       one), every word dirty before the request rises: the lanes and CA
       words of the first window against the unit rule.
     - Batches and the code bus stream
     - exists
   * - ``window_ctrlupd_budget``
     - The same with ``T_CTRLUPD.MAX``, at 128 first and then at eight values
       from four below the boundary of the last CA words to three above it,
       placed from the first beat of the window at 128. A request that is not
       acknowledged is reported, and at least seven of the nine must be.
     - ctrlupd, Batches and the code bus stream
     - exists
   * - ``window_ctrlupd_work`` (``+WORK=enable``)
     - The read-center tracker alone and due, ``MEAS_AGE_HARD`` at its
       maximum. The write that clears ``CTRL.RDC_EN`` starts its access
       phase from three cycles before to six cycles after the request rises.
       Every acknowledged window sends a beat or a command, and a write that
       waits completes no later than cycle ``T_CTRLUPD.MAX + 17`` of the
       request.
     - ctrlupd, Registers
     - exists
   * - ``window_ctrlupd_work`` (``+WORK=slot``)
     - The same race with a write that lengthens ``SLOT0`` by 20 cycles, and
       ``T_CTRLUPD.MAX`` the read-center need plus 12.
     - ctrlupd, Measurement path
     - exists
   * - ``window_ctrlupd_work`` (``+WORK=rollover``)
     - Read-center interval 2^8 and VREF interval 2^9, ``T_CTRLUPD.MAX``
       holding the read-center point but not both. The VREF tracker is
       enabled before a rollover of 2^9 and the request rises from 14 cycles
       before to 4 cycles after it.
     - ctrlupd, Measurement path
     - exists
   * - ``window_ctrlupd_work`` (``+WORK=osc_busy``)
     - Oscillator interval 2^9. The window that serves the point closes 0 to
       200 cycles before the rollover that makes it due again, while the
       tracker still computes, and the request rises two to six cycles after
       the rollover.
     - ctrlupd, Interface ownership
     - exists
   * - ``window_ctrlupd_work`` (``+WORK=vref_busy``)
     - The same with the VREF tracker and 0 to 23 cycles.
     - ctrlupd, Interface ownership
     - exists
   * - ``window_ctrlupd_work`` (``+WORK=scale``)
     - Oscillator interval 2^10 with a run open, ``T_CTRLUPD.MAX`` above the
       need with the run open and below the need without it. A ``COMMIT`` of
       a new ``OSC_SCALE.K`` completes from four cycles after to four cycles
       before the request rises.
     - ctrlupd, Oscillator tracker
     - exists
   * - ``window_meas_limit`` (``+LIMIT=type``, ``age_hard``, ``resp``)
     - ``PHYUPD_SEL.MEAS_TYPE`` 1 with ``T_PHYUPD_TYPE1`` 24 and ``RDC_READ``
       declared longer than any window, so measurement phyupds start nothing
       and are raised back to back. A lane is left dirty until its age lies
       between the old and the new limit, and ``T_PHYUPD_TYPE1`` 1,024,
       ``AGE_HARD`` 2,904 or ``T_PHYUPD_RESP`` 400 is committed 0 to 11 cycles
       after the fall of a request, twelve times, each followed by a commit
       of the old value.
     - phyupd, commit rule
     - exists
   * - ``window_retrain_limit``
     - CA tracking on and a retrain of channel 0 on ``RETRAIN_CTRL.REQ`` with a
       lane 3,268 cycles old when its phymstr would rise. ``T_PHYMSTR_RESP``
       1,000 is committed from two cycles after to ten cycles before the
       raise, whose delay after the request a first retrain measures.
     - Command/address drift tracking (Budgets), commit rule
     - exists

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
   * - ``train_noise_wrlvl``, ``train_noise_rgate``,
       ``train_noise_read_2d``, ``train_noise_write_2d``,
       ``train_noise_deskew``
     - Every program on both builds, before ``INIT_DONE`` or in a phymstr
       window, with edge noise of sigma 0.5 taps, and programs 2 and 3 on
       the large build also with 1.0. Each found edge within the bounds
       below of the reference's noise-free edge at the VREF that the block
       chose, each center equal to ``(left + right) >> 1`` of the found
       edges and within the center bound of the true center, the restored
       words at the PHY and in both copies, no lane failed and no
       ``ERR_STATUS`` bit. The chosen VREF is a sweep point whose smallest
       noise-free width is within ``2 * (inward + outward)`` of the best
       point's, the same for every lane of a rank in program 3 and equal
       to the DRAM VREF that the restore wrote. The largest inward error
       is reported (``RESULT train_noise_program<N>_edge_inward``).
     - Training sequencer, pass rule under noise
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
       ``dfi_init_start`` while slot 8 plays or early in the sweep. Half of
       the lost windows close just after the last restore beats, and for
       program 3 inside its restore VREF_WRITEs. Two runs (``+vref_lost``)
       lose the window of program 3 only, a third of them while slot 8
       plays. For program 3 the testbench marks a rank's DRAM VREF unknown
       unless a VREF_WRITE of that rank that no beat follows ended cleanly,
       and then expects results bits 16 and 17, ``TRAIN_ERR`` of the rank's
       taking lanes, and bits 7:0 equal to the value slot 8 returned for the
       rank, or zero. A VREF reported as known must equal the DRAM model's.
       The ``+vref_lost`` runs fail unless all three cases (lost before slot 8
       returned, lost after a sweep VREF_WRITE, restore not clean) occur.
     - Training sequencer, unknown DRAM VREF
     - exists
   * - ``rev_vref_lost_read``
     - Program 3 on every lane. The controller drops its phymstr acknowledge
       in the cycle after the first VREF_READ command, before its return. The
       program ends as an abort with ``ERR_STATUS.PROTOCOL`` and
       ``ERR_STATUS.TRAIN``, only that sequence is played, and the saved
       words reach the PHY and both copies in a later window. Every taking
       lane of every rank has its ``TRAIN_ERR`` bit and results bits 16 and
       17 set, zero edges and zero in bits 7:0. No DRAM VREF changes.
     - Training sequencer, unknown DRAM VREF
     - exists
   * - ``rev_vref_restore_cut``
     - Program 3 with open eyes. The controller drops its acknowledge in the
       cycle after the first restore VREF_WRITE command. The edges, centers
       and restored codes are as the reference predicts for a normal end,
       and every taking lane of every rank has its ``TRAIN_ERR`` bit and
       results bits 16 and 17 set, with the saved DRAM VREF in bits 7:0. Rank
       0 holds the chosen VREF, and rank 1 the last VREF of the sweep,
       because its restore VREF_WRITE is not played.
     - Training sequencer, unknown DRAM VREF
     - exists
   * - ``rev_train_guard``
     - Both trackers on, measuring every 2^11 cycles. After the code batch of
       a measurement window, one lane's read eye moves 20 taps later with one
       bit closed, its oscillator delay steps by six taps, and program 2 is
       started on every lane. The read-center and oscillator deltas of that
       window reach guarded words and are dropped in the references. The
       pending RD and BYTE words of the lane, read back while the program
       runs, are the saved words. The lane fails and the PHY holds the
       restored words when the window closes. The read-center tracker steps
       the lane again from its saved codes, and every later code follows the
       references. ``ERR_STATUS.DELTA_STALE`` stays clear. The oscillator filters reload because the program wrote
       the BYTE groups.
     - Training sequencer, guarded words
     - exists
   * - ``train_wait`` (unit)
     - ``fmp_train_wait`` alone, with random register values (one in 40
       runs up to 65,535), owners in runs of up to 40 cycles, starts held
       in a residency, refused starts and starts written while a program
       runs. The testbench counts the cycles the specification counts,
       computes ``T_START_WAIT`` from its formula, and raises ``train_go``
       at a drawn wait: at the bound, one past it, just under it, far under
       and far past it. A wait past the bound must give exactly one flag, no
       later than three cycles after the counted cycle that passed it, and
       any other run none. Some runs change two limits early in the wait,
       and frequency changes restart the count. The largest bound must fit
       the counter.
     - Start wait
     - exists

Edge noise in the training eyes. The PHY and DRAM model moves each edge of
a pass region by its own Gaussian draw of sigma ``s`` per sample: the read and
write eyes per bit and beat, the read gate and write leveling regions per lane
and beat. A region ``lo`` to ``hi`` then passes a sample at ``p`` near its
left edge with probability ``Phi((p - lo + 0.5) / s)``. A point passes only
when all ``n`` samples of its sequence pass (interface specification, section
Training sequencer), so it passes with ``Phi(d / s) ** n`` at a distance
``d`` inside the edge. Here ``n`` is four beats times the captures or writes
that decide the point: 8 for programs 2 and 4 (two captures of slot 5) and 4
for programs 0, 1 and 3 (one write of slots 3 and 6, one capture of slot 4).
Draws of edges more than ten taps from the swept point are neglected. With a
sweep step of one tap, the found left edge lies more than ``k`` taps inside
the true one only when every point from the edge to ``k`` taps in fails,
which has the probability ``prod(j = 0..k) (1 - Phi((j + 0.5) / s) ** n)``.
It lies more than ``k`` taps outside only when a point further out passes
every sample, with at most ``sum(j > k) (1 - Phi((j - 0.5) / s)) ** n``. The
inward and outward bounds are the smallest ``k`` that take these below
10^-9, computed in the testbench from ``s`` and ``n``. The right edge is
bounded in the same way, and the center ``(left + right) >> 1`` lies within
``(inward + outward + 1) / 2`` of the true center.

.. list-table::
   :header-rows: 1

   * - sigma
     - ``n``
     - inward
     - outward
     - center
   * - 0.5
     - 4
     - 3
     - 1
     - 2
   * - 0.5
     - 8
     - 3
     - 1
     - 2
   * - 1.0
     - 4
     - 4
     - 3
     - 4
   * - 1.0
     - 8
     - 4
     - 1
     - 3

Read VREF targets
-----------------

The PHY model gives every lane a vertical eye in VREF codes, next to the
horizontal eye of its bits. A read whose command came with
``m_cmd_vertical`` samples each bit at its RD code through the horizontal eye
as usual, and at three reference levels: the lane's BYTE code 5 for
``s_rd_center``, and code 5 minus and plus BYTE code 7 for ``s_rd_early`` and
``s_rd_late``. A sample is right when it lies inside the horizontal eye and
its level, plus Gaussian noise drawn for that sample alone, lies less than
half the eye height from the lane's true vertical center. Codes are taken as
the code bus delivered them. Vertical reads are logged apart from the other
reads, so they never reach the read-center reference. Any other read draws
exactly as before, so no earlier test changes its random sequence.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Model setting
     - Value
   * - eye height of lane ``l``
     - 48 + 2 ((5 l) mod 7) codes, 48 to 60
   * - true vertical center
     - code 64 at rest, an optional ramp common to every lane with a
       multiplier per lane
   * - noise on the sampled level
     - sigma 0.8 codes
   * - BYTE code 5 at boot
     - 64
   * - BYTE code 7 of lane ``l`` at boot
     - half the eye height less 2 codes (22 to 28)

The testbench firmware loads VREF_TRACK at command table entries 28 and 29:
two vertical pattern captures per rank, seven cycles apart as in RDC_READ,
with a declared length of 40 cycles. The boot codes of every lane carry codes
5 and 7, and the random latency test copies them to the other set points.
VREF tracking stays off in every test that does not load this firmware. Once
it is loaded, ``CTRL.VREF_EN`` follows ``CTRL.RDC_EN`` in every control word
the tests write. The small build's firmware sets ``VREF_INTERVAL.HIGH_MARK``
and ``VREF_VOTE.QUIET`` as the interface specification gives them (section
Read VREF tracker).

The plusarg ``+VREF_MARGIN=<n>`` sets BYTE code 7 at boot n codes inside half
the eye height instead of 2. A margin of 1 raises the probability that a
sample at the monitor offset is wrong at a centered eye from about 0.6% to
about 11%. ``ca_idle_all`` runs with it on the small build, where the noise of
the summed vote then reaches the mark of the interval rule.

With the noise above and the monitor offset 2 codes inside the half height,
the expected vote of a lane in one measurement (72 samples) pulls its VREF
toward the true center by about 2 at half a code off, 8 at one code and 36 at
two codes. A lane whose true center lies between two codes can therefore step
back and forth at idle. The idle tests use an eye centered on code 64, and
``vref_idle`` is also run with the centers between codes.

Every test runs all three trackers (read-center, oscillator and VREF), every
code beat is checked by the update scoreboard, and ``m_cmd_vertical`` must be
high only with ``m_cmd_valid`` and a read command. The target tests are listed
in ``dv/tests/vtarget_tests.txt`` and run on both builds.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``vref_accuracy``
     - The vertical center of every lane ramps at 2^-15 codes per cycle,
       every lane together, from rest positions up to 0.4 codes off code 64.
       BYTE code 5 at the PHY is sampled on every lane every 61 cycles for
       786,432 cycles and must be within two codes of the true center in at
       least 99% of samples (``RESULT vref_accuracy``). Fails also when no
       code 5 moved.
     - VREF accuracy target, interval under a common ramp
     - exists
   * - ``vref_idle``
     - Centered eye, no drift, level, edge and count noise: once the
       read-center, oscillator and VREF intervals are all at 2^17, the
       windows of 8 x 65,536 cycles at the ports are counted against
       ``WIN_COUNT`` and must be at most one per 65,536 cycles
       (``RESULT vref_idle_windows_per_65536``). A window that runs a
       measurement must also run every other tracker whose exponent in its
       reference, as the window opened, is at most that of a tracker it ran,
       because such a tracker was due at the same point. An interval may
       fall back from 2^17 in the span when a summed vote passes its high
       mark. The runs with ``+VREF_SPREAD`` put
       the true centers up to 0.4 codes off code 64, as in
       ``vref_accuracy``, so that some lanes step back and forth.
     - idle target with three trackers
     - exists
   * - ``vref_idle_ctrlupd_two``
     - As ``vref_idle`` with every interval fixed at 2^17 and random ctrlupd
       requests every 50 to 1,500 cycles. ``T_CTRLUPD.MAX`` is set halfway
       between the largest pair of measurement needs and the need of all
       three (declared lengths of both ranks, seven cycles of overhead per
       sequence, three per oscillator sequence), plus the eight cycles the
       acknowledge may take. The rate must be at most one per 65,536 cycles
       (``RESULT vref_idle_ctrlupd_two_windows_per_65536``), and no window
       may run part of a due point.
     - whole due point in ctrlupd windows
     - exists
   * - ``vref_cg_selfref``
     - A self-refresh residency of 60,000 cycles after a measurement of all
       three trackers: ``LP_CYCLES`` matches the low-power cycles at the
       ports, ``RDC_CG_LOW``, ``OSC_CG_LOW`` and ``SEQ_CG_LOW`` match the
       enables counted in the testbench, ``VREF_CG_LOW`` is at most
       ``LP_CYCLES``, and each is at least 95% of the residency
       (``RESULT vref_cg_low_<unit>_percent``).
     - clock-enable target
     - exists
   * - ``vref_window_len``
     - As ``meas_r12``, with the oscillator delay and the vertical centers
       ramping at 2^-13 per cycle beside the read eye and WR writes every 20
       to 200 cycles: at least one window serves every lane, some code 5
       moves, and no code-batch phyupd window holds the interface for more
       than 64 cycles (``RESULT vref_max_code_window``).
     - window-length target
     - exists
   * - ``vref_latency_random``
     - ``rel_latency_random`` with VREF tracking beside the other two
       trackers and the vertical centers ramping at 2^-15 codes per cycle:
       worst update latency below ``AGE_MAX`` and all the checks of that
       test (``RESULT vref_worst_update_latency_random``). Fails also when
       no vertical read or no code 5 step was seen.
     - latency target with three trackers
     - exists

Command/address drift tracking
------------------------------

The PHY model keeps one CA word per channel from the group-3 beats of the code
bus, which must name rank 0 and byte 0. The DRAM model gives every CA bit of a
rank an eye and every rank a CS eye. Their centers move by the change of the
true oscillator delay of the channel's rank 0 since the test anchored them, so
the temperature ramp that moves the oscillator count moves the command bus by
the same number of taps. Once a test has applied its CA words it turns on the
decode check. A command sent while any CA code, or the CS code of its rank,
lies outside its eye is then misdecoded and counted per channel. A misdecoded
read returns the inverse of the pattern, an oscillator read returns half the
count, a write counts as a write error, and any other command is lost. With
the check off (the default) the model behaves as before, so the other tests
are unchanged.

The testbench command encoding has three commands for command-bus training:
``CA_ENTER`` and ``CA_EXIT`` move a rank in and out of training mode, and
``CA_PATTERN`` captures a pattern. In training mode the capture is taken
without decoding. It returns on byte 0 center bit i of every beat the pattern
bit where CA bit i and the rank's CS sit inside their eyes at the codes in use,
and the inverse where they do not. The firmware of the tests loads the three
commands at command table entries 48, 50 and 52 under the rank select and
points slots 10, 11 and 12 at them (lengths 8, 24 and 8, or 40 each for the
default-size run). The pattern is pattern register 5.

The reference model (``fmp_ref_ca``) is written from the interface
specification. It keeps the CA words as update units (pending word per set
point, unserved writes with their ages, served beats) and computes program 5
for a channel from the eyes as they stood when its ``CA_ENTER`` reached the
port. Both sweeps, the pass rule per rank, the edges and centers, the restore
word, the results words (``CA_MODE_UNKNOWN`` in bit 18) and the cost formula
follow the specification. Its scheduler takes the filter events of the
oscillator reference in taps, ``(F + 128) >> 8``, keeps a reference per set
point and channel, carries the drift over a reload, and keeps the due bits,
strikes, disarming, re-arming and the commit-time fit of the largest retrain.

The group-3 beats leave the lane scoreboard and go to the CA scoreboard. A
beat is a training beat while a firmware program 5 runs, while any rank of its
channel is in training mode, or after a ``CA_ENTER`` in the same window.
Otherwise it is an update beat and must carry a word written since the
channel was last served (or the pending word), never inside the beats of a
lane, never in a residency or a measurement window, and never ahead of a lane
of the same batch. The age of the oldest unserved CA write joins the lane ages
in the latency invariant. The invariants let a dirty CA unit raise phyupd, and
a retrain raise phymstr, over a refused low-power request.

A retrain is seen at the command port: it starts with ``CA_ENTER`` to rank 0
and ends four cycles after ``CA_EXIT`` to the last rank. The injector sends
these commands on every enabled channel, so a channel counts as taking part
only once a group-3 training beat names it. At that beat the channel must be
due in the reference (or requested through ``REQ``, or the run uses the
periodic trigger), armed, and the setting must fit. The reference judges the
retrain as a whole: it is clean only when no taking channel failed. At its end
every code of the CA word at the PHY must lie within one tap of the
reference's result, and in the tracking runs every CA and CS code must lie
within one step (plus half a tap of rounding) of the modelled center. A due
channel left without a retrain for 60,000 cycles fails the run. The PHY word
after a clean end becomes the expected word of both copies.

The APB writes of the CA words in the setup mark every channel's reference,
so no channel is due for want of one. Most runs therefore ask for their
first retrain with ``REQ``. The fit check of a commit is allowed 64 cycles
before ``NOFIT`` and ``ERR_STATUS.CONFIG`` are read.

The tracking runs use eyes seven taps wide, ``CA_TRACK.DRIFT`` 2, ``SPAN`` 6
and ``STEP`` 1, so that a sweep reaches both edges of an eye that has drifted
by the trigger distance. The oscillator filter runs with coefficient 0x8000
at the shortest interval there, which keeps its lag under a tap at a ramp of
one tap per 16,384 cycles. The other runs use the default sizes and eyes 16
taps wide. The tests are listed in ``dv/tests/ca_tests.txt`` and run on both
builds, seeds 501 onwards.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``ca_track_ramp``
     - Oscillator tracker on, ramp of one tap per 16,384 cycles. The first
       retrain is asked for with ``REQ``, then two per channel follow from
       the drift. Every retrain is due in the reference, every code ends
       within one step of its modelled center and no command is misdecoded.
     - tracking
     - exists
   * - ``ca_track_periodic``
     - As above with the oscillator tracker disabled and ``MAX_EXP`` 14. The
       retrains of channel 0 are 16,384 cycles apart within 4,096 cycles.
     - periodic trigger
     - exists
   * - ``ca_dirty_selfrefresh``
     - A CA word written, then a self-refresh request, three times. The word
       is applied in a phyupd window, low power is never acknowledged while a
       CA unit is dirty, and no latency error is set.
     - L6
     - exists
   * - ``ca_default_sizes``
     - Slots of 40 cycles and the default ``CA_TRACK``, ``RETRAIN`` and
       ``T_PHYMSTR_WINDOW``. The reference's largest retrain fits, a retrain
       follows a drift of ``DRIFT``, the phymstr window stays within
       ``T_PHYMSTR_WINDOW`` and the results words match the reference within
       one tap.
     - L12
     - exists
   * - ``ca_nofit``
     - Tracking on, then slot 11 of 200 cycles committed. The commit sets
       ``RETRAIN_STATUS.NOFIT`` and ``ERR_STATUS.CONFIG``, and after ``REQ``
       of every channel ``DUE`` reads set while no phymstr request or
       retrain follows in 8,000 cycles. A commit that fits clears ``NOFIT``
       and the retrains follow.
     - L12
     - exists
   * - ``ca_strikes``
     - After a clean retrain of every channel ``DUE`` and ``STRIKE_COUNT``
       read 0. Channel 0's eyes moved 12 taps, beyond ``SPAN``, and ``REQ``
       of channel 0 written, after which ``DUE`` reads 1.
       Exactly ``RETRAIN.STRIKES`` retrains, then ``ERR_STATUS.RETRAIN``, the
       interrupt, ``DISARMED`` and ``DUE`` of channel 0 and ``STRIKE_COUNT``
       3. With the eyes back, ``ARM`` gives a clean retrain and clears both.
     - L13
     - exists
   * - ``ca_scale_commit``
     - A new ``OSC_SCALE`` committed after half the drift. The retrain
       starts within 4,096 cycles of the reference's due bit, which carries
       the drift over the reload. The true delay moved since the last retrain
       lies within 1.5 taps below and three taps above ``DRIFT``, because the
       filtered delay lags the ramp by up to two taps at this setting.
     - L16
     - exists
   * - ``ca_fw_start``
     - A program 5 ``START`` written while a retrain waits for its
       acknowledge and while one runs. ``FW_HELD`` and ``START`` read 1, and
       the firmware program runs after the retrain. A ``START`` written just
       ahead of a ``REQ`` runs first, ``DUE`` reads 1 before and after it,
       and the retrain follows it. The absolute range takes every second
       point from 116 to 140, so that the program fits the window with two
       ranks.
     - held start
     - exists
   * - ``ca_freq_mid``, ``ca_cut_before_exit``
     - With tracking on and every channel marked, no channel is due and no
       ``CA_ENTER`` is sent for 1,000 cycles before ``REQ``. A frequency change to the same set point after the third capture, or
       after the last capture before the restore. ``CA_MODE_UNKNOWN`` and
       the fail bit are set exactly for the channels whose ranks the DRAM
       model still holds in training mode, with ``ERR_STATUS.TRAIN``, one
       strike, and the saved word back at the PHY.
     - lost window
     - exists
   * - ``ca_lost_window``
     - A retrain of every channel, or of channels 0 and 2 in the large
       build, whose phymstr acknowledge the controller drops while the
       request is high. The cut falls after the third CA point, after the
       third CS point, after the first restore beat (in the small build
       after its only restore beat, ahead of ``CA_EXIT``) and, with two
       ranks, after the ``CA_EXIT`` of rank 0, one retrain each in one run.
       For every taking channel results word 2 must equal the reference's
       with ``CA_MODE_UNKNOWN`` and the fail bit, and the edges read zero
       when a restore beat was left unsent. ``TRAIN_ERR`` holds exactly the
       rank 0 byte 0 lanes of the taking channels, ``ERR_STATUS`` has
       ``TRAIN`` and ``PROTOCOL`` set (``RD_RETURN`` is tolerated), and the
       interrupt, enabled for ``TRAIN`` alone, follows the bit. Each taking
       channel has one strike and keeps its due bit. The saved words read
       back from the pending copy and reach the PHY in a code-batch window
       before the next phymstr request, which rises no earlier than
       ``RETRAIN.BACKOFF`` (1,024) cycles after the window ended. That
       retrain ends cleanly and clears the due bits and strikes.
     - lost window
     - exists
   * - ``ca_phymstr_escalation``
     - A CA word written while the controller never acknowledges phyupd.
       The word must reach the PHY, and at least one of its beats must fall
       in a phymstr window (the escalation at ``AGE_MAX``), with
       ``ERR_STATUS.LATENCY`` and ``PHYUPD_TIMEOUT`` allowed.
     - escalation
     - exists
   * - ``ca_init_complete_min``
     - ``T_INIT.COMPLETE`` at its minimum of 248 cycles, the oscillator
       tracker on, and a second set point whose CA words each differ from
       the first by one code. Four frequency changes alternate between the
       two, each after every lane's read word and every CA word of the
       current set point has been written again, with the controller
       refusing the code batch, so that ``LANE_STATE`` and ``CA_STATE`` read
       all dirty. ``dfi_init_start`` is high for one cycle, away from any
       PHY handshake. ``dfi_init_complete`` must rise within the limit
       (``RESULT ca_init_complete_low_after_start_fell``), and when it rises
       the PHY must hold the target's CA words and lane words.
     - frequency change
     - exists
   * - ``ca_reset_mid``
     - A reset in a retrain. ``RETRAIN_STATUS`` and ``STRIKE_COUNT`` read 0
       and no phymstr request follows in 4,000 cycles. Tracking is then
       enabled with no CA word written since the reset, so every channel is
       due for want of a reference within eight cycles. The slots are empty
       after the reset, so the retrain is refused at ``START``: one strike
       per channel, the ``TRAIN_ERR`` bit of each channel's rank 0 byte 0
       lane, ``ERR_STATUS.TRAIN``, no phymstr request and no ``CA_ENTER``.
     - reset
     - exists
   * - ``ca_no_phymstr_ack``
     - A controller that never acknowledges phymstr, with ``RETRAIN_AGE.MAX``
       8,192. The retrain keeps waiting and raises phymstr again after each
       retry gap, so the requests follow ``T_PHYMSTR_RESP`` and
       ``T_RETRY_GAP``. ``BUSY`` and ``DUE`` stay set, no strike is counted,
       no ``CA_ENTER`` is sent, no CA unit
       turns dirty, and ``ERR_STATUS.RETRAIN_LATE`` is set as the reference
       predicts and not again once cleared. After ``ARM`` and with
       acknowledges, every channel retrains.
     - no acknowledge
     - exists
   * - ``ca_init_program``
     - Program 5 started by firmware in initialization, which the run never
       leaves before it, over ``TRAIN_RANGE``
       116 to 140. Results word 2 matches the reference and every code ends
       within one step of its modelled center.
     - absolute range
     - exists
   * - ``ca_apb_words``
     - CA words read back from the pending copy, an ``IND_MASK`` write, a
       refused group-3 write at every lane that is not a channel's rank 0
       byte 0 lane, and a frequency change that streams the target's CA
       words.
     - APB access
     - exists
   * - ``ca_disabled``
     - Random traffic and mixed controller requests with ``CA_TRACK_EN``
       low and no CA word written. No group-3 beat, no training command, no
       phymstr request, and ``RETRAIN_STATUS``, ``CA_STATE`` and
       ``STRIKE_COUNT`` read 0.
     - global rule
     - exists
   * - ``ca_model_check``
     - The models alone: 40 sweeps of program 5 played through the DRAM
       model's captures, relative and absolute, with eyes moved beyond the
       span in four of them, must equal the reference's results. A word four
       taps off a seven-tap eye is misdecoded. It needs nothing of the block.
     - models
     - exists

Targets of command/address drift tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Run
     - Target
     - Result line
   * - ``ca_upd_latency``
     - Random code writes with retrains raised every 8,192 cycles while lanes
       are dirty. The worst latency of lanes and CA units stays below
       ``AGE_MAX``.
     - ``ca_worst_update_latency``
   * - ``ca_idle``
     - No drift, CA tracking on after the first retrains. At most one window
       per 65,536 cycles over 262,144 cycles.
     - ``ca_idle_windows_per_65536``
   * - ``ca_idle_all``
     - Edge and level noise, constant oscillator counts and no drift, with
       all three trackers and CA tracking on at the firmware's settings and
       ctrlupd requests every 1,000 to 3,000 cycles. After 900,000 cycles
       the windows of 8 x 65,536 cycles at the ports are counted against
       ``WIN_COUNT`` as in ``vref_idle`` and must be at most one per 65,536
       cycles. The read-center exponent must equal the reference model's.
       Three runs in ``make test`` put every true read center 0.45 tap off
       its code (``+RDC_OFFSET=0.45``), on small-build seeds that miss the
       target with a ``HIGH_MARK`` of 4. Two more set the read VREF monitor
       offset one code inside half the eye height (``+VREF_MARGIN=1``), on
       small-build seeds that miss the target with a read VREF
       ``HIGH_MARK`` of 12.
     - ``ca_idle_all_windows_per_65536``
   * - ``ca_selfrefresh_gating``
     - A residency of 40,000 cycles with CA tracking on. Each of the
       read-center, oscillator and sequencer clock enables low in at least
       95% of it, by the block's counters.
     - ``ca_cg_low_<unit>_percent``
   * - ``ca_window_64``
     - Large build. Every lane word and every CA word dirty before the
       code-batch phyupd rises, as in the code-window tests, at the reset
       value of ``T_PHYUPD_TYPE`` of the code type. One window must send all
       52 beats and hold the interface at most 64 cycles from its acknowledge
       to the request falling. A window that leaves beats for a later one
       fails the run, and no figure is printed.
     - ``ca_full_batch_window``

``make test-idle-sweep`` runs ``ca_idle_all`` on the 50 seeds per build of
``dv/tests/idle_sweep.txt`` outside ``make test``: 20 with the true read
centers within half a tap of their codes, 20 with every center 0.45 tap off,
and 10 with a ctrlupd request every 100 to 300 cycles
(``+CTRLUPD_GAP=200``). Every run must meet the idle-window target.

Cover points of command/address drift tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench monitor raises these events for one cycle each.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Case reached
   * - ``fmp_tb_cover.c_ca_update_phyupd``
     - a CA update beat in a phyupd window
   * - ``fmp_tb_cover.c_ca_update_phymstr``
     - a CA update beat in a phymstr window
   * - ``fmp_tb_cover.c_ca_retrain_start``
     - a retrain started
   * - ``fmp_tb_cover.c_ca_retrain_clean``
     - a retrain ended cleanly
   * - ``fmp_tb_cover.c_ca_retrain_failed``
     - a retrain ended with a failed channel
   * - ``fmp_tb_cover.c_ca_mode_unknown``
     - a window lost with a rank left in training mode
   * - ``fmp_tb_cover.c_ca_fw_start_held``
     - a firmware ``START`` held behind a retrain
   * - ``fmp_tb_cover.c_ca_lp_refused_dirty``
     - a low-power request while a CA unit is dirty
   * - ``fmp_tb_cover.c_ca_freq_stream``
     - a CA word streamed by a frequency change
   * - ``fmp_tb_cover.c_ca_disarmed``
     - a channel disarmed at ``RETRAIN.STRIKES``

Port rules, resets and defaults
-------------------------------

These tests check rules that are seen at the ports whatever the unit behind
them. A checker sampled at the falling edge fails on any command, and on any
code beat that does not finish a lane begun earlier, in a cycle in which
``dfi_phyupd_req`` or ``dfi_phymstr_req`` is high after its window opened and
its acknowledge is low. The controller model can drop an open window's
acknowledge so that the block sees it low from the next edge on. A test arms
the checker only while it drops acknowledges.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Test
     - Checks
     - Covers
     - Status
   * - ``port_boot_fsp_absent``
     - Small build. Both set points hold the same words, the eye lies 10 taps
       before the codes, and ``CTRL.BOOT_FSP`` 3 is written before
       ``INIT_DONE`` and again with it and read-center tracking. The write may
       be refused, ignored or reduced, and the test follows the set point
       that ``STATUS.CUR_FSP`` then names, which must be one of the build and
       must not change under 30,000 cycles of random ctrlupd requests. At the
       end every word of every set point matches the reference in both
       copies, the current set point's words match at the PHY, and every
       acknowledged ctrlupd window carried a beat or a command. The large
       build has no set point that the field can name and lacks.
     - ``BOOT_FSP`` range
     - exists
   * - ``port_meas_ack_cut``
     - All three trackers at their shortest intervals, ``OSC_RUN`` 64 and
       ``MEAS_AGE_HARD`` 256. Of 24 measurement windows, odd ones lose their
       acknowledge in the cycle in which the second read of an RDC_READ or
       VREF_TRACK sequence falls due, seven cycles after the first, and even
       ones at a distance from the acknowledge swept over 1 to 200 cycles. The
       port checker sees no command with the acknowledge low, at least a
       quarter of the windows are cut where a read was due,
       ``ERR_STATUS.PROTOCOL`` is set, and measurements go on in later
       windows.
     - phyupd rules
     - exists
   * - ``port_restore_cut``
     - Programs 0 to 5 (``+PORT_PROGRAM``) on every lane in a phymstr window.
       A whole run first gives the spacing of the restore's last two beats,
       and a second run then loses its acknowledge in the cycle of the last
       restore beat, which is counted on the code bus from the beats the
       program's points and restore send. Once the block has served its dirty
       units the PHY holds the words of both copies, and these are the saved
       words. Every taking lane has its ``TRAIN_ERR`` bit, zero edges and the
       aborted results word 2, no sweep sequence is missing and no restore
       VREF_WRITE is played. Program 3 reports every rank's DRAM VREF as
       unknown with the saved value, and the DRAM keeps the last sweep point.
       Program 5 writes its saved CA words back, sends them at once and
       reports the CA mode unknown. ``+PORT_CUT_BEAT`` moves the cut to an
       earlier restore beat, which holds where that beat follows the one
       before it by the same number of cycles.
     - training aborts
     - exists
   * - ``port_reset_async``
     - Four resets of the block alone, each during an APB access in its last
       access cycle with ``pready`` high, and with ``irq`` high and a phyupd
       request or a code stream under way. ``rst_n`` falls 1, 3 or 7 time
       units (of a 10-unit period) before the edge at which the bridge takes
       the answer. No output changes between the fall and that edge, the
       bridge takes the whole answer there (cycle R of the reset table),
       ``pready``, ``pslverr`` and ``prdata`` are low in cycle R + 2, and
       every DFI output, ``irq``, ``m_code_valid``, ``m_cmd_valid`` and
       ``m_cmd_wrdata_valid`` are low in cycle R + 3. An APB read and a PHY acknowledge in
       the first cycle after reset ends are served as after any reset, and
       the register written in the cut access holds its reset value.
     - reset
     - exists
   * - ``port_default_meas``
     - Every timer and threshold at its reset value, the command table and
       slots of the oscillator tracker (``+PORT_TRACKERS=1``) or of all three
       trackers (``+PORT_TRACKERS=3``), and a controller that answers every
       phyupd. The oscillator drifts, so its interval stays short. In the
       first 20,000 cycles two oscillator read-backs complete and
       measurement phyupd requests stay within one per due point of the
       shortest interval. After a residency and after a frequency change the
       next read-back reads a run started in its own window at least
       ``OSC_RUN`` cycles before, and the count of requests stays within the
       bound plus one for each of these events. The reset values are read
       from the register header, so a new default is tested as it lands.
     - measurement path defaults
     - exists
   * - ``port_reset_pulse_train``
     - Program 4 (``+PORT_PROGRAM``, 0 to 4) on every lane, its sweep fitted
       to ``T_PHYMSTR_WINDOW``. Once ``dfi_phymstr_ack`` is high and a third
       of the sweep's sequences have played, ``rst_n`` falls 3 time units
       before a rising edge and rises at the next falling edge, so that edge
       alone samples it low (cycle R, and Q = R + 1). An ``ERR_IRQ_EN`` read
       whose setup phase is in cycle R + 1 is answered in cycle R + 4 with
       the reset value. ``CTRL``, ``STATUS``, ``LANE_STATE``, ``TRAIN_CTRL``,
       ``TRAIN_ERR``, ``VREF_STATUS`` and ``T_PHYMSTR_WINDOW`` read their
       reset values, and no output leaves its reset value until firmware
       writes again. In cycle R + 64, ``ERR_STATUS`` holds at most
       ``RD_RETURN``, from returns of reads sent before the reset. The port
       checker covers cycles R + 2 and R + 3 of the reset table. Firmware
       then brings the block up and runs the same program, whose sequences,
       beats, results, copies and PHY words match the reference.
     - reset, Training sequencer
     - exists
   * - ``port_reset_pulse_meas``
     - All three trackers on, the oscillator every 2^10 cycles. The same
       pulse and checks as ``port_reset_pulse_train`` while a read-center
       read is sent in an acknowledged measurement phyupd window, and
       ``OSC_RUN``, ``OSC_INTERVAL``, ``RDC_INTERVAL`` and ``VREF_INTERVAL``
       read their reset values. Tracking is then set up again and runs
       12,000 cycles with the read eye drifting, one lane's vertical center
       4 codes off and every oscillator delay drifting. Each tracker steps,
       and every measurement and code change matches the references.
     - reset, measurement path
     - exists

Measured figures
----------------

The figures below are measured by ``make test`` but are not targets of the
interface specification (section Targets), whose results the README gives
under Measured results. They come from the CI run named in the README,
section Release, and each names the run (``name.build.seed``) that measured
it.

.. list-table::
   :header-rows: 1
   :widths: 28 22 30 20

   * - Figure
     - Bound
     - Measured
     - Make target, run
   * - wait of a training start, counted cycles
     - at most ``T_START_WAIT`` (interface specification, section Training
       sequencer)
     - 350 cycles against a bound of 3,456 (large), 350 against 2,084 (small);
       184 against 4,288 and 212 against 2,916 with short residencies back to
       back (2,916 and 3,471 cycles in all)
     - ``make test``, ``rel_latency_random.large.302``,
       ``rel_latency_random.small.302``, ``lp_hard_train.large.135``,
       ``lp_hard_train.small.135``
   * - ``dfi_init_complete`` after a one-cycle ``dfi_init_start`` that follows
       a measurement window of both trackers
     - within ``T_INIT.COMPLETE`` at its lower limit (244 cycles)
     - 228 cycles (large), 47 (small)
     - ``make test``, ``lp_init_complete_min.large.139``,
       ``lp_init_complete_min.small.139``
   * - read VREF drift past 255 and past 0 and back
     - saturation flags set, no wrap, code follows the center after the turn
     - flags set at both ends, no wrap; after the turn within 3.36 codes at 255
       and 3.04 at 0 (large), 3.31 and 2.94 (small) of the true center
     - ``make test``, ``vref_saturate.large.417``, ``vref_saturate.small.418``
   * - oscillator tracking of a delay ramp
     - change of the write DQ byte code within HYSTERESIS plus one tap (3) of
       the true change
     - 2.02 taps (large), 2.00 (small)
     - ``make test``, ``osc_ramp.large.64``, ``osc_ramp.small.64``
   * - oscillator drift beyond the code range and back
     - after the turn, code within HYSTERESIS plus one tap (3) of the true
       change
     - 2.00 taps at 255 and at 0 (large), 2.01 (small)
     - ``make test``, ``rev_osc_clamp_high.*.201``, ``rev_osc_clamp_low.*.202``
   * - oscillator tracking across frequency changes between a nominal and a
       low-voltage set point, each drifting at its own rate, with a run open at
       every change
     - each set point's write DQ byte code within HYSTERESIS plus one tap (3)
       of its own delay change
     - low-voltage set point 2.16 taps, nominal 0.89 (large); 2.24 and 0.87
       (small)
     - ``make test``, ``lv_freq_banks.large.451``, ``lv_freq_banks.small.452``
   * - oscillator tracking with set points 2 and 3 low-voltage and 0 and 1
       nominal, each drifting at its own rate, visited in turn across both
       banks
     - each set point's write DQ byte code within its bank's HYSTERESIS plus
       one tap (3 nominal, 4 low-voltage) of its own delay change
     - 1.87, 2.25, 3.31 and 3.12 taps in set points 0 to 3 (large)
     - ``make test``, ``lv_upper_fsp.large.459``
   * - commit of a new low-voltage flag and of a new scale in the middle of a
       run, no drift
     - no code moves
     - no code moved, and the reference predicts no step (both builds)
     - ``make test``, ``lv_commit_no_drift.large.453``,
       ``lv_commit_no_drift.small.454``
   * - training results
     - every bit's edges and center as the reference predicts, best VREF chosen
     - all five programs, both builds, both periods
     - ``make test``, ``train_*``
   * - training with Gaussian edge noise
     - each edge within the bound derived from sigma (section Training)
     - every program on both builds; worst edge 3 taps inside the true edge at
       sigma 1.0, none past the outward bound
     - ``make test``, ``train_noise_*``

Unit tests of the structure
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Stimulus and check
     - Specification
     - Status
   * - ``clock_gate`` (unit)
     - Values move from flops on ``clk`` to flops on the gated clock and
       back while the enable and the test enable toggle, and a busy flag on
       the gated clock feeds the enable. Stretches of 250 cycles with the
       enable low and the test enable high, as in scan shift, must pass every
       edge. Every cycle is checked against a model of which cycle each value
       is taken, the number of gated edges, and that the gated clock is never
       high while ``clk`` is low. Run in the simulator and in Verilator.
     - Clock gating (microarchitecture)
     - exists
   * - ``cmd_inject`` (unit)
     - The command injector and read tags against a cycle model, including
       the drop window: returns delayed by 4, ``LATENCY`` and
       ``LATENCY + 2 * TOLERANCE + 1`` cycles with the next sequence started
       at once, a return past the window, and duplicated returns. All four
       requesters play in turn and together (lowest number first), and the
       rank 0 budget of every rank is checked for RDC, OSC and VREF. Entries
       with the vertical flag, among them one with no capture, are played by
       the VREF requester on every rank and by another requester, and random
       sequences set the flag at random. The model checks ``m_cmd_vertical``
       on every command and low in every other cycle, ``ret_vertical`` of
       every return, and a failed vertical capture. The run fails unless
       vertical commands, vertical returns and returns to the VREF requester
       were reached.
     - Command injection, Read return
     - exists
   * - ``code_file`` (unit)
     - The code file against a cycle model of the update queue, the landing,
       both copies and the stream: APB, training and delta traffic with merges,
       saturation, stale deltas, full queues and windows closed and lost at
       every offset. APB code writes carry random ``IND_MASK`` values on valid
       words and training writes come with any mask on the register. A held
       stream keeps deltas queued while writes of their word arrive, so that
       steps are cancelled in part and in whole, a delta leaves twice, and the
       head waits behind a cancelling write. Training programs 0 to 5, some
       with a start held and registers changed before it reaches the
       sequencer, run over queued deltas and new ones. The model derives the
       guarded words from the registers and the cancels from the rules of the
       specification, and checks each response, its stale and cancel flags,
       both copies, the guard outputs and the landing order. The run fails
       unless masked writes, cancels, two-part deltas, guard drops of queued
       and of new deltas, and unguarded deltas landing during training were
       all reached. Every delta response is checked against the model, including the
       applied step of each code (the model's new code minus its old one).
       The run fails unless clamps that moved the code part of the way,
       merged entries with an applied step and merged entries with a clamp
       were all reached. The checker asserts that the applied step is the
       requested one for an unclamped code, smaller and of the same sign for
       a clamped one, and zero for a stale entry. VREF deltas (BYTE code 5 by
       one, and random steps in any group) join the random traffic. The model
       predicts the ready of every port from the port order, and a run with
       all three tracker ports loaded checks it under contention. VREF steps
       are clamped at 0 and 255, cancelled by a masked write of code 5 and
       kept by one of code 7, and read DQ 2D programs run over VREF steps
       queued before ``START`` and sent during the program. ``word_set_fsp``
       and ``word_set_codes`` are checked on every word write. The run fails
       unless VREF responses, merges, clamps, cancels by a write and by the
       guard (queued and new), a VREF delta passed over, a VREF delta taken
       ahead of another port and a masked word write were all reached.
     - Update path
     - exists
   * - ``csr`` (unit)
     - Every register's reset, read-back and access kind from the register
       map, commits, refusals, indirect accesses to every target, sticky
       bits and counters. ``IND_MASK`` reads 0x1FF after reset, drives
       ``ind_mask`` with the programmed value, reaches a code write with the
       value last written, and is not changed by indirect accesses. The read
       VREF registers are in the same table: ``CTRL.VREF_EN`` drives
       ``cfg_vref_en`` in the cycle after the write, ``VREF_VOTE`` and
       ``VREF_INTERVAL`` reach their outputs only at a commit point,
       ``VREF_STATUS`` reads random ``vref_interval`` and ``vref_hold`` values
       and refuses writes, ``VREF_CG_LOW`` counts random cycles of
       ``lowpower_active`` high with ``vref_clk_en`` low, saturates, and is
       cleared by any write, a count in the same cycle included. Command
       table and pattern writes are refused with ``CTRL.VREF_EN`` set.
       The low-voltage registers are in the table too. A model kept from the
       bus, ``safe_point`` and ``osc_clk_en`` predicts ``osc_bank_fsp`` and
       ``osc_bank_change`` in every cycle of the run. Directed commits change
       a flag, the K of a bank in use and of an unused bank (each bank),
       ``COEF``, ``HYSTERESIS`` or ``RATE_MARK`` alone, nothing, values
       written back, and flags of absent set points. They also place a
       write in the cycle before the commit and in the commit cycle, add two
       commits together, raise ``osc_clk_en`` in the commit cycle, hold the
       mask for 1 to 12 cycles with ``osc_clk_en`` low, clear it with one
       cycle high, and reset it. A random part writes the oscillator words
       with ``safe_point`` and ``osc_clk_en`` random in every cycle. The run
       fails unless a flag change, a K change of a used and of an unused bank
       of each kind, an empty commit, a commit adding to a pending mask, a
       held mask and a consumed one were all reached.
     - Registers
     - exists
   * - ``latency_timers`` (unit)
     - Lanes go from clean to dirty, in flight and served, some turning
       dirty again in flight, while ``WORST_LATENCY.CLEAR`` comes at random,
       often in the cycle of a serve. ``worst_latency`` is checked every
       cycle against a reference that takes each latency from the cycle it
       shows and keeps those that show after the last clear. A directed part
       puts a lane's last beat from four cycles before to four cycles after
       a clear and checks that it is kept from two cycles before on, and one
       lane's latency saturates. Throughout, the read-center, oscillator and
       VREF enables, exponents (0 to 8) and served pulses and
       ``lowpower_active`` change at random, and the three due flags and the
       measurement age are checked every cycle against a model of the
       pacing counter. The run fails unless every flag rose, was served and
       was cleared by its enable, the age held in low power and saturated.
     - Update path, Measurement path
     - exists
   * - ``arbiter_legal``, ``arbiter_rude``, ``arbiter_neglimit``,
       ``arbiter_claims``, ``arbiter_stall`` (unit)
     - The arbiter and the timer bank with models of the PHY engine, the
       ctrlupd and low-power controllers, the code file, the sequencer and
       three trackers, whose sequences play at most their declared lengths
       and are refused when these do not fit ``win_budget``. The model keeps
       the registered due point and its sum, and checks ``ctrlupd_work``
       every cycle, that the first measurement of a window is the first
       tracker of the point and starts only when the sum fits the cycles
       left, and that each tracker of the point follows in the cycle after
       the one before ends while the window can take it. The run fails
       unless windows ran two and three measurements of one point.
     - Interface owner and windows, Measurement path
     - exists
   * - ``arbiter_point`` (unit)
     - The arbiter with the ctrlupd engine, with read-center and VREF
       slots of 40 and 36 cycles and an oscillator need of 60. In
       initialization all three run. A ctrlupd request with room for two of
       the three is not acknowledged. One with room for all three runs them
       in order in one window. A dirty lane with room for the batch and two of
       three gets the batch and no measurement, and with more room the batch
       and all three. A VREF due flag that rises during the window waits for
       the next. A measurement window one cycle short of the point opens
       empty and is raised again, one that holds it runs all three. No
       measurement of a started point may be refused.
     - Measurement path
     - exists
   * - ``lp_clock_enables`` (unit)
     - The clock enables alone for 200,000 cycles, with a stand-in of the
       read VREF tracker that starts a measurement on ``vref_meas_go``, drains
       and stays busy for random lengths, and moves only on edges its enable
       lets through. Residencies of 1 to 300 cycles, ``CTRL.VREF_EN``
       toggled at random and inside residencies, due flags, discards outside
       residencies and resets, and every input of the other units at random.
       ``vref_clk_en`` is checked every cycle against the rule of the
       specification, and the stand-in must take every discard and every
       fall of the enable whose low time reaches a cycle outside a
       residency. The run fails unless 20 residencies were entered while the
       tracker drained and gated after the drain, 20 falls were owed and 5
       of them delivered after a residency, and 20 discards were reached.
     - Low-power and frequency-change controller (microarchitecture)
     - exists
   * - ``lp_freq`` (unit)
     - The low-power and frequency-change controller through the ports of
       ``fmp_top``: switches, initialization, both handshakes, frequency
       changes and refusals, residency counters and the hard-age rule. For
       the read VREF tracker its busy and drain busy inputs are forced: the
       enable stays high through 50 drain cycles of a residency, falls when
       the drain ends and stays low for 600 cycles although the tracker is
       still busy, and runs again after the exit, with ``VREF_CG_LOW`` equal
       to ``LP_CYCLES`` less the drain cycles. A frequency change waits
       while the VREF drain busy is held and makes the target current within
       two cycles of its release. The enable is high in every discard and in
       reset.
     - Low power, Initialization and frequency change
     - exists
   * - ``osc_tracker`` (unit)
     - Measurements against a model of the filter arithmetic, with a code
       file model that keeps the write DQ byte code of every set point and
       lane, clamps each step at 0 and 255, drops some as stale and answers
       with the applied step. The model keeps the limit marks, and every
       delta, and every step held back by a mark, is checked against it. A
       stretch on one set point starts every code within five taps of a
       limit and turns the drift every eight measurements. Two directed
       parts start byte 0 of every channel and rank at 250 (then at 5) and
       byte 1 at 128 and drive the delay from 30 taps to 60 (then 12) for
       eight measurements. Each byte 0 must reach the limit with exactly one
       clamp and get no delta after it, although the drift pushes on, while
       byte 1 of the same pair still steps. A set-point change must then
       cost each byte 0 exactly one more clamped step. A whole-word write
       moves byte 0 six taps back from the limit, and after the reload byte
       0 must step again until it clamps, with the delay at 80 taps (then
       1). The delay then turns to 10 taps (then 40). While byte 0 stays at
       the limit, its value at the load plus the filter's change since the
       load must lie less than the hysteresis inside the range. Once the
       filters have settled and a measurement sends no delta, every code
       must be within the hysteresis of that value. The run fails unless
       clamps that moved the code, clamps that did not, stale steps, steps
       back after a clamp, marks set, marks released and steps held back
       were all reached. The checker asserts one unanswered delta per lane
       at most, no delta toward a lane's mark, marks on one side only, and
       no mark without a clamped response to a step in its direction.
       Every run flags at least one set point low-voltage and one nominal,
       with ``K``, ``COEF``, ``HYSTERESIS`` and ``RATE_MARK`` different in the
       two banks, and the model computes each measurement with the bank of
       the set point current at its start, while the set point still changes
       in the middle of measurements. The testbench plays the register
       block for commits: at an idle pipeline it commits random flags, ``K``
       of either bank, the other parameters, or nothing, invalidates the set
       points the interface specification names, closes the run when any is
       concerned, and holds the mask until the tracker's clock runs. In the
       small build it also passes on flags of absent set points, which must
       change nothing. A directed part alternates a nominal and a
       low-voltage set point four times, with a run open and with and
       without a discard: still counts take the nominal exponent to
       ``MAX``, a delay that swings by 40 taps takes the other to ``MIN``,
       and ``interval_exp`` must show the new bank's exponent at every
       switch. A second part holds the counts still and commits, half of
       them while the tracker's clock is stopped: a flag change, a new
       ``K`` of the measured set point's bank, of the other bank, the flag
       back, the other parameters only, nothing, and an absent flag. Each
       must reload exactly the concerned pairs with no delta, close the run
       only when a set point is concerned (the next window must then start
       afresh, and ``meas_need`` must count the whole run at once) and move
       no code. ``pipe_idle`` must never be high while a delta is expected,
       presented or unanswered, never low while the clock is stopped or
       tracking is off, and must rise within eight cycles of a drain. The
       checker asserts that ``pipe_idle`` implies an empty pipeline, that
       ``bank_change`` only meets an empty pipeline, and that the bank
       operands hold through a walk.
     - Oscillator tracker
     - exists
   * - ``rdc_tracker`` (unit)
     - The tracker on its gated clock, with the clock enables of the top
       level, against a vote model that predicts every delta and the
       interval after every measurement: steps before and after a hold ends,
       saturated and stale responses, refusals and failed sequences, the
       interval limits, disable, votes per set point and random traffic. A
       set point left and taken again while the clock is stopped, once for
       one cycle outside a residency and once inside a residency, in which
       the clock must stay stopped: the votes of three measurements are
       cleared, or the lowered threshold steps every bit. Every bit stepped
       and held: three measurements leave the interval as it is, and the
       first after the holds end moves it. With exactly half the bits held a
       measurement still moves the interval.
     - Read-center tracker
     - exists
   * - ``vref_tracker`` (unit)
     - The tracker on its gated clock against a model of the vote, the
       accumulators and the interval that predicts every delta, its lane,
       direction and set point, ``meas_served`` of every measurement and the
       exponent in every cycle. Returns carry random data with a bias per
       lane, or an exact vote per lane, on every channel including disabled
       ones, among returns of other requesters, without the vertical flag or
       of another kind, and returns outside a measurement. Holds start the
       cycle after a delta is taken and end after a random time, so samples
       are masked in mid-sequence. Measurements end cleanly, fail, are
       refused, discarded, moved by a set point change, disabled or cut by a
       reset. Clears and set point changes arrive while the clock is stopped.
       Directed parts saturate each accumulator both ways (127 - 130 steps
       down at a threshold of 3, -128 + 135 steps up) and a staged vote
       (60 returns of +36 stay below a high mark of 2100 and leave the
       accumulator at 127), clear a lane at the edge of the decision, drop
       unsent steps at a clear and a set point change with deltas held back,
       step every lane together so that held lanes freeze the interval, and
       halve at exponent 0 and double at 31. The run fails unless steps both
       ways, halvings, doublings, measurements with too few free lanes,
       masked samples, both saturations, delta stalls and clears kept while
       the clock was stopped were all reached.
     - Read VREF tracker
     - exists
   * - ``vref_hold`` (unit)
     - The hold unit against a model of every lane's hold, clear and set
       point change, compared every cycle, under random steps, responses of
       every kind and source, streams that take lanes and serve them one a
       cycle, writes of any group, set point and codes, set point changes,
       enable changes, a stopped tracker clock and resets. A directed part
       lands a step while a stream holds the lane and checks that its served
       report keeps the hold and the next stream's ends it, then takes each
       other exit in turn and checks that foreign responses and writes of
       other codes, groups or set points keep the hold. The run fails unless
       every exit and a kept served report were reached.
     - Read VREF tracker
     - exists

Planted faults
--------------

``make mutants``, which ``make test`` runs, applies each row of
``mutants/mutants.tsv`` whose unit is listed in ``mutants/active_units.txt``
to a copy of the tree under ``<BUILD>/mutants`` and runs the tests the row
names. The runs of a row go one at a time in the order the row names them,
and the first failing run ends the row. A run that fails a check, an
assertion or the cycle watchdog kills the fault. A wall-clock time-out is no
kill. After any other failure the copy is compiled once more without a run,
and a copy that does not compile is no kill either. The rows with the longest
runs start first, by the seconds in ``dv/run_seconds.txt``. A fault that
survives fails the target unless ``mutants/equivalent.txt`` gives
the proof that it is equivalent to the original RTL, or
``mutants/waivers.txt`` waives it with a reason. At most two faults may be
waived. The table only grows, and a row leaves it only when it no longer
builds or its line is gone. The rows of unit ``osc_lv`` were drawn only from
the lines that the low-voltage set point added or changed in
``fmp_osc_tracker.v``, ``fmp_osc_filter.v`` and ``fmp_csr_shadow.v``. The
unit's entry in ``mutants/draw_mutants.py`` holds the base commit, so the draw
can be repeated. M51 has left the table, because its line (the reset of the
registered bank of the current set point) is gone now that the exponent in
use is selected by the current set point itself. The rows of units
``ca_code``, ``ca_arb``, ``ca_train`` and ``retrain`` were drawn in the same
way from the lines that command/address drift tracking added or changed
since commit ``0e0358f``. M56 has left the table, because its line (a term
of the queued CA write that the CA unit's own dirty bit covers) was removed
as redundant. A row's number is never reused. The rows of earlier units
whose files command/address drift tracking changed follow their lines to the
new line numbers (matched by a diff of each file against commit
``0e0358f``), and M18 has left the table, because its line (the done flag
of an indirect code access) was rewritten to take the refusal of a group-3
index. The equivalence proofs of M17, M21, M38 and M45 were run again on the
changed files and pass. Those of M54 and M55 did not finish within 67 minutes
on the larger shadow block and are listed as known issues.

Equivalence is proved in the small build with the fault applied to a copy of
the unit's files under ``build/``:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Command
     - Method
   * - ``mutants/prove_equivalent.py ID``
     - eqy pairs the signals of the two netlists by name and proves every
       partition by k-induction of depth 10. The result is unbounded only
       when every partition passes.
   * - ``mutants/prove_equivalent.py ID --prove``
     - For a fault in a reset value, whose register eqy cannot pair. A miter
       holds both copies from one arbitrary initial state, asserts reset in
       its first cycle and compares every output in every later cycle.
       SymbiYosys proves it with abc pdr, which is unbounded, or by
       k-induction with ``--engine smtbmc``. With ``--top`` the miter holds
       only the module that contains the fault, with every input free, so the
       result carries over to every design around it.
   * - ``mutants/prove_unread.py UNIT --input X --unless Y``
     - Proves that a unit ignores input ``X`` while ``Y`` is low. The unit is
       compared with a copy that reads ``X`` only under ``Y``. Every register
       is paired, so the result holds for gated clocks.

The ``--from-reset`` mode of ``prove_equivalent.py`` is a bounded check and
is no longer the record of any fault. The methods were checked against live
faults: ``--prove`` fails with a counterexample on M34, M35 and M41, and
``prove_unread.py`` fails on ``osc_tracker`` for ``cfg_osc_run`` against
``meas_go``. The eqy set-up of M54 and M55 fails on a copy whose commit flag
is set in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 8 28 44 20

   * - Fault
     - Compared
     - Proof
     - Result
   * - M21
     - ``fmp_code_file``, RAM macros as boxes
     - eqy, every partition by k-induction
     - pass, unbounded
   * - M33
     - ``fmp_ctrlupd``
     - ``--prove``, abc pdr (k-induction of depth 20 is undecided)
     - pass, unbounded
   * - M38
     - ``fmp_lp_clock_enables`` through the view in ``mutants/views/``,
       which masks the word-set lane while its valid is low
     - ``--prove``, abc pdr, and ``prove_unread.py`` for
       ``word_set_lane`` of ``osc_tracker`` under ``word_set_valid``
     - pass, unbounded
   * - M42
     - ``fmp_osc_meas``
     - ``--prove --top fmp_osc_meas``, abc pdr
     - pass, unbounded
   * - M45
     - ``fmp_train_word``
     - eqy, every partition by k-induction
     - pass, unbounded
   * - M54, M55
     - ``fmp_csr_shadow``, with the registered set-point mask and commit
       flag of the bank change left unpaired
     - eqy, every partition by k-induction
     - pass, unbounded

The proof of M38 also rests on ``fmp_top`` connecting the oscillator word-set
lane to the oscillator tracker alone. The ``--prove`` and ``prove_unread.py``
runs take 3 to 4 s each. On the RTL of release 1.0 the eqy runs took 16 min
(M21) and 4.5 min (M45) on a machine shared with other jobs, and on the
low-voltage RTL 22 min (M54, two eqy jobs) and 40 min (M55, one job). A
``--prove`` miter of the whole shadow block, about 3,500 registers, did not
pass the first frame of abc pdr in 2 min, which is why M54 and M55 use eqy.
None of these proofs runs in CI, so CI time is unchanged. They must be run
again when the file of a fault changes.

M15 is killed by the arbiter's bound checker (a closed window gives no budget from its second cycle on) in its unit tests. M17 survives and is proved equivalent. Both had been counted as killed only through a known-failing seed of the arbiter's unit test, because the fault runs do not consult the known-failure list.

Gate-level simulation
---------------------

``make gate-sim`` simulates the synthesized netlist of each build
(``<BUILD>/synth/<build>/fmp_top.v``, see ``syn/README.rst``) in four states
with the ASAP7 RVT cell models and the RAM model
``dv/models/fakeram7_256x32.v``. The cells have zero delay and their timing
checks are off, so these runs check function, not timing. The target first
calls ``make synth`` when a netlist is missing or older than the RTL, the
synthesis script or the constraints. Logs and ``summary.txt`` go to
``<BUILD>/gate/``. The target fails on a failing or crashed run, a missing
netlist, an unset ``FLOW_HOME``, a run over 900 s of wall-clock time, or a
port trace that differs from the RTL run.

Top-level test
~~~~~~~~~~~~~~

Each line of ``dv/gate/gate_tests.txt`` runs twice with the same seed and
plusargs, once on the RTL as in ``make test`` and once on the netlist, both
with ``+UPD_TRACE``. The test is ``upd_latency_stress`` with seed 56 in both
builds. It boots through the initialization stream and then makes random APB
code writes, some inside phyupd windows, under late legal phyupd
acknowledges and occasional ctrlupd and low-power requests. Every code bus
beat, both code copies and the PHY model are checked against the update
reference model, with the latency bound and ``ERR_STATUS``. The scoreboard,
the port invariants of ``fmp_tb_invariants``, the cover points and the cycle
watchdog all stay on. The port trace of the testbench lists every beat,
handshake edge and APB transfer with its cycle. The trace of the netlist run
must equal that of the RTL run line for line, which shows that both runs had
the same stimulus and that the netlist matches the RTL at the ports.

With ``GATE_LIST=dv/gate/gate_more_tests.txt`` the same target runs
``meas_smoke``, ``osc_smoke``, ``train_wrlvl`` and ``train_rgate`` instead,
whose units run on the gated clocks.

The testbench is compiled for the netlist with ``FMP_GATE_LEVEL`` defined.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Change
     - Reason
   * - ``tb_top`` instantiates ``fmp_gate_top`` (``dv/gate``), which holds
       the netlist and delays every output by 0.1 ns.
     - Cell flip-flops change in the time step of the clock edge, while RTL
       registers change after every process woken by the edge has run.
       Without the delay, a test process that reads an output just after an
       edge sees the new value on the netlist and the old one on the RTL.
       ``upd_latency_stress`` then made an extra APB write in its RTL run
       only, and the two runs diverged.
   * - The bound checkers of ``dv/sva`` are left out.
     - They bind into RTL modules and read their internal signals, none of
       which exist in the flat netlist.
   * - The clock enables that the low-power tests read from the clock-gate
       wrappers are X.
     - The netlist has no wrappers. ``lp_selfrefresh_gating``, which counts
       them, fails on the netlist (see Results).
   * - The design starts from X, not from random register state.
     - A four-state start is the stronger check of reset.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``tb_gate_reset`` (``dv/gate/tb_gate_reset.sv``) drives the netlist with every
input but ``clk`` and ``rst_n`` at zero. Every flip-flop and RAM word starts at
X. The check runs twice for each build, with ``rst_n`` low from time zero for
8 cycles (the power-up reset of ``tb_top``) and for one cycle, the shortest
pulse that the specification lets take effect. ``rst_n`` then stays high for
500 idle cycles. At every falling edge from the third cycle on, the first that
the reset table specifies at power-up, the check requires:

* every control output known: every DFI output, ``s_apb_pready``,
  ``s_apb_pslverr``, ``irq``, ``m_code_valid``, and ``m_cmd_valid`` and
  ``m_cmd_wrdata_valid`` of every channel;
* ``s_apb_prdata`` known while ``s_apb_pready`` is high and zero otherwise,
  ``dfi_phyupd_type`` zero while ``dfi_phyupd_req`` is low, the code bus
  fields known while ``m_code_valid`` is high, and each channel's command word
  and write data known while their valid is high;
* during reset, every DFI output, ``s_apb_pready``, ``m_code_valid``,
  ``m_cmd_valid`` and ``m_cmd_wrdata_valid`` low (interface specification,
  section Reset).

Before the first clock edge at least one control output must be unknown, so a
run that did not start from X fails. A failure prints the output, the cycle
and the value.

Results
~~~~~~~

Measured by ``make gate-sim BUILD=build-gate JOBS=2`` on commit ``038a455``,
with both netlists synthesized in the same call. Times are wall-clock, two
runs at a time, on a machine that other jobs kept loaded. ``make pnr`` ran
the same list again on commit ``3db180e``, release 1.0, and on commit
``f043482``, with read VREF tracking (four runs at a time), and on the
netlists of commit ``2f12cdc``, with low-voltage set points, with the same
results each time: both traces equal to the RTL runs (2,075 and 1,142 lines)
and every reset check passed.

.. list-table::
   :header-rows: 1
   :widths: 34 10 40 16

   * - Run
     - Build
     - Result
     - Time
   * - ``upd_latency_stress``, seed 56, netlist
     - large
     - passed: 477 beats, 175 lanes, 50 windows (17 phyupd and 17 ctrlupd
       requests); trace of 2,075 lines equal to the RTL run
     - 43.9 s
   * - ``upd_latency_stress``, seed 56, RTL
     - large
     - passed
     - 7.2 s
   * - ``upd_latency_stress``, seed 56, netlist
     - small
     - passed: 234 beats, 80 lanes, 50 windows (16 phyupd and 18 ctrlupd
       requests); trace of 1,142 lines equal to the RTL run
     - 19.7 s
   * - ``upd_latency_stress``, seed 56, RTL
     - small
     - passed
     - 3.4 s
   * - reset from X, 8 cycles and 1 cycle
     - large
     - passed both; 10 of 12 control outputs unknown before the first edge
     - 0.9 s, 0.9 s
   * - reset from X, 8 cycles and 1 cycle
     - small
     - passed both; 10 of 12 control outputs unknown before the first edge
     - 0.4 s, 0.6 s

The whole call took 1 min 39 s, synthesis of both builds included. With
``GATE_LIST=dv/gate/gate_more_tests.txt`` on the same commit and netlists,
all 20 runs passed in 50.4 s, and the traces of ``meas_smoke``,
``osc_smoke``, ``train_wrlvl`` and ``train_rgate`` matched the RTL runs in
both builds. The longest of these was ``osc_smoke`` on the large netlist
(19.5 s). The list now also holds ``lv_scale_commit`` on both builds, and
all 24 runs passed on the netlists of commit ``2f12cdc`` with every trace
equal to the RTL run.

``GATE_LIST`` can name several lists. On the same commit and netlists, every
top-level list (``GATE_LIST="dv/tests/tests.txt dv/tests/lp_tests.txt
dv/tests/osc_tests.txt dv/tests/train_tests.txt"``, 224 runs) was run once
this way in 33 min 30 s. The outcome is summarized below. The target failed,
as it must with these failures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Runs
     - Outcome
   * - 217 runs
     - passed on the netlist, port trace equal to the RTL run
   * - ``upd_pslverr`` and ``train_no_fit``, both builds
     - passed on the netlist, but the traces differ in APB reads of command
       table and training results entries that were never written. These
       read back undefined (interface specification, section Reset), as X on
       the netlist and as random values on the RTL.
   * - ``lp_selfrefresh_gating``, both builds
     - failed on the netlist only. It counts the clock enables read from the
       clock-gate wrappers, which are X at gate level.
   * - ``lp_freq_mid_measurement.large.103``
     - failed on the RTL and on the netlist alike, with equal traces. It is
       listed in ``dv/tests/known_failures.txt``.

Not checked at gate level: timing (no SDF and no hold check), the routed
netlist, a start from random state and the clock-enable counts of the
low-power tests. In a zero-delay run the gated clock rises one cell
evaluation after ``clk``, so flip-flops on it sample before the launching
flip-flops on ``clk`` have changed only because of the order of evaluation.
The traces of the tests on the gated clocks matched the RTL runs, but this
is no check of hold at the gate cells.

Layout
------

Timing of the finished design is checked by ``make pnr`` on the routed
layout of the whole block in both builds, at the slow (WC) and fast (BC)
corners, with the port timing of the interface specification (section Port
timing). The check fails on negative setup or hold slack at either corner,
including the paths from the DFI inputs through several units, the paths
between units, the gated clocks and the enables of their clock gates. It
also fails on an unrouted net, a router DRC violation, or a routed netlist
that the equivalence check does not prove equal to the RTL. The settings,
constraints and results are given in the layout manual.

Coverage
--------

Line, branch and cover-point coverage of the RTL is measured in Verilator,
because the simulator of ``make test`` counts none. ``make coverage`` runs
the runs of the coverage list ``dv/coverage/coverage_runs.txt``. Each line of
the list names a run of the test lists (``dv/tests/*.txt`` or
``dv/unit/units.txt``) by name, build and seed, and the run takes its
testbench, plusargs and seed from there, with the design started from random
register state. The testbench of each listed run is verilated once per build,
with ``--coverage-line --coverage-user``. The data of the passing runs are
merged with ``verilator_coverage --write`` and read by
``dv/coverage/report.py``. The testbench carries no line points
(``dv/coverage/coverage.vlt``).

One make with ``JOBS`` slots drives the whole target, so the C++ compiles of
all testbenches share the slots and the runs of a testbench start once it is
linked. The Verilator run-time library is compiled once. The C++ files of
the test processes of ``tb_top`` (over 2 MB) are compiled without
optimization and its other files with ``-O1``, each with the precompiled
header made with the same optimization. Verilator joins the many small files
of the testbench's classes into a few larger ones (``--output-groups 8``),
because every compile of ``tb_top`` first loads a precompiled header of over
100 MB. A joined file that holds a file over 2 MB is compiled as a large
file. Together the two took the C++ compile of the large build from 707 s to
604 s of CPU time, measured side by side. The compile of ``tb_top`` is set
by the large files. Without optimization for every file it took 5% less CPU
time and the runs took 2.7 times as long, and with the limit lowered to
400 KB it took 1% less. A unit testbench has no such file and is compiled
without optimization throughout. That halved the compile of ``tb_code_file``
(39 s of CPU time against 86 s) while its run grew from 3 s to 27 s, and
over the 15 unit testbenches of the coverage list it saved 1.8 min of the
40.6 min of CPU time of the target. Every run has a wall-clock limit of
600 s.

The target fails when:

* a run of the coverage list is not a run of the test lists,
* a testbench does not build,
* a run fails that is not listed in ``dv/tests/known_failures.txt`` or in
  ``dv/coverage/known_failures.txt``, which holds the runs that fail in
  Verilator only,
* a cover point named below is missing from the data or never hit, and is
  not listed as not reached in ``dv/coverage/exclusions.txt``,
* a ``coverage_off`` region of the RTL or an exclusion gives no reason, an
  exclusion matches no point, or an excluded point was hit,
* the total is below 90% of the line points or of the branch points.

Listed runs that fail are printed and not merged, and a listed run that
passes is reported.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - Points counted
   * - line points
     - Every point of type line in ``rtl/*.v``: a statement block of a
       procedural block, and the arm of an if/else-if chain or a case item,
       which Verilator counts as line points. Continuous assignments make
       none.
   * - branch points
     - Every arm of a decision in ``rtl/*.v``: the points of type branch
       (the if and the else of an if, an implicit else included, and both
       sides of every ``?:``) and the arm points among the line points.
   * - cover points
     - The cover properties of the bound checkers in ``dv/sva`` and of
       ``dv/tb/fmp_tb_cover.sv``, named after the file and the label, and
       covergroup bins, named covergroup, coverpoint and bin.

A point is counted once, whatever the number of instances and builds it
appears in, and it is hit when any passing run hit it.

Coverage list
~~~~~~~~~~~~~

Every test of the lists runs in the simulator in ``make test``. The coverage
list holds only the runs that the figures need, because a second run of every
test in Verilator more than doubled the CPU time of CI. It was chosen by
``dv/coverage/choose_runs.py`` from the data of ``make coverage-all``, which
builds and runs every test of the lists in Verilator, writes the data of each
run to ``<BUILD>/coverage-all/runs`` and reports on all of them. The chosen
runs together keep every point that all the runs keep:

* every line and branch point of ``rtl/*.v`` that some run hits,
* every bin of every cover point of this plan that some run hits,
* every point of ``rtl/*.v`` that some run makes, hit or not, so that no
  point drops out of the totals because its build or testbench is missing.

The runs are taken one at a time, each time the run with the most new points
per second, where a run's seconds are its own time in Verilator plus the
build of its testbench while no run of that testbench has been taken. A run
of more than 20 s is taken only for points that no shorter run hits. A run
whose points the later choices all hold is then dropped, the longest first.
The long runs of the targets (latency, accuracy and idle windows) are left
out, except ``lp_r7_idle_windows.small.108`` (30 s). Only the runs of that
test hit the branch that turns a read-center threshold of zero into one
(``fmp_rdc_tracker.v``, line 467). The two runs of the clock-gate unit test
are always kept, so that ``make coverage`` still runs them in Verilator
(``make test-unit-verilator``).
The list gives, for each run, its seconds and the number of points that no
other listed run hits.

To choose the list again, run ``make coverage-all`` and then
``make coverage-list``, which rewrites ``dv/coverage/coverage_runs.txt``. The
figures below must then be taken again from ``make coverage``.
``make coverage-all`` is not part of CI. Its former place in CI took 146 min
of CPU time at eight jobs, against 39 min for ``make coverage`` from the list
at three jobs, most of it in the two builds of ``tb_top``.

A test added to a list runs in ``make test`` at once, but in
``make coverage`` only once the coverage list names one of its runs. A new
feature must therefore add runs of its tests to the coverage list, or have
the list chosen again, in the same change. ``make coverage`` fails when a
named cover point is missed or a total falls below 90%, but new lines that no
listed run reaches only lower the totals.

Exclusions
~~~~~~~~~~

The ``coverage_off`` pragmas of the RTL enclose the default arms of the
state machines of ``fmp_code_stream`` and ``fmp_phyupd``, which are
unreachable from reset. The reason is given in a comment below each pragma.

``dv/coverage/exclusions.txt`` leaves out a source line, or only the points
of one column of it where the other points of the line are reached. It also lists the cover points of this plan that no test reaches
yet.

The ``then`` side of the guard that keeps ``exp_down`` of the oscillator
tracker's walk at zero (``fmp_osc_tracker.v`` line 566, column 67) is no
longer left out, because ``lp_handshake.large.115`` reaches it from the
random start of the block, before the reset synchronizer has taken the
reset. Out of reset the exponent is clamped to at least
``OSC_INTERVAL.MIN``, whose limits are 4 to 23, so no test reaches it
there.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point left out
     - Reason
   * - cover point ``fmp_tb_cover.c_vref_exit_train_write``, not reached
     - ``vref_hold_train_write`` reaches no training write that ends a read
       VREF hold, because a step taken before the training guard starts is
       streamed before the restore.

Cover points
~~~~~~~~~~~~

The handshake and collision cover points watch the DFI ports of the top
level. The rows of the collision table in the interface specification,
section Interface ownership, are reached where the point is hit.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Case reached
   * - ``fmp_tb_cover.c_phyupd_window``
     - a phyupd request acknowledged
   * - ``fmp_tb_cover.c_phymstr_window``
     - a phymstr request acknowledged
   * - ``fmp_tb_cover.c_ctrlupd_acknowledged``
     - a ctrlupd request acknowledged
   * - ``fmp_tb_cover.c_lp_acknowledged``
     - a low-power request acknowledged
   * - ``fmp_tb_cover.c_code_in_residency``
     - a code beat sent during a low-power residency
   * - ``fmp_tb_cover.c_ctrlupd_against_phy_request``
     - ``dfi_ctrlupd_req`` rises while a PHY request is high
   * - ``fmp_tb_cover.c_lp_against_phy_request``
     - a low-power request rises while a PHY request waits for its
       acknowledge
   * - ``fmp_tb_cover.c_lp_in_open_window``
     - a low-power request rises in a PHY window, an acknowledged ctrlupd or
       a frequency change
   * - ``fmp_tb_cover.c_init_against_phy_request``
     - ``dfi_init_start`` rises while a PHY request waits for its
       acknowledge
   * - ``fmp_tb_cover.c_init_in_open_window``
     - ``dfi_init_start`` rises in a PHY window or an acknowledged ctrlupd
   * - ``fmp_tb_cover.c_init_in_residency``
     - ``dfi_init_start`` rises while low power is acknowledged
   * - ``fmp_tb_cover.c_ack_at_withdrawal``
     - a phyupd or phymstr acknowledge rises in the cycle the request falls
   * - ``fmp_tb_cover.c_ack_without_request``
     - a phyupd or phymstr acknowledge rises with no request
   * - ``fmp_tb_cover.c_served_past_ctrlupd_bound``
     - a low-power acknowledge or a PHY request rises while a ctrlupd request
       past its release bound is still high
   * - ``fmp_tb_cover.c_ctrlupd_with_lp_request``
     - ``dfi_ctrlupd_req`` and a low-power request rise in the same cycle
       with the owner NONE
   * - ``fmp_tb_cover.c_vref_exit_served``
     - a read VREF hold ends at the beat that carries its step
   * - ``fmp_tb_cover.c_vref_exit_clamp``
     - a read VREF hold ends at a clamped step
   * - ``fmp_tb_cover.c_vref_exit_stale``
     - a read VREF step is dropped as stale
   * - ``fmp_tb_cover.c_vref_exit_train_drop``
     - a read VREF step is dropped by the training guard
   * - ``fmp_tb_cover.c_vref_exit_train_write``
     - a read VREF hold ends at a training write of code 5
   * - ``fmp_tb_cover.c_vref_exit_apb_write``
     - a read VREF hold ends at an APB write of code 5
   * - ``fmp_tb_cover.c_vref_exit_fsp``
     - read VREF holds end at a change of the current set point
   * - ``fmp_tb_cover.c_vref_exit_enable``
     - read VREF holds end at a rise of ``CTRL.VREF_EN``
   * - ``fmp_cmd_inject_sva.c_table_read_waits``
     - the sequence player waits for a command table read
   * - ``fmp_cmd_inject_sva.c_tag_full``
     - a sequence plays with a tag queue full
   * - ``fmp_cmd_inject_sva.c_grant_lost``
     - the grant is lost in mid-sequence
   * - ``fmp_cmd_inject_sva.c_overrun``
     - a sequence overruns its declared length
   * - ``fmp_cmd_inject_sva.c_back_to_back``
     - commands in three consecutive cycles
   * - ``fmp_cmd_inject_sva.c_flush_with_tags``
     - a channel's tag queue flushed while it holds tags
   * - ``fmp_cmd_inject_sva.c_vertical``
     - a vertical command on the command port
   * - ``fmp_code_file_sva.c_landing_at_batch_start``
     - a word lands in the cycle a batch starts
   * - ``fmp_code_file_sva.c_queue_full``
     - the change queue full
   * - ``fmp_code_file_sva.c_queue_merge_beside_pop``
     - a change merged into the queue in the cycle its head leaves
   * - ``fmp_code_file_sva.c_queue_append_at_leaving_head``
     - a change appended to the entry that is leaving the queue
   * - ``fmp_code_file_sva.c_landing_back_to_back``
     - words landing in consecutive cycles
   * - ``fmp_code_file_sva.c_stream_full_batch``
     - the byte group of the last lane streamed
   * - ``fmp_code_file_sva.c_train_beat_lost``
     - a training beat followed by a lost window
   * - ``fmp_code_file_sva.c_train_read_beside_apb_read``
     - a training read and an APB code read in the same cycle
   * - ``fmp_code_file_sva.c_budget_refused``
     - a lane refused for lack of window budget while lanes are in flight
   * - ``fmp_code_file_sva.c_write_cancel``
     - a code write cancels steps of a queued delta
   * - ``fmp_code_file_sva.c_head_waits_for_cancel``
     - the head of the queue waits behind a code write of its word
   * - ``fmp_code_file_sva.c_split``
     - a delta with cancelled and live steps leaves the queue in two parts
   * - ``fmp_code_file_sva.c_guard_marks_queued``
     - a queued delta to a word that training guards
   * - ``fmp_code_file_sva.c_guard_at_modify``
     - a delta dropped by the guard in its read-modify-write
   * - ``fmp_code_file_sva.c_guard_joined``
     - a held training start adds the words taken when it reaches the
       sequencer
   * - ``fmp_code_file_sva.c_applied_partial``
     - a delta clamped at 0 or 255 after moving its code part of the way
   * - ``fmp_code_file_sva.c_applied_none``
     - a delta clamped at a code already at its limit, applied as zero
   * - ``fmp_code_file_sva.c_vref_passed``
     - a VREF delta passed over by another tracker port, then taken
   * - ``fmp_code_file_sva.c_vref_ahead``
     - a VREF delta taken while an RDC delta waits
   * - ``fmp_lp_freq_sva.c_drain_waits_for_delta``
     - a set-point change held back only by a tracker delta still in the
       update queue
   * - ``fmp_rdc_tracker_sva.c_step_up``
     - a read-center step of plus one taken
   * - ``fmp_rdc_tracker_sva.c_step_down``
     - a read-center step of minus one taken
   * - ``fmp_rdc_tracker_sva.c_delta_stall``
     - a read-center delta held back by the update path
   * - ``fmp_rdc_tracker_sva.c_refused``
     - a measurement sequence refused
   * - ``fmp_rdc_tracker_sva.c_end_unserved``
     - a measurement interval ends unserved with the tracker enabled
   * - ``fmp_vref_tracker_sva.c_step_up``
     - a VREF step of plus one taken
   * - ``fmp_vref_tracker_sva.c_step_down``
     - a VREF step of minus one taken
   * - ``fmp_vref_tracker_sva.c_delta_stall``
     - a VREF delta held back by the update path
   * - ``fmp_vref_tracker_sva.c_refused``
     - a VREF measurement sequence refused
   * - ``fmp_vref_tracker_sva.c_end_unserved``
     - a VREF measurement interval ends unserved with tracking enabled
   * - ``fmp_vref_tracker_sva.c_few_free``
     - a decision with fewer than half the lanes free
   * - ``fmp_vref_tracker_sva.c_clear_at_decide``
     - a lane clear or set point change at the edge of a decision
   * - ``fmp_vref_hold_sva.c_end_served``
     - a VREF hold ended by a stream that took the lane after the landing
   * - ``fmp_vref_hold_sva.c_end_clamp``
     - a VREF hold ended by a clamped step
   * - ``fmp_vref_hold_sva.c_end_drop``
     - a VREF hold ended by a stale or cancelled step
   * - ``fmp_vref_hold_sva.c_end_write``
     - a VREF hold ended by a write of code 5
   * - ``fmp_vref_hold_sva.c_end_fsp``
     - VREF holds ended by a set point change
   * - ``fmp_vref_hold_sva.c_end_enable``
     - VREF holds ended by the rise of ``CTRL.VREF_EN``
   * - ``fmp_vref_hold_sva.c_served_kept``
     - a served report that leaves a VREF hold
   * - ``fmp_vref_hold_sva.c_clear_waits``
     - a VREF clear kept while the tracker clock is stopped
   * - ``fmp_osc_tracker_sva.c_mark_up``
     - an oscillator lane marked at 255 by a clamped step
   * - ``fmp_osc_tracker_sva.c_mark_down``
     - an oscillator lane marked at 0 by a clamped step
   * - ``fmp_osc_tracker_sva.c_mark_released``
     - a marked oscillator lane cleared by a step applied the other way
   * - ``fmp_osc_tracker_sva.c_mark_beside_step``
     - an oscillator delta taken for a lane whose pair's other lane is
       marked
   * - ``fmp_osc_tracker_sva.c_bank_change_run``
     - a commit's invalidation reaching the oscillator tracker with a run
       open
   * - ``fmp_osc_tracker_sva.c_walk_lv``
     - an oscillator walk on the low-voltage bank
   * - ``fmp_osc_tracker_sva.c_bank_switch``
     - the current set point moving between banks with no measurement
       running
   * - ``fmp_osc_tracker_sva.c_bank_invalidate``
     - a commit's invalidation reaching the oscillator tracker while a set
       point it concerns holds loaded filter state
   * - ``fmp_osc_tracker_sva.c_filter_lv``
     - a count of the low-voltage bank filtered into loaded state
   * - ``fmp_osc_tracker_sva.c_interval_lv``
     - the interval exponent of the low-voltage bank halved or doubled by a
       measurement
   * - ``fmp_osc_tracker_sva.c_exponent_restored``
     - the current set point moving to the other bank, by a set-point change
       or a commit of its flag, while the two exponents differ, so the
       exponent in use becomes the other bank's

Figures
~~~~~~~

Figures of ``make coverage`` from the coverage list on commit ``f9d5b72``
(the design mends after command/address drift tracking): 53 runs (33
top-level runs and 20 unit runs), both builds of ``tb_top`` among them. Every run passed in Verilator
and was merged. The 14 runs from ``ca_track_ramp`` on were added to the list
by hand for the new cover points and files. The rest of the list was chosen on commit ``b1a3bba``, before the arbiter's window close
and the scheduler's hold after a rise of the oscillator need, and on that
commit its figures equalled those of every run of the test lists in every
file. The line of ``fmp_upd_arbiter.v`` that the list does not reach is the
default arm of the phase case (line 518). The close of an initialization
window reopened by a set-point switch counts as reached only in reset cycles,
while the registers still hold their random start values. No run reaches it
after reset, and the arbiter's proof covers it. The figures of every run
came from 407 runs
from 38 testbench builds, on a clean clone of commit ``b1a3bba`` whose
``make coverage`` ran every test as ``make coverage-all`` does now. In that
run the two runs of ``vref_hold_train_write``, a listed known failure
that also fails in the simulator of ``make test``, were not merged, and
``arbiter_claims.large.97``, the other listed known failure, passed in
Verilator, whose random stream differs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Scope
     - Line points hit
     - Branch points hit
   * - ``rtl/*.v``, total
     - 904 of 909 (99.4%)
     - 1,770 of 1,783 (99.3%)
   * - ``fmp_lp_freq.v``
     - 25 of 27 (92.6%)
     - 52 of 54 (96.3%)
   * - ``fmp_train_ctrl.v``
     - 42 of 44 (95.5%)
     - 112 of 114 (98.2%)
   * - ``fmp_upd_arbiter.v``
     - 45 of 46 (97.8%)
     - 98 of 99 (99.0%)
   * - ``fmp_rdc_tracker.v``
     - 57 of 57
     - 124 of 126 (98.4%)
   * - ``fmp_vref_tracker.v``
     - 49 of 49
     - 105 of 106 (99.1%)
   * - ``fmp_retrain.v``
     - 43 of 43
     - 95 of 99 (96.0%)
   * - ``fmp_train_cost.v``
     - 30 of 30
     - 65 of 66 (98.5%)
   * - cover points of the test plan
     - 90 of 91 hit, the other (``c_vref_exit_train_write``) listed in
       ``dv/coverage/exclusions.txt``
     -

Both totals are above 90%, and every file not listed is at 100%. Every point
of the files that the low-voltage set point changed (``fmp_osc_tracker.v``,
``fmp_osc_filter.v``, ``fmp_csr.v``, ``fmp_csr_shadow.v``, ``fmp_top.v``) was
examined. All are hit, the guard of ``exp_down`` only before reset (section
Exclusions). The
eleven cover points of ``fmp_osc_tracker_sva`` are hit by every run of the
oscillator unit test on both builds. At the top level the seven points of
the low-voltage bank are hit by the ``lv_`` tests on both builds, the bank
change with a run open and the invalidation by ``lv_commit_no_drift`` alone.
The points still missed in the other files listed above were not examined
one by one.

The branches once missed in ``fmp_ctrlupd.v`` and ``fmp_osc_need.v`` are
reached by their unit tests. Of the three branches once missed in
``fmp_lp_handshake.v``, two could not be reached and have been removed: a
request waiting more than one cycle behind a release tail (the tail is the
previous owner's last owned cycle alone) and the saturation of the count
after a request falls (the acknowledge falls when the count reaches the
wakeup time). The third, the saturation of the count of cycles with the
acknowledge high, is reached by the low-power unit test with an lp_ctrl
residency of more than 65,536 cycles.

The whole CI run (``.ci/run``, which runs ``make lint elab test formal
coverage``) was timed on a clean clone of commit ``d69b60b``, with eight
jobs on a machine shared with other work, when ``make coverage`` still ran
every test. It took 23 min 34 s, and the
Verilator build of ``tb_top`` took 328 s. On commit ``ea919f9`` it took
20 min 38 s, of which the bounded check of the arbiter proof took about
7 min. At release 1.0
(commit ``3db180e``) it took 14 min 56 s.

No run fails in Verilator that passes in the simulator of ``make test``,
so ``dv/coverage/known_failures.txt`` lists no run. Two checkers and the
update-path reference were changed for Verilator, and the changes hold in both
simulators:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Checker
     - Verilator behaviour and change
   * - ``fmp_cmd_inject_sva``, ``a_done_eventually``
     - A pending ``s_eventually`` is not cancelled by ``disable iff`` and
       fails at the end of the simulation after a reset in mid-sequence
       (``train_abort_reset``). The reset now also ends the attempt in the
       operand.
   * - ``fmp_cmd_inject_sva``, ``a_drop_length``, ``a_drop_countdown``
     - ``$past`` of a slice inside the channel loop reads zero in every
       channel but the first. The values a cycle back are kept in registers.
   * - update-path reference, landing of a tracker delta
     - Verilator runs the oscillator monitor before the window monitor, so a
       delta predicted in the cycle its measurement window closed was taken
       as held back by that window and given the 20 cycles of an APB write
       after the close. ``rel_latency_random.large.301`` and ``.302`` then
       failed on a code window that opened 94 and 54 cycles after the close,
       before the design's delta to a later channel and rank had landed. The
       delta now keeps its own slack in either order.
