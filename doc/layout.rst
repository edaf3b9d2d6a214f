Layout
======

Both builds are past 40,000 cells (126,753 in the large build and 58,613 in
the small one by ``make synth``), so the layout is run unit by unit. Each unit
of ``fmp_top`` is synthesized on its own as the top module, with the
parameters that ``fmp_top`` gives it, and then placed, routed and finished
under the stock OpenROAD flow scripts on ASAP7. Every unit takes its settings
from one ``pnr/config.mk`` and its constraints from one ``pnr/unit.sdc``. The
routed netlist of each unit is then proved equal to the unit's RTL. ``make
pnr`` runs all of this and then ``make gate-sim``, the gate-level simulation
of both synthesized netlists (test plan, section Gate-level simulation). It
is a release check, not part of CI.

The tools that run each step, and their versions, are listed in
``tools/README.rst``.

Scope
-----

The units are listed in ``pnr/units.txt``, one line each with the build, the
module and its parameters.

.. list-table::
   :header-rows: 1

   * - Build
     - Units laid out
   * - large
     - ``csr``, ``phyupd``, ``ctrlupd``, ``latency_timers``, ``upd_arbiter``,
       ``lp_freq``, ``code_file``, ``cmd_inject``, ``rdc_tracker``,
       ``osc_tracker``; of the training sequencer, its blocks ``train_ucode``,
       ``train_cost``, ``train_ctrl``, ``train_word``, ``train_eval`` and
       ``train_results`` at full size, and the whole sequencer at two channels
       (``train_seq_2ch``)
   * - small
     - ``csr``, ``latency_timers``, ``upd_arbiter``, ``lp_freq``,
       ``code_file``, ``cmd_inject``, ``rdc_tracker``, ``osc_tracker``,
       ``train_seq``

The training sequencer of the large build has 42,894 cells when synthesized
alone, so it is split one level further. Its six blocks are laid out at full
size. The logic of ``fmp_train_seq`` itself, which joins them, is laid out
only with the sequencer reduced to two channels (``NUM_CHANNELS=2``, eight
lanes), which keeps every block and every line of its RTL at a smaller width.

In the small build only the units whose logic depends on the build's
parameters are laid out again. ``fmp_phyupd`` and ``fmp_ctrlupd`` have no
parameters and read no build define, so their large-build layouts stand for
both builds.

The three clock gates (``fmp_clock_gate``, one ICG cell each) and the reset
synchronizer (``fmp_reset_sync``, two flip-flops) have no layout of their
own. Neither has the top level, which holds these wrappers, the port buffers
and the logic that synthesis of the whole design moves between units.

Running
-------

``make pnr BUILD=<folder>`` needs ``FLOW_HOME`` to point at the OpenROAD
flow scripts, as ``make synth`` does. ``PNR_CORES`` (4 by default) sets the
threads of synthesis, layout and the equivalence check. Units run one after
the other. ``ONLY='regex'`` selects units by ``name.build``, for example
``make pnr ONLY='^rdc_tracker\.'``.

For each unit the runner (``pnr/run_pnr.py``) takes these steps in
``<BUILD>/pnr/<name>.<build>/``:

#. synthesis of the unit at the slow corner against ``pnr/unit.sdc``, which
   also writes the intermediate stages that guide the equivalence check;
#. the flow's ``route`` and then ``finish`` targets, with the netlist put in
   place of the flow's own synthesis result so that make does not build it
   again;
#. the checks below, from the figures that ``pnr/final_checks.tcl`` writes
   after the flow's final report;
#. the equivalence check of ``6_final.v`` against the unit's RTL.

``<BUILD>/pnr/summary.txt`` holds one row per unit and the reason of every
failure, and ``make pnr`` prints it at the end.

A unit fails, and with it the target, on any of the following. A step that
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
       ``ADDITIONAL_LIBS``, halo of 2 um
   * - Core utilization
     - 45%, 36% for ``cmd_inject`` of the large build, whose 3,968 port bits
       need a longer die edge
   * - Placement density
     - 0.60
   * - Core margin, aspect ratio
     - 2 um, 1

Constraints
-----------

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

All figures were measured by ``make pnr`` with ``PNR_CORES=4`` on commit
``b089a1a``, on a machine shared with other jobs. Every unit passes: no
negative setup or hold slack at either corner, no router DRC violation, every
net routed and no fault of the wiring check, and the routed netlist proved
equal to the RTL. The run took 30 minutes for the 26 layouts and the gate-level simulation
that follows them.

Cells are the standard cells of the finished layout, buffers and hold cells
included, taps and fillers left out. Area is that of the cells and macros in
square micrometres, and slack is in picoseconds after extraction of the
routed wires. Minutes count synthesis, layout and the equivalence check of the
unit. A unit's cell count differs from its share in ``syn/README.rst``,
because it is synthesized without the constants of its neighbours and layout
adds buffers for hold and at the ports.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Macros
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Minutes
   * - ``csr``
     - large
     - 15,231
     - 0
     - 2,026.4
     - 626.7
     - 44.6
     - 852.8
     - 17.7
     - 0
     - 0
     - equal
     - 3.4
   * - ``phyupd``
     - large
     - 717
     - 0
     - 77.6
     - 775.5
     - 56.5
     - 921.7
     - 29.7
     - 0
     - 0
     - equal
     - 0.8
   * - ``ctrlupd``
     - large
     - 627
     - 0
     - 77.6
     - 537.3
     - 64.6
     - 815.4
     - 17.5
     - 0
     - 0
     - equal
     - 0.7
   * - ``latency_timers``
     - large
     - 3,312
     - 0
     - 413.9
     - 1,386.8
     - 62.0
     - 1,645.6
     - 20.4
     - 0
     - 0
     - equal
     - 1.2
   * - ``upd_arbiter``
     - large
     - 2,366
     - 0
     - 259.6
     - 417.8
     - 61.2
     - 751.4
     - 16.8
     - 0
     - 0
     - equal
     - 1.1
   * - ``lp_freq``
     - large
     - 1,789
     - 0
     - 200.9
     - 467.4
     - 77.4
     - 769.8
     - 24.7
     - 0
     - 0
     - equal
     - 1.0
   * - ``code_file``
     - large
     - 12,410
     - 6
     - 3,784.7
     - 810.4
     - 42.1
     - 936.6
     - 7.0
     - 0
     - 0
     - equal
     - 1.6
   * - ``cmd_inject``
     - large
     - 25,298
     - 3
     - 4,126.7
     - 793.5
     - 23.9
     - 974.4
     - 15.8
     - 0
     - 0
     - equal
     - 2.0
   * - ``rdc_tracker``
     - large
     - 30,091
     - 0
     - 3,937.3
     - 425.5
     - 29.0
     - 757.7
     - 10.1
     - 0
     - 0
     - equal
     - 1.5
   * - ``osc_tracker``
     - large
     - 10,548
     - 0
     - 1,496.5
     - 488.6
     - 40.8
     - 784.0
     - 7.6
     - 0
     - 0
     - equal
     - 1.1
   * - ``train_ucode``
     - large
     - 381
     - 0
     - 31.1
     - 287.3
     - 340.6
     - 686.6
     - 298.1
     - 0
     - 0
     - equal
     - 0.7
   * - ``train_cost``
     - large
     - 1,672
     - 0
     - 198.2
     - 493.9
     - 65.9
     - 789.0
     - 20.0
     - 0
     - 0
     - equal
     - 0.7
   * - ``train_ctrl``
     - large
     - 1,169
     - 0
     - 123.4
     - 242.6
     - 72.9
     - 666.6
     - 21.3
     - 0
     - 0
     - equal
     - 0.7
   * - ``train_word``
     - large
     - 10,441
     - 0
     - 1,493.4
     - 1,362.0
     - 40.7
     - 1,650.0
     - 20.3
     - 0
     - 0
     - equal
     - 0.9
   * - ``train_eval``
     - large
     - 32,957
     - 0
     - 4,592.8
     - 704.8
     - 38.2
     - 886.2
     - 10.8
     - 0
     - 0
     - equal
     - 1.3
   * - ``train_results``
     - large
     - 596
     - 3
     - 1,116.2
     - 913.3
     - 72.5
     - 992.7
     - 22.2
     - 0
     - 0
     - equal
     - 0.6
   * - ``train_seq_2ch``
     - large
     - 26,143
     - 3
     - 4,656.4
     - 879.8
     - 36.3
     - 976.4
     - 11.3
     - 0
     - 0
     - equal
     - 1.5
   * - ``csr``
     - small
     - 13,618
     - 0
     - 1,775.5
     - 594.8
     - 40.7
     - 837.5
     - 17.6
     - 0
     - 0
     - equal
     - 1.0
   * - ``latency_timers``
     - small
     - 786
     - 0
     - 106.3
     - 1,522.3
     - 55.6
     - 1,724.5
     - 14.5
     - 0
     - 0
     - equal
     - 0.7
   * - ``upd_arbiter``
     - small
     - 1,478
     - 0
     - 168.3
     - 503.2
     - 45.9
     - 786.0
     - 10.5
     - 0
     - 0
     - equal
     - 0.8
   * - ``lp_freq``
     - small
     - 1,565
     - 0
     - 176.5
     - 416.8
     - 73.0
     - 745.5
     - 21.4
     - 0
     - 0
     - equal
     - 0.7
   * - ``code_file``
     - small
     - 16,417
     - 0
     - 2,320.4
     - 799.6
     - 42.9
     - 933.9
     - 8.3
     - 0
     - 0
     - equal
     - 1.0
   * - ``cmd_inject``
     - small
     - 14,517
     - 3
     - 2,935.0
     - 923.8
     - 33.9
     - 1,001.9
     - 15.9
     - 0
     - 0
     - equal
     - 1.0
   * - ``rdc_tracker``
     - small
     - 5,126
     - 0
     - 675.2
     - 465.3
     - 62.4
     - 773.4
     - 17.0
     - 0
     - 0
     - equal
     - 0.8
   * - ``osc_tracker``
     - small
     - 3,329
     - 0
     - 470.7
     - 461.9
     - 37.5
     - 769.9
     - 6.5
     - 0
     - 0
     - equal
     - 0.8
   * - ``train_seq``
     - small
     - 13,308
     - 0
     - 1,827.2
     - 860.4
     - 16.1
     - 965.7
     - 8.2
     - 0
     - 0
     - equal
     - 1.0

The worst setup slack is 242.6 ps (``train_ctrl``, WC), and the worst hold
slack is 6.5 ps (``osc_tracker`` of the small build, BC). No path failed, so
no RTL change was needed.

An earlier run with a hold margin of 50 ps failed hold in ``cmd_inject`` of
the large build by 2.5 ps at BC (a register that feeds itself, with 36 ps of
clock-to-output and one gate), after the repair had reached its limit of hold
buffers. That was a matter of the margin, not of the RTL (see Constraints).

Notes
-----

- The port budgets are one guess for every unit. A path that runs through
  several units in the whole design is timed here in pieces, each against
  its own budget, and the top level and the wires between units are not laid
  out. The synthesis of the whole design (``syn/README.rst``) is the only
  timing of such paths.
- At the fast corner the library of ``XOR2x2_ASAP7_75t_R`` has one more
  timing group from ``A`` to ``Y`` than the slow corner's, and static timing
  passes that group by (warning STA-1122). The other arcs of the cell are
  timed.
- The equivalence check runs in mode ``replace`` with registers free: the
  netlist may merge, copy or move registers, and every power-up state of the
  netlist must act as one of the RTL. For ``osc_tracker``, which has two
  clocks, the check of pulses on clocks and resets is off, as the tool needs
  for more than one clock.
- Twelve units hold x values in their RTL as the equivalence checker reads
  it. The check first requires the netlist to agree whatever such an x holds,
  and only where that finds a difference lets the x take any value. The
  summary then says ``equal, x any``. In the run above every unit was proved
  with its x values free.
