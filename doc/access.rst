==========================================
Haast-MBISR APB Slave and Register File
==========================================

1. Design
=========

Software reaches the controller through an APB4 slave (``hmb_apb``) and a
register file with command decode (``hmb_csr``). The slave turns each APB
transfer into one request on the internal register bus (``hmb_reg_if``). The
register file serves two such buses, one from the APB slave and one from the
TAP, and answers every request it takes exactly one cycle later with a
registered acknowledge, read data and error flag. The register map and the
access rules are those of the Haast-MBISR Interface Specification, sections 4
and 5. This note gives the timing and the behaviour that the map leaves to the
implementation.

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
     - Microcode store port. ``word`` 0 selects UC_OPS, 1 selects UC_CTRL.
   * - ``rrf``
     - ``hmb_rrf_if.req_port``
     - Register access port of the repair register file.
   * - ``load``
     - ``hmb_load_if.mon``
     - Load state, load error, ``repair_done`` and the clear-pass status.
   * - ``tag_err``
     - ``hmb_afail_if.err``
     - One pulse per dropped fail, one bit per slot.
   * - ``irq``
     - out
     - IRQ.DONE and CTRL.IRQ_EN.

3. Timing
=========

3.1 Transfers
-------------

The slave launches the register request in the setup cycle of a transfer. The
register file takes it in the first access cycle and answers in the second,
so every transfer has exactly one wait state. The answer reaches ``pready``,
``prdata`` and ``pslverr`` without further logic except the reset gate.

An access to RRF_ADDR, RRF_CMD, RRF_DATA or RRF_FLAGS made while an RRF_CMD
access is in progress is held until that access ends, which adds wait states.
The same holds for the unmapped words between 0x180 and 0x1BC. Other
registers are served at the normal rate during that time.

3.2 Register bus
----------------

A master holds ``req`` and its request fields until ``ack``, and drops ``req``
in the cycle after ``ack``. The register file takes at most one request per
cycle and takes no request from a master in the cycle it acknowledges that
master.
A TAP request that meets an APB request is therefore taken one cycle after
the APB request.

3.3 Reset
---------

``pready`` is gated by ``rst_n``, so no transfer completes in a reset cycle.
Every register returns to its reset value after one ``clk`` edge with ``rst_n``
low. A transfer that is still in its access phase when ``rst_n`` rises is
launched again and completes normally.

4. Register Behaviour
=====================

The register file resolves the cases below, which the map leaves open.

.. list-table:: Implementation rules
   :header-rows: 1

   * - Case
     - Behaviour
   * - Write with some strobes low
     - Only bytes with ``pstrb`` high change. CMD, CTRL, IRQ, RRF_ADDR, RRF_CMD and RRF_FLAGS act only when ``pstrb[0]`` is high.
   * - Read of a write-only register
     - CMD and RRF_CMD read as zero without error.
   * - Flag set and write-one-to-clear in one cycle
     - The flag stays set (ERROR and IRQ).
   * - ERROR.LOAD
     - Set when the load error rises, and again at the end of every failing load.
   * - CNT_TAGERR
     - Counts every dropped fail of every slot and holds at 0xFFFF.
   * - RRF_CMD with a value other than 1 or 2
     - No action and no error.
   * - UC_OPS or UC_CTRL write with some strobes low
     - The other bytes are read from the store in the same cycle and written back.

A write to CMD gives a one-cycle ``run.cmd_valid`` pulse one cycle after the
register file takes it, with the opcode in ``run.cmd``. The scheduler decides
whether the command is taken, so a write to CMD never returns an error.

The microcode store must return ``uc.rdata`` for ``uc.elem`` and ``uc.word`` in
the same cycle, because reads and partial writes use it in the cycle they are
taken.

5. Assertions
=============

The bound checkers ``hmb_access_sva`` (on ``hmb_apb``) and ``hmb_csr_sva`` (on
``hmb_csr``) are compiled with ``rtl/hmb_sva.f`` in simulation. They check the
properties listed below.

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
     - ``run.cmd_valid`` is a single-cycle pulse, no microcode write while busy, no enable bit above the build's collars.
   * - ``hmb_csr_sva``
     - RRF request held until grant, read data only while an RRF_CMD read is waiting for it.
