=====================
Design Review Record
=====================

1. Method
=========

The architecture was checked against the requirements before design work by
working concrete cases through it, and every fault that a case could show is
recorded as a row. A second reading of the requirements added the cases R-12
and R-13. The rows from R-14 on record faults found later, most of them in
the block's own simulation, synthesis, gate-level and layout runs. Each row
below gives the failing case, its severity, the fix, and the test or run that
covers it. Unless a row gives them for this release, the figures in the last
column come from the runs made when the row was recorded or last changed,
which can be on an earlier tree.

2. Findings
===========

The findings are listed in the table below.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-1
     - Diagnosis stopped on the nth fail of March C element up(R0,W1) resumed at the failing address, although the writes up to the round trip had already run, so the next reads failed on every bit and the memory was judged irreparable.
     - High
     - Nothing in flight is discarded. In-flight results reach RA1 and the log, and resume continues with the first operation not issued, with the sequencer state restored.
     - ``test_diag[design_review]`` (March C up(R0,W1) with a stuck-at and a coupling fault, distance 6 with read latency 3 and distance 0, log and SRAM-port sequence against the model), and the stop cases ``stop_boundary``, ``stop_reversal``, ``stop_loop`` and ``stop_pause``.
   * - R-2
     - Abort and resume were refused while busy, so a stopped diagnosis could only be left by a reset, and an abort left its collar selected.
     - High
     - ABORT is taken in any state and RESUME while stopped. ABORT sends END on every lane, drains, lets a chain load or a fuse record in progress finish and marks unreported memories NOT_TESTED.
     - ``test_top[abort_and_commands]`` aborts mid-march, mid-analysis and mid-load and then checks the memory status, ``func_busy`` and a following run. ``test_fuse[fuse_abort]`` aborts FUSE_PROG during the pulses of its first record and checks the pulses, the verify sense, the file words and FUSE_STATUS.NEXT against the model, in which that record finishes with its fused flag and no later record is programmed.
   * - R-3
     - The repair register file was never initialised, so a power-on with blank fuses could load a random repair and burn it in later.
     - High
     - A clear pass follows every ``clk`` reset before any other access.
     - ``test_top[rrf_random_start]`` and ``test_top[resets_mid_operation]`` (from random RAM content), ``test_fuse.py::test_fuse_power_on_load`` (a fuse record for each of the 256 collars of the load build, the chain image of every collar and the file words of seven against the model's sense) and ``test_fuse.py::test_fuse_absent`` (fuse controller left out, every file word and chain image empty after power-on).
   * - R-4
     - Sixteen 16-word memories on eight slots queued sixteen RA2 requests, and the last result came about 1,230 cycles after its last fail.
     - High
     - RA2 solves while marches run, round robin over changed states. A slot starts its next memory only after its final state is in service.
     - RA bench case ``report_latency`` (sixteen 16-word memories on eight slots) and ``test_top[ra2_latency]``.
   * - R-5
     - A fail on the very last read reached RA1 after the slot had been freed, so the memory was reported passing and the cell was charged to the next memory.
     - High
     - END travels through the history lookup and every RA1 stage, and the state is final only when it leaves.
     - RA bench case ``last_fail_before_end``, ``test_top[fail_attribution]`` (last read before a reversal, back-to-back memories) and ``test_top[ra2_latency_early_and_last]``.
   * - R-6
     - With one spare row and one spare column, a must-repair column kept its cells and pivots, so an extra cell gave two pivots and a false early abort.
     - High
     - Every must-repair removes its line's cells in the same update, and the pivot count is the number of valid pivot flags.
     - RA bench case ``dr6_must_repair_drops_cells`` and ``test_top[fail_attribution]`` (bit-line fault plus seven cells).
   * - R-7
     - With four and four spares and a full 32-cell store, one more fail on a row already holding four cells was refused as store-full, although the row had become must-repair.
     - Medium
     - Promotion is decided before allocation in the update stage.
     - RA bench case ``dr7_full_store_then_promotion``.
   * - R-8
     - The power-on load budget left out the fuse merge and a 16K by 144 memory gave an 80-bit image, 5,152 cycles before any merge.
     - High
     - Records merge as they are sensed, images are kept at 72 bits or less, and a 256-collar load build measures the target.
     - ``test_power_on.py::test_power_on_load`` on the load build with blank fuses, and ``test_fuse.py::test_fuse_power_on_load`` with a record on each of the 256 collars, which checks ``repair_done`` within 5,000 cycles of the last sensed record and every chain image against the model.
   * - R-9
     - Masking 144 bits, counting them and extracting four indices in one RA1 stage takes about 3 ns at the slow corner.
     - Medium
     - Extraction is split into per-group counts and indices and a group merge, and the must-repair drop moves to the update stage.
     - In ``make synth-pnr`` on an earlier tree the worst register-to-register paths of the two RA1 slices had +829 ps and +819 ps of slack at the slow corner before placement (24 cells), and no endpoint of the build failed the 2.083 ns period. An earlier ``make synth-full`` run gave the eight RA1 slices of the full build 31,764 to 32,951 cells and 3,149 flops each. With the timing step of R-27, ``make synth-full`` on a tree before the first candidate (commit 295c0da) timed the whole full build with a worst slack of +340.2 ps and no failing endpoint.
   * - R-10
     - Distance stages that carried all eight lanes to every collar cost about 600,000 flops at 256 collars.
     - Medium
     - Each leaf node forwards one lane per collar, and distance stages sit on shared branches in the full build.
     - The test bus cell counts of both builds after the sizing of R-28 are given in the physical design notes, section 4.8. On an earlier tree the test bus had 5,417 cells and 2,858 flops in ``make synth-pnr``, and 318,172 cells and 130,952 flops in ``make synth-unit SYNTH_UNIT=tbus SYNTH_BUILD=full``. In the whole full build of ``make synth-full`` on a tree before the first candidate (commit 295c0da) it had 316,849 cells and 130,910 flops.
   * - R-11
     - The RA2 deadline had been moved from the last fail to the march end, which differ by about N cycles for an early stuck-at cell.
     - Medium
     - The result for the final state exists within 1,024 cycles of the last fail, and the report comes at the later of the march end and that solve.
     - ``test_top[ra2_latency_early_and_last]`` and RA bench case ``report_latency``.
   * - R-12
     - A memory reported REPAIRED in an aborted REPAIR command kept its new spares in the file without a reload, and a go/no-go TEST could write the file too. The next repair run then counted those spares as used.
     - High
     - Only REPAIR writes the file, TEST reports FAIL, and ABORT removes the fresh spares of memories not yet retested, marks them NOT_TESTED and reloads the chains.
     - ``test_top[end_to_end_repair]`` (TEST reports FAIL and writes nothing) and ``test_top[abort_and_commands]``.
   * - R-13
     - ``trst_n`` was synchronous to ``tck``, so with ``tck`` stopped at power-on the TAP kept random state and could offer a random register access.
     - High
     - ``trst_n`` resets the TAP asynchronously with release synchronized to ``tck``, and the ``clk`` side ignores TAP requests after any reset until the request has been seen low.
     - ``test_tap[tap_resets]`` (``trst_n`` with ``tck`` stopped from random TAP state, ``trst_n`` in Shift-DR, ``rst_n`` with an access in flight, an access in the first cycle after each reset) and the formal proof of the crossing (``make formal``).
   * - R-14
     - A fuse bit only goes from 0 to 1, so a record cut by a reset during FUSE_PROG reads back with some of its 1s missing, and the interleaved 6-bit parity missed any even number of missing 1s in one group. A row record for collar 0x82, programmed from the marker and then from bit 0 upward and cut after bit 23, has bits 24 to 30 blank and read as a valid record for collar 0x00, so it repaired a row of the wrong memory.
     - High
     - Bit 5 is zero and bits 4:0 hold the number of 0 bits among bits 31:6. A missing 1 raises that count or lowers the stored one, so every record with 1s missing is bad. The zero count is registered beside the descriptor lookup at the sense, and added in the set-up cycle of FUSE_PROG.
     - ``test_fuse_cut[fuse_cut_early_pulses]`` and ``test_fuse_cut[fuse_cut_late_pulses]`` (collar 0x93 of the sweep build, cut after each of its 15 pulses), the fuse record cases of ``dv/model/test_model.py``, and the unit bench cases ``test_rrf_bench[fuse_missing_ones]`` (every cut of the program order, single and random missing 1s, pairs of one former parity lane, the collar 0x82 case) and ``test_rrf_bench[reset_mid_program]``.
   * - R-15
     - The acknowledge that enters the ``tck`` synchronizer was decoded from the two-bit transfer state of ``hmb_tap_cdc``. A glitch of that decode after a ``clk`` edge could be sampled by ``tck`` as an acknowledge.
     - Medium
     - Every signal that enters a synchronizer comes directly from a flop of its own domain. The acknowledge is a flop set and cleared on the edges on which the state enters and leaves its acknowledge value, so the handshake timing is unchanged. ``a_ack_flop`` and ``a_accept_once`` check it in simulation.
     - ``test_tap[tap_registers]`` (Capture-DR on the sixth ``tck`` edge after the one that leaves Update-DR captures READY and the read data) and ``make formal-tap_cdc-prove formal-tap_cdc-cover``.
   * - R-16
     - An RRF_CMD write stored a valid spare beyond the memory of its collar, for example row 16 of a 16-row memory, and the chain image carried only its low ``row_bits`` bits, so the collar repaired row 0.
     - Medium
     - An RRF_CMD write whose valid spares are not below the descriptor's ``rows`` or ``width`` is refused with ERROR.CMD and leaves the word unchanged. The descriptor size of RRF_ADDR is registered before the compares. ``a_rrf_write_in_memory`` checks every write that reaches the file.
     - ``test_commands[rrf_cmd_beyond_memory]`` over APB and ``test_tap[tap_rrf_cmd_beyond_memory]``.
   * - R-17
     - The simulated builds carried 10 of the 21 pairs of test bus distance (0 to 6) and read latency (1 to 3), all in the test build, so the tag and attribution path never ran at, for example, distance 0 with read latency 3.
     - Medium
     - Collars 0 to 20 of the load and sweep builds carry one pair each, which covers all 21. The tests run on the sweep build, whose small memories keep the run short.
     - ``dv/tests/test_pairs.py::test_pairs[march_c_pairs]`` and ``test_pairs[attribution_pairs]``.
   * - R-18
     - Eight memories started by one REPAIR started one cycle apart in collar order, so the seventh (collar 6, distance 6) issued its last March C operation 18 cycles after 11N from the CMD write, over the 16 cycles of the specification. The other seven took 6 to 16 cycles.
     - Medium
     - While idle, the lowest enabled memories that fit one slot each within BUDGET, in collar-ID order, form the first batch with their weight sum. The batch is picked from the ENABLE mask in five pipeline stages by thermometer-coded rank counts, and its spare counts come from a spare use table kept in flops beside the RRF, so it is ready 6 cycles after an ENABLE write whatever its size. TEST and REPAIR start every batch memory in one cycle, entry k on slot k, either in the acceptance cycle or, when the command arrives first, in the cycle the batch is ready. The queue drops its own copies of the batch memories, and later memories start one per cycle from the queue head when a slot frees, so the strict order, the budget and the lowest free slot are unchanged. The scheduler checker covers the batch (``a_batch_all_free``, ``a_batch_ascending``, ``a_start_ascending``, ``a_batch_stream_match``, ``a_batch_drop_exact``, ``a_batch_spares_table``, ``a_batch_wait_bound``) and the RRF checker the table (``a_use_matches_word``).
     - ``test_stress[every_read_fails]`` (``make test-stress``) gives 6 + d cycles for each of the eight memories, the worst being 12 at distance 6. ``test_stress[worst_pairs_enable_last]``, with ENABLE written right before CMD, gives 9 + d cycles for each of the eight memories, the worst being 15 at distance 6. The start order is also run by ``test_top[march_c_every_collar]``, ``test_top[march_c_full_depth]`` and ``test_top[slots_and_budget]``.
   * - R-19
     - The collar took its ID and its whole descriptor as parameters, so no two collars elaborated alike. The pnr build synthesized 16 collar modules for 15 geometries and the full build 256 for 22, each mapped on its own.
     - Medium
     - The collar takes only its geometry (``geom_t``) as a parameter and its ID on the ``collar_id`` input, tied at the instance. The fail word's collar field is gated from that input after the fail register. Collars of one geometry now merge into one module at the synthesis canonicalize step.
     - ``test_collar_unit`` (fail words compared whole, ID included, on seven collars), ``test_round_trip``, ``test_top[march_c_every_collar]``, ``test_top[fail_attribution]`` and the collar merge line of the ``make synth`` summary.
   * - R-20
     - FUSE_STATUS.NEXT and BAD were 10 bits wide, which cannot hold the 1,024 of ``FUSE_RECORDS`` in the load, sweep and full builds. The full-array compare of FUSE_PROG truncated 1,024 to 0, so on a blank array, for example with a fresh spare in collar 0x93, FUSE_PROG set ERROR.FUSE and ended without a pulse, and a sense of a full array would have set NEXT to 0.
     - High
     - The record counts are 11 bits, FUSE_STATUS holds NEXT in bits 10:0 and BAD in bits 26:16, ``hmb_fuse`` stops elaboration when ``FUSE_RECORDS`` does not fit and the build generator refuses such a table. The specification bounds the first pulse at ``NC + 11`` cycles after the CMD write.
     - ``test_fuse_cut[fuse_cut_early_pulses]`` and ``test_fuse_cut[fuse_cut_late_pulses]`` (blank array, first pulse against the bound) and ``test_fuse_cut[fuse_full_array]`` (NEXT of 1,024, FUSE_PROG refused without a pulse), on the sweep build under ``make test-load``.
   * - R-21
     - With ``trst_n`` held high, or not seen by the TAP at power-on, the TAP request flop could start at 1. After its reset the ``clk`` side waited to see the request low before it took any request, and the TAP side waited for an acknowledge, so the first REG_ACCESS write never showed READY until Test-Logic-Reset. An access pending over a ``clk`` reset waited in the same way. On initial-state seeds 102 and 108 the input ``trst_n`` also started low in the simulator, so its power-on assertion was no edge and the whole TAP, its controller included, kept its random state.
     - High
     - A request that is still high in the first settled cycle after a ``clk`` reset is refused. The ``clk`` side acknowledges it with ERROR and read data zero, without a register access, and arms once it has seen the request low. Test-Logic-Reset clears a pending request on the TAP side. ``a_refuse_unarmed``, ``a_refuse_answer`` and ``a_req_taken`` check it in simulation. The testbench drives ``trst_n`` high for one step before its power-on assertion.
     - ``test_random.py::test_tap_first_access`` (initial-state seeds 1, 101, 102 and 108), ``test_tap[tap_power_on_request_high]`` (``trst_n`` high throughout, request flop set to 1), ``test_tap[tap_resets]`` (``rst_n`` alone with an access in flight) and ``make formal-tap_cdc-prove formal-tap_cdc-cover``.
   * - R-22
     - On initial-state seeds 103 and 106 the address generator's ``a_window_max`` fired on the clock edge before ``rst_n`` was first driven low, because every bound checker ran from the first edge on the simulator's random state. The agen reset clears the window count (``window_q``), so the design was not at fault.
     - Low
     - Every bound checker that sees a reset holds its properties off until its first reset, with a flag that an initial block clears. The ``tck`` side of the TAP crossing checker starts at the first ``tck`` reset or Test-Logic-Reset. The RAM wrapper checker ``hmb_ram_sva`` sees no reset, because the wrappers have none, and still runs from the first edge.
     - ``test_random.py::test_power_on_initial_state`` (initial-state seeds 1, 103 and 106) and ``make lint-sva``.
   * - R-23
     - The synthesized pnr netlist never finished power-on, because chains 2 and 3 of the repair distribution were never fetched. The round robin indexed its chain requests with a signed index, so chains 2 and 3 read as negative indices past the array. Synthesis took the resulting x as a free choice and removed their fetch logic. The chain streamer and the scheduler's mask walk (with a single group) read past their arrays in the same way.
     - High
     - Every index is unsigned and in range in every build, and ``make elab`` fails on any x constant that can reach a cell.
     - ``make elab`` (every build, with and without ``HMB_RAM_MACROS``) and ``make gls`` on the netlist of ``make synth``.
   * - R-24
     - In a flat gate netlist of the pnr build started from X, the ENABLE change flag of the scheduler's pick stage (``prep_changed``) stayed unknown from reset until the first mask load, 260 cycles later, because its compare read the mask copy, which has no reset. The first idle cycle restarts the preparation whatever the flag, so the run went on, but the flag is control state.
     - Low
     - The compare waits for a valid bit that is reset and set by the first load. The registers left without reset, and the valid bits that guard them, are listed in the scheduler notes, section 7.
     - ``make gls-generic`` and ``make gls`` (pass, power-on in 268 cycles), and ``test_top.py`` and ``test_power_on.py``.
   * - R-25
     - Pre-placement timing of ``make synth-pnr`` missed the 2.083 ns clock by 467 ps on three paths from ``out_valid_q`` of the slot 0 address generator, to a fail log macro data pin and to two RA1 slice 0 flops. That flop cleared every bit of ``afail.bits`` behind it, so it drove the whole data width through two or three cells.
     - Medium
     - The bits are cleared ahead of their register by the accept term, and ``out_valid_q`` drives the valid flag alone. The fail path latency is unchanged, and ``bits`` is still zero in every cycle without an accepted word.
     - ``make synth-pnr`` on the tree of the fix, with no failing endpoint, a worst slack of 498.4 ps and 887.4 ps on the worst path from the address generator into RA1 slice 0. ``test_seq.py`` and ``test_top.py``.
   * - R-26
     - In the routed sequencer unit (``make pnr PNR_UNIT=seq``) the path from input ``uc_elem`` to output ``uc_rdata`` missed setup by 58.4 ps (TNS -385.6 ps). The store was read through its multiplexer from the register file's address in the same cycle, and the register file built the byte-masked write word from that read and sent it back, so one cycle held a path from the access unit through the sequencer and back, although the two sit apart in the chip.
     - Medium
     - The register file drives ``uc`` from registers, and the sequencer merges the write strobes itself and registers the readback. A microcode read has three wait states on APB, and a write reaches the store one cycle after it is taken. A held command is sent on ``uc.ready_next``, so the hold after a microcode write stays at four cycles. The other input-to-output paths of the layout wrappers are listed in the physical design notes, section 3.5, with their budgets in ``syn/hmb_top.sdc``.
     - ``test_seq.py`` (``test_store_readback``, ``test_store_masked_write``, ``test_ready_next``, ``test_table_ready``), ``test_sequencer[uc_store_readback]``, ``test_microcode.py``, ``test_tap.py``, ``test_commands.py``, the checkers ``a_uc_*`` and ``a_ready_next_ahead``, and ``syn/port_paths.tcl`` on the netlist of ``make synth-pnr``, which finds no input-to-output path in the sequencer unit. ``make pnr PNR_UNIT=seq``, on an earlier tree that ``make pnr-netlists`` shows gives the same netlist as this release's RTL, routed every net with no DRC violation, a setup slack of +252.6 ps at the slow corner, a hold slack of +20.5 ps at the fast corner and no input-to-output path at either corner.
   * - R-27
     - The timing step of ``make synth-full`` was still in its first slack search after two hours, and that of ``make synth-unit SYNTH_UNIT=tbus SYNTH_BUILD=full`` took 4,951 s. OpenSTA gives every input port with an input delay tags of its own, and the search grows with the square of their number, which is 41,186 in the test bus unit and about 116,000 in the full build.
     - Medium
     - Before placement the clocks are ideal and every ``clk`` register captures on the rising edge, so ``syn/timing.tcl`` replaces the input delays of the SDC by the equivalent maximum delay from the ports (1,458 ps on ``clk``). Ports that another constraint names, and clocks with falling-edge registers, keep their input delays. The layout flow keeps the SDC as it is.
     - On a tree before the first candidate (commit 295c0da), the timing step of ``make synth-unit SYNTH_UNIT=tbus SYNTH_BUILD=full`` took 402 s and gave the same worst slack (+1,126.8 ps) and register-to-register slack (+1,419.0 ps) as before. ``make synth-pnr`` and ``make synth-unit SYNTH_UNIT=tbus SYNTH_BUILD=pnr`` gave the same timing report with and without the conversion. The timing step of ``make synth-full`` took 577 s at 7.92 GB and gave a worst slack of +340.2 ps with no failing endpoint.
   * - R-28
     - In the full build every last-hop stage, leaf merge register and branch stage of the test bus carried the whole 144-bit fail word and the collar ID, although most memories are 16 to 72 bits wide and a collar's ID is fixed by its position. The test bus took 140,272 flops, 122,832 of them fail word registers, and 88,997 um2, more than the 256 collars together.
     - Medium
     - A collar's last-hop stages hold its valid, last and tag bits and its own memory width. The leaf puts the collar ID on the word where it enters the merge, and the merge, branch, group and root registers hold the widest memory they serve. The fail lane carries the same word in the same cycle. ``a_fail_in_width`` checks that a collar's word carries its own ID and no bit above its width.
     - ``test_tbus_unit``, ``test_round_trip``, ``test_collar_unit``, ``test_top.py``, ``test_stress.py``, ``test_diag.py`` and ``make formal-tbus_leaf``. On a tree before the first candidate (commit 295c0da), ``make synth-unit SYNTH_UNIT=tbus SYNTH_BUILD=full`` gave the test bus unit 130,952 flops and 69,453 um2, and its timing step did not finish (physical design notes, section 4.8). In the whole full build of ``make synth-full`` on that tree the test bus had 316,849 cells, 130,910 flops and 69,362 um2, with +1,390 ps on its worst register path.
   * - R-29
     - The detailed routing of an RA1 slice and of RA2 took 7 to 13 GB and was killed or stopped in every attempt, while other layouts and builds shared the 24 GB machine. RA2 also ended global routing with congestion at 40% utilization.
     - Medium
     - RA1 and RA2 were audited for area. RA1's pair bits take an OR over the ports, and its publish stage takes its holes from the insert targets (27,889 cells from 31,920 in its unit). RA2's evaluators keep only their best ordering, which the emitter replays, and its state copy keeps the row and IO bits of the widest memory (22,307 cells and 1,878 flops from 29,946 and 3,266). Each of these units must be routed alone, beside no other job of more than a few GB.
     - ``make synth-unit SYNTH_UNIT=ra1_0 SYNTH_BUILD=pnr`` and ``SYNTH_UNIT=ra2``, the RA bench, ``make nrr`` and ``test_top[ra2_latency]``. On an earlier tree with this release's SDC, which ``make pnr-netlists`` shows gives the same netlists as this release's RTL, ``make pnr PNR_UNIT=ra2`` at 30% utilization and ``make pnr PNR_UNIT=ra1_0``, each routed alone with 8 threads, reached the end with every net routed and no DRC violation. RA2 took 0:32:26 at 9.7 GB peak (setup +125.5 ps, hold +45.4 ps) and RA1 slice 0 took 1:16:52 at 12.0 GB (setup +86.4 ps, hold +22.3 ps and +29.2 ps). These runs show that both units complete when each is routed alone.
   * - R-30
     - In the routed RA1 slice 0 (``make pnr PNR_UNIT=ra1_0``) the path from input ``abort_stop_en`` through one AND gate to output ``halt`` missed setup by 57.8 ps at the slow corner. CTRL.ABORT_STOP passed the register file, the scheduler and RA1 into the sequencer's end decision in one cycle, and the scheduler passed its STOPPED and BUSY status on in the same cycle from their sources in other units. The path was also charged the unit's own clock latency, because its input delay starts at the earliest register clock (190 ps into the tree) while its output delay keeps the ideal edge.
     - Medium
     - ``halt`` is registered with CTRL.ABORT_STOP applied ahead of the flop, the scheduler registers ABORT_STOP, STOPPED and its power-on busy, and the ``busy`` port is the OR of the scheduler's and the register file's flops in ``hmb_ctrl``. The cycles are given in interface specification 5.1 and 15.2 and in the CTRL row of its register map. The port-to-port budgets that stay are widened by the unit's clock arrival (R-31).
     - ``make pnr PNR_UNIT=ra1_0`` routed every net with no DRC violation and no input-to-output path, a setup slack of +86.4 ps at the slow corner and hold slacks of +22.3 ps and +29.2 ps. The cycles are checked by the RA bench case ``early_abort_and_halt``, ``test_must_repair[early_abort_stop]``, ``test_status_timing`` (``abort_stop_timing``, ``diag_stop_status``, ``power_on_busy``), ``test_chain_timing`` and the checker ``a_halt_irreparable``.
   * - R-31
     - Every port-to-port path that a layout unit keeps (the collar's functional path, the register file grant, RA2's slot release, the scheduler's register file request, the reset paths of the access and fuse units) was launched at the unit's earliest register clock and captured at the ideal edge, so the unit's clock latency, about 100 ps in a collar and 190 ps in RA1, was charged to a path that neither starts nor ends at one of its registers.
     - Medium
     - ``syn/pnr/hold.tcl`` widens each budget of ``syn/hmb_top.sdc`` by the latest clock arrival at the reference pin whenever it takes the reference, from the budgets saved at the first repair, and ``syn/pnr/signoff.tcl`` does the same on the extracted parasitics. The signoff reports each unit's worst input-to-output path at both corners, and ``syn/pnr_report.py`` puts it in the layout table.
     - ``make pnr`` (the port-to-port columns of the layout table), for example collar 0 at +208.7 ps at the slow corner on ``hop_cmd`` to ``mem_req`` with its 500 ps share.
   * - R-32
     - A command whose write the register file took in the last cycle of BUSY reached the scheduler one cycle later, found it idle and ran, although interface specification 5.1 says that a command written while BUSY is set is ignored and a STATUS read in that cycle returned BUSY set.
     - Low
     - The register file refuses every command but ABORT and RESUME that it takes while BUSY is set, with ERROR.CMD, and interface specification 5.1 now names the cycle in which a command is judged and the cycles of BUSY, IRQ.DONE and ERROR.CMD around it.
     - ``test_status_timing`` (``command_in_last_busy_cycle``, ``command_in_first_idle_cycle``, ``command_at_first_idle_read``, ``command_before_first_idle_read``, ``refused_while_busy``, ``refused_when_idle``, ``power_on_first_command``).
   * - R-33
     - After the test bus was sized to its collars, its layout stopped at pin placement, because its 3,386 ports needed more than the 2,468 pin positions on the edge of a die at 40% utilization.
     - Low
     - The test bus is laid out at 20% utilization, as the access unit is (R-45, ``syn/pnr/config.mk``).
     - ``make pnr PNR_UNIT=tbus`` reached the end with every net routed, no DRC violation, setup +842.1 ps at the slow corner and hold +22.4 ps at the fast corner.
   * - R-34
     - Interface specification 5.1 and 11.5 left five cycles open: when a held command that the microcode rule refuses sets ERROR.CMD, which ends set IRQ.DONE, what ABORT does during power-on, how long a CMD write waits behind the previous command, and when IRQ.DONE is set after an ABORT that holds BUSY one cycle longer.
     - Low
     - The specification now states the RTL's behavior in each case, and the register header gives the ID fields.
     - ``test_busy_edges`` (``microcode_rule_at_the_write``, ``abort_at_the_end``, ``power_on_abort_resume``, ``second_command_while_held``, ``idle_commands_change_nothing``).
   * - R-35
     - After the scheduler's STOPPED status was registered, its checker still read the registered bit, so ``a_resume_stopped`` fired on a RESUME that the scheduler rightly took in the first cycle of a stop, two cycles before a STATUS read could return STOPPED set. Interface specification 15.2 did not say in which cycle RESUME is judged.
     - Low
     - The checker reads the scheduler's own stop, and interface specification 15.2 now states that a RESUME completing in either of the two cycles before the first STATUS read with STOPPED set is taken.
     - ``test_busy_edges`` (``resume_two_before_stopped``, ``resume_one_before_stopped``, ``resume_at_the_stop_edges``).
   * - R-36
     - In a build with fewer than 256 collars, an RRF_CMD write of a word with no valid spare to a collar ID at or above the collar count passed the range check, because an absent collar's descriptor has zero size and only valid spares are checked. The file took the low bits of the ID, so the write cleared the word of a present collar (collar 2 for ID 0x12 in the test build), and the next LOAD removed its repair. A read of the absent ID returned that collar's word.
     - High
     - An RRF_CMD read or write whose RRF_ADDR is at or above the collar count is refused with ERROR.CMD and raises no file request, and a refused read clears RRF_DATA and RRF_FLAGS (interface specification 4.2 and 11.1). The checker ``a_rrf_req_present`` asserts that no file request names an absent collar, and ``a_rrf_write_in_memory`` now treats an absent ID as having no memory.
     - ``test_limits[rrf_cmd_absent_collar]``.
   * - R-37
     - The first batch closed at the first candidate whose weight did not fit, also at a memory whose own weight is above BUDGET and which the run skips. The memories behind it then started from the queue, one cycle later per skipped memory. With BUDGET = 25, collars 3, 6 and 7 skipped and collar 11 enabled, March C on collar 11 started with an overhead of 18 cycles against the 16 of interface specification 6.5.
     - Medium
     - Each collar compares its constant descriptor weight with BUDGET ahead of the batch count, so a memory over BUDGET takes no place in the first batch and does not close it (interface specification 6.5). The checker ``a_batch_closed_by_budget`` asserts that a batch with a slot left is closed only by a memory that does not fit beside it.
     - ``test_limits`` (``first_start_after_three_skips``, ``first_start_after_skip``).
   * - R-38
     - An ABORT taken in the cycle in which a memory's report was taken marked the memory as aborted from the status before the report. The report still updated the result counter, and the abort then set the memory NOT_TESTED, so CNT_PASS read 1 with no memory PASS. A REPAIR left CNT_REPAIR one high in the same way.
     - Medium
     - The abort marks only the memories still testing after the report of its cycle, so such a memory keeps its result and is counted (interface specification 5.5).
     - ``test_limits[abort_at_report]``.
   * - R-39
     - A valid field of a repair register file word beyond the descriptor's spare rows or columns, which only an RRF_CMD write can set, was counted as a used spare by the spare use table and by the scheduler's queue stream. A memory with two spare rows and two spare IOs and valid fields in spares 2 and 3 of each kind had no spare left, so a repairable memory ended IRREPARABLE.
     - Medium
     - The spare use table and the queue stream count only the fields below the descriptor's spare counts, as the chain image and the fuse records do, and interface specification 10.1 states it.
     - ``test_spec_probes[repair_from_a_start_word]``, ``test_spec_probes[fuse_prog_beyond_spare_counts]``.
   * - R-40
     - The scheduler's batch wait flag outlived a TEST that started no memory when the command was taken while the batch pick restarted after an RRF_CMD access, and ``a_batch_wait_bound`` fired for a TEST 3 or 4 cycles after the access with nothing enabled. The flag, left set after the command ended, could also let a batch start while idle.
     - Low
     - The wait is held only while the run is in progress, and the bound of ``a_batch_wait_bound`` is five cycles, one more than the pick, because a pick that finds no memory ends the wait through the registered flag.
     - ``test_spec_probes`` (``rrf_write_before_empty_run``, ``rrf_write_right_before_repair``).
   * - R-41
     - Two checkers could not fail. ``a_busy_status`` compared two identical expressions of the busy flag, and ``a_no_shift_when_idle`` held by construction.
     - Low
     - ``a_busy_status`` checks that the BUSY bit returned by every STATUS read on either port equals the ``busy`` pin in the cycle of the read, and ``a_no_shift_when_idle`` checks that every chain shift follows a load start and stays below the chain's length since that start.
     - Runs on copies with one-line faults, outside the repository: ``status_word[STAT_BUSY] = cmd_open`` fired ``a_busy_status`` in ``test_busy_edges``, and one extra shift after each load fired ``a_no_shift_when_idle`` in ``test_chain_remap``.
   * - R-42
     - With CTRL.ABORT_STOP set, an early abort that RA1 detected also stopped a memory under DIAG, against interface specification 15.1 (every DIAG memory runs the whole program).
     - Medium
     - The scheduler registers the halt enable that it sends to the RA1 slices as CTRL.ABORT_STOP and not DIAG, where DIAG is the run command taken in that cycle or, when none is taken, the last one. Interface specification 10.2 and 15.1 and the CTRL row of its register map now give the rule and its cycles. The checker ``a_diag_no_halt`` asserts that no halt enable reaches RA1 while a DIAG runs.
     - ``test_diag[early_abort_diag]``, ``test_diag[early_abort_diag_resume]`` and the checker ``a_diag_no_halt``.
   * - R-43
     - RUN_CYCLES was a 32-bit count that wrapped, so a command longer than 2^32 cycles (about 8.9 s at 480 MHz, with long pause elements or a DIAG left stopped) read a small value. Interface specification 4.2 did not say what RUN_CYCLES reads then.
     - Low
     - The count saturates at 0xFFFFFFFF, so a longer command reads all ones and the next command counts from zero again (interface specification 4.2). The scheduler parameter ``CYCLE_W`` lets a bench narrow the count, and a saturated narrow count still reads all ones.
     - ``dv/units/sched/test_sched.py`` (a narrowed count below and beyond its limit, and the command after a saturated one).
   * - R-44
     - The small layout units with RAM macros needed more hold buffers than the flow's default cap of 20% of the instances, and the hold repair stops the run with an error when it reaches the cap. In a run of the fail log more than half of the instances were hold buffers.
     - Low
     - ``syn/pnr/hold.tcl`` passes ``HMB_HOLD_BUFFER_PERCENT`` (100, ``syn/pnr/config.mk``) to the hold repair as its buffer cap.
     - ``make pnr PNR_UNIT=flog``, ``PNR_UNIT=rrf`` and ``PNR_UNIT=seq`` reached the end with every net routed and no DRC violation, with hold slacks of +29.2 ps, +30.2 ps and +20.5 ps at the fast corner. The fail log and the sequencer ran on an earlier tree and the repair register file on the RTL of commit 72d1898, and ``make pnr-netlists`` shows that each of these trees gives the same netlist as this release's RTL.
   * - R-45
     - The access unit has 2,111 ports, but the edge of a die at 40% utilization has only 1,608 pin positions.
     - Low
     - The access unit is laid out at 20% utilization (``syn/pnr/config.mk``).
     - ``make pnr PNR_UNIT=access`` on the RTL of commit 72d1898, which ``make pnr-netlists`` shows gives the same netlist as this release's RTL, reached the end at 21.7% utilization with every net routed, no DRC violation, setup +92.3 ps at the slow corner and hold +31.7 ps at the fast corner.
   * - R-46
     - With the input delays taken from the ideal clock edge, every input that reaches a register with little logic was charged the unit's whole clock latency at the hold check. The test bus, whose hop pipelines sample unit inputs directly, stopped in clock tree synthesis. Its hold repair found 3,517 endpoints below the 10 ps hold margin, the worst at -268 ps, and reached its cap after 18,908 buffers (+32% area) with -114 ps left.
     - Medium
     - Once a unit has its clock tree, ``syn/pnr/hold.tcl`` takes every input delay from the clock arrival at the unit's earliest register clock pin (``set_input_delay -reference_pin``), chosen again before each repair, and ``syn/pnr/signoff.tcl`` does the same on the extracted parasitics. The port-to-port paths that the reference would charge with the unit's own clock latency are handled by R-31.
     - ``make pnr PNR_UNIT=tbus`` on the test bus before its sizing (R-28), on an earlier tree, found 205 endpoints below the margin, the worst at +0.1 ps, and repaired them with 205 buffers (+0.4% area) to +10.0 ps (physical design notes, section 3.3). After the sizing, ``make pnr PNR_UNIT=tbus`` on the first candidate's RTL (commit 295c0da) reached the end with hold +22.4 ps at the fast corner.
   * - R-47
     - The 16 collars laid out under one wrapper had 6,735 ports, which needed a die at 10% utilization, and the routing grid of that die did not fit the machine's memory.
     - Medium
     - Each collar is a layout unit of its own (``hmb_pnr_collar``, ``PNR_UNIT=collar_0`` to ``collar_15``), with its collar ID tied to ``INDEX`` and its own chain input and output.
     - ``make pnr PNR_UNIT=collar_0`` to ``PNR_UNIT=collar_15``, on earlier trees that ``make pnr-netlists`` shows give the same netlists, each reached the end with every net routed and no DRC violation, at 1.2 GB to 3.2 GB peak in detailed routing (physical design notes, section 6).
   * - R-48
     - In the routed sequencer unit the write address of a tag history macro missed hold by 9.6 ps (TNS -59.1 ps) at signoff with the 10 ps margin. The macro's clock pin sits behind five clock tree buffers, and its clock arrival moved by about 20 ps between the global routing estimate, on which the last repair works, and the extracted parasitics.
     - Medium
     - ``syn/pnr/hold.tcl`` adds 25 ps of hold uncertainty at the clock pins of the RAM macros before each repair and removes it afterwards, so the repair buffers the paths into the macros for 35 ps. The written SDC and the signoff check them without the uncertainty, and the clock is not changed.
     - ``make pnr PNR_UNIT=seq``, on an earlier tree that ``make pnr-netlists`` shows gives the same netlist, ended with a hold slack of +20.5 ps at the fast corner (physical design notes, section 3.3).
   * - R-49
     - An ABORT in a REPAIR command made the fresh-flag walk drop the fresh spares of every memory still testing, also of a memory that the command never repaired. Collar 2 of the test build, holding row spare 0 on row 5 and spare IO 0 on IO 26 with both fresh flags set from an RRF_CMD write, read an empty word after an ABORT during its first March C pass, and the chain reload took both spares out of the collar.
     - High
     - RA2 writes no new spares for a memory once the ABORT is taken. The scheduler raises ``report.abort`` from the cycle after the ABORT, and the RA2 write-back then reports a job that reaches its placement or still waits for its write grant as NOT_TESTED and writes nothing. A write granted within the window of interface specification 5.5 completes, and its REPAIRED report, which the ABORT drops, still marks its memory. The walk after an ABORT drops the fresh spares only of memories that the command repaired and whose retest has not ended. Every other word keeps its spares and fresh flags. The checker ``a_abort_no_write`` asserts that RA2 gets no write grant once ``report.abort`` has been high for more than one cycle, ``a_walk_drop_repaired`` that the walk drops no memory without a REPAIRED report in the command, and ``a_walk_drop_aborted`` that it drops every memory whose REPAIRED report the ABORT dropped.
     - ``test_spec_probes[abort_keeps_unrepaired_word]``, ``test_spec_probes[abort_after_failing_read]`` and ``test_spec_probes[abort_after_repair_write]``, and the checkers ``a_abort_no_write``, ``a_walk_drop_repaired`` and ``a_walk_drop_aborted``.
   * - R-50
     - A word with a free spare below a valid one, written with RRF_CMD or merged from fuse records when the record of a lower spare reads bad, was offered its free spares below the valid one. The collar lets the higher index win, so every new spare placed there lost to the valid spare. In collar 0 with row spare 3 valid and fused on row 4 and IO 0 of spare row 3 stuck, three REPAIR rounds wrote row spares 0, 1 and 2 for row 4, every retest failed, and the memory ended IRREPARABLE with three useless spares for FUSE_PROG.
     - High
     - Spares of one kind are used in index order. ``spare_use_of``, which the spare use table, the scheduler's queue stream and the RA2 write-back share, counts every spare up to the highest valid one as used, and the write-back places the new lines right above it (interface specification 10.1 and 10.3). The RA2 checker asserts the placement (``a_new_row_above_valid``, ``a_new_row_packed`` and their column twins).
     - ``test_spec_probes[faulty_spare_above_free]``.
   * - R-51
     - Every ``clk`` input and output of every layout unit had a maximum delay of 625 ps, so a register path from one unit into another was allowed 1,458 ps in the sender and 1,458 ps in the receiver, 2,916 ps on a 2,083 ps period before any wire. The scheduler's register file request loop added up to 3,416 ps. Hold at a unit's inputs was referenced to that unit's own clock tree only, so the per-unit signoff showed neither setup nor hold between units.
     - High
     - Each connection between units has an arrival, and the sender's and the receiver's shares add up to the period less a 60 ps margin for the wire and 40 ps of skew between unit clock trees. Every unit output changes no earlier than 90 ps after its unit's earliest register clock, which covers the receiver's 50 ps minimum input delay and that skew. The chains through a unit have arrivals that fit one period (physical design notes, section 3.2).
     - ``make pnr`` of every unit with these budgets, signed off at both corners (README, Place and Route). No timing run of the assembled layout.
   * - R-52
     - RA2's layout missed setup at the slow corner by 29.5 ps on the path from the version bits of ``fault_state`` through the version compare and the round robin to ``fault_take``. The path crossed the unit from port to port with no budget of its own, so it had only the 250 ps between RA1's fault state arrival and the arrival that RA1's ``take`` input allows.
     - High
     - The round robin serves the requests of the cycle before from a register, with the slot taken in that cycle masked, so ``fault_take`` leaves RA2 from flops and a new version is taken one cycle after it is published at the earliest. The state copied is the one of the take cycle (RA2 design notes, section 3.1). RA2 repairs hold with a 20 ps margin, because its routed clock tree gave ``rrf_we`` a later reference pin than the last repair saw.
     - ``make pnr PNR_UNIT=ra2`` (setup +193.5 ps, hold +13.4 ps, worst port-to-port path to ``slot_released``), the RA bench, ``test_top[ra2_latency]`` (190 cycles worst) and ``test_stress[every_read_fails]`` (25 cycles worst).
   * - R-53
     - A port-to-port budget took the 625 ps input delay of the external ports as its floor, so the scheduler's early inputs (310 ps) were charged 625 ps and its path from ``run_budget`` to ``rrf_req`` was allowed 815 ps instead of its 500 ps share. The chain through the register file's grant could then exceed the period by 315 ps.
     - Medium
     - Each port named in a budget gives its own delay, from the unit table or else from the external delays. A layout wrapper missing from the unit table or without ``clk`` stops the SDC.
     - ``make pnr PNR_UNIT=sched`` with the 500 ps share (port-to-port path +70.4 ps). For RA1 slice 0, the test bus, the fail log, the repair register file and the distribution, which were synthesized before the fix, OpenSTA's ``write_sdc`` gives the same constraints on the unit's netlist from the fixed SDC as from the earlier one.
   * - R-54
     - The layout signoff counted only signal nets in its route check, wrote slacks with one decimal so that a miss of under 0.05 ps read as ``-0.0`` and passed, did not look for unconstrained endpoints or ports without delays, accepted a non-finite or no-path slack, and left the port-to-port slack out of the pass rule. A unit run reused the results, saved budgets and signoff of an earlier run in its folders.
     - Medium
     - The route check counts every net but power and ground, slacks have three decimals, the count of ``check_setup`` checks with a finding is recorded, and ``syn/pnr_report.py`` fails a unit on any finding, any negative slack including ``-0.000``, a negative port-to-port slack, a non-finite or no-path figure and a unit with no routed net. Each unit run starts from empty flow folders.
     - The signoff of every unit of ``make pnr`` with this script, each with no ``check_setup`` finding (README, Place and Route). The new failure rules of ``syn/pnr_report.py`` were tried on hand-written report files outside the repository.
