==================================
Sequencer and Address Generators
==================================

1. Design
=========

``hmb_seq`` holds the 16-element microcode store and one march context per
slot. Each context is an ``hmb_seq_ctx`` (element walker, record queue and
issue control) paired with an ``hmb_agen`` (address counters, scrambling,
command format, tags, tag history and fail lookup). A context issues one
command per cycle on its lane and never waits for read data, so the issue
order depends only on the program, the descriptor and the stop inputs.

The walker tables (``hmb_seq_table``) are shared by all contexts. Besides the
successor of every element they give the first record of the program and the
walker position behind it, so a started slot issues its first operation in
the cycle after SELECT.

The element walker runs ahead of the issue stage. It steps through the
element order and the loop counter, one element per cycle, and fills a
two-entry queue of element records. When the current element issues its last
operation, the next record is loaded in the same cycle, together with the
first address of its direction. Element boundaries, direction reversals, loops
and single-word memories therefore issue on consecutive cycles.

2. Ports
========

The ports of ``hmb_seq`` are listed below. ``NUM_SLOTS`` defaults to the
build's slot count.

.. list-table:: hmb_seq ports
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset.
   * - ``uc``
     - ``hmb_uc_if.seq``
     - Microcode store write and read, table readiness and program check.
   * - ``slot``
     - ``hmb_slot_if.seq``
     - Start, stop, busy and end-sent per slot.
   * - ``lanes``
     - ``hmb_tbus_if.ctrl``
     - Command lane out and fail lane in, per slot.
   * - ``afail``
     - ``hmb_afail_if.src``
     - Attributed fails and dropped-fail pulses, per slot.
   * - ``diag``
     - ``hmb_diag_if.seq``
     - Diagnosis stop and resume of slot 0, and ``stopped`` back to the
       scheduler.

3. Microcode Store
==================

The store is a register array reset to zero. A write with ``uc.we`` set
replaces the bytes of the word selected by ``uc.elem`` and ``uc.word`` (0 for
UC_OPS, 1 for UC_CTRL) whose ``uc.strb`` bits are set, and keeps the others.
``uc.rdata`` is a register that holds the word selected in the previous cycle,
so no path runs from the register file through the store and back to it.
Reserved UC_CTRL bits are not stored and read as zero. All 32 bits of UC_OPS
are stored because a pause element uses the whole word as its length. The
store accepts writes at any time, so the register file must block them while
a slot is busy.

The walker tables are rebuilt from the store in four registered stages.
``uc.ready`` is low for the four cycles after every cycle with ``uc.we`` set,
and for four cycles after reset. The tables reflect every write once
``uc.ready`` is high again. A slot must not be started while ``uc.ready`` is
low. ``uc.ready_next`` rises one cycle ahead of ``uc.ready``. The register
file sends a held command to the scheduler on ``uc.ready_next``, because the
command passes a register on the way and reaches a slot no earlier than the
next cycle.

``uc.program_ok`` is low while the stored program breaks the rule of the
interface specification (7.2) on looping pauses of length zero. For every
element up to the end of the program, the third stage checks whether the
element is such a pause and its successor or clamped loop target, with
transparent pauses skipped, is a different one. That stage registers one
flag per element and ``uc.program_ok`` is their NOR, so it is valid whenever
``uc.ready_next`` is high. The register file refuses TEST, REPAIR and DIAG while it is low, and a slot is
never started on such a program.

4. Issue Timing
===============

4.1 Start
---------

The table below gives the lane of a slot started by ``slot.start`` in cycle
``T``. The descriptor, collar ID and mode are sampled in cycle ``T`` only.

.. list-table:: Start sequence
   :header-rows: 1

   * - Cycle
     - Lane
     - ``slot.busy``
   * - ``T``
     - IDLE
     - 0
   * - ``T + 1``
     - SELECT, collar ID in ``addr[7:0]``
     - 1
   * - ``T + 2``
     - first OP, tag 0
     - 1

The first OP is on the lane two cycles after the start pulse. Every later
cycle carries the next OP, or nothing during a pause, until END. The tag
counter restarts at zero with every start and increments by one for every OP
and for END.

The first record and the first address are loaded in cycle ``T`` from the
tables and from the descriptor on the slot interface.

4.2 End
-------

END carries the tag after the last OP. ``slot.end_sent`` is high in the cycle
END is on the lane, and ``slot.busy`` is high from ``T + 1`` up to and
including that cycle. A program with ``N`` issue cycles (operations plus pause
cycles) puts END on the lane in cycle ``T + 2 + N``, plus the cycles spent
stopped for diagnosis (4.5).

4.3 Stop
--------

``slot.abort`` is a pulse to every slot and ``slot.halt[s]`` a level to one
slot. Sampled in cycle ``A`` while a slot runs or is stopped for diagnosis,
either one replaces the item of cycle ``A`` by END, which is on the lane in
cycle ``A + 1``, so the lane carries the items up to cycle ``A`` and one END.
An abort in cycle ``T`` is held, and the slot sends SELECT followed by END. A
halt is ignored in cycle ``T``, so RA1 must drop a halt of the previous memory
by cycle ``T + 1``. RA1 clears it with the start. Stop inputs of an idle slot
are ignored.

4.4 Pauses
----------

A pause element of length ``L`` leaves the lane idle for exactly ``L``
cycles. A pause of length zero issues nothing, and the walker steps over it
without producing a record. The successor tables give for every element its
successor with transparent pauses (length zero, no ``loop_en``) skipped and
its clamped loop target. When the successor or loop target is a looping pause
of length zero, the table also gives that pause's own loop target and
successor, and the walker takes the pause's loop decision in the same step. A
looping pause of length zero whose loop target is itself always leaves with a
cleared counter, so the table decides it without the counter.

A looping pause of length zero reached directly from another one would need
a second loop decision, which depends on the counter, in the same walker
step. Such programs are forbidden (interface specification 7.2) and flagged
by ``uc.program_ok`` (section 3). Every walker step of a program that may be
started therefore produces a record, and the issue stage never waits for the
walker. If such a program were started anyway, the walker would step over
the second pause without a record, and a chain between one-cycle elements
would leave one idle cycle per step.

4.5 Diagnosis stop
------------------

``diag.stop`` is a level from the fail log to slot 0. Sampled high in cycle
``S`` while the slot runs, it withholds the item of cycle ``S`` and freezes
the element, operation index, address, loop count, remaining pause length,
tag and history in place. The walker only fills its queue. Every item issued
before ``S`` completes normally, and fails keep being attributed. A stop that
comes with an abort or halt, or after END, is ignored. A stop in the cycle
that would issue END withholds END too.

``diag.stopped`` rises in cycle ``S + 2 * distance + read_lat + 11`` of the
memory's descriptor. That is the round trip bound of the interface
specification (6.4) after the lane cycle ``S`` of the last item issued, two
cycles of fail lookup and the log write, so every result of an issued
operation is in the log. ``diag.stopped`` stays high until ``diag.resume``,
an abort or a halt.

The scheduler sends ``diag.resume`` only while ``diag.stopped`` is high.
Sampled in cycle ``R``, it lets the withheld item of cycle ``S`` go out in
cycle ``R + 1`` (lane ``R + 2``), and the slot continues as if the cycles
``S`` to ``R`` had not happened. An abort or halt in a stopped slot sends END in the next lane
cycle. Only slot 0 has the diagnosis inputs, and the other slots keep running
while it is stopped.


5. Address Generation
=====================

The generator counts the physical row ``r`` and column-mux position ``m``. On
an element load both are set to zero (ascending) or to ``rows - 1`` and
``2^mux_log2 - 1`` (descending). The fast coordinate steps by one after the
element's last operation at each address, and on reaching its end value it
returns to its first value while the slow coordinate steps. Descending order is
the exact reverse of ascending order in both row-fast and column-fast modes.

Each coordinate has a flag for its end value. The flag is loaded from the
compare of the current value with the value before the end, so no compare
follows the counter add. An element ends when both flags are set and its last
operation issues. ``rows - 1``, ``rows - 2`` and ``2^mux_log2 - 1`` are
registered at the start.

The command carries the logical address ``(lrow << mux_log2) | lcol``, the
element's background code and the parities ``r[0]`` and ``m[0]`` of the
physical coordinates. The scramble is applied combinationally between the
counters and the lane register.

6. Tags and Fail Lookup
=======================

6.1 History
-----------

Each OP writes its logical row, logical column-mux position, element,
operation index and loop count into a 64-entry history at its tag. END writes
a zero entry. The history is an ``hmb_ram_1r1w`` instance with a registered
read. In the synthesis builds it is one ``fakeregfile_64x64`` macro per slot
(see the RAM mapping section of the repair storage notes).

6.2 In-flight window
--------------------

The tags in flight are the last ``W`` tags issued. ``W`` grows by one per
issued item up to 48. An accepted fail with distance ``d`` behind the tag
counter sets ``W`` to ``d - 1`` plus the item issued in that cycle, because
fails return in issue order and every older tag is then retired. A word on the
fail lane (``valid`` or ``last`` set) is accepted when its tag is in the window
and its collar ID equals the slot's collar. Otherwise it is dropped and
``afail.tag_err[s]`` pulses. After END has returned the window is empty, so a
later fail of that memory is dropped.

6.3 Latency
-----------

The table below gives the fail path timing for a word on ``lanes.fail[s]`` in
cycle ``k``.

.. list-table:: Fail lookup timing
   :header-rows: 1

   * - Cycle
     - Action
   * - ``k``
     - Fail word on the lane input.
   * - ``k + 1``
     - Registered word, window and collar check, history read.
   * - ``k + 2``
     - ``afail.fail[s]`` with ``valid`` and ``last`` as received, ``where``
       from the history and ``bits``, or a ``tag_err`` pulse.

Accepted words leave in arrival order, two cycles after they arrive.
``bits`` is zero in every cycle without an accepted word. The bits are
cleared before their register, so ``valid`` leaves its flop with a small load
and reaches the fail log macro and the RA1 capture registers within the cycle.

7. Context Registers
====================

The issue state of a slot is held in the registers below. A diagnosis stop
leaves them unchanged until the resume (4.5).

.. list-table:: Context registers
   :header-rows: 1

   * - Register
     - Unit
     - Content
   * - ``cur_q``
     - ``hmb_seq_ctx``
     - Current element record (element, loop count, operation word, order).
   * - ``op_q``
     - ``hmb_seq_ctx``
     - Operation index at the current address.
   * - ``pause_left_q``
     - ``hmb_seq_ctx``
     - Pause cycles left.
   * - ``row_q``, ``col_q``
     - ``hmb_agen``
     - Physical row and column-mux position.
   * - ``row_last_q``, ``col_last_q``
     - ``hmb_agen``
     - End-value flags of the coordinates.
   * - ``tag_q``, ``window_q``
     - ``hmb_agen``
     - Next tag and in-flight window.
   * - ``state_q``, ``drain_q``
     - ``hmb_seq_ctx``
     - Idle, running or stopped, and the drain cycles left after a stop.

8. Assertions
=============

The bound checkers ``hmb_seq_sva`` (per context), ``hmb_seq_diag_sva`` (store
and slot 0) and ``hmb_agen_sva`` check the properties below.

.. list-table:: Checked properties
   :header-rows: 1

   * - Property
     - Meaning
   * - Start
     - A slot is started only when idle and while ``uc.ready`` and
       ``uc.program_ok`` are high, and SELECT is issued in the start cycle.
   * - Table readiness
     - ``uc.ready`` is low for four cycles after a store write and high again
       after four cycles without one. ``uc.ready_next`` leads it by one cycle
       unless a write intervenes, and ``uc.program_ok`` holds once
       ``uc.ready_next`` is high.
   * - Stop
     - An abort or halt of a running or stopped slot gives END in the next
       lane cycle.
   * - No gap
     - A running slot always has a current element.
   * - Diagnosis hold
     - A stop withholds the item of its cycle, and a stopped slot issues no
       OP.
   * - Drain
     - ``stopped`` rises exactly ``2 * distance + read_lat + 11`` cycles after
       the stop is sampled, counted by the checker from the descriptor, and
       no attributed fail of slot 0 arrives while it is high.
   * - Resume
     - ``resume`` comes only while ``stopped`` is high, and the slot then
       runs again.
   * - Address range
     - Every OP's coordinates are inside the memory, and the end flags match
       a direct compare.
   * - Tags
     - Tags on the lane increment by one per item.
   * - Round trip
     - Every accepted fail and every END returns within 32 cycles of its
       lane cycle.

9. Verification
===============

The unit testbench (``dv/units/seq``) runs ``hmb_seq`` together with the fail
log ``hmb_flog`` in a flat-port harness under Verilator and cocotb. A Python
expansion of the microcode gives the expected lane word of every cycle from
SELECT to END, with the gaps of diagnosis stops, and a loopback collar model
returns fails for chosen reads and END at random delays of 4 to 31 cycles, in
order. For stop tests the delays stay within the round trip bound of the
memory's distance and read latency.

The tests cover every algorithm of the march table, both orders and directions
with every background, single-word memories, loops and pauses of every length
including zero, eight slots at once with back-to-back memories, abort and
halt, fail attribution and dropped fails, a start in the first cycle with
``uc.ready`` high after a rewrite of the whole store, byte-masked store writes
with the registered readback (``test_store_masked_write``), the lead of
``uc.ready_next`` and the program check behind it (``test_ready_next``), and
diagnosis stops. The
stop tests hold slot 0 at an element boundary, at a direction reversal, inside
a loop, inside a pause, before every issue cycle of a short program (END
included), and leave it by resume, abort and halt. A stop after END is shown
to be ignored. The fail log tests are described in the fail log notes.

Every store load compares ``uc.program_ok`` with the pause rule as the bench
model evaluates it. ``test_zero_pause_chain`` loads programs that break the
rule through a successor and through a loop target, directly and across a
transparent pause, at the start of a program and at the end of one without
``last``. Programs at the edge of the rule (a single looping pause, loops to
the pause itself, looping pauses after the last element) must give
``uc.program_ok`` high and run cycle-exact between one-cycle elements. The
test runs as its own pytest item (``test_seq_zero_pause_chain``).
