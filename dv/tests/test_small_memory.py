# =============================================================================
# test_small_memory.py : one-row, one-word and narrow memories
# =============================================================================

import cocotb
import pytest

import diag_env
import hmb_env
import known_issues
from hmb_env import (ERR_CMD, FAIL, PASS, REG, REPAIRED, ST_LOAD_ERROR,
                     ST_REPAIR_DONE, STATUS_NAME, compare_ops, expand, fault,
                     final_checks, parse, powered, program_of)
from hmb_model.diag import MemoryRun
from hmb_model.fuse import RepairWord, rrf_write
from hmb_model.memory import FaultyMemory
from hmb_model.rounds import repair_rounds

WATCHDOG_US = 2000

# collars of the test build with the smallest geometries
ONE_ROW = 8       # one row of 16 words, 7 IOs, one spare row
ONE_WORD = 14     # one word of 48 IOs, two spare rows
NARROW = 10       # 192 words of 4 IOs, two spare IOs
SMALL = [ONE_ROW, ONE_WORD, NARROW]

# March C overhead limit, interface 6.5
MARCH_C_OVERHEAD = 16
MARCH_C_OPS = 11


# =============================================================================
# Shared steps
# =============================================================================
def status_text(status):
    return STATUS_NAME[status] if status < len(STATUS_NAME) else str(status)


def variant(program, col_fast, bg):
    for element in program:
        element.col_fast, element.bg = col_fast, bg
    return program


def address_of(desc, row, col):
    """Logical address of a physical row and column-mux position."""
    return desc.address(desc.logical_row(row), desc.logical_col(col))


# =============================================================================
# 1 March C
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def march_c_small(dut):
    """March C on each small memory alone and on all three at once, in
    content and cycle against the model, within the overhead of interface
    6.5, then with the column-fast checkerboard and the stripes."""
    env = await powered(dut)
    failures = []
    program = program_of("march_c")
    runs = [[cid] for cid in SMALL] + [SMALL]
    for collars in runs:
        label = "March C on %s" % collars
        env.clear_ops()
        env.monitor_on = True
        t0 = await env.run("TEST", collars, program)
        env.monitor_on = False
        for cid in collars:
            desc = env.descs[cid]
            seen = env.ops[cid]
            failures += ["%s: %s" % (label, line) for line in
                         compare_ops(cid, desc, expand(program, desc), seen, env.dw)[:3]]
            if seen:
                overhead = seen[-1].cycle - t0 + 1 - MARCH_C_OPS * desc.words
                env.log.info("%s: collar %d, %d words, overhead %d", label, cid,
                             desc.words, overhead)
                if overhead > MARCH_C_OVERHEAD:
                    failures.append("%s: collar %d overhead %d cycles" % (label, cid, overhead))
            status = await env.mem_status(cid)
            if status != PASS:
                failures.append("%s: collar %d status %s" % (label, cid, status_text(status)))
            hmb_env.cover_march(cid, "march_c", "plain")

    for name, col_fast, bg in (("col_checker", True, hmb_env.BG_CHECKER),
                               ("row_stripe", False, hmb_env.BG_ROW),
                               ("col_stripe", True, hmb_env.BG_COL)):
        program = variant(program_of("march_c"), col_fast, bg)
        env.clear_ops()
        env.monitor_on = True
        await env.run("TEST", SMALL, program)
        env.monitor_on = False
        for cid in SMALL:
            desc = env.descs[cid]
            failures += ["%s: %s" % (name, line) for line in compare_ops(
                cid, desc, expand(program, desc), env.ops[cid], env.dw)[:3]]
            status = await env.mem_status(cid)
            if status != PASS:
                failures.append("%s: collar %d status %s" % (name, cid, status_text(status)))
            hmb_env.cover_march(cid, "march_c", name)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("march_c_small")


# =============================================================================
# 2 Fail attribution
# =============================================================================
def chosen_cells(descs):
    """One stuck-at cell per memory: (collar, physical row, column-mux
    position, IO), at the far corner of each geometry."""
    return [(ONE_ROW, 0, descs[ONE_ROW].mux - 3, descs[ONE_ROW].width - 1),
            (ONE_WORD, 0, 0, descs[ONE_WORD].width - 1),
            (NARROW, descs[NARROW].rows - 2, 1, descs[NARROW].width - 1)]


def looped_march():
    """A March C body looped eight times, long enough on one word for a
    stop on every fail, because END then trails each fail by more than the
    round trip."""
    program = parse("{any(w0); up(r0,w1); up(r1,w0); down(r0)}")
    program[3].loop_en, program[3].loop_to, program[3].loop_count = True, 1, 8
    return program


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def attribution_small(dut):
    """A stuck-at cell on each small memory fails TEST, and DIAG logs its
    every fail at the cell's logical row, column-mux position and IO, as
    the model does. On the one-word memory a looped march is also stopped
    on each fail and resumed."""
    env = await powered(dut)
    await env.write(REG["CTRL"], 0)
    failures = []
    program = program_of("march_c")
    for cid, row, col, io in chosen_cells(env.descs):
        desc = env.descs[cid]
        addr = address_of(desc, row, col)
        items = [fault("SA1", addr, io)]
        label = "collar %d cell %d.%d" % (cid, addr, io)
        hmb_env.cover_fault("SA1", "MAIN")

        # go/no-go
        await env.clear_faults()
        await env.load_faults(cid, items)
        await env.run("TEST", [cid], program)
        status = await env.mem_status(cid)
        want = FAIL if FaultyMemory(desc, items).run(program) else PASS
        if status != want or want != FAIL:
            failures.append("%s: TEST status %s, model %s" % (
                label, status_text(status), status_text(want)))

        # diagnosis, whole, and on the one-word memory stopped on every fail
        runs_of = [(program, 0)] + ([(looped_march(), 1)] if cid == ONE_WORD else [])
        for diag_program, stop_n in runs_of:
            errors, runs, outcome = await diag_env.diag_case(
                env, [cid], diag_program, {cid: items}, stop_n,
                "%s STOP_N %d" % (label, stop_n))
            failures += errors
            if stop_n and not outcome.stops:
                failures.append("%s STOP_N %d: no stop" % (label, stop_n))
            logged = outcome.final.entries if stop_n == 0 else \
                [entry for stop in outcome.stops for entry in stop.image.entries] + \
                outcome.final.entries
            if not logged:
                failures.append("%s STOP_N %d: nothing logged" % (label, stop_n))
            for entry in logged:
                place = (entry.collar, entry.row, entry.col, entry.bits)
                want = (cid, desc.logical_row(row), desc.logical_col(col), 1 << io)
                if place != want:
                    failures.append("%s STOP_N %d: logged %s, cell at %s" % (
                        label, stop_n, entry.text(), want))
                    break
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    diag_env.export_coverage("attribution_small")


# =============================================================================
# 3 Repair
# =============================================================================
def repair_maps(descs):
    """Fault maps whose repair needs a spare row and a spare IO.

    On the one-row memories the first spare row is itself faulty, so the
    retest fails and a later round takes a spare IO. On the one-word memory
    both spare rows are faulty, so the IO comes in the third round.
    """
    one_row = descs[ONE_ROW]
    one_word = descs[ONE_WORD]
    narrow = descs[NARROW]
    return {
        ONE_ROW: [fault("SA0", 3, 2), fault("SA1", 11, one_row.width - 1),
                  fault("SA1", 6, 4, space="SPARE_ROW")],
        ONE_WORD: [fault("SA1", 0, 0), fault("SA0", 0, one_word.width - 1),
                   fault("SA0", 0, one_word.width - 1, space="SPARE_ROW"),
                   fault("SA1", 1, one_word.width - 1, space="SPARE_ROW")],
        NARROW: ([fault("SA1", address_of(narrow, row, 2), 1) for row in (3, 7, 11, 30, 40)]
                 + [fault("SA0", address_of(narrow, 20, 1), io) for io in (0, 2, 3)]),
    }


async def functional_errors(env, cid, faults, label):
    """Both values through the functional port at every faulty main word."""
    desc = env.descs[cid]
    errors = []
    ones = (1 << desc.width) - 1
    for addr in sorted({item.index for item in faults if item.space == "MAIN"}):
        for data in (ones, 0, 0x5A5A5A5A5A5A & ones):
            await env.func_access(cid, True, addr, data)
            got = await env.func_access(cid, False, addr)
            if got != data:
                errors.append("%s: functional read of word %d gives %#x, wrote %#x" % (
                    label, addr, got, data))
                break
    return errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def repair_small(dut):
    """REPAIR of each small memory with a spare row and a spare IO: status,
    file word and every march against the model's rounds, the collars'
    repair registers after the reload and functional access to every
    faulty word."""
    env = await powered(dut)
    failures = []
    program = program_of("march_c")
    for cid, items in sorted(repair_maps(env.descs).items()):
        desc = env.descs[cid]
        label = "collar %d" % cid
        outcome = repair_rounds(desc, program, items)
        for item in items:
            hmb_env.cover_fault(item.kind, item.space)
        await env.clear_faults()
        await env.load_faults(cid, items)
        env.clear_ops()
        env.monitor_on = True
        await env.run("REPAIR", [cid], program)
        env.monitor_on = False
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "REPAIR")
        repair, fields, flags = await env.rrf_read(cid)
        env.log.info("%s: model %s in %d marches with %r; status %s, file %r", label,
                     outcome.status, len(outcome.rounds), outcome.repair,
                     status_text(status), repair)
        if status != REPAIRED or outcome.status != "REPAIRED":
            failures.append("%s: status %s, model %s" % (label, status_text(status),
                                                         outcome.status))
        if (repair.rows, repair.cols) != (outcome.repair.rows, outcome.repair.cols):
            failures.append("%s: file holds %r, model %r" % (label, repair, outcome.repair))
        if flags:
            failures.append("%s: fresh flags %#x after a passing retest" % (label, flags))
        if not outcome.repair.rows or not outcome.repair.cols:
            failures.append("%s: the model's repair %r lacks a row or an IO" % (
                label, outcome.repair))

        # one march per round, each with the repair then in place
        plan = expand(program, desc)
        seen = env.ops[cid]
        if len(seen) != len(plan) * len(outcome.rounds):
            failures.append("%s: %d OPs, %d marches of %d planned" % (
                label, len(seen), len(outcome.rounds), len(plan)))
        for number, step in enumerate(outcome.rounds):
            chunk = seen[number * len(plan):(number + 1) * len(plan)]
            failures += ["%s march %d: %s" % (label, number, line) for line in
                         compare_ops(cid, desc, plan, chunk, env.dw, step.repair)[:3]]

        state = await env.status()
        if not state & ST_REPAIR_DONE or state & ST_LOAD_ERROR:
            failures.append("%s: STATUS %#x after REPAIR" % (label, state))
        failures += await hmb_env.image_errors(env, label="%s: " % label)
        failures += await functional_errors(env, cid, items, label)
        hmb_env.cover_repair(len(repair.rows), len(repair.cols))

        # clear the word for the next memory
        await env.rrf_write(cid, [0] * 8)
        await env.run("LOAD", [])
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("repair_small")


# =============================================================================
# 4 Register writes at the edges of one row and one word
# =============================================================================
VALID = 1 << 15


def limit_writes(desc):
    """(label, fields) of RRF writes at and past the last row and IO."""
    cases = []
    for slot in range(8):
        limit = desc.rows if slot < 4 else desc.width
        for addr in (limit - 1, limit):
            fields = [0] * 8
            fields[slot] = VALID | addr
            cases.append(("spare %d at %d" % (slot, addr), fields))
    return cases


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def register_limits_small(dut):
    """RRF_CMD writes naming the last row or IO of each small memory are
    taken and those one beyond are refused with ERROR.CMD (interface 11.1)."""
    env = await powered(dut)
    failures = []
    for cid in SMALL:
        desc = env.descs[cid]
        word = RepairWord()
        for label, fields in limit_writes(desc):
            await env.write(REG["ERROR"], ERR_CMD)
            await env.rrf_write(cid, fields)
            word, refused = rrf_write(word, desc, fields, 0)
            error = await env.read(REG["ERROR"]) & ERR_CMD
            _, held, _ = await env.rrf_read(cid)
            if bool(error) != refused or held != word.fields:
                failures.append("collar %d %s: ERROR.CMD %d, word %s; model %s, word %s" % (
                    cid, label, bool(error), ["%04x" % f for f in held],
                    "refused" if refused else "taken", ["%04x" % f for f in word.fields]))
        await env.rrf_write(cid, [0] * 8)
    await env.write(REG["ERROR"], ERR_CMD)
    await env.run("LOAD", [])
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("register_limits_small")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "march_c_small",
    "attribution_small",
    "repair_small",
    "register_limits_small",
]


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_small_memory(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_small_geometries():
    """The build holds a one-row, a one-word and a memory of fewer than eight
    IOs, and the fault maps need both spare kinds in the model."""
    descs = hmb_env.build_descriptors("test")
    assert descs[ONE_ROW].rows == 1 and descs[ONE_ROW].words > 1
    assert descs[ONE_WORD].words == 1
    assert descs[NARROW].width < 8 and descs[NARROW].rows > 1
    assert descs[ONE_ROW].width < 8
    program = program_of("march_c")
    for cid, items in repair_maps(descs).items():
        outcome = repair_rounds(descs[cid], program, items)
        assert outcome.status == "REPAIRED", (cid, outcome.status)
        assert outcome.repair.rows and outcome.repair.cols, (cid, outcome.repair)
        assert all(len(step.added.rows) <= 1 and len(step.added.cols) <= 1
                   for step in outcome.rounds), cid
    for cid, row, col, io in chosen_cells(descs):
        desc = descs[cid]
        items = [fault("SA1", address_of(desc, row, col), io)]
        assert FaultyMemory(desc, items).run(program)
        if cid == ONE_WORD:
            run = MemoryRun(cid, desc, looped_march(), items)
            assert len(run.fails) > 8 and run.window(0, 1).required
