# Haast-MBISR

Haast-MBISR is a shared memory built-in self-test and self-repair subsystem for
up to 256 embedded SRAMs, each with up to four spare rows and four spare IOs.
One controller runs microcoded march algorithms on up to eight memories at
once, at one operation per cycle, collects each memory's fails in an RA1 slice
while the march runs, searches the remaining faults exhaustively in a shared
RA2 solver, keeps the repair in a repair register file and shifts it into the
collars over four serial chains with a CRC check.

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
  loops and retention pauses). Every algorithm from ATS to March SS of the
  BIST/BISR overview's table runs as microcode (`dv/tests/cases/`). A program
  with chained looping zero-length pauses is refused with ERROR.CMD.
- Eight slots issuing one operation per cycle each, with no bubble at element
  boundaries, direction reversals or loops, under a power-weight budget in
  strict collar-ID order. The first batch (one memory per slot within the
  budget) is picked from ENABLE in a five-stage pipeline, with the spare
  counts of every collar kept in flops beside the repair register file, and
  starts on one cycle.
- Address generators for non-power-of-two row counts up to 16K words, with
  row and column scrambling from the descriptor table.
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
  not issued, and a dump over either access port.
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
Python 3.11. The Python packages are pinned in `dv/requirements.txt`.

| Command | Action |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, the checkers and the layout wrappers, Verible format check |
| `make elab` | Yosys elaboration of every build, fails on any latch, loop, undriven or multiply driven net, and on any x constant that reaches a cell in the pnr build |
| `make elab-x` | the x constant check on every build, with and without the macros, outside CI |
| `make test` | every unit bench and top-level test (`python -m pytest dv`) |
| `make nrr` | the 20,000-map normalized repair rate run |
| `make soak` | the random regression on `SOAK_SEEDS` further seeds (32 by default), outside CI |
| `make test-random`, `make test-stress` | the random regression's CI seeds, the full-rate fail stress tests |
| `make test-load` | the distance and read latency pair tests and the fuse cut tests on the sweep build, outside CI |
| `make mutants` | the whole mutant table (deliberate test bugs), each row against its test from one copy with the rows behind a runtime selector, survivors proved by eqy or waived |
| `make mutants-text` | the whole mutant table with every row applied as text to a copy of its own |
| `make mutants-proofs` | the eqy equivalence proofs of the surviving mutants |
| `make formal` | SymbiYosys proofs at small sizes (`dv/formal/`) |
| `make coverage` | merge and report of the line, branch and cover point data that `make test` writes (run `make test` first) |
| `make synth` | OpenROAD flow synthesis of the pnr and full builds, one module per unit, with pre-placement timing at the slow corner |
| `make pnr` | unit-by-unit layout of the pnr build (`make pnr PNR_UNIT=<unit>` for one unit), reported by `syn/pnr_report.py` |
| `make synth-unit SYNTH_UNIT=<unit> SYNTH_BUILD=<build>` | synthesis and pre-placement timing of one layout unit with a chosen build, used for the full build |
| `make gls` | the synthesized pnr netlist in Icarus from X, with the X check of the control outputs and one top-level test (`make gls-rtl` runs the same test on the RTL, `make gls-generic` on a flat netlist of Yosys gates) |
| `bash .ci/run` | the CI flow: lint, elab, formal, test, coverage and `mutants` from a clean clone |

## Measured Results

The figures below were measured by the make target named in each row, on
the test build unless stated otherwise. The `make test` figures come from
the clean-clone `.ci/run` of the verification results below, with the RTL of
this release. The `make test-load` figures come from its run on the RTL of
this release.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| March C overhead, from the cycle the CMD write completes to the last OP at the SRAM port, minus 11N, every collar (distance 0 to 6, read latency 1 to 3, 16 to 16K words) | at most 16 cycles | One memory: 8 to 15 over the 16 collars, 15 worst (collar 11, distance 6, read latency 3, ENABLE written last), 14 on the 16K-word collar. Eight memories started by one REPAIR: 6 + d, 12 worst. Eight memories at distance 3 to 6 with ENABLE written right before CMD: 9 + d, 15 worst. All 21 pairs of the sweep build: 8 to 15, 15 worst (distance 6, read latency 2, ENABLE written last) | `make test` (`test_top[march_c_every_collar]`, `[march_c_full_depth]`, `test_stress[every_read_fails]`, `[worst_pairs_enable_last]`), `make test-load` (`test_pairs[march_c_pairs]`) |
| RA2 report after the last fail, four and four spares | at most 1,024 cycles | 823 cycles worst, sixteen 16-word memories on eight slots (RA bench); 283 cycles worst, 15 memories at the top level; 27 cycles worst, eight memories with a fail word on every read | `make test` (RA bench `report_latency`, `test_top[ra2_latency]`, `test_stress[every_read_fails]`) |
| Normalized repair rate, 20,000 Polya-Eggenberger maps | at least 99.9% | 100.000% (11,216 of 11,216 repairable maps), repair rate 94.07%, no miss | `make nrr` (also part of `make test`) |
| Power-on load and check, 256 collars with 72-bit images, from the end of fuse sense | at most 5,000 cycles | 4,653 cycles, also with a fuse record for every collar in `test_fuse` | `make test` (`test_power_on_load`, `test_fuse[fuse_power_on_load]`) |
| Register port wait of the repair register file under RA2 and load traffic | at most 4 cycles (interface specification 11.1) | 4 cycles worst over 2,318 accesses | `make test` (`test_rrf_bench[register_wait_ra2_stream]`, `[register_wait_mixed_traffic]`) |
| First FUSE_PROG pulse after the CMD write, 256 collars | at most NC + 11 cycles (interface specification 12.4), 267 here | 155 cycles for the spare of collar 0x93 on each of the 15 cuts | `make test-load` (`test_fuse_cut`) |

## Verification Results

The checks below ran in one `.ci/run` on a clean clone with an empty HOME
on an 8-core machine, which also ran a synthesis timing step and two small
layout runs at a lower priority.

| Check | Result | Make target |
|---|---|---|
| Lint: Verilator `-Wall` and slang on the five builds, the checkers and the layout wrappers, Verible format check | clean, 343 s | `make lint` |
| Elaboration of the five builds, and the x constant check of the pnr build with and without the macros | no latch, combinational loop, undriven or multiply driven net, and no x constant reaching a cell, 193 s | `make elab` |
| Formal proofs: test bus leaf ownership and order (k-induction, depth 10), register file arbiter and register wait (k-induction, depth 8), TAP crossing with the refusal after a `clk` reset (PDR, unbounded, and cover), fail log count (k-induction, depth 4) | 5 of 5 pass, 61 s | `make formal` |
| Unit benches, top-level tests, random seeds, stress tests and model tests | 268 pass, no known failure, 1,065 s | `make test` |
| Line and branch coverage from the regression's own models | 98.9% of lines, 97.9% of branch arms merged per source line in the CI run; 99.4% and 98.5% from the same run data after the distribution's elaboration-time width function was excluded (below); 80.4% of branch arms summed per module version and model (`build/coverage/versions.txt`); every cover point bin hit | `make coverage` |
| Mutants, the whole table | 66 rows: 56 killed, 9 proved equivalent by eqy, 1 waived, none open, 818 s | `make mutants` |
| CI wall time, all six targets in parallel | 1,126 s (CPU time 6,520 s), 275 passed | `bash .ci/run` |

The CI run's coverage counted the lines of `widest_image` in the chain
streamer of the distribution, a function that only sets a localparam and so
never runs in simulation. Its exclusion, with that reason, was added to
`dv/coverage/exclusions.txt` after the run, and `make coverage` on the run's
data then gave the second figures above. The two-CPU time of the previous
release (4,659 s, `taskset -c 0,1`) was not measured again.

The mutant table (deliberate test bugs, `dv/mutants/results.rst`) has 66
rows, each run by `make mutants` from one mutated copy in which every row sits
behind a runtime selector, so that each test model is built once. In the CI
run above it killed 56 rows, proved 9 equivalent with eqy and left M35 as the
only waived row, with no row open or without a verdict. Rows M64 to M71 were
drawn on the lines that this release's area work changed in the sequencer's
step tables, the collar and the distribution.

`make -j4 soak` ran the random regression on seeds 101 to 132 on this
release's RTL, four seeds at a time: all 32 passed, 29 to 105 s each, in
about 7 minutes with the model build.

## Synthesis

`make synth` synthesizes a build with the OpenROAD flow for ASAP7, with the
fuse controller, the fail log and the TAP enabled and the arrays of 2,048 bits
or more in register file macros. Each unit stays a module of its own through
mapping, and the per-unit figures come from the same netlist. The netlist is
timed before placement at the slow corner against the 2.083 ns `clk` period.
Only data pins are timed at this stage, because the reset nets are buffered
at placement. The pnr build gave the figures below in `make synth-pnr` (the
pnr half of `make synth`) on the RTL of this release, on a machine shared
with other builds and layout runs.

| Figure | pnr build (16 collars, 2 slots) |
|---|---|
| Cells | 166,951 |
| Flops | 21,149 |
| Macros | 8 (two tag histories, three fail log tiles, three repair register file tiles) |
| Collar modules | 15, one for each of the 15 memory geometries of the 16 collars |
| Area | 23,986 um2 |
| Worst setup slack | +480 ps, no failing endpoint |
| Worst paths | the APB address register to the microcode operation flags of slot 0, 35 cells deep |
| Run time, peak memory | 586 s in all (netlist 534 s at 0.69 GB, timing 34 s at 1.01 GB, units 18 s at 1.49 GB) |

The sequencer's walker tables, the collar and the distribution were audited
against the flow's per-unit report and cut where neither function nor timing
needed the logic (`doc/physical.rst`, sections 4.1 to 4.3). The step tables
of the sequencer looked up the loop target, successor, class and loop count
of every branch destination through 32 full 16-way multiplexers, and now take
them from a scan chain over the element positions. The collar carried the
whole test word, the row spare and the spare IO lanes through its command and
port registers, and now carries the two polarities of the even and odd IOs
and forms the word and the spare lanes after the port register. The
distribution kept a stored CRC beside the image CRC and buffered whole file
words, and now keeps the image CRC and only the spare and address bits that
each chain streams. The repair register file words moved to macros in the
previous release. The cells, flops and area of each unit before (the
previous release's RTL) and after (this release's RTL) are given below, both
from `make synth-pnr`.

| Unit | Cells before | Cells after | Flops before | Flops after | Area before (um2) | Area after (um2) | Worst register path slack after |
|---|---|---|---|---|---|---|---|
| collars | 21,695 | 20,909 | 2,664 | 2,201 | 2,820 | 2,625 | +1,444 ps |
| test bus | 5,710 | 5,467 | 3,080 | 2,900 | 1,399 | 1,324 | +1,579 ps |
| scheduler | 6,675 | 6,539 | 958 | 958 | 866 | 852 | +914 ps |
| sequencer, generators | 38,108 | 25,931 | 2,740 | 2,718 | 4,696 | 3,631 | +887 ps |
| RA1 slice 0 | 29,100 | 28,770 | 2,888 | 2,888 | 3,800 | 3,769 | +829 ps |
| RA1 slice 1 | 29,221 | 29,221 | 2,888 | 2,888 | 3,802 | 3,802 | +819 ps |
| RA2 | 29,775 | 29,775 | 3,251 | 3,251 | 4,122 | 4,122 | +1,087 ps |
| repair register file | 1,627 | 1,624 | 255 | 255 | 467 | 470 | +992 ps |
| distribution | 11,460 | 7,111 | 2,212 | 1,316 | 1,626 | 1,007 | +974 ps |
| access | 4,531 | 4,531 | 571 | 571 | 583 | 583 | +480 ps |
| fuse | 6,122 | 6,122 | 1,153 | 1,153 | 882 | 882 | +1,086 ps |
| fail log | 500 | 500 | 50 | 50 | 886 | 886 | +1,405 ps |
| top level | 451 | 451 | 0 | 0 | 33 | 33 | |
| sum | 184,975 | 166,951 | 22,710 | 21,149 | 25,980 | 23,986 | |

The RTL of the test bus, the scheduler and RA1 slice 0 is the same in both
runs, and their figures moved with synthesis alone. The cause of the test
bus's 180 fewer flops was not traced. The netlist step took 534 s in this
run and 4,040 s in the previous one, which shared the machine with more
jobs. The cause of that difference was not traced either.

The test bus fail return was then sized to the memory widths of its collars
(`doc/physical.rst`, section 4.4). `make synth-pnr` on that RTL gave 165,547
cells, 20,925 flops, 23,762 um2 and +516 ps of worst setup slack, with the
test bus at 5,417 cells, 2,858 flops and 1,306.9 um2 and each RA1 slice at
2,801 flops. The tables above are from the RTL before that change.

### Full build

`make synth-full` (the full half of `make synth`) synthesized the full build
(256 collars, 8 slots) whole on the RTL at the start of this release's area
work, that is before the sequencer, collar and distribution cuts above. Its
netlist step took 5,436 s at 4.34 GB peak. Its timing step, a static timing
run over the whole netlist, had not finished after more than two hours when
this release closed, so the full build has no whole-build slack figure. The
unit step, run by hand on the same netlist with the recipe's command, took
109 s at 8.57 GB and gave the figures below.

| Figure | full build (256 collars, 8 slots) |
|---|---|
| Cells | 1,612,559 |
| Flops | 241,002 |
| Macros | 15 |
| Area | 230,145 um2 |

| Unit | Cells | Flops | Area (um2) |
|---|---|---|---|
| collars | 752,136 | 59,859 | 90,185 |
| test bus | 328,119 | 133,604 | 71,397 |
| scheduler | 72,371 | 6,163 | 8,578 |
| sequencer, generators | 71,083 | 6,848 | 10,292 |
| RA1 slices 0 to 7, each | 31,764 to 32,951 | 3,149 | 4,147 to 4,209 |
| RA2 | 35,467 | 3,388 | 4,790 |
| repair register file | 8,747 | 1,703 | 2,705 |
| distribution | 11,455 | 2,218 | 1,630 |
| access | 6,958 | 819 | 896 |
| fuse | 6,009 | 1,155 | 875 |
| fail log | 514 | 53 | 888 |
| top level | 60,674 | 0 | 4,423 |

The units whose logic grows with the collar and slot counts were also
synthesized and timed one at a time by
`make synth-unit SYNTH_UNIT=<unit> SYNTH_BUILD=full`. The target takes the
unit's layout wrapper and the configuration of `make pnr` (`syn/pnr/`), with
the file list of the chosen build in place of the pnr list, and times the
netlist with `syn/timing.tcl` as above. Every wrapper port carries the 625 ps
port delay of the SDC, so a path from an input port to an output port has
833 ps. The sequencer and distribution rows come from this release's RTL,
the others from the previous release's RTL, which is the same for those
units.

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack | Worst register path slack | Run time, synthesis and timing |
|---|---|---|---|---|---|---|---|
| scheduler | 77,401 | 7,021 | 0 | 9,222 | +363 ps | +786 ps | 1,097 s, 90 s |
| test bus | 462,130 | 140,272 | 0 | 88,997 | +1,127 ps | +1,419 ps | 1,693 s, 4,951 s |
| sequencer, generators | 59,944 | 7,002 | 8 | 9,377 | +459 ps | +993 ps | 138 s, 18 s |
| repair register file | 9,269 | 1,705 | 4 | 2,754 | +568 ps | +1,558 ps | 64 s, 19 s |
| distribution | 8,249 | 1,490 | 0 | 1,155 | +1,057 ps | +1,450 ps | not kept |
| fuse | 6,123 | 1,155 | 0 | 883 | +874 ps | +1,397 ps | 81 s, 17 s |

After the test bus fail return was sized to the memory widths, the same
target gave the test bus 318,172 cells, 130,952 flops and 69,453 um2 in
2,206 s of synthesis. Its timing step was stopped before it finished, so
the slack figures of the test bus row are from the RTL before that change.

No endpoint of these six units fails at 2.083 ns. The worst path of the
sequencer is the microcode store readback from `uc_elem` to `uc_rdata`, 9
cells deep. The budget stage of the first-batch pick, which adds the weights
of up to eight candidates and compares each running sum with BUDGET in one
cycle, is the worst register path of the scheduler and keeps 786 ps of slack,
so it stays a single stage. Most of the test bus flops hold the fail words
that return on the eight slot lanes through the branch, merge and hop stages
of the 16 leaves. The timing step of the test bus took 82 minutes, most of it
in the arrival search from the wrapper's 41,186 input ports.

The collars, the RA1 slices, RA2, the fail log, the access unit and the
top-level glue of the full build have no timing figure, because the
whole-build timing step did not finish.

## Place and Route

`make pnr` lays out the pnr build unit by unit from one flow configuration
(`syn/pnr/config.mk`, which includes `syn/config.mk`) and the SDC of
`make synth` (`syn/hmb_top.sdc`), because the build is about 167,000 cells,
far past the 40,000 cells that a flat layout on a 24 GB machine allows. The
units are one RA1 slice each, RA2, the test bus, the scheduler, each of the
16 collars, the fail log, the sequencer with its generators, the repair register
file, the distribution, the fuse controller and the access unit, each under a
plain-port wrapper in `syn/pnr/` (`doc/physical.rst`). `syn/pnr_report.py`
gives each unit's figures and the wall time, cores and peak memory of every
flow step. The access unit runs at 20% utilization and RA2 at 30%, because
the access unit's ports did not fit the edge of a smaller die and RA2 ended
global routing with congestion at 40%. The collars are laid out one at a time,
because all 16 under one wrapper needed a die at 10% utilization for their
6,735 ports, and its routing did not fit the machine's memory.

Once the clock tree exists, a unit's input delays are taken from the
earliest clock arrival at its registers (`doc/physical.rst`, section 3.3),
because in the chip every unit input is launched by a register on the same
clock tree. Every unit below ran with that reference. The test bus ran in
the previous release, on RTL before its fail return was sized to the memory
widths, and has not been laid out again. The other
units ran on this release's RTL, the sequencer, the distribution and the
collars after their area cuts.

| Unit | Nets routed, unrouted | DRC | Setup WNS, TNS (slow) | Hold WNS, TNS (fast) | Utilization | Instances | Run time, peak memory |
|---|---|---|---|---|---|---|---|
| repair register file | 3,835, 0 | 0 | +324.4 ps, 0 | +11.0 ps, 0 | 45.6% | 3,020 | 0:40:05, 1.8 GB |
| fail log | 1,833, 0 | 0 | +982.1 ps, 0 | +11.6 ps, 0 | 43.3% | 1,451 | 0:19:55, 1.7 GB |
| fuse | 6,223, 0 | 0 | +618.7 ps, 0 | +30.6 ps, 0 | 42.0% | 6,170 | 0:30:26, 3.2 GB |
| scheduler | 8,020, 0 | 0 | +261.4 ps, 0 | +30.8 ps, 0 | 41.4% | 7,860 | 0:20:21, 2.9 GB |
| access | 5,500, 0 | 0 | +389.8 ps, 0 | +30.6 ps, 0 | 22.3% | 4,959 | 0:17:40, 2.8 GB |
| test bus (previous release's run) | 19,623, 0 | 0 | +775 ps, 0 | +18.6 ps, 0 | 45.1% | 17,849 | 1:54:34, 8.2 GB |
| distribution | 6,832, 0 | 0 | +805.6 ps, 0 | +46.8 ps, 0 | 40.7% | 6,907 | 0:18:02, 2.9 GB |
| sequencer, generators | 26,041, 0 | 0 | -58.4 ps, -385.6 ps | -9.6 ps, -59.1 ps | 40.9% | 25,902 | 1:14:03, 8.9 GB |
| collar 0 | 1,042, 0 | 0 | +415.7 ps, 0 | +33.2 ps, 0 | 41.2% | 991 | 0:05:40, 0.9 GB |
| collar 1 | 1,317, 0 | 0 | +324.8 ps, 0 | +34.0 ps, 0 | 43.3% | 1,257 | 0:08:47, 1.1 GB |
| collar 2 | 1,874, 0 | 0 | +336.5 ps, 0 | +34.1 ps, 0 | 43.6% | 1,766 | 0:10:45, 1.2 GB |
| collar 3 | 1,819, 0 | 0 | +318.5 ps, 0 | +36.7 ps, 0 | 43.6% | 1,711 | 0:11:37, 1.2 GB |
| collar 4 | 1,031, 0 | 0 | +415.6 ps, 0 | +36.1 ps, 0 | 43.0% | 957 | 0:05:40, 0.9 GB |
| collar 5 | 1,854, 0 | 0 | +350.8 ps, 0 | +31.8 ps, 0 | 43.3% | 1,746 | 0:10:04, 1.1 GB |
| collar 6 | 1,272, 0 | 0 | +367.5 ps, 0 | +32.9 ps, 0 | 43.1% | 1,225 | 0:05:14, 1.1 GB |
| collar 7 | 1,883, 0 | 0 | +341.3 ps, 0 | +43.8 ps, 0 | 43.5% | 1,775 | 0:08:05, 1.3 GB |
| collar 8 | 1,829, 0 | 0 | +267.9 ps, 0 | +33.7 ps, 0 | 43.3% | 1,721 | 0:08:16, 1.2 GB |
| collar 9 | 1,068, 0 | 0 | +371.9 ps, 0 | +34.1 ps, 0 | 43.0% | 1,032 | 0:04:44, 2.2 GB |
| collar 10 | 1,601, 0 | 0 | +318.0 ps, 0 | +34.0 ps, 0 | 43.4% | 1,517 | 0:05:48, 1.1 GB |
| collar 11 | 1,823, 0 | 0 | +282.1 ps, 0 | +34.6 ps, 0 | 43.3% | 1,714 | 0:07:03, 1.2 GB |
| collar 12 | 1,334, 0 | 0 | +334.0 ps, 0 | +33.1 ps, 0 | 42.4% | 1,274 | 0:04:42, 1.1 GB |
| collar 13 | 1,850, 0 | 0 | +302.8 ps, 0 | +34.4 ps, 0 | 43.7% | 1,742 | 0:14:36, 1.2 GB |
| collar 14 | 1,014, 0 | 0 | +387.6 ps, 0 | +34.1 ps, 0 | 43.2% | 978 | 0:09:37, 0.9 GB |
| collar 15 | 1,882, 0 | 0 | +312.0 ps, 0 | +34.2 ps, 0 | 43.5% | 1,774 | 0:06:38, 1.2 GB |

The sequencer with its generators reached the end of the flow with every
net routed and no DRC violation, but missed both checks. Its worst setup
path (-58.4 ps) is the microcode store readback from the `uc_elem` input to
the `uc_rdata` output, a path that crosses the unit from port to port. With
the input delay taken from the clock tree it has 2.083 ns less both port
delays and the 226 ps clock latency of its launching register, about 607 ps,
and a 244 ps buffer on the `uc_elem` fan-out takes most of it. Its worst hold
path (-9.6 ps) is the write address of a tag history macro, whose clock pin
sits behind five delay buffers of the clock tree. RA1 slice 0, RA1 slice 1
and RA2 have not been taken to the end (see the known issues).

## Gate-Level Test

`make gls` runs the netlist of `make synth-pnr` above in Icarus with the
ASAP7 cell models and the project's macro and eFuse models, every flop
starting at X. On this release's netlist it passed in 72 s: power-on ended
268 cycles after reset, and the test ran 1,676 cycles (reset, fuse sense and
load, a March C with a stuck-at fault and a repair on two collars of
different distances and read latencies, with the RTL test's checks), with
every checked output known in 1,664 of them. `make gls-generic` passed the
same test on a flat netlist of Yosys gates in the previous release and was
not run again. The X trace of `make gls-xcheck`, which plants an X on `pready`
and follows it back to its flops, stops at a submodule pin of the
hierarchical netlist and does not run on it.

## Known Issues

Each line gives an open item and its reason. A failing test case would be
listed in `dv/tests/known_issues.py`, run in every `make test` and reported
there as an expected failure. No case is listed in this release.

- The full build's whole-build timing step (`make synth-full`) had not finished after more than two hours when this release closed, on a netlist of 1.6 million cells, so the full build has no whole-build slack figure. `make synth-unit` gives positive slack for the scheduler, the test bus, the sequencer with its generators, the repair register file, the distribution and the fuse controller of the full build. The collars, the RA1 slices, RA2, the fail log, the access unit and the top-level glue of the full build have not been timed. The full build was synthesized on the RTL before this release's area cuts.
- `make pnr` has not taken every unit through without a miss, after two attempts at each of the units below.
  - The sequencer with its generators (second attempt, the first stopped in global placement) is routed with no DRC violation but misses setup by 58.4 ps (TNS -385.6 ps) on the port-to-port microcode store readback from `uc_elem` to `uc_rdata`, and hold by 9.6 ps (TNS -59.1 ps) on the write address of a tag history macro.
  - RA1 slice 1 had no setup or hold violation after global routing in both attempts. Its router was killed when the machine ran out of memory, at 11.5 GB in the first attempt and at 9.3 GB in the second, 70% through the first pass with 7,670 violations open.
  - RA1 slice 0 (second attempt, on the previous release's RTL) reached detailed routing with no violation after global routing and was stopped there.
  - RA2 ended global routing with congestion at 40% utilization. At 30% it was clean after global routing and was stopped in detailed routing at 12.8 GB, 30% through the first pass with 4,290 violations open.
- RA1 and RA2 were not audited for area. At about 29,000 to 30,000 cells each in the pnr build they are the largest units after the collars and the sequencer, and they are the units whose routing did not fit the machine.
- `make elab-x` (the x constant check on every build) passed on the pnr build and the test build with and without the macros and on the load build without them. The load build with the macros, the sweep build and the full build have not completed it. `make elab` runs the check on the pnr build only, because it took 54 minutes on the test build.
- Mutant M35 (the fail log's run flag set instead of cleared when the END of a diagnosed memory returns) survives and is waived, the only waiver of the table. A log that loses the fails of a memory started in slot 0 in the cycle its predecessor's END is accepted is the one stimulus that tells the mutant apart, and the unmutated RTL fails it too. The scheduler never issues that start, which the fail log's checker now asserts (`a_start_apart_from_end`) and the fail log proof assumes.
- When `rst_n` falls less than two `tck` cycles before the TAP sees an acknowledge, and that acknowledge arrives on the edge into Update-DR of a START scan, the new access can take the stale refusal. It then returns ERROR without being performed (interface specification 16.2). The formal harness of the crossing does not model a `clk` reset in mid-traffic.
- The sweep build's model is too slow for the regression, so `make test-load` stays outside CI. It ran on this release's RTL with two jobs on a shared machine: 5 passed in 648 s, model build included.
- The random regression does not draw the 16K-word collar, caps plans at 9,000 operations and DIAG at four memories, uses at most 7 of the 16 microcode elements, never sends DIAG, RESUME, register reads, RRF writes or microcode loads over the TAP, never accesses over APB and the TAP at once, and has no `trst_n` or `clk` reset during a pending transfer, no stuck fuse bits and no functional-port traffic while a command runs.
- After an ABORT that drops spares, the random regression compares only the first march when the spare order differs (verification plan, section 4.8).
- The top-level tests cannot see which slot a memory runs in, so "lowest free slot" is checked only at the scheduler's own assertions.
- Update-IR and Update-DR take effect on the rising `tck` edge that leaves the state, half a cycle after IEEE 1149.1's falling edge. The difference is not visible at the pins.
- The pauses that `test_pause` runs to their end use bits 13 and 16 of the pause count, up to 0x12003 cycles. A pause with one of bits 14, 15 or 17 to 31 set is only watched for 8,392 cycles without an OP and then ended by ABORT, because its whole length would take too long to simulate.
- Verilator reports an elaboration `$error` as a warning in the bench builds, which compile with `-Wno-fatal`, so an elaboration guard of the RTL stops only `make lint` and synthesis. `test_rdist_wide_field` checks the distribution's guard through a lint run.
- No mutant rows have been drawn on the previous release's changes to `hmb_agen.sv` and `hmb_sched_pick.sv`.
- Every constant output bit of a collar (fail bits, and data and mask bits above the memory's width) gets a buffer of its own in synthesis, because the flow maps constants with `hilomap -singleton` before `insbuf`. That is 4% to 9% of a collar's area. Changing it has not been tried.
