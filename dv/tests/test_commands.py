# =============================================================================
# test_commands.py : refused and unknown opcodes at the top level
# =============================================================================


import cocotb
import pytest
from cocotb.triggers import ClockCycles

import hmb_env
from hmb_env import (ERR_CMD, ERR_TAG, OPC, PASS, REG, ST_BUSY, STATUS_NAME,
                     TESTING, Env, compare_ops, expand, program_of)

WATCHDOG_US = 2000

# every opcode that section 5.1 does not define
UNKNOWN = [0] + list(range(9, 16))

# the 1K-word memory, whose march outlasts every write below
LONG_COLLAR = 6


# =============================================================================
# Shared steps
# =============================================================================
async def powered(dut, seed=1):
    env = Env(dut)
    await env.start(seed=seed)
    await env.power_on()
    return env


async def final_checks(env):
    assert env.sram_errors() == 0, "SRAM model saw a port protocol error"
    assert not (await env.read(REG["ERROR"])) & ERR_TAG, "ERROR.TAG set"
    assert await env.read(REG["CNT_TAGERR"]) == 0, "CNT_TAGERR not zero"


async def refused(env, opcode, busy, label):
    """Write one opcode and check that it is refused; returns failures."""
    await env.write(REG["ERROR"], 0x1F)
    await env.command(opcode)
    hmb_env.cover_command(opcode, busy)
    await ClockCycles(env.dut.clk, 4)
    status = await env.status()
    error = await env.read(REG["ERROR"])
    failures = []
    if not error & ERR_CMD:
        failures.append("%s: opcode %d left ERROR.CMD clear (ERROR %#x)" % (label, opcode, error))
    if bool(status & ST_BUSY) != busy:
        failures.append("%s: opcode %d, STATUS %#x" % (label, opcode, status))
    return failures


# =============================================================================
# 1 Unknown and refused opcodes
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def unknown_opcodes(dut):
    """Unknown opcodes idle and busy, and every command while a march runs."""
    env = await powered(dut)
    failures = []

    # idle
    for opcode in UNKNOWN:
        failures += await refused(env, opcode, False, "idle")

    # busy, with the march checked afterwards
    program = program_of("march_c")
    desc = env.descs[LONG_COLLAR]
    await env.load_program(program)
    await env.enable([LONG_COLLAR])
    env.clear_ops()
    env.monitor_on = True
    await env.command("TEST")
    await ClockCycles(dut.clk, 100)
    status = await env.mem_status(LONG_COLLAR)
    hmb_env.cover_status(status, "TEST")
    if status != TESTING:
        failures.append("collar %d is %s during its march" % (
            LONG_COLLAR, STATUS_NAME[status] if status < 7 else status))
    busy_opcodes = UNKNOWN + [OPC[name] for name in ("TEST", "REPAIR", "DIAG", "LOAD",
                                                     "FUSE_SENSE", "FUSE_PROG", "RESUME")]
    for opcode in busy_opcodes:
        failures += await refused(env, opcode, True, "busy")
    if not (await env.status()) & ST_BUSY:
        failures.append("the march ended before the last refused command")
    hmb_env.cover_event("cmd_while_busy")
    await env.wait_idle()
    env.monitor_on = False

    errors = compare_ops(LONG_COLLAR, desc, expand(program, desc), env.ops[LONG_COLLAR], env.dw)
    failures += errors[:3]
    status = await env.mem_status(LONG_COLLAR)
    hmb_env.cover_status(status, "TEST")
    if status != PASS:
        failures.append("collar %d is %s after its march" % (
            LONG_COLLAR, STATUS_NAME[status] if status < 7 else status))
    if await env.read(REG["CNT_PASS"]) != 1:
        failures.append("CNT_PASS is not 1 after one passing memory")
    assert not failures, "\n".join(failures[:20])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage("unknown_opcodes")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "unknown_opcodes",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_commands(results, testcase):
    hmb_env.check_top_case(results, testcase)
