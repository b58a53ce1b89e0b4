==============================
Haast-MBISR Verification Plan
==============================

1. Testbench
============

The top-level testbench runs ``hmb_top`` under Verilator with cocotb. The SV
top ``hmb_tb_top`` instantiates ``hmb_top`` and one behavioural SRAM model per
collar, and brings every port of ``hmb_top`` out to cocotb. The Python side
drives APB through a cocotbext-apb master, watches the SRAM ports of all
collars in every cycle and compares what it sees with the reference model
``hmb_model``. Expected values come from that model (march expansion, faulty
memory and exhaustive repair analysis), never from the design.

Every build is compiled with assertions on (``--assert``) and with the
assertion checkers of ``rtl/hmb_sva.f``. Simulation starts from a random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) on a fixed
seed. Each cocotb test carries a simulation-time limit, which acts as a cycle
watchdog.

The builds used are listed below.

.. list-table:: Simulated builds
   :header-rows: 1

   * - Build
     - File list
     - SRAM models
     - Tests
   * - test
     - ``rtl/hmb_test.f``
     - 16, one per collar
     - ``dv/tests/test_top.py``
   * - load
     - ``rtl/hmb_load.f``
     - none (read data tied to zero)
     - ``dv/tests/test_power_on.py``

``make test`` runs them through pytest. The test build is compiled once and
its tests run in parallel simulator processes. ``HMB_SEED`` selects another
seed.

2. SRAM Model
=============

2.1 Port
--------

``hmb_sram_model`` takes its geometry from the collar's descriptor (rows,
column-mux factor, width, read latency, spare rows and spare IOs). Its
storage has no reset and no initial value. A read sampled on the edge that
ends cycle ``n`` drives its data during cycle ``n + read_lat``. Cycles without
read data carry a pseudo-random word, so a sample taken one cycle early or
late miscompares. A spare row access uses spare row ``mem_spare_row`` at the
addressed column-mux position. Spare IO ``j`` is bit ``DW + j`` of the port.

The model counts two protocol errors, which every test requires to be zero:

* an access to an address beyond the array or to a spare row that the
  descriptor does not have,
* a write that drives a bit of ``mem_wdata`` or ``mem_wmask`` that is neither
  one of the memory's IOs nor one of its spare IOs.

2.2 Fault table
---------------

Each model holds 16 fault entries, loaded by the tests through the
``fault_*`` ports of the testbench top. A fault names a cell by space (MAIN,
SPARE_ROW, SPARE_IO), index and bit, with the same meaning as in
``hmb_model.memory``. The fault kinds are given in the table below.

.. list-table:: Fault kinds
   :header-rows: 1

   * - Kind
     - Behaviour
   * - SA0, SA1
     - The cell always holds and reads the stuck value.
   * - TF_UP, TF_DOWN
     - A write cannot move the cell from 0 to 1 (TF_UP) or from 1 to 0 (TF_DOWN).
   * - CF_INV
     - A transition of the aggressor cell in the trigger direction inverts the victim.
   * - CF_ID
     - A transition of the aggressor cell in the trigger direction sets the victim to the value.
   * - AF_MAP
     - An access to the main word ``index`` reaches the main word ``target`` instead.

Coupling acts after the aggressor's word has been written, and a stuck-at
victim keeps its value. ``dv/tests/test_sram_model.py`` drives 3,000 random
accesses with every fault kind into a model of its own geometry and compares
each read with ``hmb_model.memory.FaultyMemory``.

3. Scoreboard
=============

The port monitor records, for every collar and every cycle with
``mem_req`` high, the write enable, address, spare row selection, write data
and write mask. A march is checked against ``hmb_model.expand`` as follows:

* the number of OPs equals the plan,
* each OP has the planned kind and logical address, and a write drives the
  expected word on every IO with the full mask,
* with a repair loaded, an OP on a repaired row selects the spare row of the
  highest matching index, and a repaired IO is copied to its spare IO,
* each OP appears on its planned cycle, counted from the first OP.

Memory status, counters and repair register file words are read over APB and
compared with the model: PASS without fails, REPAIRED when the model's
exhaustive search repairs the faulty cells, IRREPARABLE otherwise. A REPAIRED
memory must have every faulty cell of the model covered by its repair
register file word, with exactly the minimum number of spares. After a repair
the functional port is used to write and read every row of the memory, and the
SRAM port must show the spare row and spare IO selection that the word
implies.

4. Tests
========

4.1 Test list
-------------

The top-level tests are listed below in order of priority.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``smoke``
     - Reset from random state with ``pready`` low and every ``func_busy`` high during reset. An APB read with its setup phase in the first cycle after reset. BUSY during power-on, then ``repair_done`` and STATUS.RRF_READY. ID, CONFIG and every reset value. PSLVERR on a read-only register and an unmapped address, byte strobes, enable bits beyond the last collar, reserved bits.
   * - ``end_to_end_repair``
     - TEST on a memory with two stuck-at cells gives FAIL and leaves its repair register file word zero. REPAIR then runs the march, analysis, write-back, chain load and retest. The memory is REPAIRED, the word covers both cells with the minimum number of spares and no fresh flag is left, the first march matches the plan without repair and the retest with it, and functional accesses show the remap.
   * - ``march_c_every_collar``
     - March C on each of the 15 collars below full depth, one at a time. Every OP matches the plan on its planned cycle, and the start overhead of section 6.5 of the interface specification is printed per collar and must be at most 16.
   * - ``march_c_full_depth``
     - The same on the 16K-word collar, the one full-depth memory of the regression.
   * - ``algorithm_table``
     - Every algorithm image of ``dv/tests/cases`` on four small memories at once (read latency 1 to 3, row twist, column-mux 1 to 8), and March C, March SS, March SR+ and March LA with column-fast order, checkerboard and stripe backgrounds.
   * - ``loops_and_pauses``
     - Loops (including a ``loop_to`` above its own element), pauses of 0, 1, 5, 17 and 40 cycles, an eight-operation element and a single-operation element.
   * - ``fail_attribution``
     - Nine fault maps under REPAIR, each checked for status, coverage, minimum spares, retest OPs with the repair and remap in functional mode (section 4.2).
   * - ``slots_and_budget``
     - 15 memories under budgets of 4095, 64 and 35. Port cycles are moved back by ``4 + distance`` to lane cycles. Memories start in collar order, the running weight never exceeds the budget, at most eight run at once and eight do run with the full budget. A memory heavier than the budget is SKIPPED with ERROR.WEIGHT and has no OP.
   * - ``ra2_latency``
     - 15 memories at once, each with a staircase of cells that leaves no single cell and uses every spare. For each memory the cycles from the later of its last failing read and its last OP to the report are printed and must be at most 1,024.
   * - ``ra2_latency_early_and_last``
     - The 1K-word memory with fails only in the first element of a long program, and with its only fails on the last read of March C, measured as above.
   * - ``resets_mid_operation``
     - ``rst_n`` in mid-march and during the chain load of a repair, each followed by an APB access in the first cycle after reset. Afterwards every word of the repair register file reads zero, every collar shows no remap, and a full REPAIR run succeeds.
   * - ``rrf_random_start``
     - Power-on on another seed of random initial state. Every word reads zero and every collar shows no remap on every row.
   * - ``abort_and_commands``
     - DIAG, FUSE_SENSE, FUSE_PROG, RESUME and unknown opcodes while idle set ERROR.CMD, ABORT while idle does nothing. A command and idle-only writes while busy give ERROR.CMD and PSLVERR and leave the march untouched. ABORT in mid-march, after the last OP (analysis) and during the chain load, each followed by status, repair file, ``repair_done``, ``func_busy`` and remap checks, and a final REPAIR run.
   * - ``power_on_load_time``
     - Load build. Cycles from STATUS.RRF_READY rising to ``repair_done``, measured by polling STATUS, must be at most 5,000. A LOAD of one row spare and one column spare per collar is then checked at the SRAM ports of seven collars.

4.2 Fault maps
--------------

The fault maps of ``fail_attribution`` are listed below.

.. list-table:: Fault maps
   :header-rows: 1

   * - Map
     - Collar
     - Case
   * - ``last_read_before_reversal``
     - 0
     - MATS+ with a stuck-at-1 cell on the last address of the ascending element, so the only fail is the last read before the direction reversal.
   * - ``last_read_reversal_march_c``
     - 9
     - The same cell under March C, where it also fails on the first read after the reversal.
   * - ``word_bits_equal_spares``
     - 0
     - One word with four failing bits and four spare IOs.
   * - ``word_bits_equal_spares_2``
     - 2
     - One word with two failing bits and two spare IOs, plus one cell elsewhere.
   * - ``must_row_covers_stored``
     - 1
     - Two cells of a row at one column-mux position, then three more at the other, which makes the row must-repair over cells already stored.
   * - ``bit_line_and_seven_cells``
     - 3
     - One IO failing on five rows plus seven scattered cells on the 144-bit memory, four and four spares.
   * - ``irreparable``
     - 2
     - Five cells on five rows and five IOs with two and two spares.
   * - ``transition_coupling_decoder``
     - 13
     - Transition, inversion and idempotent coupling and decoder faults.
   * - ``faulty_spare_io``
     - 12
     - A row of five failing bits and a cell whose spare IO 0 is stuck, so a retest can fail and start another round.

4.3 Measured figures
--------------------

Each measured target is a test that prints its figure and fails above the
target. The printed lines are listed below.

.. list-table:: Printed figures
   :header-rows: 1

   * - Line
     - Target
   * - ``MARCH_C collar=<c> ... overhead=<n>``
     - At most 16 cycles for every collar.
   * - ``RA2_LATENCY collar=<c> cycles=<n>``
     - At most 1,024 cycles.
   * - ``POWER_ON_LOAD cycles=<n>``
     - At most 5,000 cycles.

5. Invariants
=============

The invariants below are checked in every test where they apply.

* No fail is dropped: ERROR.TAG and CNT_TAGERR stay zero at the end of every
  test.
* No fail is attributed to a wrong address: the memory's status and repair
  agree with the model's fails and exhaustive search.
* No memory is reported REPAIRED with a faulty cell of the model left
  uncovered by its repair register file word.
* The repair loaded into a collar equals its repair register file word, as
  seen at the SRAM port in functional mode.
* TEST never writes the repair register file.
* The SRAM models see no access outside the array and no write on a bit that
  the memory does not have.

6. Cover Points
===============

The cover points are sampled with cocotb-coverage and written to
``build/coverage/top_<test>.xml``. They are listed below.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``top.command.opcode`` by ``top.command.busy``
     - Opcodes 0 to 15, issued idle and busy.
   * - ``top.march.collar``, ``top.march.algorithm``, ``top.march.variant``
     - Every collar, every algorithm image, plain, column-fast checkerboard, row stripe, column stripe, loop and pause.
   * - ``top.memory.status`` by ``top.memory.command``
     - Each memory status after TEST and after REPAIR.
   * - ``top.fault.kind``, ``top.fault.space``
     - Each fault kind and space loaded into an SRAM model.
   * - ``top.repair.rows``, ``top.repair.cols``
     - 0 to 4 spare rows and spare IOs in a repair.
   * - ``top.event.kind``
     - Resets at power-on, mid-march and mid-load, aborts mid-march, mid-analysis and mid-load, command while busy, refused option, weight skip, budget hold and the corner cases of section 4.2.

7. Design Review Cases
======================

The design review cases covered at the top level are listed below.

.. list-table:: Design review coverage
   :header-rows: 1

   * - Case
     - Tests
   * - R-2
     - ``abort_and_commands``
   * - R-3
     - ``rrf_random_start``, ``resets_mid_operation``, ``smoke``
   * - R-4
     - ``ra2_latency``
   * - R-5
     - ``fail_attribution`` (``last_read_before_reversal``, ``last_read_reversal_march_c``), ``ra2_latency_early_and_last``
   * - R-6
     - ``fail_attribution`` (``bit_line_and_seven_cells``)
   * - R-8
     - ``power_on_load_time``
   * - R-11
     - ``ra2_latency_early_and_last``
   * - R-12
     - ``end_to_end_repair``, ``abort_and_commands``

R-1 and R-13 need the fail log and the TAP, which are not in this release. R-7
is covered on the redundancy-analysis bench, and R-9 and R-10 by synthesis
runs.

8. Mutants
==========

The mutants are one-line faults in the RTL. They are drawn by
``dv/mutants/draw.py`` into ``dv/mutants/mutants.csv``, whose rows are
deliberate test bugs. A mutant is applied only to a copy of the repository
and never switched into the product. The verdicts are recorded in
``dv/mutants/results.rst``.

8.1 Table
---------

The draw takes RTL lines with ``shuf`` on a fixed random source from the
units' file lists, half in control logic and half in data logic, and picks
each line's fault from a fixed list of operators (comparison, logical and
bitwise operator swaps, plus and minus, constant bits, dropped negation,
negated condition). A row holds the id, file, line, group, operator, old
text, new text and catching test. The first draw took 30 lines from ten
units. A later draw added three rows each for the fuse controller, the fail
log and the TAP, limited to their files with ``--only``.

Later draws only add rows, and a new row takes the id after the highest in
the table. A row leaves the table only when its line is gone or its mutated
copy does not build. The catching test of a row is the smallest test known to
kill it, on a unit bench where the unit has one, because a unit bench builds
in a fraction of the time of the top level.

8.2 Runs
--------

``make mutants`` runs ``dv/mutants/run.py`` on the whole table, and
``make mutants-ci`` on the rows with a kill on record. The row tests first run
on an unmutated copy of the checkout. A test that fails there kills nothing,
and its rows are not run. Each mutant is then applied to a copy of the
unmutated copy, and its row's test runs there under pytest with a wall-clock
limit (``--timeout``, 1,200 s by default).

The RTL moves under the table as the units change. The line of a row is used
where its number still holds the row's text. Otherwise it is followed from the
commit that holds the row to the present file by a line diff that ignores
spacing, or found by its text where that text occurs once. A line found
neither way is gone.

The verdicts are listed below.

.. list-table:: Mutant verdicts
   :header-rows: 1

   * - Verdict
     - Meaning
   * - killed
     - The test failed on a check, including an assertion checker and the
       cocotb simulation-time limit.
   * - survived
     - The test passed on the mutant.
   * - build error
     - The mutated copy does not build. The row leaves the table.
   * - line gone
     - The row's line is no longer in the RTL. The row leaves the table.
   * - time-out
     - The wall-clock limit was reached. This is not a kill.
   * - test error
     - The test stopped on something other than a failed check, such as an
       import error. This is not a kill.
   * - baseline fails
     - The test fails on the unmutated copy, so the row was not run.

8.3 Builds
----------

A mutant model is built at Verilator ``-O1`` with the C++ compiler at ``-O0``
and without tracing, which keeps the short catching tests fast
(``HMB_VERILATOR_OPT``, ``HMB_COMPILER_OPT``). A mutated copy starts from
copies of the unmutated models (``HMB_MODEL_SEED``). Verilator writes every
C++ file again, and the runner gives each file whose content did not change
its old time, so that make compiles only the files holding the mutated logic
and links again. A fault that changes no variable of the model recompiles one
to ten of the 165 C++ files of the test build. A fault that removes or adds a
variable changes the model header, and then every file is compiled again.

9. Continuous Integration
=========================

``.ci/run`` checks the tools and runs the lint, elab, test and mutants-ci
targets from a clean clone. The four targets run at once and take their slots
from one make job server of ``HMB_JOBS`` slots (the number of CPUs by
default), so that lint and elaboration runs, Verilator builds and simulators
together never exceed it. Lint and elab start first, and test and mutants-ci
start once the Python environment is built.

9.1 Models
----------

``hmb_env.sim_build`` builds each Verilator model once per build folder and
shares it with every test that asks for it. Two requests share a model when
they name the same top, sources, file lists, build options and parameter
values, where a parameter passed at its default value counts as absent. The
models are kept in ``build/sim/models/<top>-<hash>``. The test build with
every option on serves ``test_top.py``, ``test_fuse.py``, ``test_tap.py`` and
``test_diag.py``, the test build with the options off serves their
absent-option cases, and the load build serves the power-on tests.

A model is rebuilt when its build options or the content of a file that
Verilator read have changed, and only the C++ files that the change reached
are compiled again (section 8.3). Regression models are built at Verilator
``-O2`` with the C++ compiler at ``-O1``.

9.2 Test Workers
----------------

``make test`` runs one pytest worker per test file (pytest-xdist with
``--dist loadfile``), so that the builds and simulations of every file start
together and the job server bounds them. A worker that needs a model being
built by another worker waits for it. Without pytest-xdist the files run one
after another.

9.3 Run Time
------------

The last measured CI run, before the changes of this section, took 46
minutes (lint 156 s, test 1,129 s, elab 348 s and four mutants 822 s, one
after another). The CI has not yet been timed on a clean clone with the
targets in parallel and the shared models.
