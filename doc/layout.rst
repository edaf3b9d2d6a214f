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

Measured by ``make pnr PNR_CORES=4`` with ``ONLY`` set to the whole block
and the units whose RTL changed since command/address drift tracking, on
commit ``c4c3ad5``. Both builds pass every check: no negative setup or hold
slack at either corner, no router DRC violation, every net routed and no
fault of the wiring check, and the routed netlist proved equal to the RTL of
``c4c3ad5`` with its x values free.

.. list-table::
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - Cells after the layout's own synthesis
     - 69,921
     - 150,296
   * - Cells of the finished layout
     - 78,967
     - 180,160
   * - Hold buffers inserted
     - 5,151
     - 21,406
   * - RAM tiles
     - 3
     - 12
   * - Area
     - 11,991.7
     - 28,220.8
   * - Die
     - 161.6 um square
     - 242.1 um square
   * - Core utilization
     - 48.4%
     - 49.8%
   * - Setup slack, WC
     - 204.1
     - 125.6
   * - Hold slack, WC
     - 32.0
     - 38.3
   * - Setup slack, BC
     - 658.8
     - 618.8
   * - Hold slack, BC
     - 4.6
     - 2.3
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
     - 2.0
     - 3.9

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
     - 204.1
     - 20
     - ``dfi_lp_ctrl_req``
     - ``m_cmd_valid[0]``
   * - small
     - setup
     - 224.9
     - 20
     - ``dfi_lp_ctrl_req``
     - ``m_code_valid``
   * - small
     - setup
     - 398.4
     - 40
     - ``dfi_ctrlupd_req``
     - ``u_ctrlupd/room_reg[2]``
   * - small
     - hold
     - 32.0
     - 1
     - ``u_osc_tracker/u_filter/pair_reg[3]``
     - ``u_osc_tracker/u_filter/pair_reg[4]``
   * - large
     - setup
     - 125.6
     - 27
     - ``dfi_ctrlupd_req``
     - ``m_cmd_wrdata_valid[1]``
   * - large
     - setup
     - 127.1
     - 27
     - ``dfi_ctrlupd_req``
     - ``m_cmd_valid[1]``
   * - large
     - setup
     - 132.6
     - 26
     - ``dfi_ctrlupd_req``
     - ``m_cmd_vertical[3]``
   * - large
     - hold
     - 38.3
     - 1
     - ``u_code_file/u_stream/b1_addr_reg[4]``
     - ``u_code_file/u_stream/b2_addr_reg[4]``

The worst hold slack of the small build is at BC between neighbouring
registers of the oscillator filter (``pair_reg[3]`` to ``pair_reg[4]``,
4.6 ps). In the large build the nine worst hold paths at BC run from the
result data of the training word block (``u_train_seq/u_word/result_data_reg``)
to the write-data pins of a RAM tile of the results store, the worst with
2.3 ps, and the tenth lies in the oscillator filter.

The latest paths run from an input to an output in the same cycle, to the
valid outputs of the command and code buses, from the update request
(``dfi_ctrlupd_req``) in the large build and from the low-power request
(``dfi_lp_ctrl_req``) in the small build. These paths carry the live cut
of a lost window (see Known issues). The large build's worst setup slack
fell from 175.7 ps at ``f41c5a9`` to 125.6 ps, and its worst paths now
end at ``m_cmd_wrdata_valid`` and ``m_cmd_valid`` with 27 cells, against 24
cells to ``m_code_valid`` before. The injector's command port now follows
the live window loss, which is the likely cause, but the paths were not
compared cell by cell. The small build gained 31.7 ps.

Every path met its constraints, so no RTL change was needed. The large
build needed 21,406 hold buffers (17,670 in the repair after clock-tree
synthesis and 3,736 after global routing), 4,371 fewer than at ``f41c5a9``,
and the small build 5,151 (4,243 and 908), 367 more. Where they stand was
not examined in this run.

Units
~~~~~

The rows on ``c4c3ad5`` were measured in the run of ``make pnr
PNR_CORES=4`` that laid out the whole block above, with ``ONLY`` set to the
units whose RTL changed since command/address drift tracking (``csr``,
``upd_arbiter``, ``lp_freq``, ``code_file``, ``cmd_inject`` and
``osc_tracker`` in both builds, ``phyupd``, ``ctrlupd``, ``train_ctrl`` and
``train_seq_2ch`` of the large build and ``train_seq`` of the small build).
These 17 layouts took 11.9 minutes by the sum of their rows. The rows on
``f41c5a9`` come from two runs with ``ONLY`` set on that commit, the RTL
with command/address drift tracking, and those on ``f043482`` from a run on
the RTL with read VREF tracking. The RTL of those units and the layout
settings did not change since, so these rows stand for ``c4c3ad5`` as well.
The last column gives the commit of each row. Every unit passes: no
negative setup or hold slack at either corner, no router DRC violation,
every net routed and no fault of the wiring check, and the routed netlist
proved equal to the RTL.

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
     - 17,608
     - 0
     - 2,319.9
     - 51.6%
     - 653.3
     - 40.3
     - 857.5
     - 14.5
     - 0
     - 0
     - equal
     - 0.9
     - ``c4c3ad5``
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
     - 0.5
     - ``c4c3ad5``
   * - ``ctrlupd``
     - large
     - 630
     - 0
     - 78.3
     - 50.3%
     - 547.2
     - 69.6
     - 817.9
     - 20.4
     - 0
     - 0
     - equal
     - 0.5
     - ``c4c3ad5``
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
     - 3,596
     - 0
     - 431.3
     - 52.4%
     - 161.7
     - 60.1
     - 622.6
     - 16.5
     - 0
     - 0
     - equal
     - 0.6
     - ``c4c3ad5``
   * - ``lp_freq``
     - large
     - 1,825
     - 0
     - 204.7
     - 58.1%
     - 497.6
     - 65.4
     - 778.8
     - 19.0
     - 0
     - 0
     - equal
     - 0.5
     - ``c4c3ad5``
   * - ``code_file``
     - large
     - 15,428
     - 6
     - 4,151.4
     - 47.2%
     - 665.1
     - 42.9
     - 863.3
     - 8.5
     - 0
     - 0
     - equal
     - 0.9
     - ``c4c3ad5``
   * - ``cmd_inject``
     - large
     - 29,611
     - 3
     - 4,459.4
     - 45.3%
     - 610.6
     - 25.2
     - 859.5
     - 14.4
     - 0
     - 0
     - equal
     - 1.0
     - ``c4c3ad5``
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
     - 10,640
     - 0
     - 1,481.9
     - 47.7%
     - 452.5
     - 34.8
     - 766.1
     - 5.5
     - 0
     - 0
     - equal
     - 0.6
     - ``c4c3ad5``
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
     - 1,271
     - 0
     - 135.5
     - 58.0%
     - 245.1
     - 57.6
     - 668.0
     - 16.0
     - 0
     - 0
     - equal
     - 0.5
     - ``c4c3ad5``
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
     - 28,013
     - 3
     - 4,914.1
     - 47.8%
     - 850.9
     - 34.3
     - 961.3
     - 13.9
     - 0
     - 0
     - equal
     - 1.1
     - ``c4c3ad5``
   * - ``csr``
     - small
     - 15,736
     - 0
     - 2,058.0
     - 52.2%
     - 644.8
     - 43.2
     - 854.7
     - 16.9
     - 0
     - 0
     - equal
     - 0.8
     - ``c4c3ad5``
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
     - 2,473
     - 0
     - 308.4
     - 51.8%
     - 137.5
     - 43.5
     - 610.8
     - 9.9
     - 0
     - 0
     - equal
     - 0.5
     - ``c4c3ad5``
   * - ``lp_freq``
     - small
     - 1,599
     - 0
     - 180.2
     - 59.2%
     - 500.5
     - 69.2
     - 780.7
     - 19.3
     - 0
     - 0
     - equal
     - 0.5
     - ``c4c3ad5``
   * - ``code_file``
     - small
     - 19,690
     - 0
     - 2,804.4
     - 48.2%
     - 665.2
     - 43.2
     - 869.4
     - 8.5
     - 0
     - 0
     - equal
     - 0.9
     - ``c4c3ad5``
   * - ``cmd_inject``
     - small
     - 14,870
     - 3
     - 2,975.0
     - 50.2%
     - 882.4
     - 37.8
     - 981.0
     - 18.2
     - 0
     - 0
     - equal
     - 0.8
     - ``c4c3ad5``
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
     - 3,866
     - 0
     - 538.3
     - 48.6%
     - 450.5
     - 37.0
     - 763.6
     - 5.8
     - 0
     - 0
     - equal
     - 0.6
     - ``c4c3ad5``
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
     - 14,750
     - 0
     - 2,006.6
     - 48.0%
     - 874.2
     - 21.0
     - 973.7
     - 6.2
     - 0
     - 0
     - equal
     - 0.7
     - ``c4c3ad5``

All 30 unit layouts pass. The worst setup slack is 137.5 ps
(``upd_arbiter`` of the small build, WC, from the input
``cfg_phyupd_meas_type[1]`` to the output ``upd_type[1]``, a path through
the unit that carries two port budgets), and the worst hold slack is 5.5 ps
(``osc_tracker`` of the large build, BC, from ``u_filter/filter1_reg[11]``
to ``u_filter/filter2_reg[11]``). No path failed, so no RTL change was
needed.

An earlier run with a hold margin of 50 ps failed hold in ``cmd_inject`` of
the large build by 2.5 ps at BC (a register that feeds itself, with 36 ps of
clock-to-output and one gate), after the repair had reached its limit of hold
buffers. That was a matter of the margin, not of the RTL (see Constraints).

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The layouts ran with ``ONLY`` set, so ``make gate-sim JOBS=3`` was run on
its own, on the netlists that ``make synth`` built from the RTL of
``c4c3ad5`` (Synthesis, section Results). It ran the default list of the
test plan (section Gate-level simulation), and all eight runs passed. The
port traces of ``upd_latency_stress`` on the netlists equal those of the RTL
runs, and the counts of beats, lanes and windows are the same as before the
design mends.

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
     - 27.2
   * - ``upd_latency_stress``, seed 56, RTL
     - large
     - passed
     - 11.2
   * - ``upd_latency_stress``, seed 56, netlist
     - small
     - passed: 234 beats, 80 lanes, 50 windows (16 phyupd and 18 ctrlupd
       requests), trace of 1,142 lines equal to the RTL run
     - 15.4
   * - ``upd_latency_stress``, seed 56, RTL
     - small
     - passed
     - 4.5
   * - reset from X, 8 cycles and 1 cycle
     - large
     - passed both, 12 of 12 control outputs unknown before the first edge
     - 0.5, 0.4
   * - reset from X, 8 cycles and 1 cycle
     - small
     - passed both, 12 of 12 control outputs unknown before the first edge
     - 0.3, 0.2

The second list (``make gate-sim GATE_LIST=dv/gate/gate_more_tests.txt``)
ran on the same netlists, and all 24 runs passed, with every trace equal to
its RTL run: ``meas_smoke``, ``osc_smoke``, ``train_wrlvl``, ``train_rgate``
and ``lv_scale_commit`` on both netlists, and the reset from X. Neither list
runs a test of command/address drift tracking, so the CA logic is checked
at gate level only through the equivalence of the routed netlists with the
RTL (see Whole block and Units).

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
