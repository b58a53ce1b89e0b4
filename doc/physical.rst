================
Physical Design
================

1. Design
=========

The pnr build (16 collars, two slots) synthesizes to about 200,000 cells.
The requirements take a design past 40,000 cells through layout at reduced
sizes or unit by unit, and the pnr build is laid out unit by unit. Routed
flat, the build would need far more memory than a shared 24 GB machine holds
and about seven hours of routing on eight cores.

Every unit runs through the stock OpenROAD flow for ASAP7 from one
configuration (``syn/pnr/config.mk``) and one SDC (``syn/hmb_top.sdc``). The
configuration includes ``syn/config.mk`` of the whole-design synthesis, so the
platform, the pnr file list, ``HMB_RAM_MACROS``, the RAM macros, the floorplan
utilization and the corners (``WC`` and ``BC``) are the same in both. It then
sets the unit's wrapper as the top module. The access unit alone is laid out
at 20% utilization, because its 2,106 ports need more pin positions than the
perimeter of a 40% die offers (1,608). Each unit keeps the parameters of
the pnr build, because the wrappers import ``hmb_build_pkg`` of that build.

2. Units
========

A unit whose boundary is an interface is placed under a wrapper in
``syn/pnr/`` that only connects the interface members to plain ports. The
units and their wrappers are listed below.

.. list-table:: Layout units
   :header-rows: 1

   * - ``PNR_UNIT``
     - Wrapper
     - Contents
   * - ``ra1_0``, ``ra1_1``
     - ``hmb_pnr_ra1`` (``SLOT`` 0 or 1)
     - One RA1 slice. The other slot's inputs are tied to zero.
   * - ``ra2``
     - ``hmb_pnr_ra2``
     - RA2.
   * - ``tbus``
     - ``hmb_pnr_tbus``
     - Test bus, lanes to collar hops.
   * - ``sched``
     - ``hmb_pnr_sched``
     - Scheduler.
   * - ``collar``
     - ``hmb_pnr_collars``
     - The 16 collars with their repair chain links.
   * - ``flog``
     - ``hmb_pnr_flog``
     - Fail log.
   * - ``seq``
     - ``hmb_pnr_seq``
     - Sequencer with its address and data generators and tag history.
   * - ``rrf``
     - ``hmb_pnr_rrf``
     - Repair register file, requester ports in priority order.
   * - ``rdist``
     - ``hmb_pnr_rdist``
     - Repair distribution.
   * - ``fuse``
     - ``hmb_pnr_fuse``
     - Fuse controller.
   * - ``access``
     - ``hmb_pnr_access``
     - APB slave, TAP with its crossing and the register file.

``make pnr`` runs every unit in turn and ``make pnr PNR_UNIT=ra2`` runs one.
``PNR_CORES`` sets the flow's ``NUM_CORES`` (3 by default). Each unit is taken
to the end of the flow and then through ``syn/pnr/signoff.tcl``, which reads
the extracted parasitics of the final step, counts routed and unrouted signal
nets, and reports setup and hold slack at both corners. ``syn/pnr_report.py``
combines that with the router's DRC count and the run time and peak memory of
every step, and fails on a missing report, a missing section, a missing step
log or an unparsed line. A second table gives each step of each unit with its
wall time, the cores it used on average (CPU time over wall time) and its peak
memory. ``make pnr-lint`` runs Verilator ``-Wall`` and slang on every wrapper.

3. Constraints
==============

3.1 Clocks
----------

The clocks are given below.

.. list-table:: Clocks
   :header-rows: 1

   * - Clock
     - Port
     - Period
   * - ``clk``
     - ``clk``
     - 2.083 ns
   * - ``tck``
     - ``tck``
     - 20 ns

A clock is created only when its port exists, so every unit but the access
unit has ``clk`` alone.

3.2 Port delays
---------------

Every input but the clocks and every output has a minimum and a maximum
delay. The TAP pins (``trst_n``, ``tms``, ``tdi``, ``tdo``, ``tdo_en``) belong
to ``tck`` and every other port to ``clk``. TAP pins are looked up by name,
and a unit without them skips them. The delays are listed below.

.. list-table:: Port delays
   :header-rows: 1

   * - Ports
     - Clock
     - Minimum
     - Maximum
   * - Inputs
     - ``clk``
     - 50 ps
     - 625 ps
   * - Outputs
     - ``clk``
     - -30 ps
     - 625 ps
   * - ``trst_n``, ``tms``, ``tdi``
     - ``tck``
     - 500 ps
     - 6,000 ps
   * - ``tdo``, ``tdo_en``
     - ``tck``
     - -500 ps
     - 6,000 ps

At a unit boundary the input delays are taken from the ideal clock edge,
while the unit's own clock tree delays every capturing flop and macro. An
input that reaches a register with little logic therefore needs hold
buffers in the unit run that the whole design would not need. The flow's
hold repair inserts them, with its buffer cap raised to 100% of the
instances (``syn/pnr/hold.tcl``) because the small units with macros exceed
the flow's default of 20%. The hold margin is 10 ps.

The repair stops the run with an error when it reaches the cap. On the test
bus the first stage of every hop pipeline samples a unit input with no logic
in between. After clock tree synthesis 3,517 endpoints failed hold, the worst
of them these stages at up to -268 ps (TNS -752 ns). The repair reached the cap at 18,908 buffers
(+32% area) with -114 ps left, so that unit stops in clock tree synthesis
under these constraints.

3.3 Clock crossing
------------------

The exceptions are listed below. They apply only where both clocks exist.

.. list-table:: Clock crossing exceptions
   :header-rows: 1

   * - Exception
     - Reason
   * - False path to the first stage of every ``hmb_sync``
     - The second stage absorbs a metastable value.
   * - Maximum delay of one ``clk`` period between ``clk`` and ``tck``, both
       ways
     - The TAP address and write data are held while the request is up, and
       the read data while the acknowledge is up. The far side samples them
       at least two of its own cycles after the synchronized edge.
   * - No hold check between ``clk`` and ``tck``
     - The same holding rule covers the hold side.

No clock group is declared, so a crossing that bypasses the handshake is
still timed and shows up as a failing path.

4. Run Time
===========

Every step of the flow ends its log with its wall time, CPU time and peak
memory, and ``make pnr-report`` lists them per unit. Two costs dominate a unit
run.

The flow's metric reports after resizing, detailed placement, clock tree
synthesis, global routing and the final step each search the worst path from
every input to every register, at both checks. On the test bus (3,386 port
bits, 18,060 instances after resizing) one such search took 90 to 110 s on the shared
machine, and the reports took about 18 of the 21 minutes of resizing and
detailed placement. The unit runs set ``SKIP_REPORT_METRICS``, because the
unit figures come from ``syn/pnr/signoff.tcl`` and from the router's metrics.

Detailed routing takes most of the remaining time. The fail log routes about
2,900 nets on a die of 49.5 um square that is mostly its three macros, and its
router spent 24 minutes of CPU time, three quarters of it in the first two
passes. More than half of its instances are hold buffers (section 3.2). A
larger core (20% utilization, or 25% with 5 um macro halos) made the first
pass slower, so the floorplan is kept.

The layout runs share the machine with other builds. At a load of 25 to 30 on
eight cores a step gets between 0.2 and 1 of its 3 cores, which stretches every
wall time by the same factor. The cores column of the step table shows this.
