# =============================================================================
# test_microcode.py : microcode store edges at the top level
# =============================================================================


import cocotb
import pytest
from cocotb.triggers import ClockCycles

import hmb_env
from hmb_env import (ERR_CMD, FAIL, NOT_TESTED, PASS, REG, ST_BUSY,
                     STATUS_NAME, compare_ops, expand, expected_result, fault,
                     final_checks, parse, powered)

WATCHDOG_US = 2000

# read latency 1 to 3, column-mux 1 to 8, one with row twist
COLLARS = [0, 1, 8, 14]


# =============================================================================
# Shared steps
# =============================================================================
def model_status(desc, program, faults=()):
    fails, _, _ = expected_result(desc, program, list(faults))
    return FAIL if fails else PASS


def looped(notation, element, loop_to, loop_count):
    program = parse(notation)
    program[element].loop_en = True
    program[element].loop_to = loop_to
    program[element].loop_count = loop_count
    return program


def without_last(program):
    for element in program:
        element.last = False
    return program


async def run_and_compare(env, label, program, collars, faults=None):
    """TEST on the collars, with every OP and status against the model."""
    faults = faults or {}
    failures = []
    for cid, items in faults.items():
        await env.load_faults(cid, items)
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", collars, program)
    env.monitor_on = False
    for cid in collars:
        desc = env.descs[cid]
        errors = compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw)
        failures += ["%s: %s" % (label, error) for error in errors[:3]]
        status = await env.mem_status(cid)
        want = model_status(desc, program, faults.get(cid, ()))
        hmb_env.cover_status(status, "TEST")
        if status != want:
            failures.append("%s: collar %d status %s, model %s" % (
                label, cid, STATUS_NAME[status] if status < 7 else status, STATUS_NAME[want]))
    if faults:
        await env.clear_faults()
    return failures


# =============================================================================
# 1 First element
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_element_kinds(dut):
    """Programs that open with a pause, a looping element or a skipped pause."""
    env = await powered(dut)
    cases = [
        ("pause first", parse("{pause(6); up(w0); up(r0,w1); down(r1)}")),
        ("zero pause first", parse("{pause(0); up(w1); down(r1,w0); up(r0)}")),
        ("looping zero pause first",
         looped("{pause(0); up(w1); down(r1,w0); up(r0)}", 0, 0, 3)),
        ("first element loops on itself", looped("{up(w0,r0); down(r0,w1); up(r1)}", 0, 0, 2)),
        ("single looping element", looped("{up(w1,r1,w0,r0)}", 0, 0, 1)),
        ("looping zero pause second, taken",
         looped("{up(w0); pause(0); down(r0,w1); up(r1)}", 1, 0, 2)),
        ("looping zero pause second, no pass",
         looped("{up(w0); pause(0); down(r0,w1); up(r1)}", 1, 0, 0)),
        ("looping zero pause last",
         looped("{up(w0); down(r0,w1); pause(0)}", 2, 1, 1)),
        ("zero pause last", parse("{up(w1); up(r1,w0); pause(0)}")),
        ("one element", parse("{down(w1,r1)}")),
        ("pause only", parse("{pause(5)}")),
        ("zero pause only", parse("{pause(0)}")),
    ]
    failures = []
    for label, program in cases:
        failures += await run_and_compare(env, label, program, COLLARS)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("first_element_kinds")


# =============================================================================
# 2 Full store
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def full_store(dut):
    """Sixteen elements with no last bit run to element 15, with a fault."""
    env = await powered(dut)
    terms = []
    for index in range(16):
        data = (index // 2) & 1
        terms.append("%s(w%d)" % ("up" if index % 3 else "down", data) if index % 2 == 0
                     else "%s(r%d)" % ("down" if index % 4 == 1 else "up", data))
    program = without_last(parse("{%s}" % "; ".join(terms)))
    program[9].loop_en, program[9].loop_to, program[9].loop_count = True, 6, 1
    faults = {8: [fault("SA1", 3, 2)]}
    failures = await run_and_compare(env, "full store", program, COLLARS, faults)

    # a last bit on element 15 ends the same way
    program[15].last = True
    failures += await run_and_compare(env, "last on element 15", program, COLLARS)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("full_store")


# =============================================================================
# 3 Refused programs
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def chained_zero_loops(dut):
    """Looping zero pauses that reach each other are refused; the store stays."""
    env = await powered(dut)
    failures = []
    refused = [
        ("after", looped("{up(w0); pause(0); pause(0); up(r0)}", 1, 0, 1), 2),
        ("skipped pause between", looped("{up(w0); pause(0); pause(0); pause(0); up(r0)}",
                                         1, 1, 1), 3),
        ("loop target", looped("{up(w0); pause(0); up(r0); pause(0)}", 3, 1, 1), 1),
        ("first two", looped("{pause(0); pause(0); up(w0)}", 0, 0, 1), 1),
    ]
    for label, program, other in refused:
        program[other].loop_en = True
        program[other].loop_to = other
        program[other].loop_count = 1
        await env.write(REG["ERROR"], 0x1F)
        await env.load_program(program)
        await env.enable([COLLARS[0]])
        for opcode in ("TEST", "REPAIR"):
            await env.command(opcode)
            hmb_env.cover_command(hmb_env.OPC[opcode], False)
            await ClockCycles(dut.clk, 8)
            status = await env.status()
            error = await env.read(REG["ERROR"])
            if status & ST_BUSY or not error & ERR_CMD:
                failures.append("%s, %s: STATUS %#x ERROR %#x" % (label, opcode, status, error))
            if await env.mem_status(COLLARS[0]) != NOT_TESTED:
                failures.append("%s, %s: a memory status changed" % (label, opcode))
            await env.write(REG["ERROR"], 0x1F)
    hmb_env.cover_event("refused_option")

    # the same store with the second pause no longer looping runs
    program = looped("{up(w0); pause(0); pause(0); up(r0)}", 1, 0, 1)
    failures += await run_and_compare(env, "unchained", program, COLLARS)
    assert not (await env.read(REG["ERROR"])) & ERR_CMD, "valid program refused"
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("chained_zero_loops")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "first_element_kinds",
    "full_store",
    "chained_zero_loops",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_microcode(results, testcase):
    hmb_env.check_top_case(results, testcase)
