# =============================================================================
# test_must_repair.py : must-repair lines and early abort at the top level
# =============================================================================


import cocotb
import pytest

import hmb_env
from hmb_env import (IRREPARABLE, NOT_TESTED, PASS, REG, REPAIRED, STATUS_NAME,
                     check_cover, compare_ops, expand, expected_result, fault,
                     final_checks, powered, program_of)

WATCHDOG_US = 2000


# =============================================================================
# Shared steps
# =============================================================================
def word(desc, row, col=0):
    return desc.address(row, col)


def cells_text(cells):
    return ", ".join("(%d,%d)" % cell for cell in sorted(cells))


async def repair_and_check(env, label, maps, program, full_march=True):
    """REPAIR on every collar of maps at once; status, counters and repair
    register file words against the model."""
    failures = []
    await env.clear_faults()
    expected = {}
    for cid, faults in maps.items():
        await env.load_faults(cid, faults)
        for item in faults:
            hmb_env.cover_fault(item.kind, item.space)
        expected[cid] = expected_result(env.descs[cid], program, faults)
    env.clear_ops()
    env.monitor_on = True
    await env.run("REPAIR", sorted(maps), program)
    env.monitor_on = False

    # memories not enabled were set to NOT_TESTED at the start
    statuses = await env.all_status()
    for cid, status in enumerate(statuses):
        if cid not in maps:
            hmb_env.cover_status(status, "REPAIR")
            if status != NOT_TESTED:
                failures.append("%s: collar %d not enabled but %s" % (
                    label, cid, STATUS_NAME[status] if status < 7 else status))

    counts = {REPAIRED: 0, IRREPARABLE: 0, PASS: 0}
    for cid, faults in maps.items():
        desc = env.descs[cid]
        fails, cells, solution = expected[cid]
        want = PASS if not cells else REPAIRED if solution.repairable else IRREPARABLE
        counts[want] += 1
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "REPAIR")
        name = STATUS_NAME[status] if status < 7 else status
        env.log.info("%s: collar %d cells %s, model %s, status %s", label, cid,
                     cells_text(cells), STATUS_NAME[want], name)
        if status != want:
            failures.append("%s: collar %d status %s, model %s (cells %s)" % (
                label, cid, name, STATUS_NAME[want], cells_text(cells)))
            continue
        plan = expand(program, desc)
        seen = env.ops[cid]
        if status == REPAIRED:
            repair, _, flags = await env.rrf_read(cid)
            if not check_cover(cells, repair.rows.values(), repair.cols.values()):
                failures.append("%s: collar %d RRF %r leaves a cell uncovered" % (
                    label, cid, repair))
            if len(repair.rows) + len(repair.cols) != solution.spares:
                failures.append("%s: collar %d uses %d spares, minimum %d" % (
                    label, cid, len(repair.rows) + len(repair.cols), solution.spares))
            if flags:
                failures.append("%s: collar %d fresh flags %#x left" % (label, cid, flags))
            if hmb_env.FaultyMemory(desc, faults).run(program, repair):
                failures.append("%s: collar %d still fails on the model with %r" % (
                    label, cid, repair))
            errors = compare_ops(cid, desc, plan, seen[:len(plan)], env.dw)
            errors += compare_ops(cid, desc, plan, seen[len(plan):], env.dw, repair)
            failures += ["%s: %s" % (label, error) for error in errors[:3]]
            hmb_env.cover_repair(len(repair.rows), len(repair.cols))
        elif full_march:
            errors = compare_ops(cid, desc, plan, seen, env.dw)
            failures += ["%s: %s" % (label, error) for error in errors[:3]]
        elif len(seen) > len(plan) or not seen:
            failures.append("%s: collar %d issued %d OPs, plan %d" % (
                label, cid, len(seen), len(plan)))
        elif compare_ops(cid, desc, plan[:len(seen)], seen, env.dw):
            failures.append("%s: collar %d OPs before the stop differ from the plan" % (
                label, cid))

    for register, state in (("CNT_REPAIR", REPAIRED), ("CNT_IRREP", IRREPARABLE),
                            ("CNT_PASS", PASS)):
        got = await env.read(REG[register])
        if got != counts[state]:
            failures.append("%s: %s %d, model %d" % (label, register, got, counts[state]))

    # empty the words for the next run
    for cid in maps:
        await env.rrf_write(cid, [0] * 8)
    await env.run("LOAD", [])
    await env.clear_faults()
    return failures


# =============================================================================
# 1 Must-repair lines
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def must_repair_lines(dut):
    """Columns and rows over the spares of the other kind, on five memories."""
    env = await powered(dut)
    d = env.descs
    program = program_of("march_c")

    # collar 9 (two spare rows): four IOs failing together on three rows, so
    # each word has as many failing bits as spare IOs and every IO is a
    # column must-repair
    maps = {9: [fault("SA0", word(d[9], row), io) for row in (1, 6, 11) for io in range(4)]}
    # collar 4 (one spare IO): three rows of two failing bits, all three
    # spare rows must-repair, and one single cell
    maps[4] = [fault("SA1", word(d[4], row, 1), io) for row in (2, 9, 17) for io in (0, 7)]
    maps[4].append(fault("SA0", word(d[4], 12, 2), 3))
    # collar 5 (one spare row, three spare IOs): four IOs on two rows each
    maps[5] = [fault("SA0", word(d[5], row), io)
               for io, rows in ((2, (4, 8)), (9, (12, 16)), (15, (20, 24)), (19, (28, 32)))
               for row in rows]
    # collar 2 (two and two): two column must-repairs and a cell for a row
    maps[2] = [fault("SA0", word(d[2], row), 5) for row in (1, 6, 11)]
    maps[2] += [fault("SA1", word(d[2], row), 20) for row in (3, 8, 13)]
    maps[2].append(fault("SA0", word(d[2], 15), 9))
    # collar 13 (four and four): three IOs failing on five rows each
    maps[13] = [fault("SA1", word(d[13], row), io) for io in (1, 4, 8)
                for row in (3, 10, 17, 30, 41)]
    failures = await repair_and_check(env, "lines", maps, program)
    hmb_env.cover_event("irreparable")
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("must_repair_lines")


# =============================================================================
# 2 Early abort
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def early_abort_stop(dut):
    """CTRL.ABORT_STOP ends the march of a memory with too many must-repairs."""
    env = await powered(dut)
    d = env.descs
    program = program_of("march_c")
    failures = []
    maps = {4: [fault("SA1", word(d[4], row, 1), io) for row in (2, 9, 17, 21)
                for io in (0, 7)]}
    maps[2] = [fault("SA0", word(d[2], row), 5) for row in (1, 6, 11)]
    maps[2].append(fault("SA0", word(d[2], 15), 9))

    # without ABORT_STOP the march runs to its end
    failures += await repair_and_check(env, "abort_stop off", maps, program)

    # with it the irreparable memory stops early, the other one is repaired
    await env.write(REG["CTRL"], 1)
    failures += await repair_and_check(env, "abort_stop on", maps, program, full_march=False)
    stopped = len(env.ops[4])
    if stopped >= len(expand(program, d[4])):
        failures.append("collar 4 ran its whole march with ABORT_STOP set")
    await env.write(REG["CTRL"], 0)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("early_abort_stop")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "must_repair_lines",
    "early_abort_stop",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_must_repair(results, testcase):
    hmb_env.check_top_case(results, testcase)
