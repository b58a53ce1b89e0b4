# =============================================================================
# test_top.py : top-level tests of hmb_top on the test build
# =============================================================================


import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import hmb_env
import scoreboard
from hmb_env import (ERR_CMD, ERR_LOAD, ERR_WEIGHT, FAIL, ID_VALUE,
                     IRREPARABLE, NOT_TESTED, OPC, PASS, REG, REPAIRED,
                     SKIPPED, ST_BUSY, ST_LOAD_ERROR, ST_REPAIR_DONE,
                     ST_RRF_READY, STATUS_NAME, TESTING, Env, Repair,
                     check_cover, compare_ops, expand, expected_result, fault,
                     final_checks, powered, program_of)
from hmb_model.fuse import RepairWord, empty_file

WATCHDOG_US = 2000
FULL_DEPTH = 7


# =============================================================================
# Shared steps
# =============================================================================
def cells_text(cells):
    return ", ".join("(%d,%d)" % cell for cell in sorted(cells))


async def expect_status(env, cid, want, command):
    got = await env.mem_status(cid)
    hmb_env.cover_status(got, command)
    assert got == want, "collar %d status %s, expected %s" % (
        cid, STATUS_NAME[got] if got < 7 else got, STATUS_NAME[want])


async def check_remap(env, cid, repair, check_data=True):
    """Functional accesses show the collar's repair at the SRAM port; read
    data is compared only when the memory has no unrepaired fault."""
    desc = env.descs[cid]
    env.clear_ops()
    env.monitor_on = True
    rows = sorted(set(range(desc.rows)) if desc.rows <= 64 else
                  set(range(0, desc.rows, 37)) | set(repair.rows.values()))
    pattern = 0
    for row in rows:
        addr = (row << desc.mux_log2) | (row % (1 << desc.mux_log2))
        data = (0x5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A >> (row % 7)) & ((1 << desc.width) - 1)
        await env.func_access(cid, True, addr, data)
        got = await env.func_access(cid, False, addr)
        assert got == data or not check_data, \
            "collar %d functional read of %d: %x, wrote %x" % (cid, addr, got, data)
        pattern += 1
    env.monitor_on = False
    ops = env.ops[cid]
    assert len(ops) == 2 * pattern, "collar %d: %d functional accesses at the port, %d made" % (
        cid, len(ops), 2 * pattern)
    pairs = hmb_env.col_spares(repair, desc.width)
    for op in ops:
        lrow = op.addr >> desc.mux_log2
        spare = hmb_env.row_spare(repair, lrow)
        assert bool(op.spare_en) == (spare is not None), \
            "collar %d row %d: spare row enable %d, repair %r" % (cid, lrow, op.spare_en, repair)
        if spare is not None:
            assert op.spare_row == spare, "collar %d row %d on spare %d, expected %d" % (
                cid, lrow, op.spare_row, spare)
        if op.write:
            for j in range(4):
                bit = (op.wdata >> (env.dw + j)) & 1
                io = [k for k, s in pairs if s == j]
                want = (op.wdata >> io[0]) & 1 if io else 0
                assert bit == want, "collar %d spare IO %d write bit %d, expected %d" % (
                    cid, j, bit, want)
    env.clear_ops()


def model_status(desc, program, faults=(), command="TEST"):
    """Memory status that the model predicts for one run."""
    fails, cells, solution = expected_result(desc, program, list(faults))
    if not fails:
        return PASS
    if command == "TEST":
        return FAIL
    return REPAIRED if solution.repairable else IRREPARABLE


async def wait_cycles(env, count):
    await ClockCycles(env.dut.clk, count)


# =============================================================================
# 1 Smoke
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def smoke(dut):
    """Reset from random state, first access after reset, power-on, registers."""
    env = Env(dut)
    await env.start()
    status, waits = env.first_result
    assert waits >= 1, "APB transfer completed without a wait state"
    assert status & ST_BUSY, "STATUS.BUSY low during power-on"
    assert not status & ST_REPAIR_DONE, "STATUS.REPAIR_DONE set right after reset"
    assert int(dut.busy.value) == 1, "busy port low during power-on"
    cycles = await env.power_on()
    env.log.info("power-on: repair_done %d cycles after reset", cycles)
    status = await env.status()
    assert status == ST_REPAIR_DONE | ST_RRF_READY, "STATUS %#x after power-on" % status
    assert int(dut.busy.value) == 0
    assert await env.read(REG["ID"]) == ID_VALUE
    config = await env.read(REG["CONFIG"])
    assert config & 0x1FF == env.nc, "CONFIG collars %d" % (config & 0x1FF)
    assert (config >> 9) & 0xF == env.build["slots"], "CONFIG slots"
    assert (config >> 16) & 7 == 7, "CONFIG misses an option of the test build"

    # reset values
    for name, value in (("CTRL", 0), ("BUDGET", 0xFFF), ("CNT_PASS", 0),
                        ("CNT_FAIL", 0), ("CNT_REPAIR", 0), ("CNT_IRREP", 0),
                        ("CNT_TAGERR", 0), ("CMD", 0), ("ERROR", 0)):
        got = await env.read(REG[name])
        assert got == value, "%s reads %#x after reset, expected %#x" % (name, got, value)
    for i in range(8):
        assert await env.read(REG["ENABLE"] + 4 * i) == 0
    for i in range(32):
        assert await env.read(REG["MEM_STATUS"] + 4 * i) == 0

    # access rules
    await env.write(REG["ID"], 0, error=True)
    for name in ("CONFIG", "STATUS", "CNT_PASS", "CNT_FAIL", "CNT_REPAIR", "CNT_IRREP",
                 "CNT_TAGERR", "RUN_CYCLES", "MEM_STATUS"):
        before = await env.read(REG[name])
        await env.write(REG[name], 0xFFFFFFFF, error=True)
        assert await env.read(REG[name]) == before, "%s changed by a write" % name
    await env.write(0x038, 0, error=True)
    await env.read(0x038, error=True)
    await env.write(REG["ENABLE"], 0xFFFFFFFF)
    assert await env.read(REG["ENABLE"]) == (1 << env.nc) - 1, "enable bits beyond NC"
    await env.write(REG["ENABLE"] + 4, 0xFFFFFFFF)
    assert await env.read(REG["ENABLE"] + 4) == 0, "enable bits beyond NC"
    await env.write(REG["ENABLE"], 0)
    await env.write(REG["BUDGET"], 0x123, strb=0x1)
    assert await env.read(REG["BUDGET"]) == 0xF23, "pstrb not applied"
    await env.write(REG["BUDGET"], 0xFFF)
    await env.write(REG["CTRL"], 0xFFFFFFFF)
    assert await env.read(REG["CTRL"]) == 3, "CTRL reserved bits"
    await env.write(REG["CTRL"], 0)
    assert (await env.all_status()) == [NOT_TESTED] * env.nc
    hmb_env.cover_event("reset_power_on")
    await final_checks(env)
    hmb_env.export_coverage("smoke")


# =============================================================================
# 2 End to end
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def end_to_end_repair(dut):
    """TEST then REPAIR of one memory with stuck-at faults, retest and remap."""
    env = await powered(dut)
    await hmb_env.check_images(env, empty_file(env.descs), "power-on: ")
    cid = 0
    desc = env.descs[cid]
    program = program_of("march_c")
    faults = [fault("SA0", 5, 3), fault("SA1", 11, 6)]
    for item in faults:
        hmb_env.cover_fault(item.kind, item.space)
    fails, cells, solution = expected_result(desc, program, faults)
    assert cells and solution.repairable

    # go/no-go test writes nothing
    await env.load_faults(cid, faults)
    env.monitor_on = True
    await env.run("TEST", [cid], program)
    env.monitor_on = False
    errors = compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw)
    assert not errors, "\n".join(errors)
    await expect_status(env, cid, FAIL, "TEST")
    assert await env.read(REG["CNT_FAIL"]) == 1
    assert await env.read(REG["CNT_PASS"]) == 0
    assert (await env.read(REG["IRQ"])) & 1, "IRQ.DONE not set"
    await env.write(REG["IRQ"], 1)
    repair, fields, flags = await env.rrf_read(cid)
    assert fields == [0] * 8 and flags == 0, "TEST wrote the repair register file"

    # repair
    env.clear_ops()
    env.monitor_on = True
    load_mark = len(env.loads)
    await env.run("REPAIR", [cid])
    env.monitor_on = False
    await expect_status(env, cid, REPAIRED, "REPAIR")
    assert await env.read(REG["CNT_REPAIR"]) == 1
    repair, fields, flags = await env.rrf_read(cid)
    env.log.info("model cells %s, minimum %d spares; RRF %r", cells_text(cells),
                 solution.spares, repair)
    assert check_cover(cells, repair.rows.values(), repair.cols.values()), \
        "RRF %r leaves a faulty cell of %s uncovered" % (repair, cells_text(cells))
    assert len(repair.rows) + len(repair.cols) == solution.spares, "repair not minimal"
    assert flags == 0, "fresh flags left after a passing retest"
    hmb_env.cover_repair(len(repair.rows), len(repair.cols))

    # the reload and every collar's repair registers against the model's end
    word = RepairWord.from_registers(fields, flags)
    outcomes = scoreboard.RepairOutcomes(desc, program, faults, RepairWord())
    leaves = outcomes.matching("REPAIRED", word)
    assert leaves, "file word %s is no end of the model's search" % scoreboard.word_text(word)
    untouched = {other: Repair() for other in range(env.nc) if other != cid}
    errors = scoreboard.reload_errors(env.descs, env.loads_since(load_mark),
                                      {cid: outcomes.repairs_for(leaves[0], word)},
                                      untouched, "REPAIR")
    assert not errors, "\n".join(errors)
    # The model allows several minimal repairs, so its image is the file
    # word once that word has matched one of them.
    expected = empty_file(env.descs)
    expected[cid] = word
    await hmb_env.check_images(env, expected, "after REPAIR: ")

    # first march without repair, then the retest with it
    plan = expand(program, desc)
    seen = env.ops[cid]
    assert len(seen) == 2 * len(plan), "%d OPs, expected a march and a retest" % len(seen)
    errors = compare_ops(cid, desc, plan, seen[:len(plan)], env.dw)
    errors += compare_ops(cid, desc, plan, seen[len(plan):], env.dw, repair)
    assert not errors, "\n".join(errors)
    status = await env.status()
    assert status & ST_REPAIR_DONE and not status & ST_LOAD_ERROR
    assert int(dut.repair_done.value) == 1
    await check_remap(env, cid, repair)
    await final_checks(env)
    hmb_env.export_coverage("end_to_end_repair")


# =============================================================================
# 3 March C on every collar
# =============================================================================
async def write_setup(env, program, cid, order, budget):
    """Microcode, ENABLE (the word that changes last) and BUDGET, back to back
    in the given order, as software writes them before CMD."""
    words = [0] * 8
    words[cid // 32] = 1 << (cid % 32)
    for item in order:
        if item == "microcode":
            await env.load_program(program)
        elif item == "enable":
            for i in sorted(range(8), key=lambda i: i == cid // 32):
                await env.write(REG["ENABLE"] + 4 * i, words[i])
        else:
            await env.write(REG["BUDGET"], budget)


# each order puts a different register write right before CMD
SETUP_ORDERS = [("microcode", "enable", "budget"),
                ("microcode", "budget", "enable"),
                ("enable", "budget", "microcode")]


async def march_c_collars(dut, collars, name):
    """March C OP sequence, cycles and start overhead, one collar at a time."""
    env = await powered(dut)
    program = program_of("march_c")
    failures = []
    for index, cid in enumerate(collars):
        desc = env.descs[cid]
        env.clear_ops()
        env.monitor_on = True
        # BUDGET alternates between two values above every weight, so that
        # each BUDGET write is a change
        await write_setup(env, program, cid, SETUP_ORDERS[index % 3], 0xFFE - index % 2)
        t0 = await env.command("TEST")
        await env.wait_idle(limit=400000, poll=64)
        env.monitor_on = False
        plan = expand(program, desc)
        seen = env.ops[cid]
        failures += compare_ops(cid, desc, plan, seen, env.dw)
        t1 = seen[-1].cycle if seen else t0
        overhead = t1 - t0 + 1 - 11 * desc.words
        env.log.info("March C collar %2d: %5d words, read latency %d, distance %d, "
                     "overhead %d cycles", cid, desc.words, desc.read_lat,
                     desc.distance, overhead)
        print("MARCH_C collar=%d words=%d read_lat=%d distance=%d last=%s overhead=%d" % (
            cid, desc.words, desc.read_lat, desc.distance, SETUP_ORDERS[index % 3][-1],
            overhead))
        if overhead > 16:
            failures.append("collar %d overhead %d > 16" % (cid, overhead))
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "TEST")
        hmb_env.cover_march(cid, "march_c", "plain")
        if status != PASS:
            failures.append("collar %d status %s" % (cid, STATUS_NAME[status]))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage(name)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def march_c_every_collar(dut):
    """March C on the 15 collars below full depth."""
    await march_c_collars(dut, [c for c in range(16) if c != FULL_DEPTH],
                          "march_c_every_collar")


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def march_c_full_depth(dut):
    """March C on the 16K-word collar, the one full-depth memory."""
    await march_c_collars(dut, [FULL_DEPTH], "march_c_full_depth")


# =============================================================================
# 4 Algorithm table
# =============================================================================
SMALL = [0, 1, 8, 14]


def variant(program, name):
    for element in program:
        if name == "col_checker":
            element.col_fast = True
            element.bg = hmb_env.BG_CHECKER
        elif name == "row_stripe":
            element.bg = hmb_env.BG_ROW
        elif name == "col_stripe":
            element.col_fast = True
            element.bg = hmb_env.BG_COL
    return program


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def algorithm_table(dut):
    """Every algorithm, both orders and all backgrounds, on four small memories."""
    env = await powered(dut)
    failures = []
    runs = [(key, "plain") for key in hmb_env.ALGORITHMS]
    runs += [(key, name) for key, name in (("march_c", "col_checker"),
                                           ("march_ss", "row_stripe"),
                                           ("march_sr_plus", "col_stripe"),
                                           ("march_la", "col_checker"))]
    for key, name in runs:
        program = variant(program_of(key), name)
        env.clear_ops()
        env.monitor_on = True
        await env.run("TEST", SMALL, program)
        env.monitor_on = False
        for cid in SMALL:
            errors = compare_ops(cid, env.descs[cid], expand(program, env.descs[cid]),
                                 env.ops[cid], env.dw)
            failures += ["%s/%s: %s" % (key, name, e) for e in errors[:2]]
            status = await env.mem_status(cid)
            want = model_status(env.descs[cid], program)
            if status != want:
                failures.append("%s/%s collar %d status %s, model %s" % (
                    key, name, cid, STATUS_NAME[status], STATUS_NAME[want]))
            hmb_env.cover_march(cid, key, name)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("algorithm_table")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def loops_and_pauses(dut):
    """Loops, pauses, a loop_to above its element and a single-op element."""
    env = await powered(dut)
    programs = []
    program = hmb_env.parse("{any(w0); up(r0,w1); pause(17); down(r1,w0); any(r0)}")
    program[3].loop_en, program[3].loop_to, program[3].loop_count = True, 1, 2
    programs.append(program)
    program = hmb_env.parse("{up(w1); pause(1); down(r1); pause(0); up(r1,w0,r0)}")
    program[2].loop_en, program[2].loop_to, program[2].loop_count = True, 0, 1
    programs.append(program)
    program = hmb_env.parse("{col bg=checker down(w0,w1,w0,w1,w0,w1,w0,w1); "
                            "col bg=checker up(r1)}")
    program[1].loop_en, program[1].loop_to, program[1].loop_count = True, 9, 3
    programs.append(program)
    program = hmb_env.parse("{any(w0); pause(40); any(r0); pause(5)}")
    programs.append(program)
    failures = []
    for number, program in enumerate(programs):
        env.clear_ops()
        env.monitor_on = True
        await env.run("TEST", SMALL, program)
        env.monitor_on = False
        for cid in SMALL:
            errors = compare_ops(cid, env.descs[cid], expand(program, env.descs[cid]),
                                 env.ops[cid], env.dw)
            failures += ["program %d: %s" % (number, e) for e in errors[:2]]
            status = await env.mem_status(cid)
            want = model_status(env.descs[cid], program)
            if status != want:
                failures.append("program %d collar %d status %s, model %s" % (
                    number, cid, STATUS_NAME[status], STATUS_NAME[want]))
            hmb_env.cover_march(cid, "march_c", "loop_pause")
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("loops_and_pauses")


# =============================================================================
# 5 Fail attribution and repair
# =============================================================================
def high_address(desc):
    """Logical address of the last physical word in ascending row-fast order."""
    row = desc.logical_row(desc.rows - 1)
    col = desc.logical_col(desc.mux - 1)
    return desc.address(row, col)


def scenarios(env):
    d = env.descs
    items = []
    # fail on the last read before a direction reversal
    items.append(("last_read_before_reversal", 0, "mats_plus",
                  [fault("SA1", high_address(d[0]), 2)], "fail_last_read_before_reversal"))
    items.append(("last_read_reversal_march_c", 9, "march_c",
                  [fault("SA1", high_address(d[9]), 7)], "fail_last_read_before_reversal"))
    # a word with exactly as many failing bits as spare columns
    items.append(("word_bits_equal_spares", 0, "march_c",
                  [fault("SA0", 7, b) for b in (0, 2, 4, 6)], "word_fails_equal_spares"))
    items.append(("word_bits_equal_spares_2", 2, "march_c",
                  [fault("SA1", 33, 4), fault("SA0", 33, 30), fault("SA0", 50, 9)],
                  "word_fails_equal_spares"))
    # a must-repair row that covers cells already stored
    row = 3
    faults = [fault("SA1", (row << 1) | 0, b) for b in (0, 1)]
    faults += [fault("SA0", (row << 1) | 1, b) for b in (5, 6, 7)]
    faults += [fault("SA1", 17, 9), fault("SA0", 20, 12)]
    items.append(("must_row_covers_stored", 1, "march_c", faults, "must_row_covers_stored"))
    # one bit line over five rows plus seven scattered cells, four and four spares
    faults = [fault("SA0", (r << 1), 40) for r in (1, 4, 9, 14, 22)]
    faults += [fault("SA1", (r << 1) | (r & 1), io) for r, io in
               ((2, 3), (5, 77), (8, 100), (11, 12), (17, 143), (25, 60), (30, 9))]
    items.append(("bit_line_and_seven_cells", 3, "march_c", faults, None))
    # irreparable with two and two spares
    items.append(("irreparable", 2, "march_c",
                  [fault("SA0", 4 * r, io) for r, io in
                   ((1, 1), (5, 7), (9, 13), (13, 20), (17, 26))], "irreparable"))
    # transition, coupling and decoder faults
    items.append(("transition_coupling_decoder", 13, "march_c",
                  [fault("TF_UP", 3, 2), fault("TF_DOWN", 30, 9),
                   fault("CF_INV", 12, 4, aggressor_index=13, aggressor_bit=4),
                   fault("CF_ID", 40, 0, aggressor_index=2, aggressor_bit=7,
                         trigger="down", value=1),
                   fault("AF_MAP", 21, target=22)], None))
    # a spare IO that is itself faulty needs a second round
    items.append(("faulty_spare_io", 12, "march_c",
                  [fault("SA0", 6, b) for b in range(5)] +
                  [fault("SA1", r << 1, 7) for r in (1, 4, 5, 8, 10)] +
                  [fault("SA1", 9, 0, space="SPARE_IO")], "second_round"))
    return items


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def fail_attribution(dut):
    """Model fails, status and repair for the corner-case fault maps."""
    env = await powered(dut)
    failures = []
    for name, cid, key, faults, event in scenarios(env):
        desc = env.descs[cid]
        program = program_of(key)
        fails, cells, solution = expected_result(desc, program, faults)
        await env.clear_faults()
        await env.load_faults(cid, faults)
        for item in faults:
            hmb_env.cover_fault(item.kind, item.space)
        env.clear_ops()
        env.monitor_on = True
        await env.run("REPAIR", [cid], program)
        env.monitor_on = False
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "REPAIR")
        repair, fields, flags = await env.rrf_read(cid)
        env.log.info("%s: collar %d, %d fails, cells %s, minimum %s; status %s, RRF %r",
                     name, cid, len(fails), cells_text(cells), solution.spares,
                     STATUS_NAME[status] if status < 7 else status, repair)
        spare_faults = [f for f in faults if f.space != "MAIN"]
        if not cells:
            want = PASS
        elif solution.repairable:
            want = REPAIRED
        else:
            want = IRREPARABLE
        if status != want:
            failures.append("%s: collar %d status %s, expected %s (cells %s)" % (
                name, cid, STATUS_NAME[status] if status < 7 else status,
                STATUS_NAME[want], cells_text(cells)))
        if status == REPAIRED:
            if not check_cover(cells, repair.rows.values(), repair.cols.values()):
                failures.append("%s: RRF %r leaves a cell of %s uncovered" % (
                    name, repair, cells_text(cells)))
            if not spare_faults and len(repair.rows) + len(repair.cols) != solution.spares:
                failures.append("%s: %d spares used, minimum %d" % (
                    name, len(repair.rows) + len(repair.cols), solution.spares))
            # the last retest must pass on the model with the final repair
            retest = hmb_env.FaultyMemory(desc, faults).run(program, repair)
            if retest:
                failures.append("%s: the model still fails with RRF %r" % (name, repair))
            plan = expand(program, desc)
            seen = env.ops[cid]
            errors = compare_ops(cid, desc, plan, seen[:len(plan)], env.dw)
            errors += compare_ops(cid, desc, plan, seen[-len(plan):], env.dw, repair)
            failures += ["%s: %s" % (name, e) for e in errors[:3]]
            await check_remap(env, cid, repair)
            hmb_env.cover_repair(len(repair.rows), len(repair.cols))
        elif status == IRREPARABLE:
            pass
        if event:
            hmb_env.cover_event(event)
        # clear the word for the next scenario
        await env.rrf_write(cid, [0] * 8)
        await env.write(REG["ERROR"], ERR_CMD)
        await env.run("LOAD", [])
        if (await env.read(REG["ERROR"])) & ERR_CMD:
            failures.append("%s: LOAD refused" % name)
        await check_remap(env, cid, Repair(), check_data=False)
    assert not failures, "\n".join(failures)
    await final_checks(env)
    hmb_env.export_coverage("fail_attribution")


# =============================================================================
# 6 Slots and budget
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def slots_and_budget(dut):
    """Eight slots under a budget, strict order, SKIPPED above the budget."""
    env = await powered(dut)
    program = program_of("march_x")
    collars = [c for c in range(env.nc) if c != FULL_DEPTH]
    failures = []
    for budget in (0xFFF, 64, 35):
        await env.write(REG["BUDGET"], budget)
        await env.write(REG["ERROR"], 0x1F)
        env.clear_ops()
        env.monitor_on = True
        await env.run("TEST", collars, program)
        env.monitor_on = False
        weights = {c: env.descs[c].weight for c in collars}
        skipped = [c for c in collars if weights[c] > budget]
        spans = {}
        for c in collars:
            ops = env.ops[c]
            status = await env.mem_status(c)
            hmb_env.cover_status(status, "TEST")
            if c in skipped:
                if status != SKIPPED or ops:
                    failures.append("budget %d collar %d weight %d: status %s, %d OPs" % (
                        budget, c, weights[c], STATUS_NAME[status], len(ops)))
                continue
            if status != PASS or not ops:
                failures.append("budget %d collar %d status %s, %d OPs" % (
                    budget, c, STATUS_NAME[status], len(ops)))
                continue
            # back to lane cycles, so that distances do not reorder starts
            shift = hmb_env.LANE_TO_PORT + env.descs[c].distance
            spans[c] = (ops[0].cycle - shift, ops[-1].cycle - shift)
        error = await env.read(REG["ERROR"])
        if bool(error & ERR_WEIGHT) != bool(skipped):
            failures.append("budget %d: ERROR.WEIGHT %d, %d memories over budget" % (
                budget, bool(error & ERR_WEIGHT), len(skipped)))
        if skipped:
            hmb_env.cover_event("weight_skip")
        order = sorted(spans)
        for a, b in zip(order, order[1:]):
            if spans[b][0] < spans[a][0]:
                failures.append("budget %d: collar %d started before collar %d" % (budget, b, a))
        for cycle in sorted({s for s, _ in spans.values()}):
            active = [c for c, (s, e) in spans.items() if s <= cycle <= e]
            load = sum(weights[c] for c in active)
            if load > budget or len(active) > env.build["slots"]:
                failures.append("budget %d: cycle %d runs %r, weight %d" % (
                    budget, cycle, active, load))
        concurrent = max(len([c for c, (s, e) in spans.items() if s <= cycle <= e])
                         for cycle in [s for s, _ in spans.values()])
        env.log.info("budget %d: at most %d memories at once, skipped %r", budget,
                     concurrent, skipped)
        if budget == 0xFFF and concurrent < env.build["slots"]:
            failures.append("only %d memories ran at once with eight slots free" % concurrent)
        if budget < 0xFFF:
            hmb_env.cover_event("budget_hold")
    await env.write(REG["BUDGET"], 0xFFF)
    assert not failures, "\n".join(failures[:20])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage("slots_and_budget")


# =============================================================================
# 7 RA2 report latency
# =============================================================================
def search_faults(desc):
    """A staircase of cells that leaves no single cell and needs every spare."""
    rows = [(r * 3 + 1) % desc.rows for r in range(desc.spare_rows + 1)]
    faults = []
    for i, row in enumerate(rows[:desc.spare_rows]):
        io_a = (2 * i) % desc.width
        io_b = (2 * i + 1) % desc.width
        addr = desc.address(row, 0)
        faults += [fault("SA0", addr, io_a), fault("SA1", addr, io_b)]
    for j in range(desc.spare_cols):
        io = (desc.width - 1 - j) % desc.width
        faults += [fault("SA0", desc.address(rows[-1], 0), io) if j == 0 else
                   fault("SA1", desc.address((5 * j + 2) % desc.rows, desc.mux - 1), io)]
    return faults[:16]


async def measure_latency(env, collars, program, faults_of):
    """Status report cycles after the later of last failing read and last OP."""
    expected = {}
    for cid in collars:
        faults = faults_of(env.descs[cid])
        await env.load_faults(cid, faults)
        expected[cid] = expected_result(env.descs[cid], program, faults)
    await env.load_program(program)
    await env.enable(collars)
    env.clear_ops()
    env.monitor_on = True
    await env.command("REPAIR")
    left = {}
    pending = set(collars)
    # poll MEM_STATUS until every memory has left TESTING in its first round
    started = set()
    while pending:
        cycle = env.cycle
        for word in sorted({c // 8 for c in pending}):
            value = await env.read(REG["MEM_STATUS"] + 4 * word)
            for cid in list(pending):
                if cid // 8 != word:
                    continue
                status = (value >> (4 * (cid % 8))) & 0xF
                if status == TESTING:
                    started.add(cid)
                elif cid in started or env.ops[cid]:
                    left[cid] = cycle
                    pending.discard(cid)
        assert env.cycle < 10_000_000
    await env.wait_idle()
    env.monitor_on = False
    results = {}
    for cid in collars:
        fails, cells, solution = expected[cid]
        plan = expand(program, env.descs[cid])
        seen = env.ops[cid][:len(plan)]
        last_op = seen[-1].cycle
        last_fail = last_op
        if fails:
            index = {op.cycle: n for n, op in enumerate(plan)}[fails[-1].cycle]
            last_fail = seen[index].cycle
        reference = max(last_op, last_fail + env.descs[cid].read_lat)
        results[cid] = left[cid] - reference
    return results, expected


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def ra2_latency(dut):
    """Report latency after the last fail, 15 memories needing the full search."""
    env = await powered(dut)
    collars = [c for c in range(env.nc) if c != FULL_DEPTH]
    program = program_of("march_c")
    results, expected = await measure_latency(env, collars, program, search_faults)
    failures = []
    for cid in collars:
        env.log.info("RA2 collar %2d: report %4d cycles after the last fail or OP",
                     cid, results[cid])
        print("RA2_LATENCY collar=%d cycles=%d" % (cid, results[cid]))
        if results[cid] > 1024:
            failures.append("collar %d reported %d cycles after its last fail" % (
                cid, results[cid]))
        fails, cells, solution = expected[cid]
        want = REPAIRED if solution.repairable else IRREPARABLE
        status = await env.mem_status(cid)
        if status != want:
            failures.append("collar %d status %s, expected %s" % (
                cid, STATUS_NAME[status], STATUS_NAME[want]))
    print("RA2_LATENCY max=%d" % max(results.values()))
    assert not failures, "\n".join(failures)
    await final_checks(env)
    hmb_env.export_coverage("ra2_latency")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def ra2_latency_early_and_last(dut):
    """A 1K-word memory with early fails only, and one failing on the last read."""
    env = await powered(dut)
    cid = 6
    desc = env.descs[cid]
    failures = []
    early = hmb_env.parse("{any(w1); up(r1); up(w1); up(w1); up(w1); up(w1); up(w1)}")
    early[2].loop_en, early[2].loop_to, early[2].loop_count = True, 2, 3
    cases = [("early fails", early, lambda d: [fault("SA0", 3, 1), fault("SA0", 9, 2)]),
             ("last read", program_of("march_c"),
              lambda d: [fault("SA1", high_address(d), 5)])]
    for name, program, faults_of in cases:
        await env.clear_faults()
        results, expected = await measure_latency(env, [cid], program, faults_of)
        fails = expected[cid][0]
        env.log.info("RA2 %s on collar %d: last fail at OP cycle %d of %d, report after %d",
                     name, cid, fails[-1].cycle, len(expand(program, desc)), results[cid])
        print("RA2_LATENCY case=%s cycles=%d" % (name.replace(" ", "_"), results[cid]))
        if results[cid] > 1024:
            failures.append("%s: reported %d cycles after the last fail" % (name, results[cid]))
        await env.rrf_write(cid, [0] * 8)
        await env.run("LOAD", [])
    assert not failures, "\n".join(failures)
    await final_checks(env)
    hmb_env.export_coverage("ra2_latency_early_and_last")


# =============================================================================
# 8 Resets
# =============================================================================
async def check_clean_collars(env, collars):
    """Every collar holds an empty image and every RRF word reads zero."""
    for cid in collars:
        repair, fields, flags = await env.rrf_read(cid)
        assert fields == [0] * 8 and flags == 0, "collar %d RRF word %r after reset" % (
            cid, fields)
        await check_remap(env, cid, Repair())


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def resets_mid_operation(dut):
    """rst_n in mid-march and mid-load, first access after each, then a full run."""
    env = await powered(dut)
    program = program_of("march_c")
    cid = 3

    # reset in mid-march
    await env.load_program(program)
    await env.enable([cid, 6])
    await env.command("TEST")
    await wait_cycles(env, 300)
    assert (await env.status()) & ST_BUSY
    await env.reset(6, first_addr=REG["ID"])
    value, _ = env.first_result
    assert value == ID_VALUE, "first access after reset read %#x" % value
    await env.power_on()
    hmb_env.cover_event("reset_march")
    assert (await env.all_status()) == [NOT_TESTED] * env.nc

    # reset during the chain load of a repair
    await env.load_faults(cid, [fault("SA0", 9, 17)])
    await env.load_program(program)
    await env.enable([cid])
    await env.command("REPAIR")
    for _ in range(200000):
        await RisingEdge(env.dut.clk)
        if not int(env.dut.repair_done.value):
            break
    else:
        raise AssertionError("repair_done never dropped for the chain load")
    await wait_cycles(env, 20)
    assert not int(env.dut.repair_done.value), "load ended too early to be interrupted"
    await env.reset(4)
    value, _ = env.first_result
    assert value & ST_BUSY, "STATUS.BUSY low after reset"
    await env.power_on()
    hmb_env.cover_event("reset_load")
    await check_clean_collars(env, range(env.nc))

    # full run afterwards
    env.clear_ops()
    env.monitor_on = True
    await env.run("REPAIR", [cid], program)
    env.monitor_on = False
    await expect_status(env, cid, REPAIRED, "REPAIR")
    repair, _, _ = await env.rrf_read(cid)
    assert check_cover({(9 >> env.descs[cid].mux_log2, 17)}, repair.rows.values(),
                       repair.cols.values()), "RRF %r does not cover the fault" % repair
    await check_remap(env, cid, repair)
    await final_checks(env)
    hmb_env.export_coverage("resets_mid_operation")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_functional_port(dut):
    """rst_n in the middle of functional writes, with the request held into
    the first cycles after reset: nothing reaches the SRAM until repair_done."""
    env = await powered(dut)
    cid = 0
    desc = env.descs[cid]
    mask = (1 << desc.width) - 1
    bit = 1 << cid
    failures = []

    def data_of(addr):
        return (0xA5 ^ (addr * 37)) & mask

    # one write per cycle, each word once, until rst_n has been low a while
    env.clear_ops()
    env.monitor_on = True
    in_reset = []

    async def traffic():
        for addr in range(desc.words):
            await RisingEdge(dut.clk)
            env._set_field("req", cid, 1, 1)
            env._set_field("we", cid, 1, 1)
            env._set_field("addr", cid, addr, env.aw)
            env._set_field("wdata", cid, data_of(addr), env.dw)
            env._set_field("wmask", cid, mask, env.dw)

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value) or not int(dut.repair_done.value):
                in_reset.append((env.cycle, int(dut.mem_req.value) & bit,
                                 int(dut.func_busy.value) & bit))

    writer = cocotb.start_soon(traffic())
    watcher = cocotb.start_soon(watch())
    await ClockCycles(dut.clk, desc.words // 2)
    await env.reset(6, first_addr=REG["ID"])
    value, _ = env.first_result
    if value != ID_VALUE:
        failures.append("first APB read after reset: ID %#x" % value)
    await writer
    # the last write request stays up through the power-on sequence
    await env.power_on()
    watcher.cancel()
    env._set_field("req", cid, 0, 1)
    env._set_field("we", cid, 0, 1)
    env.monitor_on = False
    hmb_env.cover_event("reset_functional")

    leaked = [cycle for cycle, req, busy in in_reset if req]
    if leaked:
        failures.append("collar %d: SRAM requests in cycles %r while in reset or before "
                        "repair_done" % (cid, leaked[:8]))
    if any(not busy for _, _, busy in in_reset):
        failures.append("collar %d: func_busy low during reset or power-on" % cid)
    if not in_reset:
        failures.append("the watch saw no reset cycle")
    written = {op.addr for op in env.ops[cid] if op.write}
    if not written or len(written) >= desc.words:
        failures.append("%d of %d writes before reset, the reset missed the traffic" % (
            len(written), desc.words))

    # the writes before reset are kept, the ones during and after it are not
    for addr in range(desc.words):
        got = await env.func_access(cid, False, addr)
        if addr in written and got != data_of(addr):
            failures.append("address %d reads %#x after reset, written %#x" % (
                addr, got, data_of(addr)))
    assert not failures, "\n".join(failures)
    await final_checks(env)
    hmb_env.export_coverage("reset_functional_port")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rrf_random_start(dut):
    """Repair file from random content: collars hold exactly the empty image."""
    env = await powered(dut, seed=7)
    await check_clean_collars(env, range(env.nc))
    await final_checks(env)
    hmb_env.export_coverage("rrf_random_start")


# =============================================================================
# 9 Abort and refused commands
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def abort_and_commands(dut):
    """ABORT in mid-march, mid-analysis and mid-load; commands while busy."""
    env = await powered(dut)
    program = program_of("march_c")
    cid = 3
    desc = env.descs[cid]
    failures = []

    # refused while idle
    for opcode in (OPC["RESUME"], 9, 15):
        await env.write(REG["ERROR"], 0x1F)
        await env.command(opcode)
        hmb_env.cover_command(opcode, False)
        await wait_cycles(env, 4)
        status = await env.status()
        error = await env.read(REG["ERROR"])
        if status & ST_BUSY or not error & ERR_CMD:
            failures.append("opcode %d while idle: STATUS %#x ERROR %#x" % (opcode, status, error))
    hmb_env.cover_event("refused_option")
    await env.write(REG["ERROR"], 0x1F)
    await env.command("ABORT")
    hmb_env.cover_command(OPC["ABORT"], False)
    await wait_cycles(env, 4)
    if (await env.read(REG["ERROR"])) & ERR_CMD or (await env.status()) & ST_BUSY:
        failures.append("ABORT while idle did something")

    # command and idle-only writes while busy
    await env.load_program(program)
    await env.enable([cid])
    env.clear_ops()
    env.monitor_on = True
    await env.command("TEST")
    await wait_cycles(env, 50)
    await env.command("REPAIR")
    hmb_env.cover_command(OPC["REPAIR"], True)
    await env.write(REG["BUDGET"], 1, error=True)
    await env.write(REG["ENABLE"], 0, error=True)
    await env.write(REG["UC_OPS"], 0, error=True)
    await env.write(REG["RRF_CMD"], 1, error=True)
    if not (await env.read(REG["ERROR"])) & ERR_CMD:
        failures.append("command while busy did not set ERROR.CMD")
    hmb_env.cover_event("cmd_while_busy")
    await env.wait_idle()
    env.monitor_on = False
    errors = compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw)
    failures += errors[:3]
    if await env.read(REG["BUDGET"]) != 0xFFF:
        failures.append("BUDGET changed by a write while busy")
    await env.write(REG["ERROR"], ERR_CMD)
    if (await env.read(REG["ERROR"])) & ERR_CMD:
        failures.append("ERROR.CMD not cleared by writing one")

    # abort in mid-march
    env.clear_ops()
    env.monitor_on = True
    await env.enable([cid, 6])
    await env.command("TEST")
    await wait_cycles(env, 200)
    await env.command("ABORT")
    hmb_env.cover_command(OPC["ABORT"], True)
    cycles = await env.wait_idle(limit=2000)
    env.monitor_on = False
    hmb_env.cover_event("abort_march")
    env.log.info("abort in mid-march ended after %d cycles", cycles)
    for c in (cid, 6):
        status = await env.mem_status(c)
        if status != NOT_TESTED:
            failures.append("abort mid-march: collar %d status %s" % (c, STATUS_NAME[status]))
        if (int(dut.func_busy.value) >> c) & 1:
            failures.append("abort mid-march: collar %d func_busy still high" % c)
        plan = expand(program, env.descs[c])
        if len(env.ops[c]) >= len(plan):
            failures.append("abort mid-march: collar %d ran its whole march" % c)

    # abort in mid-analysis and mid-load of a repair
    faults = search_faults(desc)
    fails, cells, solution = expected_result(desc, program, faults)
    for phase in ("analysis", "load"):
        await env.clear_faults()
        await env.load_faults(cid, faults)
        env.clear_ops()
        env.monitor_on = True
        await env.enable([cid])
        await env.command("REPAIR")
        plan_length = len(expand(program, desc))
        while len(env.ops[cid]) < plan_length:
            await RisingEdge(dut.clk)
        if phase == "load":
            for _ in range(5000):
                await RisingEdge(dut.clk)
                if not int(dut.repair_done.value):
                    break
            else:
                failures.append("abort mid-load: no chain load started")
        await env.command("ABORT")
        await env.wait_idle(limit=5000)
        env.monitor_on = False
        hmb_env.cover_event("abort_" + phase)
        status = await env.mem_status(cid)
        repair, fields, flags = await env.rrf_read(cid)
        env.log.info("abort mid-%s: status %s, RRF %r flags %#x", phase,
                     STATUS_NAME[status], repair, flags)
        if status != NOT_TESTED:
            failures.append("abort mid-%s: status %s, expected NOT_TESTED" % (
                phase, STATUS_NAME[status]))
        if fields != [0] * 8 or flags:
            failures.append("abort mid-%s: RRF word %r flags %#x kept fresh spares" % (
                phase, fields, flags))
        if not int(dut.repair_done.value) or (int(dut.func_busy.value) >> cid) & 1:
            failures.append("abort mid-%s: repair_done %d func_busy %d" % (
                phase, int(dut.repair_done.value), (int(dut.func_busy.value) >> cid) & 1))
        else:
            await env.clear_faults()
            await check_remap(env, cid, Repair())

    # a following run completes
    await env.load_faults(cid, faults)
    env.clear_ops()
    env.monitor_on = True
    await env.run("REPAIR", [cid], program)
    env.monitor_on = False
    status = await env.mem_status(cid)
    if status != REPAIRED:
        failures.append("run after aborts: status %s" % STATUS_NAME[status])
    assert not failures, "\n".join(failures)
    await final_checks(env)
    hmb_env.export_coverage("abort_and_commands")


# =============================================================================
# 10 Abort in the third repair round
# =============================================================================
THIRD_ROUND = 6
THIRD_ROUND_ROW = 37
KEPT_IO = 20


def third_round_memories():
    """Collar, fault list and spares valid before REPAIR, for each memory."""
    row = THIRD_ROUND_ROW
    third = [fault("SA1", (row << 4) | 3, b) for b in (1, 4, 9, 17, 30)]
    third += [fault("SA1", 0 * 16 + 5, 7, space="SPARE_ROW"),
              fault("SA0", 1 * 16 + 9, 11, space="SPARE_ROW")]
    third += [fault("SA0", (r << 4) | (r % 16), KEPT_IO) for r in (3, 50)]
    second = [fault("SA0", (5 << 1) | 1, b) for b in (0, 2, 3, 5, 6)]
    second += [fault("SA0", 0 * 2 + 1, 2, space="SPARE_ROW")]
    return [
        (0, [fault("SA0", 9, 3)], Repair()),
        (2, [fault("SA0", 4 * r, io) for r, io in
             ((1, 1), (5, 7), (9, 13), (13, 20), (17, 26))], Repair()),
        (THIRD_ROUND, third, Repair(cols={0: KEPT_IO})),
        (8, [], Repair()),
        (12, second, Repair()),
    ]


def repair_fields(repair):
    fields = [0] * 8
    for index, row in repair.rows.items():
        fields[index] = 0x8000 | row
    for index, io in repair.cols.items():
        fields[4 + index] = 0x8000 | io
    return fields


async def wait_port_ops(env, cid, count, limit=400000):
    """Wait until count OPs of a collar have reached its SRAM port."""
    start = env.cycle
    while len(env.ops[cid]) < count:
        await RisingEdge(env.dut.clk)
        if env.cycle - start > limit:
            return False
    return True


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def abort_repair_third_round(dut):
    """ABORT while a memory runs its third repair round, next to memories that
    passed, were proven in earlier rounds or are irreparable."""
    env = await powered(dut)
    program = program_of("march_c")
    memories = third_round_memories()
    collars = [cid for cid, _, _ in memories]
    outcome = {cid: hmb_env.repair_rounds(env.descs[cid], program, faults, start)
               for cid, faults, start in memories}
    starts = {cid: start for cid, _, start in memories}
    faults_of = {cid: faults for cid, faults, _ in memories}

    # the model must give the round structure the test is built on
    third = outcome[THIRD_ROUND]
    assert third.status == "REPAIRED" and len(third.rounds) == 4, \
        "model: collar %d is not repaired in a third round" % THIRD_ROUND
    assert [len(step.added.rows) + len(step.added.cols) for step in third.rounds[:3]] == \
        [1, 1, 1], "model: a round of collar %d adds more than one line" % THIRD_ROUND
    assert outcome[12].status == "REPAIRED" and len(outcome[12].rounds) == 3
    assert outcome[0].status == "REPAIRED" and len(outcome[0].rounds) == 2
    assert outcome[8].status == "PASS" and outcome[2].status == "IRREPARABLE"
    assert Repair(cols={0: KEPT_IO}) == third.rounds[0].repair
    assert hmb_env.FaultyMemory(env.descs[THIRD_ROUND], faults_of[THIRD_ROUND]).run(program), \
        "model: the kept column spare hides no fault"

    # an ABORT on a memory that was not proven takes its status and every
    # spare of this command, and only those
    expected = {c: NOT_TESTED for c in range(env.nc)}
    words = {c: Repair() for c in range(env.nc)}
    for cid in collars:
        result = outcome[cid]
        if cid == THIRD_ROUND:
            words[cid] = starts[cid]
        elif result.status == "REPAIRED":
            expected[cid] = REPAIRED
            words[cid] = result.repair
        else:
            expected[cid] = PASS if result.status == "PASS" else IRREPARABLE
    plan = expand(program, env.descs[THIRD_ROUND])
    first_fail = {op.cycle: n for n, op in enumerate(plan)}[third.rounds[2].fails[0].cycle]

    failures = []
    # abort after the first fail of the third march, then in the fourth
    for label, count in (("third march", 2 * len(plan) + first_fail + 64),
                         ("fourth march", 3 * len(plan) + len(plan) // 2)):
        await env.clear_faults()
        for cid, faults, start in memories:
            await env.load_faults(cid, faults)
            await env.rrf_write(cid, repair_fields(start))
        await env.run("LOAD", [])
        await env.write(REG["ERROR"], 0x1F)
        await env.write(REG["IRQ"], 1)
        await env.load_program(program)
        await env.enable(collars)
        env.clear_ops()
        env.monitor_on = True
        await env.command("REPAIR")
        reached = await wait_port_ops(env, THIRD_ROUND, count)
        status_before = await env.mem_status(THIRD_ROUND)
        await env.command("ABORT")
        hmb_env.cover_command(OPC["ABORT"], True)
        await env.wait_idle(limit=20000)
        env.monitor_on = False
        if not reached:
            failures.append("%s: collar %d reached %d OPs, never %d" % (
                label, THIRD_ROUND, len(env.ops[THIRD_ROUND]), count))
            continue
        hmb_env.cover_event("abort_third_round")
        env.log.info("%s: ABORT with collar %d %s after %d OPs", label, THIRD_ROUND,
                     STATUS_NAME[status_before], len(env.ops[THIRD_ROUND]))

        # marches of the memory in its third round, each under its repair
        seen = env.ops[THIRD_ROUND]
        marches = [seen[k:k + len(plan)] for k in range(0, len(seen), len(plan))]
        for number, part in enumerate(marches):
            repair = third.rounds[number].repair
            errors = compare_ops(THIRD_ROUND, env.descs[THIRD_ROUND], plan[:len(part)],
                                 part, env.dw, repair)
            failures += ["%s, march %d: %s" % (label, number + 1, e) for e in errors[:3]]

        # status of every memory, repair words and flags
        got = await env.all_status()
        for cid in range(env.nc):
            if got[cid] != expected[cid]:
                failures.append("%s: collar %d status %s, expected %s" % (
                    label, cid, STATUS_NAME[got[cid]] if got[cid] < 7 else got[cid],
                    STATUS_NAME[expected[cid]]))
            if cid in collars:
                hmb_env.cover_status(got[cid], "REPAIR")
        for cid in collars:
            if expected[cid] == IRREPARABLE:
                continue
            repair, fields, flags = await env.rrf_read(cid)
            if fields != repair_fields(words[cid]) or flags:
                failures.append("%s: collar %d RRF %s flags %#x, expected %s" % (
                    label, cid, ["%#06x" % f for f in fields], flags,
                    ["%#06x" % f for f in repair_fields(words[cid])]))

        # the chains hold the file again
        status = await env.status()
        error = await env.read(REG["ERROR"])
        if status & (ST_BUSY | ST_LOAD_ERROR) or not status & ST_REPAIR_DONE:
            failures.append("%s: STATUS %#x after the abort" % (label, status))
        if error & (ERR_CMD | ERR_LOAD):
            failures.append("%s: ERROR %#x after the abort" % (label, error))
        if not (await env.read(REG["IRQ"])) & 1:
            failures.append("%s: IRQ.DONE not set by the aborted command" % label)
        await env.clear_faults()
        for cid in collars:
            if expected[cid] != IRREPARABLE:
                await check_remap(env, cid, words[cid])
        for cid in collars:
            await env.rrf_write(cid, [0] * 8)
        await env.run("LOAD", [])
    assert not failures, "\n".join(failures)
    await final_checks(env)
    hmb_env.export_coverage("abort_repair_third_round")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "smoke",
    "end_to_end_repair",
    "march_c_every_collar",
    "march_c_full_depth",
    "algorithm_table",
    "loops_and_pauses",
    "fail_attribution",
    "slots_and_budget",
    "ra2_latency",
    "ra2_latency_early_and_last",
    "resets_mid_operation",
    "rrf_random_start",
    "reset_functional_port",
    "abort_and_commands",
    "abort_repair_third_round",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_top(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_one_full_depth_collar():
    """The test build holds exactly one 16K-word memory, the one that
    march_c_full_depth runs and every other test leaves out."""
    descs = hmb_env.build_descriptors("test")
    assert [cid for cid, desc in enumerate(descs) if desc.words == 16384] == [FULL_DEPTH]
