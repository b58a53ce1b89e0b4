==============
Slot Scheduler
==============

1. Design
=========

``hmb_sched`` decodes the commands, starts memories on the slots under the
power budget, collects the RA2 reports into the memory status array and
sequences the repair rounds, chain reloads, fuse commands, diagnosis stops and
abort. It is made of a control state machine and the submodules listed
below.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Function
   * - ``hmb_sched_pick``
     - Ascending walk over a memory mask, one memory per cycle. Used for the
       start order and for the fresh-flag walk.
   * - ``hmb_sched_prep``
     - Descriptor check, RRF read of the spare counts and a queue of memories
       ready to start.
   * - ``hmb_sched_batch``
     - First batch, picked from the ENABLE mask in five pipeline stages.
   * - ``hmb_sched_slots``
     - Slot occupancy, power weight in use, start decision, batch start and
       the per-slot start registers.
   * - ``hmb_sched_status``
     - Status of every memory (4 bits each, in flops) and the four result
       counters.
   * - ``hmb_sched_walk``
     - Read-modify-write pass over the RRF words at the end of a REPAIR run.
       It clears the fresh flags of the memories that passed their retest
       and, after an ABORT, drops the fresh spares of the repaired memories
       whose retest has not ended (sections 4 and 5).
   * - ``hmb_sched_ffs``
     - Lowest set bit of a mask as a tree of two-input muxes.

2. Commands
===========

2.1 Acceptance
--------------

A command is taken from ``run.cmd_valid`` in the cycle it is high. Every
command except ABORT and RESUME is accepted only while the scheduler is idle,
that is with no command in progress and the power-on sequence over
(``load.busy`` low and ``load.rrf_ready`` high). The handling of each opcode is
given below.

.. list-table:: Command handling
   :header-rows: 1

   * - Opcode
     - Idle
     - Busy
   * - TEST, REPAIR
     - Run starts.
     - ``cmd_err``.
   * - DIAG
     - Run starts with ``diag.arm``. ``cmd_err`` when ``FAIL_LOG_EN`` is 0.
     - ``cmd_err``.
   * - LOAD
     - ``load.req``, then wait for ``load.done``.
     - ``cmd_err``.
   * - FUSE_SENSE
     - ``fuse.sense_start``, wait for ``fuse.done``, then ``load.req`` and
       wait for ``load.done``. ``cmd_err`` when ``FUSE_EN`` is 0.
     - ``cmd_err``.
   * - FUSE_PROG
     - ``fuse.prog_start``, then wait for ``fuse.done``. ``cmd_err`` when
       ``FUSE_EN`` is 0.
     - ``cmd_err``.
   * - RESUME
     - ``cmd_err``.
     - ``diag.resume`` while ``run.stopped`` is high, ``cmd_err`` otherwise.
   * - ABORT
     - Ignored.
     - Section 5.
   * - Others
     - ``cmd_err``.
     - ``cmd_err``.

``run.busy`` is high while the scheduler runs a command and, one cycle late,
during the power-on sequence. ``run.stopped`` is registered. It rises one
cycle after the fail log reports the stop and falls in the cycle after a
RESUME is taken or the run ends. ``slot.abort_stop_en`` is CTRL.ABORT_STOP
one cycle late. It is registered low when DIAG is the run command taken in
that cycle or, when none is taken, the last one (``a_diag_no_halt``).
STATUS.BUSY and the ``busy`` port are ``run.busy`` or ``run.cmd_open``, the
register file's held or passing command, so no status leaves the scheduler
before a register. The OR sits in ``hmb_ctrl`` between the units for the
port, and in the register file for STATUS.
``run.done`` is a one-cycle pulse in the first cycle after the command ends,
and ``run.busy`` is low in that cycle unless a new command arrives in it.
``run.run_cycles`` is the number of cycles from the acceptance cycle to the
``done`` cycle, saturating at all ones. The count is ``CYCLE_W`` bits wide,
32 unless a bench narrows it, and a narrow count that has saturated still
reads 0xFFFFFFFF. A refused command gives a one-cycle ``cmd_err`` pulse in
the next cycle and changes nothing else. ``load.req``, ``slot.abort``,
``diag.arm``, ``diag.resume``, ``fuse.sense_start``, ``fuse.prog_start`` and
``fuse.abort`` are registered one-cycle pulses, high in the cycle after the
acceptance or the event that causes them.

2.2 Diagnosis
-------------

DIAG runs like TEST with mode MODE_DIAG, but a memory starts only while every
slot is free, so the enabled memories run one at a time in ascending ID and
always in slot 0. ``run.stopped`` follows ``diag.stopped`` while DIAG runs,
except that it drops in the cycle after an accepted RESUME and stays low until
``diag.stopped`` has been seen low. A RESUME is therefore taken once per
stop. ABORT while the memory runs or is
stopped is handled as in section 5, and the command ends without a walk.

2.3 Fuse commands
-----------------

FUSE_SENSE and FUSE_PROG hand the work to the fuse controller and wait for
``fuse.done``. FUSE_SENSE then reloads the chains and ends with
``load.done``. An ABORT during FUSE_PROG gives ``fuse.abort`` and the command
still ends with ``fuse.done``. An ABORT in the cycle of ``fuse.done`` is
ignored. ``fuse.busy`` is not used, because the power-on sense is covered by
``load.busy``.

3. Scheduling
=============

3.1 Memory pick
---------------

TEST, REPAIR and DIAG clear every status to NOT_TESTED and the four counters
in the acceptance cycle. The memories are taken from a pick stage that walks
its mask in ascending order, one memory per cycle. The mask is split into
groups of 16 bits. A load takes the lowest non-empty group of the new mask as
the current group in the load cycle and marks the other non-empty groups as
left. The pick stage then takes the lowest bit of the current group, and a
group fetch stage takes the lowest group left in the cycle the current group
gives its last memory, so a group boundary costs no cycle. No path crosses
more than 16 bits or 16 groups in one cycle.

The check stage reads the picked memory's descriptor from the build table,
and the descriptor travels with the memory to the slot registers. The check
stage drops the memory as SKIPPED with a ``weight_skip`` pulse when its
weight alone is above BUDGET. Otherwise
it reads the memory's RRF word and counts the spares left from it
(interface specification 10.1) with the function that fills the spare use
table of the RRF. The memory then enters the ready queue. A word that returns to an empty queue is the queue
head in the same cycle.

The slot stage starts the queue head when a slot is free and the weight in
use plus the head's weight is at most BUDGET. It takes the lowest free slot
and registers ``slot.start`` with ``mem``, ``desc``, ``mode``, ``rows_avail``
and ``cols_avail``. The status becomes TESTING in the same cycle. Apart from
the first batch (3.2), only the queue head can start, so memories start in
ascending ID order and a later memory never passes a waiting one. The queue
has eight entries (four in a build with four slots or fewer), and the queue
and the reads in flight together never hold more, so one memory can start
per cycle while slots are free.

A slot stays occupied, and its weight in use, from its start until
``slot.released``. The per-slot outputs other than ``start`` hold their value
until the next start on that slot.

3.2 Preparation while idle
--------------------------

While the scheduler is idle after the power-on sequence, the pick, check and
read stages run on the ENABLE mask as if a run had started, except that no
memory is skipped and none is started. The ready queue therefore holds the
first enabled memories with their spare counts when the command arrives.
ENABLE, BUDGET and the RRF change only while idle. The preparation starts
over from the current ENABLE
mask when it is entered, in the first cycle in which BUDGET differs from its
value one cycle earlier, in every cycle of ``run.rrf_access``, and in the
cycle after ENABLE first differs from the mask it was loaded with. The ENABLE
compare spans all 256 bits, so it is registered, and a compare made in a cycle
that loads the mask is dropped. The register file accepts a command at the
earliest one cycle after ENABLE shows a new value, so the reload comes in the
acceptance cycle at the latest, and nothing starts in a reload cycle. During ``run.rrf_access`` the scheduler raises no new RRF request, so
the register access is served before the next read.

The first batch is picked beside the queue by ``hmb_sched_batch``, from the
same mask and in the same cycles in which the pick stage is loaded. It takes
the lowest enabled memories in collar-ID order, at most ``NUM_SLOTS`` of them,
and closes at the first memory whose weight would bring the batch sum above
BUDGET. A memory whose own weight is above BUDGET is skipped in the run, so it
takes no place in the batch and does not close it. The spare counts come from
the spare use table of the RRF (section 6), which holds the row and column
spares used by every word in flops, so the batch needs no RRF read. Its
stages are listed below, with cycle 0 the cycle in which the preparation
starts over.

.. list-table:: Batch pipeline
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Enabled memories of weight at most BUDGET below each bit of a 16-bit
       group counted, as thermometer codes that saturate at ``NUM_SLOTS``.
   * - 1
     - Enabled memories below each group, by a prefix tree over the groups.
   * - 2
     - Rank of every memory. The memory of rank ``k`` is batch candidate
       ``k``.
   * - 3
     - Descriptor and spare use of every candidate, spares left.
   * - 4
     - Weight prefix sums against BUDGET, batch registered.
   * - 5
     - Batch ready.

TEST and REPAIR start the whole batch in the acceptance cycle when it is
ready. A TEST or REPAIR accepted while the batch is still in the pipeline
waits for it, with no start from the queue, and starts the whole batch in the
cycle it becomes ready. Batch entry ``k`` takes slot ``k``, every batch memory
becomes TESTING and the weight in use becomes the batch sum. Every slot is
free at that point, so each batch memory takes the slot that the
one-per-cycle rule of section 3.1 would have given it, and the order and
budget rules hold as in that rule.

The queue stream brings the batch memories first, in the same order and with
the same counts. The entries already in the queue when the batch starts are
popped with it, and the batch memories still in the pick, check and read
stages are dropped when they return. The entries left over and the memories
prepared later start from the queue head as in section 3.1. DIAG does not use
the batch and starts its first memory from the queue head. The stages of the
queue stream are listed below, with cycle 0 as above and memory ``k`` (from
1) of the mask moving through them ``k - 1`` cycles after the first.

.. list-table:: Queue pipeline
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Mask loaded, lowest group taken as the current group, other groups
       marked left.
   * - 1
     - Lowest memory of the group picked.
   * - 2
     - Descriptor read into the check stage.
   * - 3
     - Budget check, RRF read granted.
   * - 5
     - RRF word returned, spares left, memory in the queue.

A TEST or REPAIR accepted in cycle 5 or later therefore starts the whole
batch in the acceptance cycle, and one accepted earlier starts it in cycle 5.

3.3 Start latency
-----------------

The start pipeline of a TEST or REPAIR accepted with the batch complete is
given below.

.. list-table:: Start pipeline
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Command accepted, batch started, status TESTING.
   * - 1
     - ``slot.start`` high on every batch slot. The next queue entry starts
       if a slot is free and its weight fits.

A retest round loads the pick stage with the memories to retest in the cycle
``load.done`` is seen, and its first ``slot.start`` follows 6 cycles later.

4. Reports and Repair Rounds
============================

Each ``report`` sets the final status of its memory. A TEST run takes the
reported status as it is (PASS or FAIL). In a REPAIR run the first round runs
in MODE_REPAIR and takes PASS, REPAIRED or IRREPARABLE as reported.

When every memory of a round has started and reported and every slot is
released, and at least one memory was reported REPAIRED in that round, the
scheduler pulses ``load.req``, waits for ``load.done`` and starts a retest
round of exactly those memories. The mapping of retest reports is given below.
A memory can have at most three analysis rounds, so the retest after the
third analysis runs go/no-go (MODE_TEST) and RA2 does not write the RRF.

.. list-table:: Retest rounds
   :header-rows: 1

   * - Round
     - Mode
     - Report PASS
     - Report REPAIRED
     - Other report
   * - 2, 3
     - MODE_RETEST
     - REPAIRED
     - REPAIRED, retested in the next round
     - IRREPARABLE
   * - 4
     - MODE_TEST
     - REPAIRED
     - IRREPARABLE
     - IRREPARABLE

A round with no REPAIRED report ends the run. The scheduler then clears the
fresh flags of every memory that passed a retest, by a read-modify-write of
its RRF word, and ends the command. A memory whose status goes from REPAIRED
back to TESTING for a retest leaves CNT_REPAIR until its retest report, so the
counters equal the number of memories in each status. A memory whose report
is taken in the cycle of an ABORT keeps its result and is counted, because
the abort marks only the memories still testing after that report.

5. Abort
========

ABORT during a run pulses ``slot.abort`` in the next cycle, stops every new
start and empties the ready queue. Every memory that is TESTING in the
acceptance cycle and does not report in it is marked aborted, and its report
is dropped when it arrives. A report taken in the acceptance cycle is counted,
so that memory keeps its result. ``report.abort`` is registered high from the
cycle after the acceptance to the cycle of ``run.done``, and RA2 writes no new
spares once it has seen it (RA2 notes, section 3.6). The scheduler waits until
every slot is released and every started memory has reported. The aborted
memories are then set to NOT_TESTED.

In a REPAIR run the scheduler then visits, by read-modify-write, every memory
that was repaired in this run and whose retest has not ended. Every spare of
such a memory whose fresh flag is set is cleared, and the memory is set to
NOT_TESTED. RA2 writes the new spares of a memory before it reports REPAIRED,
and a write granted just after the ABORT still completes (interface 5.5), so a
dropped report with status REPAIRED marks its memory as repaired in the same
way as a counted one. The fresh flags of memories that passed their retest are
cleared in the same pass. An aborted memory that was not repaired in this run
is not visited, and its word keeps its spares and fresh flags. The chains are
then reloaded and the command ends. An ABORT during the load between two
rounds takes effect when the load has finished.

ABORT has no effect while an abort is already in progress, while the run is
already ending (fresh-flag pass, reload), during LOAD and FUSE_SENSE or
during the power-on load. ABORT during FUSE_PROG is described in section 2.3.

6. Repair Register File Use
===========================

The scheduler uses the ``sched`` port of the RRF for the spare counts of the
queue stream, also while idle (section 3.2), and for the read-modify-write
passes at the end of a REPAIR run. The first batch reads the spare use table
instead. The table is kept in flops beside the file and is written in the
same cycle as the file word, from the data written, by every writer (clear
pass, fuse merge, RA2 write-back, RRF_CMD write and the fresh-flag pass). The
RRF checker compares the table with every word read back
(``a_use_matches_word``), and the scheduler checker compares every batch
entry with the table while the batch is ready (``a_batch_spares_table``) and
with the queue stream entry that brings the same memory
(``a_batch_stream_match``). Reads of the pick pipeline can be in flight
back to back, and while idle they stop when the ready queue is full. The passes make one
read-modify-write at a time, five cycles per memory visited when the port is
free, and start only after every report of the run is in, so they never meet
an RA2 write to the same word.

7. Reset
========

The state machine, the valid bits, pointers and counts of every pipeline
stage, the slot registers, the status array and the counters are reset. The
data registers listed below are not, because each is read only under a valid
bit that is reset, and a reset would add a gate to each of their bits.
Because a netlist starts with every flop unknown, no unknown value of these
registers may reach a control decision, a port or a register read.

.. list-table:: Registers without reset
   :header-rows: 1

   * - Register
     - Read only while
   * - ``hmb_sched_pick`` mask copy, current group, output memory
     - A group is marked left, the current group has bits, ``out_valid``.
       The mask compare behind ``changed`` waits for the first load.
   * - ``hmb_sched_prep`` check entry, reads in flight, ready queue
     - ``check_valid``, ``flight_valid``, the queue count is not zero.
   * - ``hmb_sched_walk`` drop mask, write data
     - The walk runs, after the start that loads the mask.
