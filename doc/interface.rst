=====================================
Haast-MBISR Interface Specification
=====================================

1. Design
=========

Haast-MBISR tests and repairs up to 256 embedded SRAMs from one shared
controller. The controller runs march algorithms from a microcode store on up
to eight memories at once (one per slot), collects the fails of each memory in
a redundancy-analysis slice while the march runs (RA1), searches the remaining
faults for an optimal row and column repair (RA2), keeps the repair in a
repair register file and shifts it into the memories' collars over four serial
chains. Software starts and watches it over APB4.

``hmb_top`` contains the controller, the test bus and one collar per SRAM. The
SRAM macros sit outside ``hmb_top``. Each collar has a functional port toward
the SoC and a macro port toward its SRAM.

The block is configured at build time by a constant descriptor table
(``hmb_build_pkg``, section 8) and the three option parameters listed below.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``FAIL_LOG_EN``
     - 1
     - Diagnostic fail log present (section 15).
   * - ``FUSE_EN``
     - 1
     - Fuse controller present (section 12).
   * - ``TAP_EN``
     - 1
     - IEEE 1149.1 TAP present (section 16).

When an option is off its ports stay, its outputs are tied inactive (zero) and
the CONFIG register reports it absent.

2. Ports
========

The ports of ``hmb_top`` are listed below by group. ``NC`` is the number of
collars, ``DW`` the widest data word of the build (``PORT_DW``), ``AW`` the
widest address (``PORT_AW``) and ``MDW`` is ``DW + 4``.

.. list-table:: Clock, reset and status
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Test and APB clock, 480 MHz target.
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset of the ``clk`` domain.
   * - ``repair_done``
     - out
     - 1
     - Repair data loaded and checked in every collar (section 11).
   * - ``busy``
     - out
     - 1
     - Same as STATUS.BUSY in every cycle.
   * - ``irq``
     - out
     - 1
     - IRQ.DONE and CTRL.IRQ_EN.

.. list-table:: APB4 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - Write data, byte strobes, protection (accepted and ignored).
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - Read data, ready, error.

.. list-table:: IEEE 1149.1 TAP
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tck``, ``trst_n``, ``tms``, ``tdi``
     - in
     - 1
     - TAP clock (up to 50 MHz), asynchronous active-low TAP reset, mode, data in.
   * - ``tdo``, ``tdo_en``
     - out
     - 1
     - Data out and its enable. Zero when ``TAP_EN`` is 0.

.. list-table:: eFuse macro
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``efuse_addr``
     - out
     - ``FUSE_AW``
     - Record index.
   * - ``efuse_sense``
     - out
     - 1
     - One-cycle request to sense the record at ``efuse_addr``.
   * - ``efuse_rvalid``, ``efuse_rdata``
     - in
     - 1, 32
     - Sensed record, valid for one cycle.
   * - ``efuse_prog``
     - out
     - 1
     - Program pulse for bit ``efuse_bit`` of record ``efuse_addr``.
   * - ``efuse_bit``
     - out
     - 5
     - Bit to program.

.. list-table:: Functional port, one per collar (index ``c``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``func_req[c]``, ``func_we[c]``
     - in
     - 1
     - Access request and write enable.
   * - ``func_addr[c]``
     - in
     - AW
     - Logical word address.
   * - ``func_wdata[c]``, ``func_wmask[c]``
     - in
     - DW
     - Write data and bit mask (1 writes the bit).
   * - ``func_rdata[c]``
     - out
     - DW
     - Read data, after the SRAM's read latency, with column repair applied.
   * - ``func_busy[c]``
     - out
     - 1
     - Functional access blocked (section 9.4).

.. list-table:: SRAM macro port, one per collar
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``mem_req[c]``, ``mem_we[c]``
     - out
     - 1
     - Access and write enable, sampled on the rising edge.
   * - ``mem_addr[c]``
     - out
     - AW
     - Logical word address. Row is ``addr >> mux_log2``, column-mux position the low ``mux_log2`` bits.
   * - ``mem_spare_row_en[c]``, ``mem_spare_row[c]``
     - out
     - 1, 2
     - Access spare row ``mem_spare_row`` instead of the addressed row, at the same column-mux position.
   * - ``mem_wdata[c]``, ``mem_wmask[c]``
     - out
     - MDW
     - Bits [W-1:0] are the memory's IOs, bit ``DW + j`` is spare IO ``j``.
   * - ``mem_rdata[c]``
     - in
     - MDW
     - Read data, same layout, valid ``read_lat`` cycles after the request edge.

A read sampled on the edge that ends cycle ``n`` returns its data during cycle
``n + read_lat``. Bits of ``mem_wdata`` and ``mem_wmask`` above the memory's
width that are not a spare IO in use are driven to zero in every cycle with
``mem_req`` high and while ``repair_done`` is high. While a chain load shifts,
the spare IO bits follow the shifting repair register.

3. Clocking and Reset
=====================

Every port except the TAP is in the ``clk`` domain. The TAP runs on ``tck``,
which is asynchronous to ``clk`` and at most 50 MHz. ``rst_n`` is synchronous
to ``clk``. ``trst_n`` resets the TAP asynchronously, so the TAP reaches
Test-Logic-Reset with ``tck`` stopped, as IEEE 1149.1 requires. Its release is
synchronized to ``tck``, so the controller stays in Test-Logic-Reset for the
first two rising edges of ``tck`` after ``trst_n`` rises, whatever the value
of ``tms``.

A ``clk`` reset alone clears the controller, every collar's repair register and
``repair_done``, and restarts the power-on sequence (section 11.5). While
``rst_n`` is low, ``pready`` is low, so no APB transfer completes, and every
``func_busy`` is high. The first APB access after reset is served normally.

The TAP is reset by ``trst_n`` and by the Test-Logic-Reset state, which five
rising edges of ``tck`` with ``tms`` high reach from any state. Either one
returns the TAP to Test-Logic-Reset and cancels a TAP access that is still
pending. If the ``clk`` side has already accepted that access, it finishes it
and discards the answer, so a cancelled write can still take effect.

A TAP request that is already high at the first rising edge of ``clk`` with
``rst_n`` high was raised before or during the ``clk`` reset. It is never
served. The ``clk`` side answers it with ERROR and without a register access,
so the access completes on the TAP side with READY and ERROR set, and the next
access is served normally (16.2). A request raised after that edge is served
normally. One that rises close to the edge passes through a synchronizer and
can be taken either way. From any initial state, ``rst_n`` together with
either ``trst_n`` or Test-Logic-Reset brings the TAP and its crossing to idle.
Every request that the ``clk`` side sees is answered, by an access or by this
refusal, so neither side of the crossing waits on the other indefinitely.

4. Registers
============

4.1 Access rules
----------------

Registers are 32 bits at word addresses. Reads of reserved bits return zero.
An access to an unmapped address, a write to a read-only register and a write
that is forbidden while busy (marked "idle only") complete with ``pslverr`` and
change nothing. ``pstrb`` selects the bytes written. APB transfers take one
wait state (``pready`` in the second access cycle) or more.

The APB slave and the TAP's register-access data register share the register
file, which serves one request per cycle in the order it takes them. When both
present a request in the same cycle, APB is served first and the TAP request
the cycle after. Two writes to one register from the two ports both take
effect in the order they are served, so the later one wins. Of two CMD writes
close together, the first reaches the scheduler first and the second is then
handled by the rules of section 5.1. A second TEST, REPAIR, DIAG, LOAD or fuse
command is therefore refused with ERROR.CMD while the first runs.

A CMD write waits, with wait states on APB, while the previous command has not
yet reached the scheduler (5.1), that is while it is held and in the cycle
after its write completes or its hold ends. Idle-only writes are refused in
that time as they are while BUSY is set. A read of FLOG_DATA for an entry below COUNT
waits for the fail log, which adds wait states on APB and delays READY on the
TAP.

A read of UC_OPS or UC_CTRL is answered three cycles after the register file
takes it, two cycles later than other registers, so it has three wait states
on APB and neither port is served in between. A write to them is answered
like any other write and reaches the microcode store one cycle after it is
taken, with the bytes whose strobes are low kept from the store.

4.2 Map
-------

The register map is given in the table below.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x484D4210
     - [31:8] 0x484D42 (``HMB`` in ASCII), [7:4] major and [3:0] minor version of the release (0x10 is release 1.0).
   * - 0x004
     - CONFIG
     - RO
     - build
     - [8:0] collars, [12:9] slots, [16] FAIL_LOG_EN, [17] FUSE_EN, [18] TAP_EN.
   * - 0x008
     - CMD
     - WO
     - 0
     - [3:0] opcode (section 5). Reads return zero.
   * - 0x00C
     - CTRL
     - RW
     - 0
     - [0] ABORT_STOP: an early abort stops the march of a TEST or REPAIR.
       An early abort that RA1 detects from the cycle after the write
       completes sees the new value. A DIAG command masks the bit, which
       still reads as written, until the next TEST or REPAIR (15.1).
       [1] IRQ_EN.
   * - 0x010
     - STATUS
     - RO
     - 0x1
     - [0] BUSY, [1] STOPPED, [2] REPAIR_DONE, [3] LOAD_ERROR, [4] RRF_READY.
   * - 0x014
     - ERROR
     - W1C
     - 0
     - [0] CMD (command refused), [1] WEIGHT (memory over budget), [2] TAG (fail dropped), [3] LOAD (chain check), [4] FUSE.
   * - 0x018
     - IRQ
     - W1C
     - 0
     - [0] DONE: a command has ended.
   * - 0x01C
     - BUDGET
     - RW, idle only
     - 0xFFF
     - [11:0] power budget.
   * - 0x020
     - CNT_PASS
     - RO
     - 0
     - [15:0] memories PASS in the last run.
   * - 0x024
     - CNT_FAIL
     - RO
     - 0
     - [15:0] memories FAIL.
   * - 0x028
     - CNT_REPAIR
     - RO
     - 0
     - [15:0] memories REPAIRED.
   * - 0x02C
     - CNT_IRREP
     - RO
     - 0
     - [15:0] memories IRREPARABLE.
   * - 0x030
     - CNT_TAGERR
     - RO
     - 0
     - [15:0] fails dropped since reset.
   * - 0x034
     - RUN_CYCLES
     - RO
     - 0
     - Cycles from the last command's acceptance to its end, saturating at
       0xFFFFFFFF. A command that runs longer reads all ones, and the count
       of the next command starts again from zero.
   * - 0x040 + 4i
     - ENABLE[i], i = 0..7
     - RW, idle only
     - 0
     - Bit ``b`` enables memory ``32i + b``.
   * - 0x080 + 4i
     - MEM_STATUS[i], i = 0..31
     - RO
     - 0
     - Nibble ``k`` is the status of memory ``8i + k`` (section 5.4).
   * - 0x100 + 8e
     - UC_OPS[e], e = 0..15
     - RW, idle only
     - 0
     - Operations of element ``e`` (section 7).
   * - 0x104 + 8e
     - UC_CTRL[e]
     - RW, idle only
     - 0
     - Control of element ``e`` (section 7).
   * - 0x180
     - RRF_ADDR
     - RW
     - 0
     - [7:0] collar ID for RRF_CMD. An ID at or above the number of collars names no word (11.1).
   * - 0x184
     - RRF_CMD
     - WO, idle only
     - 0
     - [7:0] code. 1: read the word into RRF_DATA. 2: write RRF_DATA and RRF_FLAGS to the word, refused with ERROR.CMD for an address beyond the memory. Both are refused with ERROR.CMD when RRF_ADDR names no collar (11.1). Other codes do nothing.
   * - 0x190 + 4i
     - RRF_DATA[i], i = 0..3
     - RW
     - 0
     - Two 16-bit spare fields each (section 11.1).
   * - 0x1A0
     - RRF_FLAGS
     - RW
     - 0
     - [7:0] fresh flag of spares 0..7.
   * - 0x1B0
     - FLOG_CTRL
     - RW, idle only
     - 0
     - [7:0] STOP_N: stop on this fail of a memory, 0 never (15.2).
   * - 0x1B4
     - FLOG_STATUS
     - RO
     - 0
     - [7:0] COUNT: entries held, [31:16] DROPPED: fails not logged, saturating.
   * - 0x1B8
     - FLOG_PTR
     - RW
     - 0
     - [6:0] entry read through FLOG_DATA.
   * - 0x1C0 + 4w
     - FLOG_DATA[w], w = 0..6
     - RO
     - 0
     - Word ``w`` of the entry at FLOG_PTR (15.3).
   * - 0x1E0
     - FUSE_STATUS
     - RO
     - 0
     - [10:0] NEXT: first blank record, [26:16] BAD: records ignored at the last sense.

Memories beyond ``NC`` read as zero in ENABLE and MEM_STATUS, and their enable
bits cannot be set. The FLOG registers read as zero and FLOG_CTRL and FLOG_PTR
ignore writes when ``FAIL_LOG_EN`` is 0, and FUSE_STATUS reads as zero when
``FUSE_EN`` is 0. STATUS.RRF_READY is low from reset to the end of the clear
pass and while an RRF_CMD access is in progress.

5. Commands
===========

5.1 Opcodes
-----------

A write to CMD starts a command. The table below lists the opcodes.

.. list-table:: Commands
   :header-rows: 1

   * - Opcode
     - Name
     - Action
   * - 1
     - TEST
     - Go/no-go test of every enabled memory. Status PASS or FAIL. Nothing is written to the repair register file.
   * - 2
     - REPAIR
     - Test with analysis, repair write-back, chain reload and retest rounds (5.3).
   * - 3
     - DIAG
     - Diagnosis with the fail log, one memory at a time (15). Refused when ``FAIL_LOG_EN`` is 0.
   * - 4
     - LOAD
     - Reload every chain from the repair register file and check it.
   * - 5
     - FUSE_SENSE
     - Sense the fuses, merge them and reload the chains (12.3). Refused when ``FUSE_EN`` is 0.
   * - 6
     - FUSE_PROG
     - Program every valid spare not yet fused (12.4). Refused when ``FUSE_EN`` is 0.
   * - 7
     - RESUME
     - Continue a stopped diagnosis (15.2). Taken only while STATUS.STOPPED is set.
   * - 8
     - ABORT
     - Taken in any state (5.5).

A command written while STATUS.BUSY is set is ignored and sets ERROR.CMD,
except ABORT and, while stopped, RESUME. RESUME while not stopped sets
ERROR.CMD. An unknown or refused opcode also
sets ERROR.CMD. An ABORT while idle does nothing. A command is judged
against BUSY in the cycle before its write completes, in which the register
file takes the transfer. That is the value that a STATUS read completing in
the same cycle returns. A command that the register file refuses (BUSY set,
or the microcode rule of 7.2) sets ERROR.CMD from the cycle after its write
completes and leaves BUSY as it was. A command held for the sequencer's
tables (below) is judged against the microcode rule when the hold ends. BUSY
is set while it is held, and a refusal then sets ERROR.CMD from the cycle
after BUSY falls.

A command reaches the scheduler only when the sequencer's tables reflect every
microcode write. A CMD write that follows a UC_OPS or UC_CTRL write by four
cycles or fewer is therefore held in the register file, for at most four
cycles after its write completes. This covers a microcode write over one port
followed at once by a command over the other. BUSY is set from the cycle in
which the command write completes, also while the command is held, until the
command ends. With ``e`` the first cycle with BUSY low after a command that
was taken, IRQ.DONE is set in cycle ``e + 1``. A refused or ignored command
and the power-on sequence set no IRQ.DONE. A command that is passed on and
then refused (an unknown opcode, RESUME while not stopped) or ignored (ABORT
while idle) holds BUSY only in the cycle its write completes, and a refusal
sets ERROR.CMD two cycles after that cycle. An ABORT therefore holds BUSY in
the cycle its write completes even when the run ends in that cycle, so BUSY
then falls one cycle later than the run alone would make it fall. IRQ.DONE
keeps its place after the end of the run and is then set in the first cycle
with BUSY low. The power-on sequence (11.5) also holds BUSY, which falls one
cycle after the load ends.

5.2 Scheduling
--------------

TEST and REPAIR first set every memory's status to NOT_TESTED and clear the
four result counters. Enabled memories are then started in ascending collar-ID
order, each in the lowest free slot. A memory starts only when a slot is free
and the sum of the power weights of the running memories plus its own is at
most BUDGET. The order is strict, and a memory never starts ahead of a lower
enabled ID. A memory whose weight alone exceeds BUDGET is skipped, marked
SKIPPED and ERROR.WEIGHT is set. Each started memory runs the whole microcode
program.

The first batch of a TEST or REPAIR, that is the memories these rules start
while every slot is free, starts in one cycle, either the acceptance cycle or
the cycle in which its preparation completes (6.5). Every later memory starts when a slot frees, one per cycle.
A slot frees in the cycle after RA2 takes its memory's final fault state.
With ``p`` the cycle of the memory's last OP at the SRAM port and ``d`` and
``r`` its distance and read latency, that is cycle ``p + d + r + 15``, or
``p + d + r + 14`` when the last OP ends a run of an odd number of OPs in
consecutive cycles whose fails each change the fault state, in DIAG and
whenever RA2 has no state of another slot to take or finish. A fail changes
the fault state when it stores a cell or makes a line must-repair, or when a
must-repair finds no spare of its kind left (10.2). A pause that ends the
program delays cycle ``p + d + r + 15`` by its length, and the slot then
frees in that cycle whatever the last OPs read. When RA2 serves the other
slots first, the slot frees at the latest in cycle ``p + d + r + 43`` in
TEST and ``p + d + r + 722`` in REPAIR in a build with eight slots. A memory
that waits only for that slot sends SELECT on its lane two cycles after the
slot frees.
DIAG starts one memory at a time (15.1).

5.3 Repair rounds
-----------------

In a REPAIR command every memory is analysed as it is tested. A memory with no
fail is PASS. A memory with a repair is REPAIRED and its new spares are written
to its repair register file word with the fresh flag set. A memory that cannot
be repaired with its spares left is IRREPARABLE. When every enabled memory has
a status, and at least one was repaired in this round, the chains are
reloaded and every memory repaired in this round is retested with its repair
applied. A retest with no fail keeps REPAIRED. A retest that fails is analysed
again with the spares left, which starts another round. At most
``REPAIR_ROUNDS`` = 3 analysis rounds are made for a memory, and a memory
whose third retest still fails is IRREPARABLE. When the command ends, every
fresh flag of a memory that passed its retest is cleared.

5.4 Memory status
-----------------

Each memory has a 4-bit status, listed below.

.. list-table:: Memory status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - NOT_TESTED
     - Not enabled, not yet reached, or aborted.
   * - 1
     - TESTING
     - Started, no report yet.
   * - 2
     - PASS
     - No fail.
   * - 3
     - FAIL
     - A TEST command found a fail.
   * - 4
     - REPAIRED
     - Repaired and, when the command ends normally, retested without fail.
   * - 5
     - IRREPARABLE
     - Not repairable with the spares left.
   * - 6
     - SKIPPED
     - Weight above BUDGET.

5.5 Abort
---------

ABORT stops issuing on every slot in the next cycle. Every active lane sends
END, and the returning fails are drained through RA1, so every collar is
released. A chain load in progress finishes. Every memory still TESTING is
set to NOT_TESTED. A memory whose report is taken in the cycle in which the
ABORT is taken keeps its result and is counted. In a REPAIR command, every
memory that the command repaired and whose retest has not ended loses the
spares whose fresh flag is set and is set to NOT_TESTED, and the chains are
reloaded before the command ends. A memory still TESTING at the ABORT whose
new spares were written before its report was taken is such a memory,
because the fresh flags mark the spares that are not yet proven. RA2 writes
new spares for a memory still TESTING at the ABORT only when its write to
the repair register file is granted in the cycle in which the ABORT is taken
or in the next cycle. The word of a memory that the command did not repair
keeps its spares and fresh flags.
During FUSE_PROG, ABORT lets the record being programmed finish, including
its verify and fused flag, and the command ends there. A record is being
programmed from its set-up cycle, so no record starts its first pulse later
than cycle ``t + 3`` after an ABORT whose write completes in cycle ``t``.
ABORT has no effect on
LOAD and FUSE_SENSE, which run to their end. In DIAG, ABORT while running or
stopped ends the memory with END and the command as above. ABORT and another
command can never meet in one cycle because CMD holds one opcode.

6. Test Bus
===========

6.1 Command lane
----------------

Each slot drives one command lane. A lane carries one ``cmd_t`` per cycle,
whose fields are listed below.

.. list-table:: Command word ``cmd_t`` (MSB first)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - kind
     - 2
     - 0 IDLE, 1 SELECT, 2 OP, 3 END.
   * - write
     - 1
     - OP is a write.
   * - data
     - 1
     - Data value relative to the background.
   * - bg
     - 2
     - 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe.
   * - row_par
     - 1
     - Bit 0 of the physical row.
   * - col_par
     - 1
     - Bit 0 of the physical column-mux position.
   * - addr
     - 14
     - Logical word address. SELECT carries the collar ID in [7:0].
   * - tag
     - 6
     - Operation tag.

A slot sends SELECT for its collar, then one OP per cycle with no gap except
pauses, then END. The leaf node of the test bus that serves the named collar
forwards the lane to it from SELECT until END. A collar follows at most one
lane.

6.2 Background
--------------

The expected value of bit ``b`` of an OP is ``data ^ bg_bit(b)``, with the
column stripe ``cs`` equal to ``b[0]`` when ``mux_log2`` is 0 and ``col_par``
otherwise. The background bits are given below.

.. list-table:: Background bit
   :header-rows: 1

   * - bg
     - ``bg_bit(b)``
   * - solid
     - 0
   * - checkerboard
     - ``row_par ^ cs``
   * - row stripe
     - ``row_par``
   * - column stripe
     - ``cs``

A write OP writes the expected word to every IO. A read OP compares every IO
of the memory's width with the expected word.

6.3 Fail word
-------------

A collar returns a ``fail_t`` on its slot's fail lane for every read that
miscompares and for END. Its fields are listed below.

.. list-table:: Fail word ``fail_t`` (MSB first)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - Fail word of a read. Zero for END.
   * - last
     - 1
     - END returned.
   * - collar
     - 8
     - Collar ID.
   * - tag
     - 6
     - Tag of the read or of END.
   * - bits
     - 144
     - 1 for each miscompared IO, zero for END.

An END word has ``valid`` low and ``last`` high. The attributed fail that
leaves the tag history (``afail_t``) keeps the same encoding.

6.4 Tags and attribution
------------------------

Each slot numbers the OPs and END it sends with a 6-bit tag that increments by
one per item and wraps. For each OP it writes an entry into a 64-entry history
at the tag: logical row, logical column-mux position, element, operation index
and loop count. A returning fail is attributed by reading the history at its
tag, so the attribution does not depend on distance or read latency. A fail
whose tag is not in flight or whose collar is not the slot's selected collar
is dropped, counted in CNT_TAGERR and sets ERROR.TAG.

The round trip from a lane to the slot is at most ``2 * distance + read_lat +
8`` cycles, 23 at the limits, and every design must keep it below 32. The
history depth of 64 therefore never wraps onto an entry in flight.

6.5 Latency and run time
------------------------

An OP driven on a lane reaches the SRAM port of a collar at distance ``d``
exactly ``3 + d`` cycles later. Consecutive OPs of one memory appear at the
SRAM port on consecutive cycles, with no cycle without an OP except the
programmed pauses, at element boundaries, direction reversals, loops and
single-word memories alike.

For one memory of N words under March C (11N operations), the run time is
measured from the command to the SRAM port. Let ``t0`` be the cycle in which
the CMD write completes and ``t1`` the cycle of the last OP at the SRAM port.
The overhead ``t1 - t0 + 1 - 11N`` must be at most 16 for every collar,
distance and read latency. It includes any cycles in which the register file
holds the command, the start of the slot and the ``3 + d`` cycles from the
lane to the SRAM port. Because OPs are consecutive, the overhead is the number
of cycles from ``t0`` to the first OP at the SRAM port.

The limit applies to every memory of the first batch of a TEST or REPAIR
(5.2). The batch is the lowest enabled memories in collar-ID order, at most
one per slot, whose weights sum to at most BUDGET. Memories skipped for their
weight (5.2) are left out of it. It is prepared while the controller is
idle, and the preparation starts over after every change of ENABLE or BUDGET
and after every RRF_CMD access. The whole batch is ready 6
cycles after the cycle in which a write that changes ENABLE completes, and
one cycle earlier after a BUDGET write. When the CMD write completes at least
6 cycles after that write and the command is not held for a microcode write
(5.1), every memory of the batch sends SELECT on its lane in the same cycle
and its overhead is ``6 + d``, at most 12. A TEST or REPAIR accepted before
the batch is ready waits for it and starts every batch memory in the cycle it
becomes ready. Because an APB transfer takes at least three cycles, the
overhead is then at most ``d + 9``, also with ENABLE or BUDGET written right
before CMD. A memory that
waits for a free slot or for BUDGET starts when a slot frees, and the limit
does not apply to it.

7. Microcode
============

7.1 Element format
------------------

The store holds 16 elements. Element ``e`` is two registers, listed below.

.. list-table:: UC_CTRL[e]
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - down
     - Descending address order.
   * - 1
     - col_fast
     - The column-mux position changes fastest. Otherwise the row changes fastest.
   * - 3:2
     - bg
     - Background (6.2).
   * - 4
     - last
     - Last element of the program.
   * - 5
     - pause
     - Pause element: no address, no OP, UC_OPS is the pause length.
   * - 6
     - loop_en
     - Loop back after this element.
   * - 10:7
     - loop_to
     - First element of the loop body, at most ``e``.
   * - 23:16
     - loop_count
     - Extra passes of the loop body.

.. list-table:: UC_OPS[e]
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - write
     - Bit ``i`` set: operation ``i`` is a write.
   * - 15:8
     - data
     - Bit ``8 + i``: data of operation ``i``.
   * - 18:16
     - last_op
     - Index of the last operation (1 to 8 operations).
   * - 31:0
     - pause length
     - For a pause element only: cycles without OPs.

7.2 Execution
-------------

A program runs from element 0 to the first element with ``last`` set, or to
element 15. A normal element visits every address of the memory in its order
and issues its operations 0 to ``last_op`` at each address before moving on.
A pause element issues nothing for exactly its pause length in cycles, and
its ``down``, ``col_fast`` and ``bg`` fields are ignored. After
an element with ``loop_en``, while the loop counter is below ``loop_count``
the counter increments and execution continues at ``loop_to``. Otherwise the
counter clears and execution continues after the element. An element with
both ``last`` and ``loop_en`` finishes its loop passes before the program
ends. There is one loop
counter per slot, so loops do not nest. A ``loop_to`` above ``e`` is taken as
``e``. The "any order" of the march notation is ascending.

A looping pause of length zero is a pause element with ``loop_en`` set and a
pause length of 0. In a valid program, the element after such a pause and its
loop target, once every pause of length zero without ``loop_en`` is skipped,
are never another looping pause of length zero. A loop target equal to the
pause itself is allowed, and elements after the end of the program are not
checked. TEST, REPAIR and DIAG written while the stored program breaks this
rule are refused with ERROR.CMD and change nothing.

7.3 Address order and scrambling
--------------------------------

The generator counts physical row ``r`` from 0 to ``rows - 1`` and physical
column-mux position ``m`` from 0 to ``2^mux_log2 - 1``. Ascending row-fast
order visits every ``r`` for ``m = 0``, then for ``m = 1``, and so on.
Ascending column-fast order visits every ``m`` for ``r = 0``, then ``r = 1``.
Descending order is the exact reverse of ascending order.

The logical address driven to the SRAM is ``(lrow << mux_log2) | lcol`` with
``lrow = r ^ row_mask ^ (row_twist & r[1])`` (the last term on bit 0 only) and
``lcol = m ^ col_mask``. The descriptor table guarantees that ``lrow`` stays
below ``rows``. Backgrounds use the physical ``r`` and ``m``.

8. Memory Descriptor
====================

Each collar has a constant descriptor in the build's table, with the fields
below.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - rows
     - 1 to 16384
     - Physical rows, any count.
   * - mux_log2
     - 0 to 4
     - Column-mux factor ``2^mux_log2``. Words are ``rows << mux_log2``, at most 16384.
   * - width
     - 1 to 144
     - IOs per word.
   * - read_lat
     - 1 to 3
     - SRAM read latency.
   * - distance
     - 0 to 6
     - Pipeline stages between the controller and the collar, each way.
   * - spare_rows, spare_cols
     - 0 to 4
     - Spare rows and spare IOs.
   * - row_mask, col_mask, row_twist
     -
     - Scrambling (7.3).
   * - weight
     - 0 to 255
     - Power weight.
   * - chain
     - 0 to 3
     - Repair chain.
   * - row_bits, io_bits
     -
     - ``ceil(log2(rows))`` and ``ceil(log2(width))``, at least 1.
   * - img_len
     - at most 80
     - Chain image bits (11.2).

9. Collar
=========

9.1 Test path
-------------

The collar registers its lane, applies the repair and drives its SRAM. It
delays the expected-data fields by the read latency and compares the read
data, with the column repair applied, against the expected word on the IOs of
its width. A miscompare gives a fail word one cycle later. END is returned on
the fail lane after the last read's fail word, if any. Writes in test write
every IO.

9.2 Row repair
--------------

A valid row spare ``i`` whose address equals the logical row of an access
(``addr >> mux_log2``) redirects it to spare row ``i``. When two valid row
spares match, the higher index wins. Because spares of one kind are used in
index order (10.3), a spare written in a later repair takes precedence over
every earlier spare on its row, including one that is itself faulty.

9.3 Column repair
-----------------

A valid column spare ``j`` with IO index ``k`` receives the write data and mask
of IO ``k`` on spare IO ``j``, and on reads IO ``k`` is taken from spare IO
``j``. IO ``k`` itself is still written. When two valid column spares name one
IO, the higher index wins. Row and column repair apply in test and in
functional mode alike.

9.4 Functional access
---------------------

``func_busy`` is high while the collar is selected for test (from the SELECT
reaching it until END has left it) and whenever ``repair_done`` is low. While
``func_busy`` is high, ``func_req`` is ignored. Otherwise the functional port
drives the SRAM port in the same cycle, with repair applied, and
``func_rdata`` follows ``mem_rdata`` with the column repair applied.

9.5 Collar ID and geometry
--------------------------

The collar ID that SELECT names and that the fail word carries is the collar's
index in ``hmb_top``. It reaches the collar as an input tied to a constant.
The collar hardware depends only on the descriptor fields ``mux_log2``,
``width``, ``read_lat``, ``spare_rows``, ``spare_cols``, ``row_bits``,
``io_bits`` and ``img_len`` (its geometry), so collars of equal geometry are
one module. The fail word's collar field is zero while ``valid`` and ``last``
are both low.

10. Redundancy Analysis
=======================

10.1 Faulty cells and spares
----------------------------

A faulty cell is a pair (logical row, IO). Fails on the same IO of one row at
different column-mux positions are one cell. A spare row covers one logical
row, a spare column one IO. At the start of a memory the spare rows left are
``spare_rows - (h + 1)``, where ``h`` is the index of the highest valid row
spare below ``spare_rows`` in its repair register file word, and
``spare_rows`` when none of them is valid. The spare columns left are counted
in the same way with ``spare_cols``. A valid field beyond the descriptor's
count takes no spare, and a free field below a valid one is not left because
it is never used (10.3). For example, a word whose only valid row spare is
spare 3 leaves no spare row in a memory with four.

10.2 RA1
--------

A slice takes one fail word per cycle and never stalls the march. IOs in a
must-repair column and words in a must-repair row are dropped. A word with
more remaining failing bits than spare columns left makes its row must-repair.
Otherwise, a row whose stored cells plus its new bits exceed the spare columns
left, or a column whose stored cells plus one exceed the spare rows left,
becomes must-repair before any cell is stored. Every must-repair removes the
stored cells of its line in the same update and takes one spare of its kind. A
must-repair with no spare of its kind left makes the memory irreparable. The
remaining bits are stored as cells. The store holds 32 cells. A full store
that must take a new cell makes the memory irreparable. A stored cell is a
pivot when no other pivot shares its row or column. When the number of
pivots exceeds the spare rows plus columns left, the memory is irreparable
(early abort). On early abort in a TEST or REPAIR with CTRL.ABORT_STOP set,
the slot stops issuing and sends END. Under DIAG the memory runs on (15.1).

A single faulty cell is a stored cell that shares neither its row nor its
column with another stored cell.

10.3 RA2
--------

RA2 searches the stored cells left after RA1 with the spare rows ``R'`` and
spare columns ``C'`` left. It evaluates every ordering of ``R'`` row and ``C'``
column choices. An ordering takes the first non-single cell not yet covered
and covers it with the next choice in the ordering, until every non-single
cell is covered or the ordering is used up. It succeeds when every non-single
cell is covered and the unused choices are at least the number of single
cells. The solution is a successful ordering with the fewest spares in total,
and the single cells then take spare rows first, then spare columns. When no
ordering succeeds the memory is irreparable. The search is exhaustive, so the
number of spares used equals the minimum over all repairs of the stored cells
and must-repair lines. Which of several minimal solutions is chosen is fixed
by the design (first ordering in ascending binary order, row = 0, first choice
most significant, cells in store order) and is not checked by the tests.

Spares of one kind are used in index order. The new lines take consecutive
spares of their kind starting right above the highest valid one in the
memory's word, must-repair rows and columns first, then searched lines, then
single-cell lines. A free spare below a valid one is never used, so every new
spare has a higher index than every valid spare of its kind and takes
precedence in the collar (9.2, 9.3). The rule depends only on the word, so it
holds alike for a word written with RRF_CMD and for one merged from fuse
records at power-on.

10.4 Report timing
------------------

RA2 solves while marches run. For each memory, the status leaves TESTING at
most 1,024 cycles after the later of its last failing read and its last OP at
the SRAM port, with four spare rows and four spare columns and all slots busy.

11. Repair Storage and Distribution
===================================

11.1 Repair register file word
------------------------------

The file holds one word per collar of eight 17-bit spare fields: row spares 0
to 3, then column spares 0 to 3 (as spares 4 to 7). A field holds ``valid``,
``fused``, ``fresh`` and a 14-bit address (row address, or IO index). In the
registers, RRF_DATA[i] holds spare ``2i`` in [15:0] and spare ``2i + 1`` in
[31:16], each as [15] valid, [14] fused, [13:0] address, and RRF_FLAGS holds
the fresh flags. After every ``clk`` reset a clear pass zeroes every word,
one word per cycle in ascending collar ID.

An RRF_CMD write (2) is refused when a spare field that it marks valid holds
an address that is not below the descriptor's ``rows`` (row spares 0 to 3) or
``width`` (column spares 4 to 7) of the collar in RRF_ADDR. A refused write
leaves the word and its fresh flags unchanged and sets ERROR.CMD. The
register access itself completes normally, with no PSLVERR on APB and no
ERROR bit in the TAP's captured data. Fields that are not marked valid are
not checked. An accepted write stores the word as written, so no valid spare
of the file ever names a row or IO beyond its memory.

An RRF_CMD read or write with RRF_ADDR at or above the number of collars is
refused with ERROR.CMD and does not access the file, so no word changes. The
register access completes normally as for a refused write. A refused write
leaves RRF_DATA and RRF_FLAGS unchanged, and a refused read clears both, so
such an ID reads as a word with no valid spare.

The file is one RAM with an arbiter that serves its requesters in this order:
clear pass, fuse merge, RA2 result, distribution, scheduler, register access.
A request waits while a higher one is served, with two exceptions. During the
clear pass only the fuse merge is served, and only on a word that the pass
has already cleared, while the pass waits for that cycle. A register access
that has waited 4 cycles is served ahead of every requester except the clear
pass, so after the clear pass a register access is granted at most 4 cycles
after its request. Register access is refused while busy, so in normal
operation it never meets RA2, the scheduler or the fuse controller, and the
bound takes no cycle from them. RA2 results of two slots are written one
after the other in RA2's service order.

11.2 Chain image
----------------

A collar's chain image has ``img_len`` bits. Bit 0 is row spare 0's valid bit,
followed by its row address in ``row_bits`` bits, LSB first, then row spares 1
to ``spare_rows - 1`` likewise, then for each column spare its valid bit and
its IO index in ``io_bits`` bits, LSB first. Only the descriptor's spares are
in the image.

Each chain passes its collars in ascending collar ID from head to tail. A
collar shifts toward its chain output with bit 0 nearest the output. A load
shifts ``L + 32`` bits into every chain at one bit per cycle, where ``L`` is
the chain's total image length: first the 32-bit header ``0x484D4200 | chain``
LSB first, then the images of the collars from the last (highest ID) to the
first, each from bit 0 up. After the load the collars hold their images and
the tail has returned the chain's previous content, followed by the header.

11.3 Chain check
----------------

A CRC-32 (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final XOR
0xFFFFFFFF, one bit at a time) is computed over the ``L + 32`` bits returned
by each tail. It must equal the CRC of the expected previous content followed
by the header. The expected content is all zero after a ``clk`` reset and the
last loaded image otherwise. A mismatch on any chain sets STATUS.LOAD_ERROR
and ERROR.LOAD and leaves ``repair_done`` low. ``repair_done`` drops when a
load starts and rises after a load whose four checks pass.

11.4 Power-on load budget
-------------------------

The power-on sequence is: clear pass with the fuse sense and merge beside it
(when ``FUSE_EN``), then the chain load. From the later of the end of the
clear pass and the merge of the last sensed record to ``repair_done`` it takes
at most 5,000 cycles with 256 collars and 72-bit images.

11.5 Power-on sequence
----------------------

After ``rst_n`` rises the controller runs the clear pass and, with the fuse
controller present, senses and merges the fuses at the same time (12.3), then
loads the chains. BUSY is held until the load ends. A command written in
that time is refused with ERROR.CMD, except ABORT, which is ignored, so the
sequence runs to its end.

12. Fuses
=========

12.1 Record format
------------------

The fuse array holds ``FUSE_RECORDS`` records of 32 bits (256 in the test and pnr builds, 1,024 in the load, sweep and full builds).
The image is append-only. Each record names one spare, as shown below.

.. list-table:: Fuse record (32 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - programmed marker (1)
   * - 30:23
     - collar ID
   * - 22
     - kind (0 row, 1 column)
   * - 21:20
     - spare index
   * - 19:6
     - address (row address, or IO index)
   * - 5
     - zero
   * - 4:0
     - check: the number of 0 bits among record bits 31:6

A record with all 32 bits zero is blank and ends the image. A record that is
not blank is valid when all of the following hold:

- its marker is set, bit 5 is clear and bits 4:0 equal the number of 0 bits
  among bits 31:6,
- its collar is below ``NC``,
- its spare index is below the descriptor's ``spare_rows`` (row kind) or
  ``spare_cols`` (column kind),
- its address is below the descriptor's ``rows`` (row kind) or ``width``
  (column kind).

Any other record that is not blank is bad. A bad record is ignored, counted
in FUSE_STATUS.BAD and sets ERROR.FUSE, and the records after it are still
read. A fuse bit only changes from 0 to 1, so a record cut short by a reset or
a power loss, or one with a weakly blown bit, reads back with some of its 1s
missing. Each missing 1 among bits 31:6 raises the zero count, and each
missing 1 among bits 4:0 lowers the stored count, so every such record is
bad. A record naming a row or IO beyond
its memory is bad, so it never repairs another row or IO through the low
bits of the chain image (11.2).

12.2 Macro timing
-----------------

The macro returns a sensed record on ``efuse_rvalid`` at least one cycle after
``efuse_sense``. The controller keeps at most one sense outstanding, so the
macro need not accept a sense before it has returned the previous one. A bit
is programmed by holding ``efuse_prog`` for at least 16 cycles with
``efuse_addr`` and ``efuse_bit`` stable. A shorter pulse may leave the bit
blank. A programmed bit never returns to zero. ``efuse_prog`` and
``efuse_sense`` are never high together, and ``efuse_prog`` is low while
``rst_n`` is low. A ``clk`` reset must last longer than the sense latency, so
that a sense cut by the reset has returned before the first sense after it.

12.3 Sense and merge
--------------------

A sense reads the records from index 0 upward until the first blank record or
the end of the array. FUSE_STATUS.NEXT is set to the index of that blank
record (``FUSE_RECORDS`` when the array is full) and FUSE_STATUS.BAD to the
number of bad records read. Each valid record is merged into its collar's
repair register file word as it is sensed: its spare becomes valid and fused,
its fresh flag is cleared and its address is the record's. Records merge in
index order, so a later valid record for the same spare replaces the earlier
one.

After every ``clk`` reset the first ``efuse_sense`` is raised in the second
cycle with ``rst_n`` high, and the sense runs beside the clear pass (11.1),
which starts in the first such cycle. A record whose word the pass has not yet
cleared waits until it has. Later records queue behind it and the sense
pauses while the queue is full, so the merge trails the sense by at most four
records. The chain load starts when the clear pass has ended and the last
sensed record has merged. FUSE_SENSE runs the same sense on the current file
contents, without a clear pass, and then reloads the chains. The command ends
when the load ends.

12.4 Program
------------

FUSE_PROG visits the collars in ascending ID and, in each, row spares 0 to
``spare_rows - 1`` and then column spares 0 to ``spare_cols - 1`` of its
descriptor. For every such spare that is valid and not fused it writes one
record at FUSE_STATUS.NEXT, which the last sense has set. A valid spare beyond
the descriptor's spares, or one whose address is not below the descriptor's
``rows`` (row spare) or ``width`` (column spare), is not programmed, because
its record would be bad at every sense. Such a spare stays valid and not
fused. The record's 1 bits are programmed one at a time, the marker
first and the others in ascending order, each with a pulse of exactly 16
cycles and with ``efuse_prog`` low for at least one cycle between pulses. The
record is then sensed and compared. On a match the spare's fused flag is set
and NEXT advances. On a mismatch NEXT still advances past the record,
ERROR.FUSE is set and the command ends. When a spare is left to program and
NEXT equals ``FUSE_RECORDS``, ERROR.FUSE is set and the command ends. A spare
is marked fused only after its record has verified. FUSE_PROG with nothing to
program reads the file once, one word per cycle, and ends without a pulse.
The fused flags are the only change to the repair register file, and no chain
load follows.

The file is read from collar 0 at one word per cycle, and no other requester
meets the walk because RRF_CMD is refused while BUSY is set. The first pulse
therefore waits at most for the walk to reach collar ``NC - 1``. With ``t0``
the cycle in which the CMD write completes (6.5), the first ``efuse_prog`` of
a FUSE_PROG that has a spare to program rises no later than cycle
``t0 + NC + 11``, which is ``t0 + 267`` in the 256-collar builds. The bound
includes a command held behind a microcode write (5.1). Within one record,
``efuse_prog`` is low for exactly one cycle between pulses.

13. Errors
==========

The table below gives the behaviour for each error case.

.. list-table:: Errors
   :header-rows: 1

   * - Case
     - Behaviour
   * - Command while busy (not ABORT, or RESUME while stopped)
     - Ignored, ERROR.CMD.
   * - Unmapped, read-only or idle-only write while busy
     - PSLVERR, no change.
   * - Memory weight above BUDGET
     - SKIPPED, ERROR.WEIGHT, run continues.
   * - Store full or pivots above spares
     - IRREPARABLE.
   * - Retest failing after the round limit
     - IRREPARABLE.
   * - Chain check mismatch
     - ERROR.LOAD, STATUS.LOAD_ERROR, ``repair_done`` low.
   * - Fail with a tag not in flight or from an unselected collar
     - Dropped, CNT_TAGERR, ERROR.TAG.
   * - Bad fuse record at a sense
     - Record ignored, FUSE_STATUS.BAD, ERROR.FUSE.
   * - Fuse array full or program verify mismatch
     - FUSE_PROG ends, ERROR.FUSE.
   * - Fail log full
     - Fail not logged, FLOG_STATUS.DROPPED.
   * - FLOG_DATA read while a command runs and STOPPED is not set (15.3)
     - PSLVERR, read data zero.

14. Workload and Metrics
========================

Fault maps for repair-rate runs draw the number of faulty cells ``k`` of a
memory from the Polya-Eggenberger distribution of the repair-analysis survey
("A Survey of Repair Analysis Algorithms for Memories", section 2.2), with
``A = 1.0``, ``alpha = 0.6212`` and ``beta = 3.230``::

    P(k) = Gamma(alpha + k) / (k! Gamma(alpha)) * (A beta)^k / (1 + A beta)^(alpha + k)

Each of the ``k`` faults is a single cell with probability 0.8, a row fault with
probability 0.1 (one row, 2 to 8 distinct IOs) and a column fault with
probability 0.1 (one IO, 2 to 8 distinct rows), all positions uniform over a
256-row, 64-IO array with four spare rows and four spare columns. Coinciding
cells merge.

The repair rate is the number of repaired memories over the number of tested
memories. The normalized repair rate is the number of repaired memories over
the number of repairable memories, where repairable is decided by the
reference model's exhaustive search. The target is a normalized repair rate of
at least 99.9% over 20,000 maps, with every miss printed.


15. Diagnosis and Fail Log
==========================

15.1 DIAG
---------

DIAG first sets every memory's status to NOT_TESTED, clears the result
counters and clears the log. It then runs the enabled memories one at a time
in ascending collar-ID order, always in slot 0, under the same budget rule as
TEST. Each memory runs the whole program and ends PASS or FAIL as in TEST.
An early abort (10.2) therefore stops no memory, whatever CTRL.ABORT_STOP
holds. The bit is masked for every early abort that RA1 detects from the
cycle after the DIAG write completes, or after its hold ends when the command
is held (5.1). It takes effect again from the same point of the next TEST or
REPAIR, whose early aborts are handled as in 10.2.
Nothing is written to the repair register file. Every attributed fail of the
running memory is logged, including the fails of operations issued before a
stop.

15.2 Stop and resume
--------------------

The fail count of a memory starts at zero when the memory starts and again at
every RESUME. When the count reaches FLOG_CTRL.STOP_N (values above 96 are
taken as 96), the slot stops issuing. The last OP is on the lane at most three
cycles after the fail that reached STOP_N has returned to the slot (6.4).
Operations already issued are completed and their fails are logged and
counted. STATUS.STOPPED is set once the results of every issued operation
have reached the log, and BUSY stays set. If END has been issued by the time
the slot stops, the memory completes normally and the command goes on.

RESUME is taken only while the stop is in force. RESUME is judged in the
cycle its write completes, and the stop is in force from two cycles before
the cycle in which the first STATUS read that returns STOPPED set completes,
so a RESUME whose write completes in either of those two cycles is taken.
It clears STOPPED and the
log, and the slot continues with the first operation it had not issued, at
the same element, operation, address, loop count and remaining pause length.
Apart from
the gap, the SRAM therefore sees exactly the operation sequence of an
uninterrupted run, and every fail is logged once. ABORT while stopped sends
END, sets the memory NOT_TESTED and ends the command.

15.3 Log
--------

The log holds ``FLOG_DEPTH`` = 128 entries, enough for the 96th fail and one
full round trip of fails after it. Entries are written in arrival order. A
fail that arrives with 128 entries held is not logged and increments
FLOG_STATUS.DROPPED. Clearing the log sets COUNT and DROPPED to zero. The log is read one entry at a time through FLOG_PTR and
FLOG_DATA. A read of FLOG_DATA[6] increments FLOG_PTR, wrapping from 127 to
0, so seven reads per entry dump the log in order. An entry at or above COUNT
reads as zero. FLOG_DATA reads are refused with PSLVERR while a command runs
and STOPPED is not set, that is while BUSY is set, except in the cycles in
which BUSY is set only for a command that has not yet reached the scheduler
(5.1), when the log cannot change and the read is served. Reads of the other
FLOG registers are always served. The
entry words are listed below.

.. list-table:: Fail log entry
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0], [11:8], [14:12], [23:16]
     - Collar ID, element, operation index, loop count.
   * - 1
     - [13:0], [19:16]
     - Logical row, logical column-mux position.
   * - 2 to 5
     - [31:0]
     - Fail bits ``32(w-2)`` to ``32(w-2) + 31``.
   * - 6
     - [15:0]
     - Fail bits 128 to 143.


16. TAP
=======

16.1 Controller and instructions
--------------------------------

The TAP follows IEEE 1149.1: the 16-state controller, a 4-bit instruction
register that captures ``0101``, and no boundary-scan register. ``tdo``
changes on the falling edge of ``tck``, and ``tdo_en`` is high only in
Shift-IR and Shift-DR. Test-Logic-Reset selects IDCODE. The instructions are
listed below. Every other code selects BYPASS.

.. list-table:: TAP instructions
   :header-rows: 1

   * - Code
     - Name
     - Data register
   * - 0x1
     - IDCODE
     - 32 bits, captures 0x1484D001: [31:28] the release's major version, [27:12] part number 0x484D, [11:1] manufacturer 0, [0] 1.
   * - 0x4
     - REG_ACCESS
     - 46 bits (16.2).
   * - 0xF
     - BYPASS
     - 1 bit, captures 0.

16.2 Register access
--------------------

REG_ACCESS shifts LSB first. On Update-DR with START set, the TAP starts one
register access with the shifted fields, unless an access is still pending,
in which case the update is ignored. Writes use all four byte strobes.
Capture-DR loads the result of the last completed access. An access is
pending from its Update-DR until the TAP has seen the acknowledge of the
``clk`` side fall again, and READY is low while it is pending.
Test-Logic-Reset and ``trst_n`` clear the result to zero. The fields of the
data register are listed below.

.. list-table:: REG_ACCESS data register
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 31:0
     - write data
     - read data of the last completed access (zero for a write)
   * - 43:32
     - byte address
     - bit 32 READY: no access pending, bit 33 ERROR: the last access was refused as PSLVERR would be, or because it was pending over a ``clk`` reset (section 3), bits 43:34 zero
   * - 44
     - write
     - 0
   * - 45
     - START
     - 0

An access crosses to ``clk`` by a four-phase request and acknowledge through
two-flop synchronizers. The address and data are held stable while the
request is up, and the read data while the acknowledge is up. No other
multi-bit signal crosses between the domains. Every signal that enters a
synchronizer is driven directly by a flop of its own domain, with no logic
between that flop and the synchronizer's first stage. With ``tck`` at 50 MHz and
``clk`` at 480 MHz, an access that the register file answers without wait
states is complete for a Capture-DR on the sixth rising edge of ``tck`` after
the one that leaves Update-DR, or later. A scan that stays in Run-Test/Idle
for four ``tck`` cycles before the next Capture-DR therefore captures READY.
Wait states of the register file (4.1) add to this time.

An access that is pending while ``rst_n`` is low stays pending, and READY is
low, until the ``clk`` side leaves reset. It then completes with READY and
ERROR set and read data zero, without a register access. A write that the
``clk`` side had accepted before the reset may have taken effect. When
``rst_n`` falls less than two ``tck`` cycles before the TAP sees the
acknowledge of an access, and that acknowledge is seen on the rising edge of
``tck`` that enters Update-DR of a scan with START, the access started by this
Update-DR can receive the refusal meant for the earlier one. It then completes
with ERROR and without a register access. A ``tck`` reset cancels the access
on the TAP side, and the ``clk`` side finishes it if it has already accepted
it and discards the answer.
