===============================
Memory Collar and Test Bus
===============================

1. Design
=========

Each SRAM sits behind one collar (``hmb_collar``). The collar registers the
command of its test lane, applies the row and column repair held in its chain
segment, drives the SRAM and compares the read data with the expected word.
The test bus (``hmb_tbus``) carries the eight slot lanes from the controller to
the collars and merges the fail words on the way back. Both run in the ``clk``
domain and neither ever stalls.

The command path from a slot lane to the SRAM port has ``3 + d`` register
stages, where ``d`` is the collar's distance from the descriptor. Two of them
are in the collar and ``1 + d`` in the test bus.

2. Collar
=========

2.1 Ports
---------

The collar is instantiated once per SRAM with one parameter, ``GEOM``, of type
``geom_t``. It holds the descriptor fields that shape the collar hardware
(``mux_log2``, ``width``, ``read_lat``, ``spare_rows``, ``spare_cols``,
``row_bits``, ``io_bits`` and ``img_len``), and ``hmb_top`` fills it with
``geom_of`` from the collar's descriptor. The collar ID enters on the
``collar_id`` input, which is tied to the constant ``c`` at the instance. The
row count, distance, scrambling, power weight and chain are used by other
units and are not passed to the collar. Collars of equal geometry are
therefore one module whatever their ID, and synthesis maps each geometry once.
Its ports are listed below.

.. list-table:: Collar ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``collar_id``
     - in
     - 8
     - Collar ID, a constant tie. Compared with SELECT and placed in the fail word.
   * - ``bus.cmd``
     - in
     - 28
     - Command from the leaf node, IDLE when the collar is not followed.
   * - ``bus.fail``
     - out
     - 160
     - Registered fail word toward the leaf node.
   * - ``bus.chain_shift``, ``bus.chain_si``
     - in
     - 1
     - Chain shift enable and serial input of the repair register.
   * - ``bus.chain_so``
     - out
     - 1
     - Bit 0 of the repair register, or ``chain_si`` when ``img_len`` is 0.
   * - ``bus.repair_done``
     - in
     - 1
     - Repair loaded and checked. Low blocks the functional port.
   * - ``func_*``
     - in, out
     - see interface
     - Functional port, combinational to the SRAM port.
   * - ``mem_*``
     - out, in
     - see interface
     - SRAM macro port.

2.2 Pipeline
------------

An OP takes the stages below through the collar. Cycle 0 is the cycle in which
the OP is on ``bus.cmd``.

.. list-table:: Collar stages
   :header-rows: 1

   * - Cycle
     - Register
     - Work
   * - 1
     - ``cmd_q``
     - Command held, with the background already folded into the expected
       polarity of the even and of the odd IOs.
   * - 2
     - ``port_q``, ``expect_q[0]``
     - SRAM port driven. The row compare, the write word and the spare IO
       lanes are formed from the port register, and the polarities enter the
       expected-data delay line.
   * - ``2 + read_lat``
     - ``expect_q[read_lat]``
     - Read data returned, repaired and compared over the memory's width.
   * - ``3 + read_lat``
     - ``fail_q``
     - Fail word on ``bus.fail``.

A fail word is sent only for a read that miscompares on at least one IO. END
travels the same stages as an OP without accessing the SRAM, so it always
leaves after the fail word of the last read. It returns as a word with
``last`` set, ``valid`` clear, the tag of END and zero bits.

2.3 Test access
---------------

A test write drives the expected word on the IOs below the width and sets their
mask bits, so every IO is written. The expected bit ``b`` is ``data`` XORed with
the background bit. The column stripe of the background is ``b[0]`` when
``mux_log2`` is 0 and ``col_par`` otherwise. Every even IO therefore carries one
polarity and every odd IO the other, and the collar keeps only these two bits
per OP. A spare IO takes the polarity of the IO it replaces. Bits above the
width that are not an active spare IO are driven to zero. A read drives a zero
mask.

The test row compare reads the repair register in cycle 2, one cycle after the
command register. The register never shifts while the collar is selected,
because chains are loaded only when no memory is under test.

2.4 Repair
----------

The repair register is a shift register of ``img_len`` bits, cleared by reset.
On ``chain_shift`` it loads ``{chain_si, reg[L-1:1]}``. Its fields follow the
chain image layout of the interface specification. Row spare ``i`` maps to
field bits ``i * (1 + row_bits)`` and up, and column spare ``j`` starts at
``spare_rows * (1 + row_bits) + j * (1 + io_bits)``.

Row repair compares the logical row (``addr >> mux_log2``) with every valid row
spare and drives ``mem_spare_row_en`` and ``mem_spare_row``. The highest
matching index wins. Column repair decodes each valid column spare into a
one-hot IO select once, from the register. Spare IO ``j`` then carries the data
and mask of its IO on writes, and on reads IO ``k`` is taken from the highest
spare that names it. A spare that names an IO at or above the width is never
used. Both remaps apply in test and in functional mode.

2.5 Functional access
---------------------

``func_busy`` is high while ``rst_n`` or ``repair_done`` is low, in the cycle a
SELECT for the collar arrives, and while the collar is selected. Selection ends
in the cycle the END word is on ``bus.fail``, so the functional port is free in
that cycle. While busy, ``func_req`` is ignored. Otherwise the functional
request, address, data and mask reach the SRAM port through the repair logic
in the same cycle, and ``func_rdata`` is ``mem_rdata`` after column repair.
Note that this path is combinational from the functional port to the SRAM port
and must be timed together with the SoC logic around it.

2.6 Registers
-------------

The collar state is listed below. Only the control bits are cleared by
``rst_n``. The payload registers load in every cycle and are read only while
their control bits are set, so a collar carries no reset on its data flops.
The SRAM port register and the fail word are all zero from the second clock
edge of a reset on, because the stages before them drive zeros without an OP
or a fail. The collar field of the fail word is not stored. It is
``collar_id`` while the registered valid or last bit is set and zero
otherwise.

.. list-table:: Collar registers
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Content
   * - ``cmd_kind_q``
     - 2
     - IDLE
     - Command kind from the leaf node.
   * - ``cmd_data_q``
     - ``PORT_AW + 9``
     - none
     - Write flag, address, the two polarities and the tag, read only under
       an OP or END kind.
   * - ``selected_q``
     - 1
     - 0
     - Collar selected for test.
   * - ``port_req_q``
     - 1
     - 0
     - Test request to the SRAM port.
   * - ``port_data_q``
     - ``PORT_AW + 3``
     - none
     - Write enable, address and the two polarities, zero without a request.
   * - ``expect_read_q``, ``expect_last_q``
     - ``2 * (read_lat + 1)``
     - 0
     - Read and END flags of the expected-data delay line.
   * - ``expect_data_q``
     - ``8 * (read_lat + 1)``
     - none
     - The two polarities and the tag.
   * - ``fail_valid_q``, ``fail_last_q``
     - 2
     - 0
     - Valid and last bits of the fail word.
   * - ``fail_data_q``
     - 150
     - none
     - Tag and fail bits, zero without valid or last.
   * - ``image_q``
     - ``img_len``
     - 0
     - Repair register.

2.7 Module Sharing
------------------

The Yosys reader elaborates one module per collar instance. The synthesis
canonicalize step (``syn/canonicalize.tcl``) merges collar modules with equal
bodies, so each geometry becomes one module (``hmb_unit_collar_<n>``) that is
mapped once, and the synthesis summary reports the collar count and the number
of variants. The geometries in each build's descriptor table are counted
below.

.. list-table:: Collars and geometries per build
   :header-rows: 1

   * - Build
     - Collars
     - Geometries
   * - test
     - 16
     - 16
   * - pnr
     - 16
     - 15
   * - load
     - 256
     - 3
   * - full
     - 256
     - 22

3. Test Bus
===========

3.1 Structure
-------------

The test bus is a two-level registered tree. The slot lanes enter the
branch stages directly from the sequencer's output registers. The stages of
the command path are listed below.

.. list-table:: Command path stages
   :header-rows: 1

   * - Stage
     - Count
     - Lanes
   * - Branch stages of leaf ``l``
     - ``branch_stages(l)``
     - All slots
   * - Leaf select register
     - 1
     - One lane per collar
   * - Last hop of collar ``c``
     - ``distance(c) - branch_stages(l)``
     - One lane

A leaf node serves collars ``l * LEAF_FANOUT`` to ``l * LEAF_FANOUT +
LEAF_FANOUT - 1``. The build table must keep ``branch_stages(l)`` at or below
the distance of every collar of the leaf, which the leaf checks at elaboration.

3.2 Lane selection
------------------

For each collar the leaf node compares every lane with SELECT and the collar
ID. A match starts the collar following that lane, and the leaf forwards the
lane from the SELECT up to and including END. Any other cycle forwards IDLE.
If two lanes select one collar in the same cycle, the lower lane wins, which
the checker reports as an error.

The leaf keeps a second one-hot lane register per collar for the fail return.
It is set by the SELECT and cleared when the END word passes the leaf on its
way back, so it outlives the command-side selection by the round trip.

3.3 Fail return
---------------

Each collar's fail word goes back through its last-hop stages to the leaf.
The leaf ORs, for each lane, the words of the collars whose return lane it is,
registers the result and sends it through the branch stages. The root ORs
the leaves per lane in two registered levels, first groups of four leaves and
then the groups, and the second register drives the controller. The OR needs
no arbitration because one collar follows a lane at a time, and a collar that
is not selected contributes nothing.

A collar never sets a fail bit at or above its memory's width, and its ID is
fixed by its position. The last-hop stages therefore hold only the valid,
last, tag and width bits of their collar, and the leaf puts the collar ID on
the word where it enters the merge. Each later register holds the bits of the
widest memory it serves, and the bits above that width reach the fail lane
as constant zeros, so the lane carries the same word in the same cycle as a
full-width return. The widths, with ``width(c)`` from the descriptor, are
listed below.

.. list-table:: Fail return registers
   :header-rows: 1

   * - Stage
     - Count per lane
     - Bits
   * - Last hop of collar ``c``
     - ``distance(c) - branch_stages(l)``, one lane
     - ``8 + width(c)``: valid, last, tag, fail bits
   * - Leaf merge register of leaf ``l``
     - 1
     - ``16 + max width(c)`` over the collars of the leaf: valid, last, collar, tag, fail bits
   * - Branch stages of leaf ``l``
     - ``branch_stages(l)``
     - as the leaf merge register
   * - Group merge register
     - 1
     - ``16 + max width(c)`` over the collars of the group's four leaves
   * - Root merge register
     - 1
     - ``16 + max width(c)`` over the build

3.4 Reset
---------

Of the test bus and collar registers, only the control bits are reset, which
are the command kind and the valid and last bits of a fail word, and in the
collar also the selection, the SRAM request and the read and END flags (2.6).
The other bits hold whatever was last shifted in, and every reader qualifies
them. A leaf
starts and ends following a lane on the command kind, and a collar's command
is IDLE until the kind says otherwise. The fail merges at the leaf and at the root take a
word only when its valid or last bit is set.

4. Latency
==========

The latencies of the collar and the test bus are given below for a collar at
distance ``d`` with read latency ``read_lat``. Cycle 0 is the cycle an OP is
driven on the slot lane.

.. list-table:: Latencies
   :header-rows: 1

   * - Path
     - Cycles
     - Limit case (``d`` = 6, ``read_lat`` = 3)
   * - Slot lane to collar input
     - ``1 + d``
     - 7
   * - Slot lane to SRAM port
     - ``3 + d``
     - 9
   * - SRAM port to fail word at the collar
     - ``read_lat + 1``
     - 4
   * - Collar fail word to slot fail lane
     - ``d + 3``
     - 9
   * - Slot lane to slot fail lane
     - ``2 * d + read_lat + 7``
     - 22

The round trip is one cycle below the ``2 * d + read_lat + 8`` allowed by the
interface specification. END takes the same round trip.

5. Assertions
=============

The bound checkers ``hmb_collar_sva`` and ``hmb_tbus_sva`` hold the properties
below.

.. list-table:: Checked properties
   :header-rows: 1

   * - Checker
     - Property
   * - ``hmb_collar_sva``
     - No SELECT reaches a collar that is already selected, and no OP reaches one that is not.
   * - ``hmb_collar_sva``
     - A fail or END word leaves only a selected collar and carries the ID of the SELECT that took it. END has zero bits.
   * - ``hmb_collar_sva``
     - An OP reaches the SRAM port two cycles after the collar input with its address and write flag, and no test request appears otherwise.
   * - ``hmb_collar_sva``
     - A read fail word carries the tag of the read ``read_lat + 1`` cycles earlier.
   * - ``hmb_collar_sva``
     - No functional request reaches the SRAM while busy, and every request passes while not busy.
   * - ``hmb_collar_sva``
     - The chain shifts only while ``repair_done`` is low and the collar is not selected.
   * - ``hmb_tbus_sva``
     - A collar is selected by at most one lane, and not while its previous END is still returning.
   * - ``hmb_tbus_sva``
     - Every non-IDLE command at a collar equals a lane command ``1 + d`` cycles earlier, and while the collar follows a lane, its command equals that lane's command ``1 + d`` cycles earlier.
   * - ``hmb_tbus_sva``
     - Fail words arrive only from collars with a return lane, and each lane has at most one such collar.
   * - ``hmb_tbus_sva``
     - A fail or END word from a collar carries that collar's ID and no bit at or above its memory's width (``a_fail_in_width``).

6. Verification
===============

The collar testbench (``dv/units/collar``) instantiates seven collars with
six geometries, read latencies 1 to 3 and 0 to 4 spares of each kind, each
with its own ID and a behavioural SRAM that has spare rows, spare IOs and
stuck-at faults. A cycle model written from the interface specification predicts the
SRAM port, the fail words, ``func_busy``, ``func_rdata`` and ``chain_so`` in
every cycle. The fail word is compared whole, zero included, except in the
cycle after the first edge of a reset, where only its valid and last bits are
defined. The collar, test bus and round-trip benches start from a random
register state (``--x-initial unique``, ``+verilator+rand+reset+2``). The
test bus bench takes the seed of that state from ``HMB_SEED`` (1 if unset)
and writes it to the simulator log. A copy of ``hmb_tbus_leaf.sv`` without
the reset of ``follow_q`` fails ``test_short_reset`` on seeds 1 to 3, on
``a_follow_onehot`` and, with the checkers left out, on the compared
commands. It passes both ways when the registers start at zero. The test bus
benches compare the other fields of a command or fail word only when its
control bits are set. The fail words that the test bus bench drives carry the
collar's own ID and random bits within its memory's width, as a collar does.
The tests are listed below.

.. list-table:: Collar and test bus tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_backgrounds``
     - All four backgrounds with both data values, port latency 2, END after the last fail at ``3 + read_lat``.
   * - ``test_background_values``
     - Written words against hand-computed patterns with and without column mux.
   * - ``test_read_latency``
     - Fail word ``3 + read_lat`` cycles after a failing read OP.
   * - ``test_stuck_faults``
     - Fail word count and bits for stuck-at cells.
   * - ``test_row_repair``
     - Spare row selection with the higher-index rule in test and functional mode.
   * - ``test_column_repair``, ``test_column_winner_fault``
     - Spare IO data and mask steering and read replacement with the higher-index rule.
   * - ``test_functional_blocking``
     - ``func_busy`` over ``repair_done`` low and from SELECT to the END word.
   * - ``test_chain_segment``
     - Shift order, hold, previous content on ``chain_so`` and the wire segment.
   * - ``test_end_after_fail``
     - END word on the cycle after the last read's fail word.
   * - ``test_shared_geometry``
     - Two collars of one geometry with different IDs and row counts. Each ignores a SELECT for the other and returns its own ID.
   * - ``test_random_traffic``
     - Random repairs, faults, sessions and functional traffic against the model.
   * - ``test_latency_per_distance``, ``test_leaf_sharing``
     - Test bus command latency ``1 + d`` and fail return ``d + 3`` per collar, with several collars of one leaf on different lanes.
   * - ``test_short_reset``
     - One reset cycle from the random initial state, then a session on every lane at once. No command other than IDLE and no fail word with valid or last set appears outside the sessions. The test runs first and fails if the registers do not start at random values.
   * - ``test_round_trip``
     - Test bus with the sixteen collars of the test build. SRAM port ``3 + d`` cycles after the lane, fail and END words ``2 * d + read_lat + 7`` cycles after it.
