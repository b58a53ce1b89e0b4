# Haast-MBISR

Haast-MBISR is a shared memory built-in self-test and self-repair subsystem for
up to 256 embedded SRAMs, each with up to four spare rows and four spare IOs.
One controller runs microcoded march algorithms on up to eight memories at
once, at one operation per cycle, collects each memory's fails in an RA1 slice
while the march runs, searches the remaining faults exhaustively in a shared
RA2 solver, keeps the repair in a repair register file and shifts it into the
collars over four serial chains with a CRC check.

This tree is release 1.0 of Haast-MBISR with the fixes of design review
R-49 to R-54. Its ID register reads 0x484D4210
and its TAP IDCODE 0x1484D001 (interface specification 4.2 and 16.1). It
holds the RTL of every feature listed below, the interface specification and
design notes in `doc/`, the register header `sw/hmb_regs.h`, the testbench
with its reference model, and the synthesis and layout scripts. Lint,
elaboration, the formal proofs, the regression with coverage and the mutant
rows with a kill on record ran on this tree in CI. `make synth` ran on
this tree's RTL, and `make gls`, `make gls-xcheck` and `make gls-generic`
passed on it. Every unit of the pnr build was laid out on this tree's
RTL (Place and Route below) with every net routed, no DRC violation, no
unconstrained endpoint and no negative slack at either corner. `make
test-load` and `make soak` ran on the RTL of commit 1b6b6a3, which differs
from this tree's in the ABORT handling of the scheduler and RA2, in the
spare order of the package and the RA2 write-back and in RA2's round robin
(design review R-49, R-50 and R-52).
Every figure below names the make target that measured it, and a figure
taken on an earlier tree says so.

```
     APB4        JTAG (tck)                            per SRAM
       |            |                           +------------------+
   +---v------------v---------------------+     |    hmb_collar    |
   | hmb_ctrl                             |     | test mux, remap, |
   |  hmb_apb, hmb_tap -> hmb_csr         |     | compare, chain   |
   |        -> hmb_sched  | slots         | cmd | segment          |
   |  hmb_seq (store, 8 ctx) -+-> lanes ==+====>|                  |==> SRAM macro
   |  hmb_agen x8 (tags,      |           |<====| fail word        |
   |     history)  <- fails --+-> hmb_flog|fail +--------^---------+
   |  hmb_ra1 x8 -> hmb_ra2 -> hmb_rrf    | hmb_tbus     | chain
   |  eFuse <-> hmb_fuse -/    hmb_rdist =+==============+ (4 chains)
   +--------------------------------------+
```

## Features

The items below are implemented in RTL and exercised by the top-level tests.

- March sequencer with a 16-element microcode store (up to eight operations per
  element, both directions, row-fast and column-fast order, four backgrounds,
  loops and retention pauses). Every algorithm from ATS to March SS in Table II
  of the BIST/BISR overview (section III.A) runs as microcode (`dv/tests/cases/`). A program
  with chained looping zero-length pauses is refused with ERROR.CMD.
- Eight slots issuing one operation per cycle each, with no bubble at element
  boundaries, direction reversals or loops, under a power-weight budget in
  strict collar-ID order. The first batch (one memory per slot within the
  budget) is picked from ENABLE in a five-stage pipeline, with the spare
  counts of every collar kept in flops beside the repair register file, and
  starts on one cycle.
- Address generators for any row count, from a one-word memory up to 16K
  words, with row and column scrambling from the descriptor table. The test
  build carries a one-row, a one-word and a four-IO memory.
- Collars with read latency 1 to 3, test bus distance 0 to 6, tag-based fail
  attribution through a 64-entry history, one module per memory geometry with
  the collar ID on an input tied at the top, row and column repair applied in
  test and functional mode, functional blocking until repair-done.
- RA1 fault collection (must-repair, pivots and early abort, single-cell
  filter, 32-cell store) at one fail word per cycle, and a shared exhaustive
  RA2 search over spare orderings that runs while marches run.
- Repair register file with a clear pass after reset and a bounded wait for
  the register port, a register write that is refused when it names a row or
  IO beyond its memory, four repair chains with a header and CRC-32 check,
  repair-done, and REPAIR commands with reload and up to three analysis rounds.
- Fuse controller with an append-only image of 32-bit records, sense and
  merge beside the clear pass at power-on, FUSE_SENSE, and FUSE_PROG with
  program, verify and fused flags. Each record carries the count of its zero
  bits, so a record with any 1 missing (cut by a reset or a power loss, or a
  weakly blown bit) is counted as bad and never applied, as is a record that
  names a row or IO beyond its memory.
- Diagnosis (DIAG) one memory at a time with a 128-entry fail log, stop on the
  nth fail with nothing in flight discarded, RESUME from the first operation
  not issued (design review R-1), and a dump over either access port.
- APB4 register file, an IEEE 1149.1 TAP (IDCODE, BYPASS, REG_ACCESS) with a
  four-phase crossing to the register file whose synchronizer inputs are all
  driven from flops, and a C register header (`sw/hmb_regs.h`). A request
  still raised when the register side leaves reset is answered with ERROR
  and not performed, so neither side of the crossing waits on the other
  after any initial state.
- Arrays of 2,048 bits or more (tag histories, fail log, repair register file)
  placed in the platform's register file macros in the macro builds
  (`HMB_RAM_MACROS`), with simulation models of those macros in
  `rtl/common/macros/`.

The fail log (`FAIL_LOG_EN`), the fuse controller (`FUSE_EN`) and the TAP
(`TAP_EN`) can each be left out at build time. All three default to 1.

## Layout

The top-level folders are listed below.

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, `hmb_<build>.f` file lists, `hmb_sva.f` for the bound checkers, `build/` descriptor tables and their generator |
| `dv/` | reference model, testbench top, SRAM and eFuse models, unit benches, top-level and random tests, gate-level harness (`dv/gls/`), formal harnesses, coverage report, mutant table |
| `doc/` | interface specification, unit notes, verification plan, design review record |
| `syn/` | Yosys elaboration script, OpenROAD flow config, SDC, timing and synthesis report, unit-by-unit layout config and wrappers (`syn/pnr/`) |
| `sw/` | register header |

## Builds

The builds differ only in their descriptor table (`rtl/build/<build>/hmb_build_pkg.sv`,
generated by `rtl/build/gen_build_pkg.py`).

| Build | Collars | Slots | Use |
|---|---|---|---|
| test | 16 | 8 | lint, tests, with a one-row memory (collar 8), a one-word memory (collar 14) and a four-IO memory (collar 10) |
| pnr | 16 | 2 | synthesis, unit-by-unit layout, gate-level test |
| load | 256 | 8 | power-on load measurement, collars 0 to 20 with one distance and read latency pair each, fuse records of collars above 0x80 |
| sweep | 256 | 8 | the load build's collars, pairs and chains with 16-word memories (collar 0x93 keeps 2,048 rows), for `make test-load` |
| full | 256 | 8 | full-size synthesis |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and
Python 3.11. The Python packages are pinned in `dv/requirements.txt`. The
commands are listed below.

| Command | Action |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, the checkers and the layout wrappers, Verible format check |
| `make elab` | Yosys elaboration of every build, fails on any latch, loop, undriven or multiply driven net, and on any x constant that reaches a cell in the pnr build |
| `make elab-x` | the x constant check on every build, with and without the macros, outside CI |
| `make test` | every unit bench and top-level test (`python -m pytest dv/tests dv/model dv/units`) |
| `make nrr` | the 20,000-map normalized repair rate run |
| `make soak` | the random regression on `SOAK_SEEDS` further seeds (32 by default), outside CI |
| `make test-random`, `make test-stress` | the random regression's CI seeds, the full-rate fail stress tests |
| `make test-load` | the distance and read latency pair tests and the fuse cut tests on the sweep build, outside CI |
| `make mutants` | the whole mutant table (deliberate test bugs), each row against its test from one copy with the rows behind a runtime selector, survivors proved by eqy or waived |
| `make mutants-kills` | the mutant rows with a kill on record, each against its test as `make mutants` runs it (the CI target) |
| `make mutants-text` | the whole mutant table with every row applied as text to a copy of its own |
| `make mutants-proofs` | the eqy equivalence proofs of the surviving mutants |
| `make formal` | SymbiYosys proofs at small sizes (`dv/formal/`) |
| `make coverage` | merge and report of the line, branch and cover point data that `make test` writes (run `make test` first) |
| `make synth` | OpenROAD flow synthesis of the pnr and full builds, one module per unit, with pre-placement timing at the slow corner |
| `make pnr` | unit-by-unit layout of the pnr build (`make pnr PNR_UNIT=<unit>` for one unit), reported by `syn/pnr_report.py` |
| `make pnr-report` | the layout and step tables of `syn/pnr_report.py` for the units in `PNR_UNIT`, from the runs in the layout folder |
| `make pnr-lint` | Verilator `-Wall` and slang on every layout wrapper with the pnr build (part of `make lint`) |
| `make pnr-netlists PNR_UNIT="<units>"` | the synthesis step of `make pnr` for each unit, with a checksum of its netlist, to show that a layout of one tree stands for another |
| `make pnr-ra1-same` | the netlists of the two RA1 slices compared and proved equivalent by eqy |
| `make synth-unit SYNTH_UNIT=<unit> SYNTH_BUILD=<build>` | synthesis and pre-placement timing of one layout unit with a chosen build, used for the full build |
| `make gls` | the synthesized pnr netlist in Icarus from X, with the X check of the control outputs and one top-level test (`make gls-rtl` runs the same test on the RTL, `make gls-generic` on a flat netlist of Yosys gates) |
| `make gls-xcheck` | `make gls` on a copy of the netlist whose flop behind `pready` loads X, which the X check must catch and trace to that flop |
| `bash .ci/run` | the CI flow: lint, elab, formal, test, coverage and `mutants-kills` from a clean clone |

## Measured Results

The figures below were measured by the make target named in each row, on
the test build unless stated otherwise. The top-level `make test` items of
the March C and RA2 rows (`test_top`, `test_stress`) and the RA bench case
`report_latency` (in the item `test_ra_bench[maps]`) were run again on this
tree's RTL with two job slots and gave the figures below. `make nrr`, the
power-on load items, the register port wait items and `make test-load` gave
their figures on the RTL of commit 1b6b6a3, and on this tree the CI run of
`make test` checked each of their bounds. `make test-load` passed there
(5 passed in 626 s with two jobs), and its first FUSE_PROG pulse and March C
pair figures come from that run.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| March C overhead, from the cycle the CMD write completes to the last OP at the SRAM port, minus 11N, every collar (distance 0 to 6, read latency 1 to 3, 1 to 16K words) | at most 16 cycles | One memory: 8 to 15 over the 16 collars, 15 worst (collar 11, distance 6, read latency 3, ENABLE written last), 14 on the 16K-word collar, 11 on the one-word collar. Eight memories started by one REPAIR: 6 + d, 12 worst. Eight memories at distance 3 to 6 with ENABLE written right before CMD: 9 + d, 15 worst. All 21 pairs of the sweep build: 8 to 15, 15 worst (distance 6, read latency 2, ENABLE written last) | `make test` (`test_top[march_c_every_collar]`, `[march_c_full_depth]`, `test_stress[every_read_fails]`, `[worst_pairs_enable_last]`), `make test-load` (`test_pairs[march_c_pairs]`) |
| RA2 report after the last fail, four and four spares | at most 1,024 cycles | 823 cycles worst, sixteen 16-word memories on eight slots (RA bench); 190 cycles worst, 15 memories at the top level; 25 cycles worst, eight memories with a fail word on every read | `make test` (RA bench `report_latency`, `test_top[ra2_latency]`, `test_stress[every_read_fails]`) |
| Normalized repair rate, 20,000 Polya-Eggenberger maps | at least 99.9% | 100.000% (11,216 of 11,216 repairable maps), repair rate 94.07%, no miss | `make nrr` (also part of `make test`) |
| Power-on load and check, 256 collars with 72-bit images, from the end of fuse sense | at most 5,000 cycles | 4,653 cycles, also with a fuse record for every collar in `test_fuse` | `make test` (`test_power_on_load`, `test_fuse_power_on_load`) |
| Register port wait of the repair register file under RA2 and load traffic | at most 4 cycles (interface specification 11.1) | 4 cycles worst over 2,394 accesses | `make test` (`test_rrf_bench[register_wait_ra2_stream]`, `[register_wait_mixed_traffic]`) |
| First FUSE_PROG pulse after the CMD write, 256 collars | at most NC + 11 cycles (interface specification 12.4), 267 here | 155 cycles for the spare of collar 0x93 on each of the 15 cuts | `make test-load` (`test_fuse_cut`) |

## Verification Results

The checks below ran in one `.ci/run` on a clean clone of this tree
(commit 07d78f8, which differs from this tree in documents and one comment
of the layout signoff script) with an
empty HOME, on the eight CPUs of an 8-core machine that also ran the full
build's synthesis and two gate-level runs.

| Check | Result | Make target |
|---|---|---|
| Lint: Verilator `-Wall` and slang on the five builds, the checkers and the layout wrappers, Verible format check | clean, 343 s | `make lint` |
| Elaboration of the five builds, and the x constant check of the pnr build with and without the macros | no latch, combinational loop, undriven or multiply driven net, and no x constant reaching a cell, 253 s | `make elab` |
| Formal proofs: test bus leaf ownership and order (k-induction, depth 10), register file arbiter and register wait (k-induction, depth 8), TAP crossing with the refusal after a `clk` reset (PDR, unbounded, and cover), fail log count (k-induction, depth 4) | 5 of 5 pass, 85 s | `make formal` |
| Unit benches, top-level tests, random seeds, stress tests, model tests and the register header check | 346 pass, no known failure, 1,246 s | `make test` |
| Line and branch coverage from the regression's own models | 99.3% of lines (3,046 of 3,066), 98.3% of branch arms (1,651 of 1,679) merged per source line, 51 lines excluded with their reasons; every cover point bin hit | `make coverage` |
| Mutants with a kill on record | 73 rows, all killed, 634 s | `make mutants-kills` |
| CI wall time on eight CPUs, all six targets | 1,357 s (CPU time 8,671 s), 353 passed | `bash .ci/run` |

The CI run was not repeated on two CPUs on this tree. A clean-clone run with
an empty HOME on commit 7363d05, restricted to two CPUs (`taskset -c 0,1`)
of the same machine with nothing else running, passed its 342 checks in
2,931 s (49 minutes) with 5,802 s of CPU time. This tree's run took 8,671 s
of CPU time against 5,603 s for the eight-CPU run of that tree, partly
because it shared the machine with the full build's synthesis, so at that
ratio a two-CPU run of this tree would take about 4,500 s (76 minutes),
within the 90 minutes that CI may take on two CPUs. That figure is an
estimate, not a measurement.

The mutant table (deliberate test bugs, `dv/mutants/results.rst`) has 86
rows: the 73 with a kill on record above, 12 proved equivalent by eqy
(`make mutants-proofs`) and M35, the only waived row. `make mutants` runs
every row from one mutated copy in which each row sits behind a runtime
selector, so that each test model is built once. M42 left the table when the
fix of design review R-36 replaced its line. Rows M88 to M92 were drawn on
the lines that the first candidate changed in the RA1 halt, the scheduler's
status, the controller's BUSY join and the register file, and M93 and M94
were written by hand on the scheduler's halt enable under DIAG and its
saturating cycle count. The last whole run of the table with the proofs,
`make mutants` on the first candidate's tree, gave the same verdicts for
every row of that run that this tree keeps (`dv/mutants/results.rst`,
section 7.1).

`make -j3 soak` ran the random regression on seeds 101 to 132 on the RTL
and tests of commit 1b6b6a3, three seeds at a time beside the full build's
synthesis: all 32 passed, 42 to 184 s each, in 17 minutes with the model
build. On the first candidate's RTL a first run
failed seeds 105, 113, 116 and 129 in the
testbench. Its DIAG runner took STOPPED, read in the cycles after an ABORT
that met a stop, as a new stop, and read the fail log, which the register
file rightly refused (interface specification 15.3), or resumed a command
that had ended. The runner now treats such an ABORT as an ABORT at the stop
and checks it as one. The regression adds
functional-port traffic beside every command, TAP traffic for microcode,
counter reads, repair register file writes and DIAG with its RESUMEs, APB
and TAP writes to one register at once, `trst_n` and `rst_n` with a TAP
write pending, stuck fuse bits under FUSE_PROG, and, after an ABORT that
drops spares, the spare order that the chain loads show for every later
march. Soak seeds also draw the 16K-word collar, programs of up to 16
elements and DIAG of every memory.

## Synthesis

`make synth` synthesizes a build with the OpenROAD flow for ASAP7, with the
fuse controller, the fail log and the TAP enabled and the arrays of 2,048 bits
or more in register file macros. Each unit stays a module of its own through
mapping, and the per-unit figures come from the same netlist. The netlist is
timed before placement at the slow corner against the 2.083 ns `clk` period.
Only data pins are timed at this stage, because the reset nets are buffered
at placement. The pnr build gave the figures below in `make synth-pnr` (the
pnr half of `make synth`) on this tree's RTL, beside layout runs on the
same eight CPUs.

| Figure | pnr build (16 collars, 2 slots) |
|---|---|
| Cells | 144,818 |
| Flops | 19,633 |
| Macros | 8 (two tag histories, three fail log tiles, three repair register file tiles) |
| Collar modules | 15, one for each of the 15 memory geometries of the 16 collars |
| Area | 21,544 um2 |
| Worst setup slack | +516.1 ps, no failing endpoint |
| Worst paths | the functional write data and mask of a collar to its SRAM port, 6 to 8 cells deep |
| Run time, peak memory | netlist 875 s at 0.87 GB, timing 65 s at 0.95 GB, units 25 s at 1.33 GB |

The units of the same netlist are listed below with their worst register
path. The top level holds the OR gate of the `busy` port, between the
scheduler and the register file, and two tie cells. The area work on RA1,
RA2, the test bus, the sequencer readback and the constant output buffers is
described in `doc/physical.rst`, sections 3.5 and 4.4 to 4.8.

| Unit | Cells | Flops | Area (um2) | Worst register path slack |
|---|---|---|---|---|
| collars | 17,981 | 2,201 | 2,414 | +1,440 ps |
| test bus | 4,928 | 2,858 | 1,270 | +1,594 ps |
| scheduler | 5,556 | 977 | 791 | +842 ps |
| sequencer, generators | 25,599 | 2,741 | 3,603 | +1,069 ps |
| RA1 slice 0 | 24,319 | 2,801 | 3,368 | +822 ps |
| RA1 slice 1 | 24,647 | 2,801 | 3,412 | +822 ps |
| RA2 | 22,762 | 1,865 | 2,898 | +1,065 ps |
| repair register file | 1,333 | 253 | 449 | +921 ps |
| distribution | 6,960 | 1,316 | 1,004 | +909 ps |
| access | 4,208 | 617 | 575 | +849 ps |
| fuse | 6,022 | 1,153 | 874 | +975 ps |
| fail log | 500 | 50 | 886 | +1,325 ps |
| top level | 3 | 0 | 0.3 | |
| sum | 144,818 | 19,633 | 21,544 | |

### Full build

`make synth-full` (the full half of `make synth`) synthesized the full build
(256 collars, 8 slots) whole on this tree's RTL and timed it whole, beside
the CI run and the end of the layout runs on the same eight CPUs. The whole
`make synth` took 5,855 s. Before
placement the clocks are ideal, so `syn/timing.tcl` replaces the SDC's input
delays with the same setup check as a maximum delay from each port, because
OpenSTA's search grew with the square of the count of ports that carry an
input delay (`doc/physical.rst`, section 4.6).

| Figure | full build (256 collars, 8 slots) |
|---|---|
| Cells | 1,356,011 |
| Flops | 229,938 |
| Macros | 15 |
| Collar modules | 22, one for each memory geometry of the 256 collars |
| Area | 206,505 um2 |
| Worst setup slack | +340.2 ps, no failing endpoint |
| Worst paths | the functional write data of a collar to its SRAM port, 10 cells deep |
| Run time, peak memory | netlist 4,284 s at 4.07 GB, timing 467 s at 7.94 GB, units 137 s at 8.07 GB |

The units of the same netlist are listed below with their worst register
path. The worst register paths of RA2, the repair register file, the
distribution and the access unit end in the scheduler, at its slot weight
or command counter registers.

| Unit | Cells | Flops | Area (um2) | Worst register path slack |
|---|---|---|---|---|
| collars | 620,054 | 53,095 | 77,982 | +1,296 ps |
| test bus | 317,149 | 130,910 | 69,369 | +1,409 ps |
| scheduler | 72,483 | 6,422 | 8,704 | +642 ps |
| sequencer, generators | 58,736 | 6,865 | 9,221 | +1,033 ps |
| RA1 slices 0 to 7, each | 28,554 to 28,988 | 3,149 | 3,863 to 3,912 | +761 to +874 ps |
| RA2 | 27,872 | 2,188 | 3,649 | +534 ps |
| repair register file | 8,147 | 1,703 | 2,655 | +858 ps |
| distribution | 7,942 | 1,490 | 1,135 | +838 ps |
| access | 7,116 | 865 | 901 | +721 ps |
| fuse | 6,103 | 1,155 | 883 | +1,009 ps |
| fail log | 500 | 53 | 887 | +1,392 ps |
| top level | 3 | 0 | 0.3 | |
| sum | 1,356,011 | 229,938 | 206,505 | |

Whole-design synthesis leaves out the buffers that the flow would put on the
constant zero bits above each collar's memory width on `func_rdata`,
`mem_wdata` and `mem_wmask` (`doc/physical.rst`, section 4.7). In the test
bus, every collar's last-hop stages hold only its own memory width, and the
collar ID is put on the word at its leaf's merge. Every leaf of the full
build still serves one 144-bit collar, so the leaf merge and branch
registers stay at full width (the known issues).

`make synth-unit SYNTH_UNIT=<unit> SYNTH_BUILD=full` synthesizes and times
one layout unit of the full build alone. Its runs on the test bus, before
and after the sizing, are given in `doc/physical.rst`, sections 4.6 (timing)
and 4.8 (synthesis).

## Place and Route

`make pnr` lays out the pnr build unit by unit from one flow configuration
(`syn/pnr/config.mk`, which includes `syn/config.mk`) and the SDC of
`make synth` (`syn/hmb_top.sdc`), because the build is about 144,000 cells
(`make synth-pnr`), far past the 40,000 cells above which the specification
lets a block be laid out unit by unit. Its 27 units are the two RA1 slices,
RA2, the test bus, the scheduler, each of the 16 collars, the fail log, the
sequencer with its generators, the repair register file, the distribution,
the fuse controller and the access unit, each under a plain-port wrapper in
`syn/pnr/` (`doc/physical.rst`). The units run one after another, each from
empty flow folders and with eight threads (`PNR_CORES`), and
`syn/pnr_report.py` then gives each unit's figures and the wall time, cores
and peak memory of every flow step. The heaviest unit, an RA1 slice, peaks
at about 12.5 GB in detailed routing.

A unit passes when every net but power and ground is routed, the router leaves
no DRC violation, OpenSTA's `check_setup` finds no unconstrained endpoint,
unclocked register, port without a delay or loop, and no setup, hold or
port-to-port slack is negative at the slow or the fast corner. `make pnr`
exits with an error when a unit's flow stops, when a report, a figure or a
flow step log is missing or cannot be parsed, or when any unit does not
pass. `make pnr PNR_UNIT=<unit>` runs and reports the named units alone.

The access unit and the test bus run at 20% utilization and RA2 at 30%,
because the ports of the first two did not fit the edge of a smaller die
(the test bus has 3,386, and 40% gives room for 2,468) and RA2 ended global
routing with congestion at 40%. The collars are laid out one at a time,
because all 16 under one wrapper needed a die at 10% utilization for their
6,735 ports, and its routing did not fit the machine's memory. The test bus
and RA2 repair hold with a 20 ps margin, the other units with 10 ps, because
the routed clock tree of those two gave one output a later reference pin
than their last repair saw (`syn/pnr/config.mk`).

The SDC splits every connection between two layout units into a share for
the sender and a share for the receiver. The two add up to the 2,083 ps
period less a 60 ps margin, which is left for the wire between the units and
for up to 40 ps of skew between their earliest register clocks, and every
unit output has a minimum delay that covers the receiver's hold and that skew
(`doc/physical.rst`, section 3.2). The chains that cross a unit from port to
port (the register file grant, the scheduler's register file request, RA2's
slot release and the collar's functional blocking) have shares of their own,
and each chain fits one period. A port-to-port budget adds the share to the
input and output delays of the named ports, each port with its own delay.
Of the two ways to show that the laid-out units meet the clock between
them, budgets whose shares fit the period or one timing run of the
assembled layout, this tree takes the first. No timing run of the assembled
layout was made, so the wires between units and the top-level clock tree
are covered only by the margin, which the top level must keep.

Once the clock tree exists, a unit's port delays are taken from the
earliest clock arrival at its registers, and every port-to-port budget of
the SDC is widened by the clock arrival at that register, so a path that
crosses the unit from port to port is neither charged nor credited with the
unit's own clock latency (`doc/physical.rst`, sections 3.3 and 3.5). RA2's
`fault_take`, the RA1 halt and the scheduler's status and CTRL.ABORT_STOP
leave their units from flops, so they cross no unit from port to port.

Every unit in the table below was laid out with `make pnr-<unit>`, the
recipe that `make pnr` runs for each unit, with its default of eight
threads, and the table is `make pnr-report` over all 27 units. The units
ran in three or four queues side by side on the machine's eight CPUs rather
than one after another, so their run times are stretched by the sharing
(`doc/physical.rst`, section 6), and plain `make pnr` was not run from start
to end on this tree. RA1 slice 0, the test bus, the fail log and the repair
register file were synthesized from commit b9788d3, whose RTL differs from
this tree's in `rtl/ra2/hmb_ra2.sv` alone, which none of them contains.
RA1 slice 0, the test bus, the fail log, the repair register file and the
distribution were synthesized with the SDC before the fix of the
scheduler's budget (design review R-53). For each of them, OpenSTA's
`write_sdc` gives the same constraints on its synthesized netlist from this
tree's SDC as from the earlier one. The signoff of the test bus, the fail
log and the repair register file was run again with this tree's
`syn/pnr/signoff.tcl`, and the other units were signed off with it. The
scheduler was laid out again after that fix. RA2 was laid out twice on its final RTL. With the
10 ps hold margin and its setup repair aimed 50 ps above zero slack, it met
setup with +192.7 ps and missed hold at the fast corner by 0.6 ps on
`rrf_we`. The table gives the run with the 20 ps hold margin and the
default setup repair.

Every unit below passes. The SDC sets no clock uncertainty, input
transition, driving cell or output load, so these slacks carry no margin
for jitter or on-chip variation (`doc/physical.rst`, section 3.2). Setup is
given at the slow corner and hold at the fast corner, and the worst
port-to-port path at both. The run times and peak memory of each flow step
are in `doc/physical.rst`, section 6.

| Unit | Nets routed, unrouted | DRC | Timing checks | Setup WNS, TNS (slow) | Hold WNS, TNS (fast) | Worst port-to-port path, slow | Worst port-to-port path, fast | Utilization | Instances | Run time, peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| RA1 slice 0 | 29,478, 0 | 0 | 0 | +187.3 ps, 0.0 | +0.5 ps, 0.0 | none | none | 42.4% | 29,469 | 1:30:28, 12.5 GB | pass |
| RA1 slice 1 | 29,478, 0 | 0 | 0 | +187.3 ps, 0.0 | +0.5 ps, 0.0 | none | none | 42.4% | 29,469 | 1:05:11, 12.2 GB | pass |
| RA2 | 23,487, 0 | 0 | 0 | +193.5 ps, 0.0 | +13.4 ps, 0.0 | +348.5 ps, `fault_state[1767]` to `slot_released[1]` | +502.7 ps, `fault_state[1767]` to `slot_released[1]` | 30.9% | 22,318 | 0:49:37, 9.8 GB | pass |
| sequencer, generators | 28,241, 0 | 0 | 0 | +34.7 ps, 0.0 | +8.3 ps, 0.0 | none | none | 42.0% | 27,883 | 0:36:52, 10.6 GB | pass |
| test bus | 9,155, 0 | 0 | 0 | +430.2 ps, 0.0 | +9.9 ps, 0.0 | none | none | 24.3% | 8,741 | 0:19:27, 6.2 GB | pass |
| scheduler | 9,314, 0 | 0 | 0 | +70.4 ps, 0.0 | +4.4 ps, 0.0 | +70.4 ps, `run_budget[11]` to `rrf_req` | +364.8 ps, `run_budget[11]` to `rrf_req` | 45.0% | 9,087 | 0:14:13, 4.5 GB | pass |
| access | 6,639, 0 | 0 | 0 | +14.7 ps, 0.0 | +3.5 ps, 0.0 | +90.8 ps, `rst_n` to `pready` | +199.2 ps, `rst_n` to `pready` | 23.3% | 6,049 | 0:21:30, 4.6 GB | pass |
| repair register file | 5,023, 0 | 0 | 0 | +27.1 ps, 0.0 | +13.3 ps, 0.0 | +79.7 ps, `req[4]` to `gnt[0]` | +349.2 ps, `req[4]` to `gnt[0]` | 49.2% | 4,183 | 0:15:48, 3.5 GB | pass |
| fuse | 6,720, 0 | 0 | 0 | +102.9 ps, 0.0 | +3.3 ps, 0.0 | +102.9 ps, `rst_n` to `efuse_prog` | +214.3 ps, `rst_n` to `efuse_prog` | 43.3% | 6,602 | 0:14:46, 4.4 GB | pass |
| fail log | 2,287, 0 | 0 | 0 | +613.0 ps, 0.0 | +5.8 ps, 0.0 | none | none | 44.7% | 1,895 | 0:13:54, 4.0 GB | pass |
| distribution | 6,974, 0 | 0 | 0 | +6.8 ps, 0.0 | +6.5 ps, 0.0 | none | none | 40.8% | 6,969 | 0:16:01, 4.3 GB | pass |
| collar 0 | 1,115, 0 | 0 | 0 | +208.8 ps, 0.0 | +7.1 ps, 0.0 | +208.8 ps, `hop_cmd[7]` to `mem_req` | +419.0 ps, `hop_cmd[7]` to `mem_req` | 43.0% | 1,054 | 0:06:04, 1.9 GB | pass |
| collar 1 | 1,436, 0 | 0 | 0 | +217.4 ps, 0.0 | +14.0 ps, 0.0 | +217.4 ps, `hop_cmd[26]` to `mem_req` | +439.6 ps, `hop_cmd[26]` to `mem_req` | 45.2% | 1,358 | 0:07:46, 2.3 GB | pass |
| collar 2 | 2,024, 0 | 0 | 0 | +201.6 ps, 0.0 | +2.6 ps, 0.0 | +201.6 ps, `hop_cmd[26]` to `mem_req` | +431.7 ps, `hop_cmd[26]` to `mem_req` | 45.7% | 1,898 | 0:05:56, 2.5 GB | pass |
| collar 3 | 2,002, 0 | 0 | 0 | +182.4 ps, 0.0 | +13.7 ps, 0.0 | +182.4 ps, `hop_cmd[7]` to `mem_we` | +416.9 ps, `hop_cmd[7]` to `mem_we` | 46.2% | 1,875 | 0:08:43, 3.4 GB | pass |
| collar 4 | 1,141, 0 | 0 | 0 | +220.7 ps, 0.0 | +8.9 ps, 0.0 | +220.7 ps, `hop_cmd[26]` to `mem_we` | +421.4 ps, `hop_cmd[26]` to `mem_req` | 45.7% | 1,057 | 0:05:54, 1.9 GB | pass |
| collar 5 | 2,037, 0 | 0 | 0 | +182.6 ps, 0.0 | +8.4 ps, 0.0 | +182.6 ps, `hop_cmd[8]` to `mem_we` | +416.6 ps, `hop_cmd[8]` to `mem_we` | 45.7% | 1,909 | 0:13:37, 4.8 GB | pass |
| collar 6 | 1,375, 0 | 0 | 0 | +165.8 ps, 0.0 | +15.2 ps, 0.0 | +165.8 ps, `hop_cmd[8]` to `mem_req` | +415.1 ps, `hop_cmd[8]` to `mem_req` | 44.7% | 1,310 | 0:07:34, 2.2 GB | pass |
| collar 7 | 2,059, 0 | 0 | 0 | +220.9 ps, 0.0 | +12.0 ps, 0.0 | +220.9 ps, `hop_cmd[11]` to `mem_req` | +430.8 ps, `hop_cmd[11]` to `mem_req` | 45.7% | 1,933 | 0:09:58, 4.7 GB | pass |
| collar 8 | 2,012, 0 | 0 | 0 | +213.8 ps, 0.0 | +13.6 ps, 0.0 | +213.8 ps, `hop_cmd[6]` to `mem_req` | +428.4 ps, `hop_cmd[6]` to `mem_req` | 45.6% | 1,886 | 0:11:58, 2.6 GB | pass |
| collar 9 | 1,154, 0 | 0 | 0 | +154.3 ps, 0.0 | +7.7 ps, 0.0 | +154.3 ps, `hop_cmd[9]` to `mem_we` | +405.2 ps, `hop_cmd[9]` to `mem_we` | 44.7% | 1,100 | 0:07:31, 2.0 GB | pass |
| collar 10 | 1,751, 0 | 0 | 0 | +168.1 ps, 0.0 | +8.6 ps, 0.0 | +168.1 ps, `hop_cmd[9]` to `mem_req` | +417.1 ps, `hop_cmd[9]` to `mem_req` | 45.5% | 1,649 | 0:07:59, 2.4 GB | pass |
| collar 11 | 2,001, 0 | 0 | 0 | +216.8 ps, 0.0 | +3.4 ps, 0.0 | +216.8 ps, `hop_cmd[11]` to `mem_we` | +436.1 ps, `hop_cmd[11]` to `mem_we` | 45.9% | 1,875 | 0:06:58, 2.5 GB | pass |
| collar 12 | 1,453, 0 | 0 | 0 | +171.8 ps, 0.0 | +14.7 ps, 0.0 | +171.8 ps, `hop_cmd[9]` to `mem_req` | +417.4 ps, `hop_cmd[9]` to `mem_req` | 44.6% | 1,375 | 0:05:46, 2.3 GB | pass |
| collar 13 | 2,033, 0 | 0 | 0 | +199.0 ps, 0.0 | +13.9 ps, 0.0 | +199.0 ps, `hop_cmd[9]` to `mem_we` | +425.2 ps, `hop_cmd[9]` to `mem_we` | 46.3% | 1,907 | 0:08:45, 2.5 GB | pass |
| collar 14 | 1,101, 0 | 0 | 0 | +229.5 ps, 0.0 | +13.9 ps, 0.0 | +229.5 ps, `hop_cmd[8]` to `mem_we` | +442.1 ps, `hop_cmd[8]` to `mem_we` | 45.1% | 1,047 | 0:08:00, 2.0 GB | pass |
| collar 15 | 2,057, 0 | 0 | 0 | +214.4 ps, 0.0 | +3.2 ps, 0.0 | +214.4 ps, `hop_cmd[11]` to `mem_we` | +428.3 ps, `hop_cmd[11]` to `mem_we` | 45.8% | 1,931 | 0:13:59, 2.5 GB | pass |

`make pnr-ra1-same` synthesizes both RA1 slices as `make pnr` does and,
on an earlier tree, found the two netlists the same up to names: equal cell
counts by type, equal ports, an identical netlist once every name but the
ports is hidden, and an eqy proof of equivalence (`doc/physical.rst`,
section 2). Both slices were laid out on this tree and gave the same
figures.

## Gate-Level Test

`make gls` runs the netlist of `make synth-pnr` above in Icarus with the
ASAP7 cell models and the project's macro and eFuse models, every flop
starting at X. The first two runs below used this tree's netlist from
`make synth-pnr` (the pnr half of `make synth`), and the third maps this
tree's RTL to a netlist of its own. The first two ran one after another
beside the full build's synthesis and the CI run, and the third beside one
other simulation. The times are the wall clock of the make target.

`make gls` passed in 90 s (14 s to build, 76 s to simulate). The busy port
fell 269 cycles after reset, and the power-on checks ended in cycle 306.
The test ran 1,677 cycles (reset, fuse sense and load, a March C with a
stuck-at fault and a repair on two collars of different distances and read
latencies, with the RTL test's checks), and every checked output was known
in all 1,665 cycles after reset.

`make gls-xcheck` makes the flop behind `pready` load X in a copy of the
same netlist. The X check caught `pready` in the first cycle after reset
and traced it through the ports of the APB and register file modules to
that flop (`u_ctrl.u_csr/apb.ack$_SDFF_PN0_`, one gate away), so the target
succeeded in 29 s (14 s to build, 15 s to simulate).

`make gls-generic` passed in 481 s (351 s in Yosys, 41 s to build, 85 s to
simulate), and every checked output was known in all 1,665 cycles after
reset. Its flow now builds the enable and reset muxes of the flops after ABC
has mapped the logic. With the earlier flow the target failed from commit
ee48f64 on, with collar 0's `mem_spare_row_en` unknown from cycle 1,234 after
reset, and on commit b9788d3 it was traced to bit 0 of RA2's result row
count. ABC had built the load of 0 into that bit as `q & ~q`, so the unreset
register never left X, and the X passed through the write-back's spare
placement into collar 0's repair word and then into the chain reload. Every
job loads that register before it is used, so the design was not at fault.
Commit b9788d3 passes with the new flow. This tree passed with the earlier
flow as well, only because ABC mapped that load differently
(`dv/gls/README.rst`, section 2).

## Known Issues

Each line gives an open item and its reason. A failing test case is listed
in `dv/tests/known_issues.py`, run in every `make test` and reported there as
an expected failure. No case is listed in this tree.

- The RA1 slices, RA2 and the sequencer need about 10 to 12.5 GB in detailed routing with the eight router threads of `make pnr`, so each of these units must be routed beside no other job of more than a few GB. Plain `make pnr` runs the units one after another, and its whole run was not timed on this tree.
- The layout signoff reads one extraction of parasitics for both corners, and the RAM macros have one timing library, which serves both corners. The clock arrival that widens each port-to-port budget is the one of the slow corner, and the budgets are checked at both corners with it. The fast-corner figures of the macros and of the port-to-port paths are therefore approximate.
- `PNR_UNIT`, `PNR_CORES`, `HOLD_SLACK_MARGIN`, `HMB_HOLD_BUFFER_PERCENT` and the flow's `SETUP_SLACK_MARGIN` can be set from the environment, so a variable left in the shell changes what plain `make pnr` runs. `PNR_UNIT` narrows the units it lays out and reports.
- CI on two CPUs took 2,931 s on an earlier tree (49 minutes, Verification Results) and was not run on two CPUs on this tree. An 8-CPU machine of another kind ran an earlier tree's regression about half as fast, so on two CPUs of that kind the run would come close to the 90-minute limit. Leaving line coverage out of the load build's unrelated units (about 220 s of compile time measured) and a cheaper top-level model are the next cuts.
- The sweep build's model is too slow for the regression, so `make test-load` stays outside CI.
- `make elab-x` (the x constant check on every build) passed on the pnr build and the test build with and without the macros and on the load build without them, in an earlier release. The load build with the macros, the sweep build and the full build have not completed it. `make elab` runs the check on the pnr build only, because `make elab-x` took 54 minutes on the test build.
- Mutant M35 (the fail log's run flag set instead of cleared when the END of a diagnosed memory returns) survives and is waived, the only waiver of the table. A log that loses the fails of a memory started in slot 0 in the cycle its predecessor's END is accepted is the one stimulus that tells the mutant apart, and the unmutated RTL fails it too. The scheduler never issues that start, which the fail log's checker asserts (`a_start_apart_from_end`) and the fail log proof assumes.
- When `rst_n` falls less than two `tck` cycles before the TAP sees an acknowledge, and that acknowledge arrives on the edge into Update-DR of a START scan, the new access can take the stale refusal. It then returns ERROR without being performed (interface specification 16.2). The formal harness of the crossing does not model a `clk` reset in mid-traffic.
- The random regression never draws the 16K-word collar for REPAIR (only for TEST and DIAG, in soak seeds), because the model's outcome search and the simulation take too long. It pulses `trst_n` with `tck` stopped just after Update-DR, never in the middle of a scan, and it resets `clk` with a TAP write pending only in idle resets, which the 32 seeds of `make soak` on this release hit nine times, in seven seeds.
- The cocotbext-jtag driver skips its Run-Test/Idle cycles on every other scan, so two START scans back to back see READY low on every other scan. The tests poll READY or walk the idle cycles themselves.
- The top-level tests cannot see which slot a memory runs in, so "lowest free slot" is checked only at the scheduler's own assertions.
- Update-IR and Update-DR take effect on the rising `tck` edge that leaves the state, half a cycle after IEEE 1149.1's falling edge. The difference is not visible at the pins.
- The pauses that `test_pause` runs to their end use bits 13 and 16 of the pause count, up to 0x12003 cycles. A pause with one of bits 14, 15 or 17 to 31 set is only watched for 8,392 cycles without an OP and then ended by ABORT, because its whole length would take too long to simulate.
- The timing between layout units rests on the SDC's connection budgets (Place and Route). No timing run of the assembled layout was made, so the 60 ps margin of every connection for the wire between two units and up to 40 ps of skew between their clock trees, and the balancing of the top-level clock tree to that skew, are assumptions of the budgets that no run has checked.
- Several units meet their budgets with little slack, with no margin for jitter or on-chip variation in the SDC: setup +6.8 ps in the distribution, +14.7 ps in the access unit, +27.1 ps in the repair register file, +34.7 ps in the sequencer and +70.4 ps on the scheduler's path from `run_budget` to `rrf_req`, and hold under +5 ps at the fast corner in both RA1 slices, the scheduler, the access unit, the fuse controller and collars 2, 11 and 15 (`make pnr`).
- The test bus and RA2 reached hold at the fast corner only with a hold repair margin of 20 ps (`syn/pnr/config.mk`). With the 10 ps margin of the other units the routed unit took a later reference pin than its last repair and missed hold on one output, by 0.1 ps in the test bus and 0.6 ps in RA2.
- Two paths that run from one unit to another and back in one cycle are budgeted in the SDC rather than removed, because removing them would move the register port wait that the interface specification fixes: the repair register file's grant back to each requester, and the scheduler's request returning through the register file's grant.
- In the full build every leaf of the test bus serves one 144-bit collar, so its merge and branch registers, about 91,700 of the test bus's 130,952 flops in `make synth-unit SYNTH_UNIT=tbus SYNTH_BUILD=full` on an earlier tree with this test bus RTL, stay at full width. Grouping the collars into leaves by width would shrink them. The layout wrapper of the test bus keeps the full 160-bit hop ports, so in a layout run the collar ID and the bits above a collar's width are unconnected inputs.
- Every constant output bit of a collar (fail bits, and data and mask bits above the memory's width) gets a buffer of its own in the layout units' synthesis, because the flow maps constants with `hilomap -singleton` before `insbuf`. That is 4% to 9% of a collar's area in the synthesis step of `make pnr`. Whole-design synthesis leaves these buffers out (`doc/physical.rst`, section 4.7).
- `test_status_timing` checks the switch of CTRL.ABORT_STOP from one side only, with the write placed at the latest cycle that must still count, because no port shows the cycle in which RA1 detects an early abort. An APB read cannot be taken in the cycle after a CMD write completes, so ERROR.CMD is checked as set two cycles after the write, not as clear one cycle after it.
