================
Physical Design
================

1. Design
=========

The pnr build (16 collars, two slots) synthesizes to about 144,000 cells in
``make synth-pnr`` (section 4). The requirements take a design past 40,000
cells through layout at reduced sizes or unit by unit, and the pnr build is
laid out unit by unit. A single RA1 slice, RA2 or sequencer unit already
takes 9.7 GB to 12.0 GB in detailed routing (section 6).

Every unit runs through the stock OpenROAD flow for ASAP7 from one
configuration (``syn/pnr/config.mk``) and one SDC (``syn/hmb_top.sdc``). The
configuration includes ``syn/config.mk`` of the whole-design synthesis, so the
platform, the pnr file list, ``HMB_RAM_MACROS``, the RAM macros, the floorplan
utilization and the corners (``WC`` and ``BC``) are the same in both. It then
sets the unit's wrapper as the top module. The access unit and the test bus
are laid out at 20% utilization, because their ports need more pin positions
than the perimeter of a 40% die offers (2,111 against 1,608 for the access
unit, 3,386 against 2,468 for the test bus). RA2 is laid out at 30%, because
it ended global routing with congestion at 40%. The collars are laid out one
at a time, because the 6,735 ports of all 16 needed a die at 10% utilization
whose routing grid did not fit the machine's memory. Each unit keeps the
parameters of the pnr build, because the wrappers import ``hmb_build_pkg`` of
that build.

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
   * - ``collar_0`` to ``collar_15``
     - ``hmb_pnr_collar`` (``INDEX`` 0 to 15)
     - One collar, with its collar ID tied to ``INDEX`` and its own chain input and output.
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
``PNR_CORES`` sets the flow's ``NUM_CORES`` (8 by default). Each unit starts
from empty flow folders, is taken to the end of the flow and then through
``syn/pnr/signoff.tcl``, which reads the extracted parasitics of the final
step, counts the routed and unrouted nets other than power and ground,
counts the checks of OpenSTA's ``check_setup`` that report a finding
(unconstrained endpoints, unclocked registers, ports without a delay,
loops), and reports setup and hold slack at both corners with three
decimals. ``syn/pnr_report.py`` combines that with the router's DRC count
and the run time and peak memory of every step. It fails on a missing
report, a missing section, a missing step log, an unparsed line, a
non-finite figure and a slack beyond 10^6 ps, which is the timer's value
for no path. A unit passes with at least one routed net, no unrouted net,
no DRC violation, no ``check_setup`` finding and no negative setup, hold or
port-to-port slack, and a slack that rounds to ``-0.000`` counts as
negative. A second table gives each step of each unit with its
wall time, the cores it used on average (CPU time over wall time) and its peak
memory. ``make pnr-lint`` runs Verilator ``-Wall`` and slang on every wrapper.

The two RA1 units differ only in ``SLOT``, so one slice layout can stand for
both when their netlists match. ``make pnr-ra1-same`` runs the synthesis step
of ``make pnr`` for ``ra1_0`` and ``ra1_1`` on two cores and compares the two
``1_2_yosys.v`` netlists. ``syn/pnr/ra1_same.tcl`` writes for each netlist its
Yosys cell counts by type, its port list and the netlist with every name but
the ports hidden, and the three must be identical. The hidden names are
numbered in file order, so the same cells listed in another order also count
as a difference. eqy (``syn/pnr/ra1_same.eqy``) must then prove the ``ra1_1``
netlist equivalent to the ``ra1_0`` netlist. The cells are modeled from the
functions in their ASAP7 Liberty files, and every flop is cut into an input
for its state and an output for its next state, named after its state net.
Each partition is then the input cone of one flop or output port, and the
proof holds from any state. The target prints one line with the verdict and
the cell counts of both units and fails on any difference, on a missing
count and on a proof that did not pass.

A layout run on one tree can stand for another when the unit's netlist is
the same on both. ``make pnr-netlists`` runs the synthesis step of
``make pnr`` for every unit in ``PNR_UNIT`` on two cores and writes to
``netlists.txt`` in the layout folder a line per unit with the first 16
digits of the SHA-256 checksum of its ``1_2_yosys.v`` without the attribute
lines, which carry source line numbers, and the count of its cell lines.
Every unit was laid out on this tree's RTL (README, Place and Route).

``make pnr-ra1-same`` ran on an earlier tree, where the two netlists were
identical byte for byte. Both have 28,115 cells, of which 3,149 are flops,
with the same counts for each of the 50 cell types and the same 13 ports.
eqy proved all 4,038 partitions equivalent. The run took 39 minutes, of
which the proof took 34, and its processes together peaked at about 1.4 GB.
``make pnr-netlists`` gave ``ra1_1`` the same checksum and cell count as
``ra1_0`` on that tree, on commit 295c0da, on commit 72d1898 and on an
earlier tree with this RTL of RA1, where both have 28,115 cell lines. Both
slices were laid out on this tree, with the same figures.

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
and a unit without them skips them. A port that leaves ``hmb_top`` (the APB
and TAP pins, ``irq``, ``rst_n``, the functional and SRAM ports of a collar
and the eFuse port) takes the delays below. The whole design of
``make synth`` has only such ports.

.. list-table:: Port delays of the ports that leave ``hmb_top``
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

A port that connects two layout units takes its delays from its connection
instead. Each connection has an arrival ``A``, the time after the sender's
earliest register clock by which the sender must drive it. The sender's
output has a maximum delay of the period minus ``A``, and the receiver's
input a maximum delay of ``A`` plus a margin of 60 ps, so the two shares of
every connection add up to the period less the margin. The margin is for the
wire between the two units and for a skew of up to 40 ps between the earliest
register clocks of any two units, which the top-level clock tree must keep.
For hold, every unit input has a minimum delay of 50 ps and every unit output
a minimum delay of -90 ps, so an output changes no earlier than 90 ps after
its unit's earliest register clock. That covers the receiver's 50 ps and the
40 ps of skew. ``syn/hmb_top.sdc`` lists the ports of each wrapper that
connect to another unit, and a name it lists that the wrapper lacks stops
the run.

Most connections have an arrival of 1,010 ps, which leaves 1,010 ps to the
sender and 1,013 ps to the receiver. The connections of the port-to-port
paths of 3.5 have the arrivals below, chosen so that each chain of units
fits one period.

.. list-table:: Arrivals of the chains through a unit
   :header-rows: 1

   * - Chain
     - Arrivals
     - Shares (ps)
   * - A register of the access unit, the distribution or the register file
       (``run_budget``, the register access request, ``load_busy``,
       ``rrf_ready``) to the scheduler's register file request, to the
       register file's grant, to a register of the requester
     - 250 ps into the scheduler, 810 ps for every requester's ``rrf_req``
       and ``rrf_addr``, 1,320 ps for ``gnt``
     - 250 + 60 + 500 + 60 + 450 + 60 + 703 = 2,083
   * - A register of RA1 (``state``) to RA2's slot release, to a register of
       the scheduler
     - 700 ps for ``fault_state``, 1,260 ps for ``slot_released``
     - 700 + 60 + 500 + 60 + 763 = 2,083
   * - A register of the test bus (``hop_cmd``) or the distribution
       (``repair_done``) to the collar's functional block, to the SRAM port
     - 898 ps for ``hop_cmd`` and ``repair_done``
     - 898 + 60 + 500 + 625 = 2,083

A requester's own register to its ``rrf_req`` has 810 ps, and ``gnt`` to the
requester's registers has 703 ps. The chains through the register file's
grant are the ones that set the 60 ps margin, because three connections
share one period there.

The SDC sets no clock uncertainty, input transition, driving cell or output
load, so the reported slacks carry no margin for jitter or on-chip variation.

3.3 Port clock reference
------------------------

The port delays are given against the ideal clock edge, which is what
synthesis and placement see. In the chip every unit port is driven or
sampled by a register of another unit whose clock comes from the same tree
as the unit's own registers. Once a layout unit has its clock tree,
``syn/pnr/hold.tcl`` therefore takes every port delay, input and output, from
the clock arrival at the unit's earliest register clock pin
(``-reference_pin``). The pin is the one with the smallest clock arrival over
both corners. It is chosen before the repair after clock tree synthesis and
chosen again before the repair after global routing. The written SDC carries
the reference to the routed design and to ``syn/pnr/signoff.tcl``, where its
latency comes from the extracted parasitics at each corner. Both shares of a
connection (3.2) are then counted from the earliest register clock of their
own unit, which is what the 40 ps skew of the top-level tree relates.

The reference changes the checks as listed below.

.. list-table:: Checks with the port clock reference
   :header-rows: 1

   * - Check
     - Ideal edge
     - Clock tree reference
   * - Input hold
     - Launch 50 ps after the ideal edge, capture after the full clock
       latency of the register
     - Launch 50 ps after the earliest register clock, so only the skew
       within the unit is left against it
   * - Input setup
     - Launch at the input delay after the ideal edge
     - Launch at the input delay after the earliest register clock, later by
       its latency
   * - Output setup and hold
     - Capture at the ideal edge
     - Capture at the earliest register clock, so an output of a unit
       register changes at least 90 ps after it
   * - Register to register
     - Clock tree
     - Clock tree, unchanged

No register of the unit is clocked before the reference at the corner where
it was picked. A maximum delay from an input to an output is checked against
the ideal edge whatever the output's reference, while its launch carries the
reference latency, so without a correction a path of 3.5 would be charged
the unit's own clock latency, although in the chip it neither starts nor
ends at one of the unit's registers. ``syn/pnr/hold.tcl`` therefore widens
every port-to-port budget of 3.5 by the latest clock arrival at the reference
pin whenever it takes the reference, so the unit's latency is neither charged
to such a path nor credited at the slow corner. The budgets are saved as the
SDC gave them at the first repair, because the written SDC carries the
widened values, and ``syn/pnr/signoff.tcl`` takes the reference and widens the
saved budgets once more on the extracted parasitics. The hold check of such a
path runs from 50 ps after the reference at the input to 90 ps after it at
the output, so the path carries at least the 40 ps of skew between units.

The flow's hold repair inserts the buffers that are still needed, with its
buffer cap raised to 100% of the instances (``syn/pnr/hold.tcl``) because
the small units with macros exceed the flow's default of 20%. The hold margin
is 10 ps, and 35 ps at the RAM macros. The repair stops the run with an error
when it reaches the cap.

In the routed sequencer unit the write address of a tag history macro missed
hold by 9.6 ps (TNS -59.1 ps) at signoff with the 10 ps margin. The macro's
clock pin sits behind five clock tree buffers, so its clock arrival moved by
about 20 ps between the global routing estimate, which the last repair works
on, and the extracted parasitics. ``syn/pnr/hold.tcl`` therefore adds 25 ps
of hold uncertainty at the clock pins of the RAM macros before each repair
and removes it afterwards. The repair then buffers the paths into the macros
for 35 ps, while the written SDC and the signoff check them without the
uncertainty. The clock is not changed. With this margin the sequencer
layout, run on an earlier tree that gives the same netlist (section 2),
ended with +20.5 ps of hold slack at the fast corner.

The first stage of every hop pipeline of the test bus samples a unit input
with no logic in between. With the ideal edge that unit stopped in clock tree
synthesis, because the hold repair reached its cap. The hold repair after
clock tree synthesis gave the figures below in ``make pnr PNR_UNIT=tbus``,
on the test bus before it was sized to its collars (section 4.8), with
18,060 instances after resizing.

.. list-table:: Test bus hold repair after clock tree synthesis
   :header-rows: 1

   * - Figure
     - Ideal edge
     - Clock tree reference
   * - Endpoints below the 10 ps hold margin
     - 3,517
     - 205
   * - Worst hold slack before the repair
     - -268 ps (TNS -752 ns)
     - +0.1 ps
   * - Hold buffers
     - 18,908 (+32% area), cap reached
     - 205 (+0.4% area)
   * - Worst hold slack after the repair
     - -114 ps
     - +10.0 ps

The reference pin had a clock arrival of 177 ps at the fast corner after clock
tree synthesis and 150 ps after global routing. The repair after global
routing found no setup or hold violation. With the extracted parasitics of the
routed unit the reference pin was 3.2 ps later than the earliest register
(122.5 ps against 119.3 ps at the fast corner), which is well inside the worst
input hold slack of +29.0 ps. These two figures were taken with OpenSTA on the
results of ``make pnr PNR_UNIT=tbus``, outside the make targets.

3.4 Clock crossing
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

3.5 Port-to-port paths
----------------------

A combinational path from an input to an output of a layout unit starts at
a register of one unit and ends at a register of another, so the units on
both sides need their share of the period as well. ``syn/port_paths.tcl``
links every unit module of the netlist of ``make synth-pnr`` as the top in
turn and lists every input bit that reaches an output bit through logic
alone, with the delay of its longest path at the slow corner, without wires.
It was run with OpenSTA outside the make targets, on the netlists before and
after the microcode readback was registered. The wrappers in ``syn/pnr/``
only connect these modules to plain ports. The collar wrapper also ties the
collar ID, so the paths from ``collar_id`` are left out below, and the access
unit is the APB slave, the TAP and the register file, whose paths between
them all start or end at registers.

A path that stays is held by ``set_max_delay`` in ``syn/hmb_top.sdc`` to a
share of the period, with its reason beside it. The limit is the share plus
the maximum delays of its two ports, which the check charges. The shares are
200 ps for a gate or two, 500 ps for decode and arbitration logic, 450 ps for
the register file's grant and 700 ps for the collar's functional data path. The paths are listed below by port group, with
the number of bit paths and the longest delay of the group. The collar rows
count the bit paths of all 15 collar modules.

.. list-table:: Input-to-output paths of the layout units (``make synth-pnr``, ``syn/port_paths.tcl``)
   :header-rows: 1
   :widths: 10 26 26 8 8 22

   * - Unit
     - From
     - To
     - Bits
     - Delay (ps)
     - Disposition
   * - ``seq``
     - ``uc_elem``, ``uc_word``
     - ``uc_rdata``
     - 160
     - 414
     - Removed, the readback is registered.
   * - ``access``
     - ``uc_rdata``
     - ``uc_wdata``
     - 32
     - 30
     - Removed, the sequencer merges the strobes.
   * - ``access``
     - ``run_busy``, ``run_stopped``
     - ``uc_we``
     - 2
     - 230
     - Removed, ``uc`` is driven from registers.
   * - ``access``
     - ``rst_n``
     - ``pready``
     - 1
     - 71
     - Kept, 200 ps. No transfer completes in a reset cycle.
   * - ``fuse``
     - ``rst_n``
     - ``efuse_prog``
     - 1
     - 118
     - Kept, 200 ps. A reset ends a program pulse at once.
   * - ``collar_0`` to ``collar_15``
     - ``func_req``, ``func_we``, ``func_addr``, ``func_wdata``, ``func_wmask``
     - ``mem_req``, ``mem_we``, ``mem_addr``, ``mem_spare_row_en``, ``mem_spare_row``, ``mem_wdata``, ``mem_wmask``
     - 3,811
     - 329
     - Kept, 700 ps. The functional access passes the test mux and the repair
       on its way to the SRAM beside the collar.
   * - ``collar_0`` to ``collar_15``
     - ``mem_rdata``
     - ``func_rdata``
     - 1,628
     - 297
     - Kept, 700 ps. The read data passes the column repair.
   * - ``collar_0`` to ``collar_15``
     - ``hop_cmd``, ``repair_done``, ``rst_n``
     - ``func_busy``, ``mem_req``, ``mem_we``
     - 540
     - 274
     - Kept, 500 ps. A SELECT, repair-done and reset block the functional
       request in the cycle they arrive.
   * - ``ra1_0``, ``ra1_1``
     - ``abort_stop_en``
     - ``halt``
     - 1
     - 22
     - Removed. ``halt`` leaves the slice from a flop, with CTRL.ABORT_STOP
       applied ahead of it.
   * - ``ra2``
     - ``fault_state``
     - ``slot_released``
     - 34
     - 325
     - Kept, 500 ps. A slot is released in the cycle RA2 takes its final
       fault state.
   * - ``rrf``
     - ``req``, ``addr``
     - ``gnt``
     - 27
     - 297
     - Kept, 450 ps. A port is granted in the cycle of its request, which the
       four-cycle register port wait (interface 11.1) relies on.
   * - ``sched``
     - ``diag_stopped``, ``load_busy``, ``load_rrf_ready``, ``run_cmd_open``
     - ``run_stopped``, ``run_busy``
     - 4
     - 94
     - Removed. STOPPED and BUSY leave the scheduler from flops, and the
       ``busy`` port joins them with the register file's command flag in
       ``hmb_ctrl``, between the units.
   * - ``sched``
     - ``load_busy``, ``load_rrf_ready``, ``run_budget``, ``run_rrf_access``
     - ``rrf_req``
     - 13
     - 329
     - Kept, 500 ps. The scheduler asks for the register file port in the
       cycle it needs it.
   * - ``sched``
     - ``run_abort_stop_en``
     - ``slot_abort_stop_en``
     - 1
     - 21
     - Removed. CTRL.ABORT_STOP passes a flop in the scheduler.

The list above was taken on an earlier netlist. RA2 then also had a path
from the version bits of ``fault_state`` through the version compare and the
round robin to ``fault_take``, with no budget of its own in the SDC, and its
layout missed setup on it by 29.5 ps at the slow corner. The round robin now
serves the requests of the cycle before from a register (``doc/ra2.rst``,
section 3.1), so ``fault_take`` leaves RA2 from flops, and of the paths from
``fault_state`` to ``slot_released`` only the final-state bit of each slot
remains.

The test bus, fail log, distribution and TAP have no such path, and neither
have the sequencer and the register file once the readback is registered.

Two of the kept groups still run through a unit and back to the one they
came from, as the store readback did: the register file grant returns to
each requester, and the scheduler's register file request returns as its
grant through the register file, so its two shares add up to 950 ps. They
carry a few gates each instead of a store multiplexer. Registering them
would move the register port wait by a cycle, which the specification fixes,
so they are budgeted and left unchanged. The status paths of the scheduler
and the RA1 halt were quasi-static bits or status gated on their way, and
CTRL.ABORT_STOP crossed the register file, the scheduler and RA1 into the
sequencer's end decision in one cycle. They now leave each unit from a flop.
STATUS.STOPPED rises one cycle later than before, a change of ABORT_STOP
reaches an early abort one cycle later, BUSY falls one cycle later at the
end of the power-on sequence, and a command is refused in the register file
when BUSY is set as it is taken (interface 5.1).

Each remaining budget is widened by the unit's clock arrival in the layout
(3.3), so it is timed as in the chip. ``syn/pnr/signoff.tcl`` reports the
worst input-to-output path of every unit at both corners, and
``syn/pnr_report.py`` puts it in the layout table.

``make synth-pnr`` on this change gave the figures below, on a machine shared
with other builds and layout runs. The sequencer and access rows compare the
units with the run before the change.

.. list-table:: Synthesis with the registered readback (``make synth-pnr``)
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Build cells, flops, area
     - 166,951, 21,149, 23,986 um2
     - 167,189, 21,225, 24,016 um2
   * - Build worst setup slack, slow corner, before placement
     - +480.4 ps, APB address register to the microcode operation flags of slot 0
     - +504.0 ps, collar ``func_wmask`` to ``mem_wmask``, no failing endpoint
   * - Sequencer unit cells, flops, area
     - 25,931, 2,718, 3,631.0 um2
     - 26,196, 2,749, 3,651.4 um2
   * - Sequencer unit worst register-to-register slack
     - +887.4 ps
     - +887.4 ps
   * - Access unit cells, flops, area
     - 4,531, 571, 582.9 um2
     - 4,474, 616, 582.3 um2

``make gls`` passed on the netlist of this run, with power-on ending 268 cycles
after reset and 1,676 test cycles.

4. Synthesis
============

``make synth`` runs the synthesis step of the OpenROAD flow on the pnr and
full builds (``make synth-pnr`` and ``make synth-full`` for one build) with
``syn/config.mk``. The fail log, the fuse controller and the TAP are enabled,
and ``HMB_RAM_MACROS`` places the arrays of 2,048 bits or more in the
platform's register file macros. The design is read by ``read_slang``, and
``syn/canonicalize.tcl`` then leaves one module per unit and per collar
variant, each kept through mapping. The netlist is timed before placement at
the slow corner (``syn/timing.tcl``), the per-unit figures are taken from the
same netlist (``syn/units.tcl``), and ``syn/report.py`` writes the summary.
The wall time and peak memory of each step are kept beside the netlist, as
listed below.

.. list-table:: Synthesis outputs of one build
   :header-rows: 1

   * - File in ``build/synth/hmb_<build>/``
     - Contents
   * - ``synth_time.txt``
     - Time and memory of the netlist step (``1_1_yosys_canonicalize`` and ``1_2_yosys``).
   * - ``timing_time.txt``, ``timing.txt``
     - Time of the timing step, and its report.
   * - ``units_time.txt``, ``units.json``
     - Time of the unit step, and the cells, flops and area per unit.
   * - ``summary.txt``
     - Figures of the build from ``syn/report.py``.

``make synth-unit SYNTH_UNIT=<unit> SYNTH_BUILD=<build>`` runs the same
netlist and timing steps on one layout unit, with the wrapper and
configuration of ``syn/pnr/`` and the file list of the chosen build. The time,
timing and summary files keep the names listed above and are written to
``build/synth/unit_<build>/<unit>/``. The unit summary takes the cells, flops,
latches, macros and area from the flow's ``synth_stat.txt`` and gives the wall
time and peak memory of both steps. Both summaries fail on a missing report or
section and on any line that ``syn/report.py`` cannot parse.

The pnr build gave the figures below in ``make synth-pnr``, the pnr half of
``make synth``. Its 16 collars were mapped as 15 modules, one for each memory
geometry.

.. list-table:: Synthesis of the pnr build (``make synth-pnr``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops, macros
     - 144,299, 19,631, 8
   * - Area
     - 21,514 um2
   * - Worst setup slack, slow corner, before placement
     - +516.1 ps, no failing endpoint
   * - Worst paths
     - The functional write data and mask of a collar to its SRAM port, 6 to 8 cells deep
   * - Netlist step
     - 465 s, 0.87 GB peak
   * - Timing step, unit step
     - 29 s and 16 s, 0.95 GB and 1.32 GB peak

These are the figures of this release's RTL, taken on a machine shared with
the full build's synthesis and the unit netlists of ``make pnr-netlists``.
The synthesis runs of section 3.5 and the before and after figures of
sections 4.1 to 4.8 were taken on the trees of those changes, which are
earlier than this release's.

Synthesis takes an x constant as a free choice and may remove the logic
behind it. An index past the end of an array, a case or function that does
not assign its result on every path, or an empty slice makes such an x.
``make elab`` therefore fails on every x constant that can reach a cell in
the pnr build, with and without ``HMB_RAM_MACROS``, and ``make elab-x`` runs
the same check on every build outside CI, because it takes close to an hour
on the test build. An x on a mux input is
accepted only where a SAT proof over the select logic, cut at the registers,
shows that the input is never selected (the default of a complete case).

4.1 Sequencer area
------------------

The sequencer unit (``hmb_pnr_seq``) holds the microcode store, the walker
tables and one slot context with its address generator per slot. It is
synthesized alone with ``make synth-unit SYNTH_UNIT=seq SYNTH_BUILD=pnr``,
which maps it as one module. A generic Yosys synthesis of the same unit with
its hierarchy kept, run outside the flow, put about two thirds of its cells in
the walker tables (``hmb_seq_table``). Their third stage looked up the loop
target, successor, class and loop count of every branch destination through a
16-way multiplexer, 32 lookups of 19 bits each.

The third stage now takes these facts from a chain over the element
positions, built like the scan of the first stage, so a successor branch
reads them without a lookup. A loop target is clamped to its own element, so
the loop branch of element ``e`` and the clamped target of the second stage
pick from positions 0 to ``e`` only. The tables keep their four stages and
``uc.ready`` its four cycles. With their registers replaced by wires, which
is their settled state, the old and new tables were shown equivalent for
every store content by the combinational equivalence check of ABC
(``cec``).

The slot contexts and address generators were left as they are. Most of a
context is its own read of the store and the step table, which the walker
needs to step one element per cycle, and each address generator holds 288
flops of fail bits for the two-cycle fail lookup. The figures of the unit
before and after the change are listed below.

.. list-table:: Sequencer unit (``make synth-unit SYNTH_UNIT=seq SYNTH_BUILD=pnr``)
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells
     - 38,812
     - 26,445
   * - Flops
     - 3,236
     - 3,222
   * - Area, two history macros included
     - 4,905 um2
     - 3,826 um2
   * - Worst setup slack, slow corner, before placement
     - +458 ps
     - +418 ps
   * - Worst register-to-register slack
     - +1,102 ps
     - +1,006 ps

The worst path in both runs is the combinational store readback from
``uc_elem`` to ``uc_rdata``, which the change does not touch. The worst
register-to-register path is the walker step of a slot context.

4.2 Collar area
---------------

Each collar is a layout unit of its own, and ``make synth-unit
SYNTH_UNIT=collar_<n> SYNTH_BUILD=pnr`` gives its cells, flops, area and worst
setup slack before placement. Flops took 30% to 43% of a collar's area, the
larger share in narrow memories with a read latency of 3. Most of the rest is
column repair, which is the read-data mux of every IO over the four spare IOs,
the steering of the functional write data and mask to the spare IOs, and the
decode of the column spares. The repair register comes next, because each of
its bits needs a reset and a shift enable in front of a plain flop. These
parts are the collar's function and were kept.

Three parts were carried that neither function nor timing needed, and they
were cut:

* The command register, every stage of the expected-data delay line and the
  SRAM port register held the data bit, background and parities of an OP. A
  test word has only two polarities, one for the even and one for the odd
  IOs, and they are equal when the memory has a column mux. The background is
  now folded into the two polarities ahead of the command register, and only
  they are passed on.
* The SRAM port register held the whole test write word and mask with their
  spare IO bits, and the spare row. It now holds the request, write enable,
  address and polarities. The test row lookup and the spare IO bits are formed
  after it, from the repair register, which never shifts while a memory is
  under test. A spare IO bit is taken from the polarity of its IO's parity
  instead of through the column decode.
* The bits of a fail word are gated by the read flag alone, because a read
  that compares clean has zero bits anyway.

The ports, the cycle figures and the logic of the functional paths are
unchanged, and a test drives the same values at the SRAM port as before. The
three collars below were measured before and after the cuts. The pnr build
has no 16K-word memory, so collar 7 stands for the largest.

.. list-table:: Collar units before and after the cuts (``make synth-unit SYNTH_BUILD=pnr``)
   :header-rows: 1

   * - Collar
     - Memory
     - Cells
     - Flops
     - Area (um2)
     - Worst slack (ps)
   * - 14
     - 16 x 8, read latency 3
     - 965 to 891
     - 153 to 118
     - 130.4 to 112.7
     - +596 to +591
   * - 8
     - 128 x 32, read latency 2
     - 1,591 to 1,569
     - 180 to 149
     - 206.2 to 197.2
     - +504 to +508
   * - 7
     - 1,024 x 32, read latency 1
     - 1,707 to 1,607
     - 179 to 152
     - 215.6 to 199.6
     - +520 to +546

Over all 16 collar units the cells fell from 22,121 to 21,083, the flops from
2,664 to 2,201 and the area from 2,840 um2 to 2,637 um2, which is 7.2%. The
worst slack of any collar unit rose from +483 ps to +496 ps, and in every unit
the worst path runs from port to port, as it did before.

4.3 Distribution area
---------------------

The repair distribution (``rdist``) reads one repair register file word per
collar and shifts the collar's image into its repair chain. Each of the four
chain streamers holds up to three words, two in its read buffer and one being
shifted, so that a chain does not wait for the file between images. The word
registers made up about two thirds of the unit's flops and the four CRC-32
registers of each chain most of the rest. Flops were 49% of the area, and
most other cells were the enables and multiplexers in front of them.

Two cuts were made, and neither changes the load timing or the chain check:

* A buffered word keeps only the spares and address bits that some collar of
  its chain streams, up to the largest spare counts, ``row_bits`` and
  ``io_bits`` of the collars that the chain walks. Synthesis had already
  dropped the fused and fresh flags, but it cannot drop the address bits
  above ``row_bits`` and ``io_bits``, because the descriptor gives those
  widths at run time. A word shrinks from 120 bits to between 52 and 60 bits
  in the pnr build and to between 60 and 76 bits in the full build.
* The CRC of the shifted image stays in its register after a load, and the
  next load takes the expected CRC from there. The copy that held it between
  loads, 32 flops per chain, is removed.

The buffer depth is kept, because a shallower buffer could stall a chain
after a short image and lengthen the load. The unit figures before and after
the cuts are listed below, from ``make synth-unit SYNTH_UNIT=rdist`` with
``SYNTH_BUILD=pnr`` and ``SYNTH_BUILD=full``.

.. list-table:: Repair distribution synthesis (``make synth-unit SYNTH_UNIT=rdist``)
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Area
     - Worst setup slack, slow corner
   * - pnr, before
     - 11,661
     - 2,213
     - 1,649 um2
     - +1,057 ps
   * - pnr, after
     - 7,304
     - 1,317
     - 1,029 um2
     - +1,095 ps
   * - full, before
     - 11,664
     - 2,218
     - 1,642 um2
     - +1,070 ps
   * - full, after
     - 8,249
     - 1,490
     - 1,155 um2
     - +1,057 ps

The area dropped by 38% in the pnr build and by 30% in the full build. The
worst path of every run starts at ``fuse_sensed`` and passes the load start
to a chain register, eight to ten cells deep. Its logic is unchanged by the
cuts, and the full build lost 13 ps on it in the buffer tree of the start
signal. The power-on load of the load build took 4,653 cycles in
``test_power_on_load`` before and after.

4.4 RA1 area
------------

Each RA1 slice is a layout unit of its own (``ra1_0`` and ``ra1_1``), and its
modules are synthesized flat. Before the cuts, the 3,149 flops of a slice took
28% of its area. A generic Yosys synthesis of the slice, run outside the flow
with one block at a time held constant, put about a third of its gates in the
update of the pair matrix and the single-cell flags, and about a fifth in the
compaction of the published store. The row and IO compares of the lookup
stage, the pair matrix itself and the snapshot register are the function of
the slice and were kept, as were its six stages and the forwarding.

Three parts were carried that neither function nor timing needed, and they
were cut:

* Each of the 630 pair bits took its next value through a priority
  multiplexer over the four ports, once from each of its two entries. The
  targets of the ports never overlap, so a pair now takes the OR of the port
  terms, and the row, IO and target matches are combined once per port and
  entry instead of once per pair. The IO written into a target is picked the
  same way.
* The publish stage ranked the free entries of the lower store in a prefix
  network of its own. The insert targets of the update stage below entry 32
  are the same ranks, because both count the free entries from entry 0 up, so
  the publish stage now takes them and its network is removed.
* The capacity check counted the free entries in a tree of its own. The store
  holds more than 32 cells exactly when the last port has no target, so the
  check now reads the targets.

The compaction was also rewritten as a one-hot pick. The valid extra entries
are first ranked among themselves, and each hole then takes the cell of its
rank through an AND-OR, where the old loop chained four multiplexers in front
of every published cell. The group stage of the extraction was also tried
with only the IO offsets within each group, the group number being put back
by the merge stage. It saved 24 flops, but the unit mapped by the flow's
synthesis step grew by 735 cells, so it was not kept.

The ports, the pipeline, the forwarding and the published state are
unchanged, and ``a_published_every_cell`` was added to ``hmb_ra1_sva`` to
check that every stored cell is published while the store is within its
capacity. The figures of ``ra1_0`` before and after the cuts are listed
below. After the cuts the RA bench passed, and its normalized repair rate
case, which ``make nrr`` runs, repaired 11,216 of 11,216 repairable maps as
before.

.. list-table:: RA1 slice unit (``make synth-unit SYNTH_UNIT=ra1_0 SYNTH_BUILD=pnr``)
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells
     - 31,920
     - 27,889
   * - Flops
     - 3,149
     - 3,149
   * - Area
     - 4,149 um2
     - 3,825 um2
   * - Worst setup slack, slow corner, before placement
     - +763 ps
     - +806 ps

The cells fell by 12.6% and the area by 7.8%, and the flops are unchanged.
The worst path in both runs starts at the valid and pivot bits of the store
and passes the update decision to the must-repair tables, 25 cells deep
before and 24 after. A flat unit has no design hierarchy section in
``synth_stat.txt``, so ``syn/report.py`` takes the totals from its one module
table. The summary of the run after the cuts, read again that way, gives the
figures above.

4.5 RA2 area
------------

RA2 is one layout unit (``hmb_pnr_ra2``). Its global route ended with
congestion at 40% utilization, and its detailed route ran out of memory at
30%. About 30,000 cells were mapped, of which 3,266 were flops that took 29%
of the area. Most of the rest were compares, in the class stage (four cells
against the 32 stored cells per cycle, 22 bits each) and in the eight
evaluators (two sets of 32 class compares each), and the wide selects behind
them.

Two cuts were made. Neither changes a cycle of the solver or a result.

* The evaluators kept the cells chosen as row and as column lines, for the
  current ordering and for the best success, which is 128 flops each. They
  now keep the best ordering word in 8 flops, and the emitter replays it
  from the classes to find the lines again. The merge used to gather 67 bits
  from each evaluator into one 8-way select, which was the widest
  many-to-one select of the unit. It now compares 12-bit keys and selects
  one 8-bit ordering. Each evaluator also selects the row or the column
  classes by its choice ahead of one set of compares, instead of running
  both sets and picking a result.
* The state copy held every stored row in 14 bits and every IO in 8 bits.
  It now holds the ``row_bits`` and ``io_bits`` of the widest memory of the
  build, 8 and 5 bits in the pnr build and 10 and 8 bits in the full build.
  The class compares, the row and IO selects of the emitter and the lists
  shrink with it. An assertion checks that the dropped bits of a taken state
  are zero.

Eight evaluators and four class lanes were kept. With fewer, the search or
the class stage would take more cycles per state, and the report of the last
of eight final states taken together would leave less of the 1,024-cycle
limit for publishing the final state. The hand-over select of the
state copy and the copy itself were kept, because a slot may start its next
memory while the previous state is still being solved.

The figures are listed below. The netlist and timing steps of ``make
synth-unit SYNTH_UNIT=ra2 SYNTH_BUILD=pnr`` measured the unit, and the RA
bench's ``report_latency`` case of ``make test-ra`` and the ``ra2_latency``
case of ``make test-top`` measured the latency, which was the same for every
memory before and after. The unit was laid out with both cuts (section 6).

.. list-table:: RA2 unit synthesis (``make synth-unit SYNTH_UNIT=ra2 SYNTH_BUILD=pnr``)
   :header-rows: 1

   * - Figure
     - Before
     - Evaluator cut
     - Both cuts
   * - Cells
     - 29,946
     - 26,198
     - 22,307
   * - Flops
     - 3,266
     - 2,202
     - 1,878
   * - Area
     - 4,154 um2
     - 3,427 um2
     - 2,899 um2
   * - Worst setup slack, slow corner, before placement
     - +493 ps
     - +493 ps
     - +493 ps
   * - Worst register-to-register slack
     - +1,110 ps
     - +1,043 ps
     - +1,074 ps
   * - Worst last fail to report (``report_latency``)
     - 823 cycles
     - 823 cycles
     - 823 cycles
   * - Worst report after the last fail or OP (``ra2_latency``)
     - 283 cycles
     -
     - 283 cycles

The area dropped by 30% and the flops by 43%. The worst path of every run was
the state version at the input to ``fault_take``, which the cuts did not
touch and which the registered request of section 3.5 later removed. These
runs were not repeated after that change. The worst register-to-register path moved from the class stage to
the replay step of the emitter.

4.6 Timing step run time
------------------------

OpenSTA gives every input port that has an input delay tags of its own, and
its tag lookup slows down as the number of tags grows. The arrival search of
the timing step therefore takes time in the square of the number of inputs
with an input delay. The test bus unit of the full build has 41,186 inputs,
and its timing step took 4,951 s. The full build has about 116,000 (452 per
collar), and its timing step was still in its first slack search after two
hours.

The timing step needs no input delay to check setup before placement. The
clocks are ideal, and every ``clk`` register captures on the rising edge, so
an input delay ``D`` on a clock of period ``P`` gives the same setup check as
a maximum delay of ``P - D`` from the port. ``syn/timing.tcl`` reads the input
delays from the SDC that the flow writes (``1_synth.sdc``), removes them and
sets one maximum delay per clock and value instead, 1,458 ps from every
``clk`` input. The minimum delays are removed with them, because the step
reports setup alone. The conversion is skipped as listed below.

* A port that any other constraint of the SDC names keeps its input delay.
* A clock with a falling-edge register keeps the input delays of its ports,
  which keeps ``trst_n``, ``tms`` and ``tdi`` on ``tck``.
* Every input keeps its delay when the SDC sets a clock latency, a clock
  uncertainty or a propagated clock.

The layout flow keeps the input delays of the SDC, because
``syn/pnr/hold.tcl`` moves them to the clock tree (section 3.3). The timing
log prints the wall time and memory after each step, in lines that begin
with ``hmb:``.

The cost of the input delays was measured on a netlist of ``N`` flops, each
fed from its own input port, in OpenSTA alone with the slow-corner libraries
and one corner. The CPU time of the first worst-slack search is listed below.

.. list-table:: Worst-slack search against constrained inputs
   :header-rows: 1

   * - Inputs
     - Input delays
     - Maximum delays
   * - 2,000
     - 0.4 s
     - 0.1 s
   * - 4,000
     - 1.5 s
     - 0.2 s
   * - 8,000
     - 5.3 s
     - 0.5 s
   * - 16,000
     - 27.1 s
     - 1.0 s
   * - 32,000
     - 110.4 s
     - 2.1 s
   * - 64,000
     - not run
     - 4.6 s

Each doubling of the inputs took four times as long with input delays and
twice as long with maximum delays. The timing step gave the same report
(``timing.txt``, every slack and path) with and without the conversion on the
netlists of ``make synth-pnr`` and of ``make synth-unit SYNTH_UNIT=tbus
SYNTH_BUILD=pnr``. The full-build figures are listed below. The run with input delays comes from the previous
release, on the same test bus RTL. The run with maximum delays shared the
machine at a load of about 30 on eight cores. The same step with the input
delays, started beside it on the same netlist, was stopped while still in its
first worst-slack search.

.. list-table:: Timing step of ``make synth-unit SYNTH_UNIT=tbus SYNTH_BUILD=full``
   :header-rows: 1

   * - Figure
     - Input delays
     - Maximum delays
   * - Wall time
     - 4,951 s
     - 402 s (163 s CPU)
   * - First worst-slack search
     - not finished after 2,270 s (1,440 s CPU), stopped
     - 204 s
   * - Peak memory
     - not kept
     - 3.10 GB
   * - Worst setup slack
     - +1,127 ps
     - +1,126.8 ps
   * - Worst register-to-register slack
     - +1,419 ps
     - +1,419.0 ps

``make synth-full`` on a tree before the first candidate (commit 295c0da),
after the area changes of sections 4.4, 4.5 and 4.8, then timed the whole
full build for the first time. Its timing step took 577 s at 7.92 GB peak
for 1,354,411 cells, with a worst setup slack of +340.2 ps and no failing
endpoint.

4.7 Top-level glue
------------------

The top level of the full build held 60,674 cells and no flop in ``make
synth-full`` on a tree before the first candidate (4,423 um2). Every collar
has ``PORT_DW`` (144) bits of ``func_rdata``, ``mem_wdata`` and
``mem_wmask``, and the bits above the width of its memory are constant
zero, as the specification requires. Synthesis
propagates these constants out of the collar modules and maps them to one tie
cell per module. The flow then puts a ``BUFx2`` between the tie cell and every
port bit that it drives (``SYNTH_INSBUF``). The 20,224 bits above the memory
widths of the 256 collars, on three ports each, gave 60,672 buffers, and the
two remaining cells are the ``TIEHI`` and ``TIELO`` cells. These two also
drive the collar IDs, which take no cell of their own.

A buffer of a constant does no work, so the whole-design synthesis sets
``SYNTH_INSBUF`` to 0 (``syn/config.mk``) and leaves these bits on the tie
cell. The layout units keep the buffers, so that each constant port of a unit
keeps a driver of its own.

Without the buffers the pnr build lost 6,244 cells in ``make synth-pnr``,
because the units also drop the buffers of their own constant and
pass-through port bits. The figures are listed below. The flops are
unchanged, and the worst path of the APB address into the sequencer is one
buffer shorter. In the full build's ``make synth-full`` after the change,
on a tree before the first candidate, its top level kept only its two tie
cells. ``make gls`` passed on the pnr netlists with and without the
buffers, with power-on done after 305 cycles and 1,676 cycles in all in
both.

.. list-table:: Pass-through buffers in ``make synth-pnr``
   :header-rows: 1

   * - Figure
     - With buffers
     - Without
   * - Cells
     - 166,951
     - 160,707
   * - Area
     - 23,986 um2
     - 23,531 um2
   * - Top-level cells
     - 451 (449 ``BUFx2``)
     - 2
   * - Collar cells, 16 collars
     - 20,909
     - 17,998
   * - Worst setup slack, slow corner, before placement
     - +480.4 ps
     - +504.0 ps

4.8 Test bus area
-----------------

In the full build the test bus was larger than the 256 collars together,
and most of its flops held returning fail words. Every last-hop stage, leaf
merge register and branch stage carried the whole 144-bit word with the
collar ID, although most memories of the full build are 16 to 72 bits wide.
The return path is now sized as follows (collar and test bus notes, section
3.3):

* A collar's last-hop stages hold its valid, last and tag bits and the bits
  of its own memory width. A collar never sets a higher bit, which
  ``a_fail_in_width`` checks.
* The collar ID is not carried through the hops. The leaf puts it on the word
  where it enters the merge, because it is fixed by the collar's position.
* The leaf merge register and the branch stages hold the widest memory of
  the leaf, the group merge registers the widest of their four leaves and the
  root registers the widest of the build.

The fail lane carries the same word in the same cycle as before, with the
bits above the widest memory tied to zero. The stage counts and the OR trees
are unchanged, so no path gets deeper. The figures below were measured before
and after the change. The pnr rows are the test bus rows of ``make
synth-pnr``. The full rows come from ``make synth-unit SYNTH_UNIT=tbus
SYNTH_BUILD=full``, which synthesizes the layout wrapper with every hop port
free. The full row before the change is the previous release's run.

.. list-table:: Test bus synthesis before and after the sizing
   :header-rows: 1

   * - Build, run
     - Cells
     - Flops
     - Area (um2)
     - Worst register path slack
   * - pnr, before
     - 5,467
     - 2,900
     - 1,324.2
     - +1,579 ps
   * - pnr, after
     - 5,417
     - 2,858
     - 1,306.9
     - +1,601 ps
   * - full, before
     - 462,130
     - 140,272
     - 88,997
     - +1,419 ps
   * - full, after
     - 318,172
     - 130,952
     - 69,453
     - not measured

The pnr build gains little inside the test bus, because whole-build
synthesis had already removed the bits that its collars tie to zero. Its
other figures moved as well. The RA1 slices lost 87 flops each, because the
fail lane bits above 32 are now constant where they were unreset flops. The
whole build went from 166,951 to 165,547 cells, from 21,149 to 20,925 flops
and from 23,986 um2 to 23,762 um2, and its worst setup slack from +480 ps to
+516 ps.

In the full build the test bus lost 22% of its area and 6.6% of its flops.
Every leaf of the full build serves one 144-bit memory, so the leaf merge
registers and branch stages keep the full width. In the netlist after the
change they held 91,700 of the 130,952 flops, and the last-hop stages 16,200.
The synthesis of the full unit took 2,206 s at 1.93 GB peak on the shared
machine. Its timing step was stopped before it finished. In the whole full
build of ``make synth-full`` after the change, on a tree before the first
candidate, the test bus held 316,849 cells, 130,910 flops and 69,362 um2,
and its worst register path kept +1,390 ps.

The layout wrapper of the test bus keeps the full ``fail_t`` hop ports, so
the collar ID and the bits above each memory's width are unconnected input
ports of the unit. After the change the unit's 3,386 ports no longer fitted
the edge of a die at 40% utilization, so it is laid out at 20%. In
``make pnr PNR_UNIT=tbus`` on the first candidate's RTL (commit 295c0da),
which gives the same netlist as this release's (section 2), it had 6,556
instances and reached the end with setup +842.1 ps at the slow corner and
hold +22.4 ps at the fast corner.

5. Gate-Level Test
==================

``make gls`` simulates the netlist of ``make synth-pnr`` in Icarus Verilog
with the ASAP7 cell models, the macro models of ``rtl/common/macros`` and the
eFuse model, starting with every flop at X. It resets the design, runs the
power-on fuse sense and chain load, then March C with one stuck-at fault on
collars 0 and 14 (distance 0 with read latency 1, distance 4 with read
latency 3), REPAIR and a retest, with the checks of the RTL test. Every
control output must be known from the first cycle after reset.
``make gls-rtl`` runs the same test on the pnr RTL under Verilator, and
``dv/gls/README.rst`` describes the test in full.

On the netlist of this release's ``make synth-pnr`` run, ``make gls``
passed in 76 s (12 s to build, 64 s to simulate). The ``busy`` port fell 269
cycles after reset, and the power-on checks ended in cycle 306. The test ran
1,677 cycles, with every checked output known in all 1,665 cycles after
reset. ``make gls-generic`` runs the same test on a flat netlist of Yosys
gates, so that an X source can be found without the flow's synthesis. Its
flow builds the enable and reset muxes of the flops after ABC has mapped the
logic, and on this tree's RTL it passed in 481 s (``dv/gls/README.rst``).

6. Layout Run Time
===================

Every step of the flow ends its log with its wall time, CPU time and peak
memory, and ``make pnr-report`` lists them per unit. Two costs dominate a unit
run.

The flow's metric reports after resizing, detailed placement, clock tree
synthesis, global routing and the final step each search the worst path from
every input to every register, at both checks. On the test bus before it
was sized to its collars (3,386 port bits, 18,060 instances after resizing)
one such search took 90 to 110 s on the shared
machine, and the reports took about 18 of the 21 minutes of resizing and
detailed placement. The unit runs set ``SKIP_REPORT_METRICS``, because the
unit figures come from ``syn/pnr/signoff.tcl`` and from the router's metrics.

Detailed routing takes most of the remaining time. In a ``make pnr`` run of
the fail log on an earlier tree, the unit routed about 2,900 nets on a die of
49.5 um square that is mostly its three macros, and its router spent 24
minutes of CPU time, three quarters of it in the first two passes. More than
half of its instances were hold buffers (section 3.3). A larger core (20%
utilization, or 25% with 5 um macro halos) made the first pass slower, so
the floorplan is kept.

The layout runs share the machine with other builds, and a step that gets
fewer cores than its threads takes longer by the same factor. The cores
column of the step table shows this.

The units of the layout table are listed below with the wall time and peak
memory of each group of flow steps. ``make pnr-report`` lists every flow step
with its cores. Every unit ran with the default eight threads, in three or
four queues side by side on eight CPUs, beside tests and synthesis runs. The
RA1 slices, RA2 and the sequencer ran one after another in one queue, and
the other units in one or two more. The heavy units therefore took longer
than they would alone, and their peak memory is that of eight router
threads.

.. list-table:: Layout run time and peak memory by step group (``make pnr``)
   :header-rows: 1

   * - Unit
     - Synthesis
     - Floorplan
     - Placement
     - Clock tree
     - Global route
     - Detailed route
     - Fill and report
   * - RA1 slice 0
     - 0:03:35, 0.3 GB
     - 0:00:35, 0.4 GB
     - 0:06:08, 0.7 GB
     - 0:01:03, 0.7 GB
     - 0:06:46, 1.1 GB
     - 1:10:08, 12.5 GB
     - 0:02:14, 1.3 GB
   * - RA1 slice 1
     - 0:04:36, 0.3 GB
     - 0:00:42, 0.4 GB
     - 0:06:03, 0.7 GB
     - 0:00:48, 0.7 GB
     - 0:04:18, 1.1 GB
     - 0:46:29, 12.2 GB
     - 0:02:15, 1.3 GB
   * - RA2
     - 0:02:13, 0.3 GB
     - 0:00:51, 0.4 GB
     - 0:04:29, 0.7 GB
     - 0:00:43, 0.5 GB
     - 0:04:02, 0.9 GB
     - 0:35:19, 9.8 GB
     - 0:02:02, 1.1 GB
   * - Sequencer, generators
     - 0:01:09, 0.3 GB
     - 0:01:28, 0.4 GB
     - 0:02:57, 0.7 GB
     - 0:00:40, 0.6 GB
     - 0:03:15, 1.1 GB
     - 0:25:38, 10.6 GB
     - 0:01:43, 1.2 GB
   * - Scheduler
     - 0:00:35, 0.3 GB
     - 0:00:33, 0.3 GB
     - 0:01:40, 0.5 GB
     - 0:00:25, 0.4 GB
     - 0:01:34, 0.6 GB
     - 0:08:29, 4.5 GB
     - 0:00:57, 0.6 GB
   * - Access
     - 0:00:24, 0.3 GB
     - 0:00:28, 0.3 GB
     - 0:02:36, 0.6 GB
     - 0:00:55, 0.4 GB
     - 0:01:55, 0.5 GB
     - 0:13:44, 4.6 GB
     - 0:01:29, 0.5 GB
   * - Test bus
     - 0:00:20, 0.3 GB
     - 0:00:30, 0.3 GB
     - 0:02:03, 0.5 GB
     - 0:00:32, 0.4 GB
     - 0:02:54, 0.6 GB
     - 0:11:52, 6.2 GB
     - 0:01:14, 0.7 GB
   * - Repair register file
     - 0:00:23, 0.3 GB
     - 0:00:50, 0.3 GB
     - 0:03:13, 0.4 GB
     - 0:00:34, 0.4 GB
     - 0:01:03, 0.5 GB
     - 0:08:53, 3.5 GB
     - 0:00:52, 0.4 GB
   * - Fuse
     - 0:00:21, 0.3 GB
     - 0:00:25, 0.3 GB
     - 0:01:31, 0.5 GB
     - 0:00:29, 0.4 GB
     - 0:01:23, 0.5 GB
     - 0:09:34, 4.4 GB
     - 0:01:05, 0.5 GB
   * - Fail log
     - 0:00:14, 0.3 GB
     - 0:00:32, 0.3 GB
     - 0:01:00, 0.4 GB
     - 0:00:23, 0.3 GB
     - 0:00:46, 0.5 GB
     - 0:10:05, 4.0 GB
     - 0:00:55, 0.4 GB
   * - Distribution
     - 0:00:41, 0.3 GB
     - 0:00:36, 0.3 GB
     - 0:01:32, 0.6 GB
     - 0:00:24, 0.4 GB
     - 0:01:59, 0.5 GB
     - 0:10:02, 4.3 GB
     - 0:00:49, 0.5 GB
   * - Collar 0
     - 0:00:26, 0.3 GB
     - 0:00:39, 0.3 GB
     - 0:01:23, 0.4 GB
     - 0:00:14, 0.3 GB
     - 0:00:25, 0.4 GB
     - 0:02:15, 1.9 GB
     - 0:00:40, 0.4 GB
   * - Collar 1
     - 0:00:21, 0.3 GB
     - 0:00:39, 0.3 GB
     - 0:01:36, 0.4 GB
     - 0:00:20, 0.3 GB
     - 0:00:31, 0.4 GB
     - 0:03:48, 2.3 GB
     - 0:00:30, 0.4 GB
   * - Collar 2
     - 0:00:20, 0.3 GB
     - 0:00:24, 0.3 GB
     - 0:01:03, 0.4 GB
     - 0:00:14, 0.3 GB
     - 0:00:18, 0.4 GB
     - 0:03:08, 2.5 GB
     - 0:00:30, 0.4 GB
   * - Collar 3
     - 0:00:15, 0.3 GB
     - 0:00:32, 0.3 GB
     - 0:01:10, 0.4 GB
     - 0:00:15, 0.3 GB
     - 0:00:23, 0.4 GB
     - 0:05:37, 3.4 GB
     - 0:00:30, 0.4 GB
   * - Collar 4
     - 0:00:13, 0.3 GB
     - 0:00:37, 0.3 GB
     - 0:01:04, 0.4 GB
     - 0:00:21, 0.3 GB
     - 0:00:34, 0.4 GB
     - 0:02:04, 1.9 GB
     - 0:01:01, 0.4 GB
   * - Collar 5
     - 0:00:26, 0.3 GB
     - 0:00:54, 0.3 GB
     - 0:01:46, 0.4 GB
     - 0:00:20, 0.3 GB
     - 0:00:45, 0.4 GB
     - 0:08:34, 4.8 GB
     - 0:00:51, 0.4 GB
   * - Collar 6
     - 0:00:23, 0.3 GB
     - 0:00:46, 0.3 GB
     - 0:01:35, 0.4 GB
     - 0:00:17, 0.3 GB
     - 0:00:34, 0.4 GB
     - 0:03:24, 2.2 GB
     - 0:00:37, 0.4 GB
   * - Collar 7
     - 0:00:22, 0.3 GB
     - 0:00:38, 0.3 GB
     - 0:01:12, 0.4 GB
     - 0:00:18, 0.3 GB
     - 0:00:41, 0.4 GB
     - 0:06:17, 4.7 GB
     - 0:00:29, 0.4 GB
   * - Collar 8
     - 0:00:25, 0.3 GB
     - 0:00:40, 0.3 GB
     - 0:01:56, 0.4 GB
     - 0:00:20, 0.3 GB
     - 0:00:42, 0.4 GB
     - 0:07:10, 2.6 GB
     - 0:00:43, 0.4 GB
   * - Collar 9
     - 0:00:17, 0.3 GB
     - 0:00:28, 0.3 GB
     - 0:01:59, 0.4 GB
     - 0:00:17, 0.3 GB
     - 0:00:33, 0.4 GB
     - 0:03:01, 2.0 GB
     - 0:00:56, 0.4 GB
   * - Collar 10
     - 0:00:19, 0.3 GB
     - 0:00:41, 0.3 GB
     - 0:01:21, 0.4 GB
     - 0:00:21, 0.3 GB
     - 0:00:40, 0.4 GB
     - 0:03:44, 2.4 GB
     - 0:00:54, 0.4 GB
   * - Collar 11
     - 0:00:14, 0.3 GB
     - 0:00:26, 0.3 GB
     - 0:01:01, 0.4 GB
     - 0:00:13, 0.3 GB
     - 0:00:20, 0.4 GB
     - 0:03:57, 2.5 GB
     - 0:00:45, 0.4 GB
   * - Collar 12
     - 0:00:16, 0.3 GB
     - 0:00:27, 0.3 GB
     - 0:01:16, 0.4 GB
     - 0:00:13, 0.3 GB
     - 0:00:26, 0.4 GB
     - 0:02:40, 2.3 GB
     - 0:00:29, 0.4 GB
   * - Collar 13
     - 0:00:15, 0.3 GB
     - 0:00:38, 0.3 GB
     - 0:01:29, 0.4 GB
     - 0:00:17, 0.3 GB
     - 0:00:33, 0.4 GB
     - 0:04:52, 2.5 GB
     - 0:00:41, 0.4 GB
   * - Collar 14
     - 0:00:19, 0.3 GB
     - 0:00:59, 0.3 GB
     - 0:02:01, 0.4 GB
     - 0:00:26, 0.3 GB
     - 0:00:35, 0.4 GB
     - 0:02:56, 2.0 GB
     - 0:00:42, 0.4 GB
   * - Collar 15
     - 0:00:25, 0.3 GB
     - 0:00:45, 0.3 GB
     - 0:02:08, 0.4 GB
     - 0:00:24, 0.3 GB
     - 0:00:38, 0.4 GB
     - 0:08:23, 2.5 GB
     - 0:01:15, 0.4 GB
