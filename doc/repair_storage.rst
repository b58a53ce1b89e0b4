=====================================
Repair Storage and Distribution
=====================================

1. Repair Register File
=======================

1.1 Organisation
----------------

``hmb_rrf`` holds one ``rrf_word_t`` (136 bits) per collar in a single-port
RAM (``hmb_ram_1rw``, ``NUM_COLLARS`` words). Five requester ports share the
RAM through one arbiter, and at most one access is made per cycle. The RAM
inputs are registered, so the macro sees only flop outputs.

After every ``rst_n`` the file runs a clear pass that writes zero to every
word in ascending order, one word per cycle, starting in the first cycle after
reset. The only requester served during the pass is the fuse merge, and only
on a word below the pass pointer, which has already been cleared. The pass
waits for the cycle of such an access. ``rrf_ready`` rises in the cycle after
the last clear write is issued and stays high until the next reset. The clear
pass takes ``NUM_COLLARS`` cycles (16 in the test build, 256 in the load and
full builds) plus one cycle for each fuse merge access made during it.

Beside the RAM, a spare use table holds the number of row spares and column
spares that every word uses (interface specification 10.1) in flops
(``spare_use``, six bits per collar). Each entry looks only at the fields
below its collar's descriptor ``spare_rows`` and ``spare_cols``, from
constants of that collar, because a word may hold valid fields beyond them
that no chain image or fuse record carries. It is written from the access
stage in the same cycle as the RAM, so every writer updates it, the clear
pass included, and it always equals the counts of the stored words. The
scheduler reads it for the first batch without an RAM access.

1.2 Arbiter
-----------

The ports are served in the priority order given below. A request waits while
a higher one is served.

.. list-table:: Requester ports
   :header-rows: 1

   * - Priority
     - Port
     - Requester
   * - 0 (highest)
     - ``fuse``
     - Fuse merge, FUSE_PROG file walk and fused-flag writes. Tied off while ``FUSE_EN`` is 0.
   * - 1
     - ``ra2``
     - RA2 repair write-back.
   * - 2
     - ``rdist``
     - Chain load prefetch (reads only).
   * - 3
     - ``sched``
     - Spare counts before a start, fresh-flag updates at the end of a run.
   * - 4 (lowest)
     - ``csr``
     - RRF_CMD register access.

The register port has a wait counter. It counts the cycles in which ``csr``
requests without a grant and clears on the grant. When it reaches
``CSR_WAIT_MAX`` = 4, the register request is granted ahead of every other
port, so outside the clear pass a register request is granted at most 4
cycles after it is raised. A counter that reaches the limit during the clear
pass holds there, and the request is granted in the first cycle after the
pass. The register file refuses RRF_CMD while busy, so in normal operation
the register port does not meet RA2, the scheduler or the fuse controller,
and the counter costs them no cycle. Under continuous requests from
higher ports the register port gets one grant in every five cycles.

1.3 Port Protocol
-----------------

Each port is an ``hmb_rrf_if`` with the signals listed below.

.. list-table:: Port signals
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``req``
     - in
     - 1
     - Access request, held until ``gnt``.
   * - ``we``
     - in
     - 1
     - Write (1) or read (0). Held with ``req``.
   * - ``addr``
     - in
     - 8
     - Collar ID. Held with ``req``.
   * - ``wdata``
     - in
     - 136
     - Word to write. Held with ``req``.
   * - ``gnt``
     - out
     - 1
     - The access is taken in this cycle.
   * - ``rvalid``
     - out
     - 1
     - Read data valid, two cycles after the ``gnt`` of a read.
   * - ``rdata``
     - out
     - 136
     - Read data, valid only with ``rvalid``.

A requester raises ``req`` with ``we``, ``addr`` and ``wdata`` and holds all
four unchanged until ``gnt`` is high. The access is taken in the ``gnt``
cycle. ``gnt`` is a combinational function of the requests, so a requester
must not derive ``req`` combinationally from its own ``gnt``. To make a
further access, the requester may present the next request in the cycle after
``gnt`` (or keep ``req`` high with new fields), so one port can be granted on
every cycle. The one exception is RA2's write-back after an ABORT, which
withdraws a write that is still waiting (RA2 notes, section 3.6). During a
command RA2 is granted in the cycle it asks, so the controller never shows
that case.

For a read granted in cycle ``n``, ``rvalid`` is high for one cycle in cycle
``n + 2`` and ``rdata`` holds the word in that cycle only. Reads on one port
may be pipelined: a port granted in cycles ``n`` and ``n + 1`` receives its
data in cycles ``n + 2`` and ``n + 3``, in grant order. A write has no
response.

Accesses take effect in grant order. A read granted after a write to the same
word returns the new word, even in the next cycle. A read-modify-write is
therefore safe only when no other port writes the same word between the read
and the write. The control sequence guarantees this. RA2 writes only the
words of memories it is analysing, the scheduler writes only after every
report of the run is in, the fuse controller runs only at power-on and in its
own commands, and register access is refused while busy.

1.4 RAM Mapping
---------------

The RAM wrappers in ``rtl/common`` (``hmb_ram_1rw`` and ``hmb_ram_1r1w``) hold
their array in flops unless ``HMB_RAM_MACROS`` is defined, as it is in the
synthesis builds. With the define, an array of 2,048 bits or more
(``MACRO_MIN_BITS``) is built from the ASAP7 macros below, tiled across the
word. A single-port array of up to 128 words uses a register file with one
address on both ports, because it is smaller than the single-port RAM of the
same depth. Both wrappers keep a read latency of one cycle. The read data is
valid only in the cycle after a read, because the macros' read data is unknown
after a cycle without one.

The macro is chosen by the depth of the array, as listed below.

.. list-table::
   :header-rows: 1

   * - Depth
     - Macro
     - Wrappers
   * - 1 to 32
     - ``fakeregfile_32x46``
     - both
   * - 33 to 64
     - ``fakeregfile_64x64``
     - both
   * - 65 to 128
     - ``fakeregfile_128x64``
     - both
   * - 129 to 256
     - ``fakeram7_256x34``
     - ``hmb_ram_1rw``

The arrays placed in macros are listed below.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Macros
   * - Tag history, per slot
     - 64 x 33
     - one ``fakeregfile_64x64``
   * - Fail log entries
     - 128 x ``$bits(flog_entry_t)``
     - ``fakeregfile_128x64`` tiles
   * - Repair register file, test and pnr builds
     - 16 x 136
     - three ``fakeregfile_32x46``
   * - Repair register file, load and full builds
     - 256 x 136
     - four ``fakeram7_256x34``

Behavioural models of the four macros are in ``rtl/common/macros`` and are
listed in ``rtl/common/macros.f``, for simulation only. Synthesis takes the
Liberty views instead. The models return the old word on a read of the word
written on the same edge, and drive unknown read data after a cycle without a
read. The sequencer and register file benches each have a case built with
``HMB_RAM_MACROS`` (``test_seq_ram_macros`` and ``test_rrf_ram_macros``).

2. Repair Distribution
======================

2.1 Load
--------

``hmb_rdist`` streams the four chains in parallel, one bit per cycle each.
Each chain gets its 32-bit header (``CHAIN_HEADER | k``, LSB first) followed
by the images of its collars from the last (highest ID) to the first, each
image from bit 0 up. The image of a collar is built from its RRF word and its
descriptor as the specification's chain image layout states. A chain shifts
for exactly ``CHAIN_LEN[k] + 32`` cycles, counted by ``shift``. An empty chain
(length zero) shifts its 32 header bits only.

Each chain has its own streamer with a two-word buffer. The streamer fetches
the next collar's word while the current image is shifted out, so images
follow each other without a gap. The four streamers share the ``rdist`` port
in round-robin order. A collar with an image length of zero is passed over
without a read. The chain shift can pause when no word is ready, for example
while a higher-priority port holds the RRF or behind a run of very short
images, and the shift count stays exact. The load signals are listed below.

.. list-table:: Load signals (``hmb_load_if``)
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``req``
     - in
     - One-cycle load request from the scheduler. Ignored while a load runs.
   * - ``busy``
     - out
     - High from reset until the power-on load ends, and during every load.
   * - ``done``
     - out
     - One-cycle pulse at the end of every load, including the power-on load.
   * - ``error``
     - out
     - Chain check failed in the last load. Held until the next load starts.
   * - ``repair_done``
     - out
     - High after a load whose four checks pass. Low from reset, and from the
       start of every load.
   * - ``rrf_ready``
     - in
     - End of the clear pass. The power-on load starts in the first cycle in
       which it and ``fuse.sensed`` (section 3.2) are both high.

2.2 Check
---------

Each chain keeps three CRC-32 registers. The tail register runs over the bits
returned by the tail in every shift cycle (``CHAIN_LEN[k] + 32`` bits). The
expected register runs over what the tail must return. The image register runs
over the image bits shifted in, and is kept after the load as the starting
value of the next expected register.

After a reset there is no stored image, so the expected register starts from
the initial value and takes a zero bit for each of the first
``CHAIN_LEN[k]`` cycles. After a load it starts from the stored image CRC.
Both then take the 32 header bits. At the end of the load the tail and
expected registers are compared. The final XOR is left out on both sides
because it does not change the result of the comparison. A mismatch on any
chain sets ``error`` and leaves ``repair_done`` low. The stored image CRC is
replaced after every load, whether the check passed or not.

2.3 Timing
----------

A load starts in the cycle in which ``req`` is high, or at power-on in the
first cycle with ``rrf_ready`` and ``fuse.sensed`` high. Without the fuse
controller ``fuse.sensed`` is tied high. The first shift is two cycles later.
Without a pause, ``done``, ``error`` and ``repair_done`` change ``T + 6``
cycles after the start, where ``T`` is the largest ``CHAIN_LEN[k] + 32`` of
the build, and ``busy`` falls in the same cycle. The load times that follow
for two builds are given below.

.. list-table:: Load time without a pause
   :header-rows: 1

   * - Build
     - Longest chain (``T``)
     - Start to ``repair_done``
   * - test
     - 268
     - 274
   * - load (256 collars, 72-bit images)
     - 4640
     - 4646

In the load build ``repair_done`` therefore rises 4,646 cycles after the end
of the clear pass, within the specification's limit of 5,000 cycles.
``test_power_on_load`` (``make test``) finds the end of the clear pass by
polling STATUS and measures at most 4,653 cycles.

3. Fuse Controller
==================

3.1 Structure
-------------

``hmb_fuse`` is present when ``FUSE_EN`` is 1. It senses the eFuse records
into the repair register file after every reset and on FUSE_SENSE, and
programs new records on FUSE_PROG. It is built from the units below.

.. list-table:: Fuse controller units
   :header-rows: 1

   * - Module
     - Function
   * - ``hmb_fuse``
     - Command state, FUSE_STATUS counters, error pulse, macro and RRF port multiplexing.
   * - ``hmb_fuse_sense``
     - Sense requests, record check.
   * - ``hmb_fuse_merge``
     - Record queue and read-modify-write of the RRF words.
   * - ``hmb_fuse_prog``
     - File walk, program pulses, verify and fused-flag write.

The controller is in one of three states: idle, sensing or programming. It
enters sensing from reset and on ``sense_start``, and programming on
``prog_start``. Only the engine of the current state drives the macro and the
RRF port. ``efuse_prog`` is gated with ``rst_n``, so it is low from the start
of reset even before the first clock edge has reset its flop.

3.2 Interface
-------------

The controller connects to the scheduler, the distribution and the register
file through ``hmb_fuse_if``, whose signals are listed below.

.. list-table:: Fuse controller signals (``hmb_fuse_if``)
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``sense_start``
     - in
     - One-cycle start of a FUSE_SENSE sense and merge. Taken only while idle.
   * - ``prog_start``
     - in
     - One-cycle start of FUSE_PROG. Taken only while idle.
   * - ``abort``
     - in
     - During FUSE_PROG, ends the command after the record in progress.
   * - ``busy``
     - out
     - High from reset to the end of the power-on sense, and while a command runs.
   * - ``done``
     - out
     - One-cycle pulse at the end of FUSE_SENSE and FUSE_PROG, in the first idle cycle. No pulse at power-on.
   * - ``sensed``
     - out
     - Rises once the power-on sense has merged its last record and the clear
       pass has ended. Stays high until the next reset.
   * - ``err``
     - out
     - One-cycle pulse per bad record, verify mismatch or full array.
   * - ``next_rec``
     - out
     - FUSE_STATUS.NEXT. Cleared when a sense starts, set as each record returns, incremented by each verified or failed record of FUSE_PROG.
   * - ``bad_recs``
     - out
     - FUSE_STATUS.BAD. Cleared when a sense starts, incremented per bad record.

``next_rec`` and ``bad_recs`` are ``FUSE_CNT_W`` = 11 bits wide, so they can
hold ``FUSE_RECORDS`` itself (a full array of 1,024 records). ``hmb_fuse``
stops elaboration with an error for a build whose ``FUSE_RECORDS`` does not
fit, and the build generator refuses such a table.

3.3 Sense
---------

The sense engine keeps one sense outstanding. It decides the next sense in
the cycle in which the previous record returns, so a record takes the macro's
sense latency plus one cycle (three cycles with a latency of two). A blank
record or the last record of the array ends the sense, and NEXT is loaded in
that cycle. Each returned record is registered together with the spare count
and the row or IO count of its collar and kind, looked up in the descriptor
table from ``efuse_rdata``, and with the number of 0 bits among its bits 31:6.
The count is formed in four groups of seven bits and a two-level adder tree
(``fuse_check`` in ``hmb_pkg``), beside the table lookup. In the next cycle the
record is checked against these and the other validity rules of the
specification (marker set, bit 5 clear, bits 4:0 equal to the registered zero
count, collar below ``NUM_COLLARS``, spare index below the spare count,
address below the row or IO count), so the check cycle holds only compares. A
valid record is pushed into the merge queue, and a bad one increments BAD and
pulses ``err``.

A bit that a cut or weak pulse left blank can only turn a 1 into a 0. Among
bits 31:6 this raises the zero count, and among bits 4:0 it lowers the stored
count, so a record with any set of missing 1s fails the compare. A parity
check would miss an even number of missing 1s in one parity group.

The merge queue holds four records. A sense is issued only while the queue
holds at most two, which leaves room for the record being checked and the
one being sensed. When the merge stalls, the sense therefore stops within two
records, and the merge stays within the queue of the sense.

3.4 Merge
---------

Each record is a read of its collar's word, a merge of the spare (valid and
fused set, fresh cleared, address from the record) and a write. Read data
returns two cycles after the grant. The port register is loaded in this
order: a write held in the one-word write buffer, the write of the word merged
in this cycle, the read of the next queued record.

A read is let out only while at most one earlier record is still unwritten.
That record is the last one merged, so a read that was granted before that
record's write takes the merged word from the last-merge register instead of
the RAM data whenever the collars match. The RAM then sees two accesses per
record and the merge keeps up with a sense latency of one. Because nothing
else writes the file during a sense, the last-merge register is valid for the
whole sense and is cleared when the next sense starts.

At power-on the merge runs beside the clear pass. A read of a word above the
pass pointer waits for the pass, and meanwhile the sense stops on the full
queue. Every write follows its read, so writes never wait for the pass.
``sensed`` rises when the sense has ended, the queue is empty, every write has
been granted and ``rrf_ready`` is high. The distribution starts the power-on
load in the first cycle with ``rrf_ready`` and ``sensed`` high (2.3), which
is the cycle in which ``sensed`` rises, so its reads are granted after the
last merge write.

3.5 Program
-----------

FUSE_PROG walks the file with reads issued one per cycle. Each returned word
is screened for spares that are valid, not fused, within the descriptor's
counts and with an address below ``rows`` (row spare) or ``width`` (column
spare). The descriptor limits of a read are looked up from the flight pipe
one cycle before its data returns. The first word with such spares is
captured and the walk stops there. The reads still in flight carry the old
value of an epoch bit, which flips on a capture, and their data is dropped.
After the captured word is done the walk reads again from the next collar.
Words without work cost one cycle each, so FUSE_PROG with nothing to program
ends about ``NUM_COLLARS + 8`` cycles after it starts.

The read of collar ``k`` is granted ``k + 2`` cycles after ``prog_start``,
because no other port requests the file during the command. Its word returns
two cycles later and is captured, the spare is picked in the next cycle and
the set-up cycle follows, so the first pulse rises ``k + 7`` cycles after
``prog_start`` when ``k`` is the first collar with work. ``prog_start`` is
high in the cycle after the CMD write completes, or up to four cycles later
when the register file holds the command. The worst case, work only in
collar ``NUM_COLLARS - 1``, gives the bound of ``NC + 11`` cycles from the
CMD write to the first pulse in the specification. On the sweep build the
first pulse for collar 0x93 rises 155 cycles after the CMD write
(``test_fuse_cut``, ``make test-load``).

For each spare of the captured word, lowest field first, the record is built
and programmed at NEXT. The record is registered without its check bits, and
the zero count is added in the set-up cycle, so the spare pick and the count
sit in separate cycles. The sequence is one set-up cycle, a 16-cycle pulse on
bit 31, and then for each other 1 bit in ascending order one cycle with
``efuse_prog`` low followed by a 16-cycle pulse. ``efuse_addr`` and
``efuse_bit`` change only in the cycles with ``efuse_prog`` low. After the
last pulse the record is sensed and compared. On a match NEXT advances, the
spare's fused flag is set in the captured word and the whole word is written
back. This is a safe read-modify-write because nothing else writes the file
during the command. On a mismatch NEXT advances, ``err`` pulses and the
command ends. A record takes 17 cycles per 1 bit, plus the verify sense and
the write.

NEXT equal to ``FUSE_RECORDS`` when a spare is left ends the command with an
``err`` pulse and no pulse on the macro. ``abort`` is remembered until the
command ends. It ends the walk at once, and a record in progress is
programmed, verified and flagged first. Before ``done`` the engine waits for
its reads in flight to return.

3.6 Checks
----------

The bound checkers ``hmb_rrf_sva`` and ``hmb_fuse_sva`` hold the assertions
listed below, besides the port protocol checks of every requester.

.. list-table:: Fuse and arbiter assertions
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_clear_grant_fuse_only``
     - During the clear pass only the fuse port is granted.
   * - ``a_clear_fuse_behind_pass``
     - A fuse grant during the clear pass names a word the pass has already written.
   * - ``a_csr_wait_bound``
     - Outside the clear pass a register request is granted within 4 cycles.
   * - ``a_pulse_length``
     - Every program pulse lasts exactly 16 cycles.
   * - ``a_pulse_stable``
     - ``efuse_addr`` and ``efuse_bit`` are stable while ``efuse_prog`` is high.
   * - ``a_no_prog_with_sense``, ``a_one_sense_out``
     - No pulse together with a sense, at most one sense outstanding.
   * - ``a_prog_not_below_start``, ``a_prog_at_next``
     - A pulse addresses NEXT, never a record below NEXT at the start of the command.
   * - ``a_flag_after_verify``
     - A fused-flag write follows a sense, after the last pulse, that returned a valid record naming the written spare.
   * - ``a_queue_no_overflow``, ``a_open_bound``, ``a_held_not_lost``
     - The merge queue, the unwritten records and the write buffer stay within their sizes.
   * - ``a_merge_in_memory``, ``a_prog_in_memory``
     - A merged record, and the record of every program pulse, names a row below ``rows`` or an IO below ``width`` of its collar.
   * - ``a_sense_class``, ``a_merge_coded``
     - Every checked record is merged exactly when its marker is set, bit 5 is clear, its check equals the zero count of bits 31:6 (counted with ``$countones``) and it lies within its descriptor, and is counted bad otherwise.
   * - ``a_prog_coded``
     - Every program pulse blows a 1 bit of a record with a correct check.
