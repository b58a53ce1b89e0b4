# =============================================================================
# test_commands.py : refused and unknown opcodes at the top level
# =============================================================================


import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

import fuse_env
import hmb_env
from hmb_env import (ERR_CMD, OPC, PASS, REG, ST_BUSY, ST_LOAD_ERROR, ST_REPAIR_DONE,
                     ST_RRF_READY, STATUS_NAME, TESTING, compare_ops, expand,
                     final_checks, powered, program_of)
from hmb_model import fuse as fuse_model

WATCHDOG_US = 2000

# every opcode that section 5.1 does not define
UNKNOWN = [0] + list(range(9, 16))

# the 1K-word memory, whose march outlasts every write below
LONG_COLLAR = 6


# =============================================================================
# Shared steps
# =============================================================================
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
# 2 RRF_CMD writes beyond the memory
# =============================================================================
VALID = 1 << 15
FUSED = 1 << 14
FAR = 0x3FFF

# non-power-of-two rows, widths on both sides of the row count, and 144 IOs
LIMIT_COLLARS = [1, 2, 3, 4, 5, 8, 13]


def spare_fields(items):
    fields = [0] * 8
    for slot, value in items:
        fields[slot] = value
    return fields


def rrf_limit_cases(descs, collars):
    """(label, collar, fields, flags) of RRF_CMD writes around the row and IO
    limits, each followed in the list by one the model accepts or refuses."""
    cases = []
    for cid in collars:
        desc = descs[cid]
        rows, width = desc.rows, desc.width
        row = max(desc.spare_rows, 1) - 1
        col = 4 + max(desc.spare_cols, 1) - 1
        between = (min(rows, width) + max(rows, width)) // 2
        items = [
            ("below both", [(row, VALID | rows - 1), (col, VALID | width - 1)], 0x81),
            ("row at rows", [(0, VALID | rows)], 0xFF),
            ("row far", [(row, VALID | FAR)], 0x0F),
            ("column at width", [(col, VALID | width)], 0xF0),
            ("column far", [(4, VALID | FUSED | FAR)], 0x3C),
            ("invalid beyond", [(slot, FUSED | FAR) for slot in range(8)], 0x5A),
            ("invalid at limits", [(1, rows), (2, VALID | 0), (5, width), (6, VALID | 1)], 0x42),
            ("one column beyond", [(slot, VALID | rows - 1) for slot in range(4)]
             + [(slot, VALID | width - 1) for slot in range(4, 7)] + [(7, VALID | width)], 0x7E),
            ("one row beyond", [(slot, VALID | FUSED | slot) for slot in range(3)]
             + [(3, VALID | rows + 1)] + [(4, VALID | 0)], 0x01),
            ("row spare 3 below", [(3, VALID | rows - 1)], 0x08),
            ("row spare 3 at rows", [(3, VALID | rows)], 0x80),
            ("between as row", [(2, VALID | between)], 0x04),
            ("between as column", [(6, VALID | between)], 0x40),
            ("cleared", [], 0),
        ]
        cases += [("collar %d %s" % (cid, label), cid, spare_fields(fields), flags)
                  for label, fields, flags in items]
    return cases


class RrfLimits:
    """Steps the cases over one access port and checks each write against
    the model: ERROR, the word read back and its fresh flags."""

    def __init__(self, descs):
        self.descs = descs
        self.words = fuse_model.empty_file(descs)
        self.refusals = 0
        self.accepts = 0

    def expect(self, cid, fields, flags):
        word, refused = fuse_model.rrf_write(self.words[cid], self.descs[cid], fields, flags)
        self.words[cid] = word
        if refused:
            self.refusals += 1
        else:
            self.accepts += 1
        return word, refused

    @staticmethod
    def errors(label, refused, error, word, fields, flags):
        errors = []
        if error != (ERR_CMD if refused else 0):
            errors.append("%s: ERROR %#x, model %s" % (
                label, error, "refused (CMD)" if refused else "accepted (0)"))
        got = fuse_model.RepairWord.from_registers(fields, flags)
        if got != word:
            errors.append("%s: word [%s] flags %#x, model [%s] flags %#x" % (
                label, " ".join("%04x" % f for f in fields), flags,
                " ".join("%04x" % f for f in word.fields), word.flags))
        return errors


async def apb_rrf_write(env, cid, fields, flags):
    """RRF_CMD write with the CMD transfer on the pins; returns its PSLVERR."""
    for i in range(4):
        await env.write(REG["RRF_DATA"] + 4 * i, fields[2 * i] | fields[2 * i + 1] << 16)
    await env.write(REG["RRF_FLAGS"], flags)
    await env.write(REG["RRF_ADDR"], cid)
    await RisingEdge(env.dut.clk)
    _, error, _, _ = await hmb_env.pin_transfer(env, REG["RRF_CMD"], True, 2)
    for _ in range(200):
        if (await env.status()) & ST_RRF_READY:
            return error
    raise AssertionError("RRF_READY stays low after RRF_CMD write")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rrf_cmd_beyond_memory(dut):
    """RRF_CMD writes with valid spares at, below and far beyond the rows and
    width, and invalid fields beyond them, over APB."""
    env = await powered(dut)
    limits = RrfLimits(env.descs)
    failures = []
    for label, cid, fields, flags in rrf_limit_cases(env.descs, LIMIT_COLLARS):
        word, refused = limits.expect(cid, fields, flags)
        await env.write(REG["ERROR"], 0x1F)
        if await apb_rrf_write(env, cid, fields, flags):
            failures.append("%s: RRF_CMD write got PSLVERR" % label)
        error = await env.read(REG["ERROR"])
        _, got_fields, got_flags = await env.rrf_read(cid)
        failures += RrfLimits.errors(label, refused, error, word, got_fields, got_flags)
    env.log.info("RRF_CMD writes: %d accepted, %d refused", limits.accepts, limits.refusals)
    assert limits.accepts and limits.refusals

    # the accepted words reach the collars
    await env.write(REG["ERROR"], 0x1F)
    for cid in LIMIT_COLLARS:
        fields = spare_fields([(0, VALID | env.descs[cid].rows - 1),
                               (4, VALID | env.descs[cid].width - 1)])
        word, refused = limits.expect(cid, fields, 0)
        assert not refused
        await env.rrf_write(cid, fields)
    await env.run("LOAD", [])
    status = await env.status()
    if status & ST_LOAD_ERROR or not status & ST_REPAIR_DONE or await env.read(REG["ERROR"]):
        failures.append("LOAD after the writes: STATUS %#x ERROR %#x" % (
            status, await env.read(REG["ERROR"])))
    for cid in LIMIT_COLLARS:
        repair = fuse_env.expected_repair(env.descs[cid], limits.words[cid])
        failures += await fuse_env.check_port_remap(env, cid, repair)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("rrf_cmd_beyond_memory")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "unknown_opcodes",
    "rrf_cmd_beyond_memory",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_commands(results, testcase):
    hmb_env.check_top_case(results, testcase)
