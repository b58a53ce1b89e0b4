===================
Diagnostic Fail Log
===================

1. Design
=========

``hmb_flog`` records the attributed fails of the memory under diagnosis and
stops the march on a chosen fail. It is present when ``FAIL_LOG_EN`` is 1.
DIAG runs one memory at a time in slot 0, so the log watches slot 0 only. A
memory started there in MODE_DIAG is logged from its start until its END
returns from the tag history. Fails of any other mode are not logged.

Every attributed fail of the memory (``valid`` set, ``last`` clear) is
written as one entry, at one entry per cycle and without stalling the slot.
The entries are held in an ``hmb_ram_1r1w`` of ``FLOG_DEPTH`` = 128 words of
type ``flog_entry_t``, written at the entry count. The collar ID comes from
``slot.mem[0]`` at the start, and the position and fail bits from the
attributed fail. A fail that arrives with 128 entries held is counted in
``dropped`` instead (16 bits, saturating).

2. Ports
========

The ports of ``hmb_flog`` are listed below.

.. list-table:: hmb_flog ports
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset.
   * - ``slot``
     - ``hmb_slot_if.flog``
     - ``start``, ``mem`` and ``mode`` of slot 0.
   * - ``afail``
     - ``hmb_afail_if.dst``
     - Attributed fails of slot 0.
   * - ``diag``
     - ``hmb_diag_if.flog``
     - Arm, resume, STOP_N and the stop from the scheduler and the register
       file, the stop to the sequencer, the entry read port, the count and
       the drop count.

3. Operation
============

3.1 Clear
---------

``diag.arm`` (DIAG accepted) and ``diag.resume`` (RESUME accepted) clear the
entry count and the drop count. The entry store itself is not cleared, which
is why reads at or above the count return zero (3.4). No fail may arrive in a
cycle with ``arm`` or ``resume``, which holds because the scheduler arms only
while idle and resumes only a drained, stopped slot.

3.2 Stop
--------

The memory's fail count starts at zero at the memory's start and again at
every resume. It counts every logged or dropped fail. STOP_N (``diag.stop_n``)
is sampled at the start, and a value above 96 is taken as 96. When the fail
that brings the count to STOP_N arrives, ``diag.stop`` rises in the next cycle
and stays high until ``diag.resume``, ``diag.arm``, the next start on slot 0
or the return of the memory's END. STOP_N of zero never stops.

The sequencer samples ``diag.stop`` and withholds the item of that cycle
(sequencer notes, 4.5). With the lookup of the attributed fail, the lane of
slot 0 carries no OP later than three cycles after the fail that reaches
STOP_N has returned on the slot's fail lane. If END has already been issued
by then, the stop is ignored and the memory completes. Fails of operations
issued before the stop keep arriving and are logged and counted, and the log
has room for them, because 96 entries plus one round trip of reads (at most
32) fit in 128. ``diag.stopped`` rises only after the last of them has been
written.

3.3 Entry
---------

An entry holds the fields below. The register file maps them onto
FLOG_DATA[0] to FLOG_DATA[6] as given in section 15.3 of the interface
specification.

.. list-table:: flog_entry_t (MSB first)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``collar``
     - 8
     - Collar ID of the memory.
   * - ``where.row``
     - 14
     - Logical row.
   * - ``where.col``
     - 4
     - Logical column-mux position.
   * - ``where.elem``
     - 4
     - Element.
   * - ``where.op``
     - 3
     - Operation index.
   * - ``where.loop``
     - 8
     - Loop count.
   * - ``bits``
     - 144
     - One bit per miscompared IO.

3.4 Reads
---------

The register file reads one entry per request. ``diag.rd_req`` in cycle ``c``
with ``diag.rd_entry`` gives ``diag.rd_valid`` in cycle ``c + 1`` for one
cycle, with ``diag.rd_data`` holding the entry, or zero when the entry index
was at or above ``diag.count`` in cycle ``c``. Requests can be made in every
cycle. ``diag.rd_data`` keeps its value until the next answer. Reads are meant
for a stopped or idle log, and a read of the entry written in the same cycle
returns the old content.

3.5 Status
----------

The outputs below are registered and follow the log in every cycle.

.. list-table:: Status outputs
   :header-rows: 1

   * - Output
     - Width
     - Content
   * - ``diag.count``
     - 8
     - Entries held, 0 to 128.
   * - ``diag.dropped``
     - 16
     - Fails not logged since the last clear, saturating at 65,535.
   * - ``diag.stop``
     - 1
     - Stop request to slot 0.

4. Timing
=========

The table below gives the timing for an attributed fail of slot 0 in cycle
``k``, which is two cycles after the fail word arrived on the slot's fail
lane.

.. list-table:: Fail timing
   :header-rows: 1

   * - Cycle
     - Action
   * - ``k``
     - ``afail.fail[0]`` valid, entry written at the count.
   * - ``k + 1``
     - Count (or drop count) updated. When this was the STOP_N-th fail,
       ``diag.stop`` is high and slot 0 withholds the item of this cycle
       (sequencer notes, 4.5).

``diag.stop`` leaves a register, so the stop adds no logic in front of the
sequencer's issue control.

5. Assertions
=============

The bound checker ``hmb_flog_sva`` (``rtl/flog/flog_sva.f``) checks the
properties below against its own copy of the run state and fail count.

.. list-table:: Checked properties
   :header-rows: 1

   * - Property
     - Meaning
   * - Count range
     - The count never exceeds 128.
   * - One write per cycle
     - The count grows by at most one per cycle, and a write goes to the
       entry at the count.
   * - Every fail kept
     - Every fail of a DIAG memory is written or counted as dropped, and a
       drop happens only with 128 entries held.
   * - Clear
     - Arm and resume clear the count, the drop count and the stop, and no
       fail arrives with them.
   * - Stop
     - The stop is high only while a DIAG memory runs, rises exactly on the
       STOP_N-th fail (above 96 taken as 96) and holds until it is cleared.
   * - Start
     - Slot 0 starts a memory only after the END of a DIAG memory has
       returned, and no END of any memory reaches the log in the cycle of a
       DIAG start or the cycle after it. An END in the cycle after the start
       would otherwise clear the new memory's run flag, and its fails would
       be lost.
   * - Reads
     - Every request is answered in the next cycle, only then, and an entry
       at or above the count reads as zero.

6. Verification
===============

The log is verified in the sequencer unit testbench (``dv/units/seq``), where
it drives the stop of slot 0 and a Python model of the log gives the expected
entries, counts and stop cycles. ``test_flog_stop_resume`` stops March C runs
at STOP_N of 1, 5 and 17 several times per memory, reads every entry and the
one above the count while stopped, and resumes. ``test_flog_limits`` covers
STOP_N above 96, STOP_N of zero with more than 128 fails and drops, and two
memories in one run, whose entries accumulate while each memory restarts the
stop count. After every run all 128 entries are read back and compared.

The register side and the DIAG command are not part of this bench. They are
tested at the top level in ``dv/tests/test_diag.py``.
