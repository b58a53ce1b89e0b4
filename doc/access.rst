=====================================================
Haast-MBISR Access Unit: APB, TAP and Register File
=====================================================

1. Design
=========

Software reaches the controller through an APB4 slave (``hmb_apb``) and, when
``TAP_EN`` is set, through the register-access data register of an IEEE
1149.1 TAP (``hmb_tap``). Both turn each transfer into one request on an
internal register bus (``hmb_reg_if``). The register file with command decode
(``hmb_csr``) serves the two buses and answers every request it takes with a
registered acknowledge, read data and error flag, one cycle after it takes the
request or, for a fail log read, one cycle after the log returns the entry.
Three parts of the register file are placed in submodules of their own.
``hmb_csr_flog`` holds the fail log registers and their read path,
``hmb_csr_uc`` the registers that drive the microcode store port and the flag
that holds a command behind a store write, and ``hmb_csr_rrf`` RRF_DATA,
RRF_FLAGS and the RRF_CMD access with its range check. RRF_ADDR, the rest of the map, the
decode, the command and the error and interrupt flags stay in ``hmb_csr``.

The TAP consists of the controller (``hmb_tap_fsm``), the instruction and data
registers in ``hmb_tap``, and the crossing into ``clk`` (``hmb_tap_cdc``). Its
``clk`` half is a master on the register file's TAP port, like the APB slave.

The register map and the access rules are those of the Haast-MBISR Interface
Specification, sections 4, 5 and 16. This note gives the timing and the
behaviour that the map leaves to the implementation.

2. Ports
========

The ports of ``hmb_apb`` are listed below. All are in the ``clk`` domain.

.. list-table:: ``hmb_apb`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - APB4 request. ``pprot`` is accepted and ignored.
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - APB4 answer, driven from the register file answer flops.
   * - ``regs``
     - ``hmb_reg_if.master``
     - Register bus toward ``hmb_csr``.

The ports of ``hmb_tap`` are listed below.

.. list-table:: ``hmb_tap`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``tck``, ``trst_n``, ``tms``, ``tdi``
     - in
     - TAP clock, asynchronous reset, mode and data in.
   * - ``tdo``, ``tdo_en``
     - out
     - Data out and its enable, both from flops on the falling edge of ``tck``.
   * - ``clk``, ``rst_n``
     - in
     - Clock and reset of the register bus side.
   * - ``regs``
     - ``hmb_reg_if.master``
     - Register bus toward ``hmb_csr``, in the ``clk`` domain.

The ports of ``hmb_csr`` are listed below.

.. list-table:: ``hmb_csr`` ports
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``apb``, ``tap``
     - ``hmb_reg_if.slave``
     - Register bus slaves. APB wins when both request in one cycle.
   * - ``run``
     - ``hmb_run_if.csr``
     - Command pulse, enables, budget and CTRL.ABORT_STOP to the scheduler, status and counters back.
   * - ``uc``
     - ``hmb_uc_if.csr``
     - Microcode store port, driven from registers. ``word`` 0 selects UC_OPS, 1 selects UC_CTRL, ``strb`` gives the bytes written. ``ready_next`` reports the sequencer tables current from the next cycle.
   * - ``rrf``
     - ``hmb_rrf_if.req_port``
     - Register access port of the repair register file.
   * - ``load``
     - ``hmb_load_if.mon``
     - Load state, load error, ``repair_done`` and the clear-pass status.
   * - ``tag_err``
     - ``hmb_afail_if.err``
     - One pulse per dropped fail, one bit per slot.
   * - ``fuse``
     - ``hmb_fuse_if.csr``
     - Error pulse, next blank record and bad record count of the fuse controller.
   * - ``diag``
     - ``hmb_diag_if.csr``
     - STOP_N to the fail log, the log's entry read port, COUNT and DROPPED.
   * - ``irq``
     - out
     - IRQ.DONE and CTRL.IRQ_EN.

3. Timing
=========

3.1 Transfers
-------------

The slave launches the register request in the setup cycle of a transfer. The
register file takes it in the first access cycle and answers in the second,
so a transfer has one wait state unless the register file holds it or the
read is slower (4.1, 4.3). The answer reaches ``pready``, ``prdata`` and ``pslverr`` without further logic
except the reset gate.

The register file holds a request, which adds wait states, in the cases
listed below. The other port is served at the normal rate meanwhile, except
during a fail log read or a microcode read.

.. list-table:: Held requests
   :header-rows: 1

   * - Request
     - Held while
   * - RRF_ADDR, RRF_CMD, RRF_DATA, RRF_FLAGS and the unmapped words between 0x180 and 0x1AF
     - An RRF_CMD access is in progress.
   * - CMD
     - The previous command has not yet reached the scheduler, at most five cycles (4.2).
   * - Any request of either port
     - A fail log read is waiting for the log (4.3).
   * - Any request of either port
     - A microcode read is waiting for the sequencer's readback, two cycles (4.1).

3.2 Register bus
----------------

A master holds ``req`` and its request fields until ``ack``, and drops ``req``
in the cycle after ``ack``. The register file takes at most one request per
cycle and takes no request from a master in the cycle it acknowledges that
master. A TAP request that meets an APB request is therefore taken one cycle
after the APB request.

3.3 Reset
---------

``pready`` is gated by ``rst_n``, so no transfer completes in a reset cycle.
Every register returns to its reset value after one ``clk`` edge with ``rst_n``
low. A transfer that is still in its access phase when ``rst_n`` rises is
launched again and completes normally.

4. Register Behaviour
=====================

4.1 Implementation rules
------------------------

The register file resolves the cases below, which the map leaves open.

.. list-table:: Implementation rules
   :header-rows: 1

   * - Case
     - Behaviour
   * - Write with some strobes low
     - Only bytes with ``pstrb`` high change. CMD, CTRL, IRQ, RRF_ADDR, RRF_CMD, RRF_FLAGS, FLOG_CTRL and FLOG_PTR act only when ``pstrb[0]`` is high.
   * - Read of a write-only register
     - CMD and RRF_CMD read as zero without error.
   * - Flag set and write-one-to-clear in one cycle
     - The flag stays set (ERROR and IRQ).
   * - ERROR.LOAD
     - Set when the load error rises, and again at the end of every failing load.
   * - ERROR.FUSE
     - Set by every ``fuse.err`` pulse.
   * - CNT_TAGERR
     - Counts every dropped fail of every slot and holds at 0xFFFF.
   * - RRF_CMD with a value other than 1 or 2
     - No action and no error.
   * - UC_OPS or UC_CTRL write with some strobes low
     - The sequencer keeps the other bytes of the stored word.
   * - FLOG_CTRL above 96
     - Reads back as written. The log is given 96.
   * - Refused read (FLOG_DATA while ``run.busy`` is high and ``run.stopped`` low)
     - Read data zero with the error. A read taken while BUSY is set only
       for a command that has not yet reached the scheduler is served
       (interface specification 15.3).
   * - FLOG registers with ``FAIL_LOG_EN`` at 0
     - Read as zero. Writes to FLOG_CTRL and FLOG_PTR complete without error and change nothing. FLOG_DATA is refused while busy as above.

A microcode access is registered onto ``uc`` in the cycle after the take.
The sequencer writes the store in that cycle and registers the addressed word
as ``uc.rdata``, which the register file samples in the next cycle, so a read
is answered three cycles after the take and has three wait states. No request
of either port is taken while a microcode read is out. A write is answered in
the cycle after the take like any other.

4.2 Commands
------------

A write to CMD is passed to the scheduler as a one-cycle ``run.cmd_valid``
pulse with the opcode in ``run.cmd``. The pulse comes one cycle after the
register file takes the write when ``uc.ready_next`` is high and no microcode
write is on ``uc`` in the cycle of the take. Otherwise the command waits in
the register file until both hold, and the pulse follows one cycle later. The
sequencer drops ``uc.ready_next`` for three cycles after every microcode store
write, which reaches it one cycle after the take, so the wait is at most four
cycles. The scheduler decides whether the command is taken, so a write to CMD
never returns an error.

From the take of a CMD write until the cycle after its pulse, a further CMD
write is held and idle-only writes are refused. This keeps the pulse a single
cycle, lets the scheduler refuse a second command as it would while BUSY is
set, and keeps the microcode store unchanged under a command that has not yet
raised BUSY.

4.3 Fail log reads
------------------

A read of FLOG_DATA[w] is served from the entry at FLOG_PTR. When FLOG_PTR is
at or above COUNT, or ``FAIL_LOG_EN`` is 0, it reads zero with the normal
timing. Otherwise the register file raises ``diag.rd_req`` for one cycle in
the cycle after it takes the read, with the entry index on ``diag.rd_entry``,
and holds the index until the log returns the entry with ``diag.rd_valid``.
The word is selected from ``diag.rd_data`` and answered in the next cycle. No
other request of either port is taken meanwhile. With a log read latency of
``L`` cycles from ``diag.rd_req`` to ``diag.rd_valid``, an APB read of
FLOG_DATA has ``L + 2`` wait states.

FLOG_PTR increments, wrapping from 127 to 0, when a read of FLOG_DATA[6] is
taken, whether or not the entry is held. A refused read does not move it.

4.4 Repair register file access
-------------------------------

An RRF_CMD read raises the request on the register port of the repair
register file in the cycle after the register file takes the write to
RRF_CMD. An RRF_CMD write first spends one cycle in a check state, in which
every spare that RRF_DATA marks valid is compared with the memory of the
collar in RRF_ADDR. Row spares 0 to 3 must be below the descriptor's ``rows``
and column spares 4 to 7 below its ``width``. The ``rows`` and ``width`` of
RRF_ADDR are registered from the descriptor table every cycle, so the table
read and the compares sit in separate cycles. RRF_ADDR cannot change during
the access, and the register holds its size by the check cycle even when
RRF_ADDR was written in the cycle before RRF_CMD.

A read or write with a collar ID at or above the build's collar count is
refused in the cycle that takes the RRF_CMD write. The file has only
``NUM_COLLARS`` words and takes the low bits of the ID, so the ID is compared
in full here. The access stays idle and raises no request, and ERROR.CMD is
set on the next edge. A refused read clears RRF_DATA and RRF_FLAGS, and a
refused write leaves them as they are.

When a spare fails the compare, the write is refused. The check state
returns to idle without a request, ERROR.CMD is set on the same edge, and the
word, its fresh flags and RRF_DATA and RRF_FLAGS keep their values. The
register write to RRF_CMD has already been answered without an error. An
accepted write raises the request in the cycle after the check. The timing
of both commands is given below, counted from the cycle in which the
register file takes the RRF_CMD write.

.. list-table:: RRF_CMD timing
   :header-rows: 1

   * - Command
     - Port request
     - RRF_READY high again, at the earliest
   * - Read (1)
     - Cycle 1
     - Cycle 4, the cycle after the read data returns
   * - Write (2), accepted
     - Cycle 2
     - Cycle 3, the cycle after the grant
   * - Write (2), refused
     - None
     - Cycle 2, together with ERROR.CMD
   * - Read or write, collar ID not below the collar count
     - None
     - Stays high, ERROR.CMD in cycle 1

5. TAP
======

5.1 Controller and registers
----------------------------

``hmb_tap_fsm`` is the 16-state controller of IEEE 1149.1 with the standard's
state encoding. Every TAP flop is cleared asynchronously by the ``tck``
reset, which falls with ``trst_n`` and rises on the second rising edge of
``tck`` after ``trst_n`` has risen (``hmb_sync`` as a reset synchronizer). The
controller therefore ignores ``tms`` for those two edges and stays in
Test-Logic-Reset.

The instruction register captures ``0101`` and takes its new value on the
rising edge of ``tck`` that leaves Update-IR. Test-Logic-Reset loads IDCODE.
BYPASS, IDCODE and REG_ACCESS share one 46-bit shift register, which shifts
in at the top bit of the selected register's length (bit 0, 31 or 45) and out
at bit 0. A REG_ACCESS update starts the access on the rising edge of ``tck``
that leaves Update-DR. Both updates act half a ``tck`` cycle later than the
falling edge named by the standard, which cannot be seen at the pins.

``tdo`` and ``tdo_en`` are registered on the falling edge of ``tck``.
``tdo_en`` rises on the falling edge in Shift-IR or Shift-DR and falls on the
first falling edge outside them, or at once with the ``tck`` reset. ``tdo`` is
not reset and holds its last value outside those states, so it changes only
on a falling edge.

5.2 Crossing
------------

The crossing ``hmb_tap_cdc`` carries one access at a time with a four-phase
handshake, as shown below. Only the request and the acknowledge pass through
synchronizers (``hmb_sync``, two flops).

Every signal that enters a synchronizer is driven directly by a flop of its
own domain, with no logic between that flop and the synchronizer's first
stage. The request comes from ``req_tck_q`` in ``tck`` and the acknowledge
from ``ack_clk_q`` in ``clk``. A decode of the transfer state in front of the
synchronizer can glitch after a ``clk`` edge, and ``tck`` could sample the
glitch as an acknowledge. ``ack_clk_q`` is therefore a flop of its own that
is set and cleared on the same edges on which the transfer state enters and
leaves its acknowledge value, so the handshake timing is that of the state.

.. list-table:: TAP access handshake
   :header-rows: 1

   * - Step
     - Domain
     - Action
   * - 1
     - ``tck``
     - Update-DR with START loads write, address and data and raises the request.
   * - 2
     - ``clk``
     - The synchronized request is seen high. The fields are copied into ``clk`` flops and the register bus request is raised.
   * - 3
     - ``clk``
     - The register file answers. Read data and error are kept in ``clk`` flops and the acknowledge is raised.
   * - 4
     - ``tck``
     - The synchronized acknowledge is seen high. The result is copied into the capture register and the request is dropped.
   * - 5
     - ``clk``
     - The request is seen low and the acknowledge is dropped.
   * - 6
     - ``tck``
     - The acknowledge is seen low. READY is set.

The request fields are stable from step 1 until step 4, and the answer from
step 3 until step 5, so the unsynchronized fields are sampled only while they
are steady. Both paths need a maximum delay constraint in place of a timing
path between the clocks. With ``tck`` at 50 MHz and ``clk`` at 480 MHz, step 6
is reached on the fifth rising edge of ``tck`` after the edge that leaves
Update-DR, so a Capture-DR on the sixth edge or later captures READY.
``test_tap[tap_registers]`` (``make test``) checks this capture with ``clk``
at 500 MHz. The capture edge holds whenever steps 2 and 3 take less than
one ``tck`` period, which they do for any ``clk`` above 250 MHz.

5.3 Resets
----------

The ``tck`` reset and the Test-Logic-Reset state clear the request and the
result on the ``tck`` side. If the ``clk`` side had already accepted the
access, it finishes it. When it sees the request fall before the register
file has answered, it drops the answer and returns to idle without raising
the acknowledge. When the acknowledge is already up, it falls as in step 5.
The next access can start as soon as the acknowledge is seen low, and the
``clk`` side takes it as a new request because it has seen the request low.

The request synchronizer reads low while ``rst_n`` is low, so after a ``clk``
reset its output is used only from the second cycle after reset, when it
shows the real request again (``settle_q``). A request that is high in that
cycle was raised before or during the reset, and its access may already have
run. The ``clk`` side refuses it. The refusal takes the place of steps 2 and
3 of the handshake. The answer flops are loaded with read data zero and the
error flag, and the acknowledge rises in the same cycle, with no register bus
request. The ``tck`` side completes the access as in steps 4 to 6, with
READY and ERROR set. The ``clk`` side arms (``armed_q``) once it sees the
request low, and from then on it accepts every request.

A ``clk`` reset drops an acknowledge that may still be on its way through
the ``tck`` synchronizer. If the ``tck`` side sees it, it completes the
access with the real answer and drops the request, while the ``clk`` side
can already have sampled the request high after the reset and refuses it.
That refusal is a short acknowledge pulse, because the request is seen low
two cycles later. It reaches a new request only when the new request rises
on the very next ``tck`` edge, which Update-DR with START allows when the
acknowledge was seen on the edge into Update-DR. The new access then
completes with ERROR and is not performed (interface specification 16.2).
No request reaches the register file twice, because a request that is seen
high after the reset is only refused.

A request on the ``tck`` side can therefore wait only for a handshake in
progress. The ``clk`` side either accepts or refuses every request that it
sees while idle, and the ``tck`` side drops its request on every acknowledge
it sees. Without ``trst_n`` the ``tck`` flops start in any state, including a
request flop at 1. Five ``tck`` cycles with ``tms`` high reach
Test-Logic-Reset, which clears the request and the result, and the
acknowledge synchronizer follows ``ack_clk_q`` after two more edges. The
first access after Test-Logic-Reset is then served normally.

A cancelled request stays low for at least five ``tck`` cycles, because no
path through the controller leads from Test-Logic-Reset to Update-DR faster.
The ``clk`` side sees that low for any ``clk`` faster than ``tck``.

6. Assertions
=============

The bound checkers ``hmb_access_sva`` (on ``hmb_apb``), ``hmb_csr_sva`` (on
``hmb_csr``) and ``hmb_tap_cdc_sva`` (on ``hmb_tap_cdc``) are compiled with
``rtl/hmb_sva.f`` in simulation. Like every bound checker that sees a reset,
each holds its properties off until its first reset has been applied, because
before it the simulator's random initial state is checked instead of the
design. The flag that records the reset is cleared by an initial block,
which only simulation runs. The ``tck`` side properties of
``hmb_tap_cdc_sva`` start at the first ``tck`` reset or Test-Logic-Reset. The
checkers check the properties listed below.

.. list-table:: Checked properties
   :header-rows: 1

   * - Checker
     - Property
   * - ``hmb_access_sva``
     - ``pready`` low in reset, at least one wait state, ``pslverr`` only with ``pready``, APB master holds its request until ``pready``.
   * - ``hmb_access_sva``
     - Register bus request held until ``ack``, ``ack`` for one cycle and only with ``req``.
   * - ``hmb_csr_sva``
     - At most one acknowledge per cycle, TAP never answered in the cycle APB is.
   * - ``hmb_csr_sva``
     - ``run.cmd_valid`` is a single-cycle pulse and comes only while ``uc.ready`` is high, no microcode write while busy or while a command waits, no enable bit above the build's collars.
   * - ``hmb_csr_sva``
     - RRF request held until grant, read data only while an RRF_CMD read is waiting for it.
   * - ``hmb_csr_sva``
     - No RRF request names a collar at or above the collar count (``a_rrf_req_present``), no RRF write request holds a valid spare at or above the ``rows`` or ``width`` of its collar (``a_rrf_write_in_memory``), and a refused command ends the access without a request (``a_rrf_refused_no_request``).
   * - ``hmb_csr_sva``
     - One fail log read at a time, ``diag.rd_valid`` only while a read waits, no acknowledge while it waits, acknowledge in the cycle after the entry returns.
   * - ``hmb_csr_sva``
     - A microcode read is answered exactly three cycles after its take, with ``uc.elem`` and ``uc.word`` held, no take and no acknowledge in between, and never a read and a write on ``uc`` together.
   * - ``hmb_tap_cdc_sva``
     - Request and its fields held until the acknowledge is seen or a cancel, no new request while the acknowledge is seen high, request dropped after the acknowledge.
   * - ``hmb_tap_cdc_sva``
     - Acknowledge raised only while the request is seen, held while it is seen and dropped after it falls, answer stable while the acknowledge is up, a request accepted only once armed.
   * - ``hmb_tap_cdc_sva``
     - A request is refused only when it is high in the first settled cycle after a ``clk`` reset, before the ``clk`` side has armed (``a_refuse_unarmed``), and the refusal raises the acknowledge with read data zero and the error flag (``a_refuse_answer``). The ``clk`` side stays armed until its next reset (``a_armed_sticky``). A request seen while idle is accepted or refused in that cycle (``a_req_taken``).
   * - ``hmb_tap_cdc_sva``
     - The acknowledge flop equals the acknowledge value of the transfer state (``a_ack_flop``). Each request, one high phase of the synchronized request, is accepted or refused at most once (``a_accept_once``), and only a request so taken is acknowledged (``a_ack_taken``).
   * - ``hmb_tap_cdc_sva``
     - TAP register bus request held until ``ack`` with its fields, dropped after ``ack``, no bus request while the acknowledge is up.
