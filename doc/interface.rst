Formia-PHY interface specification
==================================

Formia-PHY keeps the delay codes of an LPDDR5/5X PHY centered while the die
heats and the supply moves. It measures drift through the DRAM with
firmware-defined command sequences, decides new codes, and writes them to the
PHY's code register file only inside a window in which the memory controller
has given up the interface. It is configured over APB3 and signals errors on
one interrupt line.

This manual specifies what is seen at the ports of ``fmp_top`` and at its
registers, for every unit of the block, so that the block can be verified
from it alone. Where it and another document disagree, this manual decides.

Builds
------

Both builds are the same RTL with different parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
     - Meaning
   * - ``NUM_CHANNELS``
     - 4
     - 1
     - x16 channels
   * - ``NUM_RANKS``
     - 2
     - 1
     - ranks per channel
   * - ``NUM_FSP``
     - 4
     - 2
     - frequency set points
   * - lanes
     - 16
     - 2
     - ``NUM_CHANNELS * NUM_RANKS * 2``

The small build is compiled with ``FMP_BUILD_SMALL`` defined, which changes
only the parameter defaults. There is one clock, ``clk`` (the DFI clock,
360 MHz), which also clocks APB. Every input is sampled and every output
changes on its rising edge. In the cycle-by-cycle rules below, "cycle n" is the
n-th rising edge at which a condition holds, and "within N cycles" means no
later than the N-th cycle after the reference cycle.

Ports
-----

Widths are given for the large build and, where they differ, for the small
build in parentheses. Per-channel buses pack channel ``c`` in bits
``W*c+W-1:W*c``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 12 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - DFI clock, 360 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, synchronized inside the block.
   * - ``test_enable``
     - in
     - 1
     - Scan enable of the clock gates. Must be low in functional mode. While
       it is high the clocks of the read-center tracker, the oscillator
       tracker, the read VREF tracker and the training sequencer run in every
       cycle, so that a scan chain through these units can be shifted, and
       the function of the block is not specified. It does not change the
       clock enables, so ``RDC_CG_LOW``, ``OSC_CG_LOW``, ``VREF_CG_LOW`` and
       ``SEQ_CG_LOW`` still count the cycles in which the enables are low.
       It bypasses no reset and selects no scan chain.
   * - ``s_apb_psel``
     - in
     - 1
     - APB3 select.
   * - ``s_apb_penable``
     - in
     - 1
     - APB3 enable (access phase).
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB3 write.
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid in the cycle ``pready`` is high. Zero otherwise.
   * - ``s_apb_pready``
     - out
     - 1
     - Access phase ends.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Transfer refused, valid with ``pready``.
   * - ``irq``
     - out
     - 1
     - Level. OR of the ``ERR_STATUS`` bits enabled in ``ERR_IRQ_EN``.
   * - ``dfi_phyupd_req``
     - out
     - 1
     - PHY-initiated update request.
   * - ``dfi_phyupd_type``
     - out
     - 2
     - Update type, valid and constant while ``dfi_phyupd_req`` is high.
       Zero otherwise.
   * - ``dfi_phyupd_ack``
     - in
     - 1
     - Controller acknowledge of the update.
   * - ``dfi_ctrlupd_req``
     - in
     - 1
     - Controller-initiated update request.
   * - ``dfi_ctrlupd_ack``
     - out
     - 1
     - Acknowledge. Raised only when the block has work for the window.
   * - ``dfi_phymstr_req``
     - out
     - 1
     - PHY-master request (escalation and retraining).
   * - ``dfi_phymstr_ack``
     - in
     - 1
     - Controller acknowledge of the PHY-master request.
   * - ``dfi_lp_ctrl_req``
     - in
     - 1
     - Low-power request for the command path.
   * - ``dfi_lp_ctrl_wakeup``
     - in
     - 4
     - Wakeup time code of ``dfi_lp_ctrl_req``.
   * - ``dfi_lp_ctrl_ack``
     - out
     - 1
     - Low-power acknowledge for the command path.
   * - ``dfi_lp_data_req``
     - in
     - 1
     - Low-power request for the data path.
   * - ``dfi_lp_data_wakeup``
     - in
     - 4
     - Wakeup time code of ``dfi_lp_data_req``.
   * - ``dfi_lp_data_ack``
     - out
     - 1
     - Low-power acknowledge for the data path.
   * - ``dfi_init_start``
     - in
     - 1
     - Frequency change request.
   * - ``dfi_frequency``
     - in
     - 5
     - Target frequency, valid while ``dfi_init_start`` is high.
   * - ``dfi_init_complete``
     - out
     - 1
     - The PHY is ready at the current frequency.
   * - ``m_code_valid``
     - out
     - 1
     - Code bus beat.
   * - ``m_code_channel``
     - out
     - 2
     - Channel of the beat.
   * - ``m_code_rank``
     - out
     - 1
     - Rank of the beat.
   * - ``m_code_byte``
     - out
     - 1
     - Byte of the channel.
   * - ``m_code_group``
     - out
     - 2
     - Code group: 0 RD, 1 WR, 2 BYTE, 3 CA.
   * - ``m_code_data``
     - out
     - 72
     - Nine 8-bit codes of the group.
   * - ``m_cmd_valid``
     - out
     - 4 (1)
     - Per channel, a command word is sent in this cycle.
   * - ``m_cmd_data``
     - out
     - 256 (64)
     - Per channel, the 64-bit command word.
   * - ``m_cmd_vertical``
     - out
     - 4 (1)
     - Per channel, the command of this cycle asks for vertical samples
       (see Command injection).
   * - ``m_cmd_wrdata_valid``
     - out
     - 4 (1)
     - Per channel, write data belongs to the command of this cycle.
   * - ``m_cmd_wrdata``
     - out
     - 288 (72)
     - Per channel, four beats of 18 bits of write data.
   * - ``s_mon_valid``
     - in
     - 4 (1)
     - Per channel, the PHY's command path sent a word in this cycle.
   * - ``s_mon_data``
     - in
     - 256 (64)
     - Per channel, the word sent (injected or from the controller).
   * - ``s_rd_valid``
     - in
     - 4 (1)
     - Per channel, a read return arrives in this cycle.
   * - ``s_rd_center``
     - in
     - 288 (72)
     - Per channel, four beats of 18 center samples.
   * - ``s_rd_early``
     - in
     - 288 (72)
     - Per channel, the early edge-monitor samples.
   * - ``s_rd_late``
     - in
     - 288 (72)
     - Per channel, the late edge-monitor samples.

Lanes, code words and read data
-------------------------------

A lane is one byte of one channel for one rank, numbered
``lane = (channel * NUM_RANKS + rank) * 2 + byte``. The large build has lanes
0 to 15, the small build lanes 0 and 1. A lane has nine bits (DQ0 to DQ7 and
DMI) and three code groups of nine 8-bit codes. Code ``k`` of a group sits in
bits ``8k+7:8k`` of the 72-bit word. In the RD and WR groups code ``k``
belongs to DQ bit ``k`` and code 8 to DMI. The BYTE group holds these codes:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Changed by
   * - 0
     - read DQS delay
     - training
   * - 1
     - read gate coarse
     - training
   * - 2
     - read gate fine
     - training
   * - 3
     - write leveling
     - training
   * - 4
     - write DQ byte delay
     - oscillator tracker, training
   * - 5
     - read VREF
     - read VREF tracker, training
   * - 6
     - edge-monitor offset
     - firmware
   * - 7
     - VREF monitor offset
     - firmware
   * - 8
     - spare
     - firmware

A code word is addressed by set point, lane and group. Its indirect index is
``fsp * 64 + lane * 4 + group``. A larger code moves the sampling point later.

The command/address (CA) bus of a channel is shared by its ranks and has one
chip select per rank. Its delay codes form code group 3 (CA), which holds one
word per channel and set point:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
   * - 0 to 6
     - CA0 to CA6
   * - 7
     - CS of rank 0
   * - 8
     - CS of rank 1, unused with one rank

The CA word of channel ``c`` is named by group 3 at the lane of the channel's
rank 0 and byte 0, lane ``c * NUM_RANKS * 2`` (lanes 0, 4, 8 and 12 in the
large build, lane 0 in the small build). Its indirect index is therefore
``fsp * 64 + (c * NUM_RANKS * 2) * 4 + 3``. Group 3 exists at no other lane,
and an index that names it elsewhere is refused (see Registers). On the code
bus the CA word of channel ``c`` is one beat with ``m_code_group`` 3,
``m_code_channel`` c, ``m_code_rank`` 0, ``m_code_byte`` 0 and the whole word
on ``m_code_data``.

A CA word is held in the pending and active copies beside the lane words, has
a valid bit of its own and is written under ``IND_MASK`` as any word. It is
changed only by APB code writes and by training program 5, because no tracker
sends deltas to group 3. CA words take no part in a set point's record:
``STATUS.FSP_VALID`` covers the lane words only, so a set point whose CA words
were never written is still valid.

A read return and a write-data beat group are 72 bits: four beats of 18 bits.
Beat ``b`` sits in bits ``18b+17:18b``. Within a beat, bits 8:0 are byte 0
(DQ0 to DQ7, then DMI0) and bits 17:9 are byte 1, so bit ``k`` of byte ``y``
in beat ``b`` is bit ``18b + 9y + k``.

Port timing
-----------

The controller, the PHY and the APB bridge hold their ends of every port in
registers of ``clk``, clocked when ``clk`` reaches the block's own ``clk``
pin. The block leaves them the following shares of the period (2,778 ps).

.. list-table::
   :header-rows: 1

   * - Ports
     - Outside the block
   * - every input but ``clk``, ``rst_n`` and ``test_enable``
     - changes no earlier than 2% (56 ps) and settles no later than 30%
       (833 ps) of the period after the rising edge
   * - every output
     - 30% of the period before the next rising edge, for the wire and the
       setup time of the far register; the output holds its old value for
       at least 2% of the period after the edge

A path from an input to an output of the same cycle therefore has 40% of the
period inside the block. ``rst_n`` may change at any time, because it is
sampled only by the reset synchronizer (see Reset). ``test_enable`` is held
low in functional operation and is not timed.

Reset
-----

``rst_n`` is sampled at the rising edge of ``clk`` by a synchronizer of two
flip-flops, which asserts and releases the internal reset at a rising edge.
Every other register is reset synchronously by it, so a change of ``rst_n``
reaches no output before the next rising edge. ``clk`` must run while
``rst_n`` is low. A low pulse takes effect once a rising edge samples it low,
so a pulse of at least two periods always takes effect.

In the table below, cycle R is the first rising edge at which ``rst_n`` is
sampled low, and cycle Q the first at which it is sampled high again. An edge
that samples ``rst_n`` while it changes can take either value, so R or Q can
be one cycle later than the change of ``rst_n`` suggests.

.. list-table::
   :header-rows: 1
   :widths: 16 28 26 30

   * - Cycle
     - Registers and inputs
     - ``s_apb_pready``, ``s_apb_pslverr``, ``s_apb_prdata``
     - Other outputs
   * - R, R + 1
     - working, inputs taken
     - as in operation
     - as in operation
   * - R + 2
     - reset, inputs ignored
     - low
     - as in operation
   * - R + 3 to Q + 1
     - reset, inputs ignored
     - low
     - reset values
   * - Q + 2
     - working, inputs taken
     - low
     - reset values
   * - from Q + 3
     - working
     - as in operation
     - as in operation

A transfer that completes in cycle R or R + 1 takes effect before the
reset. No transfer completes in cycles R + 2 to Q + 2, and no port accepts one
while the registers are reset. An APB transfer waits in its access phase
through the reset and is taken in cycle Q + 2, so cycle Q + 3 is its first
access cycle (see Registers). The same holds for a transfer whose setup phase
is in cycle Q + 2. At their reset values every DFI output is low, including
``dfi_init_complete``, and so are ``m_code_valid``, ``m_cmd_valid``,
``m_cmd_wrdata_valid`` and ``irq``. With ``rst_n`` low at power-up, R is the
first rising edge of ``clk``, and the outputs are not specified before cycle
R + 3.

After reset every register holds its reset value and every active copy of a
shadowed register equals its reset value. Every lane and CA unit is clean, no
word of the code store is valid, votes, holds, filter states and due flags are
clear, no CA reference is held, every strike count is zero, no channel is
disarmed, no training start is held, and the block is in initialization: the
interface owner is FREQ (``STATUS.OWNER`` reads 5) and ``dfi_init_complete``
is low until firmware sets ``CTRL.INIT_DONE`` (see Initialization and
frequency change). RAM contents are not reset and read back undefined until
written.

Registers
---------

APB transfers follow APB3. Every register answers in its first access cycle
(``pready`` high with ``penable``), except ``IND_CTRL``: a write that sets
``WRITE`` or ``READ`` holds ``pready`` low until the addressed store has taken
the access. A code word write waits while the update queue is full, which
lasts at most until the apply stream of the open window ends. A command table
or pattern read waits while a sequence reads the table, at most one entry
time. A write of ``CTRL`` or of a ``SLOT`` word waits while a ctrlupd
request is being decided or served (see ctrlupd), and completes no later than
cycle ``T_CTRLUPD.MAX + 17`` of that request. ``prdata`` is zero for writes and refused transfers.

A transfer is refused with ``pslverr`` high in its last access cycle, and
then changes no state (a refused read returns zero), in these cases:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Transfer
   * - unmapped address
     - any read or write
   * - ``paddr[1:0]`` not zero
     - any read or write
   * - register whose every field is read only (``ID``, ``BUILD``,
       ``STATUS``, ``LANE_STATE``, ``VREF_STATUS``, ``CA_STATE``,
       ``RETRAIN_STATUS``, ``STRIKE_COUNT``)
     - write
   * - ``SAT_LANE`` n with n at or above the number of lanes
     - read or write
   * - ``IND_CTRL`` with ``WRITE`` and ``READ`` both set
     - write
   * - ``IND_CTRL`` with ``IND_ADDR.TARGET`` from 5 to 15
     - write setting ``WRITE`` or ``READ``
   * - ``IND_CTRL`` with ``IND_ADDR.INDEX`` out of range: command table
       index 256 or more, pattern index 16 or more, code index whose set point
       is at or above ``NUM_FSP``, whose lane is at or above the number of
       lanes, or whose group is 3 at a lane other than the rank 0, byte 0
       lane of a channel (the same rule for training results, except that
       group 3 is refused at every lane there)
     - write setting ``WRITE`` or ``READ``
   * - ``IND_CTRL.WRITE`` to target 3 (active codes) or 4 (training results)
     - write
   * - ``IND_CTRL.WRITE`` to target 0 (command table) or 1 (pattern store)
       while ``CTRL.RDC_EN``, ``CTRL.OSC_EN`` or ``CTRL.VREF_EN`` is set or
       training runs
       (``STATUS.TRAIN_BUSY``)
     - write
   * - ``FSP_SWITCH.GO`` while ``CTRL.INIT_DONE`` is set, or with
       ``FSP_SWITCH.FSP`` at or above ``NUM_FSP``
     - write setting ``GO``
   * - ``CTRL`` with ``BOOT_FSP`` at or above ``NUM_FSP``
     - write

An ``IND_CTRL`` write that sets neither bit is accepted and does nothing.

Commit rule. Every timer and threshold register (those marked shadowed in the
map below) has a programmed copy, which software reads and writes, and an
active copy, which the logic uses. Writing 1 to ``COMMIT`` requests a commit.
``COMMIT`` reads 1 until the commit cycle, the first cycle in which the
interface owner is NONE (or the block is in initialization with no frequency
change in progress), no PHY-initiated request is raised, no ctrlupd acknowledge
is being decided (see ctrlupd), no sequence plays, no
read tag is outstanding, no apply stream runs and the oscillator pipeline is
idle. The pipeline counts as idle from the cycle after the oscillator tracker
has no measurement in progress, no count left to compute and no delta left
to send, and the update path has answered every delta that the tracker sent.
An open oscillator run between measurements does not hold a commit back. In
the commit cycle every active copy takes the programmed value as it stood at
the start of the cycle, so a write completing in the same cycle waits for the
next commit. Legal ranges are listed in the map as limits. A value
outside its range is stored and read back as written, and the block's
behaviour with it is not specified.

Non-shadowed registers take effect in the cycle after the write completes,
except ``SLOT`` n, which a sequence reads at its start, and the refresh,
rank and operand masks, which are read per command.

Concurrent events on one register resolve as follows. A w1c write and a
hardware set of the same bit in the same cycle leave the bit set. A ``wc``
write and a count in the same cycle leave the count at zero. Reads return the
value at the start of the access cycle.

.. include:: regmap.rst

Interface ownership
-------------------

At most one of ctrlupd, phyupd, phymstr, low power and the frequency change
owns the DFI interface at a time. ``STATUS.OWNER`` shows the owner of the
access cycle, except that FREQ shows from cycle 2 of a frequency change. A
handshake owns the interface from its first owned cycle through its last
owned cycle, as listed below, and the owner is NONE from the cycle after the
last owned cycle until another handshake takes the interface.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Handshake
     - First owned cycle
     - Last owned cycle
   * - phyupd, phymstr
     - cycle 1, in which the request rises, or the first cycle of a hold over
       an acknowledge that is high while no handshake of its kind is open
       (see DFI handshakes)
     - the first cycle after cycle 1 with request and acknowledge both low,
       the last cycle of the wait for the acknowledge to fall when that wait
       reaches the response time, or the last cycle of a hold that raises no
       request
   * - ctrlupd
     - the cycle in which ``dfi_ctrlupd_ack`` rises
     - the first cycle after that with request and acknowledge both low, or
       the last cycle of the wait for the request to fall when that wait
       reaches its bound (see ctrlupd)
   * - low power
     - the cycle in which the first acknowledge rises
     - the first cycle with both acknowledges low (see Low power)

A controller request that the block does not acknowledge owns nothing, and
``STATUS.OWNER`` reads NONE in the cycles before ``dfi_ctrlupd_ack`` rises.
Work that a unit still does after its window has closed (read returns, the
filter, deltas) does not hold the owner. Such a unit is busy, and the block
starts no new work in it until it has finished. No measurement starts
between a program's first and last action in its window.

The block raises ``dfi_phyupd_req`` or ``dfi_phymstr_req`` only while the
owner is NONE and no controller request is high. While the hard-age
condition holds (see Low power), a low-power request does not count as high
here, and a ctrlupd request past its release bound (see ctrlupd) never does.
The block
acknowledges a controller request only while the owner is NONE or, for the
second low-power request, LOWPOWER. Collisions resolve as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Situation
     - Outcome
   * - ``dfi_ctrlupd_req`` rises in the cycle ``dfi_phyupd_req`` or
       ``dfi_phymstr_req`` rises, or while either is high
     - ctrlupd is not acknowledged. The controller drops it after
       tctrlupd_min and the PHY request goes on.
   * - ``dfi_lp_ctrl_req`` or ``dfi_lp_data_req`` rises in the cycle a PHY
       request rises, or while it is high and unacknowledged
     - low power is not acknowledged. The controller must still answer the
       PHY request within its response time and may request low power again
       afterwards.
   * - a low-power request while a PHY window, an acknowledged ctrlupd or a
       frequency change is open
     - not acknowledged
   * - a low-power request while lanes are dirty, none has reached
       ``AGE_HARD``, no CA unit is dirty and no request is raised
     - acknowledged within tlp_resp. Dirty lanes are applied during the
       residency once the data path is idle.
   * - a low-power request whose decision cycle finds a dirty lane at
       ``AGE_HARD`` or older, a dirty CA unit, a due measurement phyupd or a
       waiting training phymstr (hard-age rule, see Low power)
     - not acknowledged. The request owns nothing and holds off no PHY
       request, so the PHY request is raised while it is high. The
       controller must answer it within its response time while it
       holds the low-power request.
   * - ``dfi_init_start`` rises while a PHY request is raised and
       unacknowledged
     - the request is withdrawn with no error and the frequency change is
       served, with tinit_start counted from the withdrawal. The retry gap
       applies to the withdrawn kind.
   * - ``dfi_init_start`` rises while ``dfi_ctrlupd_req`` is high and not
       acknowledged
     - ctrlupd is not acknowledged, no error is set, and the frequency
       change is served.
   * - ``dfi_init_start`` rises while a PHY window or an acknowledged ctrlupd
       is open
     - ``ERR_STATUS.LP_PROTOCOL``. The window's lane in progress finishes,
       the window closes, and the change is then served with tinit_start
       counted from the handshake's last owned cycle. The lane in progress is
       the one whose first beat was sent before the first cycle with
       ``dfi_init_start`` high. The close is the cycle in which the block's
       request (phyupd, phymstr) or ``dfi_ctrlupd_ack`` falls, no later than
       eight cycles after ``dfi_init_start`` rose or, for a phymstr window
       that runs a training program, once its restore has ended.
   * - ``dfi_init_start`` rises while a low-power request is acknowledged
     - ``ERR_STATUS.LP_PROTOCOL``. The change is deferred until both
       low-power requests and acknowledges are low, and tinit_start is
       counted from the first cycle in which they are.
   * - a phyupd or phymstr acknowledge in the cycle the block withdraws
     - no window opens. The block waits for the acknowledge to fall, for at
       most ``T_PHYUPD_RESP`` (phyupd) or ``T_PHYMSTR_RESP`` (phymstr)
       cycles from the withdrawal cycle. An acknowledge still high then sets
       ``ERR_STATUS.PROTOCOL`` and ends the handshake (see DFI handshakes).
       An acknowledge that rises after the withdrawal cycle is an
       acknowledge with no request.
   * - an acknowledge with no request, or a controller request dropped while
       acknowledged
     - ``ERR_STATUS.PROTOCOL`` (phyupd, phymstr), ``ERR_STATUS.CTRLUPD`` or
       ``ERR_STATUS.LP_PROTOCOL``. The event is ignored and the handshake
       returns to idle. A window in progress finishes its lane and closes.
       A PHY acknowledge with no request holds off no low-power request,
       which is decided as if the acknowledge were low.
   * - a low-power request whose decision cycle is the cycle in which the
       block claims ``dfi_ctrlupd_req`` for an acknowledge or the cycle after
       it (the two cycles before ``dfi_ctrlupd_ack`` would rise)
     - low power is not acknowledged. ctrlupd is served, unless its work has
       gone in the second of these cycles (see ctrlupd).
   * - ``dfi_ctrlupd_req`` and a low-power request rise in the same cycle with
       the owner NONE
     - ctrlupd is served and low power is not acknowledged. Low power is
       not acknowledged either when the block has no work for the ctrlupd.

DFI handshakes
--------------

Every limit below is the active copy of its register. Cycle 1 of a handshake
is the first cycle its request is high.

phyupd
~~~~~~

The block raises ``dfi_phyupd_req`` for two kinds of work, each with its own
type: code batches with ``PHYUPD_SEL.CODE_TYPE`` and measurements with
``PHYUPD_SEL.MEAS_TYPE``. A code-batch phyupd carries only the code batch and
a measurement phyupd carries only measurements. All four types are legal for
either kind. ``dfi_phyupd_type`` is constant while the request is high.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Rule
   * - 1
     - ``dfi_phyupd_req`` rises with ``dfi_phyupd_type`` = N.
   * - 1 to ``T_PHYUPD_RESP``
     - An acknowledge in any of these cycles opens the window. Cycle ``a``
       is the first cycle with ``dfi_phyupd_ack`` high.
   * - ``a`` to ``a + T_PHYUPD_TYPE[N] - 1``
     - The window is open. The request falls no later than cycle
       ``a + T_PHYUPD_TYPE[N]``, so the request is high after the
       acknowledge for at most ``T_PHYUPD_TYPE[N]`` cycles. Code bus beats
       and injected commands fall only in cycles with request and acknowledge
       both high.
   * - after the request falls
     - The controller drops the acknowledge within ``T_PHYUPD_RESP`` cycles,
       the first cycle with the request low being the first of them. The
       owner returns to NONE in the cycle after the first cycle with both
       low. An acknowledge still high in the last of these cycles sets
       ``ERR_STATUS.PROTOCOL`` in the next cycle, and the handshake ends as if
       the acknowledge had fallen in that last cycle, so that it holds off no
       other handshake. The retry gap then applies to phyupd.
   * - ``T_PHYUPD_RESP + 1`` with no acknowledge yet
     - Withdrawal: the request is low in this cycle. A code-batch phyupd sets
       ``ERR_STATUS.PHYUPD_TIMEOUT`` and a measurement phyupd sets
       ``ERR_STATUS.MEAS_TIMEOUT``. An acknowledge from this cycle on opens no
       window. The block waits for the acknowledge to be low, under the same
       limit as after a window, and then raises no phyupd for
       ``T_RETRY_GAP`` cycles.

The acknowledge must stay high until the request has fallen. An acknowledge
that falls while the request is high is a protocol error
(``ERR_STATUS.PROTOCOL``). The lane in progress, whose first beat was sent
before the first cycle with the acknowledge low, finishes on the code bus. No
other beat is sent from that cycle on, and the unsent units of the batch
return to dirty with their original age. The request stays high through the
last beat of that lane and falls in the third cycle after the first cycle
with the acknowledge low, or earlier when the window ends, so within four
cycles.

A request is never raised while its acknowledge is high, so an acknowledge
left high from an earlier handshake is never taken for the answer to a new
request. Work that falls due while an earlier handshake still owns the
interface waits for that handshake's last owned cycle, the first with request
and acknowledge both low. A new phyupd rises in the second cycle after it and
a new phymstr in the third. A controller request that rises in between is
served first, and the waiting work is kept.

The hold below applies only to an acknowledge that is high while no
handshake of its kind is open: one left high after its handshake ended at
the response bound, or one raised with no request. When a phyupd is due while
such a ``dfi_phyupd_ack`` is high, the owner becomes PHYUPD and the request is
held back. If the acknowledge falls,
the request rises in the next cycle and is answered as usual, by an
acknowledge that rises again. If the acknowledge is still high in the
``T_PHYUPD_RESP``-th cycle of the hold, no request is raised,
``ERR_STATUS.PROTOCOL`` is set, the owner returns to NONE and the retry gap
applies.

A code-batch phyupd is raised when a unit's age reaches ``AGE_HARD``, or, from
``AGE_SOFT`` with ``CTRL.REFRESH_ALIGN_EN`` set, within four cycles after the
command monitor of any channel shows a refresh (see Command monitor). It is
also raised at once while any CA unit is dirty, whatever its age (see Ages and
latency). A measurement phyupd is raised when the measurement age reaches
``MEAS_AGE_HARD``, but only while every dirty unit's age is below
``AGE_HARD - (T_PHYUPD_RESP + max(T_PHYUPD_TYPE[MEAS_TYPE], T_RETRY_GAP) + 8)``,
so that a measurement window, or its withdrawal and retry gap, never delays a
code batch past its bound. The limit is taken with the active copies of the
cycle in which the request rises. After a change of the active ``AGE_HARD``,
``T_PHYUPD_RESP`` or ``T_PHYMSTR_RESP``, or of
``max(T_PHYUPD_TYPE[MEAS_TYPE], T_RETRY_GAP)``, no measurement phyupd and no
retrain's phymstr is raised in the first seven cycles with the new value, nor
while a ``COMMIT`` waits for its commit point.

Window lengths. A code-batch window ends with its batch. The request falls in
the fourth cycle after the last beat of the batch when that beat is sent in
cycle ``a + 9`` or later, and in cycle ``a + 13`` at the latest otherwise.
When the code stream is idle as the window opens, the first beat is sent in
cycle ``a + 5``, or one or two cycles later while a change is landing in the
pending copy.

A batch of all 16 lanes with all three words valid and the four CA words is
52 beats. With its first beat in cycle ``f``, the last is in cycle ``f + 51``
and the request falls in cycle ``f + 55``. The whole batch fits the start rule
when ``T_PHYUPD_TYPE[CODE_TYPE]`` is at least ``f - a + 60``, which is 65
cycles with the first beat in cycle ``a + 5`` and up to 67 with a landing. The
default ``T_PHYUPD_TYPE0`` of 67 covers both, so such a window sends every
unit and holds the interface for 60 to 62 cycles from the first acknowledged
cycle to the request falling, within the specification's window limit of 64
cycles. A shorter limit leaves the CA words that do not fit dirty for a later
window. With a limit of 64 and the first beat in cycle ``a + 5``, for example,
the lanes are sent in cycles ``a + 5`` to ``a + 52``, CA words 0 to 2 in
cycles ``a + 53`` to ``a + 55``, and the request falls in cycle ``a + 59``.

phymstr
~~~~~~~

``dfi_phymstr_req`` follows the same cycle rules as phyupd with
``T_PHYMSTR_RESP`` for the response and ``T_PHYMSTR_WINDOW`` for the window.
``T_PHYMSTR_RESP`` also limits the wait for the acknowledge to fall and the
hold of a request over an acknowledge still high.
A withdrawal sets ``ERR_STATUS.PHYMSTR_TIMEOUT``, and the retry gap applies
to phymstr. The block raises phymstr when a unit reaches ``AGE_MAX`` unserved
with ``CTRL.PHYMSTR_ESC_EN`` set, and for a training program started after
``CTRL.INIT_DONE`` by ``TRAIN_CTRL.START`` or by the retrain scheduler (see
Command/address drift tracking). A phymstr window carries the
code batch, then training, then due measurements.

ctrlupd
~~~~~~~

The controller raises ``dfi_ctrlupd_req`` and holds it at least
``T_CTRLUPD.MIN`` cycles. The block acknowledges in one of cycles 1 to
``T_CTRLUPD.MIN`` or not at all. It acknowledges only when the owner is NONE,
no PHY request is raised, no batch of an earlier window is still being
applied, and it has work that fits: a dirty lane or CA unit of the current set
point, or due measurements whose whole need (see Measurement path) fits the
window. The acknowledge is decided in the cycle before it rises, the decision
cycle, and the work and its fit are taken there once more, with the due
trackers, the lanes and the settings of that cycle. A due measurement counts
as no work in the cycle in which a longer ``SLOT`` length of its sequence
takes effect, or in which an oscillator run is discarded or closed, and in the
next cycle. A change of ``OSC_RUN`` or of the lengths of OSC_START and
OSC_READ makes the oscillator measurement no work in the cycle of the change
and the next three. A request whose work has gone or no longer fits in the
decision cycle is not acknowledged then, and it can still be acknowledged in a
later cycle up to ``T_CTRLUPD.MIN``. An oscillator measurement is no work
while its tracker still processes the counts of the previous one. No commit
takes place in a decision cycle. Writes of ``CTRL`` and of the ``SLOT``
words wait (see Registers) from the decision cycle through the handshake's
last owned cycle, or through the cycle after the decision cycle for a request
not acknowledged then, because the trackers read the enables and the sequence
lengths until their last sequence has started. Once acknowledged, the block drops
``dfi_ctrlupd_ack`` when its work is finished and no later than cycle
``T_CTRLUPD.MAX``. The controller keeps
the request high while the acknowledge is high and drops it within 16 cycles
of the acknowledge falling, the first cycle with the acknowledge low being the
first of them. A request still high in the last of these cycles sets
``ERR_STATUS.CTRLUPD`` in the next cycle, and the handshake ends as if the
request had fallen in that last cycle, so that it holds off no other
handshake. The request is then ignored until it falls. An idle block costs
the controller no window.

A ctrlupd window carries the code batch and then due measurements. Its
budget for the lane rule of the code bus stream runs from the acknowledge to
cycle ``T_CTRLUPD.MAX``. The work is finished with the last beat of the batch
and the end of the last sequence's declared length, and the acknowledge falls
no later than eight cycles after that. A window that has no code batch to send
starts the due point that its decision cycle fitted, and a tracker that falls
due or becomes free in the decision cycle or later waits for the next window.

An acknowledged ctrlupd window carries at least one code-bus beat or one
injected command, unless the request falls under the acknowledge or a
frequency change takes the window.

A request that falls unacknowledged owns nothing. If it was high for fewer
than ``T_CTRLUPD.MIN`` cycles, which the controller must not do, it sets
``ERR_STATUS.CTRLUPD`` in the cycle after it falls and is otherwise ignored;
falling later is normal and sets nothing. A request that is low while
``dfi_ctrlupd_ack`` is high, including the cycle in which the acknowledge
rises, sets ``ERR_STATUS.CTRLUPD``. The lane in progress, whose first beat was
sent before the first cycle with the request low, then finishes, no other
lane or sequence entry starts from that cycle on, and the acknowledge stays
high through the last beat of that lane and falls within four cycles of the
request falling.

Low power
~~~~~~~~~

``dfi_lp_ctrl_req`` and ``dfi_lp_data_req`` are handled alike and
independently. The block acknowledges a low-power request in one of cycles 1
to ``T_LP.RESP`` or not at all, and samples the request's wakeup code in the
cycle its acknowledge rises. Each request has one decision cycle. It is the
request's cycle 1, except for a request that rises in the last owned cycle of
a PHY or ctrlupd handshake (see Interface ownership), whose decision cycle is
its cycle 2, the first cycle in which the owner is NONE. The block
acknowledges every request whose decision cycle comes before cycle
``T_LP.RESP`` and finds the owner NONE (or LOWPOWER, for the second request)
and no other request raised, except where the collision table and the
hard-age rule below say otherwise. The acknowledge rises in the cycle
after the decision cycle. A request not acknowledged in that way is not
acknowledged until it falls and rises again. The acknowledge stays high
while the request is high. When the request falls, the acknowledge falls within
``T_LP_WAKEUP[code]`` cycles. A wakeup code that changes during the residency
is ignored. The owner is LOWPOWER from the first acknowledge until both
acknowledges are low. A request that is not acknowledged owns nothing, also
while the other one is acknowledged, so the owner can return to NONE while a
refused request is still high. A second low-power request while the
owner is LOWPOWER is acknowledged under the same rules. A request raised again
before its acknowledge has fallen sets ``ERR_STATUS.LP_PROTOCOL`` and is not
acknowledged, and its acknowledge falls as for the released request.

Hard-age rule. A low-power request whose decision cycle finds the hard-age
condition is refused. The condition holds in four cases:

* a dirty unit, or a unit of a batch still being streamed, has reached
  ``AGE_HARD`` (see Ages and latency), which raises the code-batch phyupd at
  once;
* a CA unit of the current set point is dirty, which also raises the
  code-batch phyupd at once, because a CA unit is never served in a residency;
* a measurement phyupd is due: the measurement age has reached
  ``MEAS_AGE_HARD``, the room rule of phyupd holds, and the retry gap of
  phyupd has passed;
* a training program started by ``TRAIN_CTRL.START`` or by the retrain
  scheduler has read its saved words and asks for its phymstr window, and
  the retry gap of phymstr has passed. For a retrain the condition holds
  whether or not the raise rule of Command/address drift tracking keeps its
  phymstr back. Before the program asks for its window, low power is
  acknowledged.

In each case the condition is the one that raises the PHY request when no
controller request is high. The block evaluates it once per
cycle, with the same lag after the ages as that raise, and uses the same value
for the low-power decision and for raising PHY requests. An acknowledged
request is therefore never overtaken by a phyupd, and in the decision cycle
of a refused request the phyupd is raised as if the request were low. The rule
applies to either request, also to the second request while the owner is
LOWPOWER. A refused request is not acknowledged later in the same request,
even if the condition clears before its cycle ``T_LP.RESP``, and it raises no
error. While the condition holds, no low-power request holds off a PHY
request. Once it clears, a refused request that is still high holds them off
again, as any controller request does. The rule does not affect a residency
already acknowledged, ctrlupd or the frequency change. It keeps the update
latency bound for a controller that enters residencies too short to apply a
lane (lp_ctrl residencies shorter than ``T_LP.DRAIN``) back to back. It also
lets a due measurement or a training start through such a controller, once the
measurement age, which counts only outside low power, has reached
``MEAS_AGE_HARD``.

During a residency the data path is idle once ``dfi_lp_data_ack`` is high, or
once ``dfi_lp_ctrl_ack`` has been high for ``T_LP.DRAIN`` cycles, that is
from cycle ``a + T_LP.DRAIN``, ``a`` being the first cycle with
``dfi_lp_ctrl_ack`` high. Dirty lanes are then applied over the code bus with
no budget limit except wakeup. The lanes dirty at the first acknowledge form
the first batch. Lanes that become dirty later in the residency form further
batches and are applied in the same residency while the data path stays idle,
so a residency of any length keeps the update latency. When a request falls
and the other request does not keep the data path idle, the lane in progress,
whose first beat was sent before the first cycle with that request low,
finishes, and no other lane starts from that cycle until the data path is
idle again. Lanes of a batch not sent return to dirty with their original
age. No command is injected during a residency.

CA units are never applied in a residency, because the DRAM there is held in
power-down by its CS pins. A CA unit that is dirty during a residency, for
example after an APB write of a CA word of the current set point, stays dirty
with its age running until a window after the residency serves it. Its age
can therefore reach ``AGE_MAX`` in a long residency and set
``ERR_STATUS.LATENCY``, so firmware must not write CA words of the current set
point while the owner is LOWPOWER.

While low power owns the interface:

* the pacing counter keeps running and tracker intervals keep falling due;
* the measurement age holds its accumulated value, and the ages of lanes and
  CA units keep counting;
* after exit a measurement is raised only when its interval has elapsed, as
  at any other time, and a measurement already due before entry continues
  with its held age;
* a tracker's or the sequencer's clock enable stays high until its pipeline
  is empty and its last delta has been accepted by the code file and
  answered, and the unit starts no new work meanwhile. The enable then falls
  and stays low until the residency ends. Events meant for the unit in the
  meantime (the serving of its lanes, code writes, a training start) reach it
  after the residency. Every delta is taken exactly once.

The residency counters (``LP_CYCLES``, ``RDC_CG_LOW``, ``OSC_CG_LOW``,
``VREF_CG_LOW``, ``SEQ_CG_LOW``) measure the target that each clock enable
is low in at least 95% of the low-power cycles of a self-refresh residency.

Initialization and frequency change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

From reset until ``CTRL.INIT_DONE`` is set the block is in initialization.
Code writes, training and the training set-point switch are allowed and codes
are streamed to the PHY with no budget limit. The current set point is
``CTRL.BOOT_FSP`` until the first ``FSP_SWITCH``, then the last switch target.
A write of ``BOOT_FSP`` makes its set point current as ``FSP_SWITCH`` does,
and the field is written only before ``CTRL.INIT_DONE``. Once ``INIT_DONE`` is
set or an ``FSP_SWITCH.GO`` has been accepted, the field no longer moves the
current set point. ``dfi_init_complete``
rises within 16 cycles of ``CTRL.INIT_DONE`` being set, once the dirty lanes
and CA units of the current set point have been streamed and while
``dfi_init_start`` is low. ``dfi_init_start`` before that is held off and
served afterwards. Firmware sets ``CTRL.INIT_DONE`` only while
``STATUS.TRAIN_BUSY`` is low.

A frequency change follows DFI order. The controller raises
``dfi_init_start`` with ``dfi_frequency`` and holds both until it drops
``dfi_init_start``. The value is mapped to a set point by ``FREQ_MAP`` and
``FREQ_VALID``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Rule
   * - 1
     - ``dfi_init_start`` rises. The owner becomes FREQ unless the collision
       table defers the change.
   * - within ``T_INIT.START``
     - ``dfi_init_complete`` falls. Open measurements are discarded after
       the trackers have delivered their deltas. Those deltas, including the
       ones of a measurement whose arithmetic was still running when
       ``dfi_init_start`` rose, land in the current set point's pending copy
       before the current set point changes, so none of them is stale. The
       current set point's dirty and in-flight lanes and CA units count as
       served.
   * - while ``dfi_init_start`` is high and after
     - The target set point's pending copy is streamed to the PHY, every lane
       and every valid group, then every valid CA word, and written to its
       active copy in the same pass. A CA word that is not valid is not sent,
       so the PHY keeps the CA codes it holds. Its beats fall only in cycles
       with ``dfi_init_complete`` low. The current set point becomes the
       target.
   * - within ``T_INIT.COMPLETE`` of ``dfi_init_start`` falling
     - ``dfi_init_complete`` rises, no earlier than the cycle after
       ``dfi_init_start`` is low and the stream has finished. The owner
       returns to NONE in that cycle.

The lower limit of ``T_INIT.COMPLETE`` is 248 cycles, because the whole
change can follow a ``dfi_init_start`` that is high for one cycle. The limit
covers the fall of ``dfi_init_complete`` (1 cycle), the oscillator tracker's
walk of every channel and rank (18 cycles a pair, 8 pairs in the large build)
and its six filter stages, the queued deltas (36), the set-point switch (2),
the lead of the first beat (6), three beats for every lane (48 in the large
build), one beat for every valid CA word (4) and the cycle in which
``dfi_init_complete`` rises. The small build needs 77 cycles.

A change is refused when ``dfi_frequency`` has no valid mapping
(``ERR_STATUS.FREQ_UNMAPPED``; a mapping to a set point at or above
``NUM_FSP`` counts as none) or maps to a set point whose record is not
valid (``ERR_STATUS.FSP_INVALID``). A refused change holds
``dfi_init_complete`` high through tinit_start, so the controller keeps the
old frequency. The codes and the current set point do not change. The
owner is FREQ until ``dfi_init_start`` falls. A change held off by
initialization and refused ends initialization, and ``dfi_init_complete``
rises once ``dfi_init_start`` has fallen.

Before ``CTRL.INIT_DONE`` firmware may make any set point current with
``FSP_SWITCH`` (FSP, then GO), even one whose record is not valid, so that
training can fill it. ``GO`` reads 1 until the switch is done, which includes
streaming the target's valid words.

Update path
-----------

Codes change at the PHY only inside an owned window that allows code
changes: an acknowledged phyupd (code type), phymstr or ctrlupd window, a
low-power residency with the data path idle, and initialization or a
frequency change.

Changes are sent per update unit. Each lane is a unit with its three words,
and the CA word of each channel is a unit of its own (CA unit), so the large
build has 20 units and the small build three. A unit has a dirty bit, an
in-flight bit and an age, and a CA unit behaves as a lane with one word except
where this manual says otherwise. ``LANE_STATE`` and ``CA_STATE`` show the
dirty and in-flight bits of the current set point's lanes and CA units, bit
``c`` of ``CA_STATE.DIRTY`` and ``CA_STATE.IN_FLIGHT`` for channel ``c``.
They show the batch from the fourth cycle after the window opens at the
latest.

Sources of change are the read-center tracker, the oscillator tracker, the
read VREF tracker, training and APB code writes (``IND_CTRL.WRITE`` to
target 2). A change is a delta (a signed step per code, from a tracker) or a
word write (APB or training). They enter one update queue of 16 entries in
arrival order and land in the pending copy by read-modify-write. A change
enters the queue in the cycle in which it is taken, is held in it from the
next cycle, and leaves it in order. Its result is in the pending copy two
cycles after it leaves. With the queue empty, the age of a written unit
starts in the fourth cycle after its transfer completes. A delta merges into the youngest queued entry for the
same word when that entry is a delta from the same tracker, every summed step
still fits in -8 to 7 and no step of that entry has been cancelled (below).
Two changes to one word land in arrival order, both take effect, and the
later one wins where both set a code. A delta is applied with saturation at 0
and 255. Every delta that lands makes its lane dirty, even when saturation
leaves the word unchanged. A clamped code sets its bit in ``SAT_LANE`` (RD
bits 8:0, WR bits 17:9, BYTE bits 26:18) and ``ERR_STATUS.SATURATION``. A
delta whose set point is no longer current, or whose word is not valid, is
dropped with ``ERR_STATUS.DELTA_STALE``. The same drop without the error
follows from a code write or from training (below).

The update path tells the tracker that sent a delta which step it applied to
each code: the new code in the pending copy minus the old one. That is the
requested step, or a smaller step of the same sign (possibly zero) for a code
clamped at 0 or 255, and zero for a code with no step and for a dropped
delta. For merged deltas it is the step applied for their sum, which is the
only step the word received.

An APB code write to the current set point goes to the pending copy and makes
its unit dirty. An APB write to another set point goes to both its copies,
never dirties a unit, and is sent to the PHY when that set point becomes
current. Every APB code write sets the word's valid bit. A training write of
result or saved words goes to both copies of its set point, sets the word's
valid bit and dirties no unit, because its beat has already reached the PHY.
The write-back after a lost window lands as an APB code write does, except
that it does not retake the reference of a CA word (see Command/address drift
tracking), because the word written back is the one in use before. The beats
that training sends during a program change neither copy. A set point's record
is valid when all its lane words are valid (``STATUS.FSP_VALID``). Only units
of the current set point are ever dirty.

An APB code write sets only the codes whose bit is set in ``IND_MASK``
(bit ``k`` for code ``k``). The other codes keep their value in the pending
copy and, for a write to another set point, in each of its two copies. The
reset value 0x1FF selects all nine codes. A write with an empty mask changes
no code and otherwise acts as any code write: it sets the valid bit, dirties
its unit and counts as a write of its word for the oscillator tracker. The
codes outside the mask of a word that was not valid stay undefined.
``IND_MASK`` takes no part in reads, in the other targets or in training
writes, which always set all nine codes.

Code writes and deltas to one word. An APB code write enters the queue in
the cycle before its APB transfer completes, and that cycle decides its order
against the deltas of its word:

* A delta that enters the queue after the write lands on the written value.
* A delta that left the queue in or before the cycle in which the write
  enters it has landed before the write, which overwrites its masked codes.
* For a write to the current set point, every delta of the word that is still
  held in the queue after that cycle has its steps on the codes of the
  write's mask cancelled. They are never applied, and its other steps land as
  usual. A write to another set point cancels nothing.

A delta with cancelled steps is answered to its tracker with the stale
response, listing the cancelled codes, so the tracker keeps its reference
and sends the step again. When the same delta also has steps that land, it
is answered twice, first for the cancelled codes and then for the others. A
cancel is expected behaviour and does not set ``ERR_STATUS.DELTA_STALE``.

Training guard. The restore and the result writes of a training program
replace whole words (see Training sequencer), so a tracker step that landed
in one of them after the program read its saved words would be lost. While a
program runs, deltas to these words are therefore dropped. A guarded word
belongs to the set point current when ``TRAIN_CTRL.START`` is taken and to a
taking lane (its bit set in ``LANES``, the lane present in the build and its
channel enabled in ``CTRL.CH_EN``, all as taken at ``START``), and is in the
group that the program sweeps (BYTE for programs 0 and 1, RD for programs 2
and 4, WR for program 3) or, for programs 0, 1 and 2, in the BYTE group.
Program 5 guards the CA word of each taking channel, which no delta targets,
so its guard drops nothing. Programs 6 and 7 guard no word. The guard holds in
every cycle in which ``STATUS.TRAIN_BUSY`` is high, the first of which is the
second cycle after the APB write of ``START`` completes, or after the retrain
scheduler issues its start. A delta to a guarded word is dropped
when it is held in the queue in any of these cycles, or leaves it in the cycle
before the first of them. It is answered with the stale response for all its
codes and does not set ``ERR_STATUS.DELTA_STALE``, and the tracker sends the
step again after the program. Deltas to other words land as usual, and the
program's own writes are not affected. A ``START`` written in a low-power
residency may reach the sequencer only when the residency ends. The words of
the registers as the sequencer takes them then are guarded from that cycle
on as well. APB code writes to guarded words are not held off, and firmware
must not make them while ``STATUS.TRAIN_BUSY`` is high.

Batches and the code bus stream. When a window that carries codes opens, the
units dirty at that point form the batch and are no longer dirty. The batch of
a low-power residency takes lanes only, and its CA units stay dirty with their
ages. No change lands in the pending copy from that point to the end of the
stream. The batch is streamed in ascending lane order, within a lane as RD,
WR, BYTE, and then the CA words in ascending channel order, with words that
are not valid skipped. A lane is never cut: its beats are sent in consecutive
cycles, and each unit follows the last beat of the unit before it with no
idle cycle.

In a phyupd, phymstr or ctrlupd window a unit is started only when the
window budget at its first beat covers its beats plus eight cycles, a drain
of four cycles and a release margin of four. The budget at a cycle is the
number of cycles from that cycle through the last cycle in which the window
can be open: cycle ``a + T_PHYUPD_TYPE[N] - 1`` of a phyupd window, cycle
``a + T_PHYMSTR_WINDOW - 1`` of a phymstr window and cycle
``T_CTRLUPD.MAX - 1`` of a ctrlupd window. A lane therefore needs a budget of
11 cycles, whatever the number of its valid words, and a CA word needs 9. Each
unit is judged in the cycle in which its first beat would be sent, the cycle
after the last beat of the unit before it, and the first unit that does not
fit ends the batch, so a CA word is never sent ahead of a lane that did not
fit. Units of the batch not sent when the window
closes return to dirty with their original age. A change that lands after the
stream read a unit makes that unit dirty again with a fresh age and is sent in
a later window.

Ages and latency. A unit's age starts at zero in the cycle a change lands in
a clean unit and counts every cycle until the unit's last beat is sent. A
further change to a dirty unit keeps the age. The latency of a served unit is
its age one cycle after its last beat, and ``WORST_LATENCY`` shows it from the
third cycle after that beat. ``WORST_LATENCY`` holds the largest latency, and
ages saturate at 8,191. A write of ``WORST_LATENCY.CLEAR`` sets the record to
zero in the cycle after the write completes. A latency that would show in
that cycle or later is taken into the new record, including one whose last
beat came up to two cycles before the clear.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Oldest unit age
     - Action
   * - below ``AGE_SOFT``
     - served by an acknowledged ctrlupd, a phymstr or a low-power residency
   * - ``AGE_SOFT`` or more
     - also a code-batch phyupd after a refresh (refresh-aligned)
   * - ``AGE_HARD`` or more
     - a code-batch phyupd at once
   * - ``AGE_MAX`` (default 4,096) unserved
     - ``ERR_STATUS.LATENCY``, escalation to phymstr

A dirty CA unit raises a code-batch phyupd at once, whatever its age, under
the same conditions that let a unit at ``AGE_HARD`` raise one, and it holds
off low power (see Low power). CA units are served by ctrlupd, phyupd and
phymstr windows, in initialization and by the frequency change, and never in a
low-power residency. Outside initialization and the frequency change a CA unit
becomes dirty only through an APB write of a CA word of the current set point
or the write-back after a lost program 5 window, so in normal operation it
costs no window.

With a controller that answers within its legal response times, every unit is
served before its age reaches ``AGE_MAX``, also with retrains under the budget
rules of Command/address drift tracking, when the settings meet the relations
below. The landing of an APB code write can follow the completion of its APB
transfer by up to 20 cycles (a full queue plus the read-modify-write), counted
from the end of any stream that holds the pending copy at that time, which a
checker of the bound allows for.
A delta ahead of the write whose steps were partly cancelled leaves the queue
twice, and the head of the queue waits one cycle while a write cancels its
steps, so each such delta can add two cycles to that bound.

The relations use ``R``, the larger of ``T_PHYUPD_RESP`` and
``T_CTRLUPD.MIN``, and ``W``, the largest ``T_LP_WAKEUP`` of the wakeup codes
that the controller uses. Where two constants are given, the first is for the
large build and the second for the small build.

* ``T_PHYUPD_TYPE[CODE_TYPE]`` is at least 67 or 22, and ``T_CTRLUPD.MAX`` is
  at least ``T_CTRLUPD.MIN`` plus 67 or 22. A window too short for the whole
  batch leaves its last units to a later window, where units dirty again ahead
  of them can push them out once more.
* ``AGE_MAX - AGE_HARD`` is at least ``R + 63`` or ``R + 18``. The code-batch
  request for a unit at ``AGE_HARD`` rises in the fourth cycle after, is
  acknowledged by its cycle ``R`` (a ctrlupd served in its place no later),
  and the last beat of a whole batch comes up to 58 or 13 cycles after the
  acknowledge.
* ``AGE_MAX - AGE_HARD`` is at least ``R + T_LP.DRAIN + W + 114`` or
  ``R + T_LP.DRAIN + W + 30``. A low-power request can still be acknowledged
  in the third cycle after a unit reaches ``AGE_HARD``, and its residency can
  end just before the unit's first beat, after the drain and every lane ahead
  of it. The unit then waits for the wakeup and for a code-batch window in
  which the lanes ahead, dirty again, come first once more.

Code bus
~~~~~~~~

One beat per cycle with ``m_code_valid`` high writes one group of one lane, or
the CA word of one channel, in the PHY's code register file. There is no
back-pressure. The PHY uses the new codes for every read issued after the
beat. Beats appear only inside an owned window that allows code changes.

Measurement path
----------------

Pacing. One pacing counter of 24 bits runs from reset and never stops. A
tracker is due when it is enabled and the low E bits of the counter roll over
to zero, E being its interval exponent, so every shorter interval is due
whenever a longer one is. There are three trackers: read-center,
oscillator and read VREF. The measurement age counts while any of them is
due, holds during low power, and restarts at zero when none is due. The
measurement phyupd raised at ``MEAS_AGE_HARD`` serves all three.
Measurements never raise ``ERR_STATUS.LATENCY``.

Measurements run in ctrlupd, measurement phyupd and phymstr windows after the
code batch and during initialization, never in low power. In a window the
read-center measurement runs first, the oscillator measurement second and
the VREF measurement third. Each measurement plays its sequence on every
channel enabled in ``CTRL.CH_EN`` in parallel, rank 0 first, then rank 1.
Firmware enables a tracker only with a channel set in ``CTRL.CH_EN``. A
measurement starts only when the declared lengths of the sequences of all its
ranks fit the remaining window budget, so it never spans two windows.

Each tracker keeps its own due flag, and the trackers that are due and free
when a window reaches its measurements form a due point. The window starts
the point's measurements only as a whole: only when the sum of their needs
fits the cycles left in the window, and otherwise none of them, which leaves
the point to a window that holds it. The needs are:

.. list-table::
   :header-rows: 1

   * - measurement
     - need in cycles
   * - read-center
     - ``NUM_RANKS * SLOT[0].LENGTH + 12``
   * - oscillator
     - its own need (see Oscillator tracker) ``+ 12``
   * - VREF
     - ``NUM_RANKS * SLOT[9].LENGTH + 12``

The cycles left are ``T_CTRLUPD.MAX`` minus the current cycle of the request,
or the window length of the PHY request minus the cycles since its
acknowledge. The ctrlupd acknowledge compares the same sum with the cycles
that its window will have left when it opens. Once a point has started, each
of its measurements follows the one before as long as the window is open and
has budget left. A tracker that falls due while a window runs its point waits
for the next window. During initialization every due measurement runs with
no limit. A measurement phyupd is raised on the measurement age whatever the
point needs, so ``T_PHYUPD_TYPE[MEAS_TYPE]`` must exceed the largest point
that firmware can make due. A shorter window starts nothing, and the request
is raised again at once.

At the reset values measurements use type 3, a window of 1,024 cycles. A
point of all three measurements with no oscillator run open needs
``NUM_RANKS * (L0 + L1 + L2 + L9 + 6) + OSC_RUN + 36`` cycles by the needs
above, where ``Ln`` is ``SLOT`` n ``LENGTH``. At the reset ``OSC_RUN`` of 512
the window therefore holds it while ``NUM_RANKS * (L0 + L1 + L2 + L9 + 6)``
is below 476. Slots of 40 cycles for RDC_READ and VREF_TRACK, 4 for
OSC_START and 24 for OSC_READ, for example, give 776 cycles in the large
build and 662 in the small build.

Command injection
~~~~~~~~~~~~~~~~~

A sequence is a run of command table entries starting at ``SLOT`` n's
``START`` and ending with the entry whose last flag is set. Slots are 0
RDC_READ, 1 OSC_START, 2 OSC_READ, 3 to 6 training (write leveling, read
gate, read, write), 7 VREF_WRITE, 8 VREF_READ, 9 VREF_TRACK, 10 CA_ENTER,
11 CA_PATTERN and 12 CA_EXIT. Slots 13 to 15 are spare. An entry (84
bits, ``IND_DATA`` bits 83:0) holds:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:0
     - command word
   * - 71:64
     - idle cycles after this entry
   * - 72
     - last entry
   * - 73
     - write: send write data, the pattern store entry of the pattern index
   * - 74
     - capture: a read return is expected
   * - 78:75
     - pattern index (expected data or write data)
   * - 79
     - insert the rank select
   * - 80
     - insert the operand
   * - 82:81
     - kind of a capture: 0 pattern, 1 mode register, 2 oscillator count
   * - 83
     - vertical: the PHY returns vertical samples for this read

The injector sends one entry in one cycle with ``m_cmd_valid`` high on every
enabled channel, then waits the entry's idle cycles. With rank insertion the
word is ``(cmd & ~RANK_MASK) | (RANKr_SEL & RANK_MASK)``. With operand
insertion it is ``(cmd & ~OPERAND_MASK) | ((operand << OPERAND_SHIFT) &
OPERAND_MASK)``. A write entry drives ``m_cmd_wrdata_valid`` and the pattern
in the same cycle as its command. ``m_cmd_vertical`` of a channel is high
in exactly the cycles in which its ``m_cmd_valid`` is high for an entry with
the vertical bit set, and low in every other cycle. Commands are sent only
in an owned window that allows DRAM commands.

A sequence is started only when it fits the remaining window budget. The fit
is decided four cycles before the first command, against the budget remaining
in that cycle, which must be at least the declared length (``SLOT`` n
``LENGTH``) plus seven cycles. A rank 0 request of a measurement needs
``NUM_RANKS`` times the declared length plus seven. A slot of length zero is
never started. The declared length counts from the cycle after the fit
decision, so the first command is sent in the fourth of its ``LENGTH``
cycles, and it covers every entry and the last read return. Firmware must
therefore include those three cycles of start-up in ``LENGTH``. A sequence still playing, or still waiting for a capture, after the
last of its ``LENGTH`` cycles is aborted with ``ERR_STATUS.SEQ_OVERRUN``: no
further entry is sent, its outstanding tags are failed and its measurement
is discarded. A return accepted in the last cycle ends the sequence
cleanly.

Command monitor
~~~~~~~~~~~~~~~

``s_mon_valid`` marks a word that the PHY's command path sent, from the
controller or injected. A word matches a refresh when
``(word & REFRESH_MASK) == (REFRESH_MATCH & REFRESH_MASK)`` and the mask is
not zero. A refresh on any channel triggers the refresh-aligned phyupd.

Read return
~~~~~~~~~~~

Every capture entry pushes a tag into its channel's in-order queue of 16,
expecting its return ``READ_TIMING.LATENCY`` cycles after its command cycle.
A cycle with ``s_rd_valid`` high is accepted for the oldest tag when it lies
within ``READ_TIMING.TOLERANCE`` cycles of that tag's expected cycle, either
way. A return with no tag, or outside that range, is dropped. A tag whose
range has passed without a return is failed. Either event sets
``ERR_STATUS.RD_RETURN`` and fails every tag queued on that channel, and a
sequence during which such an event occurred on any of its channels ends
failed, so its measurement is discarded and no code moves on it. Firmware
spaces the capture entries of a sequence at least
``2 * TOLERANCE + 1`` cycles apart, so that a duplicated return is never taken
for the next tag.

The returns of failed tags can still arrive, and they are dropped without an
error so that they never fail the tags of a later sequence. A channel's tags
are failed in cycle ``f``, which is one of these:

* the cycle of a return with no tag or outside the oldest tag's range;
* the first cycle after a tag's range that passed without a return, which is
  the tag's expected cycle plus ``TOLERANCE`` plus one;
* the cycle in which a sequence is aborted (see Command injection), which
  fails the tags of every channel.

The tags failed are those queued on the channel in cycle ``f`` and the tag of
a capture sent in cycle ``f``. A return in cycle ``f`` belongs to the failure
and is not accepted. The cycles ``f + 1`` to
``f + READ_TIMING.LATENCY + TOLERANCE`` form the channel's drop window. In
it, a return that lies within the oldest tag's range is accepted as usual,
and any other return is dropped: it sets no ``ERR_STATUS`` bit, fails no tag,
reaches no tracker and does not extend the window. A tag whose range passes
without a return is failed as usual, and its cycle starts a new window. Every
failed tag was pushed no later than ``f``, so the window holds the whole range
of each of them. The return of a tag whose range passed is dropped when it
comes no more than ``LATENCY + TOLERANCE + 1`` cycles after that range. The
window is sized with the active copy of ``READ_TIMING`` in cycle ``f``. A
return after the window that lies outside the oldest tag's range, or comes
with no tag, is a stray again. It sets ``ERR_STATUS.RD_RETURN``, fails the
channel's tags and starts a new window. One late or extra return therefore
costs only the measurement during which its tag was failed, as long as it
arrives within the window.

The tag of a capture records the vertical flag of its entry, and the return
is routed with it. For a vertical read the PHY returns on ``s_rd_early`` each
bit sampled at its RD code with the receiver reference at the lane's read
VREF (BYTE code 5) minus its VREF monitor offset (BYTE code 7), and on
``s_rd_late`` the same with the reference at read VREF plus the offset, both
codes of the current set point. ``s_rd_center`` carries the normal sample.
Nothing else about a return changes with the flag.

A mode-register capture returns the register value in center bits 7:0 of
beat 0. An oscillator count capture returns a 16-bit count in center bits
7:0 (count bits 7:0) and 16:9 (count bits 15:8) of beat 0. Pattern captures
are compared per bit with the pattern store entry of the capture's pattern
index.

The tag of a capture records its entry's vertical bit, which decides how the
return is used. For a vertical capture the PHY returns each bit sampled at
its RD code on all three buses, with the receiver reference at the lane's
read VREF (BYTE code 5) minus its VREF monitor offset (BYTE code 7) on
``s_rd_early``, at the read VREF plus the offset on ``s_rd_late``, and at the
read VREF on ``s_rd_center``, which thus carries the normal sample. The
codes are those the PHY holds. The bit changes the meaning of no other
return. The read-center tracker does not look at it, so firmware must leave
it clear in RDC_READ.

Read-center tracker
~~~~~~~~~~~~~~~~~~~

Each capture of the RDC_READ sequence gives, for every bit of every lane of
the rank and every beat, a center sample at the bit's RD code and an early
and a late sample at the RD code minus and plus the lane's edge-monitor
offset (BYTE code 6). Each beat casts a vote for the bit:

.. list-table::
   :header-rows: 1

   * - Early
     - Late
     - Vote
   * - wrong
     - right
     - +1 (the eye lies later)
   * - right
     - wrong
     - -1 (the eye lies earlier)
   * - right
     - right
     - 0
   * - wrong
     - wrong
     - 0

A sample is right when it equals the expected pattern bit. The center sample
does not take part in the vote, so a bit whose code has fallen outside its eye
is still pulled back while one edge sample remains inside it.

A measurement's votes are staged and added to the bits' 8-bit signed accumulators (saturating
at -128 and 127) only when every sequence of the measurement ended cleanly.
The accumulators are cleared at every change of the current set point (a
frequency change, ``FSP_SWITCH``, or a write of ``CTRL.BOOT_FSP`` before the
first of these), because votes taken against one set point's codes say
nothing about another's. Each change clears them, also one made during a
low-power residency and one that returns to the earlier set point before the
next measurement, for example two writes of ``CTRL.BOOT_FSP`` during
initialization. A frequency change or switch to the set point already current
clears nothing. The staged votes of a measurement open at a change are
discarded with it.
After a measurement is added, a bit whose accumulator has reached
``RDC_VOTE.THRESHOLD`` in size steps its RD code by one tap in the
accumulator's direction, and its accumulator is cleared. All steps of one
lane and measurement form one delta.

One tap per applied update. Once a bit has stepped, its samples are ignored
until the step has been applied to the PHY, that is until its lane is sent on
the code bus after the delta landed. Its vote then restarts from zero with
the next measurement that starts after that beat. A bit therefore never
receives a second step before its first is applied. A step clamped at 0 or
255 sets the saturation flags, and because the code cannot move, the bit's
hold ends when the code file reports the clamp. A dropped (stale) delta ends
the hold of its bits in the same way.

Interval. The tracker's exponent starts at ``RDC_INTERVAL.MIN`` when tracking
is enabled. The bits of a measurement are the nine bits of every lane of every
enabled channel, of both ranks in the large build (144 bits with every channel
enabled, 18 in the small build). A bit is free in a measurement when it is not
on hold at the end of the measurement's last sequence, after its last read has
returned. After every clean measurement the signed votes of the samples taken
while their bit was not on hold are summed. A measurement in which fewer than
half of its bits are free changes neither the exponent nor the quiet count,
so that a common ramp that steps every bit at once is not taken for quiet.
In any other clean measurement, if the size of the sum exceeds ``HIGH_MARK``
the exponent decreases by one, no lower than ``MIN``, and the quiet count
clears. Otherwise the quiet count increments, and on reaching
``RDC_VOTE.QUIET`` the exponent increases by one, no higher than ``MAX``, and
the quiet count clears. A failed measurement changes no vote, exponent or
quiet count. ``STATUS.RDC_INTERVAL`` shows the exponent.

Thresholds are sized for this eye at the PHY: width 32 taps, each edge
displaced per sample by independent Gaussian noise of sigma 1.25 taps, true
centers up to half a tap from the nearest code, an edge-monitor offset of 13
taps, and two captures per rank in RDC_READ. With ``THRESHOLD`` 8,
``QUIET`` 4, ``MIN`` 10, ``MAX`` 17 and ``HIGH_MARK`` 24 (large build), the
interval backs off from 2^10 to 2^17 in about 530,000 cycles without drift.
Noise alone then steps a bit about once in 300 of its measurements, which adds
about a quarter of a window per 65,536 cycles to the half window that the
measurement itself costs. They are chosen so that a common ramp of the eye
center of 2^-15 taps per cycle is followed within two taps in at least 99% of
samples, the tracking-accuracy target. A faster ramp is followed only with a
lower ``MEAS_AGE_HARD``, because measurements at the minimum interval wait for
the measurement age.

On a centered eye a beat votes with a probability of about 1.6%, so the summed
vote of a measurement (eight beats per bit) has a standard deviation of about
4.3 over 144 bits, and ``HIGH_MARK`` 24 lies more than five deviations out.
The deviation grows with the square root of the number of bits, not in
proportion to it. The small build's firmware therefore sets ``HIGH_MARK`` to
8 (24 divided by the square root of 8, rounded down), as far out for a
deviation of about 1.5 over its 18 bits. A bit whose true center lies near
half a tap from its code steps now and then. Each such step costs a window,
but it does not move the interval. With every true center 0.45 tap off its
code in the same direction, the sum averages about 20 in the large build and
2.6 in the small one, and a measurement passes ``HIGH_MARK`` about once in
five (large) and once in 400 (small), which slows the back-off of the large
build.

Read VREF tracker
~~~~~~~~~~~~~~~~~

The read VREF tracker keeps each lane's read VREF (BYTE code 5) at the
vertical center of the lane's read eye. Its measurement plays VREF_TRACK
(slot 9) for each rank. Votes come only from pattern captures of these
sequences whose entry has the vertical bit set (see Read return). A return
to the tracker without the vertical bit, or of another kind, gives no vote
and sets no error.

In such a return every beat of every bit of each lane of the rank has a low
sample (``s_rd_early``, read VREF minus the offset) and a high sample
(``s_rd_late``, read VREF plus the offset). A sample is right when it equals
the expected pattern bit. Each pair casts one vote for its lane:

.. list-table::
   :header-rows: 1

   * - Low
     - High
     - Vote
   * - wrong
     - right
     - +1 (the eye lies higher)
   * - right
     - wrong
     - -1 (the eye lies lower)
   * - right
     - right
     - 0
   * - wrong
     - wrong
     - 0

A lane has one read VREF for its nine bits, so the votes of all its bits and
beats go to one lane vote. A measurement stages the votes of each lane in a
signed sum that saturates at -2048 and 2047. When every sequence of the
measurement has ended cleanly, each staged vote is added to the lane's
accumulator, a signed count that saturates at -128 and 127. A measurement
with a sequence that did not end cleanly or was refused, or one discarded by
a frequency change, ``FSP_SWITCH``, a low-power entry or a reset, drops its
staged votes and changes nothing else.

A lane that is on hold when the measurement is added keeps its accumulator,
and its staged vote is dropped. After the add, a lane not on hold whose
accumulator is ``VREF_VOTE.THRESHOLD`` or more steps its read VREF by +1, and
one at ``-THRESHOLD`` or less steps it by -1. A threshold of zero acts as
one. The stepped lane's accumulator is cleared. Every step is a delta of its own:
BYTE group, the lane, the set point current when the measurement started, a
step of +1 or -1 on code 5 and zero on every other code.

One step per applied update. A stepped lane is on hold from the cycle in
which the update path takes its step. The samples of a lane are ignored in
every return accepted while it is on hold, so they add nothing to its staged
vote or to the summed vote of the interval rule. The hold ends at the first
of these events:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - End of the hold
   * - The step has landed in the pending copy, and a code-bus stream (a
       batch or the stream of a frequency change) takes the lane after the
       landing
     - the lane's last beat in that stream. A stream that took the lane
       before the step landed does not end the hold.
   * - The step is clamped at 0 or 255
     - the landing. ``SAT_LANE`` bit 23 and ``ERR_STATUS.SATURATION`` are
       set as for any clamp.
   * - The step is dropped as stale or by the training guard (see Update
       path)
     - the drop
   * - A training write, or an APB write with ``IND_MASK`` bit 5 set, of
       the lane's BYTE word in the current set point
     - the landing of the write
   * - The current set point changes
     - the change, for every lane
   * - ``CTRL.VREF_EN`` is set
     - the cycle in which the setting takes effect, for every lane

A lane therefore receives no second step before its first has reached the
PHY, unless a write, a set-point change or a new enable has ended the hold. A
step that was dropped or cancelled is not sent again, and the lane votes
afresh. ``VREF_STATUS.HOLD`` bit ``16 + n`` shows the hold of lane ``n``.

The tracker keeps no limit mark. A lane whose eye lies beyond the code range
steps into the limit again at every threshold crossing, and each such step
makes the lane dirty and sets ``ERR_STATUS.SATURATION`` again.

Clears. Besides the clear at a step, a lane's accumulator is cleared when a
write of its code 5 as in the table above lands. Every accumulator is cleared
at every change of the current set point, in the same cases as the read-center
tracker's votes, and a measurement open at such a change adds nothing. Votes
already staged by a running measurement when a write of code 5 lands are kept
and added at its end. The landing of an APB write can follow its transfer by
up to the bound of Ages and latency, so the samples of the lane in returns
accepted within that span may be counted or ignored. A clear or the end of a
hold that falls while the tracker's clock is stopped takes effect before its
next measurement. A clear that reaches the tracker in the cycle of its step
decision wins, so the lane does not step, and a clear or a set-point change
drops a step of the lane that has not yet been offered to the update path.

Enable. While ``CTRL.VREF_EN`` is low the tracker is never due, and its
accumulators and staged votes are cleared and stay clear, so a measurement
still running adds nothing. A step already offered to the update path when the
enable falls is still taken, and steps not yet offered are dropped. Holds stay as they are and end as above. Whether a measurement that is
still running when ``VREF_EN`` is set again adds the votes of its later
returns is not specified.

Interval. The exponent starts at ``VREF_INTERVAL.MIN`` when tracking is
enabled and is shown in ``VREF_STATUS.INTERVAL``. The lanes of a measurement
are those of both ranks of every enabled channel (16 with every channel
enabled, 2 in the small build). A lane is free in a measurement when it is not
on hold at the end of the measurement's last sequence, after its last read has
returned. After every clean measurement the staged votes of all its lanes are
summed, and the exponent and the quiet count change as follows:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Measurement
     - Exponent
     - Quiet count
   * - fewer than half of its lanes free
     - unchanged
     - unchanged
   * - otherwise, size of the sum above ``HIGH_MARK``
     - minus one, no lower than ``MIN``
     - cleared
   * - otherwise
     - plus one, no higher than ``MAX``, when the quiet count reaches
       ``VREF_VOTE.QUIET``
     - plus one, and cleared on reaching ``QUIET``

The defaults are the reset values of ``VREF_VOTE`` and ``VREF_INTERVAL``:
``THRESHOLD`` 32, ``QUIET`` 4, ``MIN`` 10, ``MAX`` 17 and ``HIGH_MARK`` 96.

The small build's firmware sets ``HIGH_MARK`` to 33 (96 divided by the square
root of 8, rounded down) and ``QUIET`` to 8. The noise of the summed vote grows
with the square root of the number of lanes, as for the read-center mark, so a
mark in proportion to the two lanes (12) can be passed by noise alone when the
monitor offset lies near the edge of the eye. The higher ``QUIET`` slows the
back-off, because at this mark the lanes lag a common ramp further before the
interval shortens. Without drift the interval then backs off from 2^10 to
2^17 in about 1,040,000 cycles.

Oscillator tracker
~~~~~~~~~~~~~~~~~~

Each rank of each channel has a DQS oscillator in the DRAM. A run is started
by OSC_START (slot 1) and read back by OSC_READ (slot 2), both played for one
rank on every enabled channel. Only the oscillator count captures (see Read
return) of the tracker's own OSC_READ sequences are used.

A measurement plays its sequences rank 0 first, then rank 1:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - State before the measurement
     - Sequences of the measurement
   * - a run is open (steady state)
     - OSC_READ of every rank (run k), then OSC_START of every rank (run k+1)
   * - no run is open
     - OSC_START of every rank, a wait, OSC_READ of every rank, then
       OSC_START of every rank

The first OSC_READ of a run is requested no earlier than ``OSC_RUN`` cycles
after the last OSC_START sequence of that run has ended, so every read-back
follows its start command by at least ``OSC_RUN`` cycles. In steady state a
measurement that comes sooner waits for the remainder inside its window. A
measurement starts only when its need fits the remaining window budget:
``NUM_RANKS`` times the declared lengths of OSC_START and OSC_READ, each
plus three cycles for the request and its completion as in the cost of a
training program, plus ``OSC_RUN`` when no run is open or the part of it still
to wait when one is.
The final OSC_START of a measurement with no open run is not part of the need.
It is played when it fits, like any sequence (see Command injection). A
measurement that is refused before its first sequence changes nothing and
stays due.

A run is discarded, and its count is never used, when one of these falls
between its OSC_START and its OSC_READ: a low-power acknowledge, a rise of
``dfi_init_start``, a reset, clearing ``CTRL.OSC_EN``, or a commit that
invalidates a set point (see below). A sequence of the measurement that does
not end cleanly (``seq_ok`` low, see Read return and Command injection), or a
refusal after the first sequence, ends the measurement at once. The counts of
its read-back are then not used unless the read-back of every rank had ended
cleanly, and no run stays open. A count of zero is not used and no run stays
open after its measurement, so the next measurement starts afresh. The other
counts of that measurement are used. After a discarded run the next
measurement always starts, waits and reads back inside one window.

The arithmetic is per set point, channel and rank, on the set point current
when the measurement started. The deltas carry that set point, and its flag
in ``OSC_LV.FSP`` chooses the bank of parameters for the whole measurement.
A set point whose flag is set uses the low-voltage bank, and any other set
point uses the nominal bank, so a frequency change never mixes the two banks
in one filter step.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Nominal bank
     - Low-voltage bank
   * - ``K``
     - ``OSC_SCALE.K``
     - ``OSC_SCALE_LV.K``
   * - ``COEF``
     - ``OSC_FILTER.COEF``
     - ``OSC_FILTER_LV.COEF``
   * - ``HYSTERESIS``
     - ``OSC_FILTER.HYSTERESIS``
     - ``OSC_FILTER_LV.HYSTERESIS``
   * - ``RATE_MARK``
     - ``OSC_INTERVAL.RATE_MARK``
     - ``OSC_RATE_LV.RATE_MARK``

``OSC_INTERVAL.MIN`` and ``OSC_INTERVAL.MAX`` serve both banks. In the rest
of this section ``K``, ``COEF``, ``HYSTERESIS`` and ``RATE_MARK`` are those of
the measurement's bank.

* delay ``D = min(floor(K / count), 65535)``, unsigned Q8.8 taps,
  computed by shift and subtract;
* filter state ``F`` (unsigned Q8.8). The first clean count after reset, an
  enable or an invalidation loads ``F = D`` and the references of both lanes
  ``A = (F + 128) >> 8`` and sends no delta;
* otherwise ``F = F + ((COEF * (D - F)) >>> 16)``, where the
  product is signed and the shift is arithmetic (it rounds toward minus
  infinity);
* each of the two lanes of the channel and rank keeps its own reference ``A``.
  For each lane ``d = ((F + 128) >> 8) - A``. When ``|d| >= HYSTERESIS`` the
  tracker sends the step ``s = clamp(d, -8, 7)`` to BYTE code 4 (write DQ byte
  delay) of that lane;
* when the update path reports the step ``t`` that it applied to that code
  (see Update path), the tracker sets ``A = A + t``. ``t`` equals ``s`` unless
  the code was clamped at 0 or 255, and is zero for a delta dropped as stale.

With a coefficient ``a = COEF / 65536``, the fixed-point ``F`` stays within
``(1 + a) / a`` Q8.8 units (for the default 0x2000, 9 units or 0.035 taps)
of the same filter computed exactly in floating point on the exact quotient
``K / count``, in either bank. When a commit changes the bank's ``COEF`` after
the load, the bound holds with the smallest ``COEF`` used since the load.

A lane's reference therefore moves exactly as the lane's BYTE code 4 in the
pending copy does, and ``A`` minus that code stays constant from a load to
the next invalidation. A step that the code file drops (a stale delta, a step
cancelled by a code write, or a delta to a word that training guards, see
Update path) is applied as zero and leaves the reference as it was. The two lanes of a channel and rank hold the same
reference until a step of one of them is clamped or dropped. Every response
to the deltas of a measurement is taken into account before the next
measurement's counts are used.

Limit marks. Each lane has a limit mark, which records that its code in the
current set point stands at 255 (upper mark) or at 0 (lower mark). The
response to a step sets the mark when it shows the step clamped (``t``
smaller in size than ``s``) and the step's set point is still current. A
positive step sets the upper mark and a negative step the lower one. While a
lane is marked, a step toward its mark is not sent. Nothing enters the update
path, the lane is not made dirty, no window is requested for it, and
``SAT_LANE`` and ``ERR_STATUS.SATURATION`` are not set again. The other lane
of the channel and rank is stepped as usual. A step away from the mark is
sent as usual, and its response clears the mark when ``t`` is not zero. A
dropped step leaves the mark as it is.

The mark never changes ``A``. When the drift turns, the code therefore leaves
the limit at the first measurement whose ``d`` reaches ``HYSTERESIS`` in the
other direction, which is the first measurement that puts the code's value at
the load plus the change of ``(F + 128) >> 8`` since the load ``HYSTERESIS``
or more inside the range. When the steps have caught up,
the code differs from its value at the load plus the change of
``(F + 128) >> 8`` since the load by less than ``HYSTERESIS`` (at least one),
as for a lane that never clamped.

The marks of both lanes of a channel and rank are cleared when their
references are loaded. That load comes before any further step of the pair
after a reset, the setting of ``CTRL.OSC_EN``, a whole-word write that
invalidates the pair, a training program that changed its write path and a
commit that invalidates the current set point (see below), so no mark outlives
the reference it was set against. Every mark is cleared when the current set
point changes. A lane whose drift still pushes past its limit after a
set-point change is therefore sent one more step, which is applied as zero,
sets ``SAT_LANE`` and ``ERR_STATUS.SATURATION`` and marks the lane again.

The tracker keeps one interval exponent per bank. Both start at
``OSC_INTERVAL.MIN`` when ``CTRL.OSC_EN`` is set. A measurement changes the
exponent of its bank at most once, on the largest ``|F_new - F_old|`` over the
filters that it updated. The exponent decreases by one (the interval halves)
when that change exceeds ``RATE_MARK`` and increases by one when four times
the change is at most ``RATE_MARK``, between ``MIN`` and ``MAX``. A count that
loads ``F`` takes no part, so a measurement that updated no filter leaves the
exponent as it is. The exponent in use is that of the bank of the current set
point in every cycle, including the cycle in which the current set point or
its flag changes. It paces the tracker (see Measurement path) and is shown in
``STATUS.OSC_INTERVAL``. When the current set point moves to the other bank,
the interval continues from that bank's exponent as it was left. An
invalidation by a code write or a commit leaves both exponents as they are.

When an APB write or training sets the write path of a channel and rank, the
tracker invalidates that channel and rank's filter state and references (in
every set point) and reloads them from the next clean measurement without
sending a delta. The write path is set by a whole-word write (APB or
training) of the BYTE group or the WR group of either lane of that channel
and rank, in any set point. Every accepted APB write of such a word counts,
whatever value code 4 takes and whatever ``IND_MASK`` holds. The invalidation applies to every measurement
that ends after the write has landed in the code store (see Update path). A
measurement that ended before takes its deltas as computed. Setting
``CTRL.OSC_EN`` invalidates every filter.

A commit that changes what a count means invalidates the filter state and
references of the set points concerned, in all channels and ranks, and
discards the open run. The set points concerned are those present in the build
whose flag in ``OSC_LV.FSP`` the commit changes, and those that use, by the
flags after the commit, a bank whose ``K`` the commit changes. A change is a
difference between the active copy before the commit cycle and after it. With
every flag clear, a new ``OSC_SCALE.K`` therefore concerns every set point and
a new ``OSC_SCALE_LV.K`` concerns none. The next clean count of an invalidated
set point loads ``F`` and both references and sends no delta. A commit that
concerns no set point invalidates nothing and leaves the open run as it is.
This includes every commit that changes only ``COEF``, ``HYSTERESIS`` or
``RATE_MARK`` of either bank, or only flags of set points absent from the
build.

Training sequencer
~~~~~~~~~~~~~~~~~~

The training sequencer finds the delay codes and VREF values of the lanes in
``TRAIN_CTRL.LANES``, or the CA codes of their channels, by sweeping a code,
playing a firmware sequence at each point and comparing the returned data with
the pattern store. A lane takes part when its bit in ``LANES`` is set, the
lane exists in the build and its channel is enabled in ``CTRL.CH_EN``. Every
program sweeps all taking lanes together, so one point costs one sequence per
rank, whatever the number of lanes. ``PROGRAM``, ``LANES``, ``CH_EN``, the
active copies of ``TRAIN_RANGE`` and ``TRAIN_VREF`` and the current set point
are taken when ``START`` is written. A later write or commit changes the
registers but not the program that runs.

.. list-table::
   :header-rows: 1
   :widths: 8 18 30 16 28

   * - ``PROGRAM``
     - Name
     - Swept codes
     - Sequence
     - Pass decided
   * - 0
     - write leveling
     - BYTE code 3
     - slot 3
     - per lane
   * - 1
     - read gate
     - BYTE code 2 (read gate fine)
     - slot 4
     - per lane
   * - 2
     - read DQ 2D
     - RD codes 0 to 8, for each read VREF (BYTE code 5)
     - slot 5
     - per bit
   * - 3
     - write DQ 2D
     - WR codes 0 to 8, for each DRAM VREF
     - slot 6, VREF by slot 7
     - per bit
   * - 4
     - per-bit deskew
     - RD codes 0 to 8 at the lane's read VREF in use
     - slot 5
     - per bit
   * - 5
     - CA training
     - CA codes 0 to 6, then CS codes 7 and 8
     - slots 10, 11, 12
     - per CA bit, per rank for CS

``PROGRAM`` values 6 and 7 are not started (see Errors below). Program 5
differs from the others in its steps, results and costs, which are given
under CA training below. The rules up to there describe programs 0 to 4.

Sweep points. The delay points are ``TRAIN_RANGE.START``,
``START + STEP`` and so on, up to the last value not above ``STOP`` and not
above 255. The VREF points of programs 2 and 3 follow ``TRAIN_VREF`` in the
same way. Programs 0, 1 and 4 have one VREF point. ``STOP`` below ``START``
is outside the legal range of both registers.

One point. At each delay point the sequencer sends, for every taking lane,
one code-bus beat of the swept group: the word saved at the program's start
with the swept code (programs 0 and 1) or all nine codes (programs 2, 3 and
4) replaced by the point's value. It then plays the program's sequence once
per rank of the build, rank 0 first, with rank insertion, also for a rank
without a taking lane. A bit passes at a point when the
center samples of every beat of every pattern capture of its rank's sequence
equal the expected pattern. A lane passes when its nine bits pass. A point
whose sequence does not end cleanly (``seq_ok`` low, see Read return and
Command injection) ends the program as an abort.

VREF points. Program 2 sends, before the delay points of each VREF point, a
BYTE beat per taking lane with code 5 set to the VREF value. Program 3 plays
slot 7 (VREF_WRITE) once per rank with the VREF value as the operand.

Edges and center. The left edge of a bit (or lane, for programs 0 and 1) is
the first passing delay point of its sweep and the right edge the last
passing point. Points in between are not required to pass, so firmware must
choose a range that holds one eye. The center is ``(left + right) >> 1``. A
bit with no passing point at the chosen VREF has failed, and its lane has
failed.

VREF choice. The width of a bit at a VREF point is ``right - left + 1`` in
code units, zero with no passing point. Program 2 chooses a read VREF per
lane, the point where the smallest width of the lane's nine bits is largest.
Program 3 chooses one DRAM VREF per rank, because one command reaches every
channel, the point where the smallest width over every bit of the rank's
taking lanes is largest. A tie keeps the lower VREF. A rank without a taking
lane keeps its saved VREF. The edges and centers
reported are those at the chosen point.

Saved state. After ``START`` a program reads the pending copy of the current
set point for every taking lane: the swept group and, for programs 0, 1 and
2, the BYTE group. It asks for its window only when these words have been
read. Program 3 also plays slot 8 (VREF_READ, a mode-register capture) once
per rank as the first action in its window and saves the value in center bits
7:0 of beat 0 of the lowest enabled channel as the rank's DRAM VREF.

The saved words are read only once. The restore and the result writes replace
whole words, so an APB code write that lands in the pending copy of a taking
lane's swept group, or of its BYTE group for programs 0, 1 and 2, after that
read and before the program ends is lost. Firmware must not write the codes
of taking lanes while ``STATUS.TRAIN_BUSY`` is high. Tracker deltas to these
words are dropped from ``START`` until the program has ended, and the
trackers send their steps again afterwards (see Update path, training
guard).

Restore. Every program ends with the restore step. For each taking lane it
sends the result words on the code bus (the centers, with code 5 set to the
chosen read VREF for program 2), or the saved words for a failed lane, and
writes the same words to both copies of the current set point. Program 3 then
plays slot 7 once per rank with the chosen DRAM VREF, or with the saved one if
every taking lane of the rank failed. It does so after any abort that follows
the return of slot 8 on every rank. A program that ends before that has
written no DRAM VREF and plays no restore VREF_WRITE. A failed lane sets its
``TRAIN_ERR`` bit and ``ERR_STATUS.TRAIN``. For every taking lane the program
writes its results to the results store: index ``fsp * 64 + lane * 4 + k``
(``IND_CTRL.READ`` of target 4), with k 0 the left edges and k 1 the right
edges (code ``k`` of the word for bit ``k``, the lane's edge in all nine codes
for programs 0 and 1, zero for a failed bit), and k 2 holding the VREF in bits
7:0, the program in bits 10:8, the lane's failure in bit 16 and
``VREF_UNKNOWN`` in bit 17. The VREF is the one in use after the restore: the
lane's BYTE code 5 for program 2 and the value slot 7 wrote to the lane's rank
for program 3. Programs 0, 1 and 4 write zero in bits 7:0. An aborted program
writes zero left and right edges for every taking lane. Entries not written by
a program read back undefined. The restore's writes to the two copies set the
words' valid bits as APB code writes do, so training can make a set point's
record valid. They make no lane dirty, because the PHY already holds the
words.

Unknown DRAM VREF. After program 3 the DRAM VREF of a rank is known only when
the rank's restore VREF_WRITE ended cleanly. It is unknown in these cases:

* the window was lost before the last restore beat, which skips the restore,
  also before slot 8 of the rank had ended or before any VREF_WRITE of the
  sweep
* the window ended after the last restore beat and cut the restore VREF_WRITE
  of the rank or kept it from playing
* the restore VREF_WRITE of the rank did not end cleanly
* the restore VREF_WRITE was not played because slot 8 did not end cleanly on
  every rank.

The DRAM can then hold the saved VREF, a sweep VREF or neither. Every taking
lane of such a rank sets bit 17 and bit 16 of its results word 2 and its
``TRAIN_ERR`` bit, and ``ERR_STATUS.TRAIN`` is set. Bits 7:0 of that word then
hold the saved DRAM VREF of the rank if slot 8 of the rank ended cleanly, and
zero otherwise. Firmware must write the DRAM VREF of that rank again, with the
saved value where bits 7:0 are not zero. Bit 17 is zero for programs 0, 1, 2
and 4, for a program 3 not started, and for every rank whose restore
VREF_WRITE ended cleanly, and bits 7:0 are then the value that VREF_WRITE
wrote.

CA training. Program 5 trains the CA word of every taking channel, on all of
them in parallel. A channel takes part when it exists in the build, is enabled
in ``CTRL.CH_EN`` and any of its lanes is set in ``LANES``. The program runs
these steps:

1. Save. The CA word of each taking channel is read from the pending copy of
   the current set point, before the program asks for its window.
2. Enter. Slot 10 (CA_ENTER) is played once per rank. Firmware loads there
   the commands that put a rank into command-bus training.
3. CA sweep. At each delay point one beat per taking channel sets CA0 to CA6
   to their point values and keeps both CS codes at their saved values. Slot
   11 (CA_PATTERN) is then played once per rank.
4. CS sweep. At each delay point one beat per taking channel holds CA0 to CA6
   at their new centers, or at their saved values in a channel with a failed
   CA bit, and sets both CS codes to their point values. Slot 11 is then
   played once per rank.
5. Restore. For each taking channel the result word, or the saved word of a
   failed channel, is sent on the code bus and written to both copies of the
   current set point. Only then is slot 12 (CA_EXIT) played once per rank,
   because the DRAM takes its exit command through the restored codes.

CA bit ``i`` passes at a point on a rank when center bit ``i`` of byte 0 of
every beat of every pattern capture of the rank's slot 11 equals the expected
pattern, and it passes at the point when it passes on every rank. In the CS
sweep a point passes for the CS code of rank ``r`` when all seven CA bits pass
on rank ``r``. Left edge, right edge and center of each CA bit and each CS
code follow the rule of the other programs. A channel fails when a CA bit or
the CS code of a rank present in the build has no passing point. With one
rank, code 8 is not swept: every beat keeps its saved value, and the result
word keeps it too.

A program 5 started by ``TRAIN_CTRL.START`` sweeps the absolute range of
``TRAIN_RANGE``, so every swept code takes the point's value. A program 5
started by the retrain scheduler sweeps relative to the codes in use, with the
active ``CA_TRACK.SPAN`` and ``CA_TRACK.STEP`` taken at its start. Its offsets
are ``-SPAN``, ``-SPAN + STEP`` and so on, up to the last offset not above
``+SPAN``, which gives ``D = floor(2 * SPAN / STEP) + 1`` points. The point
value of a code is its saved value plus the offset, clamped to 0 and 255, and
its edges and center are point values of that code. ``TRAIN_VREF`` takes no
part in program 5.

For each taking channel ``c`` the program writes its results at index
``fsp * 64 + (c * NUM_RANKS * 2) * 4 + k``, where k 0 holds the left edges and
k 1 the right edges (codes 0 to 8 in the order of the CA word, zero for a
failed code and for code 8 with one rank), and k 2 holds zero in bits 7:0, the
program in bits 10:8, the channel's failure in bit 16 and ``CA_MODE_UNKNOWN``
in bit 18. These are the entries of lane ``c * NUM_RANKS * 2``, so program 5
replaces what a program of that lane wrote there and is replaced by the next
one, and bits 10:8 tell which program wrote them. Program 5 reports every
failure, a refusal included, in the ``TRAIN_ERR`` bit of lane
``c * NUM_RANKS * 2`` of each channel concerned and sets no other
``TRAIN_ERR`` bit. A failed channel also sets ``ERR_STATUS.TRAIN``.

Unknown CA mode. From its first CA_ENTER to the end of its last CA_EXIT the
program keeps ranks in command-bus training, where they take no ordinary
command. When the window ends after the fit decision and before slot 12 has
been played to its end on every rank, every taking channel sets bits 18 and 16
of its results word 2 and its ``TRAIN_ERR`` bit, and ``ERR_STATUS.TRAIN`` is
set. The saved CA words are then written back to the pending copy with their
CA units made dirty, replacing any result word that the restore had written,
so a code-batch phyupd is raised at once and its window sends them. A CA_EXIT
that is played but does not end cleanly has the same effect, the write-back of
the saved words included, because the rank may have taken the exit through
codes it could not decode. In both cases firmware must bring the ranks out of
command-bus training. A frequency change while program 5 runs
aborts it as any program, and its restore, slot 12 on every rank included, is
played before the window closes.

Windows. Before ``CTRL.INIT_DONE`` a program runs in the initialization
period with no budget limit, on the set point made current by ``BOOT_FSP``
or ``FSP_SWITCH``. After it, ``TRAIN_CTRL.START`` raises
``dfi_phymstr_req``, and the program runs in the phymstr window after the
code batch and before due measurements. A program starts only when the
window's remaining budget covers its cost, which includes the restore. The
fit is decided in the first cycle of the window's training phase, against the
budget remaining in that cycle. The cost is the sum over every sequence the
program plays (per rank) of its declared length plus three cycles for the
request and its completion, one cycle per code-bus beat, and eight cycles per
delay point and per VREF point for the pipeline. With ``D`` delay points,
``V`` VREF points (1 for programs 0, 1 and 4), ``L`` taking lanes, ``C``
taking channels, ``R`` = ``NUM_RANKS`` and ``S``, ``S7``, ``S8``, ``S10``,
``S11`` and ``S12`` the ``LENGTH`` of the program's slot and of slots 7, 8,
10, 11 and 12 plus three, the cost in cycles is:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``PROGRAM``
     - Cost
   * - 0, 1, 4
     - ``D * (L + R*S + 8) + 8 + L``
   * - 2
     - ``V * (L + 8 + D * (L + R*S + 8)) + 2*L``
   * - 3
     - ``R*S8 + V * (R*S7 + 8 + D * (L + R*S + 8)) + L + R*S7``
   * - 5
     - ``R*S10 + 2*D*(C + R*S11 + 8) + C + 8 + R*S12``

For example, a program 5 with slots 10 to 12 of 40 cycles and nine points
(a retrain with ``SPAN`` 4 and ``STEP`` 1) on four channels of two ranks costs
1,948 cycles, and on the one channel and rank of the small build 1,031
cycles.

The program's use of the window, from the cycle of the fit decision to its
last restore beat and, for program 3, the end of its last restore VREF_WRITE
or, for program 5, the end of its last CA_EXIT, takes no more cycles than its cost, also when every sequence runs to its
declared length. The restore's writes to the code store follow outside the
window and are not part of the cost. A program that does not fit is not started and
ends as an error (below). A phymstr request for training that is withdrawn
is raised again after the retry gap. ``TRAIN_CTRL.START`` reads 1, and
``STATUS.TRAIN_BUSY`` is high, from the write that sets it until the program
has ended; a write of 1 while it runs is ignored. Starts held behind a retrain
and the starts of the retrain scheduler follow Command/address drift tracking.

A unit that becomes dirty after the code batch of a training window is
served only by a later window, so it waits for the rest of the program. The
update-latency bound of Ages and latency holds only for programs whose cost
is below ``AGE_HARD``, and for retrains under the budget rules of
Command/address drift tracking. A longer retraining program can leave a unit
unserved at ``AGE_MAX``, which sets ``ERR_STATUS.LATENCY`` as for any unit. Firmware
that runs such a program after ``CTRL.INIT_DONE`` must split its range into
several programs or accept the error.

Start wait. A start waits for its saved words, its cost and a phymstr window.
The wait of a start is the number of counted cycles from the cycle after its
``START`` write up to the fit decision, the first cycle of the window's
training phase, which is not counted. A cycle counts when neither low power nor ctrlupd owns the interface.
While a frequency change or initialization owns it the count is held at zero,
so a frequency change during the wait starts the count again, and a start
written before ``CTRL.INIT_DONE`` is counted only from the end of
initialization. Residencies, ctrlupd windows and frequency changes are left
out because the controller decides how many of them it asks for, and how long
residencies and frequency changes last. A start issued by the retrain
scheduler, or a ``START`` held behind a retrain, is counted from the cycle
after it is issued. A start that ends before any window (``PROGRAM`` 6 or 7, a
zero slot length, no taking lane or channel) has no wait. With a controller
within its legal times, no APB code write during the wait and no CA unit
dirty when the wait begins, the wait is at most

``T_START_WAIT = F + N*P + T_RETRY_GAP + T_CTRLUPD.MAX + 4*T_PHYUPD_RESP + 2*T_PHYUPD_MAX + T_PHYMSTR_RESP``

where ``N`` is the number of saved-word reads (``2*L`` for program 2, ``C``
for program 5 and ``L`` for the others, with ``L`` taking lanes and ``C``
taking channels), ``T_PHYUPD_MAX`` is the larger of
``T_PHYUPD_TYPE`` of ``PHYUPD_SEL.CODE_TYPE`` and of ``MEAS_TYPE``, and the
constants depend on the build:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Build
     - ``F``
     - ``P``
   * - large
     - 448
     - 80
   * - small
     - 280
     - 38

``F`` covers the delivery of the start, the cost (150 cycles), the gaps
between ctrlupd windows, an oscillator measurement that finishes after its
window (18 cycles per channel and rank), the raise and the code batch of the
window. ``P`` covers one code stream and the drain of a full update queue
ahead of each saved-word read. The other terms are the active copies of their
registers. They cover a phymstr retry gap, one ctrlupd request that is not
acknowledged, two phyupd handshakes that hold off the raise (response, window
and the fall of the acknowledge each) and the response to the phymstr. The
bound assumes that ``T_PHYMSTR_WINDOW`` covers the code batch of every lane
(64 cycles in the large build), because a window whose batch runs out of
budget skips training.

When the count passes ``T_START_WAIT`` before the fit decision,
``ERR_STATUS.TRAIN_WAIT`` is set no later than the fourth cycle after the
counted cycle that took it past, once per start, and the start keeps waiting.
A wait of at most ``T_START_WAIT`` never sets it. The bound is computed from
the active copies in use, and a commit during the wait reaches it within four
cycles. The fit decision follows the acknowledge of the phymstr window that
carries the program by the window's code batch, so the wait up to that
acknowledge is within the same bound.

Errors and aborts. A program whose ``PROGRAM`` value is 6 or 7, that does
not fit its window, or whose sequence slot (slot 7 or 8 as well for program 3,
slot 10, 11 or 12 for program 5) has a length of zero is not started: every taking lane sets its ``TRAIN_ERR``
bit, ``ERR_STATUS.TRAIN`` is set and nothing else changes. The ``PROGRAM``
and slot-length checks are made when ``START`` is written, so no phymstr
request is raised for them. The fit is checked in the window. A program whose
set point stopped being current at any time between ``START`` and the fit
decision is not started either, because its saved words may belong to another
set point. A program aborted
by a sequence that does not end cleanly, or by a frequency change
(``dfi_init_start``) while it runs, jumps to the restore step with every
taking lane failed, and the restore finishes before the window closes. A
set-point switch (``FSP_SWITCH``) while a program runs aborts it as a
frequency change does. If
the window ends before the restore's last beat has been sent (the controller
dropped its acknowledge, a protocol error), the saved words are written back
to the pending copy with their units made dirty, so the next window that carries
codes replaces the sweep codes at the PHY. Program 3 then reports the DRAM VREF
of every rank as unknown (see above). Such a program ends as an abort: every
taking lane sets its ``TRAIN_ERR`` bit and its results hold zero edges. A
window lost after the restore's last beat, while the restore's sequences
still play, fails every taking lane, and the results keep the edges found. A
reset ends a program at once, and no code of it is used after the reset. After any program that changed the WR or BYTE
group of a lane, the oscillator tracker reloads the filter state of that
lane's channel and rank (see Oscillator tracker). With ``LANES`` selecting no
taking lane, or for program 5 no taking channel, a program ends at once with
no error.

Command/address drift tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CA and CS delays of a channel drift with temperature and supply as its
write path does, but the DRAM offers no way to sample them while it takes
ordinary commands. The block therefore follows the drift of each channel
through the oscillator tracker's filtered delay of rank 0 and, when a channel
has drifted far enough, retrains its CA word with program 5 over a narrow
range around the codes in use, in a phymstr window. The retrain scheduler
issues these programs through the same start path as ``TRAIN_CTRL.START``.
Tracking is controlled by these registers:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Use
   * - ``CTRL.CA_TRACK_EN``
     - Channels become due only while it is set. While it is low every due
       bit is clear.
   * - ``CA_TRACK``
     - ``DRIFT``, the drift in taps that makes a channel due, ``MAX_EXP``,
       the exponent of the periodic retrain (0 turns it off), and ``SPAN``
       and ``STEP``, the relative sweep of a retrain
   * - ``RETRAIN``
     - ``BACKOFF``, the pause after a retrain that did not end cleanly, and
       ``STRIKES``, the number of such retrains in a row that disarms a
       channel
   * - ``RETRAIN_AGE``
     - ``MAX``, the age at which a waiting request sets
       ``ERR_STATUS.RETRAIN_LATE``
   * - ``RETRAIN_CTRL``
     - ``REQ`` bit ``c`` makes channel ``c`` due, ``ARM`` bit ``c`` re-arms
       it and clears its strike count
   * - ``RETRAIN_STATUS``
     - ``DUE`` per channel of the current set point, ``DISARMED`` per
       channel, ``BUSY`` while a retrain is issued and has not ended,
       ``NOFIT`` and ``FW_HELD``
   * - ``STRIKE_COUNT``
     - strikes per channel

References. The block keeps a CA reference and a drift per set point and
channel, in taps of the filtered delay of the channel's rank 0. A filter
update or load of rank 0 of channel ``c`` in set point ``f`` (see Oscillator
tracker) gives the value ``T = (F + 128) >> 8`` of the new filter state ``F``,
and acts on the reference of ``c`` in ``f`` as follows:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Reference and drift
   * - a program 5 on set point ``f`` that takes the channel ends cleanly,
       started by firmware or by the scheduler
     - marked to be retaken
   * - an APB write of the channel's CA word in ``f`` is accepted, whatever
       ``IND_MASK`` holds
     - marked to be retaken
   * - first rank 0 update or load while marked
     - reference ``T``, drift zero, mark cleared
   * - rank 0 load (after a reset, an enable or an invalidation) with a
       reference held
     - reference ``T``, drift kept, so an invalidation does not discard the
       drift measured so far
   * - any other rank 0 update with a reference held
     - drift is the drift kept at the last load or retake, plus ``T``,
       minus the reference

A program ends cleanly when it was started, fitted its window, was not
aborted and none of its taking channels failed. The drift saturates at -512
and 511. Filter events of rank 1 take no part. From reset a channel has
neither a reference nor a mark in any set point, and its drift counts as zero
until a reference is taken and while a mark waits. References and drifts
follow the filter events whether tracking is enabled or not.

Due rules. While ``CTRL.CA_TRACK_EN`` is set, a channel of the current set
point that is present in the build and enabled in ``CTRL.CH_EN`` becomes due
in these cases:

* it has neither a reference nor a mark in the current set point;
* the size of its drift is ``CA_TRACK.DRIFT`` or more;
* ``CA_TRACK.MAX_EXP`` is not zero and the low ``MAX_EXP`` bits of the pacing
  counter roll over to zero, which makes every such channel due;
* firmware writes 1 to its bit of ``RETRAIN_CTRL.REQ``.

A due bit is set no later than the eighth cycle after its cause and stays set
until a retrain of the channel ends cleanly or ``CTRL.CA_TRACK_EN`` is cleared,
which clears every due bit of every set point. A REQ write while tracking is
off, or for a channel absent or disabled, is ignored. Due bits are kept per set
point, so those of another set point wait until it is current again.
``RETRAIN_STATUS.DUE`` shows those of the current set point. Firmware must set
every CA word of a set point, by training or by APB writes, before it enables
tracking, because a channel with neither a reference nor a mark is due at once
and a retrain sweeps around the codes in use.

Retrain scheduler. The scheduler issues a retrain when tracking is enabled, a
channel of the current set point is due and armed, no program is issued or
running, no ``START`` is held, ``RETRAIN_STATUS.NOFIT`` is clear and no backoff
runs. The retrain is one program 5 for every channel of the current set point
that is due, armed and enabled, with all lanes of these channels in place of
``LANES`` and the relative sweep. The sequencer takes it as a ``START``: its
set point, ``CTRL.CH_EN`` and the active copies are taken when it is issued,
it reads its saved words, raises ``dfi_phymstr_req`` (or runs in the
initialization period before ``CTRL.INIT_DONE``), is fitted and restores, and
it is guarded, counted for ``T_START_WAIT`` and refused as a firmware start
is. ``STATUS.TRAIN_BUSY`` is high while it runs, ``RETRAIN_STATUS.BUSY`` is set
from its issue until its program has ended, and ``TRAIN_CTRL.START`` does not
read 1 for it. Only one program is issued or runs at a time. Once issued, a
retrain runs to its end, also when ``CTRL.CA_TRACK_EN`` is cleared meanwhile.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - End of a retrain
     - Due bits of its channels
     - References
     - Strike counts
     - Next retrain
   * - clean
     - cleared
     - marked to be retaken
     - zero
     - as soon as a channel is due
   * - failed, aborted, or not started (refused at ``START`` or at the fit,
       or its set point no longer current)
     - kept
     - unchanged
     - one more for each of its channels
     - no earlier than ``RETRAIN.BACKOFF`` cycles after the end

A retrain is judged as a whole, so a channel that passed in a retrain that
did not end cleanly keeps its due bit and takes a strike as well. A channel
whose strike count at the end of a retrain is ``RETRAIN.STRIKES`` or more is
disarmed: its
``RETRAIN_STATUS.DISARMED`` bit and ``ERR_STATUS.RETRAIN`` are set, and it is
left out of every retrain, with its due bits kept, until firmware writes 1 to
its bit of ``RETRAIN_CTRL.ARM``, which clears the bit and the strike count.
Strikes count per channel over every set point, and only retrains count them.
A clean firmware program 5 also clears the due bits of its channels in its
set point and marks their references to be retaken, because it has just
recentered their buses, but it leaves their strike counts as they are.

Firmware starts. With no retrain issued, a ``TRAIN_CTRL.START`` write passes
to the sequencer in the same cycle as before, so a block with tracking off
behaves exactly as one without the scheduler. A ``START`` written in the cycle
in which a retrain would be issued goes first, and the retrain waits for its
end. A ``START`` written while a retrain is issued and has not ended is held:
``PROGRAM`` and ``LANES`` are taken at the write, ``TRAIN_CTRL.START`` reads 1
and ``RETRAIN_STATUS.FW_HELD`` is set. The held start is issued no later than
the second cycle after the retrain's program has ended (``STATUS.TRAIN_BUSY``
low), ahead of any further retrain, and its set point, ``CTRL.CH_EN``, the
active copies and the checks made at ``START`` are taken then. A write of 1 to
``START`` while a start is held or a firmware program runs is ignored. Only a
reset drops a held start.

Request age. A retrain request has an age, which counts every cycle while
``RETRAIN_STATUS.DUE`` is not zero, also in residencies, backoffs and
retrains, and restarts at zero in every cycle in which ``DUE`` is zero. When the
age reaches ``RETRAIN_AGE.MAX``, ``ERR_STATUS.RETRAIN_LATE`` is set, no later
than the fourth cycle after, once until ``DUE`` has been zero again.

Budgets. At every commit, and when ``CTRL.CA_TRACK_EN`` is set, the block
computes the cost of the largest retrain, program 5 with
``C = NUM_CHANNELS``, ``R = NUM_RANKS``, ``D`` from the active
``CA_TRACK.SPAN`` and ``STEP``, and the lengths of slots 10 to 12 as they
stand in that cycle. When that cost exceeds the active ``T_PHYMSTR_WINDOW``,
``RETRAIN_STATUS.NOFIT`` is set no later than 64 cycles after that cycle, and
no retrain is issued while ``NOFIT`` is set. ``ERR_STATUS.CONFIG`` is set with
it only while ``CTRL.CA_TRACK_EN`` is set, so a block with tracking off never
reports a setting that it does not use. ``NOFIT`` is cleared by the first
check that fits, within the same 64 cycles. Slot lengths written after a
commit are not checked
until the next one, and the check leaves out the code batch that precedes the
program in its window, so firmware should keep the largest retrain at least
64 cycles below ``T_PHYMSTR_WINDOW`` to avoid a retrain that does not fit.

A retrain raises ``dfi_phymstr_req`` only while every dirty or in-flight
unit's age is below ``AGE_HARD - T_PHYMSTR_RESP - 8`` (zero when that is
negative). The rule is checked when the request would rise, with the active
copies of that cycle, and a change of them holds the request back as in
phyupd. A request already
raised stays up when a unit passes the limit. The phymstr of a firmware start
is raised without this rule. Firmware must also keep ``T_PHYMSTR_WINDOW + T_PHYMSTR_RESP`` below
``AGE_HARD``, which the block does not check. Together these keep the
update-latency bound with retraining on, because every phymstr window begins
with the code batch. A unit dirty when a retrain's request rises is then
served in that window's batch, and a unit that becomes dirty after the batch
is still below ``AGE_HARD`` when the window and its handshake have ended. The
default ``T_PHYMSTR_WINDOW`` is 2,048 cycles, twice its earlier value, so that
the retrain of the example under Training sequencer fits. With the defaults
(``AGE_HARD`` 3,904, ``T_PHYMSTR_RESP`` 256, ``T_PHYMSTR_WINDOW`` 2,048 and
``AGE_MAX`` 4,096):

* a retrain is raised only while every unit is younger than
  3,904 - 256 - 8 = 3,640 cycles, so the window opens before such a unit
  reaches 3,640 + 256 + 8 = 3,904 cycles, and its batch of at most 64 cycles
  serves it before 3,968 cycles, below 4,096;
* a unit that becomes dirty after the batch is at most
  2,048 + 256 = 2,304 cycles old when the window and the acknowledge have
  ended, below 3,904, and is then served by the rules of Ages and latency.

Events that meet a retrain resolve as follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Outcome
   * - ``TRAIN_CTRL.START`` while a retrain waits for its window or runs
     - held and issued after the retrain's program has ended (see Firmware
       starts above)
   * - ``TRAIN_CTRL.START`` while channels are due but no retrain is
       issued (a backoff, ``NOFIT``, a running firmware program)
     - taken as usual, or ignored while a firmware program runs. A retrain
       is issued only after the firmware program has ended.
   * - frequency change before the fit decision
     - the retrain is not started, because its set point stopped being
       current (see Training sequencer, Errors and aborts). It ends as not
       started: ``TRAIN_ERR``, ``ERR_STATUS.TRAIN``, a strike and the
       backoff. The due bits of the earlier set point are kept for its
       return.
   * - frequency change while the program runs
     - the program is aborted, its restore and slot 12 on every rank are
       played before the window closes, and it ends as aborted, with a
       strike and the backoff
   * - low-power request while the retrain waits for its window
     - refused by the hard-age rule from the cycle in which the program,
       having read its saved words, asks for its window and the retry gap of
       phymstr has passed, whether or not the raise rule above holds its
       phymstr back. Acknowledged before that cycle, and a retrain issued
       during the residency reaches the sequencer after it.
   * - low-power request while the retrain's window is open
     - not acknowledged, as for any open window
   * - APB write of a CA word of a taking channel while the retrain waits
     - a write that lands before the program reads its saved word is swept
       around. A later write makes the CA unit dirty and is sent by the next
       batch, but the restore replaces it in both copies, so it is lost as
       for any program. In both cases the write marks the channel's
       reference to be retaken, and a clean end marks it again.
   * - APB write of a CA word of a taking channel while the program runs
     - lost to the restore in the same way, because the saved word is read
       only once. The CA unit is dirty from the write and its next batch
       sends the restored word. The reference is marked by the write and
       again by a clean end, and is retaken at the first rank 0 filter event
       after the later mark.
   * - commit while a retrain waits or runs
     - the retrain keeps the ``SPAN`` and ``STEP`` taken at its issue. A
       ``NOFIT`` from the commit holds back only later retrains.
   * - ``RETRAIN_CTRL.REQ`` or ``ARM`` while a retrain waits or runs
     - a due bit set by ``REQ`` for a channel of the retrain is cleared by
       its clean end. ``ARM`` clears the strike count and the disarm at
       once, and the end of the retrain then counts from zero.
   * - ``CTRL.CA_TRACK_EN`` cleared while a retrain waits or runs
     - every due bit is cleared, and the retrain runs to its end, which
       changes strikes and backoff as usual
   * - reset
     - the program ends at once, and references, drifts, due bits, strikes,
       the backoff, a held start and ``NOFIT`` are cleared. A rank left in
       command-bus training is not known to the block, so firmware
       initializes the DRAM again as after any reset.

To change a CA word safely while tracking is enabled, firmware clears
``CTRL.CA_TRACK_EN``, waits for ``RETRAIN_STATUS.BUSY`` to fall, writes the
word and sets the enable again.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Event
     - ``ERR_STATUS`` bit
     - Effect
   * - code-batch phyupd not acknowledged within tphyupd_resp
     - PHYUPD_TIMEOUT
     - withdrawal, retry after the gap, escalation at AGE_MAX
   * - phymstr not acknowledged within its response time
     - PHYMSTR_TIMEOUT
     - withdrawal, retry after the gap
   * - lane or CA unit unserved at AGE_MAX
     - LATENCY
     - phymstr escalation when enabled
   * - code clamped at 0 or 255, read VREF steps included
     - SATURATION
     - code clamped, never wrapped, ``SAT_LANE`` bit set
   * - read return stray, outside its range or missing
     - RD_RETURN
     - channel's tags failed, measurement discarded, stray returns dropped
       in the drop window that follows
   * - sequence past its declared length
     - SEQ_OVERRUN
     - sequence aborted, measurement discarded
   * - phyupd or phymstr protocol violation
     - PROTOCOL
     - ignored
   * - unmapped ``dfi_frequency``
     - FREQ_UNMAPPED
     - change refused
   * - switch to a set point whose record is not valid
     - FSP_INVALID
     - change refused
   * - measurement phyupd not acknowledged
     - MEAS_TIMEOUT
     - retried at the next due point
   * - delta for a set point no longer current or an invalid word
     - DELTA_STALE
     - delta dropped
   * - training sweep failed or aborted
     - TRAIN
     - saved codes restored
   * - program 5 window ended before slot 12 was played on every rank, or a
       CA_EXIT did not end cleanly (``CA_MODE_UNKNOWN``)
     - TRAIN
     - results word 2 bits 18 and 16 and ``TRAIN_ERR`` of each taking
       channel, saved CA words written back dirty after a lost window,
       firmware recovers the ranks
   * - training start waiting longer than ``T_START_WAIT``
     - TRAIN_WAIT
     - none, the start keeps waiting
   * - low-power or frequency-change protocol violation
     - LP_PROTOCOL
     - ignored or deferred as in the collision table
   * - ctrlupd protocol violation
     - CTRLUPD
     - ignored
   * - a channel reached ``RETRAIN.STRIKES`` retrains in a row that did not
       end cleanly
     - RETRAIN
     - channel disarmed with its due bits kept until ``RETRAIN_CTRL.ARM``
   * - retrain request waiting ``RETRAIN_AGE.MAX`` cycles
     - RETRAIN_LATE
     - none, set once per request
   * - commit leaves the largest retrain above ``T_PHYMSTR_WINDOW``
     - CONFIG
     - ``RETRAIN_STATUS.NOFIT``, no retrain until a commit that fits

``irq`` is high in the cycle after an enabled bit is set and stays high until
the bit is cleared or disabled.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Bound
   * - update latency
     - every lane and CA unit served before ``AGE_MAX`` (default 4,096
       cycles) with a controller within its legal times, also with CA
       tracking on and retrains raised while units are dirty
   * - window length
     - a code-batch phyupd window serving all 16 lanes and the four CA words
       with the default ``T_PHYUPD_TYPE0`` holds the interface at most 64
       cycles, also with all three trackers stepping
   * - tracking accuracy
     - applied read center within two taps of the true center in at least
       99% of samples, with the eye above and a ramp of 2^-15 taps per cycle
   * - read VREF tracking accuracy
     - applied read VREF within two codes of the true vertical center in at
       least 99% of samples, with a slow ramp of the vertical center and
       Gaussian noise on the sampled level
   * - idle windows
     - with noise and no drift, all three trackers and CA tracking enabled
       (``CA_TRACK`` at its reset value), at most one window per 65,536
       cycles once the intervals have backed off
   * - clock enables in self-refresh
     - with all three trackers and CA tracking enabled, each tracker and
       sequencer enable low in at least 95% of low-power cycles

Current build
-------------

Every unit described in this manual is built. Deviations of the current
build from this manual are recorded in the known-issues list.
