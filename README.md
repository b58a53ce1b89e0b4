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
| test | 16 | 8 | lint, tests |
| pnr | 16 | 2 | synthesis, unit-by-unit layout, gate-level test |
| load | 256 | 8 | power-on load measurement, collars 0 to 20 with one distance and read latency pair each, fuse records of collars above 0x80 |
| sweep | 256 | 8 | the load build's collars, pairs and chains with 16-word memories (collar 0x93 keeps 2,048 rows), for `make test-load` |
| full | 256 | 8 | full-size synthesis |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and
Python 3.11. The Python packages are pinned in `dv/requirements.txt`.

| Command | Action |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, the checkers, Verible format check |
| `make elab` | Yosys elaboration of every build, fails on any latch, loop, undriven or multiply driven net, and on any x constant that reaches a cell in the pnr build |
| `make elab-x` | the x constant check on every build, with and without the macros, outside CI |
| `make test` | every unit bench and top-level test (`python -m pytest dv`) |
| `make nrr` | the 20,000-map normalized repair rate run |
| `make soak` | the random regression on `SOAK_SEEDS` further seeds (32 by default), outside CI |
| `make test-random`, `make test-stress` | the random regression's CI seeds, the full-rate fail stress tests |
| `make test-load` | the distance and read latency pair tests and the fuse cut tests on the sweep build, outside CI |
| `make mutants` | the whole mutant table (deliberate test bugs), each mutant against its test |
| `make mutants-ci` | the mutants with a kill on record |
| `make mutants-proofs` | the eqy equivalence proofs of the surviving mutants |
| `make formal` | SymbiYosys proofs at small sizes (`dv/formal/`) |
| `make coverage` | merge and report of the line, branch and cover point data that `make test` writes (run `make test` first) |
| `make synth` | OpenROAD flow synthesis of the pnr and full builds, one module per unit, with pre-placement timing at the slow corner |
| `make pnr` | unit-by-unit layout of the pnr build (`make pnr PNR_UNIT=<unit>` for one unit), reported by `syn/pnr_report.py` |
| `make gls` | the synthesized pnr netlist in Icarus from X, with the X check of the control outputs and one top-level test (`make gls-rtl` runs the same test on the RTL) |
| `bash .ci/run` | the CI flow: lint, elab, formal, test, coverage and `mutants-ci` from a clean clone |

## Measured Results

The figures below were measured by the make target named in each row, on
the test build unless stated otherwise. The `make test` figures come from
the clean-clone `.ci/run` of the verification results below, with the RTL of
this release. The `make test-load` figures come from its one run, on this
release's fuse and testbench changes before the first-batch pick and the
collar geometry parameter were merged.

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
on an 8-core machine, which also ran two layout runs at the lowest priority.

| Check | Result | Make target |
|---|---|---|
| Lint: Verilator `-Wall` and slang on the five builds and the checkers, Verible format check | clean, 639 s | `make lint` |
| Elaboration of the five builds, and the x constant check of the pnr build with and without the macros | no latch, combinational loop, undriven or multiply driven net, and no x constant reaching a cell, 482 s | `make elab` |
| Formal proofs: test bus leaf ownership and order (k-induction, depth 10), register file arbiter and register wait (k-induction, depth 8), TAP crossing with the refusal after a `clk` reset (PDR, unbounded, and cover), fail log count (k-induction, depth 4) | 5 of 5 pass, 137 s | `make formal` |
| Unit benches, top-level tests, random seeds, stress tests and model tests | 245 pass, no known failure, 2,446 s | `make test` |
| Line and branch coverage from the regression's own models | 99.4% of lines, 98.5% of branch arms merged per source line; 80.4% of branch arms summed per module version and model (`build/coverage/versions.txt`); every cover point bin hit | `make coverage` |
| Mutants with a kill on record | 29 of 29 killed, 1,980 s | `make mutants-ci` |
| CI wall time, all six targets in parallel | 2,581 s (CPU time 15,177 s) | `bash .ci/run` |

The whole mutant table (deliberate test bugs, `dv/mutants/results.rst`) has
45 rows: 29 killed on this release's RTL, 7 proved equivalent by eqy (`make mutants-proofs`, outside CI), 2 waived with
a reason, 1 surviving and 6 not yet run.

## Synthesis

`make synth` synthesizes a build with the OpenROAD flow for ASAP7, with the
fuse controller, the fail log and the TAP enabled and the arrays of 2,048 bits
or more in register file macros. Each unit stays a module of its own through
mapping, and the per-unit figures come from the same netlist. The netlist is
timed before placement at the slow corner against the 2.083 ns `clk` period.
Only data pins are timed at this stage, because the reset nets are buffered
at placement. The pnr build gave the figures below in `make synth-pnr` (the
pnr half of `make synth`), on a machine shared with other builds. That run
used the RTL with the x sources removed, but before the collar geometry
parameter, the first-batch pick, the spare count table, the TAP refusal and
the 11-bit fuse record counts.

| Figure | pnr build (16 collars, 2 slots) |
|---|---|
| Cells | 184,071 |
| Flops | 22,487 |
| Macros | 8 (two tag histories, three fail log tiles, three repair register file tiles) |
| Area | 25,805 um2 |
| Worst setup slack | -467 ps, 3 failing endpoints (TNS -1,162 ps) |
| Worst paths | `out_valid_q` of the slot 0 address generator to a fail log macro data pin and to two RA1 slice 0 flops, 2 or 3 cells deep |
| Run time, peak memory | 5,109 s in all (netlist 4,751 s at 0.73 GB, timing 247 s at 1.07 GB, units 109 s at 1.64 GB) |

The cells and flops of each unit in that run are given below.

| Unit | Cells | Flops | Area (um2) | Worst register path slack |
|---|---|---|---|---|
| collars | 21,774 | 2,679 | 2,823 | +1,375 ps |
| test bus | 5,694 | 3,091 | 1,399 | +1,580 ps |
| scheduler | 5,407 | 789 | 706 | +938 ps |
| sequencer, generators | 37,946 | 2,740 | 4,688 | -467 ps |
| RA1 slice 0 | 29,324 | 2,898 | 3,811 | +853 ps |
| RA1 slice 1 | 29,294 | 2,898 | 3,802 | +833 ps |
| RA2 | 30,369 | 3,251 | 4,163 | +1,092 ps |
| repair register file | 1,435 | 159 | 420 | +1,029 ps |
| distribution | 11,536 | 2,212 | 1,634 | +1,018 ps |
| access | 4,264 | 571 | 562 | +577 ps |
| fuse | 6,081 | 1,149 | 880 | +1,011 ps |
| fail log | 497 | 50 | 885 | +1,410 ps |

The full build (256 collars, 8 slots) has no figures, see the known issues.

## Place and Route

`make pnr` lays out the pnr build unit by unit from one flow configuration
(`syn/pnr/config.mk`, which includes `syn/config.mk`) and the SDC of
`make synth` (`syn/hmb_top.sdc`), because the build is about 180,000 cells,
far past the 40,000 cells that a flat layout on a 24 GB machine allows. The
units are one RA1 slice each, RA2, the test bus, the scheduler, the 16
collars, the fail log, the sequencer with its generators, the repair register
file, the distribution, the fuse controller and the access unit, each under a
plain-port wrapper in `syn/pnr/` (`doc/physical.rst`). `syn/pnr_report.py`
gives each unit's figures and the wall time, cores and peak memory of every
flow step. The unit runs skip the flow's metric reports, which had taken most
of the placement time of the larger units. The fail log, the repair
register file and the access unit have been taken to the end in this
release, on the RTL before this release's changes (the repair register file
before its spare count table, the access unit before the TAP refusal), with
the figures below. The access unit runs at 20% utilization, because its
ports did not fit the edge of a smaller die. The run times of the repair
register file and the access unit add a first detailed routing that was
stopped to its rerun. The test bus was laid out on this release's RTL with
the input clock reference of `doc/physical.rst` (section 3.3).

| Unit | Nets routed, unrouted | DRC | Setup WNS, TNS (slow) | Hold WNS, TNS (fast) | Utilization | Instances | Run time, peak memory |
|---|---|---|---|---|---|---|---|
| fail log | 2,869, 0 | 0 | +964 ps, 0 | +3.1 ps, 0 | 46.6% | 2,487 | 0:37:30, 2.1 GB |
| repair register file | 4,204, 0 | 0 | +275 ps, 0 | +5.6 ps, 0 | 51.1% | 3,389 | 1:21:14, 3.1 GB |
| access | 5,942, 0 | 0 | +221 ps, 0 | +20.3 ps, 0 | 22.7% | 5,399 | 1:27:02, 3.1 GB |
| test bus | 19,623, 0 | 0 | +775 ps, 0 | +18.6 ps, 0 | 45.1% | 17,849 | 1:54:34, 8.2 GB |

## Known Issues

Each line gives an open item and its reason. A failing test case would be
listed in `dv/tests/known_issues.py`, run in every `make test` and reported
there as an expected failure. No case is listed in this release.

- The full build has no synthesis figures. `make synth-full` read the design in 19:47 at 4.23 GB, before the collar geometry parameter, so its 256 collars stayed 256 modules. It was stopped after about 25 minutes of mapping, when the machine's free memory fell below what a layout run beside it needed. The full build therefore has no cell count, unit table, test bus flop count or timing, and its expected risks (the first-batch pick and ENABLE handling over 256 memories, the spare count table, the test bus root merge, the repair register file and distribution over 256 words, the fuse merge) are untimed.
- The first-batch pick and the spare count table have not been synthesized in any build. The budget stage of the pick adds the weights of up to eight candidates and compares each running sum with BUDGET in one cycle, which may not fit 2.083 ns and may need a stage of its own.
- No synthesis has been run with the collar geometry parameter. A Yosys run of the flow's collar merge on the elaborated design, outside the make targets, gave 15 collar modules for the 15 geometries of the pnr build and 22 for the 22 of the full build.
- The pnr build misses 2.083 ns before placement by 467 ps on 3 endpoints (TNS -1,162 ps) in `make synth-pnr`. The paths start at `out_valid_q` of the slot 0 address generator and end at a fail log macro data pin and at two RA1 slice 0 flops, 2 or 3 cells deep, so the unbuffered fan-out of that flop is the likely cause. It has not been fixed.
- The area audit of the sequencer with its generators, the distribution and the collars has not been done beyond the macro mapping.
- `make pnr` has taken only the fail log, the repair register file, the access unit and the test bus to the end. The first three ran on the RTL before this release's changes and with their inputs launched at the ideal clock edge, and have not been laid out again with the input clock reference. RA1 slice 0 (second run) reached detailed routing with no setup or hold violation after global routing and was stopped there. RA2, the scheduler, the collars, RA1 slice 1, the sequencer, the distribution and the fuse controller have not been run in this release.
- `make gls` does not pass. On the netlist of `make synth-pnr` above, power-on ends after 268 cycles as in the RTL, and the TEST and REPAIR phases pass their checks, but the CNT_REPAIR read in cycle 1,475 returns X in bit 10. The memory index of the scheduler's abort walker, which had no reset and is in that counter's fan-in, is now reset, but the netlist has not been synthesized again, and other flops without reset (the scheduler's queue and in-flight entries) are in the same fan-in. The X trace of `dv/gls/netlist.py` stops at the output pin of a submodule in the hierarchical netlist. `make gls-rtl` passes.
- `make elab-x` (the x constant check on every build) passed on the pnr build and the test build with and without the macros and on the load build without them. The load build with the macros, the sweep build and the full build have not completed it. `make elab` runs the check on the pnr build only, because it took 54 minutes on the test build.
- The mutant table has no rows for this release's RTL (the first-batch pick, the spare count table, the collar ID input, the TAP refusal, the 11-bit record counts and the x source fixes). Mutants M41 to M46 (fuse record check, RRF_CMD refusal and TAP acknowledge) have not been run. M48 (RAM wrapper tile address) survives, because no test runs a 256-collar build with the macro models. M04 and M35 are waived with their reasons in `dv/mutants/results.rst`.
- The clean-clone `.ci/run` took 2,581 s on 8 CPUs (test 2,446 s, mutants-ci 1,980 s, in parallel), over the 30-minute aim, with two low-priority layout runs beside it. No run restricted to two CPUs has been made, so the 90-minute aim on two CPUs is not shown met.
- When `rst_n` falls less than two `tck` cycles before the TAP sees an acknowledge, and that acknowledge arrives on the edge into Update-DR of a START scan, the new access can take the stale refusal. It then returns ERROR without being performed (interface specification 16.2). The formal harness of the crossing does not model a `clk` reset in mid-traffic.
- The sweep build's model simulates at about 90 to 150 cycles a second, so `make test-load` stays outside the regression. It ran once on this release's fuse and test changes, before the first-batch pick and the collar geometry parameter were merged: 5 passed in 1,519 s, after a model build of 1,821 s.
- `make soak` has not been run in this release.
- After an ABORT that drops spares, the random regression compares only the first march when the spare order differs (verification plan, section 4.8).
- The top-level tests cannot see which slot a memory runs in, so "lowest free slot" is checked only at the scheduler's own assertions.
- Update-IR and Update-DR take effect on the rising `tck` edge that leaves the state, half a cycle after IEEE 1149.1's falling edge. The difference is not visible at the pins.
