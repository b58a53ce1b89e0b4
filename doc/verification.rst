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

The testbench top also brings out the repair registers of every collar as
``collar_image``, one 80-bit field per collar. Each field is the collar's
``g_image.image_q`` register, read by hierarchical reference inside
``hmb_top`` and zero-extended, with bit 0 being the bit that leaves the chain
first. A collar without spares holds no image and its field reads zero.

Every build is compiled with assertions on (``--assert``) and with the
assertion checkers of ``rtl/hmb_sva.f``. Simulation starts from a random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) on a fixed
seed. The input ``trst_n`` is driven high for one step before its power-on
assertion, because the simulator triggers an asynchronous reset only on an
edge, and an input that starts low at random would never reset the TAP. Each
cocotb test carries a simulation-time limit, which acts as a cycle watchdog.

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
     - ``test_top.py``, ``test_fuse.py``, ``test_tap.py``, ``test_random.py``,
       ``test_stress.py``, ``test_sequencer.py``, ``test_chain_remap.py``,
       ``test_chain_timing.py``, ``test_pause.py``, ``test_small_memory.py``,
       ``test_status_timing.py``, ``test_commands.py``, ``test_microcode.py``,
       ``test_must_repair.py``, ``test_mutant_kills.py``, ``test_diag.py``,
       ``test_busy_edges.py``, ``test_limits.py``, ``test_spec_probes.py``
   * - test, every option 0
     - ``rtl/hmb_test.f``
     - 16, one per collar
     - ``fuse_absent``, ``tap_absent``, ``fail_log_absent``
   * - load
     - ``rtl/hmb_load.f``
     - none (read data tied to zero)
     - ``test_power_on.py``, ``fuse_power_on_load``
   * - sweep
     - ``rtl/hmb_sweep.f``
     - 256, one per collar
     - ``test_pairs.py``, ``test_fuse_cut.py``

The test files are in ``dv/tests``. ``make test`` runs them through pytest,
together with the unit benches of ``dv/units`` and the model tests of
``dv/model`` (sections 4.16 and 4.17). ``make test-top`` runs the nine files
of ``TOP_TESTS`` in ``dv/tests.mk``: ``test_top.py``, ``test_diag.py``,
``test_fuse.py``, ``test_tap.py``, ``test_power_on.py``,
``test_sram_model.py``, ``test_sequencer.py``, ``test_chain_remap.py`` and
``test_chain_timing.py``. The sweep build files are collected only with
``HMB_LOAD_TESTS=1``, which ``make test-load`` sets, so ``make test`` leaves
them out (section 4.15). Each build is compiled once and its tests run in
parallel simulator processes. ``HMB_SEED`` selects another seed.

The test build holds exactly one full-depth (16K-word) memory, collar 7.
Only ``march_c_full_depth`` runs a march on it to the end, so the regression
runs one full-depth memory. ``fuse_nothing_and_busy`` starts a TEST on it
and aborts it after 30 cycles. ``test_one_full_depth_collar`` checks the
descriptor table for this.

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

After every chain load, ``hmb_env.image_errors`` compares the repair
registers of every collar with two chain images (interface specification
11.2). The first is the image of the collar's repair register file word, read
through RRF_ADDR, RRF_CMD, RRF_DATA and RRF_FLAGS. The second is the image of
the model's word, which is given in the table below.

.. list-table:: Model word of the repair register check
   :header-rows: 1

   * - Load
     - Model word
   * - Power-on
     - ``hmb_model.fuse.sense`` of the model's fuse records on a cleared
       file, which is the fused image. It is all zero on a blank array.
   * - FUSE_SENSE
     - ``hmb_model.fuse.sense`` of the model's records merged into the file
       as it was before the command.
   * - LOAD
     - The words written through RRF_CMD.
   * - REPAIR
     - The file word, once it has matched an end of the model's search
       (section 4.8), because the specification leaves the choice among
       minimal repairs free. Memories not enabled keep their model word.

The repair registers cannot be read over APB while a command runs, so the
testbench also samples ``collar_image`` at every rise of ``repair_done``.
After a REPAIR command, ``scoreboard.reload_errors`` requires one reload per
round of the model and, after reload ``r``, every memory of the command to
hold the repair of its march ``r`` (or of its last march) and every other
collar its model word. The functional accesses on a sample of collars still
check the remap itself at the SRAM port.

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
     - TEST on a memory with two stuck-at cells gives FAIL and leaves its repair register file word zero. REPAIR then runs the march, analysis, write-back, chain load and retest. The memory is REPAIRED, the word covers both cells with the minimum number of spares and no fresh flag is left, the first march matches the plan without repair and the retest with it, and functional accesses show the remap. The repair registers of every collar are checked after power-on, at the reload and after the command (section 3).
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
     - 15 memories under budgets of 4095, 64 and 35. Port cycles are moved back by ``3 + distance`` to lane cycles. Memories start in collar order, the running weight never exceeds the budget, at most eight run at once and eight do run with the full budget. A memory heavier than the budget is SKIPPED with ERROR.WEIGHT and has no OP.
   * - ``ra2_latency``
     - 15 memories at once, each with a staircase of cells that leaves no single cell and uses every spare. For each memory the cycles from the later of its last failing read and its last OP to the report are printed and must be at most 1,024.
   * - ``ra2_latency_early_and_last``
     - The 1K-word memory with fails only in the first element of a long program, and with its only fails on the last read of March C, measured as above.
   * - ``resets_mid_operation``
     - ``rst_n`` in mid-march and during the chain load of a repair, each followed by an APB access in the first cycle after reset. Afterwards every word of the repair register file reads zero, every collar shows no remap, and a full REPAIR run succeeds.
   * - ``rrf_random_start``
     - Power-on on another seed of random initial state. Every word reads zero and every collar shows no remap on every row.
   * - ``abort_and_commands``
     - RESUME and unknown opcodes while idle set ERROR.CMD, ABORT while idle does nothing. A command and idle-only writes while busy give ERROR.CMD and PSLVERR and leave the march untouched. ABORT in mid-march, after the last OP (analysis) and during the chain load, each followed by status, repair file, ``repair_done``, ``func_busy`` and remap checks, and a final REPAIR run.
   * - ``reset_functional_port``
     - ``rst_n`` in the middle of functional writes on collar 0, one per cycle, with the request held through reset and power-on and an APB read in the first cycle after reset. No request reaches the SRAM port while ``rst_n`` is low or ``repair_done`` is low, ``func_busy`` stays high in that time, and the words written before reset read back afterwards.
   * - ``abort_repair_third_round``
     - REPAIR on five memories: one PASS, one IRREPARABLE, one repaired in the first round, one whose first spare row is faulty (repaired in the second round) and one whose first two spare rows are faulty and which holds a column spare from before the command, so that it needs a third round (section 4.4). ABORT comes once after the first fail of the third march of that memory and once in its fourth march. Afterwards that memory is NOT_TESTED and its word holds only the column spare from before, the memories proven in the first and second rounds are REPAIRED with their spares and no fresh flag, the others keep PASS and IRREPARABLE, every memory not enabled is NOT_TESTED, the chains hold the file and IRQ.DONE is set. The marches before the abort match the plan under the repair of their round.
   * - ``power_on_load_time``
     - Load build. Cycles from STATUS.RRF_READY rising to ``repair_done``, measured by polling STATUS, must be at most 5,000. A LOAD of one row spare and one column spare per collar is then checked at the SRAM ports of seven collars. The repair registers of all 256 collars are checked after power-on and after the LOAD (section 3).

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

Each measured target is a test that prints its figure and fails when the
target is missed. The printed lines are listed below with the test and the
make target that runs it.

.. list-table:: Printed figures
   :header-rows: 1

   * - Line
     - Test (make target)
     - Target
   * - ``MARCH_C collar=<c> ... overhead=<n>``
     - ``march_c_every_collar``, ``march_c_full_depth`` (``make test-top``)
     - At most 16 cycles for every collar.
   * - ``RA2_LATENCY collar=<c> cycles=<n>``
     - ``ra2_latency``, ``ra2_latency_early_and_last`` (``make test-top``)
     - At most 1,024 cycles.
   * - ``POWER_ON_LOAD cycles=<n>``
     - ``power_on_load_time`` (``make test-power-on``)
     - At most 5,000 cycles.
   * - ``FUSE_POWER_ON cycles=<n>``
     - ``fuse_power_on_load`` (``make test-top``)
     - At most 5,000 cycles from the last sensed record.
   * - ``STRESS_MARCH_C case=<case> collar=<c> ... overhead=<n>``
     - ``every_read_fails`` (``make test-stress``)
     - At most 16 cycles for each of the eight memories.
   * - ``WORST_PAIRS case=<command> collar=<c> ... overhead=<n>``
     - ``worst_pairs_test``, ``worst_pairs_repair``,
       ``worst_pairs_enable_last`` (``make test-stress``)
     - At most 16 cycles for each of the eight memories.
   * - ``MARCH_C_PAIR collar=<c> distance=<d> read_lat=<r> ... overhead=<n>``
     - ``march_c_pairs`` (``make test-load``)
     - At most 16 cycles for each of the 21 pairs.
   * - ``STRESS_RA2_LATENCY case=<case> collar=<c> cycles=<n>``
     - ``every_read_fails``, ``stuck_columns`` (``make test-stress``)
     - At most 1,024 cycles.
   * - ``normalized repair rate <r>%``, then one line per miss
     - ``normalized_repair_rate_run`` on the RA bench (``make nrr``)
     - At least 99.9% over 20,000 maps.

The test build covers every distance (0 to 6) and every read latency (1 to 3),
and distance 6 with each read latency, but not every pair of the two. The
sweep build holds every pair (section 4.15). The start overhead grows with
the distance and not with the read latency.

4.4 Repair rounds
-----------------

The memories of ``abort_repair_third_round`` run March C. Their expected
rounds come from ``hmb_model.rounds.repair_rounds``, and each round adds one
line, so the spare indexes are fixed by the specification. The memories are
listed below.

.. list-table:: Memories of abort_repair_third_round
   :header-rows: 1

   * - Collar
     - Faults
     - Model rounds
     - After the abort
   * - 0
     - One stuck-at cell.
     - Row on spare row 0, retest passes.
     - REPAIRED, row spare 0.
   * - 2
     - Five cells on five rows and five IOs, two and two spares.
     - Not solvable.
     - IRREPARABLE.
   * - 6
     - Five failing bits in one word of row 37, stuck cells in spare rows 0 and 1, and a stuck IO 20 covered by column spare 0 written before the command.
     - Row 37 on spare rows 0, 1 and 2 in three rounds, the third retest passes.
     - NOT_TESTED, column spare 0 only.
   * - 8
     - None.
     - PASS.
     - PASS.
   * - 12
     - Five failing bits in one word of row 5 and a stuck cell in spare row 0.
     - Row 5 on spare rows 0 and 1, the second retest passes before the abort.
     - REPAIRED, row spares 0 and 1.

4.5 Other top-level files
-------------------------

The diagnosis tests of ``test_diag.py`` run on the test build. They compare
the fail log, the stops and the SRAM-port sequence with ``hmb_model.diag``,
and are listed below.

.. list-table:: Diagnosis tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``design_review``
     - March C stopped on the nth fail of up(r0,w1) and resumed, at distance 6 with read latency 3 and at distance 0. The whole log and the port OPs match the model.
   * - ``stop_boundary``, ``stop_reversal``, ``stop_loop``, ``stop_pause``
     - Stops aimed at an element boundary, the last read before a direction reversal, the loop back of a loop body and a retention pause, for n = 1, 2 and a drawn n. After a stop in a pause the next OP follows RESUME by the resume latency plus the pause cycles left.
   * - ``overflow_and_dump``
     - More than 128 fails without a stop, dumps while running and after, the pointer wrap, zero entries above COUNT and STOP_N above 96.
   * - ``commands_while_stopped``
     - TEST, DIAG, RESUME and ABORT while stopped and while running, DIAG with nothing enabled and with a memory over the budget.
   * - ``reset_while_stopped``
     - ``rst_n`` while stopped, an APB access in the first cycle after reset, then a full DIAG.
   * - ``last_read_before_end``
     - STOP_N reached on the last read before END. The memory completes and the next one runs.
   * - ``early_abort_diag``
     - CTRL.ABORT_STOP set, collars 2 and 11 with one SA1 cell more than their spare rows and columns, each on its own row and IO, so RA1 finds more pivots than spares (``hmb_model.ra.early_abort``). TEST stops both memories after the read of the abort and before the end of March C, with the OPs before the stop as planned and status FAIL. DIAG with STOP_N 0 then runs every OP of both programs, with the whole log and status FAIL as the model gives them, and the next TEST stops both memories again.
   * - ``early_abort_diag_resume``
     - CTRL.ABORT_STOP set, collar 5 with one word of four failing IOs on each of three rows (the second row is a must-repair row with no spare row left) and collar 2 with five pivots. STOP_N is the fail after the later abort, so each memory stops after RA1 holds it irreparable. The stops, the log at each stop and at the end and the port OPs match the model, every OP of the program reaches the port, and both memories end FAIL.
   * - ``fail_log_absent``
     - ``FAIL_LOG_EN`` = 0, run by the pytest item ``test_diag_absent``. Reset, power-on, DIAG and RESUME refused, FLOG registers zero, a TEST run.
   * - ``test_model_entry_layout``
     - No simulator. A log entry with every field set packs into the FLOG_DATA words (collar, element, operation and loop count in word 0, row and column-mux position in word 1, failing bits from word 2 on) and decodes back to the same entry.
   * - ``test_model_resume_keeps_every_fail``
     - No simulator, STOP_N 1, 2, 3, 5, 96 and 200. Two memories of 8 rows (column-mux 2, distance 6, read latency 3) run March C with seven faults and one. For every stop delay from one below the first fail return to the round trip, the model's reference stops pass its stop check, the logs predicted at the stops joined together equal the log of a run without stops, and every log but the last holds at least the effective STOP_N and at most 128 entries.
   * - ``test_model_flags_late_and_missing_stops``
     - No simulator. The model's stop check reports a stop later than the round trip plus its slack, a missing stop and a stop after END. With one fail on the last OP and STOP_N 4 it expects no stop.
   * - ``test_model_overflow``
     - No simulator. 300 fails give a log of the first 128 entries and DROPPED 172.

The fuse tests of ``test_fuse.py`` compare the fuse array, the program
pulses, the senses and the repair register file with ``hmb_model.fuse``, and
are listed below. After every power-on, FUSE_SENSE and REPAIR they check the
repair registers of every collar (section 3).

.. list-table:: Fuse tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``fuse_field_repair``
     - A wafer-sort row spare, a new field fault, REPAIR, FUSE_PROG and a reset that loads the union.
   * - ``fuse_field_on_fused_row``
     - The same with the field fault on the fused spare row itself.
   * - ``fuse_three_rounds``
     - Wafer sort, final test and field rounds appended. Every power-on loads their union.
   * - ``fuse_reset_sense``
     - ``rst_n`` in mid-sense, during the merge and during FUSE_SENSE.
   * - ``fuse_reset_prog``
     - ``rst_n`` between two bits of a record. The record is bad at the next sense and the spare is programmed again in a new record.
   * - ``fuse_array_full``
     - The last record programmed, then FUSE_PROG on a full array.
   * - ``fuse_verify_mismatch``
     - A stuck fuse bit fails the verify. NEXT moves on and the command ends.
   * - ``fuse_bad_records``
     - Bad records of every kind, a replacing record and the blank end.
   * - ``fuse_bad_address``
     - Records naming the row or IO just beyond their memory are bad and those just inside are merged. FUSE_PROG programs only the spare inside its memory and leaves the others valid and unfused.
   * - ``fuse_nothing_and_busy``
     - FUSE_PROG with nothing to program, and commands while busy refused.
   * - ``fuse_abort``
     - ABORT in FUSE_PROG ends after the record in progress. ABORT does not stop FUSE_SENSE.
   * - ``fuse_power_on_load``
     - Load build. A record for every collar, and the cycles from the last sensed record to ``repair_done``.
   * - ``fuse_absent``
     - ``FUSE_EN`` = 0. Fuse ports inactive, fuse commands refused, FUSE_STATUS zero.
   * - ``test_fuse_record_format``
     - No simulator. The marker, collar, kind, spare index, address, zero bit and 0-bit count of a record at their bit positions, and its decode. The record is valid, all zero is blank, and the record with any one bit flipped, a spare index beyond the collar's spares, or a row or IO one beyond the memory of collar 13 is bad. The program order is the marker, then the other 1 bits upward.
   * - ``test_fuse_sense_and_program``
     - No simulator. The model's sense stops at the first blank record, counts a bad one, and lets a later record for a spare replace an earlier one. Its program writes one record per unfused spare from NEXT, marks the spares fused so that a new sense reads them back fused and not fresh, sets the error when a record is written over one already programmed, and leaves a spare beyond its memory valid and not fused without a record.
   * - ``test_fuse_chain_image``
     - No simulator. The chain image of a file word with a row spare and a column spare holds each valid bit and address at its field position, and the image decodes back to the same repair.

The TAP tests of ``test_tap.py`` drive ``tck`` through cocotbext-jtag with a
monitor of the TAP controller, and are listed below.

.. list-table:: TAP tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``tap_instructions``
     - IDCODE after power-up, IR capture, BYPASS and unknown codes, the REG_ACCESS length, and ``trst_n`` with ``tck`` stopped from random states.
   * - ``tap_id_fields``
     - ID over APB and REG_ACCESS and IDCODE after power-up, decoded field by field against the interface specification: the prefix ``HMB`` in ASCII, release 1.0, an IDCODE version equal to the ID's major version, part number 0x484D, manufacturer 0 and bit 0 set.
   * - ``tap_registers``
     - REG_ACCESS reads, writes and refused accesses with ``tck`` at 50 MHz.
   * - ``tap_slow_clock``
     - The same register accesses and a LOAD with ``tck`` at 2.5 MHz.
   * - ``tap_microcode_readback``
     - UC_OPS and UC_CTRL words written over the TAP, read back over the TAP
       while APB reads them at the same time.
   * - ``tap_full_test``
     - A TEST started, watched and read out through the TAP alone.
   * - ``tap_fail_log``
     - A DIAG run with fails, its fail log dumped through the TAP.
   * - ``tap_contention``
     - APB and TAP writes to one register and to CMD close together. Each access completes and APB goes first in a shared cycle.
   * - ``tap_resets``
     - ``trst_n`` in Shift-DR, ``trst_n`` and ``rst_n`` each alone with an access in flight, and accesses right after each reset. The access in flight over ``rst_n`` stays pending while ``rst_n`` is low, then completes with READY and ERROR and is not served.
   * - ``tap_power_on_request_high``
     - Power-on with ``trst_n`` high throughout and the TAP request flop set to 1. Test-Logic-Reset alone clears it, and the first read (ID) and a write after it complete with the right data.
   * - ``tap_reset_mid_march``
     - ``trst_n`` alone while a March C runs on two memories (one of 1K words) and APB reads go on, then a TAP read of STATUS in the first scan after it. The APB reads, the port OPs, the memory status and ERROR are untouched.
   * - ``tap_rrf_cmd_beyond_memory``
     - Six of the RRF_CMD write cases of ``rrf_cmd_beyond_memory`` (section 4.14) on collar 5, written through the TAP alone. The capture of the RRF_CMD write shows no error, ERROR.CMD is set exactly for the writes that the model refuses, and the word and fresh flags read back over APB equal the model's.
   * - ``tap_absent``
     - ``TAP_EN`` = 0. ``tdo`` and ``tdo_en`` stay low and REG_ACCESS changes nothing.

``test_regs_header.py`` needs no simulator. It reads the register map and the
TAP instruction table of the interface specification and compares the
offsets, array sizes, reset values and instruction codes of
``sw/hmb_regs.h`` with them. ``HMB_ID_VALUE`` and ``HMB_TAP_IDCODE`` are
compared with the values composed from the field definitions of ID and
IDCODE. The register offsets, ID value, IDCODE and instruction codes of
``hmb_env.py`` and ``tap_env.py`` are checked against the same tables. A row
or field that the test cannot parse fails it.

4.6 Resets
----------

Each reset alone, in mid-traffic and with an access in the first cycle after
it, is covered by the tests listed below.

.. list-table:: Reset cases
   :header-rows: 1

   * - Reset
     - In mid-traffic
     - First access after it
   * - ``rst_n``
     - ``resets_mid_operation`` (march, chain load), ``reset_functional_port`` (functional writes), ``reset_while_stopped``, ``fuse_reset_sense``, ``fuse_reset_prog``, ``tap_resets`` (TAP access in flight)
     - APB read with its setup phase in the first cycle in every case, functional request held into that cycle in ``reset_functional_port``, TAP write in ``tap_resets``
   * - ``trst_n``
     - ``tap_resets`` (Shift-DR, access in flight), ``tap_reset_mid_march`` (march and APB reads)
     - IDCODE scan in ``tap_resets``, REG_ACCESS read in ``tap_reset_mid_march``

4.7 Repair storage bench
------------------------

The unit bench ``dv/units/rrf`` runs ``hmb_rrf``, ``hmb_fuse`` and
``hmb_rdist`` of the test build with their bound checkers, the eFuse model
and a shift-register model of each repair chain. The testbench drives the
RA2, scheduler and register ports of the repair register file and the fuse
and load commands. A monitor checks every grant against the priority order
and register wait of section 11.1 of the interface specification, and every
read on the five ports against a model of the file. After every load the
chain check must pass and each chain must hold the images of the words that
the distribution read. After every reset the first ``efuse_sense`` must be
raised in the second cycle with ``rst_n`` high. Fuse records, NEXT, BAD and
the program pulses are compared with ``hmb_model.fuse``. Each test runs at
an eFuse sense latency of 2 cycles, and ``sense_latency`` also runs at 1, 3,
4, 8 and 16 cycles. The eFuse model takes these from ``+EFUSE_SENSE_LAT``
at run time (up to 16 cycles), so one bench model serves every latency. The
tests are listed below.

.. list-table:: Repair storage bench tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``register_wait_ra2_stream``
     - 400 register reads and writes back to back against an RA2 write in
       every cycle, with a chain load waiting behind the stream. Every access
       is granted at most 4 cycles after its request, the file matches the
       model and the load completes once the stream stops.
   * - ``register_wait_mixed_traffic``
     - Register accesses against RA2 write bursts, scheduler reads and writes
       and back-to-back chain loads for 9,000 cycles, with the same wait
       bound and at least 10 loads checked.
   * - ``fuse_addresses_beyond_memory``
     - 33 records with rows and IOs on both sides of each memory's limit,
       among other bad records. Every record beyond its memory is counted in
       BAD and raises an error, an earlier valid record for the same spare is
       kept, and valid records beside them merge. The chains apply exactly
       the expected spares, none of them through the low bits of an address
       beyond the memory. Register writes of such addresses read back as
       written. FUSE_PROG programs only the spares inside their memory and
       leaves the others valid and not fused, and a reset senses the new
       records back.
   * - ``sense_latency``
     - Power-on sense of 36 records (27 valid, 9 bad, 7 of them beyond the
       memory) with a register read raised in the first cycle after reset,
       FUSE_SENSE on a changed file with appended records, and a full array
       cut by a reset one cycle longer than the latency. On the full array
       FUSE_PROG with only spares beyond the memory ends without a pulse or
       an error, and with a spare inside the memory it ends with an error.
   * - ``reset_mid_traffic``
     - Five resets of 1 to 6 cycles in mid-traffic, mid-load and during the
       clear pass. A register read, an RA2 write, a scheduler read and
       FUSE_SENSE are raised in the first cycle after reset. The read is
       granted in the first cycle after the clear pass and returns zero,
       FUSE_SENSE is ignored, and the file holds only the RA2 word.
   * - ``load_request_first_cycle``
     - A load request in the first cycle after reset does not start a load
       before the fuse sense has merged its records.
   * - ``reset_mid_program``
     - A reset cuts a FUSE_PROG pulse. ``efuse_prog`` is low during reset,
       the half-programmed record is bad at the next sense, and a second
       FUSE_PROG writes behind it.
   * - ``fuse_missing_ones``
     - A power-on sense of an array that holds, for five valid records,
       copies with 1 bits missing: every cut of the program order, each
       single 1, random sets, pairs from one lane of the former parity
       check and every 1 of the 0-bit count. A row record of collar 0x82
       cut after bit 23, which reads as collar 0, comes first. The model
       must class every damaged copy bad. The senses, error pulses, NEXT,
       BAD and file after the sense and the chain images of the load equal
       the model's, so the valid records between the damaged ones still
       merge.

Each case is its own pytest item (``test_rrf_bench[<case>]``), and
``test_rrf_sense_latency[<n>]`` runs ``sense_latency`` at the other
latencies. ``test_rrf_ram_macros`` runs the eight cases in one simulator on a
build with ``HMB_RAM_MACROS``, in which the register file words are held in
register file macros. ``test_rdist_wide_field`` runs no simulation. It lints
``hmb_rdist_chain`` with Verilator on the test build table and on a copy in
which collar 7 has 20,000 rows. The first must pass, and the second must
stop with the message that the kept field does not fit, because a row
address one bit wider than a spare field would otherwise be streamed cut to
its low bits.

The bench prints the figures below, all measured by ``make test``.

.. list-table:: Repair storage bench figures
   :header-rows: 1

   * - Line
     - Test
     - Target
   * - ``RRF_CSR_WAIT case=<case> ... max=<n>``
     - ``register_wait_ra2_stream``, ``register_wait_mixed_traffic``
     - At most 4 cycles.
   * - ``FUSE_SENSE_TIME latency=<n> ... repair_done=<n>``
     - ``sense_latency``
     - At most 5,000 cycles from the later of the clear pass end and the
       last merge to ``repair_done``.
   * - ``FUSE_BEYOND records=<n> bad=<n> ...``
     - ``fuse_addresses_beyond_memory``
     - BAD equal to the number of bad records (22).

4.8 Random regression
---------------------

``test_random.py`` runs a constrained-random sequence of commands on the test
build. Each seed number sets the stimulus generator and the simulator's
random initial state. A sequence starts with a power-on from a fuse image of
up to ten valid records and (seed mod 4) bad ones, then a command sweep:
every opcode but ABORT written while a March C runs on the 1K-word collar 6,
every refused opcode and ABORT written while idle, and a TEST and a REPAIR of
collar 6 beside the heavier collar 3 under a BUDGET of collar 6's weight,
each ended by ABORT (collar 6 NOT_TESTED, collar 3 SKIPPED). The steps that
follow are drawn with the weights below.

.. list-table:: Random steps
   :header-rows: 1

   * - Step
     - Weight
     - Stimulus
   * - TEST
     - 5
     - Up to eight memories, a program, a budget, CTRL.ABORT_STOP, faults,
       a command while busy, ABORT or ``rst_n`` at a random cycle.
   * - REPAIR
     - 6
     - As TEST, from file words with no fresh flag, some cleared before.
   * - DIAG
     - 4
     - Up to four memories without a loaded repair, STOP_N from every bin,
       RESUME at each stop, commands while stopped, ABORT while stopped or
       running.
   * - LOAD
     - 2
     - RRF_CMD writes of random spares on up to three collars, then LOAD,
       sometimes with ABORT.
   * - FUSE_PROG
     - 2
     - FUSE_PROG, sometimes with ABORT, then a power-on in three cases of five.
   * - FUSE_SENSE
     - 1
     - FUSE_SENSE, sometimes with ABORT.
   * - reset
     - 2
     - ``rst_n`` at a random cycle of LOAD, FUSE_PROG, FUSE_SENSE or idle.
   * - idle commands
     - 1
     - Four refused opcodes or ABORT while idle.

The stimulus is drawn as follows.

* Memories are any collar but the 16K-word collar 7, which only
  ``march_c_full_depth`` and ``diag_stop_positions`` run. Each plan is kept
  at or below 9,000 OPs. BUDGET is 4,095 in seven cases of ten, and otherwise
  a value from two below the lightest enabled weight to four above the sum of
  the enabled weights.
* A program is an algorithm of the table, in two cases of five with one
  random background for every element and column-fast in half of those, or
  random microcode of 2 to 7 elements: 1 to 5 or 8 operations, both orders, row-fast and column-fast, every
  background, pauses of 0 to 40 cycles and one loop of up to two extra
  passes. Random microcode passes on a fault-free memory. Its first element
  starts with a write, and so does every element that reads on another
  background than the last write or that starts a loop body. In some
  programs reads are flipped so that most reads fail.
* Faults are one Polya-Eggenberger map per memory from the model's workload
  generator (section 14 of the interface specification), drawn on the
  memory's rows and IOs and placed as stuck-at cells at random column-mux
  positions, plus up to three transition, coupling, decoder, spare-row or
  spare-IO faults, within the 16 entries of an SRAM model. The SRAM models
  start from random contents that no test can read. A fault other than a
  stuck-at cell is therefore dropped when the model's fails change with the
  initial contents (all zero, all one and two random fills) under any repair
  the command can apply.
* A command, ENABLE and the LOAD write go over the TAP in one case of five,
  and over APB otherwise. ABORT of a TEST, REPAIR, LOAD or FUSE_PROG, and
  FUSE_PROG and FUSE_SENSE themselves, can also go over the TAP.
* A DIAG step can end in a ``rst_n`` pulse while the march runs or at a
  stop, after which FLOG_CTRL, FLOG_STATUS and FLOG_PTR must read zero.
* While a command runs, writes to registers that accept writes only while
  idle must be refused with PSLVERR, leave the register unchanged and set no
  ERROR bit.
* These further draws come from a generator of their own, so that a seed
  keeps its earlier sequence where none of them is drawn.

``make test-random`` runs seeds 1 to 4 (``seed_1`` to ``seed_4``, nine steps
each), which are part of ``make test``. ``make soak`` runs ``SOAK_SEEDS``
seeds from ``SOAK_FIRST`` (32 seeds from 101 by default) through the
``soak`` test, fourteen steps each, one simulator per job slot, and fails
on any failing seed. A failing seed prints its last twelve steps with their
programs and faults, and the checks that failed.

The scoreboard checks listed below run after every step.

.. list-table:: Random regression checks
   :header-rows: 1

   * - Check
     - Observation
   * - OPs on their planned cycles
     - Every OP at the SRAM port of every enabled memory against
       ``hmb_model.expand`` under the repair of its march, in content and in
       cycle from the first OP of the march, each march of every REPAIR
       round, a prefix where ABORT or an early abort ends the march, and no
       OP at a memory not enabled.
   * - Start order and budget
     - The first OP of each memory on its lane (port cycle minus
       ``3 + distance``) in ascending collar ID. At every lane cycle, the
       memories issuing are at most the slots, with a weight of at most
       BUDGET.
   * - TEST results
     - PASS or FAIL from a model run with the collar's loaded repair,
       SKIPPED above the budget, the four counters, and no change to the
       repair register file.
   * - REPAIR results
     - The model lists every end that the specification allows: each
       minimal repair of each round, with its new lines in any order on the
       spares right above the highest valid one of their kind (interface
       specification 10.3), and up to three rounds. The status and the file
       word (valid, fused and fresh flags, addresses) must be one of these
       ends, and the marches at the port must be that end's marches. A
       REPAIRED memory must pass a model retest with its final word, and a
       chain load must follow.
   * - DIAG results
     - The stops against the stop rules, the log at every stop and at the
       end entry by entry, the port OPs, statuses and counters, all against
       ``hmb_model.diag``.
   * - ABORT
     - TEST: each memory is NOT_TESTED or has its model status, and a status
       other than NOT_TESTED needs the whole plan. REPAIR: each memory is
       NOT_TESTED with its word from before the command, or one of the
       allowed ends. DIAG: the memory running is NOT_TESTED, later ones did
       not run, and the log holds every fail of the reads issued since the
       last clear. FUSE_PROG: pulses, array and file equal the model's
       program cut after the records whose pulses were seen. LOAD and
       FUSE_SENSE end as without ABORT.
   * - Loads
     - After every LOAD, FUSE_SENSE, REPAIR reload and power-on the file
       words equal the model's, and functional accesses on the collars
       concerned and a random one show the spare rows and spare IOs of the
       chain image of the file word. At the end of every step, so after
       every load, the repair registers of every collar equal the chain
       images of the file word and of the model's word, where after a
       power-on the model's word comes from the model's fuse records. The
       images at the reloads inside a REPAIR without ABORT follow the
       model's rounds (section 3).
   * - Fuses
     - FUSE_PROG pulses, array, NEXT and fused flags against
       ``hmb_model.fuse.program``. After a power-on, the file and
       FUSE_STATUS equal the model's sense of the array as read back from
       the eFuse model. A record changed by a reset is one of the records of
       the FUSE_PROG that the reset cut, holding only its 1 bits, and only
       the last of them may be incomplete.
   * - Resets
     - Every status NOT_TESTED, counters and CTRL zero, BUDGET 4,095, and
       ERROR.FUSE only for bad records.
   * - Every step
     - ERROR.TAG and CNT_TAGERR zero, ERROR.LOAD clear, ERROR.CMD, WEIGHT and
       FUSE set exactly when the step refused a command, skipped a memory or
       met a bad record, STATUS idle with REPAIR_DONE, IRQ.DONE after each
       command, and no SRAM port protocol error.

The fails themselves do not reach a pin, so whether each failing read of the
model reaches RA1 with its address is observed through what RA1 feeds. A
dropped fail is counted in CNT_TAGERR. In REPAIR, the file word must be an
end of the model's search, so every faulty cell of the model is covered and
no spare goes to a cell that does not fail. In DIAG the log gives the
collar, element, operation, loop count, row, column-mux position and failing
bits of every fail, compared entry by entry. In TEST only PASS and FAIL are
visible, so a fail attributed to a wrong address in a memory that fails is
not observed there.

Two checks are weaker than above. After an ABORT that removes a round's
spares, the retest's repair is no longer in the file, so when the model's
first spare order does not match, only the first march is compared. Where
the model's search exceeds 400 marches, a REPAIR status is checked against
the statuses found and the REPAIRED retest, but not the word.

``rrf_write_beyond_memory`` writes, on every collar, the first row spare and
the last column spare with the address just beyond the memory and just
inside it. The first must be refused with ERROR.CMD and leave the word
unchanged (interface specification 11.1), and the second must be stored.

``test_power_on_initial_state`` runs a reset and power-on with the random
initial state from seeds 1, 103 and 106, with every checker running from its
first reset. ``test_tap_first_access`` runs one REG_ACCESS write of
ENABLE after
power-on, with the simulator's random initial state from seeds 1, 101, 102
and 108 (the soak seeds whose first TAP access hung, and two that passed).
The write must complete and read back over APB.

4.9 Fail stress
---------------

``test_stress.py`` runs eight memories at once with a fail word on every
read, or on every other IO, and the fail log at the same rate. Each program
is checked in ``test_stress_programs`` against the model. The tests are
listed below.

.. list-table:: Fail stress tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``every_read_fails``
     - REPAIR on eight memories (collars 0 to 6 and 8) running March C with
       every read expecting the complement, so every read fails on every IO,
       once to the end of the march and once with CTRL.ABORT_STOP set. Every
       OP of the first march on its planned cycle, the March C overhead of
       section 6.5 of the interface specification on each memory, the RA2
       report at most 1,024 cycles after the later of the last failing read
       and the last OP, measured as in ``ra2_latency``, status, file word and
       every round against the model, and no fail dropped.
   * - ``stuck_columns``
     - The same with writes on the solid background and reads on the column
       stripe, so that every read without column mux fails on every odd IO
       and every read at an odd column-mux position fails on every IO, on
       collars 0, 5, 11, 13, 12, 14, 9 and 15. Column spares turn
       must-repair at full rate and the retests start further rounds.
   * - ``worst_pairs_test``, ``worst_pairs_repair``,
       ``worst_pairs_enable_last``
     - March C on the eight memories below full depth with the highest pairs
       of distance and read latency in the descriptor table, taken through
       the model (collars 3, 4, 5, 6, 9, 10, 11 and 15, distance 3 to 6),
       started by one TEST and by one REPAIR. Memories start in collar
       order, so collar 11 (distance 6, read latency 3) starts seventh. Each
       memory has two stuck-at cells under REPAIR. Every OP of every march
       is compared with ``hmb_model.expand`` under the repair of its round,
       and the last OP of each first march must come at most 11N + 16
       cycles after the cycle in which the CMD write completes. The REPAIR
       case also checks the reloads and the repair registers of every
       collar (section 3). ``worst_pairs_enable_last`` runs the TEST with
       ENABLE cleared beforehand and the ENABLE word of the eight memories
       written as the last write before CMD.
   * - ``test_worst_pairs``
     - No simulator. The eight collars are below full depth and include
       the deepest distance below full depth, no other collar below full
       depth has a higher pair of distance and read latency, and the model
       repairs each memory's two stuck-at cells with REPAIRED as its only
       end.
   * - ``fail_log_full_rate``
     - DIAG with every read failing on collars 12 and 3, with STOP_N 0 (the
       log overflows, DROPPED counts the rest) and 96.
   * - ``diag_stop_positions``
     - DIAG stops aimed, from each collar's measured stop delay and the
       model's reference stop rule, inside an element, at an element
       boundary, a direction reversal, a loop back, a pause and a trailing
       pause before END, with STOP_N in each bin up to above 96 (the small
       bins of boundary, reversal, loop and pause are left to
       ``test_diag``), the review case with n = 2 and 16, STOP_N on the last
       read for n = 2, 40 and above 96, and a stop on the 16K-word memory
       ended by ABORT. Each run is checked with ``check_diag``. The model
       takes END to follow the last OP, but a trailing pause delays it
       (section 6.1 of the interface specification), so for a stop in that
       pause the model's "END was already issued" line is not counted.
   * - ``diag_stop_reversal``
     - DIAG stops aimed exactly at the reversal from up(r0) to down(r0)
       with STOP_N 1, 2 and a drawn value from 3 to 15, on collars 3, 10
       and 15 (distance 3, 4 and 5). Stuck-at-1 cells on the last STOP_N
       reads that precede the reversal by each collar's measured stop delay
       place the stop there, as the model's reference stop rule confirms
       before the run. ``stop_reversal`` of ``test_diag`` places the fail on
       the last read before the reversal instead, so its stops fall inside
       the next element. Each run is checked with ``check_diag``.

4.10 Sequencer, chain and remap
-------------------------------

``test_sequencer.py`` and ``test_chain_remap.py`` check the microcode
execution, the chain loads and the collar remap end to end against the
model. Their cases are listed below.

.. list-table:: Sequencer, chain and remap tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``uc_store_readback``
     - Every UC_OPS and UC_CTRL bit of the 16 elements, written and read back.
   * - ``uc_store_strobes``
     - UC_OPS and UC_CTRL writes with random byte strobes against a Python
       merge of the stored word, and the two extra cycles of a microcode read.
   * - ``largest_program_slots``
     - A 16-element program of eight operations each, with every order,
       background and operation bit, and one element of each length from 1
       to 8 with ``loop_to`` above its element, on eight collars of
       different geometry in all eight slots.
   * - ``orders_every_collar``
     - Every order and background on the 15 collars below full depth, so
       that slots take a second memory of another geometry.
   * - ``loop_count_and_pauses``
     - Loop count 255, two loops in one program, a looping pause, and
       pauses of 255, 256 and 4,099 cycles.
   * - ``back_to_back``
     - TEST again as soon as ``busy`` falls, a new program or a new ENABLE
       right before CMD, then REPAIR, with every OP and the first-batch start
       (at most 16 cycles) checked.
   * - ``chain_every_field``
     - 16 LOAD commands: three uniform images, two structured images that
       between them load every image bit of every collar as 1 and as 0
       (alternate fields valid at the memory's last line shifted by the
       spare index, the others not valid with its complement, and the
       reverse), and 11 random images. Valid spares beyond the descriptor's
       counts are included. ``test_chain_remap_stimulus`` checks the
       structured pair on every build table. Images are compared with the model at the ``repair_done``
       rise and after the command, with STATUS, ERROR, IRQ and ``func_busy``.
   * - ``remap_edges``
     - Every spare row and IO of every collar on the first and last two rows
       and IOs, and two spares on one line (the higher index wins), with
       full and masked functional writes checked at the SRAM port and reads
       against the model, then MATS+ with the repair applied.
   * - ``functional_beside_march``
     - ``func_busy`` covers only the collar under test, a functional request
       to it is ignored, and the other collars serve accesses during the
       march.
   * - ``test_sequencer_programs``
     - No simulator. Every program of the cases passes on a fault-free
       memory in the model on each collar it runs on and stays within
       16K + 1 OPs. The largest program has 16 elements of eight operations,
       every operation bit at every position and every combination of
       direction, order and background, as has the order program. The
       last-operation program has one element of each length from 1 to 8,
       and the geometry set holds at least six pairs of column-mux factor
       and read latency.

The eFuse model can hold a record or a stuck-at mask set at time zero.
``Env.start`` clears it through the peek ports while ``rst_n`` is low, so
every top-level test starts from a blank array unless it programs one.

4.11 Chain check, run time and start latency
--------------------------------------------

``test_chain_timing.py`` makes the chain check fail from the testbench and
compares RUN_CYCLES and the start cycles of the marches with the exact figures
of the interface specification.

A chain link is broken by holding one collar's chain output, bit ``c`` of
``chain_so`` in ``hmb_top``. The testbench control file marks ``chain_so``
forceable, and the test writes ``chain_so__VforceEn`` and
``chain_so__VforceVal`` on a falling edge, because Verilator's VPI does not
apply a cocotb Force. The link is held at the opposite of the bit it carries
at the first chosen shift edge, for three or four edges. The model
``hmb_model.chain`` shifts the chain bit by bit with the same held edges. It
is aligned on the first cycle in which a collar of the chain changes, and from
there every collar image of the chain must equal the model after every shift
edge, so a load that does not shift one bit per cycle fails. The model also
gives the bits the tail returns and their CRC-32 against the images of the
last load (all zero after reset), which decides whether the check must fail.

A break while the old content or the header crosses the link must fail the
check and leave every collar with its new image. A break while a downstream
image crosses it must pass the check, leave that image wrong, and make the
next LOAD fail because the chain no longer returns the last loaded image.
Every LOAD is checked for the collar images of all four chains, STATUS
(LOAD_ERROR or REPAIR_DONE, BUSY low), ERROR.LOAD, IRQ.DONE and the ``irq``
pin, the fall of ``repair_done`` and its rise only after a passing check,
``func_busy`` high on every collar while ``repair_done`` is low, and a
duration of at least ``L + 32`` cycles.

RUN_CYCLES must equal ``e - t0``, where ``t0`` is the cycle in which the CMD
write completes (the acceptance cycle of a command that is not held for a
microcode write) and ``e`` is the first cycle after it with BUSY low. BUSY
must stay high from ``t0 + 1`` to ``e - 1``, and ``irq`` (CTRL.IRQ_EN set)
must stay low in that time and be high after cycle ``e + 1``, in which
IRQ.DONE is set.

For a first-batch memory at distance ``d``, the first OP must reach the SRAM
port exactly ``6 + d + max(0, r - g)`` cycles after ``t0``. Here ``g`` is the
number of cycles from the completion of the last ENABLE or BUDGET write to
``t0``, and ``r`` is the preparation time of the batch, given below. The March
C overhead ``t1 - t0 + 1 - 11N`` must equal the same figure. The expected
values follow from the 6-cycle and 5-cycle batch preparation and the
``6 + d`` overhead of interface section 6.5, with the batch started in the
acceptance cycle or in the cycle it is ready, whichever is later.

.. list-table:: Batch preparation time
   :header-rows: 1

   * - Write before CMD
     - ``r`` (cycles)
   * - ENABLE that changes the mask
     - 6
   * - BUDGET that changes the budget
     - 5
   * - ENABLE with the mask it already holds
     - 0

Memories that wait for BUDGET cannot be placed in absolute lane cycles from
the pins. Their lane SELECT cycles are taken as the first port OP minus
``3 + d + 1``, and those of memories released together by the end of one
heavier memory must be consecutive, one per cycle in ascending collar ID.
With distances from 0 to 6 among them, a latency that does not grow by
exactly one cycle per stage of distance breaks this spacing. A constant error
in the 3 cycles cannot be seen from the pins for these memories, and only the
first batch fixes it, through the ``6 + d`` overhead.

The cases are listed below.

.. list-table:: Chain check, run time and start latency tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``chain_break_returned``
     - On chain 1 the output of collar 5 is held for shift edges 20 to 22,
       while the old content of collar 1 passes, and on chain 3 the output
       of the tail collar 15 for edges 240 to 243, while the header leaves
       the chain. Each break LOAD comes after a clean LOAD of another random
       file and is followed by a LOAD of the same file, which must pass and
       clear STATUS.LOAD_ERROR.
   * - ``chain_break_image``
     - On chain 0 the output of collar 4 is held for edges 120 to 122, while
       the image of collar 12 passes. The LOAD passes with that image wrong,
       the next LOAD of the same file fails and the one after passes.
   * - ``chain_break_power_on``
     - The output of collar 6 is held at 1 through ``rst_n`` and the whole
       power-on load. The power-on sequence ends with BUSY low, LOAD_ERROR,
       ERROR.LOAD and ``repair_done`` low, collars 10 and 14 holding ones and
       every other collar zero. With the link released the next LOAD fails,
       because collars 10 and 14 return ones, and the one after passes.
   * - ``run_cycles_march_c``
     - March C alone on collars 0, 13, 2, 5 and 11 (distances 0, 1, 2, 5 and
       6, read latencies 1 to 3): RUN_CYCLES, the ``6 + d`` overhead, every
       OP on its planned cycle, and an end no earlier than
       ``t1 + read_lat + d + 2``. Then a LOAD, and RUN_CYCLES unchanged by a
       refused RESUME and an ABORT while idle.
   * - ``run_cycles_repair``
     - REPAIR of collars 0, 1, 12 and 13, three of them with faults that one
       round repairs (model ``repair_rounds``). RUN_CYCLES, the statuses, one
       fall and rise of ``repair_done`` at least ``L + 32`` cycles apart for
       the longest chain, every retest after that rise, and an end after the
       last retest read has returned.
   * - ``first_batch_overhead``
     - Collars 0, 1, 2, 3, 4, 5, 8 and 11 (distances 0 to 6) as one batch,
       with collar 14 toggled in ENABLE so that every ENABLE write changes
       the mask. CMD is written 20, 6, 5, 4 and 3 cycles after an ENABLE
       write, 3 cycles after an unchanged ENABLE write and 6, 5 and 3 cycles
       after a BUDGET write, all on the pins. Every batch memory is checked
       against the formula above and every OP against the plan.
   * - ``later_start_latency``
     - Under BUDGET 40, collar 3 (weight 40) runs alone and collars 4, 5, 8
       and 9 start after it. Under BUDGET 24, collar 10 runs alone and
       collars 11, 12 and 13 start after it. The later memories cover
       distances 0 to 6, and their SELECT cycles must be consecutive.
   * - ``test_chain_timing_stimulus``
     - No simulator. In ``hmb_model.chain`` the breaks of
       ``chain_break_returned`` fail the check with every collar holding
       its new image, the break of ``chain_break_image`` passes with a
       wrong image and makes the next LOAD of the same file fail, and the
       link of collar 6 held at 1 fails the power-on check and leaves ones
       in the chain. The batch covers distances 0 to 6 with collar 14 above
       it. In each later group the first memory fits the budget alone but
       not with the second, and the others fit together. The run collars
       cover distances 0, 1, 2, 5 and 6 and read latencies 1 to 3, and the
       REPAIR collars are REPAIRED after one round or PASS.

The RUN_CYCLES values printed by ``run_cycles_march_c`` and
``run_cycles_repair`` under ``make test-top`` on the test build are listed
below.

.. list-table:: Measured RUN_CYCLES
   :header-rows: 1

   * - Command
     - Collars
     - Distance
     - Read latency
     - Words
     - RUN_CYCLES
   * - TEST, March C
     - 0
     - 0
     - 1
     - 16
     - 202
   * - TEST, March C
     - 13
     - 1
     - 2
     - 44
     - 513
   * - TEST, March C
     - 2
     - 2
     - 3
     - 80
     - 912
   * - TEST, March C
     - 5
     - 5
     - 3
     - 40
     - 478
   * - TEST, March C
     - 11
     - 6
     - 3
     - 36
     - 436
   * - REPAIR, March C
     - 0, 1, 12, 13
     -
     -
     -
     - 1,358

4.12 Long pauses and small memories
-----------------------------------

``test_pause.py`` runs pauses whose count uses bits 13 and above, and pause
elements with their order and background fields set. ``test_small_memory.py``
runs the three smallest memories of the test build: collar 8 (one row of 16
words, 7 IOs, one spare row), collar 14 (one word of 48 IOs, two spare rows)
and collar 10 (48 rows of four words, 4 IOs, two spare IOs). Expected OPs,
logs, statuses and repairs come from the model. The cases are listed below.

.. list-table:: Pause and small memory tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``long_pauses``
     - Pauses of 0x2005 and 0x10003 cycles on collars 0 and 12, with the OPs
       around each exactly the pause length plus one cycle apart at the SRAM
       port, and a trailing pause of 0x2001 cycles counted in RUN_CYCLES.
   * - ``pause_upper_bits``
     - For each of bits 14 to 31, a pause of that bit plus 5 issues no OP
       for 8,392 cycles, and ABORT in the pause leaves NOT_TESTED.
   * - ``diag_resume_long_pause``
     - A DIAG stop inside pauses of 0x2003 and 0x12003 cycles on collars 0
       and 11, with the first OP after RESUME exactly 0x10000 cycles later
       for the longer pause, and a stop just before the pause, after which
       the whole pause runs.
   * - ``pause_fields_ignored``
     - Pause elements with ``down``, ``col_fast`` and every ``bg`` set, a
       looping one and one of length zero among them, read back as written
       and run cycle for cycle like the same program with the fields clear.
   * - ``march_c_small``
     - March C on each small memory alone and on the three together, within
       the overhead of 16 cycles, then with the column-fast checkerboard and
       both stripes.
   * - ``attribution_small``
     - A stuck-at cell at a far corner of each memory fails TEST, and DIAG
       logs every fail at its logical row, column-mux position and IO. A
       looped march on the one-word memory stops on every fail.
   * - ``repair_small``
     - REPAIR with a spare row and a spare IO on each memory. On collars 8
       and 14 the spare rows taken first are faulty, so a later round takes
       the IO (the third round on collar 14). Status, file word, every march,
       the collar images and functional access to each faulty word are
       checked.
   * - ``register_limits_small``
     - RRF_CMD writes at the last row and IO of each memory are taken and one
       beyond is refused with ERROR.CMD.
   * - ``test_pause_programs``
     - No simulator. The long pause, DIAG and pause field programs pass on a
       fault-free memory in the model on collars 0, 1, 5, 11, 12 and 13.
       Their pause lengths use bits 13 and 16 as the cases state, the pause
       elements of the field program set ``down``, ``col_fast`` and all four
       backgrounds, and the DIAG collars have at least 16 words.
   * - ``test_small_geometries``
     - No simulator. The build holds a one-row memory of fewer than eight
       IOs, a one-word memory and a memory of more than one row and fewer
       than eight IOs. Each repair map is REPAIRED in the model with both
       spare kinds and at most one new row and one new IO per round. Each
       chosen corner cell fails March C, and on the one-word memory the
       looped march gives more than eight fails and a required first stop.

4.13 Status timing
------------------

``test_status_timing.py`` checks the cycles of BUSY, IRQ.DONE, ERROR.CMD,
CTRL.ABORT_STOP and STOPPED of interface 5.1 and 15.2. A monitor samples
``busy`` and ``irq`` in every cycle with IRQ_EN set, and ``t0`` is the cycle
in which the CMD write completes. Expected cycles come from the
specification and expected OPs and logs from the model. The cases are listed
below.

.. list-table:: Status timing tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``busy_port_is_status``
     - Every STATUS read equals ``busy`` in the cycle the register file takes
       the read, over TEST, LOAD and an unknown opcode.
   * - ``accepted_edges``
     - ``busy`` from ``t0`` to the end, also for a held TEST, and ``irq``
       from the cycle after ``busy`` falls.
   * - ``refused_while_busy``
     - Every opcode but ABORT written while busy sets ERROR.CMD and leaves
       the march, its end and ``irq`` unchanged.
   * - ``command_in_last_busy_cycle``, ``command_in_first_idle_cycle``
     - A TEST whose write completes in the last cycle with ``busy`` high, or
       in the cycle ``busy`` falls, is refused.
   * - ``command_at_first_idle_read``, ``command_before_first_idle_read``
     - A TEST whose write completes in the first cycle in which a STATUS read
       returns BUSY clear runs, and one completing a cycle earlier is refused.
   * - ``refused_when_idle``
     - Unknown opcodes, RESUME and ABORT while idle hold ``busy`` in ``t0``
       alone, with ERROR.CMD set for all but ABORT.
   * - ``power_on_busy``, ``power_on_first_command``
     - ``busy`` falls one cycle after the power-on load ends, a LOAD one
       cycle after the end is refused and one two cycles after runs.
   * - ``abort_stop_timing``
     - ABORT_STOP written at the latest cycle that must still count, set and
       cleared, against the model's march length with and without it.
   * - ``diag_stop_status``
     - STOPPED at a DIAG stop, its clear by RESUME, and FLOG_DATA refused
       while BUSY is set and STOPPED is not, with the logs against the model.
   * - ``test_status_timing_stimulus``
     - No simulator. The five cells of the early abort case lie on five rows
       and five IOs of collar 5, one more than its spares, and the model
       finds the memory irreparable. The read that fails the fifth cell
       comes late enough that the latest CTRL write which must still count
       completes at least three cycles after the CMD write. On collar 11 the
       second DIAG fail is read before the first can return, the first stop
       at STOP_N 1 falls on the first fail with no later fail issued before
       it, and the log predicted for every resume point up to the last
       issue holds the first two entries.

4.14 Commands, microcode and must-repair lines
----------------------------------------------

``test_commands.py``, ``test_microcode.py``, ``test_must_repair.py`` and
``test_mutant_kills.py`` run on the test build. Expected OPs, statuses, file
words and spares come from the model, and the RRF_CMD limits from
``hmb_model.fuse.rrf_write``. The cases are listed below.

.. list-table:: Command, microcode and must-repair tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``unknown_opcodes``
     - Opcodes 0 and 9 to 15 while idle, then, during a March C on the
       1K-word collar 6, the same opcodes and TEST, REPAIR, DIAG, LOAD,
       FUSE_SENSE, FUSE_PROG and RESUME. Each sets ERROR.CMD and leaves BUSY
       as it was. The march still matches the plan, collar 6 ends PASS and
       CNT_PASS reads 1.
   * - ``rrf_cmd_beyond_memory``
     - 14 RRF_CMD writes over APB on each of collars 1, 2, 3, 4, 5, 8 and 13:
       valid spares below, at and far beyond the row count and the width,
       invalid fields beyond them, one spare beyond among valid ones, values
       between the two limits as a row and as a column, and a cleared word.
       No write gets PSLVERR, ERROR.CMD is set exactly when the model
       refuses the write, and the word and fresh flags read back equal the
       model's. A LOAD of the last row and IO of every memory then ends
       with REPAIR_DONE and no error, and the SRAM ports show the remap.
   * - ``first_element_kinds``
     - TEST on collars 0, 1, 8 and 14 (read latency 1 to 3, column-mux 1 to
       8, one with row twist) with twelve programs. They start with a
       pause, a zero pause, a looping zero pause or an element that loops
       on itself, hold a looping zero pause second or last, end in a zero
       pause, or hold one element, one pause or one zero pause only. Every OP and status
       against the model.
   * - ``full_store``
     - Sixteen elements without a ``last`` bit, with a loop from element 9
       back to element 6 and a stuck-at cell on collar 8, run to element 15,
       then the same program with ``last`` on element 15. Every OP and
       status against the model.
   * - ``chained_zero_loops``
     - Four programs in which a looping zero pause reaches another one
       (directly, across a skipped pause, through a loop target, and as the
       first two elements). TEST and REPAIR are each refused with ERROR.CMD
       and BUSY low, and collar 0 stays NOT_TESTED. The same store with the
       second pause no longer looping then runs against the model.
   * - ``must_repair_lines``
     - REPAIR with March C on collars 9, 4, 5, 2 and 13 at once. IOs fail on
       several rows and rows on several bits, so that columns and rows turn
       must-repair over the spares of the other kind, beside single cells.
       Status, CNT_REPAIR, CNT_IRREP and CNT_PASS against the model, and
       every collar not enabled NOT_TESTED. A REPAIRED memory must hold a
       file word that covers every faulty cell with the minimum number of
       spares and no fresh flag, pass in the model with that word, and show
       the planned march and retest.
   * - ``early_abort_stop``
     - Collar 4 with four rows of two failing bits, which its spares cannot
       repair, and collar 2 with a repairable map, under REPAIR without and
       with CTRL.ABORT_STOP. Without it both marches run to the end. With it
       collar 4 is IRREPARABLE before the end of its march, its OPs up to
       the stop match the plan, and collar 2 is REPAIRED as before.
   * - ``enable_write_mask``
     - 30 ENABLE writes with fixed and random data and byte strobes over the
       eight words. Every read back, and a last read of all eight words,
       equals the bytes written merged over the bytes kept, with no bit at
       or above the collar count.

4.15 Sweep build
----------------

The sweep build has 256 collars, 1,024 fuse records and one SRAM model per
collar. Collars 0 to 20 hold one pair each of distance (0 to 6) and read
latency (1 to 3), which ``test_pairs.py`` checks first. ``test_pairs.py`` and
``test_fuse_cut.py`` run on it under ``make test-load``, outside the
regression, with a power-on limit of 60,000 cycles. The model carries no
line coverage, and ``make coverage`` does not count these runs. The cases
are listed below.

.. list-table:: Sweep build tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``march_c_pairs``
     - March C on each pair collar alone, with the microcode, ENABLE and
       BUDGET writes before CMD in three orders in turn and BUDGET changed
       at every run. Every OP against the plan on its cycle, no OP at
       another collar, status PASS, and the overhead ``t1 - t0 + 1 - 11N``
       from the CMD write to the last OP at most 16 cycles. The overhead is
       printed for every pair and for the worst one.
   * - ``attribution_pairs``
     - One REPAIR of the 21 pair collars. Each holds a stuck-at cell that
       fails the last read before a direction reversal and a word with as
       many stuck bits as the memory has spare IOs. Every memory must be
       REPAIRED (CNT_REPAIR 21) with a word that covers its cells with the
       model's minimum on the lowest spare indexes, without fused or fresh
       flags, and that passes in the model. The march and the retest match
       the plan, and functional accesses show the remap.
   * - ``fuse_cut_early_pulses``, ``fuse_cut_late_pulses``
     - A row spare of collar 0x93 (spare 1, row 0x5A3), whose record has 15
       1 bits, programmed on a blank array with ``rst_n`` low from the cycle
       after pulse n, for n from 1 to 8 and from 9 to 15. The pulses up to
       the cut follow the model's program order with the timing of
       interface 12.4 and full length, and an ID read in the first cycle
       after the reset returns the ID. The cut record reads back bad at the
       next sense (NEXT 1, BAD 1, ERROR.FUSE) and no collar takes its spare.
       The file of all 256 collars equals the model's. The spare is then
       programmed again at NEXT, with pulses, verify senses, array, file
       word, NEXT, ERROR and IRQ.DONE against the model, and a further
       power-on applies it fused. A cut after the last pulse leaves a whole
       record, which the model takes as valid.
   * - ``fuse_full_array``
     - 1,024 random valid records preloaded. The sense gives NEXT 1,024 and
       no bad record, and FUSE_PROG of a fresh spare of collar 0x93 gives no
       pulse and sets ERROR.FUSE, as the model's program does.

4.16 Unit benches
-----------------

Each unit bench builds its units in a harness of its own under Verilator
with assertions on, and checks them from cocotb against a Python reference.
The benches carry no coverage and are part of ``make test``. The repair storage bench is described in section
4.7, and the others are listed below.

.. list-table:: Unit benches
   :header-rows: 1

   * - Bench
     - Units
     - Reference
     - pytest items
   * - ``dv/units/collar/test_collar.py``
     - Seven collars of six geometries with a behavioural SRAM each
     - Cycle model of the collar (``collar_model.py``)
     - ``test_collar_unit``
   * - ``dv/units/collar/test_tbus.py``
     - Test bus of the test build
     - Lane and fail latencies per distance
     - ``test_tbus_unit``
   * - ``dv/units/collar/test_round_trip.py``
     - Test bus with the sixteen collars of the test build
     - Latencies from the build table
     - ``test_round_trip_unit``
   * - ``dv/units/ra/test_ra.py``
     - RA1 slices and RA2 on a table of 32 collars of its own
     - ``hmb_model.ra.solve``, exhaustive search
     - ``test_ra_bench[directed]``, ``test_ra_bench[maps]``,
       ``test_ra_nrr``
   * - ``dv/units/ram/test_ram.py``
     - RAM wrappers, 13 single-port and 7 one-read one-write geometries
     - Python array per wrapper
     - ``test_ram[array]``, ``test_ram[macros]``
   * - ``dv/units/seq/test_seq.py``
     - ``hmb_seq`` with the fail log ``hmb_flog``
     - Microcode expansion and loopback collar (``seq_model.py``)
     - ``test_seq``, ``test_seq_zero_pause_chain``,
       ``test_seq_ram_macros``
   * - ``dv/units/sched/test_sched.py``
     - ``hmb_sched`` with a run time count of 6 bits (``CYCLE_W``)
     - Cycles counted by the bench from the acceptance to ``run.done``
     - ``test_sched``

The scheduler bench narrows the run time count to 6 bits, so that it
saturates after 64 cycles. LOAD, FUSE_SENSE and FUSE_PROG end on the
``load.done`` and ``fuse.done`` pulses that the bench drives, and a TEST with
no memory enabled ends by itself. RUN_CYCLES must equal the number of cycles
from the acceptance cycle to the ``run.done`` cycle while that number is below
63, and read 0xFFFF_FFFF from 63 on, because the all-ones value of the narrow
count reads as all ones. Lengths of 62 to 65 cycles and up to 261 cycles are
run, each followed by a short command that must read its own length. BUSY,
``run.done``, the load and fuse start pulses and ``cmd_err`` are checked in
every cycle. RUN_CYCLES must hold its value while idle and over refused
commands, also over a LOAD refused in the middle of a long command.

The collar bench compares the SRAM port, the fail words, ``func_busy``,
``func_rdata`` and ``chain_so`` of every collar with the model in every
cycle. Its cases, and those of the two test bus benches, are listed below.

.. list-table:: Collar and test bus bench tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``test_backgrounds``
     - Every background and data value on every collar, with exact
       latencies.
   * - ``test_background_values``
     - Written words against hand-computed patterns for two geometries.
   * - ``test_read_latency``
     - A failing read returns its fail word ``3 + read_lat`` cycles after
       the OP.
   * - ``test_stuck_faults``
     - Stuck-at cells give fail words with the faulty IOs.
   * - ``test_row_repair``
     - Row spares take the accesses of their row and the higher index wins,
       in test and functional mode.
   * - ``test_column_repair``
     - Spare IOs take the data and mask of their IO and replace it on
       reads.
   * - ``test_column_winner_fault``
     - A stuck cell on the winning spare IO is reported on the repaired IO.
   * - ``test_functional_blocking``
     - ``func_busy`` covers ``repair_done`` low and the whole test, and
       blocks functional requests.
   * - ``test_chain_segment``
     - The repair register shifts toward ``chain_so`` and returns its old
       content.
   * - ``test_end_after_fail``
     - END follows the last read's fail word in the next cycle.
   * - ``test_random_traffic``
     - Random images, faults, sessions and functional traffic against the
       model.
   * - ``test_shared_geometry``
     - Two collars of one geometry answer only their own ID and return it.
   * - ``test_reset_mid_session``
     - A 2-cycle reset in the middle of a session, with random images
       loaded. ``func_busy`` is high and no request reaches the SRAM during
       it, and a functional write in the first cycle after it reaches the
       SRAM with no spare selected.
   * - ``test_short_reset``
     - One reset cycle, then sessions started at once on every lane arrive
       intact, with no stray command or fail word.
   * - ``test_latency_per_distance``
     - Every collar gets its lane ``1 + d`` cycles later and returns fails
       ``d + 3`` cycles later.
   * - ``test_leaf_sharing``
     - Collars of one leaf follow different lanes at once, back to back.
   * - ``test_round_trip``
     - The sixteen collars in two groups of eight on shuffled lanes. An OP
       reaches the SRAM port ``3 + d`` cycles after the lane, and its fail
       returns ``2d + read_lat + 7`` cycles after the lane.

The RA bench feeds fail words into eight slots on its own table of
workload (256 rows by 64 IOs), small, 144-bit, 16K-word, 1K-word and
row-spare-free collars, with the file word before each run. For every run it
requires one report and one release, no change to a spare that was valid
before, and the status of the exhaustive search (PASS, REPAIRED or
IRREPARABLE, PASS or FAIL in TEST mode). A REPAIRED memory must get new
spares inside the memory that cover every cell with the minimum number,
placed right above the highest valid spare of each kind (interface
specification 10.3), with must-repair lines first. A TEST run must write
nothing. ``test_ra_bench[directed]`` runs the first ten cases below and
``test_ra_bench[maps]`` the next three, and ``test_ra_nrr`` runs the last
(``make nrr``).

.. list-table:: RA bench tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``spare_column_count``
     - A word with as many failing bits as spare IOs and one with one more,
       with all, some and no row spares left, on the workload and 144-bit
       memories, including every IO of a 144-bit word.
   * - ``must_repair_over_stored_cells``
     - A row or column turned must-repair by count or by word over cells
       already stored, bits in a must-repair column not counted and words
       in a must-repair row dropped.
   * - ``last_fail_before_end``
     - A fail on the last read just before END on eight memories, clean
       memories back to back after them, and a fail with END in the next
       cycle.
   * - ``dr6_must_repair_drops_cells``
     - One row and one column spare with cells (0,3), (1,3) and (5,7), a
       bit line of five cells with seven scattered cells in both orders,
       and the same with an eighth cell, which is irreparable.
   * - ``dr7_full_store_then_promotion``
     - 32 stored cells, then a fail that turns a stored row, a stored column
       or nothing must-repair.
   * - ``extra_entry_published``
     - A word that inserts into the extra entries while the store holds 30
       cells, with 31 cells in the map.
   * - ``early_abort_and_halt``
     - With ABORT_STOP, more pivots than spares left raise the halt, on
       nine pivots, on two pivots with one row spare left and on three IOs
       of a memory without row spares. Eight pivots on eight spares, and
       nine pivots without ABORT_STOP, raise no halt.
   * - ``reset_mid_run``
     - A reset with every slot busy, then 40 random memories from the first
       cycle after it with file read stalls and a read latency of 5.
   * - ``run_modes``
     - TEST reports PASS or FAIL and writes nothing. RETEST and REPAIR with
       spares already in the word add new spares beside them.
   * - ``column_mux_positions_merge``
     - Fails on one IO of a row at several column-mux positions count as
       one cell, and rows split over positions, on the 1K-word and 16K-word
       memories.
   * - ``random_maps``
     - 1,500 random clustered maps (``HMB_RA_MAPS``) in every mode with
       random file words and stalls, against the exhaustive search.
   * - ``dense_maps``
     - 750 maps of many fails on a few rows and IOs, back to back, with
       stalls, to stress RA1 forwarding.
   * - ``report_latency``
     - 16 memories whose repair needs 7 or 8 spares and no single cell, and
       a 1K-word memory with early fails only and with a fail on the last
       read. The report must come at most 1,024 cycles after the last fail
       on the 16 memories, and after END on the 1K-word memory.
   * - ``normalized_repair_rate_run``
     - 20,000 workload maps (``HMB_NRR_MAPS``). The normalized repair rate
       over the maps that the exhaustive search repairs must be at least
       99.9%, and ``build/ra/nrr.txt`` holds the summary.

The RAM bench writes every word of every wrapper once in a shuffled order,
then drives random reads and writes with random enables, for at least 4,000
cycles in all. Every read is compared with the wrapper's array, and every
wrapper must have at least 200 reads checked. A read
of a one-read one-write wrapper at the address written on the same edge must
return the old word. ``test_ram[array]`` runs the behavioural arrays and
``test_ram[macros]`` the build with ``HMB_RAM_MACROS``, which maps every
geometry of 2,048 bits or more onto the platform macro models.

The sequencer bench expands the microcode in Python into the lane word of
every cycle from SELECT to END, and a loopback collar returns fails for
chosen reads after a delay drawn from a range set by each test. Its cases are listed below.
``test_seq`` runs every case but ``test_zero_pause_chain``, which is
``test_seq_zero_pause_chain``, and ``test_seq_ram_macros`` runs the same
cases as ``test_seq`` with the tag history and the fail log in register file
macros.

.. list-table:: Sequencer bench tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``test_store_readback``
     - Store words read back as written, reserved control bits as zero.
   * - ``test_store_masked_write``
     - A write with some byte strobes low keeps those bytes of the stored
       word, and the readback follows the address one cycle later.
   * - ``test_march_table``
     - Every algorithm of the march table, exact sequence and cycle count.
   * - ``test_orders_and_backgrounds``
     - Both orders and directions, every background, reversals with no gap.
   * - ``test_single_word``
     - Single-word and single-row memories with one-operation elements.
   * - ``test_loops_and_pauses``
     - Loops with one counter, ``loop_to`` clamping, pauses of exact length.
   * - ``test_zero_pause_and_no_last``
     - A zero-length pause issues nothing, and a program without ``last``
       stops at element 15.
   * - ``test_zero_pause_single_word``
     - Zero-length pauses between one-cycle elements cost no cycle.
   * - ``test_zero_pause_loop``
     - A zero-length pause that loops, between one-cycle elements.
   * - ``test_back_to_back``
     - Several memories per slot in turn, all slots at once, staggered
       starts.
   * - ``test_fail_attribution``
     - Dense fails at varied delays keep their history entry.
   * - ``test_tag_errors``
     - Unknown tags, a wrong collar and stale fails are dropped and flagged.
   * - ``test_abort``
     - Abort in mid-element ends every active lane once, and the fails are
       still attributed.
   * - ``test_halt``
     - A halt ends one slot while the others run to completion.
   * - ``test_full_depth``
     - 16K-word memories in both orders, with the counters over their full
       range.
   * - ``test_random_programs``
     - Random programs on random geometries against the expansion.
   * - ``test_table_ready``
     - A start in the first cycle with ``uc_ready`` high runs the new
       program.
   * - ``test_stop_resume_points``
     - Stops at an element boundary, a direction reversal, inside a loop and
       in a pause resume with the exact sequence, tags and attribution.
   * - ``test_stop_every_item``
     - A stop before every issue cycle of a short program with loops, pauses
       and one-cycle elements, END included.
   * - ``test_stop_end``
     - Abort and halt of a stopped or draining slot send END. A stop after
       END is ignored, and a stop in the first operation cycle holds before
       it.
   * - ``test_stop_other_slots``
     - A stopped slot 0 leaves the other slots running, and back-to-back
       memories on slot 0 each restart the stop.
   * - ``test_zero_pause_chain``
     - ``uc_program_ok`` is low exactly for programs in which a looping
       zero-length pause reaches another one, and the allowed programs
       around that rule run without a gap between one-cycle elements.
   * - ``test_ready_next``
     - ``uc_ready_next`` rises exactly one cycle ahead of ``uc_ready`` after
       every store write, and ``uc_program_ok`` is final when it rises.
   * - ``test_flog_stop_resume``
     - The log stops slot 0 on the STOP_N-th fail, holds every fail of the
       drain, reads back in arrival order and restarts at every resume.
   * - ``test_flog_limits``
     - STOP_N above 96 stops at the 96th fail, STOP_N 0 never stops and a
       full log counts drops. The log keeps the fails of every memory of a
       run, and the stop count restarts with each memory.

4.17 Model tests
----------------

``dv/model/test_model.py`` checks ``hmb_model`` itself without a simulator,
against hand-computed values, an independent search or ``zlib``. ``make
test-model`` runs it. Its tests are grouped below.

.. list-table:: Model tests
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Checks
   * - Microcode
     - Known UC_OPS and UC_CTRL words of four elements, encode and decode of
       500 random elements, parsing with spacing and modifiers, a program
       that stops at ``last``, and the image files of ``dv/tests/cases``
       equal to the algorithm table.
   * - March expansion
     - OP counts of every algorithm on six collars with one OP per cycle,
       row-fast and column-fast order in both directions, every operation
       of an address before the next address, scrambling as a permutation
       of the addresses on all 16 collars, a row twist by hand, the four
       backgrounds by hand, pause gaps, loops and a ``loop_to`` above its
       element.
   * - Faulty memory
     - Every algorithm passes on a fault-free memory. Stuck-at, transition,
       coupling and decoder faults fail the reads worked out by hand under
       March C. Row and column repair, the higher spare index winning, a
       faulty spare row at its column-mux position and a spare IO inside a
       spare row.
   * - Repair analysis
     - Textbook maps with known solutions, the cover check, and 400 random
       maps on which the search and a search over all subsets agree. The
       early abort of RA1 by hand (pivots, a must-repair row with no spare
       row left, a spare column taken by one IO, a full store), and on 400
       random fail sequences every abort other than a full store leaves
       cells that the search cannot repair.
   * - Repair rounds
     - PASS and a one-round repair, a must-repair row whose first spare
       rows are faulty up to the round limit and beyond it, and rounds that
       start from valid spares in the word.
   * - Spare order
     - The spares left of a kind lie above the highest valid one and below
       the descriptor's count. New lines fill them from the lowest up, a
       row spare below a valid one stays free, lines that do not fit leave
       the memory irreparable with nothing written, and a faulty spare row
       3 above free row spares is repaired with column spare 0.
   * - ABORT in REPAIR
     - The file after an ABORT, by hand. A memory that the command wrote
       spares for and that was not retested loses exactly its fresh
       spares, while a memory not written and one that passed its retest
       keep their words and fresh flags.
   * - Workload
     - Repair rate and normalized repair rate, the Polya-Eggenberger
       distribution's sum, mean and zero term, and 300 fault maps that are
       reproducible, inside 256 rows by 64 IOs and near the expected mean.
   * - Fuse records
     - Known record words and 64 records against an encoder written from
       the bit string. A set zero bit, a wrong 0-bit count or a missing
       marker makes a record bad, all zero is blank. A record cut after any
       number of its pulses is bad, and one with one, two or three 1 bits
       missing is bad.
   * - RRF_CMD limits
     - Words at and inside the row and IO limits are taken with their flags,
       and words with a valid spare beyond them are refused and leave the
       word unchanged.
   * - Chains
     - The chain CRC equals ``zlib.crc32``, an unbroken load leaves every
       image in place and returns the old content and header, and a link
       held at the opposite of one bit fails the check while that bit must
       still leave the tail and leaves a wrong image once it is new content.

4.18 Command acceptance edges
-----------------------------

``test_busy_edges.py`` checks the acceptance and refusal of commands of
interface 5.1 where two writes meet, where a command waits for the
microcode tables, during the power-on sequence, at the end of a run and at
the edges of a DIAG stop, and for the CMD values that name no command. It
uses the ``busy`` and ``irq`` monitor of ``test_status_timing.py``. A TAP
write is placed against an APB write by starting the APB setup phase a given
number of ``clk`` cycles after the TAP scan enters Exit1-DR, one cycle apart
per run. The cycle ``T`` in which the TAP write completes is taken from the
rise of ``busy`` for the TAP write alone.

A CMD write gets a wait state, and so cannot complete, in the cycle after
the previous CMD write completes (interface 4.1). An APB CMD write whose
access phase starts in ``T`` must therefore complete in ``T + 2``, and every
other one in the cycle after its access phase starts. Both TAP cases check this for every placement. The refusal of
a command judged against the one cycle of BUSY of an ABORT while idle
therefore cannot be produced with one write on each port, and its check
runs only if a TEST completes in ``T + 1``.

The DIAG cases take ``f`` as the first cycle in which a STATUS read
completing in it returns STOPPED set, found by polling STATUS in three runs
shifted by one cycle. Interface 15.2 judges RESUME in the cycle its write
completes and puts the stop in force from two cycles before ``f``. A RESUME
completing in ``f``, ``f - 1`` or ``f - 2`` is therefore taken, and one
completing in ``f - 3`` meets no stop and is refused.

A command held for the microcode tables has ``busy`` set while it is held,
so for a held TEST that the microcode rule refuses, the hold end ``h`` is
taken as the last cycle of its ``busy``. A CMD write that follows the held
command waits through ``h + 1`` and so completes in ``max(t0 + 3, h + 2)``,
where ``t0 + 3`` is the earliest completion of a second APB write.

The cases are listed below.

.. list-table:: Command acceptance edge tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``tap_abort_beside_apb_test``
     - ABORT over the TAP and TEST over APB from ``T - 5`` to ``T + 5``. A
       TEST completing in ``T`` or earlier runs first and the ABORT ends it
       (NOT_TESTED, no ERROR.CMD), and a later TEST runs whole after the
       one-cycle ``busy`` of the ABORT, with ``irq`` low until the TEST
       ends. Each APB write completes in the cycle the CMD wait gives.
   * - ``tap_load_beside_apb_test``
     - LOAD over the TAP and TEST over APB in adjacent cycles and in one
       shared take cycle. The first to complete runs, with ``busy`` rising
       in its write cycle, and the other sets ERROR.CMD. Each APB write
       completes in the cycle the CMD wait gives.
   * - ``microcode_and_command_across_ports``
     - A UC_CTRL write over one port and TEST over the other, 24 placements
       each way. Either the microcode write is refused and the old march
       runs, or it is taken and the new march runs, and the outcome switches
       once.
   * - ``second_command_while_held``
     - LOAD, opcode 9, RESUME, ABORT or an idle-only BUDGET write right after
       a TEST held behind a microcode write. The TEST is held for at most
       four cycles after ``t0`` and the second CMD write also waits in the
       cycle after the hold, so it completes by ``t0 + 6``. ``busy`` and
       ``irq`` follow the TEST.
   * - ``microcode_rule_at_the_write``
     - TEST against a program that breaks the looping-pause rule. ``busy``
       stays low and ERROR.CMD is set two cycles after ``t0``. A last
       microcode write that makes the program valid lets the held TEST run.
       One that makes it invalid gives ``busy`` from ``t0`` to ``h``, with
       ``t0 < h <= t0 + 4``, ERROR.CMD clear in ERROR reads taken up to
       ``h + 1`` and set from ``h + 2``, the cycle after ``busy`` falls, no OP and no IRQ.DONE, and a second TEST
       completes in ``max(t0 + 3, h + 2)``.
   * - ``power_on_abort_resume``
     - ABORT and RESUME in the clear pass, in the chain load, in the load end
       and in load end + 1. The sequence keeps its length, clears the repair
       register file and loads zero images. Each RESUME sets ERROR.CMD, each
       ABORT leaves it clear, and IRQ.DONE stays clear.
   * - ``idle_commands_change_nothing``
     - ABORT, RESUME and opcode 9 while idle after a DIAG leave the status,
       IRQ.DONE, counters, RUN_CYCLES, fail log and repair registers
       unchanged, with ``irq`` low, and a TEST written right after each runs.
   * - ``abort_at_the_end``
     - ABORT completing in ``end - 1``, ``end`` and ``end + 1`` of a TEST,
       never refused, with the result kept where the TEST has ended. In
       ``end`` it holds ``busy`` one cycle longer, so ``busy`` falls in
       ``end + 1``, while ``irq`` keeps its place after the run and rises in
       ``end + 1``. In ``end + 1`` it is ignored, with ``busy`` high in that
       cycle alone.
   * - ``abort_stop_per_memory``
     - CTRL.ABORT_STOP changed at ``t0 + 1500`` in a REPAIR of collars 5 and
       6, between their early aborts. Each memory follows the value in force
       when its own early abort is detected.
   * - ``unknown_opcodes_in_states``
     - Opcodes 10 to 15 while idle hold ``busy`` in ``t0`` alone, set
       ERROR.CMD by the read taken in ``t0 + 2`` and leave ``irq`` low.
       Written 20 cycles into a TEST, each sets ERROR.CMD by the read taken
       two cycles after it and leaves the march, its end and ``irq`` as in an
       undisturbed TEST.
   * - ``resume_at_the_stop_edges``
     - DIAG of collar 0 with one SA1 cell and STOP_N 1. RESUME completing in
       ``f`` is taken and one completing in ``f - 3`` is refused with
       ERROR.CMD, the slot staying stopped. A second RESUME completing in the
       cycle after the first STATUS read with STOPPED clear is refused.
       Opcodes 10 to 15 at the stop set ERROR.CMD and leave the slot
       stopped. Every run is resumed to its end and its stops, logs and OPs
       are checked against the model.
   * - ``resume_two_before_stopped``, ``resume_one_before_stopped``
     - The same DIAG with RESUME completing in ``f - 2`` or ``f - 1``, in
       which the stop is already in force. It is taken, the run goes on from
       the stop point, ERROR.CMD stays clear, and the run is then checked to
       its end as above.

4.19 Specification probes and limits
------------------------------------

``test_spec_probes.py`` and ``test_limits.py`` were written from the
interface specification and the top-level ports alone, each case on one
rule that no earlier test checked. Both run on the test build's model and
take their expected values from the specification and the reference model.
Their cases are listed below.

.. list-table:: Specification probes and limit cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checks
   * - ``unmapped_and_read_only``
     - PSLVERR on every unmapped word and on writes to read-only registers,
       with no register change, no command and no BUSY (4.1, 4.2).
   * - ``clk_reset_restores_registers``
     - Every register, the microcode store, the file, the fail log and the
       collar images at their reset values after ``rst_n`` alone (3, 4.2).
   * - ``refused_program_changes_nothing``
     - TEST, REPAIR and DIAG refused by the microcode rule change no status,
       counter, log, word or image (7.2, 5.1).
   * - ``nothing_to_start``, ``repair_with_nothing_repaired``
     - Runs with nothing enabled, every memory over BUDGET, or no memory
       repaired end with IRQ.DONE, correct counters and RUN_CYCLES and no
       file write or chain load (5.1 to 5.3).
   * - ``irq_pin_and_clear_bits``, ``access_while_busy``
     - The ``irq`` pin, write-one-to-clear bits on strobed bytes only, and
       the registers served and refused while BUSY (2, 4.1, 4.2, 15.3).
   * - ``repair_from_a_start_word``
     - New spares right above the highest valid one of each kind, a free
       row spare below a valid one left unused, and valid fields beyond the
       descriptor's spare counts leaving every spare of the memory free
       (10.1, 10.3), against the model.
   * - ``rrf_write_right_before_repair``, ``rrf_write_before_empty_run``
     - An RRF_CMD write 3 to 10 cycles before REPAIR or TEST, with and
       without enabled memories: spares left from the new word and a start
       overhead of at most 16 cycles (6.5, 11.1).
   * - ``fuse_prog_beyond_spare_counts``
     - FUSE_PROG programs only the memory's own spares and FUSE_SENSE merges
       into the present file (12.3, 12.4).
   * - ``rrf_cmd_absent_collar``
     - RRF_CMD read and write with RRF_ADDR at or above the collar count are
       refused with ERROR.CMD and leave every word unchanged (4.2, 11.1).
   * - ``first_start_after_skip``, ``first_start_after_three_skips``
     - Memories skipped for their weight take no place in the first batch,
       so the memory behind them starts within 16 cycles (5.2, 6.5).
   * - ``abort_at_report``
     - ABORT completing in each cycle around a memory's report, with every
       result counter equal to the number of memories in its status (4.2,
       5.5).
   * - ``abort_keeps_unrepaired_word``
     - REPAIR of collar 2 from a word with two fresh spares, ended by ABORT
       in t0 + 200, before the march reads its stuck cell. The memory is
       NOT_TESTED, its word and fresh flags read back as written, the chains
       hold them, and a TEST shows spare row 0 and spare IO 0 in use at the
       SRAM port (5.5, 9.2, 9.3).
   * - ``abort_after_failing_read``
     - The same REPAIR with a stuck-at-1 cell at address 0, which March C
       fails early in its second element, ended by ABORT in t0 + 400, at
       least 32 cycles after the first failing read that the model gives.
       The memory is NOT_TESTED, its word and fresh flags read back as
       written, the chains hold them, and a TEST matches the model OP by OP
       with both spares applied (5.5).
   * - ``abort_after_repair_write``
     - The same REPAIR beside collar 6, which has fresh spares and is still
       testing, ended by ABORT once collar 2 reads REPAIRED and in every
       cycle from collar 2's last OP to its report. Collar 2 keeps its word
       or loses every fresh spare and never keeps a new spare, collar 6 and
       a collar not enabled keep their spares and fresh flags, and the
       chains hold the file (5.5).
   * - ``faulty_spare_above_free``
     - REPAIR of collar 0 whose only valid spare is row spare 3 while spare
       row 3 has IO 0 stuck. The cell takes column spare 0, no row spare
       below spare 3 is written, the memory is REPAIRED and a following
       TEST passes (9.2, 10.1, 10.3).

5. Invariants
=============

The invariants below are checked in every test where they apply.

* No fail is dropped. ERROR.TAG and CNT_TAGERR stay zero at the end of every
  test.
* No fail is attributed to a wrong address. The memory's status and repair
  agree with the model's fails and exhaustive search.
* No memory is reported REPAIRED with a faulty cell of the model left
  uncovered by its repair register file word.
* The repair loaded into a collar equals its repair register file word, as
  seen at the SRAM port in functional mode. In the random regression, the
  fuse tests, the power-on test and ``end_to_end_repair`` the repair
  registers of every collar also equal the image of the file word and of
  the model's word after every load.
* TEST never writes the repair register file.
* The SRAM models see no access outside the array and no write on a bit that
  the memory does not have.

The random regression and the fail stress check these invariants after every
step, together with the checks of section 4.8.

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

The crosses below leave out bins that cannot be reached, each for the reason
given.

.. list-table:: Bins left out
   :header-rows: 1

   * - Cover point
     - Bins
     - Reason
   * - ``top.memory.status_x_command``
     - REPAIRED and IRREPARABLE after TEST, FAIL after REPAIR
     - TEST makes no analysis and reports PASS or FAIL, and FAIL is a TEST
       status only (interface specification 5.1 and 5.4).
   * - ``diag.stop.read_lat_x_distance``
     - The 11 pairs of read latency and distance that no collar of the test
       build has
     - DIAG runs on the test build, whose descriptor table holds 10 of the 21
       pairs. The sweep build has every pair, but its 256-collar model runs
       only under ``make test-load``, outside the regression and its
       coverage. The bins are computed from the table, so a pair added to it
       returns.
   * - ``diag.scenario.kind_x_n``
     - ``design_review`` with STOP_N above 96
     - The review case places its fails in up(r0,w1) of March C with
       stuck-at cells, one fail each, and an SRAM model holds 16 faults.

7. Design Review Cases
======================

The design review cases covered at the top level are listed below.

.. list-table:: Design review coverage
   :header-rows: 1

   * - Case
     - Tests
   * - R-1
     - ``design_review``, ``stop_boundary``, ``stop_reversal``, ``stop_loop``, ``stop_pause``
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
     - ``end_to_end_repair``, ``abort_and_commands``, ``abort_repair_third_round``
   * - R-13
     - ``tap_resets``, ``tap_reset_mid_march``
   * - R-14
     - ``fuse_cut_early_pulses``, ``fuse_cut_late_pulses``
   * - R-15
     - ``tap_registers``
   * - R-16
     - ``rrf_cmd_beyond_memory``, ``tap_rrf_cmd_beyond_memory``
   * - R-17
     - ``march_c_pairs``, ``attribution_pairs``
   * - R-18
     - ``every_read_fails``, ``worst_pairs_enable_last``, ``march_c_every_collar``, ``march_c_full_depth``, ``slots_and_budget``
   * - R-19
     - ``march_c_every_collar``, ``fail_attribution``
   * - R-20
     - ``fuse_cut_early_pulses``, ``fuse_cut_late_pulses``, ``fuse_full_array``
   * - R-21
     - ``test_tap_first_access``, ``tap_power_on_request_high``, ``tap_resets``
   * - R-22
     - ``test_power_on_initial_state``
   * - R-26
     - ``uc_store_readback``
   * - R-28
     - ``test_top.py``, ``test_stress.py``, ``test_diag.py``
   * - R-30
     - ``early_abort_stop``, ``abort_stop_timing``, ``diag_stop_status``, ``power_on_busy``
   * - R-32
     - ``command_in_last_busy_cycle``, ``command_in_first_idle_cycle``, ``command_at_first_idle_read``, ``command_before_first_idle_read``
   * - R-34
     - ``microcode_rule_at_the_write``, ``abort_at_the_end``, ``power_on_abort_resume``, ``second_command_while_held``, ``idle_commands_change_nothing``
   * - R-35
     - ``resume_at_the_stop_edges``, ``resume_two_before_stopped``, ``resume_one_before_stopped``
   * - R-36
     - ``rrf_cmd_absent_collar``
   * - R-37
     - ``first_start_after_skip``, ``first_start_after_three_skips``
   * - R-38
     - ``abort_at_report``
   * - R-39
     - ``repair_from_a_start_word``, ``fuse_prog_beyond_spare_counts``
   * - R-40
     - ``rrf_write_before_empty_run``, ``rrf_write_right_before_repair``
   * - R-42
     - ``early_abort_diag``, ``early_abort_diag_resume``
   * - R-49
     - ``abort_keeps_unrepaired_word``, ``abort_after_failing_read``, ``abort_after_repair_write``
   * - R-50
     - ``faulty_spare_above_free``

R-4 to R-7 and R-11 are also covered on the redundancy-analysis bench, R-7
there alone. The cases of R-14, R-17 and R-20 run on the sweep build under
``make test-load``. R-9, R-10, R-25 and R-27 are covered by synthesis runs, R-23
and R-24 by ``make elab`` and the gate-level runs, and R-29, R-31, R-33 and
R-44 to R-48 and R-51 by layout runs. R-13 is also covered by the formal proof of the
crossing. R-43 is covered on the scheduler unit bench.

8. Mutants
==========

The mutants are one-line faults in the RTL. They are drawn by
``dv/mutants/draw.py`` into ``dv/mutants/mutants.csv``, whose rows are
deliberate test bugs. A mutant is applied only to a copy of the repository
and never switched into the product. The verdicts are recorded in the mutant
results (``dv/mutants/results.rst``).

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
copy does not build. M01, M11, M12, M14 and M27 left because the runner no
longer found their lines. Each came back as a new row (M51 to M55) that
carries its original fault on the line that now does the same job, and the
removed ids are not used again. Draws limited to the lines changed since an
earlier draw (``--since``) added M40 to M45 on the fuse record check and the
RRF_CMD refusal, M46 on the TAP acknowledge, M47 to M50 on the RAM wrappers'
macro mapping, M56 to M63 on the unit lines changed after that, M64 to M67 on
the rewritten walker step tables of the sequencer, and M68 to M71 on the
collar and the chain streamer after their area changes. M72 to M81 and M83
to M87 were drawn on the lines that the previous release changed in the
address generator, the scheduler's pick stage, RA1, RA2, the sequencer, the
register file and the test bus, and M88 to M92 on the lines that this release
changed in the RA1 halt, the scheduler's status, the controller's BUSY join
and the register file. M24 left when the microcode store was rewritten and
came back as M82. M30 left because the RA2 area change removed its line, and
no row restores it. The top-level controller has no unit file list, so its
files are candidates only when ``--only`` names them, which leaves a draw
without ``--only`` as it was. M93 and M94 were written by hand, with the
operator ``drop_term``, on the halt enable that DIAG masks and the saturating
cycle count of the scheduler. The table holds 86 rows.

The catching test of a row is the smallest test known to kill it, on a unit
bench where the unit has one, because a unit bench builds in a fraction of
the time of the top level.

8.2 Runs
--------

``make mutants`` runs ``dv/mutants/run.py`` on the whole table. The runner
writes one mutated copy of the checkout in which every row on an assignment,
an ``if`` condition or a port connection is placed behind a runtime selector
(``dv/mutants/switch.py``). The mutated line picks the new or the old text
with a ternary on ``hmb_mutant``, which is set at time 0 from the plusarg
``+HMB_MUTANT=<n>``, where n is the number of the row id and 0 selects no
row. Each test model is therefore built once for the whole table. A
statement that spans several lines is switched as a whole and written on its
first line, and its other lines are left empty, so that the line numbers
hold. A statement runs on where a line ends in an operator or leaves a
bracket open, or where the next line starts with an operator. A row on a
generate condition, a parameter value, a declaration or a function that a
parameter calls cannot be switched. It is applied as text to a copy of its
own (section 8.3), on the unswitched text of its statement, because a row
that shares a statement with a switched row would otherwise land on an
empty line or on the joined one. ``make mutants-text`` runs every row that way. A row applied as
text to a line that does not hold its old text ends the run with an error.

Every row test first runs on the mutated copy with selector 0. A test that
fails there kills nothing, and its rows are not run. Once a test has passed,
each of its rows runs it with its own selector (``HMB_PLUSARGS``) in run
folders of its own (``HMB_RUN_TAG``). The test runs under pytest with ``-x``,
a unit bench that runs several cocotb tests in one simulator stops at the
first that fails (``COCOTB_MAX_FAILURES=1``), and the run has a wall-clock
limit (``--timeout``, which ``make mutants`` sets to 3,600 s
through ``MUTANT_TIMEOUT`` because the limit also counts the wait for a job
slot, and ``--baseline-timeout``, 3,600 s, for the selector 0 runs, which
wait on each other's model builds).
``MUTANT_JOBS`` rows run at a time (2 by default), and their builds and
simulators share the ``HMB_JOBS`` job slots.

The RTL moves under the table as the units change. The line of a row is used
where its number still holds the row's text. Otherwise it is followed from the
commit that holds the row to the present file by a line diff that ignores
spacing, or found by its text where that text occurs once. A line found
neither way is gone.

A survivor is killed by a new test, proved equivalent, or waived with a
written reason in the results, and at most two rows are waived. A proof is an
eqy script ``dv/mutants/<id>.eqy`` that reads the unit through a flat-port
wrapper in ``dv/mutants/`` from ``gold/`` (the unmutated copy) and ``gate/``
(a copy with the row applied as text). The run proves every survivor that has
a script once all row tests have ended, each proof in one job slot with one
eqy process (3,600 s limit), because a row test that waits for a slot counts
against its own limit. ``make mutants-proofs`` runs the proofs of M04, M17,
M18, M19, M36, M47, M51, M53, M71, M78, M86 and M88 alone against the
checkout. A survivor without a proof is waived only if
``dv/mutants/waivers.csv`` lists it. The run prints a line for every row and
the counts, and it fails when a row has no verdict or survives without a
proof or a waiver.

The verdicts are listed below.

.. list-table:: Mutant verdicts
   :header-rows: 1

   * - Verdict
     - Meaning
   * - killed
     - The test failed on a check, including an assertion checker and the
       cocotb simulation-time limit.
   * - equivalent
     - The test passed, and the row's eqy script proved it.
   * - waived
     - The test passed, the row has no proof that holds, and
       ``waivers.csv`` lists it.
   * - survived
     - The test passed on the mutant, no proof holds, and no waiver lists
       it.
   * - build error
     - The textual copy does not build. The row leaves the table.
   * - line gone
     - The row's line is no longer in the RTL. The row leaves the table.
   * - time-out
     - The wall-clock limit was reached. This is not a kill.
   * - test error
     - The test stopped on something other than a failed check, such as an
       import error. This is not a kill.
   * - baseline fails
     - The test fails on the mutated copy with selector 0, so its rows were
       not run.

8.3 Builds
----------

A mutant model is built at Verilator ``-O1`` with the C++ compiler at ``-O1``
and without tracing (``HMB_VERILATOR_OPT``, ``HMB_COMPILER_OPT``). A textual
copy starts from copies of the models of the mutated copy
(``HMB_MODEL_SEED``). Verilator writes every C++ file again, and the build
gives each file whose content did not change its old time, so that make
compiles only the files holding the changed logic and links again. A fault
that changes no variable of the model recompiles a few of the 160 C++ files
of the test build. A fault that removes or adds a variable changes the model
header, which every file includes through the precompiled header, and then
every file is compiled again.

Where ``ccache`` is installed, the runner compiles through it
(``OBJCACHE=ccache``) with one cache in ``build/ccache`` unless
``CCACHE_DIR`` is set, and the copies' folder as base directory, so that
copies in different folders share objects. The models of a later run on the
same RTL, and every textual copy run again on it, then compile from the
cache. Verilator itself still runs for every copy.

The cost of a textual row is set by the top-level builds. Verilator takes
about 110 s on the test build at ``-O1``, and a full compile about 770 CPU
seconds. Verilator ``-O0`` takes about 45 s but keeps a class per module,
and a changed module header then compiles all 650 files of that model again,
so it is not used. The C++ compiler stays at ``-O1`` because a mutant that
hangs runs its test up to the watchdog, which took 146 s at ``-O0`` where the
unmutated test takes 12 s.

The times below were measured with ``make mutants`` before the runtime
selector was added, when every row ran in a textual copy of its own as
``make mutants-text`` does now. They were taken with ``dv/mutants/run.py -j
2`` at ``HMB_JOBS=2`` on a machine shared with other builds, so they are
coarse. A row's time covers its copy, build and test. The times of a whole
``make mutants`` run with the selector are given in section 7 of the mutant
results.

.. list-table:: Textual row run times
   :header-rows: 1

   * - Case
     - Setting
     - Time
   * - Top-level row, before
     - Verilator ``-O1``, C++ ``-O0``, no cache (M10, killed)
     - 279 s, of which 119 s Verilator and 146 s test up to the watchdog
   * - Top-level row, no header change
     - Verilator ``-O1``, C++ ``-O1``, ccache (M21, M37, M38)
     - 157 to 189 s
   * - Top-level row, header change
     - as above, every file compiled (M39)
     - 727 s
   * - Top-level row run again, warm cache
     - as above, every file a cache hit (M39)
     - 112 s
   * - Unit-bench row
     - as above (sequencer and test bus benches)
     - 49 to 169 s
   * - RA bench row
     - as above
     - 127 to 321 s
   * - Unmutated test build, cold cache
     - Verilator and 160 files compiled on two slots
     - about 9 min
   * - Unmutated test build, warm cache
     - Verilator, 160 cache hits and the link
     - 123 s (112 s of it Verilator)

9. Continuous Integration
=========================

``.ci/run`` checks the tools and runs the lint, elab, formal, test, coverage
and mutants targets from a clean clone. Lint, elab, formal, test and mutants
run at once, and coverage follows test, whose data it reports.
All of them take their slots from one make job server of ``HMB_JOBS`` slots
(the number of CPUs by default), so that lint and elaboration runs, proofs,
Verilator builds and simulators together stay within it. Lint, elab and
formal start first and hand their slots to the simulations as they end. With
more than four slots they run at once, and with four or fewer one after
another in a single slot, so that the model builds start at once. Test
and mutants start once the Python environment is built. The mutants target
is ``make mutants-kills`` with ``MUTANT_JOBS=4`` (section 8.2). It runs every
row with a kill on record as ``make mutants`` does and leaves out the rows
proved equivalent, whose proofs ``make mutants-proofs`` runs, and the waived
row. Its models are built without coverage. ``make mutants``, ``make
mutants-text``, ``make mutants-proofs`` and ``make synth`` are not part of
the CI.

9.1 Models
----------

``hmb_env.sim_build`` builds each Verilator model once per build folder and
shares it with every test that asks for it. Two requests share a model when
they name the same top, sources, file lists, build options and parameter
values, where a parameter passed at its default value counts as absent. The
models are kept in ``build/sim/models/<top>-<hash>``. The test builds
and the files they serve are listed in section 1.

A model is rebuilt when its build options or the content of a file that
Verilator read have changed, and only the C++ files that the change reached
are compiled again (section 8.3). Regression models are built at Verilator
``-O2`` with the C++ compiler at ``-O1``, and the option-off builds, which
run a few short tests, at ``-O0``. Where ccache is installed, every object
goes through it (``build/ccache`` unless ``CCACHE_DIR`` is set), so the
Verilator runtime files are compiled once for all models.

Every model is built with ``-Werror-USERERROR`` and ``-Werror-USERFATAL``.
The builds pass ``-Wno-fatal``, under which Verilator reports an
elaboration-time ``$error`` or ``$fatal`` of a parameter guard as a warning
and builds the model anyway, so these two flags make such a guard stop the
build.

Every model of the testbench top is built with line coverage
(``--coverage-line``) and user cover points (``--coverage-user``), and each
top-level run writes its ``coverage.dat`` beside its log, so the regression
models are also the coverage models (section 10). The bound checkers
(``rtl/*/hmb_*_sva.sv``) and the testbench files (``dv/tb/``) are left out
of the coverage models by ``dv/coverage/coverage.vlt``, because the report
does not count them and their counters only slow the simulation down.
``HMB_COVERAGE=0`` builds the models without coverage. Unit bench models
carry no coverage.

9.2 Test Workers
----------------

``make test`` runs one pytest worker per test file (pytest-xdist with
``--dist loadfile``), so that the builds and simulations of every file start
together and the job server bounds them. A worker that needs a model being
built by another worker waits for it. Without pytest-xdist the files run one
after another. The simulators of one worker get their slots in the order in
which the test module lists its cases.

9.3 Run Time
------------

CI must end within 30 minutes on 8 CPUs and within 90 minutes on 2 CPUs.
At its end ``.ci/run`` prints the exit status and time of every target, its
wall time, the CPUs it saw and the CPU time of every process it waited for.
Every target is stopped after 90 minutes.

The run time of the CI run of this tree is given in the README, section
Verification Results. Before the mutant target was limited to the rows with
a kill on record, a clean-clone run of the first release candidate took
973 s on all eight CPUs of an 8-core machine with 6,709 s of CPU time, of
which the eqy proofs of the survivors took about 580 s. The same tree had
taken 1,789 s with 12,749 s of CPU time on an 8-CPU machine of another
kind, so CPU times from different machines differ by about a factor of two.
A clean-clone run with an empty HOME on two CPUs (``taskset -c 0,1``,
``HMB_JOBS=2``, ``nice -n 10``) of an earlier tree took 3,636 s with
6,212 s of CPU time (lint 610 s, elab 628 s and formal 45 s in series, test
3,572 s, coverage 30 s, mutants 3,227 s) and passed all 275 checks, on a
machine shared with other builds at a load average of 11 to 22. An older
release's clean-clone run on two CPUs (``taskset -c 0,1``) took 4,659 s
with 9,189 s of CPU time (lint 538 s, elab 697 s and formal 53 s in series,
test 4,598 s, coverage 41 s, mutants 3,491 s).

The flow of an older release, whose mutant target built a model for
each row with a kill on record and ran only those rows, took 2,581 s on 8
CPUs with 15,177 s of CPU time.

9.4 CPU Time
------------

On two CPUs the run time is set by the CPU time of the targets, so the CPU
time was measured target by target and cut where no check needed it. The
measurements below were taken in a checkout with ``/usr/bin/time`` and
``perf`` on an 8-core machine shared with other builds at a load average of
11 to 35, so they are coarse. ``make test`` was run with ``HMB_JOBS=3`` and
an empty object cache each time.

.. list-table:: CPU time measurements
   :header-rows: 1

   * - Measurement
     - Run
     - Before
     - After
   * - ``make test``, 268 cases passed
     - ``make test``
     - 3,763 s
     - 3,513 s
   * - ``test_top[march_c_every_collar]``
     - one run of the case on the test build model of ``make test``
     - 14.9 s
     - 14.2 s
   * - Row M24, killed
     - its ``test_seq`` run on the mutated copy of ``dv/mutants/run.py M24``
     - 46.4 s
     - 3.6 s

``make coverage`` on the data of the second ``make test`` passed with 99.4%
of lines (2,983 of 3,001) and 98.5% of branch arms (1,656 of 1,681). It
excluded 74 lines, fewer than before, because the checkers no longer write
line records. The changes behind the figures are listed below.

- The bound checkers and the testbench files carry no coverage counters
  (section 9.1). A top-level run spends 78% to 95% of its CPU time in the
  model's own evaluation, most of it in the RA1 slices and the collars'
  read logic, and the counters of the checkers sit in that path. Without
  them Verilator writes 9% more C++ for the test build, which compiles in
  about the same time (270 s against 265 s).
- A mutant row that runs a unit bench stops at the bench's first failing
  cocotb test (section 8.2). The rows on ``test_seq``, ``test_collar_unit``,
  ``test_tbus_unit`` and the directed group of ``test_ra_bench`` used to run
  every test of their bench after the kill.

Several options were measured and not taken. The test build model compiles
in 265 s at C++ ``-O1`` (90 s of it in the files that Verilator marks as
run once, which are compiled without optimization)
and in 493 s at ``-O2``, which runs ``march_c_every_collar`` only 6% faster.
``-O0`` takes about a third off the optimized files, but the load build,
the largest model at three times the optimized C++ of the test build, runs
its two cases for more than 100 s of CPU time each, so it stays at ``-O1``.
Verilator itself takes 42 s to 52 s on a top-level model. The lint targets
took 376 s of CPU time when run one at a time (``lint-verilator`` 12 s to
131 s per build, slang 1 s to 2 s per build).

10. Coverage
============

``make coverage`` merges the data that the top-level tests of the last
``make test`` wrote with ``verilator_coverage`` and reports line, branch and
cover point coverage. It builds and runs nothing, so it must follow a full
``make test``. The data comes from the regression models of section 1 (the
test, options-off and load builds), which carry line coverage
and user cover points (section 9.1). Unit benches are not counted. Only files
under ``rtl/`` are counted, and a file counts in every build that compiles
it, so an option-off generate branch counts only through the option-off
build.

``dv/coverage/report.py`` takes the case lists from the top-level test
modules, so a case added to a module's list is required by the report. A run
counts when its data is newer than its model. Runs of other testbench-top
cases are merged as well.

10.1 Figures
------------

A line counts when it ran in at least one test. A branch arm is an if,
else-if or else arm, a case item or a ternary arm of a line, and it counts
when it was taken in at least one instance of at least one build. Verilator
writes the arms of every module specialization (each collar type, each
build) separately, and the report merges them by line and kind of arm. The
target is 90% for lines and 90% for branch arms. The target fails when
either figure is below 90%, when a listed case has no run with coverage
data, when a run failed or wrote no data, or when a cover point of section
6 is missing or never sampled. The per-file table is written to
``build/coverage/files.txt``.

Beside the merged figure of each file, the report gives the branch arms of
every elaborated version of its modules, that is every module
specialization of every model (``build/coverage/versions.txt``). The
versions are counted from the ``coverage.dat`` records, and their union must
equal the merged figure, or the target fails.

The measured figures are given in section 10.4.

10.2 Exclusions
---------------

``dv/coverage/exclusions.txt`` lists the RTL lines left out of both figures,
each with its reason. A range may carry the text of its first line, and then
follows that line to its nearest occurrence when the file moves. A text that
is no longer in the file stops the report. The classes of exclusion are
listed below.

.. list-table:: Exclusion classes
   :header-rows: 1

   * - Class
     - Reason
   * - Bound checkers (``hmb_*_sva.sv``)
     - Testbench code, not design.
   * - Constant functions
     - Run at elaboration only, to set a localparam.
   * - Register address decode
     - Verilator counts a case item that ends in ``return`` as never run.
   * - State defaults
     - The default arm of a reset state register that is only loaded with
       listed states.

10.3 Cover points
-----------------

Each test exports its cocotb-coverage database as XML to
``build/coverage/``. The report adds the
hits of every bin over all runs and prints, for every cover point, its
samples, the bins hit and the bins defined. The cover points of section 6
must each be defined and sampled at least once. The points of the fuse
(``fuse.*``), TAP (``tap.*``) and diagnosis (``diag.*``) tests are reported
as well.

10.4 Results
------------

The per-unit figures below were measured with the coverage models and
report of ``make coverage`` over the runs of the four builds, with every run
passing, on an earlier tree. The totals of ``make coverage`` in the CI run
of this tree are given in the README, section Verification Results.

.. list-table:: Coverage by unit (make coverage)
   :header-rows: 1

   * - Unit
     - Lines
     - Branch arms
   * - access
     - 395 of 395 (100.0%)
     - 329 of 334 (98.5%)
   * - agen
     - 133 of 133 (100.0%)
     - 46 of 46 (100.0%)
   * - collar
     - 142 of 142 (100.0%)
     - 86 of 86 (100.0%)
   * - common
     - 26 of 26 (100.0%)
     - 22 of 22 (100.0%)
   * - flog
     - 51 of 51 (100.0%)
     - 16 of 18 (88.9%)
   * - fuse
     - 299 of 301 (99.3%)
     - 120 of 123 (97.6%)
   * - ra1
     - 309 of 309 (100.0%)
     - 126 of 126 (100.0%)
   * - ra2
     - 369 of 372 (99.2%)
     - 182 of 187 (97.3%)
   * - rdist
     - 189 of 189 (100.0%)
     - 221 of 222 (99.5%)
   * - rrf
     - 47 of 51 (92.2%)
     - 21 of 23 (91.3%)
   * - sched
     - 442 of 447 (98.9%)
     - 321 of 330 (97.3%)
   * - seq
     - 306 of 306 (100.0%)
     - 96 of 97 (99.0%)
   * - tbus
     - 87 of 87 (100.0%)
     - 55 of 55 (100.0%)
   * - total
     - 2,795 of 2,809 (99.5%)
     - 1,641 of 1,669 (98.3%)

Every cover point of section 6 was defined and sampled. Continuous
assignments are not counted by Verilator's line coverage, so files made of
assignments and instances only (``hmb_top``, ``hmb_ctrl``) have no lines.

11. Formal Proofs
=================

``make formal`` runs the SymbiYosys proofs of ``dv/formal/`` at the sizes of
the test build. Each harness instantiates one unit, constrains its inputs to
the protocol of its neighbours and holds the properties as one-expression
assertions, because SymbiYosys takes no implication or sequence. The same
properties are written as concurrent SVA in the units' bound checkers, which
run in every Verilator test. The proofs are listed below.

.. list-table:: Formal proofs
   :header-rows: 1

   * - Run
     - Unit
     - Properties
     - Method
   * - ``tbus_leaf``
     - ``hmb_tbus_leaf``
     - A collar follows at most one lane, and its commands are exactly its
       owner lane's commands in order, delayed by the distance plus one.
     - k-induction, depth 10
   * - ``rrf``
     - ``hmb_rrf``
     - The grant is one-hot and only to a requester, only the fuse port is
       granted during the clear pass, RRF_READY follows the clear pass and a
       register request is granted after at most four cycles of waiting.
     - k-induction, depth 8
   * - ``tap_cdc:prove``
     - ``hmb_tap_cdc``
     - Four-phase order of the crossing, each request accepted at most once
       and answered once with its own address and data, or refused without
       an access when it was raised before the ``clk`` side armed, no request
       left waiting by an idle ``clk`` side, and the answer returned to the
       TAP unchanged. The ``clk`` reset can end after the TAP has raised a
       request.
     - PDR (unbounded)
   * - ``tap_cdc:cover``
     - ``hmb_tap_cdc``
     - A completed read, a cancel in flight and a completed refusal are
       reached.
     - cover, depth 60
   * - ``flog``
     - ``hmb_flog``
     - COUNT stays within the log, COUNT plus DROPPED equals the fails
       offered since arm or resume, no entry is written twice and the written
       entries are exactly those below COUNT. The environment never brings
       an END in the cycle after a DIAG start, as ``a_start_apart_from_end``
       checks in simulation.
     - k-induction, depth 4

The SVA counterparts are ``a_follow_onehot`` and ``a_op_from_owner``
(``hmb_tbus_sva``), ``a_grant_onehot``, ``a_clear_grant_fuse_only`` and
``a_csr_wait_bound`` (``hmb_rrf_sva``), ``a_count_plus_dropped``
(``hmb_flog_sva``), and the four-phase, ``a_accept_once``,
``a_refuse_unarmed``, ``a_armed_sticky`` and ``a_req_taken`` assertions of
``hmb_tap_cdc_sva``.

The target fails unless every run ends in PASS. A failed, unknown or
timed-out run, or one that did not start, fails it. The status of each run
is written to ``build/sby/summary.txt``. On an earlier tree the five runs
passed, and ``make formal`` took 152 s with the runs one after another.
Their time in the CI run of this tree is given in the README, section
Verification Results.
