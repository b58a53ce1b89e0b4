================
Physical Design
================

1. Design
=========

The pnr build (16 collars, two slots) synthesizes to about 167,000 cells.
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
perimeter of a 40% die offers (1,608). The collars are laid out one at a
time, because the 6,735 ports of all 16 needed a die at 10% utilization whose
routing grid did not fit the machine's memory. Each unit keeps the parameters of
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

3.3 Input clock reference
-------------------------

The port delays are given against the ideal clock edge, which is what
synthesis and placement see. In the chip every unit input is launched by a
register of another unit whose clock comes from the same tree as the unit's
own registers, so the launch is delayed by the tree as well. Once a layout unit
has its clock tree, ``syn/pnr/hold.tcl`` therefore takes every input delay
from the clock arrival at the unit's earliest register clock pin
(``set_input_delay -reference_pin``). The pin is the one with the smallest
clock arrival over both corners. It is chosen before the repair after clock
tree synthesis and chosen again before the repair after global routing. The
written SDC carries the reference to the routed design and to
``syn/pnr/signoff.tcl``, where its latency comes from the extracted
parasitics at each corner.

The reference changes the checks as listed below.

.. list-table:: Checks with the input clock reference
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
     - Launch 625 ps after the ideal edge
     - Launch 625 ps after the earliest register clock, later by its latency
   * - Outputs
     - Ideal edge
     - Ideal edge, unchanged
   * - Register to register
     - Clock tree
     - Clock tree, unchanged

No register of the unit is clocked before the reference at the corner where
it was picked, and setup at the inputs is never easier than with the ideal
edge. The output delays keep the ideal edge, which is the harder case for
setup. A combinational path from an input to an output would be launched at
the reference and captured at the ideal edge, so its hold check would be
looser by the reference latency. The synthesized test bus has no such path,
and the other units have not been checked for one. The skew between units is
left to the top level.

The flow's hold repair inserts the buffers that are still needed, with its
buffer cap raised to 100% of the instances (``syn/pnr/hold.tcl``) because
the small units with macros exceed the flow's default of 20%. The hold margin
is 10 ps. The repair stops the run with an error when it reaches the cap.

The first stage of every hop pipeline of the test bus samples a unit input
with no logic in between. With the ideal edge that unit stopped in clock tree
synthesis, because the hold repair reached its cap. The hold repair after
clock tree synthesis gave the figures below in ``make pnr PNR_UNIT=tbus``.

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
``make synth``, on a machine shared with other builds and layout runs. Its 16
collars were mapped as 15 modules, one for each memory geometry.

.. list-table:: Synthesis of the pnr build (``make synth-pnr``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops, macros
     - 166,951, 21,149, 8
   * - Area
     - 23,986 um2
   * - Worst setup slack, slow corner, before placement
     - +480 ps, no failing endpoint
   * - Worst paths
     - The APB address register to the microcode operation flags of slot 0 (+480 ps, 35 cells deep)
   * - Netlist step
     - 534 s, 0.69 GB peak
   * - Timing step, unit step
     - 34 s and 18 s, 1.01 GB and 1.49 GB peak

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

4.4 Test bus area
-----------------

In the full build the test bus was larger than the 256 collars together,
and most of its flops held returning fail words. Every last-hop stage, leaf
merge register and branch stage carried the whole 144-bit word with the
collar ID, although most memories of the full build are 16 to 72 bits wide.
The return path is now sized as follows (``doc/collar.rst``, section 3.3):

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
change they hold 91,700 of the 130,952 flops, and the last-hop stages 16,200.
The synthesis of the full unit took 2,206 s at 1.93 GB peak on the shared
machine. Its timing step was stopped before it finished, so the full build
has no slack figure after the change.

The test bus has not been laid out again since the change. Its layout
wrapper keeps the full ``fail_t`` hop ports, so the collar ID and the bits
above each memory's width are unconnected input ports of the unit.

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

On the netlist of the ``make synth-pnr`` run above, ``make gls`` passed.
Power-on ended 268 cycles after reset, and the test ran 1,676 cycles with
every checked output known in the 1,664 cycles after reset. ``make gls-generic`` runs the same test on a flat netlist of
Yosys gates in about 15 minutes, so that an X source can be found without the
flow's synthesis.

6. Layout Run Time
===================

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
passes. More than half of its instances are hold buffers (section 3.3). A
larger core (20% utilization, or 25% with 5 um macro halos) made the first
pass slower, so the floorplan is kept.

The layout runs share the machine with other builds. At a load of 25 to 30 on
eight cores a step gets between 0.2 and 1 of its 3 cores, which stretches every
wall time by the same factor. The cores column of the step table shows this.
