====================
RA2 Solver (hmb_ra2)
====================

1. Design
=========

``hmb_ra2`` is the one repair solver shared by all slots. It copies the fault
state that an RA1 slice publishes, searches it for a repair with the fewest
spares and, for the final state of a memory, writes the repair into the
memory's repair register file word and reports the memory's status. It runs
while the marches run, so most of the search time is hidden behind the test.

The solver has four parts:

- a hand-over stage that serves the slots in round-robin order and copies one
  state at a time,
- a class stage that labels every stored cell with the line it sits on,
- eight ordering evaluators (``hmb_ra2_eval``) that run the search side by
  side, followed by a merge and a line emitter,
- a write-back unit (``hmb_ra2_wb``) that reads, fills and writes the repair
  register file word and sends the report.

The sizes, the ordering table and the bit functions are in ``hmb_ra2_pkg``.

2. Ports
========

The ports are listed below.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - Controller clock.
   * - ``rst_n``
     - input
     - Synchronous reset, active low.
   * - ``slot``
     - ``hmb_slot_if.ra2``
     - Memory start per slot (``start``, ``mem``, ``mode``) and the
       ``released`` pulse back to the scheduler.
   * - ``fault``
     - ``hmb_fault_if.ra2``
     - Versioned fault state per slot and the ``take`` pulse back to RA1.
   * - ``report``
     - ``hmb_report_if.ra2``
     - One report per memory (``valid``, ``mem``, ``status``), and the
       scheduler's ``abort`` flag back to the write-back.
   * - ``rrf``
     - ``hmb_rrf_if.req_port``
     - Read and write requests to the repair register file.

3. Operation
============

3.1 State hand-over
-------------------

A slot becomes active with ``slot.start``, which also captures its memory ID
and run mode. An active slot requests service while the version of its state
differs from the last version taken from it. The requests are registered, so
a new version is requested from the cycle after it is published, and the
request of a slot taken in that cycle is cleared. The solver takes a state
when its copy is free, which is when it is idle or in the cycle the previous
job leaves the copy. In that cycle it pulses ``fault.take`` for the granted
slot, copies the state the slot publishes in that cycle and records its
version. Because the grant depends on registers alone, ``fault.take`` leaves
RA2 from flops and no path runs from ``fault.state`` to ``fault.take``. When the state has ``final_state``
set, ``slot.released`` is pulsed in the same cycle and the slot becomes
inactive until its next start. The copy carries the memory ID and run mode
with it, so the scheduler can start the next memory on the slot while the
previous one is still being solved and written back.

The grant goes to the first requesting slot after the last one served, in
ascending slot order with wrap-around.

A failing row is always below its memory's ``rows`` and an IO below its
``width``. The copy therefore keeps only the low ``row_bits`` of each stored
row and the low ``io_bits`` of each IO, taken from the widest memory of the
build's descriptor table, and the rest of the solver works on these widths.
The full build keeps 10 row bits and 8 IO bits, the pnr build 8 and 5.
``a_cell_in_width`` and the two must-line checks assert that the dropped bits
of a taken state are zero.

A state that is not final is never reported. Its search is dropped as soon
as its slot publishes a newer version, and the solver returns to the
round robin. The search of a final state always runs to the end.

3.2 Line classes
----------------

After the copy, every valid cell gets a row class and a column class. The
class of a cell is the store index of the first valid cell with the same row
(or the same IO), so two cells share a line when their classes are equal.
Four cells are labelled per cycle and the stage takes eight cycles. The
number of single cells is counted in its first cycle. When no search is
needed the stage ends after its second cycle.

3.3 Ordering search
-------------------

The search runs when the run mode is REPAIR or RETEST, the state is not
irreparable, the single cells do not outnumber the spares left
(``rows_left + cols_left``) and at least one non-single cell is stored.
Otherwise the verdict is taken from the counts alone.

An ordering is a word of ``rows_left + cols_left`` choices, one bit each
(0 for a spare row, 1 for a spare column), with the first choice in the most
significant bit. The orderings of a state are ranked in ascending binary
order. Rank ``k`` is evaluated by evaluator ``k mod 8`` in its round
``k / 8``, so each evaluator takes at most nine orderings for four rows and
four columns. The ranking is held in a constant table per evaluator, computed
at elaboration from the spare counts.

Each cycle an evaluator either takes one step of its current ordering or
closes it. A step picks the first uncovered non-single cell in store order,
takes the next choice and marks every non-single cell with the same row class
(for a row) or column class (for a column) as covered. An ordering is closed
when one of the following holds:

- every non-single cell is covered, which is a success with the number of
  steps taken,
- the steps have reached ``rows_left + cols_left`` minus the number of single
  cells, which is a failure,
- the evaluator already holds a success and one more step would not use
  fewer spares, which drops the ordering because it cannot win.

The next ordering is loaded in the cycle that closes the current one. Each
evaluator keeps its best success as the number of steps and the ordering
word. When all evaluators are idle, the merge picks the success with the
fewest steps, then the lowest ordering word, which is the lowest rank overall.
No two evaluators hold the same ordering, so the merge needs one 12-bit
compare per pair of evaluators and passes on an 8-bit ordering.

3.4 Verdict
-----------

The verdict is formed from the copied state and the search, as shown below.
A state has a fault when it holds a valid cell or a must-repair line or is
irreparable.

.. list-table:: Verdict of a final state
   :header-rows: 1

   * - Run mode
     - State
     - Status
     - File written
   * - TEST, DIAG
     - no fault
     - PASS
     - no
   * - TEST, DIAG
     - fault
     - FAIL
     - no
   * - REPAIR, RETEST
     - no fault
     - PASS
     - no
   * - REPAIR, RETEST
     - irreparable, or more single cells than spares left, or no successful
       ordering
     - IRREPARABLE
     - no
   * - REPAIR, RETEST
     - otherwise
     - REPAIRED
     - yes

3.5 Line emission
-----------------

For a REPAIRED final state the new lines are put in two lists, one of rows
and one of IOs. Each list starts with the state's must-repair lines in index
order. The searched lines follow in store order of the cells that chose
them, and then the single cells in store order. The single cells take the row
choices the search left unused before any column. One line is emitted per
cycle.

The searched lines are found again by replaying the winning ordering. The
emitter takes the same steps as the evaluator did, from the same classes, so
it picks the same cells. A step always picks the first uncovered cell, and
every cell before it is covered, so the picks come in store order. The
evaluators therefore keep no chosen cells, and the replay takes no cycle
beyond the one per line that the emission already needs.

3.6 Write-back and report
-------------------------

The write-back unit handles one memory at a time. For a REPAIRED memory it
reads the memory's word, holding the request until ``gnt`` and waiting for
``rvalid`` (the read data may come any number of cycles after the grant).
The spares used by the word read back are counted with ``spare_use_of``,
the package function behind the spare use table, and the k-th line of a list
is placed in spare ``used + k`` of its kind (interface specification 10.3).
A placed spare gets ``valid`` = 1, ``fresh`` = 1, ``fused`` = 0 and the row
address or the IO index. Every other field of the word is written back
unchanged. ``report.valid`` is asserted for one cycle after the write is
granted. Memories whose status needs no write are reported without a file
access.

If the lines do not fit between the spares used and the descriptor's
``spare_rows`` or ``spare_cols``, the word is not written and the memory is
reported IRREPARABLE. This cannot happen when the spares left given by RA1
match the word.

The scheduler raises ``report.abort`` from a register in the cycle after it
takes an ABORT and holds it until the command has ended. While the flag is
high, a job that reaches the placement, or whose write still waits for its
grant, writes nothing and is reported NOT_TESTED, and the scheduler drops
that report. A job that waits for its grant withdraws its write request,
which is the one exception to the port protocol of the repair register file.
In the controller the exception is never used, because only the clear pass,
the fuse port and a register access that has waited go ahead of RA2, and
none of them is active during a run (repair storage notes, section 1.2). A
write granted before the job sees the flag completes and is reported
REPAIRED, which gives the write window of interface 5.5. The flag steers
only the next state of the write-back, so it adds no path from an input
port to an output port of RA2.

Reports leave in the order the final states were taken.

4. Storage
==========

The main registers are listed below.

.. list-table:: Registers
   :header-rows: 1

   * - Register
     - Bits
     - Content
   * - Slot table
     - 8 x 20
     - Active flag, request, last version taken, memory ID and run mode per
       slot.
   * - State copy
     - 745
     - Cells, must-repair lines, spares left and flags of the job, with the
       address widths of the full build (559 bits in the pnr build).
   * - Classes
     - 320
     - Row and column class of each of the 32 cells.
   * - Evaluator
     - 8 x 62
     - Current ordering, round, step count and covered cells, and the steps
       and ordering of the best success.
   * - Emission
     - 188
     - Replayed ordering, covered cells, single cells left to emit, and the
       row and IO lists.
   * - Write-back
     - 257
     - Lists, spare counts and the word being updated.

5. Timing
=========

Every step of an evaluator is a priority encoder over the uncovered
non-single cells, a 5-bit class select and 32 class compares. The choice of
the step selects the row or the column classes ahead of the compares, so
each evaluator has one set of compares. The step path does not depend on the
number of evaluators, and the replay in the emitter has the same path. The cycle counts per phase are
given below for four spare rows and four spare columns.

.. list-table:: Cycles per phase
   :header-rows: 1

   * - Phase
     - Cycles
   * - Take (state copy)
     - 1
   * - Line classes
     - 8 (2 without a search)
   * - Search
     - at most 81 (9 orderings of at most 9 cycles)
   * - Merge
     - 1
   * - Line emission (REPAIRED only)
     - number of new lines plus 1, at most 9
   * - Hand-over to the write-back
     - 1 (the next state can be taken in this cycle)
   * - Write-back (REPAIRED only)
     - 5 plus the read latency and any grant wait

The solve times below were measured in simulation with a read latency of
two cycles and no grant wait, on the solver as first added, before the
emitter replayed the winning ordering. No make target of this tree measures
them. Busy time runs from the cycle after the take to the return to idle.

.. list-table:: Measured solve time per state
   :header-rows: 1

   * - State (four and four spares)
     - Solver busy
     - Take to report
   * - Full search, not final
     - 91
     -
   * - Full search, final, REPAIRED with eight lines
     - 101
     - 107
   * - Full search, final, IRREPARABLE
     - 92
     - 93
   * - Eight single cells, final, REPAIRED
     - 13
     - 19
   * - Empty, final, PASS
     - 4
     - 5

The longest wait for a final state comes when all eight slots publish final
states at about the same time, each needing the full search and eight new
lines. Such a job holds the solver for about 100 cycles, so the last state
taken waits for seven jobs and is reported about 810 cycles after it turned
final. States that are not final hold the solver for less time, and the
search of a slot's earlier state is dropped when the slot turns final. The
report therefore stays within the
specification's 1,024 cycles while the final state is published within about
200 cycles of the last failing read or the last operation.

6. Assertions
=============

``hmb_ra2_sva`` is bound into ``hmb_ra2`` and checks the properties below.

.. list-table:: Bound assertions
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_take_onehot``
     - At most one slot is taken per cycle.
   * - ``a_take_requested``
     - A slot is taken only when its version differs from the last taken.
   * - ``a_take_copies``
     - ``take`` is pulsed in every cycle that copies a state and in no other.
   * - ``a_take_started``
     - A slot is taken only after a start.
   * - ``a_release_final``
     - ``released`` is pulsed when, and only when, a final state is taken.
   * - ``a_spares_in_range``
     - A taken state has at most four spare rows and four spare columns left.
   * - ``a_state_mem``
     - A taken state names the memory started on its slot.
   * - ``a_cell_in_width``
     - A valid cell of a taken state has no row or IO bit above the widths the
       copy keeps.
   * - ``a_must_row_in_width``, ``a_must_col_in_width``
     - A valid must-repair line of a taken state has no bit above the width
       the copy keeps.
   * - ``a_report_after_release``
     - A memory is reported only after its final state was released.
   * - ``a_req_held``
     - A file request is held with stable fields until granted, except a
       write that ``report.abort`` withdraws.
   * - ``a_abort_no_write``
     - No write is granted once ``report.abort`` has been high for more
       than one cycle.
   * - ``a_write_repair_mode``
     - The file is written only for a memory run in REPAIR or RETEST.
   * - ``a_write_after_read``
     - A write follows a read of the same word.
   * - ``a_keep_valid_row``, ``a_keep_valid_col``
     - A spare that was valid in the word read is written back unchanged.
   * - ``a_new_row_fresh``, ``a_new_col_fresh``
     - A new spare is fresh, not fused, and within the descriptor's spares.
   * - ``a_new_row_above_valid``, ``a_new_col_above_valid``
     - No spare of the new spare's kind above it, within the descriptor's
       spares, was valid in the word read.
   * - ``a_new_row_packed``, ``a_new_col_packed``
     - The field right below a new spare is valid in the word written.
