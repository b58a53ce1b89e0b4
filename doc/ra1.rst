=============================
RA1 Fault Collection Slice
=============================

1. Design
=========

``hmb_ra1`` collects the faulty cells of one memory while its march runs. One
instance serves each slot (parameter ``SLOT``) and reads and drives only index
``SLOT`` of the slot, fail and fault-state interfaces. The slice takes one
attributed fail word per cycle and never stalls. It applies the must-repair
rule, the store capacity rule and early abort of section 10.2 of the interface
specification, and publishes a versioned snapshot of its fault state for RA2.

The slice is pipelined over six stages. Extraction of the failing IO indexes
is split over two stages, and the store is read in a lookup stage and written
in the following update stage. The lookup results are corrected for the update
running in the same cycle, so fails that arrive back to back see each other.

The slice contains the modules listed below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``hmb_ra1``
     - Lookup and update stages, store, must-repair tables, spare counts.
   * - ``hmb_ra1_extract``
     - Capture, group and merge stages.
   * - ``hmb_ra1_pick``
     - Balanced tree that returns the first four set positions and a count.
   * - ``hmb_ra1_rank``
     - Prefix network that selects the first four set bits as one-hot vectors.
   * - ``hmb_ra1_publish``
     - Single-cell flags, compaction and the snapshot register.
   * - ``hmb_ra1_sva``
     - Bound assertion checker.

2. Interfaces
=============

The slice uses the interface members below, all at index ``SLOT``.

.. list-table:: Interface members
   :header-rows: 1

   * - Member
     - Dir
     - Use
   * - ``slot.start``
     - in
     - Clears the store and the pipeline and loads the spare counts.
   * - ``slot.mem``, ``slot.rows_avail``, ``slot.cols_avail``
     - in
     - Memory ID and spares left, sampled with ``start``.
   * - ``slot.abort_stop_en``
     - in
     - Enables ``halt`` (CTRL.ABORT_STOP).
   * - ``slot.halt``
     - out
     - Memory irreparable and ``abort_stop_en`` set, registered with both.
       Low from the cycle after ``start``.
   * - ``afail.fail``
     - in
     - Fail word (``valid``, ``where.row``, ``bits``) or END marker (``last``).
   * - ``fault.state``
     - out
     - Published ``fault_state_t``.
   * - ``fault.take``
     - in
     - Used by the checker only.

``slot.desc`` and ``slot.mode`` are not used, because the slice applies the same
rules in every mode. Bits of ``afail.fail.bits`` above the memory's width must
be zero.

3. Pipeline
===========

The stages are listed below. A fail word presented in cycle ``t`` is in the
published state in cycle ``t + 6``, and an END marker presented in cycle ``t``
sets ``final_state`` in cycle ``t + 6``.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Stage
     - Register
     - Work
   * - Capture
     - ``capture_*``
     - Fail word registered.
   * - Group
     - ``group_*``
     - Nine groups of 16 IOs, each reduced to a count and its first four
       indexes.
   * - Merge
     - ``out_*`` of ``hmb_ra1_extract``
     - Groups merged to a count saturated at 5 and the first four indexes.
   * - Lookup
     - ``look_*``
     - Row compare and four column compares against every entry, with the
       insert targets of the current update (section 7).
   * - Update
     - store and tables
     - Drop, promotion, removal, insertion and pivot marking.
   * - Publish
     - ``fault.state``
     - Compaction, single-cell flags, version.

A count of 5 means more than four failing IOs. Such a word makes its row
must-repair unless the row already is one, because the spare columns left
plus the must-repair columns never exceed four.

4. Store
========

The store has 36 entries. Entries 0 to 31 form the published store, and
entries 32 to 35 are used when fewer than four of the lower entries are free. Every entry holds a valid bit, the logical row, the IO and a
pivot flag. A pair matrix of 630 bits records, for every two entries, whether
they share a row or a column.

Each insert port ``j`` targets free entry number ``j``, selected by a prefix
count over the valid bits at the start of the cycle. Because the cell count
is at most 32 before any update that is applied, four free entries always
exist, and entries freed by the same update are used from the next cycle on. The capacity
rule is checked on the cell count instead (section 6). The row, IO and pair
bits of every target are written whenever a fail is in the update stage, and
only the valid bit records whether the port inserted. Invalid entries are
published as zero.

The publish stage moves the valid cells of entries 32 to 35 into the first free
places of entries 0 to 31, in order. Cell positions in the published store
carry no meaning. The free places are taken from the insert targets, because
the targets below entry 32 are the first free places there, in the same
order. The targets also give the capacity check, since the store holds more
than 32 cells when the last port has no target.

5. Update Rules
===============

The update stage applies the steps below to a fail word, in this order.

1. The word is dropped when its row is a must-repair row. IOs in must-repair
   columns are dropped. A word with no IO left changes nothing.
2. A word with more IOs left than spare columns left makes its row
   must-repair, and the word ends there.
3. An IO left is new when its cell is not already stored. The row becomes
   must-repair when its stored cells plus its new IOs exceed the spare columns
   left. The column of a new IO becomes must-repair when its stored cells plus
   one exceed the spare rows left. Both checks use the state before the update,
   so a row and several columns can be promoted by one word.
4. A promotion that finds no spare of its kind left makes the memory
   irreparable, and the update then changes nothing else.
5. Every promoted line takes one spare and removes its stored cells, and its
   pivots with them.
6. When the row was not promoted, the new IOs whose columns were not promoted
   are inserted. IOs already stored merge with their cells.

A new cell is marked a pivot when no stored pivot shares its row or column. The
new cells of one word share a row, so at most the first of them in IO order is
marked. Pivot flags are set only on insertion and cleared only on removal.

The cells that repeat on every read of a march element merge and never count
as new. A row with three faulty cells and four spare columns is therefore not
promoted when it fails again.

6. Irreparable Memory
=====================

A memory is irreparable when one of the conditions below holds.

.. list-table:: Irreparable conditions
   :header-rows: 1

   * - Condition
     - Detected
   * - Must-repair with no spare of its kind left
     - In the update.
   * - More than 32 cells after an update
     - On the state after the update.
   * - Valid pivot flags above spare rows plus spare columns left
     - On the state after the update.

The last two conditions are evaluated on the registered state, so the update
that caused them has already been applied, and the published state carries the
flag together with that update. From then on the store, the tables and the
spare counts are frozen until the next ``start``. Fails that still arrive are
dropped and END is still taken. ``slot.halt`` follows one cycle after the
condition.

7. Forwarding
=============

The lookup stage compares the next fail with the store as it stands and
assumes that every insert target of the update in the same cycle is written.
The hits of a target entry are taken from a compare with the fail in the
update stage, as listed below. In the next cycle the update stage masks the
hits with the valid bits, which by then hold the removals and the inserts that
were really made. The update stage therefore always sees every earlier fail.

.. list-table:: Lookup hits
   :header-rows: 1

   * - Entry
     - Row hit
     - Column hit for IO ``j``
   * - Target of port ``p``
     - Row equal to the row in the update stage
     - IO ``j`` equal to IO ``p`` in the update stage
   * - Any other
     - Valid and row equal
     - Valid and IO equal

The targets, the entry data and the pair matrix depend only on registers, so
the insert decision drives the valid and pivot bits alone. Must-repair tables
and spare counts are read by the update stage directly from their registers
and need no correction.

8. Published State
==================

``fault.state`` is a register. Its fields are listed below.

.. list-table:: Published fields
   :header-rows: 1

   * - Field
     - Value
   * - ``version``
     - Incremented by one for every change of any other field and at every
       ``start``. Cleared only by ``rst_n``.
   * - ``final_state``
     - Set by the END marker leaving the update stage.
   * - ``irreparable``
     - Any condition of section 6.
   * - ``mem``
     - ``slot.mem`` at ``start``.
   * - ``rows_left``, ``cols_left``
     - Spares left after must-repairs.
   * - ``must_row``, ``must_col``
     - Must-repair lines, filled from index 0 in promotion order.
   * - ``cells``
     - Stored cells, with ``single`` set on a cell that shares neither row nor
       column with another stored cell.

The state published two cycles after ``start`` is empty, with the new spare
counts and memory ID.

9. Assertions
=============

``hmb_ra1_sva`` is bound into every slice and checks the properties below.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_occupancy``
     - More than 32 cells only while irreparable.
   * - ``a_published_occupancy``
     - At most 32 published cells.
   * - ``a_published_every_cell``
     - Every stored cell is published while the store holds at most 32.
   * - ``a_unique_cells``
     - No two valid entries hold the same cell.
   * - ``a_no_cell_in_must_line``
     - No valid cell in a must-repair row or column.
   * - ``a_pivot_is_cell``, ``a_pivots_apart``
     - Pivots are valid cells and no two share a row or column.
   * - ``a_pivot_count``, ``a_early_abort``
     - The pivot count equals the valid pivot flags, and a count above the
       spares left is published as irreparable.
   * - ``a_rows_range``, ``a_cols_range``, ``a_rows_spent``, ``a_cols_spent``
     - Spare counts stay within four and drop by one per must-repair line.
   * - ``a_frozen_store``
     - No store or table change while irreparable.
   * - ``a_single_flags``
     - Published single flags match the published cells.
   * - ``a_version_on_change``, ``a_version_only_on_change``
     - The version steps by one exactly when the published state changes or
       after ``start``.
   * - ``a_halt_irreparable``
     - ``halt`` matches the published irreparable flag.
   * - ``a_final_after_last``, ``a_final_from_marker``, ``a_final_stable``
     - ``final_state`` only after END, and no change after it until ``start``.
