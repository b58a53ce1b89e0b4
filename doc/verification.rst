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
       ``test_chain_timing.py``, ``test_pause.py``, ``test_small_memory.py``
   * - test, ``FUSE_EN`` = ``TAP_EN`` = 0
     - ``rtl/hmb_test.f``
     - 16, one per collar
     - ``test_diag.py``
   * - test, every option 0
     - ``rtl/hmb_test.f``
     - 16, one per collar
     - ``fuse_absent``, ``tap_absent``, ``fail_log_absent``
   * - load
     - ``rtl/hmb_load.f``
     - none (read data tied to zero)
     - ``test_power_on.py``, ``fuse_power_on_load``

The test files are in ``dv/tests``. ``make test`` runs them through pytest,
and ``make test-top`` runs the top-level files alone. Each build is compiled
once and its tests run in parallel simulator processes. ``HMB_SEED`` selects
another seed.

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
     - ``worst_pairs_test``, ``worst_pairs_repair`` (``make test-stress``)
     - At most 16 cycles for each of the eight memories.
   * - ``STRESS_RA2_LATENCY case=<case> collar=<c> cycles=<n>``
     - ``every_read_fails``, ``stuck_columns`` (``make test-stress``)
     - At most 1,024 cycles.
   * - ``normalized repair rate <r>%``, then one line per miss
     - ``normalized_repair_rate_run`` on the RA bench (``make nrr``)
     - At least 99.9% over 20,000 maps.

The test build covers every distance (0 to 6) and every read latency (1 to 3),
and distance 6 with each read latency, but not every pair of the two. The
start overhead grows with the distance and not with the read latency.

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

The diagnosis tests of ``test_diag.py`` run on the test build without the
fuse controller and the TAP. They compare the fail log, the stops and the
SRAM-port sequence with ``hmb_model.diag``, and are listed below.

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
   * - ``fail_log_absent``
     - ``FAIL_LOG_EN`` = 0. Reset, power-on, DIAG and RESUME refused, FLOG registers zero, a TEST run.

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

The TAP tests of ``test_tap.py`` drive ``tck`` through cocotbext-jtag with a
monitor of the TAP controller, and are listed below.

.. list-table:: TAP tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``tap_instructions``
     - IDCODE after power-up, IR capture, BYPASS and unknown codes, the REG_ACCESS length, and ``trst_n`` with ``tck`` stopped from random states.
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
   * - ``tap_absent``
     - ``TAP_EN`` = 0. ``tdo`` and ``tdo_en`` stay low and REG_ACCESS changes nothing.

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
       minimal repair of each round, with new lines on the lowest free spare
       indexes in any order, and up to three rounds. The status and the file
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
   * - ``worst_pairs_test``, ``worst_pairs_repair``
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
       collar (section 3).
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
must stay low in that time and be high after it.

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
   * - R-30
     - ``early_abort_stop``, ``abort_stop_timing``, ``diag_stop_status``, ``power_on_busy``
   * - R-32
     - ``command_in_last_busy_cycle``, ``command_in_first_idle_cycle``, ``command_at_first_idle_read``, ``command_before_first_idle_read``

R-4 to R-7 and R-11 are also covered on the redundancy-analysis bench, R-7
there alone. R-9 and R-10 are covered by synthesis runs and R-13 also by the
formal proof of the crossing.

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
collar and the chain streamer after their area changes. The table holds 66
rows.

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
row. Each test model is therefore built once for the whole table. A row on a
generate condition, a parameter value, a declaration or a function that a
parameter calls cannot be switched. It is applied as text to a copy of its
own (section 8.3). ``make mutants-text`` runs every row that way.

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
M18, M19, M36, M47, M51 and M53 alone against the checkout. A survivor
without a proof is waived only if ``dv/mutants/waivers.csv`` lists it. The
run prints a line for every row and the counts, and it fails when a row has
no verdict or survives without a proof or a waiver.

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
is ``make mutants`` on the whole table with ``MUTANT_JOBS=4`` (section 8.2).
Its models are built without coverage, and it proves the survivors that have
an eqy script after its row tests have ended. ``make mutants-text``, ``make
mutants-proofs`` and ``make synth`` are not part of the CI.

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

A clean-clone run of this release with an empty HOME took 933 s on 8 CPUs,
with 5,924 s of CPU time (lint 157 s, elab 273 s, formal 58 s, test 880 s,
coverage 34 s after test, mutants 747 s), on a machine that also ran the
full build's synthesis timing step and a soak run at a lower priority. A
clean-clone run with an empty HOME on two CPUs (``taskset -c 0,1``,
``HMB_JOBS=2``, ``nice -n 10``) took 3,636 s with 6,212 s of CPU time (lint
610 s, elab 628 s and formal 45 s in series, test 3,572 s, coverage 30 s,
mutants 3,227 s) and passed all 275 checks of its tree, on the same machine
shared with other builds at a load average of 11 to 22. That tree had the
changes of section 9.4 but not yet the pause and small-memory tests, the
random regression's new stimulus or mutant rows M72 to M87, and this
release's whole tree has not been run on two CPUs. The previous release's
clean-clone run on two CPUs (``taskset -c 0,1``) took 4,659 s with 9,189 s
of CPU time (lint 538 s, elab 697 s and formal 53 s in series, test
4,598 s, coverage 41 s, mutants 3,491 s).

The flow of the previous release, whose mutant target built a model for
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
test, diagnosis, options-off and load builds), which carry line coverage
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

In the ``.ci/run`` of this release on a clean clone, ``make coverage`` ran
54 tests on four builds and measured 99.5% of lines (2,783 of 2,797) and
98.3% of branch arms (1,587 of 1,615), with 255 lines excluded. Every cover
point of section 6 was sampled, and the points with bins left unhit are
listed in the README's known issues.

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

The figures below were measured with the coverage models and report of
``make coverage`` over all 53 runs of the four builds, with every run
passing.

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
is written to ``build/sby/summary.txt``. The five runs passed, and
``make formal`` took 152 s with the runs one after another.
