Formia-PHY microarchitecture
============================

This manual describes the units inside ``fmp_top`` and the signals between
them. What is seen at the block's ports and registers is specified in the
interface specification (``interface.rst``). Widths, fields and encodings are
named in ``rtl/fmp_defs.vh`` and the register addresses in ``rtl/fmp_regs.vh``.
Every unit runs on ``clk`` with the synchronized active-low reset ``rst_n``
applied synchronously. A pulse is high for exactly one cycle. A level is held
until the condition named ends.

``fmp_reset_sync`` passes both edges of the port's ``rst_n`` through its two
flip-flops, so the internal reset falls and rises at a clock edge, and the
registers take their reset value one edge after it falls. ``fmp_csr`` holds
``pready`` and ``pslverr`` low and ``prdata`` at zero while the internal
reset is low, so that no transfer completes at an edge at which the
registers are reset.

Lanes and code words
--------------------

A lane is one byte of one channel for one rank. Lane numbers are
``lane = (channel * NUM_RANKS + rank) * 2 + byte``, so the large build has
lanes 0 to 15 and the small build lanes 0 and 1. Each lane has three groups of
nine 8-bit codes (72 bits). Code ``k`` of a group sits in bits ``8k+7:8k``.
In the RD and WR groups code ``k`` belongs to DQ bit ``k`` of the byte, and
code 8 to DMI. The BYTE group holds the codes listed as ``FMP_BYTE_*``.

Each channel also has one CA word per set point in group 3 (``FMP_GROUP_CA``).
Codes 0 to 6 are CA0 to CA6, code 7 is CS of rank 0 and code 8 is CS of
rank 1, which the one-rank build leaves unused. At every internal port the CA
word of channel ``c`` is named by lane ``c * NUM_RANKS * 2`` (rank 0, byte 0)
and group 3. Group 3 at any other lane names no word.

A code word is addressed by ``{fsp, lane, group}``. The indirect index of a code
word is ``fsp * 64 + lane * 4 + group``. A set point holds
``WPF = NUM_LANES * 3 + NUM_CHANNELS`` words, the lane words first. The code
RAMs are addressed by ``fsp * WPF + lane * 3 + group`` for a lane word and by
``fsp * WPF + NUM_LANES * 3 + c`` for the CA word of channel ``c``, so the
large build has 208 words and the small build 14.

Read data
---------

A read return and a write-data beat group are 72 bits: four beats of 18 bits.
Beat ``b`` sits in bits ``18b+17:18b``. Within a beat, bits 8:0 are byte 0
(DQ0 to DQ7, then DMI0) and bits 17:9 are byte 1. So lane bit ``k`` of byte
``y`` in beat ``b`` is bit ``18b + 9y + k``.

Interface owner and windows
---------------------------

``fmp_upd_arbiter`` holds ``owner``. It moves from NONE to one owner at a time
and back to NONE in the cycle after the last owned cycle of that owner's
handshake, whatever the window's work is doing then. A ctrlupd owner is
granted one cycle before ``dfi_ctrlupd_ack`` rises, and the ``owner`` output
(and ``STATUS.OWNER``) reads NONE until the acknowledge.

Its submodule ``fmp_upd_policy`` takes the ages of the update units (the
lanes and one CA unit per channel), the measurement age and the
configuration and decides which PHY request is wanted. It finds the oldest
dirty or in-flight lane age in two register stages (groups of four lanes,
then the four group maxima), derives the measurement limit from
``AGE_HARD``, ``T_PHYUPD_RESP``, the measurement window and the retry gap,
and registers the threshold flags in a third stage. The CA units are kept out
of the lane tree, so its timing is unchanged. Each CA unit has its own
threshold flags, registered in the first stage and reduced in the second,
which join the lane flags in the third with the same lag. It also holds the
ctrlupd fit (``ctrlupd_work``). The arbiter gives it the tracker and sequencer states
(``rdc_ready``, ``osc_ready``, ``vref_ready``, ``train_due``), the need of
the due point (``need_sum``, ``need_valid``) and ``phy_free`` (no PHY engine
busy and no ``ctrl_request``), and takes back ``code_wanted``,
``meas_wanted`` and ``esc_wanted``, which its idle phase turns into start
pulses in the order phymstr, code-batch phyupd, measurement phyupd. A second
submodule, ``fmp_meas_sched``, keeps the trackers' busy state and runs the
measurement phase (see Due points).

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``upd_start``, ``upd_type``
     - arbiter
     - pulse: raise ``dfi_phyupd_req`` with this type. Issued only while
       ``owner`` is NONE and ``upd_ready`` is high; ``owner`` becomes PHYUPD
       in the same edge.
   * - ``mstr_start``
     - arbiter
     - pulse: raise ``dfi_phymstr_req``. Issued only while ``owner`` is NONE
       and ``mstr_ready`` is high.
   * - ``win_release``
     - arbiter
     - level: the work of the open window is finished, or a frequency change
       aborted it; the engine drops its request. Held until the engine's
       last owned cycle.
   * - ``upd_busy``, ``mstr_busy``
     - phyupd engine
     - level: from the cycle after the start pulse to the cycle after the
       first cycle with request and acknowledge both low, or after the last
       cycle of a wait that reached the response time.
   * - ``phy_last``
     - phyupd engine
     - unregistered: the last owned cycle of the handshake (the first cycle
       with request and acknowledge both low, the last cycle of a wait or of
       a hold over a stale acknowledge that reached the response time, or a
       hold that ``win_release`` ends). The arbiter's owner is NONE in the
       next cycle, when ``upd_busy`` or ``mstr_busy`` has fallen.
   * - ``upd_ready``, ``mstr_ready``
     - phyupd engine
     - level: idle and the retry gap after a withdrawal has elapsed.
   * - ``phy_win_open``
     - phyupd engine
     - level: acknowledged and the request still high; the PHY owns the
       interface. It is the engine's WINDOW state, so it is still high in
       the first cycle with the acknowledge low, and the grants taken from it
       (``meas_grant``, ``train_go``) show that cycle as granted. The code
       bus and the command port are cut in that cycle by ``phy_win_lost``.
   * - ``phy_win_lost``
     - phyupd engine
     - unregistered: ``phy_win_open`` is high and the acknowledge is low in
       this cycle. The engine closes the window in the next cycle and keeps
       the request high for two more cycles, through the remaining beats of
       the lane in progress.
   * - ``phy_win_remaining``
     - phyupd engine
     - cycles left until the engine must drop its request
       (``tphyupd_typeN`` or the phymstr window minus the cycles since the
       acknowledge). Valid while ``phy_win_open``.
   * - ``upd_timeout``, ``mstr_timeout``
     - phyupd engine
     - pulse in the withdrawal cycle (the request is low in the same cycle):
       withdrawn after the response time; no window opened. The arbiter
       passes it on unregistered as ``err_phyupd_timeout`` or
       ``err_meas_timeout``. A ``win_release`` before the acknowledge also
       withdraws the request, with no timeout pulse and with the retry gap.
   * - ``win_budget``
     - arbiter
     - registered: the window's remaining cycles minus ``FMP_RELEASE_MARGIN``
       minus 4 (one cycle for the register and three from the code file's
       start decision to a lane's first beat), so the budget the
       specification measures at a lane's first beat holds. All ones during
       initialization. Zero when no window is open.
   * - ``init_window``
     - low-power and frequency controller
     - level: the initialization period, or the stream of a set-point
       change, in which code changes are allowed with no budget limit.
   * - ``safe_point``
     - arbiter
     - level: owner NONE, or owner FREQ because of ``init_window`` with no
       frequency change claimed and no measurement running; in both cases no
       request outstanding, ``inj_busy`` and ``apply_busy`` low and no unit in
       flight. The CSR block commits shadow copies here.
   * - ``ctrl_request``
     - top
     - level: ``ctrlupd_req_live``, either low-power request or
       ``dfi_init_start`` is high. The low-power requests count only while
       ``hard_age`` and ``ca_dirty_any`` are low. The arbiter raises no phyupd
       or phymstr while it is high.
   * - ``ctrlupd_req_live``
     - ctrlupd engine
     - level: ``dfi_ctrlupd_req``, except from the last cycle of the release
       wait of a request that is still high until that request falls. The
       arbiter, the low-power controller and ``ctrl_request`` take it in
       place of the port, so a request past its release bound holds off
       nothing.
   * - ``hard_age``
     - arbiter
     - registered, and gated in the cycle of a limit change (see Limit
       changes): the hard-age condition. A dirty or in-flight lane or CA
       unit has reached ``AGE_HARD``, or a measurement phyupd is due (measurement age
       at ``MEAS_AGE_HARD``, the room rule met, a tracker free and
       ``upd_ready`` high), or a training program waits for phymstr with
       ``mstr_ready`` high. The low-power controller takes no request while it
       is high, and it removes the low-power requests from ``ctrl_request`` in
       the same cycle.
   * - ``*_claim``, ``*_grant``
     - ctrlupd, low-power and frequency engines; arbiter
     - a claim is a level, held from wanting the interface until the engine's
       handshake is fully idle. A grant is the level "owner is that engine".
       A ctrlupd owner returns to NONE in the cycle after its claim drops (or
       after its request falls before the acknowledge, or after the last
       cycle of its release wait), and a low-power owner
       in the cycle after its claim drops, so an engine raises no new claim
       while its grant is high.
   * - ``win_event``
     - arbiter
     - pulse: a phyupd or phymstr request was raised or a ctrlupd was
       acknowledged (one cycle after the acknowledge rises). Counted in
       ``WIN_COUNT``.
   * - ``ctrlupd_work``
     - arbiter
     - level: the apply stream is idle and a ctrlupd window acknowledged for
       a claim made in this cycle has room for some waiting work (see ctrlupd
       engine). Compared from registers in this cycle, so a
       ``T_CTRLUPD.MAX`` committed in the cycle before the request rises
       counts for its claim. The engine takes it again in the acknowledge
       decision.
   * - ``ctrlupd_room``
     - ctrlupd engine
     - registered: ``T_CTRLUPD.MAX`` minus the cycle in which an
       acknowledge would be decided for a claim made in the next cycle. Held
       through the cycle after a claim, so that the decision sees the room of
       its claim.
   * - ``ctrlupd_deciding``
     - ctrlupd engine
     - level: the engine is in CLAIM, the cycle of an acknowledge decision.
       The top removes it from the safe point, so no commit changes the
       settings between the decision and the window.
   * - ``ctrlupd_release``
     - arbiter
     - level: the work of the ctrlupd window is finished, or a frequency
       change aborted it; the engine drops its acknowledge. Also high in the
       cycle after the grant when ``freq_claim`` is high then, so the engine
       drops its claim and never acknowledges.
   * - ``train_req``
     - training sequencer
     - level: a program waits for its window. It raises phymstr under the
       escalation's conditions, once per program.
   * - ``train_go``
     - arbiter
     - level: the training phase of a phymstr window or of initialization,
       with the window open. Falls when the window is lost, or one cycle
       after ``train_end``. The sequencer is busy from ``train_go`` to
       ``train_end``. Training is not started while it or a tracker is busy,
       and no measurement starts or is raised while it is busy.
   * - ``train_end``
     - training sequencer
     - pulse: the sequencer has finished with the window, its restore
       included. Awaited also after ``train_go`` fell.
   * - ``retrain_active``
     - retrain scheduler
     - level: the program that waits for or holds a window was started by
       the retrain scheduler. Its phymstr then follows the retrain raise
       rule (see Hard-age condition).
   * - ``ca_dirty``, ``ca_inflight``
     - code file
     - level per channel: the CA unit of the current set point, as
       ``lane_dirty`` and ``lane_inflight`` for a lane.
   * - ``ca_age``, ``ca_at_max``
     - latency timers
     - per channel: the CA unit's age and at-max flag, as ``lane_age`` and
       ``lane_at_max``.

phyupd engine. ``fmp_phyupd`` runs one handshake at a time, phyupd or
phymstr, through the states below. Its timer holds the response time, then
the cycles left in the window, then the response time again for the wait
after the request.

.. list-table::
   :header-rows: 1

   * - state
     - request
     - left when
   * - HOLD
     - low
     - the acknowledge is still high at the start. Left for RESP when it
       falls, for idle at ``win_release`` or, with ``proto_err``, when it is
       still high in the response time's last cycle.
   * - RESP
     - high
     - the acknowledge rises (WINDOW), or the response time passes or
       ``win_release`` comes (withdrawal, WAIT).
   * - WINDOW
     - high
     - ``win_release`` or the window's last cycle (WAIT), or the acknowledge
       is lost (DROP, ``phy_win_lost`` in that cycle).
   * - DROP
     - high
     - two cycles have passed, or the window's last cycle (WAIT).
   * - WAIT
     - low
     - the acknowledge is low (idle), or it is still high in the response
       time's last cycle (idle with ``proto_err``).

The retry gap starts when the engine goes idle from HOLD, from WAIT after a
withdrawal, or from WAIT at the limit.

The SymbiYosys proof in ``formal/fmp_phyupd.sby`` checks the engine alone,
with any controller behaviour and response times up to 4, windows up to 6
and retry gaps up to 3 cycles: requests withdrawn in time, no window without
an acknowledged request, one request at a time, type held, window lengths,
no request raised over a high acknowledge, outputs low after reset, the
window closed in the cycle after a lost acknowledge and the request down
within three cycles, the request low for at most the response time while
busy, a protocol error when that limit ends the handshake, and every
handshake ended within ``3 * 4 + 6 + 3`` cycles. The ``prove`` task (PDR,
unbounded) and the ``bmc`` task (depth 40) pass and the ``cover`` task reaches
every cover statement. ``make formal`` runs it with the other proofs in CI.

The checker ``fmp_window_port_sva``, bound in ``fmp_top``, asserts at the
ports that while a phyupd, phymstr or ctrlupd handshake owns the interface no
command and no first beat of a unit or training beat appears in a cycle
without request and acknowledge both high, and that the remaining beats of
the lane in progress come only while the PHY request, or the ctrlupd
acknowledge, is still high.

A window's work runs in a fixed order: the code batch (if the window allows
code changes and the window kind carries codes), then training (phymstr and
initialization only, while ``train_req`` is high), then the measurements of
the due point (if the window allows DRAM commands and carries measurements),
then release. A code-batch phyupd carries codes only and a measurement phyupd
carries measurements only. ctrlupd windows carry codes and measurements, and phymstr
windows carry all three. During initialization the loop streams the dirty
lanes, then runs training, then the due measurements, and starts over when a
lane turns dirty again. Training is skipped in a window whose batch ran out of
budget, and a later phymstr window carries it.

``meas_grant`` is high in the measurement and training phases while the window
is open, because the sequencer plays its sequences through the injector.

A window is released once its work is over at the PHY: after the batch when
the stream is idle, and after a read-center or VREF measurement when the
tracker's last sequence is done (``seq_done`` of the last rank, a failed
sequence or a refusal) and the injector is idle, provided no further
measurement of the point follows. A measurement follows only while its
tracker is ready and the window still has budget, so a window whose budget
has run out is not held for one. The tracker's own drain and vote update then
run while the handshake closes. After an oscillator measurement or training
the release waits for the unit's end pulse while the window is open. Once the
handshake has ended, the owner returns to NONE even if a unit is still
finishing. The unit stays busy from its go to its end pulse (and a tracker
for four cycles more, while it settles), and no go reaches a busy unit, so
the next window skips its measurement or training until the unit is free.

Due points. ``fmp_meas_sched`` starts the measurements that are due
together only as a whole, so that one due point costs one window. It takes
the need of each tracker, as the table below gives it, in three register
stages:

1. each need from the configuration, one adder per tracker;
2. the point, the trackers that are due and neither busy nor settling, and
   the sum of their needs, 19 bits wide from three 18-bit terms. From the
   cycle of a ctrlupd acknowledge decision until the window starts its work
   (``point_hold``, owner CTRLUPD in the wait phase) the point keeps its
   trackers and the sum follows their needs;
3. in the decision cycle, the compare of the registered sum with the cycles
   left in the window (``ctrlupd_remaining`` or ``phy_win_remaining``), and
   with ``ctrlupd_room`` for ``ctrlupd_work``.

.. list-table::
   :header-rows: 1

   * - tracker
     - need
   * - read-center
     - ``NUM_RANKS * SLOT[0].LENGTH + FMP_CTRLUPD_MEAS_LAG``
   * - oscillator
     - ``osc_meas_need + FMP_CTRLUPD_MEAS_LAG``
   * - VREF
     - ``NUM_RANKS * SLOT[9].LENGTH + FMP_CTRLUPD_MEAS_LAG``

``FMP_CTRLUPD_MEAS_LAG`` (12) is the start-up that the ctrlupd fit already
counts for one measurement. For the second and third measurements of a point
it covers the drain of the tracker before and the start of the next one.

The top takes each due flag into the arbiter through its tracker's enable,
because the flags lag the enables by a cycle, so a cleared enable leaves the
point in the cycle it takes effect. The point is registered over the free
trackers whether or not the sequencer runs, because a phymstr window decides its measurements in the cycle its
program ends, when the trackers have just become ready. In the decision cycle
the measurement phase starts when the registered sum fits the cycles left and
some tracker of the registered point is ready (``point_go``). The trackers
that run are those of the registered point that are ready in that cycle. A
tracker that becomes due or free later, also in the decision cycle itself, is
not part of the point and waits for the next window. A tracker that stops
being ready drops out, and the sum still counts it, which only makes the fit
err on the safe side.

The sum holds the needs of two cycles back. They only fall while the
settings stay and a run stays open, so the older value errs on the safe side,
but a longer ``SLOT[0]`` or ``SLOT[9]`` length, a discard, a closed run or a
change of the oscillator's settings raises a need at once. The scheduler
therefore compares each slot length and ``osc_meas_need`` with its value of
the cycle before, and in the cycle of a rise and the next one a point that
holds the tracker gives neither ``point_go`` nor ``need_valid``. In the third
cycle the sum holds the new need. The check is three 16-bit compares of an
input with a register, an OR with the registered rises and an AND with the
point, and it runs beside the compare of the sum, so ``point_go`` and
``need_valid`` each gain a few gates. A measurement phyupd or phymstr window
decides its measurements only once, so one that decides in those cycles is
released without the point, which stays due. A rise cannot recur every cycle,
because a setting changes only by a write or a commit and the oscillator need
falls only once a measurement has opened a new run.

A ctrlupd window starts its point in the cycle the acknowledge rises, one
cycle after the decision, and ``point_hold`` keeps the trackers that the
decision fitted. The sum of those trackers can only have fallen since the
decision, because a rise in the decision cycle or the one before withdraws the
decision, and the window's cycles left equal the room that the decision used.
The window therefore starts the point unless a tracker's enable or a need
changes in the cycle the acknowledge rises.

The point runs in the order read-center, oscillator, VREF. The measurement
phase holds one tracker at a time in ``active_reg`` and the rest of the point
in ``pending_reg``. At the active tracker's end pulse the next pending tracker
that is still ready gets its go in the next cycle, provided the window is
open and not closed, its cycles left exceed ``FMP_RELEASE_MARGIN + 4``, no
frequency change is claimed and the window has not been released. Otherwise
the phase moves on to the drain and the rest of the point stays due. The
early release counts the done pulses of the active read-center or VREF
tracker, rank by rank, and releases once they are over, the injector is idle
and nothing follows.

In initialization the budget is unlimited, and every due tracker runs once
per due flag (``tried_reg``), so a refused measurement is not replayed until
its flag has been served. A measurement phyupd rises on the measurement age
as before. A window too short for the point opens, starts nothing and is
released, and the measurement age raises it again at once, so the window of
``PHYUPD_SEL.MEAS_TYPE`` must exceed the largest point. The default type 3
window of 1,024 cycles holds a point of read-center and VREF slots of 40
cycles and an oscillator measurement with no run open at the default
``OSC_RUN`` of 512 (OSC_START 4, OSC_READ 24), which needs 92 + 592 + 92 =
776 cycles in the large build and 52 + 558 + 52 = 662 in the small build.
The type 2 window of 512 cycles would not hold even the oscillator
measurement.

Frequency change against an open window. When ``freq_claim`` rises while a
phyupd, phymstr or ctrlupd window is open, no new lane, sequence or training
phase starts: ``win_close`` is given at once in the batch phase and
``meas_grant`` falls in the measurement phase, so a sequence in progress is
aborted by the injector, and ``win_lost`` withdraws every lane whose first
beat has not been sent. ``win_release`` or ``ctrlupd_release`` rises as soon
as no lane is in flight, without waiting for the trackers to report, so the
acknowledge falls a few cycles after the lane in progress has left the code
bus. An open training phase is the exception: ``train_go`` and ``meas_grant``
stay high until ``train_end``, so that the sequencer's restore runs inside
the window. A request not yet acknowledged is withdrawn as before, and a
ctrlupd granted but not yet acknowledged is given ``ctrlupd_release`` at once,
so it is never acknowledged. The owner then returns to NONE and the next edge
grants FREQ.

Low-power residency. While ``lp_win_open`` is high and the budget covers a
lane, the arbiter takes a batch whenever lanes are dirty and the stream is
idle, so lanes dirtied during the residency form further batches. The DRAM
sits in power-down held by its CS pins, so a residency serves lanes only
(``batch_lanes_only``): a CA unit stays dirty with its age, and a dirty CA
unit alone starts no batch. Such a unit raises the code-batch phyupd as soon
as the owner is NONE again. Its age keeps counting through the residency, so
a residency longer than ``AGE_MAX`` after a CA word was written sets the
latency error. When
``lp_win_open`` falls the window closes, lanes whose first beat has not been
sent are withdrawn through ``win_lost``, and unstarted lanes return to dirty
with their ages. The owner returns to NONE in the cycle after both
acknowledges are low, even while a batch taken late in the residency is still
settling. That batch keeps the stream busy, so no batch, measurement or
training starts in a later window until it has settled.

Hard-age condition. The policy registers three flags with the same lag after
the ages: the lane flag (oldest age at ``AGE_HARD``), the measurement flag
(measurement age at ``MEAS_AGE_HARD`` and room for the measurement window,
both as for the raise, and in the previous cycle a free due tracker, no lane
blocking a negative limit, and ``upd_ready``), and the training flag (in the
previous cycle a program waiting with ``mstr_ready``). ``hard_age`` is their
OR, registered in its own flop from the same terms. A code-batch phyupd
rises on the lane flag (or a refresh with the soft flag), a measurement
phyupd only while the measurement flag and the same terms in the current
cycle hold, and a training phymstr only while the training flag and the
program still waiting hold. A measurement or training request therefore
never rises in a cycle in which ``hard_age`` is low, so a low-power request
acknowledged in that cycle is never overtaken, and in a cycle in which it is
high every low-power request decided then is refused and none holds the raise
off. The flags cost one cycle against the unregistered terms, so a
measurement phyupd rises one cycle after the tracker becomes due or the
retry gap ends, and a training phymstr one cycle after ``train_req``.

CA units. A dirty CA unit raises a code-batch phyupd at once, whatever its
age, under the same conditions as a lane at ``AGE_HARD`` (``upd_ready`` high,
no PHY engine busy and no ``ctrl_request``). The term is taken from
``ca_dirty`` unregistered, and the top removes the low-power requests from
``ctrl_request`` and the low-power controller refuses them while any CA unit
is dirty, so such a phyupd never meets an acknowledged residency. CA units
count in every age rule of the lanes: the soft and hard flags, the room rule
of a measurement phyupd and the escalation at ``AGE_MAX``. Every window that
carries codes, initialization and a frequency change included, batches a
dirty CA unit with the lanes.

Retrain raise rule. A phymstr holds the interface for up to
``T_PHYMSTR_WINDOW`` cycles and is acknowledged up to ``T_PHYMSTR_RESP``
cycles after it is raised, so a unit already old when a retrain raises its
phymstr could pass ``AGE_HARD`` before the window's batch serves it. The
policy therefore keeps the registered flag ``retrain_age_ok``: every dirty or
in-flight unit's age is below the retrain limit, ``AGE_HARD -
T_PHYMSTR_RESP - FMP_PHYMSTR_HANDSHAKE - 4``, where the 4 covers the three
cycles by which the flags lag the ages and one more. While
``retrain_active`` is high, a training phymstr rises only while that flag is
high. A limit at or below zero admits no pending unit, and then a unit that
turned pending after the flags sampled it also holds the raise off. The
limit register starts out at that state after reset until the configuration
has passed its two stages. A firmware program (``retrain_active`` low) and
the escalation at ``AGE_MAX`` keep their rules. The hard-age condition still
includes a waiting retrain, so low power is refused while it waits for the
ages to fall.

Limit changes. A new limit reaches a raise through up to six registers, the
deepest path being a CA unit's room flag. The policy compares ``AGE_HARD``,
``T_PHYUPD_RESP``, ``T_PHYMSTR_RESP`` and the larger of the measurement window
and ``T_RETRY_GAP`` with their values of the cycle before. In the cycle of a
change it holds a measurement phyupd and a retrain's phymstr back, and for
the next five cycles (``limit_settle_reg``, also loaded by reset) it keeps the
measurement flag and ``retrain_age_ok`` low, so no raise rests on a limit
older than the active copies. In the cycle of a change ``hard_age`` also
drops a flag that the measurement term alone had set, so that it still
matches the raise.

Low power and ctrlupd. ``lp_claim`` is granted from NONE after ``ctrlupd_claim``
in priority, and never in the cycle ``dfi_ctrlupd_req`` rises, so a ctrlupd
request and a low-power request that rise together never give low power the
interface.

ctrlupd engine
--------------

``fmp_ctrlupd`` answers ``dfi_ctrlupd_req``. Cycle 1 is the first cycle the
request is seen high after it was low, so a request already high when reset
ends is ignored until it falls. The engine claims the interface with a
combinational ``ctrlupd_claim`` in a cycle ``c`` of the request when all of
these hold: the owner is NONE, no PHY request is raised and none has been
seen during this request, ``ctrlupd_work`` is high and ``c + 2`` is at most
``T_CTRLUPD.MIN``. The arbiter grants it in the same edge, and the engine
raises ``dfi_ctrlupd_ack`` in the next edge, so the acknowledge is seen in
cycle ``c + 2``, at the earliest in cycle 3. A grant that comes too late, or
another owner, drops the claim and the request is never acknowledged.
Because the claim is combinational in cycle 1, it wins against a low-power
claim that rises in the same cycle.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - IDLE
     - no request, or a request not seen rising
   * - EVAL
     - request high, not claimed; the claim is retried each cycle
   * - CLAIM
     - claim raised, waiting for the grant
   * - WINDOW
     - acknowledge high; ``ctrlupd_win_open`` is the acknowledge and the
       request
   * - CUT
     - the request fell under the acknowledge; the acknowledge is held while
       the lane in progress finishes, for at most three cycles
   * - DROP
     - acknowledge low, waiting for the request to fall, for at most 15
       cycles; the claim is held
   * - LAST
     - the 16th cycle with the acknowledge low (``FMP_CTRLUPD_DROP_WAIT``);
       the claim is low, so this is the last owned cycle
   * - STALE
     - the request stayed high through LAST and is ignored until it falls

``ctrlupd_remaining`` is ``T_CTRLUPD.MAX`` minus the current cycle of the
request while the window is open. The engine drops the acknowledge at
``ctrlupd_release`` or when one cycle remains, so the acknowledge is low in
cycle ``T_CTRLUPD.MAX`` at the latest. The arbiter turns the remaining count
into ``win_budget`` as for a phyupd window, so a lane starts only with at
least 11 cycles left at its first beat. A request that falls under the
acknowledge (also in the cycle the acknowledge rises) gives one
``err_ctrlupd`` pulse. ``ctrlupd_lost`` rises combinationally in that cycle,
so the code file withdraws every lane whose first beat has not been sent
(``win_lost``), and the engine holds the acknowledge in CUT until the arbiter
releases the window once no lane is in flight. The acknowledge therefore
falls within four cycles of the request, after the lane in progress. A
request that falls before it is acknowledged owns nothing, and sets
``err_ctrlupd`` only when it was high for fewer than ``T_CTRLUPD.MIN``
cycles (``short_time_reg``). The owner
reads CTRLUPD from the cycle before the acknowledge rises and returns to
NONE in the cycle after the first cycle with request and acknowledge low, as
for a PHY request.

Limits and the fit. ``ctrlupd_work`` rests on ``ctrlupd_room`` of the cycle
before, which was computed with the limits of the cycle before that. The
engine therefore decides a claim, and in CLAIM an acknowledge, only in a
cycle whose ``T_CTRLUPD`` limits equal those of the two cycles before
(``limits_prev_reg``, ``limits_held_reg``). A commit of new limits as a
request rises delays its claim by two cycles, and one in the cycle of a claim
drops that claim, so no acknowledge is given on a fit taken with other
limits.

Decision. ``ctrlupd_room`` is held through the cycle after a claim, so in
CLAIM the policy compares the work with the room of the claim once more, on
the lanes, the point and the needs of that cycle. The engine acknowledges only
when ``ctrlupd_work`` is high in CLAIM too. Without it the claim drops to EVAL
without blocking the request, the arbiter's owner returns to NONE unless the
engine claims again at once, and the request can be claimed again in a later
cycle that still leaves the acknowledge within ``T_CTRLUPD.MIN``. Work gone
in CLAIM is a lane that left the dirty set, a tracker of the point that is no
longer ready, a need that rose, or the apply stream busy again. In CLAIM
``ctrlupd_deciding`` keeps the safe point low, so no commit falls between the
decision and the window.

Release bound. After the acknowledge falls the engine counts the cycles of
DROP (``drop_reg``). A request still high in the 16th cycle with the
acknowledge low finds the engine in LAST, whose claim is low, so the owner is
NONE in the next cycle, in which ``err_ctrlupd`` is high. The engine then
waits in STALE, with ``ctrlupd_req_live`` low, until the request falls. A
STALE request raises no claim, acknowledge or second error, and it falls
without an error, because IDLE takes only a rising request. A request that
rose again under the acknowledge after falling in CUT is in DROP when the
acknowledge falls and has the same bound.

Fit rule. ``ctrlupd_work`` is low while the apply stream is busy or a batch
settles (``apply_idle`` low), because the window could not start its work
when it opens. Otherwise it is the OR of the following, each compared in the
claim's own cycle against ``ctrlupd_room``, which the engine registers as
``T_CTRLUPD.MAX`` minus the cycle of the acknowledge decision that a claim in
the next cycle would lead to. A claim in the first cycle of a request
therefore sees a ``T_CTRLUPD.MAX`` committed in the cycle before.

.. list-table::
   :header-rows: 1

   * - work
     - room needed
   * - a dirty lane
     - 18 cycles: one lane's three beats and drain, the release margin, and
       seven cycles from the decision to the batch's first beat
   * - a dirty CA unit
     - 16 cycles: its one beat and drain, the release margin and the seven
       cycles to the first beat
   * - a due point with a ready tracker whose need is not zero
       (``need_valid``)
     - ``need_sum``, the sum over the point (see Due points). For one
       measurement the twelve cycles of start-up run from the decision to
       the injector's start decision, two of them spare.

The sum is registered two stages ahead of the compare, so ``ctrlupd_work`` is
one 19-bit compare of two registers and an OR, with the rise check (see Due
points) in ``need_valid`` beside the compare.
It meets the claim in the ctrlupd engine well before the request input does,
which arrives after its input delay. With no dirty lane and no due measurement the
claim never rises, so an idle block never takes a ctrlupd window.

Register block
--------------

``fmp_csr`` decodes the address of a transfer in its setup cycle into one
select register per word and answers in the first access cycle from an
AND-OR of the selected words, so every read path starts at a flop. The
non-shadowed configuration is kept in ``fmp_csr_config``, the shadowed timers
and thresholds in ``fmp_csr_shadow`` (one ``fmp_csr_shadow_word`` with a
programmed and an active copy per word), and the sticky bits and counters in
``fmp_csr_status``. The read-only status words are decoded in ``fmp_csr``
itself. A ``CTRL`` write whose ``BOOT_FSP`` is at or above ``NUM_FSP`` is
refused. ``fmp_csr_config`` compares the field in the setup cycle and
registers the result beside the word's select, so the refusal adds one flop
term to the error.

.. list-table::
   :header-rows: 1

   * - signal
     - to or from
     - meaning
   * - ``cfg_vref_en``
     - VREF tracker, timers, clock enables, VREF holds
     - register: ``CTRL.VREF_EN``, in effect in the cycle after the write.
   * - ``cfg_vref_threshold``, ``cfg_vref_quiet``
     - VREF tracker
     - register: active ``VREF_VOTE.THRESHOLD`` and ``VREF_VOTE.QUIET``.
   * - ``cfg_vref_int_min``, ``cfg_vref_int_max``, ``cfg_vref_high_mark``
     - VREF tracker
     - register: active ``VREF_INTERVAL.MIN``, ``MAX`` and ``HIGH_MARK``.
   * - ``vref_interval``
     - from the VREF tracker
     - register: interval exponent in use, read as ``VREF_STATUS.INTERVAL``.
   * - ``vref_hold``
     - from the VREF holds
     - register: one bit per lane, padded with zeros to 16 bits at the top
       level, read as ``VREF_STATUS.HOLD``.
   * - ``vref_clk_en``
     - from the clock enables
     - level: ``VREF_CG_LOW`` counts the cycles with ``lowpower_active``
       high and this enable low.
   * - ``safe_point``
     - from the top
     - level: the arbiter's ``safe_point`` ANDed with the oscillator
       tracker's ``pipe_idle``. A pending commit is taken in the first cycle
       it is high.
   * - ``cfg_osc_lv_fsp``
     - oscillator tracker
     - register: active ``OSC_LV.FSP``, one low-voltage flag per set point.
       Flags of absent set points are passed on as stored.
   * - ``cfg_osc_lv_scale``, ``cfg_osc_lv_coef``,
       ``cfg_osc_lv_hysteresis``, ``cfg_osc_lv_rate_mark``
     - oscillator tracker
     - register: active ``OSC_SCALE_LV.K``, ``OSC_FILTER_LV.COEF`` and
       ``HYSTERESIS``, and ``OSC_RATE_LV.RATE_MARK``.
   * - ``osc_bank_fsp``
     - oscillator tracker
     - level: one bit per set point whose filter state and references a
       commit has invalidated, held until the tracker's clock has run. Zero
       at and above ``NUM_FSP``.
   * - ``osc_bank_change``
     - oscillator tracker
     - level: ``osc_bank_fsp`` is not zero.
   * - ``osc_clk_en``
     - from the clock enables
     - level: counted in ``OSC_CG_LOW``, and clears ``osc_bank_fsp`` at the
       end of a cycle in which it is high.
   * - ``cfg_ca_track_en``
     - retrain scheduler
     - register: ``CTRL.CA_TRACK_EN``, not shadowed.
   * - ``cfg_ca_drift``, ``cfg_ca_max_exp``, ``cfg_ca_span``, ``cfg_ca_step``
     - retrain scheduler, sequencer
     - register: active ``CA_TRACK`` fields.
   * - ``cfg_retrain_backoff``, ``cfg_retrain_strikes``,
       ``cfg_retrain_age_max``
     - retrain scheduler
     - register: active ``RETRAIN.BACKOFF``, ``RETRAIN.STRIKES`` and
       ``RETRAIN_AGE.MAX``.
   * - ``commit_done``
     - retrain scheduler
     - pulse: the first cycle in which the active copies show a commit,
       registered from the load.
   * - ``retrain_req``, ``retrain_arm``
     - retrain scheduler
     - pulse: the ``REQ`` and ``ARM`` bits of a ``RETRAIN_CTRL`` write, one
       cycle after the write's access cycle. The fields read 0.
   * - ``ca_dirty``, ``ca_inflight``
     - from the code file
     - register: read as ``CA_STATE.DIRTY`` and ``IN_FLIGHT``.
   * - ``retrain_due``, ``retrain_disarmed``, ``retrain_strikes``,
       ``retrain_busy``, ``retrain_nofit``, ``retrain_fw_held``
     - from the retrain scheduler
     - register: read as ``RETRAIN_STATUS`` and ``STRIKE_COUNT``.
   * - ``retrain_active``
     - from the retrain scheduler
     - register: a retrain is presented on the start path.

``TRAIN_CTRL.START`` reads 1 while a firmware start is held behind a retrain
(``retrain_fw_held``), in the cycle after its write, and while the sequencer
runs or holds a start that is not a retrain. A retrain alone reads 0. Every
``START`` write still gives ``train_start``, also during a retrain, because the
retrain scheduler decides whether it is held, passed on or ignored.
``CA_STATE``, ``RETRAIN_STATUS`` and ``STRIKE_COUNT`` are read-only words
decoded in ``fmp_csr``, and ``RETRAIN_CTRL`` is decoded there too. The
indirect index of a code word accepts group 3 for the pending and active
copies when the lane is the first lane of its channel
(``lane % (NUM_RANKS * 2) == 0``). Group 3 at any other lane, and group 3 of
the training results, is refused as before.

The active copies of ``VREF_VOTE`` and ``VREF_INTERVAL`` are loaded at the
commit point with every other shadowed word. ``VREF_STATUS`` is a read-only
word beside ``STATUS``, so a write to it is refused. ``VREF_CG_LOW`` is the
sixth counter of ``fmp_csr_status``. It saturates at all ones, and a write
clears it even when a count falls in the same cycle. The command table and
the pattern store also refuse writes while ``CTRL.VREF_EN`` is set, because
the VREF tracker plays slot 9 from the table. The status word adds one term
to the read AND-OR, and its inputs are registers of the tracker and of the
hold unit.

The low-voltage bank (``OSC_LV``, ``OSC_SCALE_LV``, ``OSC_FILTER_LV`` and
``OSC_RATE_LV``) is four more shadowed words, committed with all the others.
``OSC_INTERVAL.MIN`` and ``MAX`` serve both banks and have no second copy.

Invalidation mask. A commit that changes what an oscillator count means
must reach the tracker before the tracker computes with the new copies.
``fmp_csr_shadow`` compares the programmed and active copies of
``OSC_LV``, ``OSC_SCALE`` and ``OSC_SCALE_LV`` in every cycle and registers
the set points concerned by a commit in that cycle. A set point is concerned
when its ``OSC_LV.FSP`` bit differs, or when its programmed flag names a bank
whose K differs (``OSC_SCALE`` for a clear flag, ``OSC_SCALE_LV`` for a set
one). The commit is registered beside the comparison, and in the cycle
after the commit the registered set points are ORed onto ``osc_bank_fsp``.
Both registers are loaded at the edge that loads the active copies, so they
hold the commit's own set points. The compare of the 32-bit words gets a
cycle of its own (over 2 ns of slack at the slow corner in synthesis of the
register block alone), and the mask is still seen in the first cycle with
the new active copies.

.. list-table::
   :header-rows: 1

   * - cycle
     - ``osc_bank_fsp``
   * - commit cycle N
     - earlier set points still pending
   * - N + 1 and later
     - pending set points ORed with those of the commit at N
   * - after a cycle with ``osc_clk_en`` high, from N + 1 on
     - zero, unless a further commit adds set points

``osc_clk_en`` high in the commit cycle itself does not clear the new set
points. The oscillator tracker runs on a gated clock, so its first edge at
or after N + 1 is the one that samples the mask, and the mask stays up until
that edge has passed. A commit that changes only ``COEF``, ``HYSTERESIS`` or
``RATE_MARK`` of either bank, ``OSC_INTERVAL.MIN`` or ``MAX``, or nothing,
adds no set point. Flags of set points at or above ``NUM_FSP`` are stored
and read back but are masked out of the comparison, so changing them
discards no run.

The commit point includes an idle oscillator pipeline, which can delay a
commit for as long as the pipeline is busy. The register block holds
``COMMIT`` pending for as long as that takes and relies on no bound on it.

Low-power and frequency-change controller
-----------------------------------------

``fmp_lp_freq`` answers the two low-power handshakes and ``dfi_init_start``,
holds the current set point and drives the clock enables of the trackers and
the sequencer. Each low-power request has its own ``fmp_lp_handshake``, and
the enables come from ``fmp_lp_clock_enables``.

.. list-table::
   :header-rows: 1

   * - signal
     - to
     - meaning
   * - ``lp_claim``
     - arbiter
     - level: either acknowledge is high, or a request is taken in this
       cycle (combinational). It drops in the first cycle with both
       acknowledges low.
   * - ``lp_win_open``
     - arbiter
     - level: owner LOWPOWER, a request acknowledged and held, and no
       request released that the other one does not cover (see below).
       Combinational from the request inputs, so it falls in the cycle a
       request falls.
   * - ``lp_win_lost``
     - code file
     - level: owner LOWPOWER and a released request closes the window. A
       lane whose first beat has not been sent returns to dirty.
   * - ``lp_remaining``
     - arbiter
     - register: zero until the data path is idle, then the smaller
       registered wakeup time of the held requests, constant through the
       residency.
   * - ``lowpower_active``
     - timers, CSR, clock enables
     - level: owner LOWPOWER.
   * - ``freq_claim``
     - arbiter
     - level: a frequency change or a set-point switch wants or holds the
       interface. Combinational in the cycle the change is taken, then a
       register, held until the stream has ended or a refused change's
       ``dfi_init_start`` has fallen.
   * - ``init_window``
     - arbiter
     - level: initialization, or the stream of a change or switch. Low while
       the controller waits for the drains of a change.
   * - ``cur_fsp``
     - all
     - register: ``CTRL.BOOT_FSP`` while in initialization with
       ``CTRL.INIT_DONE`` clear and no switch started, then the last target.
       A ``BOOT_FSP`` at or above ``NUM_FSP`` is never taken.
   * - ``meas_discard``
     - trackers
     - pulse: open measurements are discarded. Given in the cycle
       ``cur_fsp`` takes the target, after every drain was seen low.
   * - ``fsp_reload``
     - code file
     - pulse with ``meas_discard`` when the target is the set point already
       current: its whole record is marked dirty as on a change of
       ``cur_fsp``.
   * - ``rdc_lane_served``, ``rdc_fsp_change``, ``osc_word_set_*``,
       ``seq_train_start``
     - trackers, sequencer
     - always-on events as the gated units see them (see Clock enables).
   * - ``train_start_held``
     - CSR
     - level: a ``TRAIN_CTRL.START`` held for the stopped sequencer; it
       reads as ``train_busy``.
   * - ``fsp_switch_go``, ``fsp_switch_fsp``
     - from CSR
     - pulse and target of an accepted ``FSP_SWITCH.GO``, one cycle after
       the write.
   * - ``fsp_switch_busy``
     - CSR
     - level: a switch runs; ``GO`` reads it (ORed with the pulse).
   * - ``rdc_drain_busy``, ``osc_drain_busy``, ``vref_drain_busy``,
       ``train_drain_busy``
     - from the units
     - level: arithmetic in progress or a delta or code write not yet
       accepted.
   * - ``delta_busy``
     - from the code file
     - register: a tracker delta was taken, staged, queued or in the
       read-modify-write in the cycle before.
   * - ``ca_dirty_any``, ``ca_inflight_any``
     - from the code file (OR at the top)
     - level: some CA unit of the current set point is dirty, or in flight.
       A dirty one refuses low power. Initialization and a set-point stream
       end only with both low, as with the lanes.
   * - ``upd_ack_stale``, ``mstr_ack_stale``
     - from the PHY engine
     - level: the acknowledge was still high in the last cycle of its
       handshake, which ended at the bound of the wait for it to fall or of a
       hold, or with a released hold. High from that cycle (the next one for
       a released hold), from registers only, until the cycle after the
       acknowledge falls.
   * - ``err_lp_protocol``, ``err_freq_unmapped``, ``err_fsp_invalid``
     - CSR
     - registered pulses.

Low-power handshake. ``fmp_lp_admit`` decides which requests may be taken
(``eligible``) and which wait behind a release (``tail_ok``). A request is
taken in its first cycle when the owner is NONE, ``ctrlupd_claim`` is low,
``dfi_ctrlupd_req`` is not rising and the PHY requests and ``dfi_init_start``
are low, or when the owner is already LOWPOWER (second request), and never
during a frequency change or while ``hard_age`` or ``ca_dirty_any`` is high.
A CA unit is never served in a residency, so a dirty one refuses a request
as the hard age does. With the owner NONE
a PHY acknowledge belongs to no handshake: it is stale, or it rose with no
request, which the PHY engine flags. Either way it holds off no request. A
PHY acknowledge marked stale also counts as low in the release tail below and
in the window close that a frequency change waits for, so an acknowledge that
the controller holds past the bound holds off nothing once its handshake has
ended. In the release tail a live acknowledge still holds a waiting request
off. The arbiter grants LOWPOWER in the same edge, so the acknowledge and the
owner are seen together in the next cycle. The arbiter returns the owner to
NONE in the cycle after a PHY or ctrlupd handshake's last owned cycle, so a
request that rises in that last cycle (the old owner's request and
acknowledge low, no ctrlupd request) waits one cycle and is taken in the
first cycle the owner is NONE, as long as its acknowledge then comes by cycle
``T_LP.RESP`` and ``hard_age`` is low in that cycle. Any other request not
taken in its first cycle is never acknowledged. The take and
``ctrl_request`` use the same registered ``hard_age``, so the arbiter never
grants LOWPOWER and starts a PHY request in the same edge, and a refused
request holds off no PHY request while the condition holds (see the
hard-age condition under Interface owner and windows). The wakeup time of the request's code is registered from the active
``T_LP_WAKEUP`` in the first cycle of the acknowledge.

The data path is idle while lp_data is held, or while lp_ctrl is held and its
acknowledge has been high for ``T_LP.DRAIN`` cycles. ``lp_win_open`` rises
with the first acknowledge, so the arbiter takes the batch at once, and the
lanes start only once ``lp_remaining`` is not zero, two cycles after the data
path turns idle. Because the budget is the
wakeup time, a lane started in the last cycle of a request still ends before
that request's acknowledge must fall. The arbiter batches again whenever
lanes are dirty and the stream is idle.

When a request falls, the window closes in that cycle unless the other
request keeps the data path idle. The released acknowledge then falls once
no lane is in flight and no beat is in the pipeline (at once when the other
request keeps the residency), and at the latest in the last cycle its
wakeup time allows. A request raised again before its acknowledge fell
gives ``err_lp_protocol`` and is not taken.

.. list-table::
   :header-rows: 1

   * - frequency state
     - ``freq_claim``, ``init_window``, ``dfi_init_complete``
     - left when
   * - INIT
     - low, high, low
     - ``GO`` (CLAIM, switch), or ``INIT_DONE`` with no lane dirty or in
       flight and the stream idle: to IDLE with ``dfi_init_complete``
       rising, or with ``dfi_init_start`` high to CLAIM or REFUSE
   * - IDLE
     - low, low, high
     - ``dfi_init_start``: DEFER behind an acknowledged low-power request,
       else the change is taken (CLAIM or REFUSE)
   * - DEFER
     - low, low, high
     - both low-power requests and acknowledges low: taken; or
       ``dfi_init_start`` low
   * - REFUSE
     - high, low, unchanged
     - ``dfi_init_start`` low; ``dfi_init_complete`` rises if it was low
   * - CLAIM
     - high, low, falls
     - the grant (DRAIN)
   * - DRAIN
     - high, low, low
     - the four drains, the stream idle and ``delta_busy`` low:
       ``meas_discard``, ``cur_fsp`` takes the target (SWITCH)
   * - SWITCH
     - high, low, low
     - two cycles, so that ``lane_dirty`` shows the new record (STREAM)
   * - STREAM
     - high, high, low
     - no lane or CA unit dirty or in flight and the stream idle, and for a
       change ``dfi_init_start`` low (END); a switch returns to INIT
   * - END
     - low, low, low
     - the owner leaves FREQ, in which cycle ``dfi_init_complete`` rises

Deltas that a tracker handed over before its drain ended can still sit in
the update queue, where the stream or earlier entries hold them back. DRAIN
therefore also waits for ``delta_busy`` to fall, so that they land in the old
set point's pending copy and none is dropped as stale. Once the drains are
low no new delta enters the queue, and the queue then holds at most 16
entries ahead of the last delta. Landing takes two entries every four cycles,
so ``delta_busy`` falls within 36 cycles of the drains and the stream. The wait comes after ``dfi_init_complete`` has fallen, so
``T_INIT.START`` (reset value 16, minimum 2) does not bound it. It delays
the stream of the target and counts against ``T_INIT.COMPLETE`` (reset value
1024, minimum 244) when the controller drops ``dfi_init_start`` early.

A taken change lowers ``dfi_init_complete`` in the next cycle. When a PHY
window or an acknowledged ctrlupd is open it gives ``err_lp_protocol``, and
``dfi_init_complete`` stays high until that handshake is fully idle (the
arbiter closes the window on ``freq_claim``). A change is refused when
``FREQ_VALID`` has no bit for ``dfi_frequency``, when ``FREQ_MAP`` gives a set
point at or above ``NUM_FSP`` (both FREQ_UNMAPPED), or when the target's
``fsp_valid`` is low (FSP_INVALID). A second ``GO`` during a switch restarts it
with the new target. A change to the set point already current gives a
``fsp_reload`` pulse instead, on which the code file marks every lane with a
valid word of that set point dirty, so the whole record is streamed as for a
change of set point.

Clock enables. Outside a residency an enable is the unit's own demand: due
flag, ``meas_go`` and ``busy`` for the three trackers,
``train_busy`` and ``train_wake`` for the sequencer, with single-cycle wakes
for the always-on events below. While low power owns the interface the
demand and the wakes are ignored and an enable is only the unit's drain busy,
so it stays high until the unit has no work left and every delta it sent has
been accepted and answered, then falls and stays low until the residency
ends. The oscillator enable also takes the first cycle of the residency, so
that the tracker sees the entry and discards its run, and it follows
``osc_busy`` in the residency, which beyond the drain covers the deltas still
waiting for their response. Events that come while
a unit is stopped are held in always-on registers and given to it in the
first cycle after the residency, with a wake that runs its clock.

.. list-table::
   :header-rows: 1

   * - unit
     - wakes outside a residency
     - held in a residency
   * - read-center tracker
     - a delta response with source RDC; a ``lane_served`` pulse while
       ``rdc_busy``; ``meas_discard``; ``CTRL.RDC_EN`` fallen, until
       ``rdc_busy`` is low; a change of ``cur_fsp``
     - ``lane_served`` per lane, given as one ``rdc_lane_served`` pulse; a
       change of ``cur_fsp``, given as ``rdc_fsp_change``
   * - oscillator tracker
     - a delta response with source OSC; ``word_set_valid``;
       ``meas_discard``; ``CTRL.OSC_EN`` fallen, until ``osc_busy`` is low
     - ``word_set`` of a WR or BYTE word, per lane, replayed one lane per
       cycle as a BYTE ``osc_word_set``
   * - read VREF tracker
     - ``meas_discard``; ``CTRL.VREF_EN`` fallen, until the tracker has
       taken an edge with the enable low and ``vref_busy`` low
     - the fall of ``CTRL.VREF_EN``
   * - training sequencer
     - ``train_start``
     - ``train_start``, given as ``seq_train_start``

The read VREF tracker needs no other wake. Its holds and the clears of its
accumulators are kept by ``fmp_vref_hold`` on ``clk``, which raises each clear
as a level until the tracker's clock has run one edge. The fall of
``CTRL.VREF_EN`` is kept in ``vref_en_seen_reg`` for as long as the clock is
stopped, so a disable written during a residency still reaches the tracker
in the first cycle after it. For the read-center and oscillator trackers
the wake lasts one cycle when they are idle, so a disable written in a
residency reaches them only with their next wake. A clear of ``CTRL.VREF_EN``
that is set again within one residency is never seen by the tracker, which
keeps its accumulators, while the hold unit still ends every hold on the
rise.

Every enable is high in reset. The enable never falls while the unit's drain
busy is high, which the checker asserts, so every delta is taken exactly
once. The read-center tracker keeps ``rdc_drain_busy`` high while a bit's
delta has been accepted but not answered, so no response is due while it is
stopped. At the discard it clears its staged votes and summed vote, and every
hold except those whose delta was accepted and not yet answered, because
such a delta may still land in the set point that becomes current. Its
accumulated votes, interval and quiet count stay, as for a failed
measurement.

The checker ``fmp_lp_freq_sva`` asserts, for each handshake, a take only in a
request's first cycle, the acknowledge in the next cycle and only then, held
with its request, falling only after it and within the wakeup time, and the
sampled wakeup time held; for the unit, acknowledges only with owner
LOWPOWER and only from NONE or LOWPOWER, the collision rules of cycle 1,
``lp_claim`` with every acknowledge, the two claims never together,
``freq_claim`` held without a gap through a change, the residency budget only
with the data path idle, the tracker enables not rising again in a
residency, ``dfi_init_complete`` rising only with
``dfi_init_start`` and ``init_window`` low and after the stream, low through
a change, high through a refusal, ``cur_fsp`` moving only at a switch after
the drains and never in the cycle after ``delta_busy`` was high, and each
enable high while its drain busy is high and in reset.

Update path
-----------

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``lane_dirty``
     - code file
     - level per lane of the current set point: a change landed in the
       pending copy and has not been batched.
   * - ``lane_inflight``
     - code file
     - level per lane: in the batch of the open window, not yet sent.
   * - ``ca_dirty``, ``ca_inflight``
     - code file
     - the same levels for the CA unit of each channel.
   * - ``lane_queued``, ``ca_queued``
     - code file
     - level per unit: in the batch of the open window and not yet started
       by the stream. The arbiter judges the batch close on these bits.
   * - ``batch_start``
     - arbiter
     - pulse: start a batch. The code file stops taking queued entries,
       lets any read-modify-write in progress finish (at most three cycles),
       then copies the dirty bits into the in-flight bits, clears the dirty
       bits and streams. From that snapshot to the end of the stream no entry
       lands in the pending copy.
   * - ``batch_lanes_only``
     - top
     - level, high while the window is a low-power residency. The snapshot
       then takes the lanes only, and every CA unit keeps its dirty bit and
       its age, because the DRAM holds its CS pins in the residency.
   * - ``apply_busy``
     - code file
     - level: from the cycle after ``batch_start`` until no lane is in flight
       and no beat is in the pipeline. If the budget runs short it stays high
       until ``win_close``.
   * - ``delta_busy``
     - code file
     - register: high from the cycle after a tracker delta is taken through
       the cycle after its ``delta_resp_valid``, so while it is staged,
       queued or in the read-modify-write. The frequency controller holds
       ``cur_fsp`` while it is high.
   * - ``win_lost``
     - arbiter, phyupd engine
     - level: the window has been cut (an acknowledge lost, a ctrlupd
       request dropped under its acknowledge, a frequency change in an open
       PHY or ctrlupd window, or a residency window closing). The code file
       starts no lane from that cycle and withdraws lanes whose first beat
       has not been sent; the lane in progress finishes. The top ORs the
       arbiter's and the phyupd engine's terms.
   * - ``win_close``
     - arbiter
     - pulse: the window ends, or the batch's next queued unit no longer
       fits: ``win_budget`` below ``3 + FMP_APPLY_DRAIN`` with a lane queued,
       or below ``1 + FMP_APPLY_DRAIN`` with only CA units queued
       (measurements are then skipped in that window). Units already started
       finish on their own and take no part in the close, so the CA units
       behind a lane still on the bus are judged at one beat's budget. Every
       queued unit returns to dirty and keeps its age. No lane is ever cut in
       half, because a lane is started only when ``win_budget`` is at least
       ``3 + FMP_APPLY_DRAIN``. A lane's first beat comes three cycles after
       its start decision, and the first beat of a batch at most six cycles
       after ``batch_start``. Every window that opens gets exactly one
       close. A window acknowledged while the stream of an earlier window
       still holds the wait phase gets it when a frequency change or its own
       fall ends the wait, and an initialization window that a set-point
       switch reopens outside the loop phase gets it when it falls.
   * - ``win_lost``
     - top
     - ``phy_win_lost``, ``dfi_ctrlupd_ack`` high with
       ``dfi_ctrlupd_req`` low (the controller dropped an acknowledged
       request), or ``lp_win_open`` falling (a low-power request fell): the
       window was lost in this cycle. The batch ends at once, its unstarted
       lanes return to dirty, and no lane starts. Every lane
       whose first beat has not reached ``m_code_valid`` before this cycle is
       withdrawn from the pipeline and returns to dirty with its age, and a
       first beat (of a lane or from training) due in this cycle is dropped.
       Only the lane in progress sends its remaining beats. Dropping that
       first beat makes ``m_code_valid`` depend on the acknowledge,
       ``dfi_ctrlupd_req`` and low-power request inputs through a few gates,
       which the output and input delays of the constraints leave room for.
       The injector takes the same signal and shuts its command port with it
       (see Measurement path).
   * - ``lane_served``
     - code file
     - pulse per lane, one cycle after the lane's last beat, in the cycle
       ``lane_inflight`` falls.
   * - ``ca_served``
     - code file
     - the same pulse per CA unit, one cycle after the CA word's beat.
   * - ``lane_age``, ``lane_at_max``
     - latency timers
     - age of the oldest unserved change per lane, saturating at
       ``FMP_AGE_SAT``, and the registered flag ``age >= AGE_MAX``.
   * - ``ca_age``, ``ca_at_max``
     - latency timers
     - the same per CA unit, from ``ca_dirty``, ``ca_inflight`` and
       ``ca_served``.
   * - ``latency_err``
     - latency timers
     - pulse: a lane's or CA unit's age reached AGE_MAX unserved.
   * - ``worst_latency``
     - latency timers
     - the largest served latency since reset or the last clear, over lanes
       and CA units.
   * - ``worst_latency_clear``
     - register block
     - pulse in the cycle an APB write of ``WORST_LATENCY.CLEAR`` completes.

Update units. A CA word is an update unit of its own beside the lanes. Unit
``u < NUM_LANES`` is lane ``u`` and unit ``NUM_LANES + c`` is the CA unit of
channel ``c``. A CA unit behaves as a lane with one group. It is made dirty by
an APB write or a dirtying training write of its word in the current set
point, batched at the snapshot (unless ``batch_lanes_only``), withdrawn by
``win_lost``, returned to dirty by ``win_close``, and cleared and made dirty
again by a set-point change or ``fsp_reload`` when its word is valid. A batch
streams the lanes in ascending order and then the CA units, one beat per
cycle. A CA unit is started only when ``win_budget`` is at least
``1 + FMP_APPLY_DRAIN``. A batch of 16 lanes with three words each and four
CA words is 52 beats, and its last beat comes 55 cycles after
``batch_start`` (cycle ``a + 56``) when no landing holds the snapshot. It
fits a phyupd window of 65 cycles, and the default ``T_PHYUPD_TYPE0`` of 67
also covers a snapshot held two cycles by a landing. The beat of a CA word
carries ``m_code_group = 3``, ``m_code_channel = c`` and rank and byte zero.

Age rules. A lane's age starts at zero when the lane goes from clean (neither
dirty nor in flight) to dirty. It counts while the lane is dirty or in flight.
When the lane is served its age is recorded as a latency (``worst_latency``
keeps the largest). If a change landed after the stream read the lane (the
lane is dirty again at the served pulse), the age continues from the cycle
that change landed, which a second counter per lane keeps. A lane returned to
dirty by ``win_close`` keeps its age. A CA unit follows the same rules with
its own counters, and the stream serves at most one unit of either kind per
cycle.

Worst latency. The age of a served lane is held for one cycle after its
``lane_served`` pulse and then compared with the record, so a latency shows
in ``worst_latency`` two cycles after the pulse, three after the last beat.
A clear loads the record with the held age of its cycle instead of zero. The
record is therefore zero in the cycle after the write unless a lane was
served in the cycle before the write, and a lane served in the write cycle
is compared one cycle later as usual. A latency whose last beat came up to
two cycles before the write is kept.

Delta port. The code file has one delta port per tracker (``rdc_delta_*``,
``osc_delta_*``, ``vref_delta_*``), reported as sources RDC, OSC and VREF. A
source holds ``*_delta_valid`` with its fields until ``*_delta_ready``.
``delta_step`` holds nine signed 4-bit steps, code ``k`` in bits ``4k+3:4k``.
``delta_fsp`` is the set point current when the measurement started. The code
file queues deltas and APB code writes in one queue of 16 entries in arrival
order and applies them by read-modify-write with saturation at 0 and 255 when
the stream does not hold the RAM. A delta merges into the youngest queued
entry for the same word when that entry is a delta from the same source and
every merged step still fits in 4 bits; otherwise it is appended. Landing
takes two entries every four cycles; a second entry to the same word takes the
first one's result. A full queue holds ``ready`` low. A delta whose set point
is not current when it is applied, or whose word is not valid, is dropped.
The word number of a set point at or above ``NUM_FSP`` would fall on a word
of another set point, so an entry naming one writes nothing and a delta
naming one is dropped as stale. No
tracker owns a CA word, so a delta naming group 3 is dropped the same way, and
its response is stale without ``delta_resp_cancel``.
Each applied or dropped entry that holds a delta gives one
``delta_resp_valid`` pulse with its source (``delta_resp_source``, 3 bits),
lane, group, ``delta_resp_mask`` (codes with a nonzero step),
``delta_resp_sat`` (codes clamped, zero for a stale entry),
``delta_resp_applied`` and ``delta_resp_stale``. For a merged entry the mask
is the OR of the merged steps. ``delta_resp_cancel`` marks a stale response
for steps that were cancelled or guarded, and keeps ``ERR_STATUS.DELTA_STALE``
clear for it.

``delta_resp_applied`` has the layout of ``delta_step`` and holds, per code,
the new code minus the old one (zero for a stale entry). It is formed in
parallel with the saturation, not from its result: the entry's step for an
unclamped code, and the low four bits of ``0 - old`` or ``255 - old`` for a
code clamped at 0 or 255. Four bits are exact because a clamped step is
smaller than the step asked for. A merged entry gets the applied step of its
summed steps, and the old code is the forwarded result when the entry ahead
wrote the same word. The read-center tracker and the VREF hold leave it unused.

Port order. The code file takes at most one change per cycle: an APB code
write first, then a training write, then one tracker delta. Among the tracker
ports RDC goes before OSC and OSC before VREF, except that a VREF delta passed
over by an RDC or OSC take goes first at the next take (``vref_first_reg``,
cleared when the VREF delta is taken or withdrawn). The VREF port thus waits
behind at most one delta of another tracker, and an RDC or OSC delta behind
at most one VREF delta. RDC keeps its precedence over OSC, and with the VREF
port idle the order is that of the two older ports alone. Each ready depends
on the valids of the ports that can go ahead of it and on ``vref_first_reg``,
never on its own valid.

An APB write to the current set point goes to the pending copy and sets the
lane dirty. An APB write to any other set point goes to both copies. Either
write sets the word's valid bit. ``fsp_valid`` is high for a set point whose every
lane word is valid. The CA words are left out, so a set point stays valid for
firmware that never writes group 3. A CA word is streamed only when its valid
bit is set. When ``cur_fsp`` changes, the dirty bits clear, and one cycle
later every unit with a valid word in the new set point becomes dirty, so the
new record is sent in the next window that carries codes. A ``fsp_reload``
pulse from the low-power and frequency controller, given when a frequency
change targets the set point that is already current, does the same for that
set point.

Masked writes. Each queue entry carries a code mask: the nonzero steps of a
delta, ``ind_mask`` for an APB write, and all ones for a training write. An
entry of a word write whose mask is not full reads the pending copy, and the
active copy too, when it leaves the queue, and merges its masked codes into
both words. Only the copy or copies that the write reaches are written. A
second entry to the same word takes the first one's results for both copies
from the last stage. The RAM reads need no new port, because an entry leaves
the queue only while no stream holds the RAMs.

Cancelled steps. Each queue entry also holds a cancel mask. An APB write
taken for the current set point is marked in the queue's stage
(``stage_cancels_reg``), and in the cycle it is appended every delta entry of
its word in ``stage_match_reg`` adds the write's mask to its cancel mask. The
head waits that cycle if it is such an entry, so the decision rests only on
the entries still queued. A head whose steps are all cancelled leaves as a
cancelled entry. A head with cancelled and live steps is taken twice: the
first take presents the cancelled codes alone, marked cancelled, and leaves
the entry in place with those codes and their steps cleared, and the second
take lands the rest. No delta merges into an entry with cancelled steps, so
a delta that arrives after a cancel is never lost in it. A cancelled entry
reads the RAM like any delta and writes nothing.

Training guard. ``fmp_train_guard`` keeps the set point, the taking lanes and
the groups of the program taken at ``train_start`` while ``train_busy`` and
``train_start_held`` are low, the same condition under which the sequencer
takes ``START``. A start held through a residency adds the lanes and groups of
the registers as they stand when ``seq_train_start`` reaches the sequencer.
The guard outputs (``guard_fsp``, ``guard_lanes``, ``guard_groups``) are zero
unless ``train_busy`` or ``train_start_held`` is high. Programs 0, 1 and 2
guard the BYTE word of their lanes, program 2 because its VREF choice sets
BYTE code 5, so a VREF step is dropped there like any other delta. Program 5
guards group 3 (bit 3 of ``guard_groups``, ``FMP_GUARD_W`` bits) at lane
``c * NUM_RANKS * 2`` of each taking channel, which is one that is enabled in
``CH_EN`` and has a lane set in the program's lanes. Its program and lane
inputs come from the retrain start path in ``fmp_top``. The queue
compares every delta entry (sources RDC, OSC and VREF) and the stage with them
in every cycle and cancels every step of a match, so an entry queued in any
guarded cycle is dropped even if it lands after the program. A head that
matches leaves as cancelled, and the landing stage compares the entry in its
read-modify-write once more, so a delta that left the queue in the cycle
before the guard rose is dropped too. The lookup is a 16-to-1 bit select, a
group select and a 2-bit compare per entry, all from registers.

The checker ``fmp_code_file_drop_sva`` asserts that cancelled codes are codes
of the delta, that a guarded entry has every step cancelled in the next cycle,
that a cancelling write marks the deltas of its word, that the head never
leaves behind such a write, that no delta merges into an entry with cancelled
steps, and that a dropped delta writes nothing and is answered as stale with
no clamp. ``fmp_code_file_sva`` asserts that the VREF port waits behind at
most one take of another tracker port and the RDC and OSC ports behind at most
one VREF take, that a waiting VREF delta is held with its fields, and that
``word_set_fsp`` and ``word_set_codes`` are those of the landed write. It also
asserts that a CA beat goes out as rank 0 and byte 0 of a channel in the build
after at least ``1 + FMP_APPLY_DRAIN`` of budget, that units are streamed in
ascending order with their groups consecutive, that a lanes-only snapshot
leaves no CA unit in flight, and that a delta naming group 3 is stale.
``fmp_train_guard_sva`` asserts that the guard is empty while no program runs,
holds still while one runs except at a held start, only grows, and names only
first lanes of channels when it guards the CA group alone.

Indirect access. ``ind_valid`` is held until the target's done pulse. A code
write is done in the cycle it enters the queue; a code read waits until the
queue is empty and no stream runs, and is done one cycle after the RAM read.
An index with group 3 at a lane that is not the first lane of a channel in the
build, or with a set point at or above ``NUM_FSP``, names no word. The
register block refuses it, and should one reach the
code file it is done at once with zero data and changes nothing. Nothing is
done while ``rst_n`` is low.

Code file parts. ``fmp_code_file`` connects the parts below. The pending and
active copies are two ``fmp_ram_sp`` of ``NUM_FSP * WPF`` words, three tiles
of 256 words by 32 bits each in the large build and flops in the small one.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``fmp_code_file``
     - source selection, the landing read-modify-write with saturation, the
       valid bits and ``fsp_valid``, indirect and training reads, and the
       port order of both RAMs
   * - ``fmp_delta_queue``
     - the update queue of 16 entries with its merge, the code masks, the
       cancels and the guard compare
   * - ``fmp_train_guard``
     - the words that a running training program replaces, placed beside the
       code file in ``fmp_top``
   * - ``fmp_code_stream``
     - batch control, the dirty, in-flight and queued units, the unit issue,
       the withdrawal of units on ``win_lost`` and the beat pipeline to the
       code bus, which training beats share

The signals between ``fmp_code_file`` and ``fmp_code_stream`` are these.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``word_valid``
     - code file
     - valid bit per word, which selects the groups streamed and the units
       made dirty by a set point change.
   * - ``landing_busy``
     - code file
     - level: an entry is leaving the queue or is in the read-modify-write,
       so the snapshot waits.
   * - ``land_dirty_valid``, ``land_dirty_lane``, ``land_dirty_group``
     - code file
     - pulse: a change to the current set point is written to the pending
       copy in this cycle and makes its unit dirty (the channel's CA unit
       for group 3).
   * - ``read_enable``, ``read_addr``, ``read_data``
     - code stream
     - read of the pending copy for a stream beat, whose word returns one
       cycle later. No landing uses the port while a stream runs.
   * - ``active_write``, ``active_addr``, ``active_data``
     - code stream
     - write of a streamed beat to the active copy, in the cycle the beat is
       on the code bus.

Training ports. The training sequencer reads, sends and writes code words
through the code file. Its reads and writes use the update queue and the RAM
port under the same rules as APB, and its beats share the last stage of the
code bus pipeline with the apply stream. Reads, beats and writes accept
group 3 at the first lane of a channel, and a beat of group 3 goes out with
that channel, rank 0 and byte 0.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``train_rd_valid``, ``train_rd_lane``, ``train_rd_group``
     - sequencer
     - read of the pending copy of the current set point, held until
       ``train_rd_done``. Served like an APB code read: when the queue is
       empty, no landing is in progress and no stream runs. While it waits,
       the queue takes no training write or delta. An APB read waiting at the
       same time is served first unless the previous read was also from APB.
   * - ``train_rd_done``, ``train_rd_data``
     - code file
     - pulse with the word, one cycle after the RAM read, at the earliest in
       the cycle after ``train_rd_valid`` rises.
   * - ``train_beat_valid``, ``train_beat_lane``, ``train_beat_group``,
       ``train_beat_data``
     - sequencer
     - one code-bus beat per cycle. The beat appears on ``m_code_*`` in the
       next cycle (latency 1). It changes neither copy. The sequencer sends
       beats only while no apply stream runs, which the checker asserts; a
       beat offered while a stream beat is in the pipeline is dropped.
   * - ``train_wr_*``, ``train_wr_dirty``
     - sequencer
     - whole-word write, valid and ready, queued in arrival order with the
       other changes. With ``train_wr_dirty`` low it writes both copies of
       ``train_wr_fsp``, sets the word's valid bit and dirties no lane. With
       it high it lands exactly as an APB code write: the pending copy and a
       dirty lane for the current set point, both copies for another set
       point.
   * - ``word_set_valid``, ``word_set_lane``, ``word_set_group``,
       ``word_set_fsp``, ``word_set_codes``
     - code file
     - pulse in the cycle a word write from APB or training is written to the
       pending copy, once per write, in any set point. ``word_set_codes`` holds
       the codes the write set: ``IND_MASK`` for an APB write, all nine for a
       training write.
   * - ``word_set_apb``
     - code file
     - with ``word_set_valid``: the write came from APB. It is low for every
       training write, also one with ``train_wr_dirty`` high, which the code
       file queues under a source code of its own (5) so that it lands as an
       APB write.

Measurement path
----------------

The timer bank runs the always-on pacing counter and exports its value as
``pace_count``, from which the retrain scheduler derives its periodic
trigger. A tracker (read-center,
oscillator or VREF, each with its own enable and exponent) is due when its
enable is set and the low ``interval_exp`` bits of the counter roll over to
zero. The due flag stays set until the tracker's ``meas_served`` pulse. The
measurement age counts while any tracker is due, except while
``lowpower_active`` is high, where it holds. It restarts at zero after the
last due tracker is served. The pacing counter never stops. During low power
the ticks still set the due flags, lane ages keep counting, and a flag that
was due before entry keeps its held age afterwards; the timer checker asserts
each of these.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``rdc_meas_go``, ``osc_meas_go``, ``vref_meas_go``
     - arbiter
     - level: the window allows a measurement now. It rises only after a
       cycle in which the window was open with ``win_budget`` of the next
       cycle above zero, so the tracker sees it inside the window unless the
       acknowledge was lost. Held through ``rdc_meas_end``, also after the
       window has closed, so it no longer marks the measurement phase. The
       same for each tracker, one at a time.
   * - ``rdc_meas_end``
     - tracker
     - pulse: the tracker is finished with this window, having measured, failed
       or been refused.
   * - ``rdc_meas_served``
     - tracker
     - pulse: a measurement completed (cleanly or with a read failure); the
       due flag clears. Not given after a refusal.
   * - ``meas_grant``
     - arbiter
     - level: the injector may start sequences. High during the measurement
       phase of a window.
   * - ``win_lost``
     - top
     - unregistered: the window was lost in this cycle, the signal the code
       file takes. ``meas_grant`` of a PHY window still shows this cycle as
       granted, so the injector shuts its port with ``win_lost`` (no
       ``m_cmd_valid`` in this cycle) and a sequence still playing counts as
       lost, which aborts it in the next cycle.
   * - ``seq_req_*``
     - tracker, sequencer
     - a request to play ``slot`` for ``rank`` with ``operand``, held until
       ``seq_req_ready`` (started) or ``seq_refused`` (not started: no
       ``meas_grant``, a length of zero, or too little budget). A rank 0
       request of a measurement requester (RDC, OSC, VREF) needs ``NUM_RANKS``
       times the slot's declared length, so a measurement never spans two
       windows. Every other request needs its own length. ``win_budget`` and
       ``cur_fsp`` are taken in the decision cycle, the answer comes one cycle
       later and the first command three cycles after ``seq_req_ready``.
   * - ``seq_done``, ``seq_ok``
     - injector
     - pulse after the last entry has played and every capture of the
       sequence has been returned or failed; ``seq_ok`` is high if the
       sequence played within its declared length, every capture returned
       cleanly and no read error occurred on an enabled channel while it
       played. A sequence not finished ``LENGTH`` cycles after
       ``seq_req_ready`` is aborted as an overrun; one whose grant falls or
       whose window is lost while it plays is aborted without an error bit.
       The last entry's wait count is ignored.
   * - ``ret_*``
     - injector
     - per channel: an accepted read return, routed by its tag, with the
       expected pattern from the pattern store for the tag's pattern index.
       ``ret_req``, ``ret_rank``, ``ret_kind``, ``ret_fsp`` and
       ``ret_vertical`` are fields of the tag and mean something only with
       ``ret_valid``.
   * - ``inj_busy``
     - injector
     - level: a sequence is playing or a tag is outstanding.
   * - ``refresh_seen``
     - injector
     - pulse: the command monitor of some channel saw a word that matches
       ``REFRESH_MATCH`` under ``REFRESH_MASK`` (a zero mask never matches).

Requesters. The injector takes requests from four requesters, numbered by
``FMP_REQ_*``: RDC 0, OSC 1, TRAIN 2 and VREF 3. When several are valid in the
decision cycle, the lowest number starts. RDC, OSC and VREF are the
measurement requesters of ``MEAS_REQ``, whose rank 0 request is judged against
the length of every rank. Abort, overrun and refusal are the same for all
four.

Vertical entries. ``fmp_seq_player`` registers bit 83 of the head entry beside
``m_cmd_valid`` (``issue_vertical_reg``), and ``m_cmd_vertical`` is that
register gated by the same port enable and channel enables, so it is high only
in a cycle in which ``m_cmd_valid`` is high. A capture pushes the flag into
its tag with the requester and rank, so the routing of a return never depends
on the entry or the PHY after the command left.

The injector's read tags (``fmp_read_tags``) share one store of 16 tags among
the channels, with a read pointer and a count per channel. A tag of 22 bits
holds its vertical flag, requester, rank, set point, kind, pattern index and
expected cycle on a free running counter two bits wider than the latency. The
open and late flags of each channel's head tag are registered a cycle ahead,
so the check of a return is a few gates deep. Every failure on a channel (a
stray, a missing head tag, or ``flush_all`` at an abort) loads the channel's
drop counter with ``LATENCY + TOLERANCE``. While it is not zero, a return
outside the head's range is dropped instead of flagged. A registered flag
mirrors the counter, so the error path gains one gate. The checker
``fmp_cmd_inject_sva`` asserts the loaded length, the countdown, and that a
stray is flagged exactly when no drop window is open or the head tag is
missing. It also asserts that ``m_cmd_vertical`` is never high on a channel
without ``m_cmd_valid``, that no command is sent with ``win_lost`` high, and
that a sequence playing in such a cycle ends without ``seq_ok``.

The read-center tracker plays ``FMP_SLOT_RDC_READ`` once per rank, rank 0
first, on all enabled channels in parallel. It keeps its votes staged per
measurement and commits them only when every sequence of the measurement ended
with ``seq_ok``. Once a bit has stepped it ignores that bit until the step has
been applied to the PHY: the step is landed when a ``delta_resp`` with the
tracker's source carries the bit in ``delta_resp_mask``, and applied at the
next ``lane_served`` pulse of its lane after that. Its vote then restarts at
zero. A response counts for a bit only after the delta carrying that bit's
step has been accepted, so a late response to an older delta cannot end a
newer hold. A measurement is added to the votes only after every delta of the
previous commit has been accepted, and the tracker waits five cycles after the
last ``seq_done`` so the last return has left the sample pipeline. Turning
tracking off clears votes, holds and staged data and restarts the interval at
its minimum; the top keeps the gated clock running until the tracker has seen
the enable fall.

Votes per set point. Every change of ``cur_fsp`` reaches the tracker as the
event ``rdc_fsp_change`` of ``fmp_lp_clock_enables``, which compares
``cur_fsp`` with its value of the cycle before. Outside a residency the event
is a wake, so the tracker sees it at the next edge. In a residency it is held
in an always-on register (``fsp_held_reg``) until a cycle with the enable
high, the drain or the first cycle after the residency. A comparison on the
tracker's own edges would miss a change that is undone while its clock is
stopped, such as two writes of ``CTRL.BOOT_FSP`` before the first switch. At
an edge with ``fsp_change`` high the votes, the staged votes and the summed
vote are cleared, and a measurement that is open then is marked
(``moved_reg``) and discarded at its end like a failed one: it is served and
changes no vote, exponent or quiet count. Frequency changes and
``FSP_SWITCH`` also give ``meas_discard`` in the cycle of the change. A switch
or change to the set point already current leaves ``cur_fsp`` as it is and
clears nothing. Holds are not touched by a set point change: the holds that
``meas_discard`` drops are those it dropped before.

Interval. The summed vote of a measurement is the sum of the channel sums of
the sample pipelines, in which a sample of a bit on hold counts zero. At the
add its size is registered with the exponent in use, and the decide halves,
doubles or counts quiet from them. The share of free bits is found in two
registered stages that run on every edge: for each lane twice its count of
free bits minus nine, or zero for a lane of a disabled channel, and then the
sum over the lanes, which is negative when fewer than half the bits of the
enabled channels are free. The sign taken in the second drain cycle
(``few_free_reg``) is that of the holds in the cycle of the last
``seq_done``. A decide with it set changes neither ``interval_reg`` nor
``quiet_reg``. No hold starts between that cycle and the decide, because
steps are taken only at the decide.

Read VREF tracker
~~~~~~~~~~~~~~~~~

``fmp_vref_tracker`` runs on the gated clock ``vref_clk`` and holds one
``fmp_vref_sample`` pipeline per channel. The per-lane holds and the clears
meant for it are kept in ``fmp_vref_hold`` on the free-running clock, beside
the dirty and in-flight bits of the code file, so that no response, served
report or code write is missed while the tracker's clock is stopped.

Measurement sequencing is that of the read-center tracker: ``FMP_SLOT_VREF_TRACK``
once per rank on all enabled channels, votes staged per measurement,
committed only when every sequence ended with ``seq_ok``, and dropped at a
failure, a refusal, ``meas_discard`` or a set point change. ``meas_end``,
``meas_served``, ``busy`` and ``drain_busy`` have the same meaning. A
measurement is added only after every delta of the previous commit has been
accepted, not only sent, because the holds that those deltas start come back
from ``fmp_vref_hold`` and must be seen by the add and the decision.

Vote pipeline. A return counts when it is routed to ``FMP_REQ_VREF`` with
``ret_vertical`` set and the pattern kind, on an enabled channel, while the
tracker waits for a sequence.

.. list-table::
   :header-rows: 1

   * - edge
     - register
     - content
   * - 1
     - ``early_err_reg``, ``late_err_reg``, ``err_hold_reg``
     - early and late sample against the expected bit (72 bits each), the
       rank, and ``lane_hold`` of the return's two lanes in the cycle of the
       return
   * - 2
     - ``diff_reg``
     - per byte and beat, the nine-bit count of low wrong and high right
       minus the count of low right and high wrong (5 bits, signed)
   * - 3
     - ``vote_reg``
     - per byte, the sum of its four beats (7 bits, -36 to 36), zero for a
       lane on hold
   * - 4
     - ``staged_reg``
     - per lane, the staged vote of the measurement (``FMP_VREF_STAGE_W``,
       saturating)
   * - 5, 6
     - ``channel_sum_reg``, ``sum_reg``
     - sum of the staged votes of each channel (14 bits), then of the
       measurement (16 bits)

A return in the cycle of the last ``seq_done`` reaches the staged votes four
edges later and the summed vote six edges later. The drain of four cycles
after ``seq_done`` covers both, so the add reads final values.

Add and decision. At the add every lane not on hold adds its staged vote to
its accumulator (``FMP_VREF_ACC_W``, saturating at -128 and 127), and the
size of the summed vote is registered. A lane on hold at the add keeps its
accumulator and loses its staged vote. Such votes were taken before its step
of the previous measurement was accepted, so they describe the code before
that step. At the decision a lane not on hold steps up when its accumulator
is at least ``VREF_VOTE.THRESHOLD`` and down when it is at most minus the
threshold, and its accumulator clears. A threshold of zero acts as one. The
steps are loaded into pending up and down masks and sent one lane per cycle
by a round-robin pointer as registered deltas (group BYTE, field 5 of
``delta_step``, set point of the measurement's start).

Clears. ``lane_clear`` clears the accumulator of its lanes, and
``fsp_change`` clears every accumulator and the staged votes and marks an
open measurement (``moved_reg``) so that it is discarded at its end, as
``meas_discard`` does. A clear at the edge of the decision wins, so that lane
does not step. A cleared lane also drops a pending step that is not yet on
the delta port, because the written code or the new set point replaces what
the votes were measured against. A delta already offered stays until it is
accepted. With ``CTRL.VREF_EN`` low and the tracker idle, the accumulators,
staged votes, pending steps and interval state are cleared.

Interval. The free lanes are registered from ``lane_hold`` and ``CTRL.CH_EN``
in the cycle of the last ``seq_done``. The next edge registers the sign of
the count of free lanes minus held lanes of the enabled channels
(``few_free_reg``). A decision with it set leaves ``interval_reg`` and
``quiet_reg`` as they are. Otherwise the exponent in use is halved, doubled
or counted quiet from the registered size, as in the read-center tracker.

``busy`` and ``drain_busy`` are the same register: a measurement is running
or a step is pending or offered. Holds and clears need no tracker clock.

Hold unit. ``fmp_vref_hold`` keeps per lane ``hold_reg``, ``landed_reg`` (the
step landed) and ``taken_reg`` (a stream took the lane after the landing).
``step_valid`` sets the hold and clears the other two. A response of source
``FMP_SRC_VREF``, group BYTE and the lane with mask bit 5, neither stale nor
cancelled and with ``delta_resp_sat`` bit 5 clear, sets ``landed_reg``. A
rise of ``lane_inflight`` while ``landed_reg`` is set sets ``taken_reg``. The
code file reports the landing in the cycle it writes the pending copy, and a
snapshot in that cycle raises the in-flight bit one edge later, so that
stream is counted and reads the new word. A stream that already held the lane
at the landing gives no rise, and its served report leaves the hold.

.. list-table::
   :header-rows: 1

   * - exit
     - signal
     - condition, with the lane on hold
   * - served
     - ``hold_end_served``
     - ``lane_served`` with ``taken_reg`` set
   * - clamp
     - ``hold_end_clamp``
     - own response for the lane with ``delta_resp_sat`` bit 5
   * - drop
     - ``hold_end_drop``
     - own response for the lane, stale or cancelled
   * - write
     - ``hold_end_write``
     - ``word_set_valid`` of the lane, group BYTE, ``word_set_codes`` bit 5,
       ``word_set_fsp`` equal to ``cur_fsp``
   * - set point
     - ``hold_end_fsp``
     - ``cur_fsp`` differs from its value of the cycle before (every lane)
   * - enable
     - ``hold_end_enable``
     - ``cfg_vref_en`` rises (every lane)

A step accepted in the cycle of an exit starts a new hold. A write as in the
table also raises the lane's ``lane_clear``, and a change of ``cur_fsp``
raises ``fsp_change``. Both are registers that stay high until a cycle with
``vref_clk_en`` high, whose tracker edge takes them. ``VREF_STATUS.HOLD`` is
``lane_hold``. The checker ``fmp_vref_hold_sva`` asserts that no step is
accepted for a lane on hold, that a hold starts at each accepted step and
ends exactly at an exit, and that a clear is kept until the tracker's clock
has run. It has one cover point per exit and one for a served report that
leaves a hold.

Synthesized alone with the unit constraints at the slow corner, 360 MHz:

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - registers
     - area (um²)
     - worst slack (ps)
   * - ``fmp_vref_tracker``
     - large
     - 8,094
     - 1,358
     - 1,149
     - 500
   * - ``fmp_vref_tracker``
     - small
     - 1,954
     - 336
     - 270
     - 438
   * - ``fmp_vref_hold``
     - large
     - 388
     - 84
     - 51
     - 1,357
   * - ``fmp_vref_hold``
     - small
     - 76
     - 14
     - 9
     - 1,455

The worst path of the tracker runs from ``cfg_vref_int_max`` to
``interval_exp`` through the clamp of the exponent, port to port. The worst
path between registers of the large build has 1,343 ps of slack.

Oscillator tracker
~~~~~~~~~~~~~~~~~~

``fmp_osc_tracker`` runs on ``osc_clk`` and holds four parts:
``fmp_osc_meas`` sequences the measurement and stages the counts,
``fmp_osc_recip`` computes the reciprocal, ``fmp_osc_filter`` is the filter
pipeline, and ``fmp_osc_need`` keeps the budget of the next measurement on the
free-running clock, because the arbiter and the ctrlupd engine read it while
the tracker's clock is stopped.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``osc_meas_go``, ``osc_meas_end``, ``osc_meas_served``
     - arbiter, tracker
     - as for the read-center tracker. ``osc_meas_served`` follows a
       measurement whose read-back ended (cleanly, failed or with a zero count)
       or any failed sequence, never a refusal before the first sequence.
   * - ``osc_meas_need``
     - tracker
     - free-running clock:
       ``NUM_RANKS * (LENGTH[1] + 3 + LENGTH[2] + 3)`` plus ``OSC_RUN`` with
       no open run, or plus the part of the run still to wait. The three
       cycles per sequence are its request and completion
       (``FMP_TRAIN_SEQ_COST``, as in the training cost). Two register stages
       behind the slot lengths and the run timer, saturating at 65,535, and
       a select on register outputs that shows the need of a fresh run while
       the run state is newer than the stages (see Need and timing).
   * - ``osc_busy``
     - tracker
     - registered: a measurement is running, the run timer counts, counts are
       staged, the reciprocal or the filter holds an entry, a delta is pending
       or sent and not yet answered.
   * - ``osc_drain_busy``
     - tracker
     - registered: counts staged, a walk or arithmetic in progress, a delta
       pending or not yet accepted. Also high, unregistered, in a cycle in
       which ``lowpower_active`` is high, the tracker has not yet seen it and
       a run is open.
   * - ``word_set_valid``, ``word_set_lane``, ``word_set_group``
     - code file
     - pulse: a whole-word write landed; WR and BYTE invalidate the lane's
       channel and rank.
   * - ``meas_discard``, ``lowpower_active``
     - low-power controller
     - a pulse, and a level whose first cycle the tracker must see: either
       discards the open run.
   * - ``osc_pipe_idle``
     - tracker
     - registered: no measurement runs, no count is staged, walked or in the
       arithmetic, no delta is pending, presented or unanswered. An open run
       alone leaves it high. The top ANDs it into the commit point.
   * - ``osc_bank_change``, ``osc_bank_fsp``
     - register block
     - level and mask: set points invalidated by a commit, held by the
       register block until the first cycle with ``osc_clk_en`` high.

Measurement. The sequencer moves through IDLE, CHECK, REQ, PLAY, WAIT, SEAL
and SETTLE. In CHECK it compares ``osc_meas_need`` with ``win_budget`` and
ends without a request when the need does not fit, when tracking is off, or
when the counts of the previous measurement are still staged. Each sequence
is one request held until ``seq_req_ready`` or ``seq_refused``. The run timer
loads ``OSC_RUN`` at the ``seq_done`` of the last OSC_START and counts down
every cycle; WAIT holds the read-back until it reaches zero, and CHECK goes
to REQ at once when the wait of an open run is already over. Counts of kind
oscillator count from the tracker's own requester are written into one
16-bit stage register per channel and rank while the read-back plays. The
last count is staged one cycle before ``seq_done`` at the latest, so SEAL
closes the stage in its one cycle and requests the next OSC_START.
A discard pulse during a measurement marks it failed at its next step.

Bank. While no measurement runs and no counts are staged, a set of operand
registers follows the bank of ``cur_fsp`` (its bit in ``cfg_osc_lv_fsp``): the
bank bit, ``K``, ``COEF``, ``HYSTERESIS`` and ``RATE_MARK``. They stop at the
edge on which a measurement leaves IDLE, which is the edge at which the
sequencer takes its set point, and hold until the walk of its counts has
ended. The reciprocal, the filter, the hysteresis and the interval rule read
only these registers, so the bank multiplexers sit in front of flops and
never inside the divider or the multiplier. A commit while the measurement
runs cannot change its bank or its parameters.

Need and timing. The injector answers a request one cycle after its decision
and gives ``seq_done`` no later than ``LENGTH + 2`` cycles after it, so a
sequence followed by the next request from PLAY uses ``LENGTH + 3`` cycles of
budget, exactly its share of the need. CHECK costs one cycle before the first
decision and SEAL one more between the read-back and the next OSC_START, and
the need's three cycles per sequence leave room for both: in a window sized
exactly to the need, with every sequence at its declared length, the last
sequence of the need still finds its length (twice it for rank 0 of the
large build) in the budget. The unit test checks this with windows sized
exactly to the need.

``fmp_osc_need`` registers the slot lengths, ``OSC_RUN``, the run timer and
the open flag, then adds them into two registered sums, the need of the run
as it was two cycles earlier and the need of a fresh run. The output selects
the first only when the run is open in the current cycle and was open in the
one before, no discard is present, and the sequencer is not in SETTLE. In
every other cycle it selects the fresh run's need. A discard (``meas_discard``,
the first cycle of ``lowpower_active``, or ``osc_bank_change`` for a set point
of the build) therefore shows the fresh need from its own cycle on, also while
the clock is stopped, and a run restarted by the last OSC_START of a
measurement is covered until the stages have seen the reload. A change of a
slot length or of ``OSC_RUN``, found by comparing the inputs with their copies
of the cycle before, shows the largest need in the cycle of the change and the
next one, until the stages hold the new value. The need is then never below
what the next measurement will find, and a longer setting raises it in its
own cycle, where the ctrlupd decision sees it (see Due points). The select
puts the discard terms, the open flags, the SETTLE decode and the compare of
the settings with their copies, all from registers, and two multiplexers in
front of the adder of ``fmp_meas_sched`` and the compare in CHECK, about
fourteen gate levels, and no adder. The checker
asserts the bound in every cycle on the free-running clock.

Arithmetic. After the measurement has ended and every delta of the previous
walk has been answered, a walk visits the staged pairs in ascending order of
``channel * NUM_RANKS + rank``. The reciprocal is a restoring divider with one
17-bit compare and subtract per cycle: it loads the upper half of the held
``K``, which also decides the saturation at 65,535, and produces the
16 quotient bits in 16 cycles, so a pair takes 18 cycles. The filter has six
stages:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - entry registered with ``F``, the loaded flag and both references read
       from the state flops
   * - 1
     - ``D - F``, 17 bits signed
   * - 2
     - 17 x 17 signed product, bits 31:16 kept (the arithmetic shift)
   * - 3
     - ``F + product``, 16 bits (the true sum lies between ``F`` and ``D``),
       or ``D`` for a load
   * - 4
     - rounded taps ``F[15:8] + F[7]`` and ``|F_new - F_old|``
   * - 5
     - per lane: distance to the reference, hysteresis, clamp to -8 to 7

Write-back follows stage 5 and writes ``F`` and, for a load, both
references. Because a pair spends 18 cycles in the reciprocal, at most one
entry is in the filter and no entry can read state that an earlier one has
not yet written. The state is held in flops:
``F`` and a loaded flag per set point, channel and rank (4 x 4 x 2 x 17 bits
in the large build), a 9-bit reference per set point and lane (64 x 9 bits)
and two mark bits per lane (16 x 2 bits), 1,152 bits in all, below the 4,096
bits at which an array moves behind the RAM wrapper. The held bank operands
add 73 flops, the second exponent 5, the fresh run's need 16, and
``osc_pipe_idle`` one.

Deltas and responses. Write-back marks each stepping lane pending with its
4-bit step. A pointer visits the lanes and sends one delta at a time on the
valid and ready port with the walk's set point. An accepted delta is kept as
sent until its ``delta_resp`` (source OSC, group BYTE, mask bit 4). Sending
leaves the reference as it is. The response adds code 4 of
``delta_resp_applied`` to the reference of the walk's set point and the
response's lane, so the reference moves only when and as far as the code
does, whether the step was applied whole, clamped or dropped. No walk starts
while a delta is pending, presented or unanswered, so a lane has at most one
delta in the update path (which its checker asserts), the code file never
merges two oscillator deltas, and the next walk reads references that hold
every applied step.

Limit marks. Each lane has an upper and a lower mark bit, for the current set
point only. A response with bit 4 of ``delta_resp_sat`` set, for a walk whose
set point equals ``cur_fsp``, sets the bit of the step's direction and clears
the other. The direction is the sign bit of the lane's pending-step register,
which still holds the step sent because write-back only happens in a walk and
no walk starts before every response is in. The stale flag is not needed,
since ``delta_resp_sat`` is zero for a dropped delta. A response with a
nonzero applied step and no mark to set clears both bits. Write-back leaves a
lane out of the pending set when its step points toward a set mark bit, which
is one AND term on registered signals (``out_step`` and the marks). The
other lane of the pair is decided on its own bits.

The marks are cleared by reset, by the load of their pair in any set point,
and by a change of ``cur_fsp``, seen as a difference from a copy registered on
the tracker's clock. Invalidation and clearing ``CTRL.OSC_EN`` clear the
loaded flags, so the pair is loaded before it can step again and the load
clears its marks. They need no clear of their own, and a mark set in between
by a late response is cleared with the rest. A set point that changes and
changes back while the tracker's clock is stopped leaves the marks as they
were, which is correct because the codes of that set point cannot change in
the meantime without an invalidating write.

Invalidation. A WR or BYTE ``word_set_valid`` clears the loaded flags of the
lane's channel and rank in every set point. While counts of an ended
measurement are staged or being walked, the clear waits in a per-pair
register until the walk ends, so that measurement is used as computed.
Clearing ``CTRL.OSC_EN`` clears every loaded flag, the stage, the walk, the
pipeline, pending and sent deltas and both interval exponents once the
sequencer is idle. A presented delta is still held until it is accepted.

An edge with ``osc_bank_change`` high clears the loaded flags of every
channel and rank of each set point in ``osc_bank_fsp``. When a bit of a set
point present in the build is set, the same edge also discards the open run
as ``meas_discard`` does. No clear has to wait for a walk here. A commit
needs ``osc_pipe_idle``, and the register block presents the mask from the
cycle after the commit until the tracker's first edge in that time. That
edge is at the latest the second edge of the tracker's clock from the commit
cycle on, however long the clock stays stopped in between, so the mask
arrives before any new count can be staged. The checker asserts that the
pipeline is empty at that edge. From the first cycle of the mask, also while
it waits behind a stopped clock, ``osc_meas_need`` treats the run as closed,
so that the window granted for the next measurement holds a fresh run.

Filter events. Every write-back of a filter entry, an update or a load, is
exported to the retrain scheduler through registers on the tracker's clock
that hold until the next write-back.

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``filt_toggle``
     - inverts at every write-back
   * - ``filt_fsp``, ``filt_ch``, ``filt_rank``
     - set point, channel and rank of the entry
   * - ``filt_taps``
     - ``(F + 128) >> 8`` of the new state, the value the lane references use
   * - ``filt_load``
     - the write-back loaded ``F`` (first count after reset, enable or
       invalidation)

The scheduler compares ``filt_toggle`` with a copy on the free-running clock,
so it sees each event once while the tracker's clock is stopped. The filter
pipeline writes back at most once per cycle. The export adds no logic to any
other path of the tracker.

Commit point. ``osc_pipe_idle`` is registered from the measurement's active
state, the stage, the walk, the reciprocal and filter, and the pending and
sent deltas. Work reaches the pipeline only through a running measurement,
which the flop counts, so the cycle of delay never shows an idle pipeline
that holds work. The flop still reads idle in the first cycle of a
measurement. No commit falls in that cycle, because ``meas_go`` comes only in
a measurement phase, where the arbiter's ``safe_point`` is low. Every term is
also in ``osc_busy``, which keeps the clock running, so the flop reads high
whenever the clock is stopped and a stopped tracker never holds a commit
back. A measurement still running after its
window has closed holds the commit back until it ends.

Interval. The tracker keeps one exponent per bank. A walk that updated a
filter changes the exponent of the held bank once at its end, from the
largest change of that walk and the held ``RATE_MARK``. ``interval_exp`` is
the exponent of the bank of ``cur_fsp``, clamped to ``MIN`` and ``MAX``, in
the same cycle as ``cur_fsp`` and the flags, also while the clock is stopped.
Both exponents are clamped first, and the flag of ``cur_fsp`` then selects
one of the two clamped values. ``cur_fsp`` and ``cfg_osc_lv_fsp`` are register
outputs, so the path from them to ``s_apb_prdata`` (through
``STATUS.OSC_INTERVAL``) is a 4:1 multiplexer of one bit and a 2:1
multiplexer, shorter than the clamp. A path through the flags and the clamp
in series had no slack left in the layout estimate of the large build's
synthesis. The walk uses the same clamped values, selected by the held bank
bit. The bank operands are taken from the current flag, because a
measurement must start on the bank of its own set point.

Training sequencer
------------------

``fmp_train_seq`` runs the six training programs as routines of one
microcode table (``fmp_train_ucode``) over one datapath (``fmp_train_eval``).
It takes the program's registers at ``START`` and connects the parts below.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``fmp_train_ctrl``
     - the sequencer: program counter, phase of the operation, loop counters,
       delay code and VREF, mask of the lanes still to handle; the window,
       sequence, saved-word read and code write handshakes; the divert rules
   * - ``fmp_train_word``
     - the saved words and the lane pipeline that builds beats, code writes
       and results words from them
   * - ``fmp_train_eval``
     - compare, fold, edges and the choice of the VREF point, and the CA
       misses and point values of program 5
   * - ``fmp_train_cost``
     - point counts and the cost
   * - ``fmp_train_results``
     - the results store

Every operation that touches lanes handles all taking lanes in turn, one per
cycle, so a sweep point costs one sequence per rank whatever the number of
lanes. The saved words sit in a ``fmp_ram_sp`` of two words per lane (the
swept RD, WR or CA word and the BYTE word).

Program 5 (CA training) works on one word per channel. Its taking lanes are
the lanes ``c * NUM_RANKS * 2`` of the channels that exist, are enabled in
``CH_EN`` and have any lane set in ``LANES``, so every lane operation below
handles one CA word (group 3) per taking channel, and the error bit and the
results of a channel sit at that lane.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``train_req``
     - sequencer
     - level: the saved words are read and the cost is known; the program
       waits for its window. Falls in the cycle ``train_end`` pulses.
   * - ``train_go``, ``win_budget``
     - arbiter
     - level: the training phase of the window (initialization included);
       held until ``train_end``. The fit is decided in its first cycle.
   * - ``train_end``
     - sequencer
     - pulse: the program no longer needs the window (refused, done or
       aborted, last restore beat sent), also after ``train_go`` fell early.
   * - ``train_rd_*``
     - sequencer, code file
     - one saved-word read at a time, held until ``train_rd_done``.
   * - ``train_beat_*``
     - sequencer
     - one code-bus beat per cycle, gated with ``train_go`` at the output.
   * - ``train_wr_*``
     - sequencer
     - whole-word writes after ``train_end``, valid held until ready;
       ``train_wr_dirty`` only after a lost window, or in program 5 when a
       rank may be left in command-bus training.
   * - ``train_busy``
     - sequencer
     - level: from the cycle after ``train_start`` until the program has
       ended, its writes accepted and its results stored.
   * - ``train_clean``
     - sequencer
     - level: the last program that ended was started, fit its window, ran
       without an abort and failed no taking lane or channel. It changes
       only in the cycle ``train_busy`` falls, and a start refused at its
       checks leaves it low.
   * - ``train_relative``
     - start mux
     - level, taken with the program: program 5 sweeps ``CA_TRACK.SPAN``
       either side of each code in use instead of ``TRAIN_RANGE``. Other
       programs ignore it.
   * - ``cfg_ca_span``, ``cfg_ca_step``
     - registers
     - the active ``CA_TRACK.SPAN`` and ``STEP``, taken at the start.
   * - ``train_drain_busy``
     - sequencer
     - level: a request, read, beat, write or result-store access is in
       flight, a pulse is still high, or an indirect read of target 4 waits.
   * - ``train_wake``
     - sequencer
     - ``train_start`` or an indirect read of target 4, for the clock enable.

Microcode
~~~~~~~~~

An instruction is 35 bits. The table is a constant case statement with two
read ports, the current instruction and the next one, so that a sequence that
follows is requested without an idle cycle.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - op
     - operation, below
   * - 5:4
     - group
     - code group of a read, beat or write
   * - 14:6
     - mask
     - codes replaced in the word of a beat or write
   * - 16:15
     - src
     - value of the replaced codes: delay point, VREF, center of the bit,
       chosen VREF of the lane
   * - 20:17
     - slot
     - sequence slot of PLAY
   * - 22:21
     - mode
     - capture of PLAY (none, compare, mode register), fold of FOLD (bit,
       lane), choice of PICK (single, lane, rank, CS codes), points of
       VSTART, VREF field of STORE
   * - 24:23
     - operand
     - operand of PLAY: zero, VREF, restore VREF of the rank. A BEAT with
       operand 1 sends the codes outside its mask at their centers.
   * - 25
     - restore
     - a failed lane gets its saved word; a failed PLAY marks its rank
   * - 26
     - windowed
     - a lost window (``train_go`` low) diverts to the program's tail
   * - 27
     - abortable
     - ``dfi_init_start`` diverts to the program's restore
   * - 34:28
     - target
     - loop head of FOLD and PICK

.. list-table::
   :header-rows: 1

   * - Operation
     - Cycles
     - Action
   * - SAVE
     - per lane, until done
     - read the group of every taking lane into the saved words
   * - FIT
     - until ``train_go``
     - raise ``train_req`` once the cost is known; in the first cycle of
       ``train_go`` go on, or to the refusal routine if the cost exceeds the
       budget outside initialization or the set point has moved since
       ``START``
   * - VSTART, DSTART
     - 1
     - load the VREF or delay loop; clear the best point or the edges
   * - BEAT
     - one per lane
     - send a beat per taking lane (two-stage lane pipeline: saved word and
       selected lane, then the built word)
   * - PLAY
     - ``R * (LENGTH + 3)``
     - play the slot once per rank; the request of the first rank waits until
       the last beat has left, and in a restore until that beat has reached
       the PHY
   * - FOLD
     - 1
     - fold the point's misses into the edges, step the code, loop
   * - PICK
     - 5
     - run the choice pipeline, step the VREF, loop
   * - ENDWIN
     - 1, or 4 after a beat
     - pulse ``train_end`` once the last beat has reached the PHY
   * - WRITE
     - 3 or more per lane
     - write the result or saved word of every taking lane
   * - STORE
     - 4 per lane
     - write the three results words of every taking lane
   * - DONE
     - 1
     - pulse the error bits of the failed lanes and release

Routines. Each program is a routine: SAVE of its groups, FIT, then the sweep
(program 3 plays slot 8 first, program 5 slot 10), the restore beats (and
program 3's restore VREF_WRITE or program 5's CA_EXIT), ENDWIN, WRITE, STORE
and DONE. The descriptor of a program gives
its entry, its restore and its tail (the ENDWIN after the restore) and the
shape used by the cost. The refusal routine is ENDWIN and DONE.

.. list-table::
   :header-rows: 1

   * - Program
     - Sweep body
     - Restore
   * - 0, 1
     - BEAT BYTE (code 3 or 2 = point), PLAY slot 3 or 4, FOLD per lane
     - BEAT BYTE with the lane's center
   * - 2
     - per VREF: BEAT BYTE (code 5 = VREF), DSTART; per point: BEAT RD (all
       codes), PLAY slot 5, FOLD per bit; PICK per lane
     - BEAT RD centers, BEAT BYTE with the chosen VREF
   * - 3
     - PLAY slot 8; per VREF: PLAY slot 7 (VREF), DSTART; per point: BEAT WR,
       PLAY slot 6, FOLD per bit; PICK per rank
     - BEAT WR centers, PLAY slot 7 with the restore VREF
   * - 4
     - BEAT RD (all codes), PLAY slot 5, FOLD per bit
     - BEAT RD centers
   * - 5
     - PLAY slot 10; per point: BEAT CA (codes 0 to 6), PLAY slot 11, FOLD
       per bit; PICK single; per point: BEAT CA (codes 7 and 8, the others
       at their centers), PLAY slot 11, FOLD per bit; PICK of the CS codes
     - BEAT CA centers, PLAY slot 12

Divert rules. A windowed operation that sees ``train_go`` low, outside a
sequence handshake, marks the program lost and aborted and jumps to the tail,
whose WRITE then sends the saved words with ``train_wr_dirty`` set. An
abortable operation that sees ``dfi_init_start``, or a sweep sequence that is
refused or ends without ``seq_ok``, marks the program aborted and jumps to the
restore, which sends the saved words. A sequence in progress is always waited
for. Slot 8 is windowed but not abortable, so the saved DRAM VREF is known
before an abort, and the restore VREF_WRITE is skipped only when slot 8 did
not complete. A request is shown to the injector only while ``train_go`` is
high and is then held until its answer; a request not yet shown when the
window is lost is withdrawn and counts as refused.

A beat is on the code bus in the cycle after the sequencer sends it, and a
window lost in either cycle drops it (``win_lost``). ``train_go`` comes from
the phyupd engine's registered state and shows the loss one cycle later. A
beat has therefore reached the PHY only when ``train_go`` is still high two
cycles after it, and ENDWIN and the first request of a restore PLAY wait for
that cycle, so a dropped restore beat diverts the program to its tail.
Program 3's restore VREF_WRITE checks ``train_go`` only up to its first
request, and its ENDWIN does not check it, so a window lost after the last
restore beat has reached the PHY fails only the ranks whose VREF_WRITE was
not played and keeps the restored codes.

Program 5 plays CA_EXIT after its restore beats, because the DRAM takes the
exit through the codes just restored. Slot 10 and the patterns are windowed
and abortable, so a failed sequence or ``dfi_init_start`` leads to the
restore, which sends the saved words and still plays every exit. CA_EXIT has
the restore flag, so a failed exit moves on to the next rank. The sequencer
keeps one ``exit_ok`` flag per rank, cleared at the start and set when the
rank's CA_EXIT ends with ``seq_ok``. Unless every rank has it at the end,
``ca_unknown`` is high: DONE fails every taking channel, STORE sets results
bits 16 and 18, and WRITE sends the saved words with ``train_wr_dirty`` set,
so the next window's batch carries them. A window lost before the exits
leads there through the tail. One lost during an exit keeps the edges of
the sweep in the results.

Datapath
~~~~~~~~

Compare. Every routed return of the TRAIN requester with kind pattern is
compared while a compare PLAY runs: a bit misses when any of its four center
samples differs from the expected pattern. The misses of both bytes are
registered per channel and then ORed into a 144-bit miss vector by lane
(channel, rank of the return, byte). A mode-register return of the lowest
enabled channel is kept as the rank's DRAM VREF.

Fold. At FOLD a bit passes when it has no miss (FOLD per lane: when no bit of
its lane missed); the registered misses and those still in the adder both
count. A passing bit sets its left edge at its first pass and its right edge
at every pass. The miss vector clears.

CA misses. In program 5 the miss vector takes, for the CA lane of each
channel, bits 0 to 6 of byte 0 of every capture on any rank as CA0 to CA6,
and the OR of those seven bits, registered in the compare stage, as the CS
code of the capture's rank. So a CA bit passes a point only when it passed on
every rank, and a CS code when all seven bits passed on its rank. With one
rank, code 8 never passes and is left out of every beat, write and failure
test.

Point values. In an absolute sweep every code of a point takes the point
code. A relative sweep of program 5 steps a 9-bit signed offset from
``-SPAN`` by ``STEP`` (a step of zero counts as one), and each code's point
value is its saved code plus the offset, clamped to 0 and 255. The word
builder adds the offset to the saved word for the beats, and
``fmp_train_eval`` keeps the saved CA word of each channel and registers the
nine sums of each channel every cycle, so the edges it records are codes. The
offset moves only at FOLD and DSTART, several cycles before the next fold reads
the sums.

Choice. PICK runs five stages: the width of every bit (``right - left + 1``,
zero without a pass), the minimum of three bits, the lane minimum together
with the minimum of the taking lanes of each channel and rank, the minimum
over the channels of each rank, and the take: a lane takes the
point when it is the first VREF point, when the mode is single, or when its
lane minimum (mode lane) or its rank's minimum (mode rank) is strictly larger
than the best so far. A taking lane copies its edges, pass flags, minimum and
VREF into the best point. The CS pick of program 5 copies codes 7 and 8 only,
so the best point holds the CA edges of the first sweep and the CS edges of
the second.

Words. The selected lane's best edges and VREF are registered with the saved
word, and the word is built in the next stage: masked codes replaced by the
point, the VREF, the center ``(left >> 1) + (right >> 1) + (left & right & 1)``
or the chosen VREF; a failed lane with the restore flag keeps its saved word.
The CS beats of program 5 carry CA0 to CA6 at their centers when all seven
passed, and at their saved values otherwise.

Cost. ``fmp_train_cost`` divides each range by its step with an 8-step
restoring division (a step of zero gives 256 points) and adds seven cost
terms. A relative sweep divides ``SPAN`` by ``STEP`` and counts
``2q + (2r >= STEP) + 1`` points from the quotient ``q`` and remainder ``r``.
For program 5 the terms give
``R*S10 + 2*D*(C + R*S11 + 8) + C + 8 + R*S12``, where ``C`` is the number
of taking channels, ``D`` the points and ``S10`` to ``S12`` the slot lengths
plus three. A zero length of slot 10, 11 or 12 refuses the program at its
start. Each term takes 20 cycles: its operands are registered, multiplied by
shift and add over 17 cycles, and added to the sum in two 20-bit halves. A
17x17 multiplier or a 40-bit adder in one cycle does not meet the clock at the
slow corner. The cost is ready 150 cycles after ``START``, and ``train_req``
waits for it and for the saved words.

Results. ``fmp_train_results`` stores ``NUM_FSP * NUM_LANES * 3`` words at
``(fsp * NUM_LANES + lane) * 3 + k``. STORE writes reach it one cycle after
they are built and have the port; an indirect read of target 4 issues when no
write is in progress and is done one cycle after the RAM read.

Results of program 5 are stored at the channel's lane: word 0 holds the left
edges of codes 0 to 8, word 1 the right edges (zero for a code without a pass
and after an abort), word 2 the program, bit 16 (fail) and bit 18
(CA_MODE_UNKNOWN).

DRAM VREF state. The sequencer keeps two flags per rank, cleared when a
program starts: ``vref_saved`` (slot 8 of the rank ended with ``seq_ok``) and
``restore_ok`` (the restore VREF_WRITE of the rank ended with ``seq_ok``). For
program 3 ``vref_unknown`` is the inverse of ``restore_ok``, and for the other
programs it is low. It replaces the failure mark of a cut restore, so a lost
window, a skipped or cut restore and a restore that did not end cleanly all
take one path: DONE fails the taking lanes of the rank, and STORE sets results
bits 16 and 17 and writes the rank's saved DRAM VREF from ``fmp_train_eval``
when ``vref_saved`` is set, or zero. With ``vref_unknown`` low the reported
VREF is ``restore_vref``, the operand of the restore VREF_WRITE. Both flags
are read only after the restore, so the sweep needs no further state.

Timing. The request of a sweep sequence rises in the cycle after its last beat
is sent. A request and its sequence take at most the declared length plus three
cycles: the decision cycle, ``seq_req_ready``, and ``seq_done`` after the
last return. A rank's following request rises with the ``seq_done`` of the
previous one. A delay point costs its beats, its sequences and three cycles
(two waiting for the last beat, one for FOLD), so the specified eight per point cover the fixed steps
(FIT, VSTART, DSTART, the last PICK, ENDWIN and the two cycles in which the
last restore beat reaches the PHY). Program 5 has two sweeps of
``D`` points, whose spare cycles cover its second DSTART and PICK.

The checker ``fmp_train_seq_sva`` asserts beats and sequence requests only
while ``train_req`` is high, beats only with ``train_go``, requests raised
only with ``train_go``, held requests, reads and writes, saved-word reads
before ``train_req`` and code writes after it, ``train_req`` held until a
single ``train_end`` pulse, and, for a program started in a window,
``train_end`` within its cost of the decision. It also asserts that a results
word with bit 17 set has bit 16 set and program 3, that one with bit 18 set
has bit 16 set and program 5, that reads, beats and writes name group 3 at a
channel's CA lane exactly when program 5 runs, that program 5 requests slots
10 to 12 only, that ``train_clean`` changes only as ``train_busy`` falls
and is never high with a training error, and that a program in which
``train_go`` fell within two cycles of a beat (outside initialization) ends
lost and aborted, with its code writes dirty. ``fmp_train_wait_sva``
asserts that the wait flag is a single pulse, once per waiting start, and that
the count stays at zero while a frequency change owns the interface.

Start wait. ``fmp_train_wait``, in ``fmp_top`` on the free-running clock,
measures the wait of a start for its window and raises ``err_train_wait`` for
``ERR_STATUS.TRAIN_WAIT``. It sits outside the sequencer because the wait
starts at the ``START`` write, which a sequencer stopped in a residency sees
only after the residency. A ``train_start`` pulse from the register block with
neither ``train_busy`` nor ``train_start_held`` high starts the wait. The wait
ends at the first cycle of ``train_go``, or when ``train_busy`` falls after it
was seen high (a program refused at its start). A 20-bit saturating counter
counts the cycles with the owner neither LOWPOWER nor CTRLUPD and without
``train_go``, and is held at zero while the owner is FREQ. The bound is built
from the active copies in three register stages, one adder level each: the
larger of the two phyupd windows, ``T_RETRY_GAP + T_CTRLUPD.MAX``,
``4*T_PHYUPD_RESP + T_PHYMSTR_RESP`` and the read term; then two partial sums;
then the bound. The read term is the number of saved-word reads, counted from
``TRAIN_CTRL.LANES``, ``CTRL.CH_EN`` and ``PROGRAM`` in the cycle of the
start, times the constant ``P``. Program 5 reads one word per enabled channel
with a lane set. One compare of the counter against the
registered bound, once per start, sets the error pulse in the next cycle.

Retrain scheduler
-----------------

``fmp_retrain`` runs on ``clk`` and is never gated. It keeps a CA reference per
set point and channel, makes channels due for CA training, and owns the start
path of the sequencer: ``start_pulse``, ``start_program``, ``start_lanes`` and
``start_relative`` drive ``fmp_lp_freq``, ``fmp_train_wait``,
``fmp_train_guard`` and ``fmp_train_seq``.

.. list-table::
   :header-rows: 1

   * - signal
     - to or from
     - meaning
   * - ``fw_start``, ``fw_program``, ``fw_lanes``
     - from the register block
     - pulse and registers: ``TRAIN_CTRL.START``, ``PROGRAM`` and ``LANES``.
   * - ``train_busy``, ``train_start_held``, ``train_clean``
     - from the sequencer and the clock enables
     - level: a program runs while either of the first two is high.
       ``train_clean`` is sampled in the first cycle both are low.
   * - ``filt_*``
     - from the oscillator tracker
     - filter events, see the oscillator tracker.
   * - ``word_set_valid``, ``word_set_apb``, ``word_set_fsp``,
       ``word_set_lane``, ``word_set_group``
     - from the code file
     - an APB write of a CA word retakes its reference.
   * - ``pace_count``
     - from the latency timers
     - register: the pacing counter.
   * - ``start_pulse``, ``start_program``, ``start_lanes``, ``start_relative``
     - sequencer, training wait, guard, clock enables
     - the start path.
   * - ``retrain_active``
     - arbiter, register block
     - register: a retrain is presented and its program has not ended.
   * - ``fw_held``
     - register block
     - level: a firmware start is held, and the cycle it is presented.
   * - ``due``, ``disarmed``, ``strikes``, ``busy``, ``nofit``
     - register block
     - register: ``RETRAIN_STATUS`` and ``STRIKE_COUNT``. ``due`` shows the
       current set point.
   * - ``err_retrain``, ``err_retrain_late``, ``err_config``
     - error status
     - pulse: ``ERR_STATUS.RETRAIN``, ``RETRAIN_LATE`` and ``CONFIG``.

References. Each entry holds the last filtered taps of rank 0, a signed drift
(``FMP_CA_DRIFT_W`` bits, saturating) and two flags. After reset an entry has
no reference. A clean end of program 5 that took the channel (firmware or
retrain) or an APB write of the CA word marks the entry for a retake and
clears its drift, and the next filter event of rank 0 of that set point and
channel takes the reference. An update event adds the change of the taps to
the drift. A load event only replaces the stored taps and keeps the drift, so
a reload after an invalidation carries the drift measured so far. Events of
other ranks are ignored. The event is registered first, and the entry is
written in the next cycle.

Due. An entry becomes due when tracking is on and its channel is enabled in
``CH_EN``, and one of these holds: it has no reference; it has a reference,
no retake pending and ``|drift| >= CA_TRACK.DRIFT`` (registered per entry);
it belongs to the current set point and ``req_set`` names its channel; it
belongs to the current set point and the periodic tick comes. The tick is
high one cycle in every ``2^MAX_EXP`` cycles of ``pace_count``, from a
registered mask, and never with ``MAX_EXP`` of 0. A due bit is kept until a
clean end of program 5 on its channel and set point, and every due bit is
cleared while ``CA_TRACK_EN`` is low or the channel is disabled. A disabled
channel is never due, because the sequencer would not take it.

Start path. With nothing presented, the start path is ``fw_start``,
``fw_program`` and ``fw_lanes`` combinationally and ``start_relative`` is low,
so a block with tracking off behaves as before. A retrain is decided in a cycle
with tracking on, no pending cost check, ``nofit`` low, the backoff count at
zero, no program in flight, nothing held, the sequencer idle and no
``fw_start``, when some due channel of the current set point is armed and
enabled. In the next cycle the scheduler presents program 5, every lane of
those channels and ``start_relative`` high, with one cycle of
``start_pulse``, and holds them until the program ends. A program ends in the
first cycle with ``train_busy | train_start_held`` low after it has been high
for that start.

A firmware start written while a retrain is presented (from its
``start_pulse`` cycle to its end cycle) is held with the ``PROGRAM`` and
``LANES`` of the write. In the cycle after the retrain's end it is presented
with one ``start_pulse``, ``start_relative`` low and the held values, which
stay until its own program ends. A second start while one is held, and a start
while a held start's program runs, are ignored, as a start during a firmware
program has always been. A start written in the end cycle of a presented
program is presented in the next cycle in the same way, because the sequencer
would have taken it then. A firmware start that is passed through starts a
program in flight for the scheduler, so a retrain waits for its end.

End of a program. A clean end of a retrain clears the due bits of its
channels in the set point it started in, marks their references for a retake
and clears their strikes. Any other end of a retrain (failed, aborted, or
refused for cost) adds a saturating strike to each of its channels and loads
the backoff count with ``RETRAIN.BACKOFF``. A channel whose strikes reach
``RETRAIN.STRIKES`` is disarmed and ``err_retrain`` pulses once. A disarmed
channel keeps its due bit and is not started until ``arm_set`` clears its
strikes and its disarm. A clean end of a firmware program 5 also clears the
due bits and retakes the references of the channels it took.

Request age. A 24-bit count runs while any channel of the current set point
is due and is cleared when none is. When it reaches ``RETRAIN_AGE.MAX``,
``err_retrain_late`` pulses once, and not again until the count has been
cleared.

Cost check. ``commit_done`` starts a check of the largest retrain against
``T_PHYMSTR_WINDOW``. It captures ``SPAN``, ``STEP``, the window and the
lengths of slots 10 to 12, divides ``2 * SPAN`` by ``STEP`` (restoring, one
bit per cycle), adds the point at offset zero and multiplies the point count
by ``C + R * S11 + 8`` (shift and add, one bit per cycle), with C the build's
channels, R its ranks and S the slot length plus 3. The cost
``R * S10 + 2 * D * (C + R * S11 + 8) + C + 8 + R * S12`` is compared in a
last cycle, about 20 cycles after the commit. A cost above the window, or a
``STEP`` of zero, sets ``nofit`` and pulses ``err_config``. ``nofit`` is kept
until a commit that fits, and no retrain is decided while it is set or a
check runs. Before the first commit ``nofit`` is low.

Timing. Every output is a register or the start multiplexer with a register
select. The longest paths are the entry write (a 16:1 read of 19 bits, an
11-bit add and the saturation) and the 30-bit add of the multiplier.

Clock gating
------------

The trackers and the sequencer run on clocks from ``fmp_clock_gate``, with the
enables of the low-power and frequency-change controller. Outside a
residency the enable of a tracker is the OR of its due flag, its ``meas_go``
and its own ``busy`` output. ``busy`` is a register of the unit and is high
whenever an event from the always-on logic can still arrive for it (a queued
request, an outstanding sequence, a delta not yet accepted, a step not yet
applied), so no pulse is lost while the clock is stopped. In a residency the
clock runs only for the unit's drain, and the events meant for a stopped unit
are held and given to it after the residency (see the low-power and
frequency-change controller). Reset enables every gated clock.

The input ``test_enable`` of ``fmp_top`` drives the test enable of all three
gates (the SE pin of the ICG cell), which opens a gate whatever its enable,
so that scan chains through the gated units can be shifted. It is low in
functional mode. The enables do not see it, and neither do the residency
counters, which count the enables.

The RTL model of ``fmp_clock_gate`` latches the enable while ``clk`` is low and
drives ``gclk`` as a continuous AND of ``clk`` and the latch, so both edges
happen in the same time step before any nonblocking update. A flop on a gated
clock therefore takes the value that a flop on ``clk`` held before the edge,
as the ICG cell does, and the enable registers that change at an edge act only
on the next one. The clock-gate unit test checks this cycle by cycle in the
simulator and in Verilator (``make test-unit-verilator``), and ``make elab``
reads the model with the race rules of synthesis. The gated clock must never be
produced by a nonblocking assignment or a register, which would delay its edge
past the updates of the ``clk`` domain.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``formal/`` with all its tasks,
``JOBS`` proofs side by side with the arbiter's first, and CI runs it; a task
that fails or does not finish fails the target. The
phyupd proof is described with the phyupd engine above.
Each file sets a small configuration through assumptions and leaves every
other input free.

Every proof assumes ``rst_n`` low in the first cycle and leaves it free after
that, so a reset of any length, one cycle included, can come in any cycle. A
configuration that a proof holds fixed can take a new value in the cycle after
a reset cycle, as the active copies do when they are reset. A value sampled in
a reset cycle predates the clear of the registers. A property that reads a
value of the cycle before is therefore not checked in the cycle after a reset
cycle, unless the harness clears that value together with the unit's
registers. The ctrlupd proof keeps the request's history through reset, as the
engine does.

.. list-table::
   :header-rows: 1

   * - file
     - properties
     - result
   * - ``fmp_ctrlupd.sby``
     - acknowledge only in cycles 1 to ``T_CTRLUPD.MIN`` of a fresh request,
       only after a claim with work and owner NONE and no PHY request in the
       request; acknowledge low by cycle ``T_CTRLUPD.MAX``, after the release
       and without request; acknowledge only while CTRLUPD owns the
       interface; ``err_ctrlupd`` exactly for a request low under the
       acknowledge, an unacknowledged request that fell before
       ``T_CTRLUPD.MIN``, or a request still high in the 16th cycle with the
       acknowledge low; in that cycle the claim and ``ctrlupd_req_live`` are
       low, and afterwards the request raises no claim, acknowledge or error
       until it falls; ``ctrlupd_req_live`` equal to the request otherwise;
       an acknowledge only with ``ctrlupd_work`` high in the decision cycle
       too, where ``ctrlupd_room`` equals the room of the claim cycle.
       ``MIN`` 1 to 6, ``MAX`` up to 24, the arbiter modelled as a grant in
       the edge after the claim, with PHY and frequency owners free.
     - proved unbounded (PDR), BMC to depth 40, covers reached in depth 30,
       among them the release-bound error, an acknowledge with ``MIN`` of 3
       and a claim dropped in its decision cycle for want of work
   * - ``fmp_latency_timers.sby``
     - ``worst_latency`` equal in every cycle to a reference that takes each
       served unit's age as its latency, shows it three cycles after the last
       beat, and after a clear keeps only what shows from the cycle after the
       write; ``pace_count`` up by one in every cycle. Two lanes and a CA
       unit, at most one unit served per cycle, every other input free.
     - proved unbounded (PDR), BMC to depth 20, a clear between two serves,
       a record kept by a clear and a CA unit served at an age above 2
       reached in depth 12
   * - ``fmp_latency_timers_ages.sby``
     - every age zero in the cycle after its unit was clean or in reset, up
       by at most one per cycle otherwise, the redirty count never above the
       age; the at-max flags and ``latency_err`` as the ages of the cycle
       before give them. Two lanes and a CA unit, ``AGE_MAX`` and every unit
       input free.
     - proved by k-induction (smtbmc with Yices, depth 3), BMC to depth 12,
       a CA unit at ``AGE_MAX`` alone and a CA unit served dirty again
       reached by depth 6
   * - ``fmp_lp_freq.sby``
     - one low-power handshake: a take only while allowed, with the
       acknowledge low, in the request's first cycle or, behind a release
       tail, in its second cycle in time for an acknowledge by cycle
       ``T_LP.RESP``; the acknowledge rising exactly one
       cycle after a take and no later than cycle ``T_LP.RESP``; held until
       its request first falls; a request neither taken nor waiting behind a
       release (as one refused at the hard age) never taken before it falls;
       low within the wakeup time sampled when it rose, whatever the stream
       does; the sampled wakeup time reported
       through the residency; the drain count equal to the cycles the
       acknowledge has been high; ``proto_err`` exactly for a request raised
       over a high acknowledge; the residency flags; outputs low after
       reset. An eligible request taken in its first cycle unless its
       acknowledge is high. ``fmp_lp_admit`` against the PHY engine, with the
       owner, the claims and the hard-age condition free: every request with
       the owner NONE, no ctrlupd claim or rising ctrlupd request, no PHY
       request, no frequency change and ``hard_age`` low eligible whatever the
       PHY acknowledges do; none eligible under ``hard_age`` or with another
       owner; the release tail exactly when the old owner's requests and live
       acknowledges are low. ``T_LP.RESP`` 2 to 5, wakeup times 2 to 6, every
       other input free.
     - proved unbounded (PDR), BMC to depth 40, eight covers reached by
       depth 8, among them a request admitted beside an acknowledge with no
       request
   * - ``fmp_upd_arbiter.sby``
     - one owner with the ctrlupd, low-power, frequency and training claims;
       owner left only for NONE; PHY requests only from NONE with no
       controller request; commit point; batch, measurement grant and
       training only in an owned window, training never beside a batch or a
       measurement; no batch after a frequency change in a PHY or ctrlupd
       window; a measurement go rising only after a cycle with the window
       open and budget left for the next cycle; releases only to the owner's
       engine; owner NONE in the cycle after the last owned cycle of a PHY or
       ctrlupd handshake; ctrlupd shown as owner only from its acknowledge;
       no go rising for a tracker or the sequencer still busy, nor for a
       tracker while the sequencer is busy; a measurement
       phyupd only with ``hard_age`` high, a phymstr only with it or an
       escalation, a code-batch phyupd only with it, a refresh or a dirty CA
       unit; a dirty CA unit raising a code-batch phyupd (or a phymstr going
       first) in every cycle with the interface free and ``upd_ready`` high;
       a phymstr only on the policy's ``esc_wanted``. The whole
       due point, against a model that registers the point over the free
       trackers one cycle ahead: the first measurement of a window is the
       first ready tracker of that point and follows a decision cycle in
       which the scheduler's ``need_sum`` was at most the cycles left; each
       further tracker of the point starts in the cycle after the one before
       ends, while the window is open, not closed or released, has more than
       ``FMP_RELEASE_MARGIN + 4`` cycles left and meets no frequency change;
       no tracker outside the point starts in its window. Two lanes, one
       rank, one CA unit, the ctrlupd window and cut assumed only with its
       acknowledge high, and a low-power request counted in
       ``ctrl_request`` unless ``hard_age`` is high or a CA unit is dirty. Exactly one ``win_close`` per window taken
       (PHY, ctrlupd, low-power and initialization windows, a reopened
       initialization window included): every close ends a window that was
       taken, and no grant ends with one still open. For this the phyupd
       engine's last-cycle flag is assumed never to come in a window cycle,
       and the ctrlupd window never to meet its cut or open after one.
     - proved unbounded (PDR), BMC to depth 30 (ABC bmc3), covers of a
       measurement phyupd and of a training phymstr raised over a refused
       low-power request reached by depth 5, of a ctrlupd window that
       runs all three measurements of one point by depth 7, and of the
       close of a window acknowledged in the wait phase on a frequency
       change and on its fall, and of a reopened initialization window
   * - ``fmp_upd_arbiter_policy.sby``
     - the policy alone, two lanes and a CA unit, with ages that behave as
       ``fmp_latency_timers_ages.sby`` proves and the configuration free in
       every cycle: ``esc_wanted`` with ``retrain_active`` high and no
       escalation only while every dirty or in-flight unit's age is below
       ``AGE_HARD - T_PHYMSTR_RESP - FMP_PHYMSTR_HANDSHAKE`` (no pending unit
       when that is zero or less); ``meas_wanted`` only while every dirty
       unit's age is below ``AGE_HARD - (T_PHYUPD_RESP +
       max(T_PHYUPD_TYPE[MEAS_TYPE], T_RETRY_GAP) + 8)``, both limits taken
       from the configuration of the same cycle; ``code_wanted`` whenever a
       CA unit is dirty with ``upd_ready`` and ``phy_free`` high. Every other
       input free.
     - proved by k-induction (smtbmc with Yices, depth 6), BMC to depth 20,
       a firmware program wanted with a unit over the retrain limit reached
       in step 3 and a retrain wanted with a unit pending in step 9
   * - ``fmp_meas_sched.sby``
     - the scheduler alone, two ranks, every input free except that the
       start comes outside the measurement phase: ``need_sum`` equal in
       every cycle to the sum of the needs (``NUM_RANKS * LENGTH + 12`` for
       the read-center and VREF slots, ``osc_meas_need + 12``) of the trackers
       that were due, not busy and not settling in the cycle before, each
       need taken from the configuration of the cycle before that;
       ``need_valid`` and the ready flags as the model has them; ``point_go``
       outside initialization only with a ready tracker of the point and the
       sum within the cycles left; a point neither started outside
       initialization nor shown valid with ``need_sum`` below the need of
       one of its trackers in the same cycle; one go rising at a time and
       only in the measurement phase. ``point_hold`` is free, and a held
       point keeps its trackers while the sum follows their needs.
     - proved unbounded (PDR) except the need bounds, BMC to depth 20
       (ABC bmc3) with the bounds, a point of all three measurements that
       fits reached by depth 4 and a held point that keeps a tracker no
       longer free and leaves out one now free by depth 3. The bounds and
       their two helper invariants (the registered need against its copy,
       and the sum against the need of the cycle before) are compiled into
       the BMC task alone, because PDR does not decide the invariants, so
       the bounds are shown to depth 20 only.

   * - ``fmp_retrain.sby``
     - the scheduler of a two-channel, one-rank, one-set-point build, with a
       sequencer model that takes a start when idle, is busy from the next
       cycle and ends freely: a start presented while a program runs is only
       a firmware start passed on (which the sequencer ignores); a
       ``start_relative`` start is program 5; a firmware start written while
       a retrain is presented keeps ``fw_held`` high until the retrain ends
       and is presented in the next cycle with the program and lanes of its
       write; with tracking never on, the start path equals the firmware
       start in every cycle. Every other input free.
     - proved unbounded (PDR) in seconds, covers of a retrain start, of a held
       start presented after a retrain and of a disarm reached by depth 26
       (the cost check that runs when tracking is turned on holds starts
       back for about 20 cycles)

The age and policy proofs use k-induction with Yices, because PDR does not
decide their arithmetic invariants (the redirty count below the age, the flag
pipeline against ages that grow by one per cycle) in reasonable time. The
arbiter's proof leaves the ages free and takes the retrain raise rule from the
policy's proof through ``esc_wanted``.

The sequencer's clock (``u_seq_clock_gate``) runs while ``train_busy``,
``train_drain_busy`` or ``train_wake`` is high, so the ``START`` pulse and an
indirect read of the results store always reach it, and it keeps running
until its last write has been accepted and its pulses have fallen.
