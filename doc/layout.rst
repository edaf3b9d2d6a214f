Layout
======

The whole block (``fmp_top``) is laid out in both builds at full size, and
each of its units is laid out on its own beside it. Every layout is
synthesized, placed, routed and finished under the stock OpenROAD flow
scripts on ASAP7, with the settings of one ``pnr/config.mk``. The whole block
is timed against ``pnr/top.sdc``, which holds the block's interface
constraints (interface specification, section Port timing) and is also read
by ``make synth``. Each unit is timed against ``pnr/unit.sdc``, which gives
every unit port one share of the period. The routed netlist of each layout
is then proved equal to its RTL. ``make pnr`` runs all of this and then
``make gate-sim``, the gate-level simulation of both synthesized netlists
(test plan, section Gate-level simulation). It is a release check, not part
of CI.

The tools that run each step, and their versions, are listed in
``tools/README.rst``.

Scope
-----

The layouts are listed in ``pnr/units.txt``, one line each with the build,
the module, its parameters and, for the whole block, its constraint file.

.. list-table::
   :header-rows: 1

   * - Build
     - Layouts
   * - large
     - the whole block (``top``); the units ``csr``, ``phyupd``, ``ctrlupd``,
       ``latency_timers``, ``upd_arbiter``, ``lp_freq``, ``code_file``,
       ``cmd_inject``, ``rdc_tracker``, ``osc_tracker``, ``vref_tracker``,
       ``retrain``; of the training sequencer, its blocks ``train_ucode``,
       ``train_cost``, ``train_ctrl``, ``train_word``, ``train_eval`` and
       ``train_results`` at full size, and the whole sequencer at two
       channels (``train_seq_2ch``)
   * - small
     - the whole block (``top``); the units ``csr``, ``latency_timers``,
       ``upd_arbiter``, ``lp_freq``, ``code_file``, ``cmd_inject``,
       ``rdc_tracker``, ``osc_tracker``, ``vref_tracker``, ``retrain``,
       ``train_seq``

The whole block is ``fmp_top`` read from the build's file list
(``rtl/fmp_large.f`` or ``rtl/fmp_small.f``). It holds the top level, every
unit, the four clock gates (``fmp_clock_gate``, one ``ICGx1_ASAP7_75t_R``
each, as ``FMP_ASAP7_CELLS`` selects) and the reset synchronizer
(``fmp_reset_sync``). The large build closed at full size, with its 12 RAM
tiles, so no reduced size of the whole block is laid out.

The unit layouts remain because each one closes in a few minutes and
points at the unit when one fails. The training sequencer of the large build
has 42,894 cells when synthesized alone, so it is split one level further.
Its six blocks are laid out at full size. The logic of ``fmp_train_seq``
itself, which joins them, is laid out as a unit only with the sequencer
reduced to two channels (``NUM_CHANNELS=2``, eight lanes), which keeps every
block and every line of its RTL at a smaller width.

In the small build only the units whose logic depends on the build's
parameters are laid out again. ``fmp_phyupd`` and ``fmp_ctrlupd`` have no
parameters and read no build define, so their large-build layouts stand for
both builds.

Running
-------

``make pnr BUILD=<folder>`` needs ``FLOW_HOME`` to point at the OpenROAD
flow scripts, as ``make synth`` does. ``PNR_CORES`` (4 by default) sets the
threads of synthesis, layout and the equivalence check. Layouts run one after
the other, the whole block last. ``ONLY='regex'`` selects layouts by
``name.build``, for example ``make pnr ONLY='^rdc_tracker\.'``, or
``make pnr ONLY='^top\.'`` for the whole block of both builds. With ``ONLY``
set, the gate-level simulation is left out and must be run as
``make gate-sim``.

For each layout the runner (``pnr/run_pnr.py``) takes these steps in
``<BUILD>/pnr/<name>.<build>/``:

#. synthesis at the slow corner against the layout's constraint file, which
   also writes the intermediate stages that guide the equivalence check;
#. the flow's ``route`` and then ``finish`` targets, with the netlist put in
   place of the flow's own synthesis result so that make does not build it
   again;
#. the checks below, from the figures that ``pnr/final_checks.tcl`` writes
   after the flow's final report;
#. the equivalence check of ``6_final.v`` against the RTL.

``<BUILD>/pnr/summary.txt`` holds one row per layout and the reason of every
failure, and ``make pnr`` prints it at the end. The ten worst endpoints of
each layout for setup and hold at each corner, with the number of cells on
the path (buffers and hold cells included), are written to
``worst_paths.txt`` in the layout's reports folder.

A layout fails, and with it the target, on any of the following. A step that
does not run, a report that is missing and a line of a report that cannot be
read are failures too.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails on
   * - Setup slack, slow (WC) and fast (BC) corner
     - worst slack below 0 at either corner, after extraction of the routed
       wires
   * - Hold slack, slow and fast corner
     - worst slack below 0 at either corner
   * - Routing
     - a signal net of two or more pins without wire, or a fault of the
       router's wiring check (open, dead end or loop)
   * - Router DRC
     - a violation in the detailed router's report (``5_route_drc.rpt``) or in
       the router's rule check of the finished layout
       (``6_route_drc_final.rpt``)
   * - Equivalence
     - any exit status of the equivalence checker but 0, with the RTL's x
       values free and, where that fails, taken as any value

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Platform
     - ASAP7, 7.5-track RVT cells, NLDM libraries
   * - Corners
     - WC (SS, 0.63 V, 100 C) for the steps and the reports, BC (FF, 0.77 V,
       25 C) timed beside it
   * - RAM tiles
     - ``fakeram7_256x32`` through ``ADDITIONAL_LEFS`` and
       ``ADDITIONAL_LIBS``, halo of 2 um, placed by the flow's macro placer
   * - Core utilization
     - 45%, 36% for ``cmd_inject`` of the large build, whose 4,002 port bits
       need a longer die edge
   * - Placement density
     - 0.60
   * - Core margin, aspect ratio
     - 2 um, 1

The die of each layout follows from its cell area and the core utilization.
The square die of the large whole block, 240.6 um on a side, holds its 12
RAM tiles (8.36 by 42 um each) with room to spare.

Constraints
-----------

Whole block
~~~~~~~~~~~

``pnr/top.sdc`` times ``fmp_top`` against the 360 MHz clock on ``clk``. The
clock is propagated through the tree that the layout builds, the four clock
gates included, so the gated registers of the trackers and the sequencer are
timed like every other register. The port delays are those of the interface
specification (section Port timing).

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,778 ps
   * - Clock uncertainty
     - 50 ps for setup, 20 ps for hold, for the reasons given under Units
   * - Input delay, every input but ``clk``, ``rst_n`` and ``test_enable``
     - 833 ps maximum, 56 ps minimum (0.30 and 0.02 of the period)
   * - Output delay, every output
     - 833 ps maximum, -56 ps minimum
   * - ``rst_n``
     - false path (see below)
   * - ``test_enable``
     - held at 0 by case analysis
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

The controller, the PHY and the APB bridge hold their ends of the ports in
registers of ``clk``. The 30% left outside the block covers the far
register's clock-to-output time, any gates after it and the wire. The
minimum input delay is the clock-to-output time of a bare register at the
fast corner with no wire, and the negative minimum output delay is a hold
time of the far register of the same size, with no credit for the wire. The
far registers are taken to be clocked when ``clk`` reaches the block's pin,
so the minimum delays do not include the insertion delay of the block's own
tree (166 to 412 ps in the large build at WC). Hold repair therefore delays
many input paths, which is the pessimistic side for hold.

``rst_n`` may change at any time, and its one load is the data input of the
first flip-flop of the reset synchronizer. A sample taken while it changes
can be metastable and has a whole cycle to settle before the second
flip-flop takes it, so this one path from the pin is a false path. The
output of the synchronizer, which drives the synchronous reset of every
register and holds the APB outputs low, is timed like any other data path.

``test_enable`` forces the four clock gates open for scan. It is a static
input, low in functional mode, so it is held at 0 while the functional clock
is timed. Scan shift runs at its own slower clock, which is not timed here.
Case analysis changes timing only, and the equivalence check still compares
both values of the input.

Units
~~~~~

``pnr/unit.sdc`` times every unit against the one 360 MHz clock. A unit's
ports face registers or logic of other units in the same clock domain, so
each port carries a budget of the period.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk`` (and ``free_clk`` of ``osc_tracker``)
     - 2,778 ps; a virtual clock for ``train_ucode``, which is logic alone
   * - Clock uncertainty
     - 50 ps for setup, 20 ps for hold
   * - Input delay, every input but the clocks
     - 833 ps maximum, 139 ps minimum (0.30 and 0.05 of the period)
   * - Output delay, every output
     - 833 ps maximum, 139 ps minimum
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

``rst_n`` of a unit is driven by the reset synchronizer in the top level and
every unit resets synchronously, so ``rst_n`` is a data input with the same
delays as the others.

The two clocks of ``osc_tracker`` are defined as two clocks of the same
period. In the design ``clk`` is the gated copy of ``free_clk``, and the
paths between them are timed as paths between synchronous clocks.

The hold margin is smaller than the setup margin because a hold check
compares two paths from the same clock edge, so the period jitter that fills
most of the setup margin does not enter it. The clock tree and its skew are
timed from the extracted layout at both corners, and the 20 ps cover
variation and coupling that static timing does not see. With 50 ps for hold
as well, the first runs needed 2,400 to 7,100 hold buffers in each of the
larger units, and ``cmd_inject`` of the large build still failed hold at BC
by 2.5 ps.

There is no timing exception.

Results
-------

Cells are the standard cells of the finished layout, buffers and hold cells
included, taps and fillers left out. Area is that of the cells and macros in
square micrometres, utilization is that area over the core area, and slack
is in picoseconds after extraction of the routed wires. Minutes count
synthesis, layout and the equivalence check, on a machine shared with other
jobs.

Whole block
~~~~~~~~~~~

Measured by ``make pnr`` with ``ONLY`` set to the whole block and the changed
units, on commit ``f41c5a9``, the RTL with command/address drift tracking.
The only later change of the RTL removes one redundant term of a register
input in ``fmp_code_file`` (the landing-stage term of the queued CA write,
which the unit's dirty bit covers), so these layouts stand for ``d280845``
as well. The routed netlists were proved equal to the RTL of ``f41c5a9``,
not to that of ``d280845``. Both builds pass every check: no negative setup
or hold slack at either corner, no router DRC violation, every net routed
and no fault of the wiring check, and the routed netlist proved equal to
the RTL with its x values free.

.. list-table::
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - Cells after the layout's own synthesis
     - 69,354
     - 148,345
   * - Cells of the finished layout
     - 77,793
     - 182,920
   * - Hold buffers inserted
     - 4,784
     - 25,777
   * - RAM tiles
     - 3
     - 12
   * - Area
     - 11,891.3
     - 28,260.4
   * - Die
     - 161.0 um square
     - 240.6 um square
   * - Core utilization
     - 48.4%
     - 50.6%
   * - Setup slack, WC
     - 172.4
     - 175.7
   * - Hold slack, WC
     - 37.4
     - 36.8
   * - Setup slack, BC
     - 635.8
     - 632.2
   * - Hold slack, BC
     - 5.5
     - 6.9
   * - Router DRC violations
     - 0
     - 0
   * - Unrouted nets
     - 0
     - 0
   * - Equivalence
     - equal
     - equal
   * - Minutes
     - 5.4
     - 12.2

.. list-table:: Worst paths of the whole block, WC
   :header-rows: 1

   * - Build
     - Check
     - Slack
     - Cells
     - Start
     - End
   * - small
     - setup
     - 172.4
     - 29
     - ``dfi_init_start``
     - ``m_code_valid``
   * - small
     - setup
     - 250.3
     - 24
     - ``dfi_init_start``
     - ``m_cmd_valid[0]``
   * - small
     - setup
     - 250.5
     - 24
     - ``dfi_init_start``
     - ``m_cmd_wrdata_valid[0]``
   * - small
     - setup
     - 258.0
     - 24
     - ``dfi_init_start``
     - ``m_cmd_vertical[0]``
   * - small
     - setup
     - 436.5
     - 42
     - ``dfi_ctrlupd_req``
     - ``u_ctrlupd/room_reg[3]``
   * - small
     - hold
     - 37.4
     - 1
     - ``u_osc_tracker/u_filter/delay1_reg[6]``
     - ``u_osc_tracker/u_filter/delay2_reg[6]``
   * - large
     - setup
     - 175.7
     - 24
     - ``dfi_ctrlupd_req``
     - ``m_code_valid``
   * - large
     - setup
     - 203.4
     - 24
     - ``dfi_ctrlupd_req``
     - ``m_cmd_wrdata_valid[0]``
   * - large
     - setup
     - 205.6
     - 24
     - ``dfi_ctrlupd_req``
     - ``m_cmd_valid[0]``
   * - large
     - setup
     - 206.6
     - 24
     - ``dfi_ctrlupd_req``
     - ``m_cmd_vertical[0]``
   * - large
     - hold
     - 36.8
     - 1
     - ``u_osc_tracker/u_filter/pair_reg[4][2]``
     - ``u_osc_tracker/u_filter/pair_reg[5][2]``

The worst hold slack of both builds is at BC, between neighbouring registers
of the oscillator filter. It is 5.5 ps in the small build
(``change4_reg[8]`` to ``change5_reg[8]``) and 6.9 ps in the large build
(``ref_reg[2][3]`` to ``ref_reg[3][3]``). The ten worst hold paths of both
builds at WC, and of the small build at BC, all lie in the oscillator
filter. At BC in the large build two of the ten run instead from the result
data of the training word block (``u_train_seq/u_word/result_data_reg[66]``
and ``[70]``) to the write-data pins of a RAM tile of the results store,
with 7.6 ps and 8.0 ps.

The latest paths run from an input to an output in the same cycle, to the
valid outputs of the code and command buses. They start at the update
request (``dfi_ctrlupd_req``) in the large build and at ``dfi_init_start``
in the small build. A path from an input to an output has 40% of the period
inside the block. All ten worst setup paths of the large build are of this
kind, with 24 cells each. In the small build the latest path into a
register runs from ``dfi_ctrlupd_req`` to the room flag of ``fmp_ctrlupd``,
followed by the queued and issue registers of the code stream (38 cells,
445.4 ps and 457.0 ps). The latest paths by the layout estimate of
synthesis (Synthesis, section Critical logic), from the program counter of
the training sequencer, from the current set point of the low-power
controller and from the reset synchronizer, are not among the ten worst
setup paths of either build at either corner.

At ``8a8f1f2``, before command/address drift tracking, the worst setup
slack at WC was 134.0 ps in the large build and 328.3 ps in the small
build, on paths from the low-power requests to the same outputs. The small
build lost 155.9 ps and the large build gained 41.7 ps. Which part of the
new logic lengthens the path from ``dfi_init_start`` to ``m_code_valid`` in
the small build was not analysed.

Every path met its constraints, so no RTL change was needed. The large
build needed 25,777 hold buffers, 1,799 more than at ``8a8f1f2``: 22,301 in
the repair after clock-tree synthesis and 3,476 after global routing
(5,703 after global routing at ``8a8f1f2``). The small build needed 4,784,
232 fewer. Where the hold buffers stand was not examined in this run. In
the run on ``8a8f1f2`` many of them formed chains directly after the input
ports (see Constraints).

Units
~~~~~

The rows on ``f41c5a9`` were measured in two runs of ``make pnr`` with
``ONLY`` set. The first laid out the whole block above and the units whose
RTL changed with command/address drift tracking (``csr``,
``latency_timers``, ``upd_arbiter``, ``lp_freq``, ``code_file``,
``osc_tracker`` and the new ``retrain``, in both builds), and the second
the blocks of the training sequencer, ``train_seq_2ch`` and ``train_seq``
of the small build. The note on the later change of ``fmp_code_file``
under Whole block applies to these rows as well. The rows of ``phyupd``,
``ctrlupd``, ``cmd_inject``, ``rdc_tracker`` and ``vref_tracker`` were
measured by ``make pnr PNR_CORES=4`` on commit ``f043482``, the RTL with
read VREF tracking, and stand for ``d280845`` as well, because the RTL of
those units and the layout settings did not change since. The file of
shared definitions changed only in names that these units do not use. The
last column gives the commit of each row. Every unit passes: no negative
setup or hold slack at either corner, no router DRC violation, every net
routed and no fault of the wiring check, and the routed netlist proved
equal to the RTL. By the sum of their rows, the 16 layouts of the first run
took 36.0 minutes and the 8 of the second 15.2 minutes.

A unit's cell count differs from its share in the synthesis of the whole
design, because it is synthesized without the constants of its neighbours
and layout adds buffers for hold and at the ports.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Macros
     - Area
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Minutes
     - Commit
   * - ``csr``
     - large
     - 17,387
     - 0
     - 2,311.1
     - 51.7%
     - 641.1
     - 36.1
     - 852.0
     - 19.2
     - 0
     - 0
     - equal
     - 1.5
     - ``f41c5a9``
   * - ``phyupd``
     - large
     - 717
     - 0
     - 77.6
     - 56.3%
     - 775.5
     - 56.5
     - 921.7
     - 29.7
     - 0
     - 0
     - equal
     - 0.7
     - ``f043482``
   * - ``ctrlupd``
     - large
     - 627
     - 0
     - 77.6
     - 51.2%
     - 537.3
     - 64.6
     - 815.4
     - 17.5
     - 0
     - 0
     - equal
     - 0.7
     - ``f043482``
   * - ``latency_timers``
     - large
     - 4,110
     - 0
     - 515.5
     - 49.4%
     - 1,436.2
     - 55.7
     - 1,667.2
     - 18.9
     - 0
     - 0
     - equal
     - 1.0
     - ``f41c5a9``
   * - ``upd_arbiter``
     - large
     - 3,250
     - 0
     - 377.0
     - 53.3%
     - 280.0
     - 65.2
     - 683.7
     - 21.0
     - 0
     - 0
     - equal
     - 0.9
     - ``f41c5a9``
   * - ``lp_freq``
     - large
     - 1,827
     - 0
     - 204.8
     - 58.2%
     - 497.3
     - 67.5
     - 778.9
     - 21.9
     - 0
     - 0
     - equal
     - 0.6
     - ``f41c5a9``
   * - ``code_file``
     - large
     - 15,351
     - 6
     - 4,149.8
     - 47.2%
     - 651.1
     - 40.9
     - 862.5
     - 8.4
     - 0
     - 0
     - equal
     - 1.6
     - ``f41c5a9``
   * - ``cmd_inject``
     - large
     - 28,499
     - 3
     - 4,401.5
     - 44.8%
     - 803.2
     - 32.9
     - 974.4
     - 7.3
     - 0
     - 0
     - equal
     - 4.0
     - ``f043482``
   * - ``rdc_tracker``
     - large
     - 30,119
     - 0
     - 3,990.0
     - 47.6%
     - 423.6
     - 31.6
     - 757.8
     - 10.6
     - 0
     - 0
     - equal
     - 4.7
     - ``f043482``
   * - ``osc_tracker``
     - large
     - 10,479
     - 0
     - 1,460.9
     - 47.5%
     - 461.1
     - 26.9
     - 772.3
     - 1.0
     - 0
     - 0
     - equal
     - 1.8
     - ``f41c5a9``
   * - ``vref_tracker``
     - large
     - 9,194
     - 0
     - 1,234.9
     - 48.9%
     - 495.7
     - 49.3
     - 788.5
     - 10.8
     - 0
     - 0
     - equal
     - 2.2
     - ``f043482``
   * - ``retrain``
     - large
     - 4,047
     - 0
     - 529.2
     - 48.5%
     - 854.1
     - 54.7
     - 958.2
     - 15.0
     - 0
     - 0
     - equal
     - 1.5
     - ``f41c5a9``
   * - ``train_ucode``
     - large
     - 453
     - 0
     - 38.0
     - 57.1%
     - 288.3
     - 342.7
     - 686.8
     - 299.9
     - 0
     - 0
     - equal
     - 1.3
     - ``f41c5a9``
   * - ``train_cost``
     - large
     - 1,807
     - 0
     - 211.7
     - 53.9%
     - 516.4
     - 68.7
     - 802.4
     - 20.9
     - 0
     - 0
     - equal
     - 1.5
     - ``f41c5a9``
   * - ``train_ctrl``
     - large
     - 1,261
     - 0
     - 135.2
     - 57.9%
     - 245.5
     - 67.0
     - 668.3
     - 20.1
     - 0
     - 0
     - equal
     - 1.5
     - ``f41c5a9``
   * - ``train_word``
     - large
     - 10,847
     - 0
     - 1,527.8
     - 48.7%
     - 1,199.2
     - 37.2
     - 1,572.0
     - 19.1
     - 0
     - 0
     - equal
     - 2.2
     - ``f41c5a9``
   * - ``train_eval``
     - large
     - 34,889
     - 0
     - 4,955.7
     - 47.5%
     - 725.8
     - 38.4
     - 898.6
     - 12.5
     - 0
     - 0
     - equal
     - 3.3
     - ``f41c5a9``
   * - ``train_results``
     - large
     - 596
     - 3
     - 1,116.2
     - 46.4%
     - 913.3
     - 72.5
     - 992.7
     - 22.2
     - 0
     - 0
     - equal
     - 1.1
     - ``f41c5a9``
   * - ``train_seq_2ch``
     - large
     - 28,857
     - 3
     - 4,975.1
     - 48.2%
     - 796.5
     - 37.5
     - 933.6
     - 13.1
     - 0
     - 0
     - equal
     - 2.5
     - ``f41c5a9``
   * - ``csr``
     - small
     - 15,662
     - 0
     - 2,053.2
     - 52.1%
     - 647.5
     - 40.9
     - 860.5
     - 14.0
     - 0
     - 0
     - equal
     - 1.6
     - ``f41c5a9``
   * - ``latency_timers``
     - small
     - 1,100
     - 0
     - 143.6
     - 50.4%
     - 1,469.8
     - 68.6
     - 1,686.3
     - 21.5
     - 0
     - 0
     - equal
     - 1.1
     - ``f41c5a9``
   * - ``upd_arbiter``
     - small
     - 2,125
     - 0
     - 255.1
     - 52.7%
     - 325.5
     - 47.2
     - 706.2
     - 10.6
     - 0
     - 0
     - equal
     - 1.1
     - ``f41c5a9``
   * - ``lp_freq``
     - small
     - 1,607
     - 0
     - 180.9
     - 58.4%
     - 504.7
     - 62.0
     - 782.8
     - 17.9
     - 0
     - 0
     - equal
     - 1.2
     - ``f41c5a9``
   * - ``code_file``
     - small
     - 19,738
     - 0
     - 2,810.1
     - 48.3%
     - 640.1
     - 43.5
     - 855.4
     - 8.6
     - 0
     - 0
     - equal
     - 2.1
     - ``f41c5a9``
   * - ``cmd_inject``
     - small
     - 15,466
     - 3
     - 3,025.8
     - 51.0%
     - 857.4
     - 29.2
     - 971.3
     - 14.4
     - 0
     - 0
     - equal
     - 1.2
     - ``f043482``
   * - ``rdc_tracker``
     - small
     - 5,226
     - 0
     - 679.8
     - 48.0%
     - 464.9
     - 66.2
     - 776.5
     - 18.1
     - 0
     - 0
     - equal
     - 1.1
     - ``f043482``
   * - ``osc_tracker``
     - small
     - 3,730
     - 0
     - 516.8
     - 48.9%
     - 445.9
     - 40.2
     - 764.2
     - 7.1
     - 0
     - 0
     - equal
     - 1.3
     - ``f41c5a9``
   * - ``vref_tracker``
     - small
     - 2,273
     - 0
     - 294.0
     - 49.5%
     - 391.5
     - 48.0
     - 741.2
     - 11.6
     - 0
     - 0
     - equal
     - 0.8
     - ``f043482``
   * - ``retrain``
     - small
     - 1,822
     - 0
     - 232.6
     - 50.6%
     - 912.7
     - 50.9
     - 989.7
     - 16.8
     - 0
     - 0
     - equal
     - 1.1
     - ``f41c5a9``
   * - ``train_seq``
     - small
     - 14,476
     - 0
     - 1,990.2
     - 48.1%
     - 860.6
     - 14.3
     - 965.6
     - 10.6
     - 0
     - 0
     - equal
     - 1.8
     - ``f41c5a9``

All 30 unit layouts pass. The worst setup slack is 245.5 ps (``train_ctrl``,
WC, from the input ``cost[1]`` to the output ``refuse_now``), and the worst
hold slack is 1.0 ps (``osc_tracker`` of the large build, BC, from
``u_filter/ref_reg[3][11]`` to ``u_filter/ref_reg[4][11]``). The hold slack
of that layout was 4.0 ps at ``8a8f1f2``, and why it dropped was not
analysed. No path failed, so no RTL change was needed.

An earlier run with a hold margin of 50 ps failed hold in ``cmd_inject`` of
the large build by 2.5 ps at BC (a register that feeds itself, with 36 ps of
clock-to-output and one gate), after the repair had reached its limit of hold
buffers. That was a matter of the margin, not of the RTL (see Constraints).

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The layouts ran with ``ONLY`` set, so ``make gate-sim JOBS=2`` was run on
its own, on the netlists that ``make synth`` built from commit ``3f91291``
(Synthesis, section Results), whose RTL is that of ``d280845``. It ran the
default list of the test plan (section Gate-level simulation), and all
eight runs passed. The port traces of ``upd_latency_stress`` on the
netlists equal those of the RTL runs, and the counts of beats, lanes and
windows are the same as at ``8a8f1f2``.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Result
     - Seconds
   * - ``upd_latency_stress``, seed 56, netlist
     - large
     - passed: 477 beats, 175 lanes, 50 windows (17 phyupd and 17 ctrlupd
       requests), trace of 2,075 lines equal to the RTL run
     - 68.3
   * - ``upd_latency_stress``, seed 56, RTL
     - large
     - passed
     - 13.5
   * - ``upd_latency_stress``, seed 56, netlist
     - small
     - passed: 234 beats, 80 lanes, 50 windows (16 phyupd and 18 ctrlupd
       requests), trace of 1,142 lines equal to the RTL run
     - 33.3
   * - ``upd_latency_stress``, seed 56, RTL
     - small
     - passed
     - 7.7
   * - reset from X, 8 cycles and 1 cycle
     - large
     - passed both, 10 of 12 control outputs unknown before the first edge
     - 1.2, 1.1
   * - reset from X, 8 cycles and 1 cycle
     - small
     - passed both, 10 of 12 control outputs unknown before the first edge
     - 0.7, 0.8

The second list (``make gate-sim GATE_LIST=dv/gate/gate_more_tests.txt``)
was not run on these netlists. It last ran on the netlists of commit
``2f12cdc``, where all 24 runs passed and every trace matched its RTL run.
The command/address additions have had no gate-level run beyond the
default list. The routed netlists of the layouts were proved equal to the
RTL of ``f41c5a9`` by the equivalence check (see Whole block and Units).

Notes
-----

- The port budgets of the unit layouts are one guess for every unit. Paths
  that cross units, and the top level with its wires, are timed in the
  layouts of the whole block.
- ``test_enable`` is held at 0 by case analysis, so the layouts time the
  functional mode only. Scan shift is not timed.
- The minimum port delays of the whole block take no clock insertion delay
  on the far side. With a far side on the same balanced tree, most of the
  hold buffers on input paths would not be needed.
- At the fast corner the libraries of ``XOR2x2_ASAP7_75t_R``,
  ``XNOR2x1_ASAP7_75t_R`` and ``XNOR2x2_ASAP7_75t_R`` have one more timing
  group from ``A`` to ``Y`` than the slow corner's, and static timing passes
  that group by (warning STA-1122). The other arcs of these cells are timed.
- The equivalence check runs in mode ``replace`` with registers free: the
  netlist may merge, copy or move registers, and every power-up state of the
  netlist must act as one of the RTL. For ``osc_tracker``, which has two
  clocks, the check of pulses on clocks and resets is off, as the tool needs
  for more than one clock.
- The whole block names only ``clk`` to the equivalence check. Its gated
  clocks leave the clock gate cells, which the check compares as cells.
- Twelve units hold x values in their RTL as the equivalence checker reads
  it. The check first requires the netlist to agree whatever such an x holds,
  and only where that finds a difference lets the x take any value. The
  summary then says ``equal, x any``. In the run above every unit was proved
  with its x values free.
