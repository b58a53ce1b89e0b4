# =============================================================================
# test_limits.py : register, start and abort cases at their limits
# =============================================================================


import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import hmb_env
import known_issues
from hmb_env import (ERR_CMD, ERR_WEIGHT, FAIL, IRREPARABLE, OPC, PASS, REG, REPAIRED,
                     SKIPPED, STATUS_NAME, compare_ops, expand, final_checks, pin_transfer,
                     powered, program_of)
from hmb_model import fuse as fuse_model

WATCHDOG_US = 2000

VALID = 1 << 15

# a collar of the test build and an ID past the build's collars that shares
# its low four bits
OWN_COLLAR = 2
ABSENT_COLLAR = OWN_COLLAR + 16


# =============================================================================
# 1 RRF_CMD naming a collar beyond the build
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rrf_cmd_absent_collar(dut):
    """An RRF_CMD write and read with RRF_ADDR past the last collar leave the
    word of every collar of the build as it was."""
    env = await powered(dut)
    assert ABSENT_COLLAR >= env.nc
    words = fuse_model.empty_file(env.descs)
    desc = env.descs[OWN_COLLAR]

    fields = [0] * 8
    fields[0] = VALID | (desc.rows - 1)
    fields[4] = VALID | (desc.width - 1)
    words[OWN_COLLAR], refused = fuse_model.rrf_write(words[OWN_COLLAR], desc, fields, 0)
    assert not refused
    await env.rrf_write(OWN_COLLAR, fields)
    _, got, flags = await env.rrf_read(OWN_COLLAR)
    assert fuse_model.RepairWord.from_registers(got, flags) == words[OWN_COLLAR], \
        "collar %d word not written" % OWN_COLLAR

    # a read of the absent collar returns no collar's word
    failures = []
    _, got, flags = await env.rrf_read(ABSENT_COLLAR)
    if any(got) or flags:
        failures.append("RRF_CMD read of collar %#x returned [%s] flags %#x" % (
            ABSENT_COLLAR, " ".join("%04x" % f for f in got), flags))

    # a write of an empty word to the absent collar
    await env.write(REG["ERROR"], 0x1F)
    await env.rrf_write(ABSENT_COLLAR, [0] * 8)
    error = await env.read(REG["ERROR"])
    _, got, flags = await env.rrf_read(OWN_COLLAR)
    word = fuse_model.RepairWord.from_registers(got, flags)
    if word != words[OWN_COLLAR]:
        failures.append("RRF_CMD write to collar %#x changed collar %d: [%s], was [%s] "
                        "(ERROR %#x)" % (ABSENT_COLLAR, OWN_COLLAR,
                                         " ".join("%04x" % f for f in word.fields),
                                         " ".join("%04x" % f for f in words[OWN_COLLAR].fields),
                                         error))
    assert not failures, "\n".join(failures)
    await env.write(REG["ERROR"], ERR_CMD)
    await final_checks(env)
    hmb_env.export_coverage("rrf_cmd_absent_collar")


# =============================================================================
# 2 First memory behind a skipped one
# =============================================================================
# overhead limit of a first-batch memory, interface 6.5
OVERHEAD_LIMIT = 16
MARCH_C_OPS = 11

# Collars 3, 6 and 7 (weights 40, 30 and 60) are over a budget of 25, and
# collar 11 (weight 10, distance 6) then starts while every slot is free.
FIRST_COLLAR = 11
SKIP_BUDGET = 25


async def start_after_skips(dut, heavy, label):
    """TEST of memories over BUDGET and one behind them: the last starts
    while every slot is free, so it is the first batch and its March C
    overhead is at most 16 cycles."""
    env = await powered(dut)
    program = program_of("march_c")
    await env.load_program(program)
    for cid in heavy:
        assert env.descs[cid].weight > SKIP_BUDGET
    assert env.descs[FIRST_COLLAR].weight <= SKIP_BUDGET
    await env.write(REG["BUDGET"], SKIP_BUDGET)
    await env.enable(list(heavy) + [FIRST_COLLAR])
    await env.write(REG["ERROR"], 0x1F)
    env.clear_ops()
    env.monitor_on = True
    t0 = await env.command("TEST")
    await env.wait_idle()
    env.monitor_on = False

    failures = []
    desc = env.descs[FIRST_COLLAR]
    plan = expand(program, desc)
    seen = env.ops[FIRST_COLLAR]
    failures += compare_ops(FIRST_COLLAR, desc, plan, seen, env.dw)[:3]
    for cid in heavy:
        if env.ops[cid]:
            failures.append("collar %d over BUDGET ran" % cid)
    for cid, want in [(cid, SKIPPED) for cid in heavy] + [(FIRST_COLLAR, PASS)]:
        status = await env.mem_status(cid)
        if status != want:
            failures.append("collar %d is %s, expected %s" % (
                cid, STATUS_NAME[status] if status < 7 else status, STATUS_NAME[want]))
    if not (await env.read(REG["ERROR"])) & ERR_WEIGHT:
        failures.append("ERROR.WEIGHT not set")
    if seen:
        overhead = seen[-1].cycle - t0 + 1 - MARCH_C_OPS * desc.words
        print("SKIP_FIRST %s collar=%d distance=%d first=%d overhead=%d" % (
            label, FIRST_COLLAR, desc.distance, seen[0].cycle - t0, overhead))
        if overhead > OVERHEAD_LIMIT:
            failures.append("collar %d (distance %d) behind %d skipped memories: March C "
                            "overhead %d, limit %d" % (FIRST_COLLAR, desc.distance, len(heavy),
                                                      overhead, OVERHEAD_LIMIT))
    assert not failures, "\n".join(failures)
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage(label)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_start_after_skip(dut):
    """One memory over BUDGET ahead of the first start."""
    await start_after_skips(dut, [6], "first_start_after_skip")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_start_after_three_skips(dut):
    """Three memories over BUDGET ahead of the first start."""
    await start_after_skips(dut, [3, 6, 7], "first_start_after_three_skips")


# =============================================================================
# 3 ABORT against the last report
# =============================================================================
# the 16-word memory at distance 0, whose report comes about 200 cycles
# after the CMD write
ABORT_COLLAR = 0
ABORT_FIRST = 150
ABORT_LAST = 300

COUNTERS = (("CNT_PASS", PASS), ("CNT_FAIL", FAIL), ("CNT_REPAIR", REPAIRED),
            ("CNT_IRREP", IRREPARABLE))


async def timed_write(env, addr, data, after=None, gap=0):
    """APB write on the pins that completes gap cycles after cycle after;
    returns the completion cycle."""
    await FallingEdge(env.dut.clk)
    if after is not None:
        while env.cycle + 2 < after + gap:
            await FallingEdge(env.dut.clk)
    _, error, _, cycle = await pin_transfer(env, addr, write=True, data=data)
    assert not error, "write of %#x refused" % addr
    return cycle


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def abort_at_report(dut):
    """TEST of one memory with ABORT written at every cycle around its
    report: each result counter equals the number of memories in its
    status after the command."""
    env = await powered(dut)
    program = program_of("march_c")
    await env.load_program(program)
    await env.enable([ABORT_COLLAR])
    failures = []
    seen = set()
    for gap in range(ABORT_FIRST, ABORT_LAST):
        await ClockCycles(dut.clk, 4)
        t0 = await timed_write(env, REG["CMD"], OPC["TEST"])
        done = await timed_write(env, REG["CMD"], OPC["ABORT"], t0, gap)
        if done - t0 != gap:
            failures.append("ABORT %d cycles after CMD, wanted %d" % (done - t0, gap))
            continue
        await env.wait_idle(poll=4)
        statuses = await env.all_status()
        seen.add(statuses[ABORT_COLLAR])
        for name, code in COUNTERS:
            count = await env.read(REG[name])
            held = sum(1 for status in statuses if status == code)
            if count != held:
                failures.append("ABORT %d cycles after CMD: %s %d, %d memories %s "
                                "(collar %d %s)" % (
                                    gap, name, count, held, STATUS_NAME[code], ABORT_COLLAR,
                                    STATUS_NAME[statuses[ABORT_COLLAR]]))
    env.log.info("statuses after ABORT: %s", sorted(STATUS_NAME[s] for s in seen))
    assert not failures, "\n".join(failures[:8])
    # the sweep must reach both sides of the report
    assert len(seen) > 1, "every ABORT left collar %d %s" % (
        ABORT_COLLAR, STATUS_NAME[seen.pop()])
    await final_checks(env)
    hmb_env.export_coverage("abort_at_report")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "rrf_cmd_absent_collar",
    "first_start_after_skip",
    "first_start_after_three_skips",
    "abort_at_report",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_limits(results, testcase):
    hmb_env.check_top_case(results, testcase)
