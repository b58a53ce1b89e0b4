==============
Slot Scheduler
==============

1. Design
=========

``hmb_sched`` decodes the run commands, starts memories on the slots under the
power budget, collects the RA2 reports into the memory status array and
sequences the repair rounds, chain reloads and abort. It is made of four
submodules and a control state machine.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Function
   * - ``hmb_sched_prep``
     - Pending mask, pick of the next memory, descriptor check, RRF read of
       the spare counts and a four-entry queue of memories ready to start.
   * - ``hmb_sched_slots``
     - Slot occupancy, power weight in use, start decision and the per-slot
       start registers.
   * - ``hmb_sched_status``
     - Status of every memory (4 bits each, in flops) and the four result
       counters.
   * - ``hmb_sched_ffs``
     - Lowest set bit of a mask as a tree of two-input muxes, used for the
       memory pick, the free slot and the fresh-flag walk.

2. Commands
===========

A command is taken from ``run.cmd_valid`` in the cycle it is high. TEST,
REPAIR and LOAD are accepted only while ``run.busy`` is low. ``run.busy``
covers the command in progress and the power-on sequence (``load.busy`` high
or ``load.rrf_ready`` low).

.. list-table:: Command handling
   :header-rows: 1

   * - Opcode
     - Idle
     - Busy
   * - TEST, REPAIR
     - Run starts.
     - ``cmd_err``.
   * - LOAD
     - ``load.req``, then wait for ``load.done``.
     - ``cmd_err``.
   * - ABORT
     - Ignored.
     - Taken during a TEST or REPAIR run, ignored otherwise.
   * - DIAG, FUSE_SENSE, FUSE_PROG, RESUME, others
     - ``cmd_err``.
     - ``cmd_err``.

``run.busy`` rises in the cycle after acceptance. ``run.done`` is a one-cycle
pulse in the first cycle with ``run.busy`` low. ``run.run_cycles`` is the
number of cycles from the acceptance cycle to the ``done`` cycle. A refused
command gives a one-cycle ``cmd_err`` pulse in the next cycle and changes
nothing else. ``run.stopped`` is always low in this release.

3. Scheduling
=============

3.1 Memory pick
---------------

TEST and REPAIR clear every status to NOT_TESTED and the four counters in the
acceptance cycle and load the pending mask with the enable bits. The pick
stage takes the lowest pending memory each cycle. The check stage reads its
descriptor and drops it as SKIPPED with a ``weight_skip`` pulse when its
weight alone is above BUDGET. Otherwise it reads the memory's RRF word, and
the spares left are the descriptor's spares minus the valid spares of the
word (zero at least). The memory then enters the ready queue.

The slot stage starts the queue head when a slot is free and the weight in
use plus the head's weight is at most BUDGET. It takes the lowest free slot
and registers ``slot.start`` with ``mem``, ``desc``, ``mode``, ``rows_avail``
and ``cols_avail``. The status becomes TESTING in the same cycle. Only the
queue head can start, so memories start in ascending ID order and a later
memory never passes a waiting one. The queue keeps up to four memories ahead
of the head, so one memory can start per cycle while slots are free.

A slot stays occupied, and its weight in use, from its start until
``slot.released``. The per-slot outputs other than ``start`` hold their value
until the next start on that slot.

3.2 Latency
-----------

The first ``slot.start`` is high 6 cycles after the cycle in which TEST or
REPAIR is accepted, when the RRF port is not held by a higher-priority
requester. The stages are given below.

.. list-table:: Start pipeline
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Command accepted, lowest enabled memory picked.
   * - 1
     - Descriptor read, budget check.
   * - 2
     - RRF read granted.
   * - 4
     - RRF word returned, spares left written to the queue.
   * - 5
     - Slot and budget check on the queue head.
   * - 6
     - ``slot.start`` high.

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
counters always equal the number of memories in each status.

5. Abort
========

ABORT during a run pulses ``slot.abort`` in the next cycle, stops every new
start and empties the ready queue. Every memory that is TESTING in the
acceptance cycle is marked aborted, and its report is dropped when it arrives.
The scheduler waits until every slot is released and every started memory has
reported. The aborted memories are then set to NOT_TESTED.

In a REPAIR run the scheduler then visits, by read-modify-write, every memory
that was repaired in this run and has not passed its retest, and every aborted
memory. Every spare of such a memory whose fresh flag is set is cleared, and
the memory is set to NOT_TESTED. The fresh flags of memories that passed their
retest are cleared in the same pass. The chains are then reloaded and the
command ends. An ABORT during the load between two rounds takes effect when
the load has finished.

ABORT has no effect while an abort is already in progress, while the run is
already ending (fresh-flag pass, reload), during a LOAD command or during the
power-on load.

6. Repair Register File Use
===========================

The scheduler uses the ``sched`` port of the RRF for the spare counts before
each start and for the read-modify-write passes at the end of a REPAIR run.
Reads of the pick pipeline can be in flight back to back. The passes make one
read-modify-write at a time, five cycles per memory visited when the port is
free, and start only after every report of the run is in, so they never meet
an RA2 write to the same word.
