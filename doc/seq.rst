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
     - Microcode store write and read.
   * - ``slot``
     - ``hmb_slot_if.seq``
     - Start, stop, busy and end-sent per slot.
   * - ``lanes``
     - ``hmb_tbus_if.ctrl``
     - Command lane out and fail lane in, per slot.
   * - ``afail``
     - ``hmb_afail_if.src``
     - Attributed fails and dropped-fail pulses, per slot.

3. Microcode Store
==================

The store is a register array reset to zero. A write with ``uc.we`` set
replaces the word selected by ``uc.elem`` and ``uc.word`` (0 for UC_OPS, 1 for
UC_CTRL). ``uc.rdata`` is combinational and returns the selected word in the
same cycle. Reserved UC_CTRL bits are not stored and read as zero. All 32 bits
of UC_OPS are stored because a pause element uses the whole word as its
length. The store accepts writes at any time, so the register file must block
them while a slot is busy.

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
     - IDLE
     - 1
   * - ``T + 2``
     - SELECT, collar ID in ``addr[7:0]``
     - 1
   * - ``T + 3``
     - first OP, tag 0
     - 1

The first OP is on the lane three cycles after the start pulse. Every later
cycle carries the next OP, or nothing during a pause, until END. The tag
counter restarts at zero with every start and increments by one for every OP
and for END.

4.2 End
-------

END carries the tag after the last OP. ``slot.end_sent`` is high in the cycle
END is on the lane, and ``slot.busy`` is high from ``T + 1`` up to and
including that cycle. A program with ``N`` issue cycles (operations plus pause
cycles) puts END on the lane in cycle ``T + 3 + N``.

4.3 Stop
--------

``slot.abort`` is a pulse to every slot and ``slot.halt[s]`` a level to one
slot. Sampled in cycle ``A`` while a slot runs, either one replaces the item of
cycle ``A`` by END, which is on the lane in cycle ``A + 1``, so the lane
carries the items up to cycle ``A`` and one END. An abort in cycle ``T`` or
``T + 1`` is held, and the slot sends SELECT followed by END. A halt is ignored until
cycle ``T + 2``, so RA1 must drop a halt of the previous memory within two
cycles of the start. Stop inputs of an idle slot are ignored.

4.4 Pauses
----------

A pause element of length ``L`` leaves the lane idle for exactly ``L``
cycles. A pause of length zero issues nothing, and the walker steps over it
without producing a record. Successor tables (``hmb_seq_table``), rebuilt from
the store in three registered stages, give for every element its successor
with transparent pauses (length zero, no ``loop_en``) skipped and its clamped
loop target. When the successor or loop target is a looping pause of length
zero, the table also gives that pause's own loop target and successor, and the
walker takes the pause's loop decision in the same step. A looping pause of
length zero whose loop target is itself always leaves with a cleared counter,
so the table decides it without the counter. The tables settle three cycles
after a store write, and a slot must not be started earlier.

The walker spends one step without a record only when a looping pause of
length zero is reached directly from another looping pause of length zero. The issue stage loses no cycle as long as the walker is one record
ahead, which holds whenever an element before it takes two cycles or more, so
only such a chain between one-cycle elements (a single-word memory with one
operation per element) leaves an idle cycle.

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
read.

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
``bits`` is zero in every cycle without an accepted word.

7. Context Registers
====================

The issue state of a slot is held in the registers below, so that it can be
saved and restored for diagnosis. The walker and queue are refilled from the
element and loop count.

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

8. Assertions
=============

The bound checkers ``hmb_seq_sva`` and ``hmb_agen_sva`` check the properties
below.

.. list-table:: Checked properties
   :header-rows: 1

   * - Property
     - Meaning
   * - Start
     - A slot is started only when idle, and SELECT follows the start.
   * - Stop
     - An abort or halt of a running slot gives END in the next lane cycle.
   * - No gap
     - A running slot always has a current element, unless the walker has
       stepped over a chain of looping zero-length pauses (4.4).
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

The unit testbench (``dv/units/seq``) runs ``hmb_seq`` with a flat-port
harness under Verilator and cocotb. A Python expansion of the microcode gives
the expected lane word of every cycle from SELECT to END, and a loopback
collar model returns fails for chosen reads and END at random delays of 4 to
31 cycles, in order. The tests cover every algorithm of the march table, both
orders and directions with every background, single-word memories, loops and
pauses of every length including zero, eight slots at once with back-to-back
memories, abort and halt, fail attribution and dropped fails.
