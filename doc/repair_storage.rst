=====================================
Repair Storage and Distribution
=====================================

1. Repair Register File
=======================

1.1 Organisation
----------------

``hmb_rrf`` holds one ``rrf_word_t`` (136 bits) per collar in a single-port
RAM (``hmb_ram_1rw``, ``NUM_COLLARS`` words). Five requester ports share the
RAM through a fixed-priority arbiter, and at most one access is made per
cycle. The RAM inputs are registered, so the macro sees only flop outputs.

After every ``rst_n`` the file runs a clear pass that writes zero to every
word, one word per cycle, starting in the first cycle after reset. No
requester is granted during the pass. ``rrf_ready`` rises in the cycle after
the last clear write is issued and stays high until the next reset. The clear
pass takes ``NUM_COLLARS`` cycles (16 in the test build, 256 in the load and
full builds).

1.2 Arbiter
-----------

The ports are served in the priority order given below. A request waits while
a higher one is served, and nothing limits how long a low-priority port can
wait while higher ports keep requesting.

.. list-table:: Requester ports
   :header-rows: 1

   * - Priority
     - Port
     - Requester
   * - 0 (highest)
     - ``fuse``
     - Fuse merge. Tied off while ``FUSE_EN`` is 0.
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
every cycle.

For a read granted in cycle ``n``, ``rvalid`` is high for one cycle in cycle
``n + 2`` and ``rdata`` holds the word in that cycle only. Reads on one port
may be pipelined: a port granted in cycles ``n`` and ``n + 1`` receives its
data in cycles ``n + 2`` and ``n + 3``, in grant order. A write has no
response.

Accesses take effect in grant order. A read granted after a write to the same
word returns the new word, even in the next cycle. A read-modify-write is
therefore safe only when no other port writes the same word between the read
and the write. The control sequence guarantees this: RA2 writes only the
words of memories it is analysing, the scheduler writes only after every
report of the run is in, and register access is refused while busy.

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
images, and the shift count stays exact.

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
     - End of the clear pass. The power-on load starts on its rising edge.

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
first cycle with ``rrf_ready`` high. The first shift is two cycles later.
Without a pause, ``done``, ``error`` and ``repair_done`` change ``T + 6``
cycles after the start, where ``T`` is the largest ``CHAIN_LEN[k] + 32`` of
the build, and ``busy`` falls in the same cycle. The measured load times are
given below.

.. list-table:: Measured load time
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
