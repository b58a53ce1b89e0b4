# =============================================================================
# test_spec_probes.py : directed probes of register and command rules
# =============================================================================

import pathlib
import sys
from types import SimpleNamespace

import cocotb
import pytest
from cocotb.triggers import ClockCycles

import diag_env
import fuse_env
import hmb_env
import known_issues
import scoreboard
import test_fuse
from diag_env import FLOG
from hmb_env import (ERR_CMD, ERR_LOAD, ERR_WEIGHT, FAIL, ID_VALUE, IRREPARABLE, NOT_TESTED,
                     OPC, PASS, REG, REPAIRED, SKIPPED, ST_BUSY, ST_LOAD_ERROR, ST_REPAIR_DONE,
                     ST_RRF_READY, STATUS_NAME, TESTING, FaultyMemory, compare_ops, expand,
                     expected_result, fault, final_checks, powered, program_of)
from hmb_model import fuse as fuse_model
from hmb_model import parse
from hmb_model.fuse import RepairWord, empty_file
from hmb_model.rounds import aborted_file
from test_status_timing import Pins, busy_fall, settled, write_done_at, write_now

WATCHDOG_US = 1000
BUILD = hmb_env.BUILDS["test"]
CTRL_ABORT_STOP = 1
CTRL_IRQ_EN = 2
IRQ_DONE = 1
VALID = 1 << 15

# longest idle command, power-on excluded
IDLE_LIMIT = 2000

# =============================================================================
# Register map
# =============================================================================
# (name, byte address, access) of every mapped word, interface 4.2
REGISTERS = [
    ("ID", 0x000, "RO"), ("CONFIG", 0x004, "RO"), ("CMD", 0x008, "WO"),
    ("CTRL", 0x00C, "RW"), ("STATUS", 0x010, "RO"), ("ERROR", 0x014, "W1C"),
    ("IRQ", 0x018, "W1C"), ("BUDGET", 0x01C, "RW"), ("CNT_PASS", 0x020, "RO"),
    ("CNT_FAIL", 0x024, "RO"), ("CNT_REPAIR", 0x028, "RO"), ("CNT_IRREP", 0x02C, "RO"),
    ("CNT_TAGERR", 0x030, "RO"), ("RUN_CYCLES", 0x034, "RO"),
]
REGISTERS += [("ENABLE%d" % i, 0x040 + 4 * i, "RW") for i in range(8)]
REGISTERS += [("MEM_STATUS%d" % i, 0x080 + 4 * i, "RO") for i in range(32)]
for _element in range(16):
    REGISTERS += [("UC_OPS%d" % _element, 0x100 + 8 * _element, "RW"),
                  ("UC_CTRL%d" % _element, 0x104 + 8 * _element, "RW")]
REGISTERS += [("RRF_ADDR", 0x180, "RW"), ("RRF_CMD", 0x184, "WO")]
REGISTERS += [("RRF_DATA%d" % i, 0x190 + 4 * i, "RW") for i in range(4)]
REGISTERS += [("RRF_FLAGS", 0x1A0, "RW"), ("FLOG_CTRL", 0x1B0, "RW"),
              ("FLOG_STATUS", 0x1B4, "RO"), ("FLOG_PTR", 0x1B8, "RW")]
REGISTERS += [("FLOG_DATA%d" % w, 0x1C0 + 4 * w, "RO") for w in range(7)]
REGISTERS += [("FUSE_STATUS", 0x1E0, "RO")]
ADDRESS = {name: addr for name, addr, _ in REGISTERS}

# Write-only words are left out of a register state, and so is FLOG_DATA[6],
# because its read moves FLOG_PTR.
UNREAD = {"CMD", "RRF_CMD", "FLOG_DATA6"}

# bits kept by a write of all ones, for the test build's 16 collars
FIELDS = dict(CTRL=0x3, BUDGET=0xFFF, ENABLE0=0xFFFF, RRF_ADDR=0xFF, RRF_FLAGS=0xFF,
              FLOG_CTRL=0xFF, FLOG_PTR=0x7F)
FIELDS.update({"ENABLE%d" % i: 0 for i in range(1, 8)})
FIELDS.update({"RRF_DATA%d" % i: 0xFFFFFFFF for i in range(4)})
FIELDS.update({"UC_OPS%d" % e: 0xFFFFFFFF for e in range(16)})
FIELDS.update({"UC_CTRL%d" % e: 0x00FF07FF for e in range(16)})

# RW values set before a sweep, each different from its reset value and
# from what a write of all ones leaves
PATTERNS = dict(CTRL=CTRL_ABORT_STOP, BUDGET=0x5A5, ENABLE0=0x1009, RRF_ADDR=0x3C,
                RRF_DATA0=0x13572468, RRF_DATA1=0x8642ACE0, RRF_DATA2=0x0F1E2D3C,
                RRF_DATA3=0x4B5A6978, RRF_FLAGS=0x96, FLOG_CTRL=0x21, FLOG_PTR=0x15)

# values after a clk reset and the power-on load with a blank fuse array
RESET_VALUES = {name: 0 for name, _, _ in REGISTERS if name not in UNREAD | {"CONFIG"}}
RESET_VALUES.update(ID=ID_VALUE, BUDGET=0xFFF, STATUS=ST_REPAIR_DONE | ST_RRF_READY)

# =============================================================================
# Stimulus
# =============================================================================
# one stuck cell of the short collar that fails March C, a clean collar,
# and a collar heavier than RESULT_BUDGET
FAIL_COLLAR = 0
PASS_COLLAR = 12
HEAVY_COLLAR = 3
RESULT_BUDGET = 39
STUCK_CELL = (3, 1)

# the 1K-word memory, whose march outlasts every access made beside it
LONG_COLLAR = 6

# two collars heavier than SKIP_BUDGET
SKIP_COLLARS = [3, 6]
SKIP_BUDGET = 20

# five single cells on five rows and five IOs, with two and two spares
IRREPARABLE_COLLAR = 2
IRREPARABLE_CELLS = [(1, 1), (4, 6), (7, 11), (10, 17), (13, 25)]

# Row spare 1 and column spare 0 are valid before the command, which leaves
# row spares 2 and 3 and column spares 1 to 3. One row of five failing IOs
# (more than the three spare IOs left) and one IO failing on three rows
# (more than the two spare rows left) take the spares right above the valid
# ones, row spare 2 and column spare 1, and row spare 0 stays free.
HOLE_COLLAR = 0
HOLE_START = {1: 15, 4: 7}
HOLE_CELLS = [(3, io) for io in range(5)] + [(row, 2) for row in (5, 6, 8)]
HOLE_NEW = {2: 3, 5: 2}

# Collar 2 has two spare rows and two spare IOs. Its word also holds valid
# spares in slots beyond them (row spares 2 and 3, column spares 2 and 3),
# which are no spares of the memory. Two rows of three IOs and two IOs of
# three rows need every spare of the memory.
BEYOND_COLLAR = 2
BEYOND_START = {2: 18, 3: 19, 6: 30, 7: 31}
BEYOND_CELLS = ([(4, io) for io in (1, 2, 3)] + [(9, io) for io in (5, 6, 7)] +
                [(row, 10) for row in (1, 12, 15)] + [(row, 20) for row in (2, 13, 16)])

# one row and one column spare of collar 2 beside the fields beyond them
FUSE_START = {**BEYOND_START, 0: 5, 4: 3}

# a word with every spare of collar 0 valid, on rows and IOs without fault
FULL_START = {0: 12, 1: 13, 2: 14, 3: 15, 4: 4, 5: 5, 6: 6, 7: 7}
FULL_CELLS = [(3, io) for io in range(4)]

# cycles from the RRF_CMD write to the CMD write, both completing on the pins
RRF_GAPS = (10, 7, 5, 4, 3)

# start overhead limit of a first-batch memory, interface 6.5
OVERHEAD_LIMIT = 16

# Collar 2 holds row spare 0 on row 5 and column spare 0 on IO 26, both
# fresh (RRF_DATA 0x00008005, 0, 0x0000801A, 0 and RRF_FLAGS 0x11). Its
# stuck-at-0 cell on row 12, IO 3 first fails in element 2 of March C, so an
# ABORT completing in t0 + 200 cuts the march before any failing read.
KEEP_COLLAR = 2
KEEP_FIELDS = [0x8005, 0, 0, 0, 0x801A, 0, 0, 0]
KEEP_FLAGS = 0x11
KEEP_CELL = (12, 3)
KEEP_ABORT = 200

# Collar 6, the 1K-word memory, runs beside collar 2 with no fault and is
# still testing when collar 2 reports. It holds a fused row spare and two
# fresh spares. Collar 12 is not enabled and holds a fresh row spare.
RUNNING_COLLAR = LONG_COLLAR
RUNNING_FIELDS = [0xC009, 0x8021, 0, 0, 0, 0, 0x8011, 0]
RUNNING_FLAGS = 0x42
IDLE_COLLAR = 12
IDLE_FIELDS = [0x8003, 0, 0, 0, 0, 0, 0, 0]
IDLE_FLAGS = 0x01

# The same word with a stuck-at-1 cell at address 0 (row 0, IO 3) instead.
# March C first fails it in OP 160 of 880, early in element 1, and its fail
# is back at the slot within the 32-cycle round trip of interface 6.4. An
# ABORT completing in t0 + 400 comes long after that and cuts the march.
EARLY_CELL = (0, 3)
EARLY_ABORT = 400
ROUND_TRIP = 32

# cycles polled for collar 2's report, and the most ABORT cycles swept
REPORT_WAIT = 4000
SWEEP_MOST = 160

# Collar 0 holds row spare 3, fused on row 4 (RRF_DATA[1] 0xC0040000), and
# spare row 3 has IO 0 stuck. The cell takes column spare 0 on IO 0.
ABOVE_COLLAR = 0
ABOVE_FIELDS = [0, 0, 0, 0xC004, 0, 0, 0, 0]
ABOVE_SPARE_WORD = 3
ABOVE_REPAIRED = [0, 0, 0, 0xC004, 0x8000, 0, 0, 0]


def chained_program():
    """A program whose looping zero pause at element 1 is followed by another
    looping zero pause, which interface 7.2 refuses."""
    program = parse("{up(w0); pause(0); pause(0); up(r0)}")
    for element, target in ((1, 0), (2, 2)):
        program[element].loop_en = True
        program[element].loop_to = target
        program[element].loop_count = 1
    return program


def cell_faults(desc, cells, kind="SA0"):
    return [fault(kind, desc.address(row, 0), io) for row, io in cells]


def start_fields(start):
    fields = [0] * 8
    for slot, addr in start.items():
        fields[slot] = VALID | addr
    return fields


def start_word(start):
    return RepairWord.from_registers(start_fields(start))


def result_faults(env):
    desc = env.descs[FAIL_COLLAR]
    return [fault("SA1", desc.address(STUCK_CELL[0], 0), STUCK_CELL[1])]


def status_text(value):
    return STATUS_NAME[value] if value < len(STATUS_NAME) else str(value)


# =============================================================================
# Shared steps
# =============================================================================
async def transfer(env, addr, write=False, data=0):
    """One APB transfer on the pins; returns (prdata, pslverr)."""
    return await diag_env.raw_access(env, addr, write, data)


async def register_state(env):
    """Every readable register, the collar images and repair_done."""
    state = {}
    for name, addr, _ in REGISTERS:
        if name in UNREAD:
            continue
        value, error = await transfer(env, addr)
        state[name] = "PSLVERR" if error else value
    state["images"] = tuple(env.collar_images())
    state["repair_done"] = int(env.dut.repair_done.value)
    return state


def show(value):
    return "%#x" % value if isinstance(value, int) else str(value)


def changes(before, after):
    return ["%s %s -> %s" % (name, show(before[name]), show(after.get(name)))
            for name in before if before[name] != after.get(name)]


def busy_cycles(pins, first, last):
    return [cycle for cycle in range(first, last + 1) if cycle in pins.at and pins.busy(cycle)]


async def leave_results(env):
    """TEST of a failing, a passing and a skipped collar, which leaves
    statuses, counters, RUN_CYCLES, IRQ.DONE and ERROR.WEIGHT set."""
    program = program_of("march_c")
    await env.clear_faults()
    await env.load_faults(FAIL_COLLAR, result_faults(env))
    await env.write(REG["BUDGET"], RESULT_BUDGET)
    await env.run("TEST", [FAIL_COLLAR, PASS_COLLAR, HEAVY_COLLAR], program)
    await env.write(REG["BUDGET"], 0xFFF)


async def set_patterns(env):
    for name, value in PATTERNS.items():
        await env.write(ADDRESS[name], value)


async def accepted(env, pins, opcode, limit=400000):
    """CMD written on the pins and run to its end; returns (t0, e), with e
    the first cycle after t0 with busy low."""
    t0, error = await write_now(env, REG["CMD"], OPC[opcode])
    assert not error, "%s write got PSLVERR" % opcode
    end = await busy_fall(env, pins, t0, limit)
    await settled(env, end + 4)
    return t0, end


# =============================================================================
# 1 Address decode
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def unmapped_and_read_only(dut):
    """Every unmapped word of the 4 KB space refuses reads and writes with
    PSLVERR, every read-only register refuses a write, and neither changes
    a register, starts a command or raises busy (interface 4.1). Address
    bits [1:0] are ignored (section 2), and a write of all ones leaves only
    the bits of each RW register's fields (4.1, 4.2)."""
    env = await powered(dut)
    pins = Pins(env)
    failures = []
    await env.rrf_write(5, [VALID | 7] + [0] * 7)
    await env.run("LOAD", [])
    await leave_results(env)
    await set_patterns(env)
    before = await register_state(env)
    first = env.cycle

    # read-only registers
    for name, addr, access in REGISTERS:
        if access != "RO":
            continue
        _, error = await transfer(env, addr, True, 0xFFFFFFFF)
        if not error:
            failures.append("write to read-only %s (%#05x) without PSLVERR" % (name, addr))
    after = await register_state(env)
    failures += ["writes to read-only registers changed %s" % line
                 for line in changes(before, after)]

    # unmapped words, with the state compared after every write below
    # 0x200 and after every 64 words above it
    mapped = {addr for _, addr, _ in REGISTERS}
    unmapped = [addr for addr in range(0, 0x1000, 4) if addr not in mapped]
    count = 0
    for addr in unmapped:
        _, write_error = await transfer(env, addr, True, 0xFFFFFFFF)
        _, read_error = await transfer(env, addr)
        if not write_error or not read_error:
            failures.append("unmapped %#05x: PSLVERR %d on the write, %d on the read" % (
                addr, write_error, read_error))
        count += 1
        if addr < 0x200 or count % 64 == 0 or addr == unmapped[-1]:
            after = await register_state(env)
            failures += ["write of all ones to %#05x (or the 64 words up to it) changed %s" % (
                addr, line) for line in changes(before, after)]
            before = after
    high = busy_cycles(pins, first, env.cycle - 1)
    if high:
        failures.append("busy high in %d cycles of the sweep, first %d" % (len(high), high[0]))
    env.log.info("%d unmapped words swept", len(unmapped))

    # address bits [1:0]
    for name, value in before.items():
        if name in ("images", "repair_done") or name.startswith("FLOG_DATA"):
            continue
        for low in (1, 2, 3):
            got, error = await transfer(env, ADDRESS[name] | low)
            if error or got != value:
                failures.append("read of %s at %#05x: %#x, PSLVERR %d, expected %#x" % (
                    name, ADDRESS[name] | low, got, error, value))
    for name, low, value in (("BUDGET", 3, 0x2C3), ("UC_OPS15", 2, 0x0701FE33),
                             ("RRF_ADDR", 1, 0x0B)):
        _, error = await transfer(env, ADDRESS[name] | low, True, value)
        got = await env.read(ADDRESS[name])
        if error or got != value:
            failures.append("write of %#x to %s at %#05x: PSLVERR %d, reads %#x" % (
                value, name, ADDRESS[name] | low, error, got))
        await env.write(ADDRESS[name], before[name])
    _, error = await transfer(env, 0x03B)
    if not error:
        failures.append("read of unmapped 0x03b without PSLVERR")

    # field bits of every RW register
    for name, mask in FIELDS.items():
        await env.write(ADDRESS[name], 0xFFFFFFFF)
        got = await env.read(ADDRESS[name])
        if got != mask:
            failures.append("%s reads %#x after a write of all ones, fields %#x" % (
                name, got, mask))
        await env.write(ADDRESS[name], before[name])

    assert not failures, "\n".join(failures[:30])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage("unmapped_and_read_only")


# =============================================================================
# 2 clk reset alone
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def clk_reset_restores_registers(dut):
    """A DIAG with fails, a TEST with a skipped memory, a loaded spare and
    every RW register and the microcode store written, then rst_n alone.
    After the power-on load every register reads its reset value of
    interface 4.2, the collars hold no image and irq is low (sections 3,
    11.1 and 11.5)."""
    env = await powered(dut)
    failures = []
    program = program_of("march_c")
    await env.rrf_write(5, [VALID | 7] + [0] * 7)
    await env.run("LOAD", [])
    await env.clear_faults()
    await env.load_faults(FAIL_COLLAR, result_faults(env))
    await env.write(FLOG["CTRL"], 0)
    await env.run("DIAG", [FAIL_COLLAR], program)
    await leave_results(env)
    await set_patterns(env)
    for element in range(16):
        await env.write(REG["UC_OPS"] + 8 * element, 0x00030000 | (0x11 * element))
        await env.write(REG["UC_CTRL"] + 8 * element, 0x0001_0010 | (element << 7))
    await env.write(REG["CTRL"], CTRL_ABORT_STOP | CTRL_IRQ_EN)
    before = await register_state(env)
    dirty = sorted(name for name, value in before.items()
                   if name in RESET_VALUES and value != RESET_VALUES[name])
    env.log.info("registers away from their reset value before rst_n: %s", " ".join(dirty))
    for name in ("MEM_STATUS0", "CNT_FAIL", "RUN_CYCLES", "IRQ", "ERROR", "UC_CTRL15",
                 "RRF_DATA3", "FLOG_PTR"):
        assert name in dirty, "the stimulus left %s at its reset value" % name
    assert any(before["images"]), "no collar holds an image before rst_n"

    await env.reset(8)
    await env.power_on()
    after = await register_state(env)
    for name, want in RESET_VALUES.items():
        if after[name] != want:
            failures.append("%s reads %s after rst_n, reset value %#x" % (
                name, show(after[name]), want))
    if after["CONFIG"] != before["CONFIG"]:
        failures.append("CONFIG %s after rst_n, %#x before" % (show(after["CONFIG"]),
                                                               before["CONFIG"]))
    held = [cid for cid, image in enumerate(after["images"]) if image]
    if held or not after["repair_done"]:
        failures.append("collars %s hold an image, repair_done %d" % (held,
                                                                      after["repair_done"]))
    if int(dut.irq.value):
        failures.append("irq high after rst_n")
    assert not failures, "\n".join(failures[:30])
    await final_checks(env)
    hmb_env.export_coverage("clk_reset_restores_registers")


# =============================================================================
# 3 Commands refused by the microcode rule
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def refused_program_changes_nothing(dut):
    """After a DIAG that logs fails, TEST, REPAIR and DIAG written while the
    stored program breaks the looping-pause rule are refused with ERROR.CMD
    and change nothing (interface 7.2): busy stays low, no IRQ.DONE, no OP,
    and the statuses, counters, RUN_CYCLES, fail log, file words and
    collar images keep their values. A valid program written afterwards
    runs."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    failures = []
    program = program_of("march_c")
    collars = [FAIL_COLLAR, PASS_COLLAR]
    await env.clear_faults()
    await env.load_faults(FAIL_COLLAR, result_faults(env))
    await env.write(FLOG["CTRL"], 0)
    await env.run("DIAG", collars, program)
    await env.write(REG["IRQ"], IRQ_DONE)
    await env.write(REG["ERROR"], 0x1F)

    async def snapshot():
        state = await register_state(env)
        errors = []
        log = await diag_env.read_log(env, errors, "log")
        assert not errors, "\n".join(errors)
        state["log"] = (tuple(log.entries), log.dropped)
        for cid in collars:
            _, fields, flags = await env.rrf_read(cid)
            state["word%d" % cid] = (tuple(fields), flags)
        return state

    words = hmb_env.encode_words(chained_program())
    await env.load_program(chained_program())

    # The first snapshot leaves RRF_ADDR and FLOG_PTR where every later one
    # leaves them.
    await snapshot()
    reference = await snapshot()
    if not reference["log"][0]:
        failures.append("the DIAG left an empty log, so the log is not probed")
    for opcode in ("TEST", "REPAIR", "DIAG"):
        env.clear_ops()
        env.monitor_on = True
        t0, error = await write_now(env, REG["CMD"], OPC[opcode])
        await ClockCycles(dut.clk, 40)
        env.monitor_on = False
        await settled(env, t0 + 40)
        high = busy_cycles(pins, t0 - 1, t0 + 40)
        rises = [cycle for cycle in range(t0, t0 + 41) if pins.irq(cycle)]
        value = await env.read(REG["ERROR"])
        irq = await env.read(REG["IRQ"])
        ops = sum(len(seen) for seen in env.ops)
        if error or value != ERR_CMD or irq or high or rises or ops:
            failures.append("%s: PSLVERR %d, ERROR %#x, IRQ %#x, busy high in %s, irq high "
                            "in %s, %d OPs" % (opcode, error, value, irq, high[:4], rises[:4],
                                               ops))
        await env.write(REG["ERROR"], 0x1F)
        state = await snapshot()
        failures += ["%s refused changed %s" % (opcode, line)
                     for line in changes(reference, state)]
        reference = state
    for element, (ops, ctrl) in enumerate(words):
        got = (await env.read(REG["UC_OPS"] + 8 * element),
               await env.read(REG["UC_CTRL"] + 8 * element))
        if got != (ops, ctrl):
            failures.append("element %d reads %#x %#x, written %#x %#x" % (
                element, got[0], got[1], ops, ctrl))

    # a valid program runs
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", collars, program)
    env.monitor_on = False
    for cid in collars:
        desc = env.descs[cid]
        faults = result_faults(env) if cid == FAIL_COLLAR else []
        fails, _, _ = expected_result(desc, program, faults)
        want = FAIL if fails else PASS
        got = await env.mem_status(cid)
        if got != want:
            failures.append("TEST after the refusals: collar %d %s, model %s" % (
                cid, status_text(got), STATUS_NAME[want]))
        failures += compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw)[:3]
    assert not failures, "\n".join(failures[:30])
    await final_checks(env)
    hmb_env.export_coverage("refused_program_changes_nothing")


# =============================================================================
# 4 Runs that start no memory
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def nothing_to_start(dut):
    """TEST and REPAIR with no memory enabled, and with every enabled memory
    heavier than BUDGET, each after a TEST that left a FAIL and a PASS. The
    command ends with IRQ.DONE in the cycle after busy falls and RUN_CYCLES
    equal to its BUSY time, every status is NOT_TESTED or SKIPPED, the four
    counters are zero, ERROR.WEIGHT is set exactly for skipped memories, and
    no OP reaches a port and no chain load runs (interface 5.1 to 5.3)."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    failures = []
    program = program_of("march_c")
    await env.clear_faults()
    await env.load_faults(FAIL_COLLAR, result_faults(env))
    cases = [("TEST", [], 0xFFF), ("REPAIR", [], 0xFFF),
             ("TEST", SKIP_COLLARS, SKIP_BUDGET), ("REPAIR", SKIP_COLLARS, SKIP_BUDGET)]
    for opcode, collars, budget in cases:
        label = "%s of %s under BUDGET %d" % (opcode, collars or "no memory", budget)
        await env.write(REG["BUDGET"], 0xFFF)
        await env.run("TEST", [FAIL_COLLAR, PASS_COLLAR], program)
        states = await env.all_status()
        if states[FAIL_COLLAR] != FAIL or states[PASS_COLLAR] != PASS:
            failures.append("%s: the TEST before left %s and %s" % (
                label, status_text(states[FAIL_COLLAR]), status_text(states[PASS_COLLAR])))
        await env.write(REG["BUDGET"], budget)
        await env.enable(collars)
        await env.write(REG["ERROR"], 0x1F)
        await env.write(REG["IRQ"], IRQ_DONE)
        await ClockCycles(dut.clk, 12)
        loads = len(env.loads)
        env.clear_ops()
        env.monitor_on = True
        t0, end = await accepted(env, pins, opcode, IDLE_LIMIT)
        env.monitor_on = False

        run_cycles = await env.read(REG["RUN_CYCLES"])
        if run_cycles != end - t0:
            failures.append("%s: RUN_CYCLES %d, busy from t0 to t0 + %d" % (
                label, run_cycles, end - t0 - 1))
        if any(pins.irq(cycle) for cycle in range(t0, end + 1)) or not pins.irq(end + 1):
            failures.append("%s: irq not rising in the cycle after busy falls (%s)" % (
                label, pins.trace(end - 1, end + 2)))
        error = await env.read(REG["ERROR"])
        want_error = ERR_WEIGHT if collars else 0
        if error != want_error:
            failures.append("%s: ERROR %#x, expected %#x" % (label, error, want_error))
        states = await env.all_status()
        want = [SKIPPED if cid in collars else NOT_TESTED for cid in range(env.nc)]
        if states != want:
            failures.append("%s: statuses %s" % (label, [status_text(s) for s in states]))
        counts = [await env.read(REG[name])
                  for name in ("CNT_PASS", "CNT_FAIL", "CNT_REPAIR", "CNT_IRREP")]
        if any(counts):
            failures.append("%s: counters %s" % (label, counts))
        ops = [cid for cid in range(env.nc) if env.ops[cid]]
        if ops:
            failures.append("%s: OPs at collars %s" % (label, ops))
        dropped = [cycle for cycle in range(t0, end + 4) if not pins.done(cycle)]
        if dropped or len(env.loads) != loads:
            failures.append("%s: repair_done low in %d cycles, %d loads" % (
                label, len(dropped), len(env.loads) - loads))
        env.log.info("%s: RUN_CYCLES %d", label, run_cycles)
    await env.write(REG["BUDGET"], 0xFFF)
    await env.write(REG["ERROR"], 0x1F)
    assert not failures, "\n".join(failures[:30])
    await final_checks(env)
    hmb_env.export_coverage("nothing_to_start")


# =============================================================================
# 5 REPAIR without a repaired memory
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def repair_with_nothing_repaired(dut):
    """REPAIR of a clean memory and an irreparable one. The first is PASS and
    the second IRREPARABLE after one march each, no spare is written, no
    chain load runs because no memory was repaired in the round, and the
    counters give one PASS and one IRREPARABLE (interface 5.3, 13)."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    failures = []
    program = program_of("march_c")
    desc = env.descs[IRREPARABLE_COLLAR]
    collars = [FAIL_COLLAR, IRREPARABLE_COLLAR]
    faults = {FAIL_COLLAR: [], IRREPARABLE_COLLAR: cell_faults(desc, IRREPARABLE_CELLS)}
    outcomes = {cid: scoreboard.RepairOutcomes(env.descs[cid], program, faults[cid],
                                               RepairWord()) for cid in collars}
    await env.clear_faults()
    await env.load_faults(IRREPARABLE_COLLAR, faults[IRREPARABLE_COLLAR])
    await env.load_program(program)
    await env.enable(collars)
    await ClockCycles(dut.clk, 12)
    loads = len(env.loads)
    env.clear_ops()
    env.monitor_on = True
    t0, end = await accepted(env, pins, "REPAIR")
    env.monitor_on = False

    for cid in collars:
        model = outcomes[cid]
        want = {"PASS": PASS, "IRREPARABLE": IRREPARABLE}[model.leaves[0].status]
        got = await env.mem_status(cid)
        if got != want:
            failures.append("collar %d %s, model %s" % (cid, status_text(got),
                                                         STATUS_NAME[want]))
        _, fields, flags = await env.rrf_read(cid)
        if any(fields) or flags:
            failures.append("collar %d file word %s flags %#x" % (
                cid, [hex(item) for item in fields], flags))
        cdesc = env.descs[cid]
        failures += compare_ops(cid, cdesc, expand(program, cdesc), env.ops[cid], env.dw)[:3]
    counts = [await env.read(REG[name])
              for name in ("CNT_PASS", "CNT_FAIL", "CNT_REPAIR", "CNT_IRREP")]
    if counts != [1, 0, 0, 1]:
        failures.append("counters PASS, FAIL, REPAIR, IRREP %s, expected [1, 0, 0, 1]" % counts)
    dropped = [cycle for cycle in range(t0, end + 4) if not pins.done(cycle)]
    if dropped or len(env.loads) != loads:
        failures.append("repair_done low in %d cycles from %s, %d loads" % (
            len(dropped), dropped[:1], len(env.loads) - loads))
    if await env.read(REG["ERROR"]) or not await env.read(REG["IRQ"]) & IRQ_DONE:
        failures.append("ERROR %#x, IRQ %#x after the command" % (
            await env.read(REG["ERROR"]), await env.read(REG["IRQ"])))
    if any(env.collar_images()):
        failures.append("a collar holds an image after the command")
    assert not failures, "\n".join(failures[:30])
    await env.clear_faults()
    await final_checks(env)
    hmb_env.export_coverage("repair_with_nothing_repaired")


# =============================================================================
# 6 irq and the W1C registers
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def irq_pin_and_clear_bits(dut):
    """irq follows IRQ.DONE and CTRL.IRQ_EN (section 2). ERROR and IRQ bits
    clear only where a one is written on a strobed byte, and a write of
    zero clears nothing (4.1, 4.2)."""
    env = await powered(dut)
    failures = []
    await leave_results(env)
    await env.write(REG["CMD"], 9)
    await ClockCycles(dut.clk, 8)

    async def check(label, error, irq, pin):
        await ClockCycles(dut.clk, 3)
        got = (await env.read(REG["ERROR"]), await env.read(REG["IRQ"]), int(dut.irq.value))
        if got != (error, irq, pin):
            failures.append("%s: ERROR %#x IRQ %#x irq %d, expected %#x %#x %d" % (
                (label,) + got + (error, irq, pin)))

    both = ERR_CMD | ERR_WEIGHT
    await check("after a skip and opcode 9, IRQ_EN clear", both, 1, 0)
    await env.write(REG["CTRL"], CTRL_IRQ_EN)
    await check("IRQ_EN set", both, 1, 1)
    await env.write(REG["CTRL"], CTRL_ABORT_STOP)
    await check("IRQ_EN cleared", both, 1, 0)
    await env.write(REG["CTRL"], CTRL_IRQ_EN)
    await env.write(REG["IRQ"], 0)
    await check("IRQ written with zero", both, 1, 1)
    await env.write(REG["IRQ"], 0xFFFFFFFF, strb=0xE)
    await check("IRQ written with byte 0 not strobed", both, 1, 1)
    await env.write(REG["ERROR"], 0)
    await check("ERROR written with zero", both, 1, 1)
    await env.write(REG["ERROR"], 0xFFFFFFFF, strb=0xE)
    await check("ERROR written with byte 0 not strobed", both, 1, 1)
    await env.write(REG["ERROR"], ERR_CMD)
    await check("ERROR.CMD written with one", ERR_WEIGHT, 1, 1)
    await env.write(REG["ERROR"], ERR_WEIGHT | 0xFFFFFFE0)
    await check("ERROR.WEIGHT and reserved bits written with one", 0, 1, 1)
    await env.write(REG["IRQ"], IRQ_DONE)
    await check("IRQ.DONE written with one", 0, 0, 0)
    await env.run("LOAD", [])
    await check("LOAD ended with IRQ_EN set", 0, 1, 1)
    await env.write(REG["IRQ"], 0xFFFFFFFF)
    await check("IRQ written with ones", 0, 0, 0)
    assert not failures, "\n".join(failures)
    await final_checks(env)
    hmb_env.export_coverage("irq_pin_and_clear_bits")


# =============================================================================
# 7 Register access while busy
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def access_while_busy(dut):
    """While a TEST runs, the RW registers that are not idle-only (CTRL,
    RRF_ADDR, RRF_DATA, RRF_FLAGS, FLOG_PTR) and the W1C registers take
    writes without PSLVERR, and every mapped register but FLOG_DATA is read
    without PSLVERR. RRF_CMD reads and writes are refused with PSLVERR and
    change neither the file nor RRF_DATA nor ERROR (interface 4.1, 4.2,
    13, 15.3). The march runs as planned."""
    env = await powered(dut)
    failures = []
    program = program_of("march_c")
    desc = env.descs[LONG_COLLAR]
    target = 9
    await env.clear_faults()
    await env.rrf_write(target, [VALID | 11, 0, 0, 0, VALID | 3, 0, 0, 0], 0x11)
    await env.load_program(program)
    await env.enable([LONG_COLLAR])
    await env.write(REG["ERROR"], 0x1F)
    env.clear_ops()
    env.monitor_on = True
    await env.command("TEST")
    await ClockCycles(dut.clk, 40)

    written = dict(CTRL=CTRL_ABORT_STOP, RRF_ADDR=target, RRF_DATA0=0x80058006,
                   RRF_DATA1=0x0000C001, RRF_DATA2=0x80018002, RRF_DATA3=0x12345678,
                   RRF_FLAGS=0x3C, FLOG_PTR=0x2A)
    for name, value in written.items():
        _, error = await transfer(env, ADDRESS[name], True, value)
        got, _ = await transfer(env, ADDRESS[name])
        if error or got != value:
            failures.append("%s write while busy: PSLVERR %d, reads %#x, wrote %#x" % (
                name, error, got, value))
    for name in ("ERROR", "IRQ"):
        _, error = await transfer(env, ADDRESS[name], True, 0x1F)
        if error:
            failures.append("%s write while busy got PSLVERR" % name)
    for name, addr, access in REGISTERS:
        if access == "WO" or name.startswith("FLOG_DATA"):
            continue
        _, error = await transfer(env, addr)
        if error:
            failures.append("read of %s while busy got PSLVERR" % name)
    for command in (2, 1):
        _, error = await transfer(env, ADDRESS["RRF_CMD"], True, command)
        if not error:
            failures.append("RRF_CMD %d while busy without PSLVERR" % command)
    await ClockCycles(dut.clk, 8)
    status = await env.status()
    if not status & ST_BUSY:
        failures.append("the march ended before the last access")
    for name in ("RRF_DATA0", "RRF_DATA1", "RRF_DATA2", "RRF_DATA3", "RRF_FLAGS"):
        got = await env.read(ADDRESS[name])
        if got != written[name]:
            failures.append("%s %#x after the refused RRF_CMD accesses, written %#x" % (
                name, got, written[name]))
    error = await env.read(REG["ERROR"])
    if error:
        failures.append("ERROR %#x after the refused RRF_CMD accesses" % error)

    await env.wait_idle()
    env.monitor_on = False
    failures += compare_ops(LONG_COLLAR, desc, expand(program, desc), env.ops[LONG_COLLAR],
                            env.dw)[:3]
    if await env.mem_status(LONG_COLLAR) != PASS:
        failures.append("collar %d not PASS" % LONG_COLLAR)
    _, fields, flags = await env.rrf_read(target)
    if fields != [VALID | 11, 0, 0, 0, VALID | 3, 0, 0, 0] or flags != 0x11:
        failures.append("collar %d word %s flags %#x after the refused write" % (
            target, [hex(item) for item in fields], flags))
    assert not failures, "\n".join(failures[:30])
    await env.write(REG["CTRL"], 0)
    await final_checks(env)
    hmb_env.export_coverage("access_while_busy")


# =============================================================================
# 8 Spares left and spare indexes
# =============================================================================
async def repair_from(env, cases, program):
    """REPAIR of every (collar, start, cells) at once from its start word,
    loaded into the collars first. Returns failures."""
    failures = []
    await env.clear_faults()
    outcomes = {}
    for cid, start, cells in cases:
        desc = env.descs[cid]
        faults = cell_faults(desc, cells)
        await env.load_faults(cid, faults)
        await env.write(REG["ERROR"], 0x1F)
        await env.rrf_write(cid, start_fields(start))
        if await env.read(REG["ERROR"]):
            failures.append("collar %d: the start word was refused" % cid)
        outcomes[cid] = scoreboard.RepairOutcomes(desc, program, faults, start_word(start))
    await env.run("LOAD", [])
    await env.load_program(program)
    env.clear_ops()
    env.monitor_on = True
    await env.run("REPAIR", [cid for cid, _, _ in cases])
    env.monitor_on = False
    expected = empty_file(env.descs)
    for cid, start, cells in cases:
        desc = env.descs[cid]
        model = outcomes[cid]
        got = await env.mem_status(cid)
        _, fields, flags = await env.rrf_read(cid)
        word = RepairWord.from_registers(fields, flags)
        expected[cid] = word
        leaves = model.matching(STATUS_NAME[got], word) if got < len(STATUS_NAME) else []
        if not leaves:
            failures.append("collar %d: %s with word %s, model ends %s" % (
                cid, status_text(got), scoreboard.word_text(word),
                sorted("%s %s" % (leaf.status, scoreboard.word_text(leaf.word))
                       for leaf in model.leaves)[:4]))
            continue
        plan = expand(program, desc)
        chunks = scoreboard.split_marches(env.ops[cid], len(plan))
        failures += scoreboard.march_errors(env, cid, chunks, model.repairs_for(leaves[0], word),
                                            plan, False, "collar %d" % cid)[:3]
    failures += await hmb_env.image_errors(env, expected, "after REPAIR: ")
    await env.clear_faults()
    return failures, expected


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def repair_from_a_start_word(dut):
    """REPAIR from words that already hold spares. The spares left of a kind
    are those above the highest valid one, and new lines take them from
    the lowest up, so a free spare below a valid one stays free (interface
    10.1, 10.3). Valid fields beyond the descriptor's spare counts leave
    every spare of the memory free (10.1, 11.2). Status, word, marches and
    collar images against the model."""
    env = await powered(dut)
    program = program_of("march_c")

    # the beyond map alone from a clear word, then both maps from their words
    failures, _ = await repair_from(env, [(BEYOND_COLLAR, {}, BEYOND_CELLS)], program)
    failures = ["from a clear word: %s" % line for line in failures]
    errors, words = await repair_from(env, [(HOLE_COLLAR, HOLE_START, HOLE_CELLS),
                                            (BEYOND_COLLAR, BEYOND_START, BEYOND_CELLS)],
                                      program)
    failures += errors
    hole = words[HOLE_COLLAR]
    for slot, addr in list(HOLE_START.items()) + list(HOLE_NEW.items()):
        spare = hole.spares[slot]
        if not spare.valid or spare.addr != addr or spare.fresh:
            failures.append("collar %d spare %d: %s, expected %d" % (
                HOLE_COLLAR, slot, scoreboard.word_text(hole), addr))
    if hole.spares[0].valid:
        failures.append("collar %d: row spare 0 below the valid row spare 1 used: %s" % (
            HOLE_COLLAR, scoreboard.word_text(hole)))
    assert not failures, "\n".join(failures[:30])
    await final_checks(env)
    hmb_env.export_coverage("repair_from_a_start_word")


# =============================================================================
# 9 RRF_CMD write right before REPAIR
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rrf_write_right_before_repair(dut):
    """An RRF_CMD write followed by a REPAIR whose CMD write completes 10 down
    to 3 cycles later. The memory starts within the overhead limit of a
    first-batch memory (interface 6.5), and its spares left come from the
    word written (10.1). A word with every spare valid leaves none, so a
    must-repair row makes the memory IRREPARABLE and the word stays as
    written. A clear word after a full one leaves every spare, so the
    memory is REPAIRED with one row on row spare 0."""
    env = await powered(dut)
    pins = Pins(env)
    failures = []
    program = program_of("march_c")
    cid = HOLE_COLLAR
    desc = env.descs[cid]
    faults = cell_faults(desc, FULL_CELLS)
    full = start_fields(FULL_START)
    await env.clear_faults()
    await env.load_faults(cid, faults)
    await env.load_program(program)
    for gap in RRF_GAPS:
        for first, last, want in ((None, full, "IRREPARABLE"), (full, None, "REPAIRED")):
            label = "%s word %d cycles before REPAIR" % (
                "full" if last else "clear", gap)
            await env.rrf_write(cid, first or [0] * 8)
            await env.run("LOAD", [])
            await env.enable([cid])
            await env.write(REG["ERROR"], 0x1F)
            fields = last or [0] * 8
            for i in range(4):
                await env.write(REG["RRF_DATA"] + 4 * i, fields[2 * i] | fields[2 * i + 1] << 16)
            await env.write(REG["RRF_FLAGS"], 0)
            await env.write(REG["RRF_ADDR"], cid)
            await ClockCycles(dut.clk, 12)
            env.clear_ops()
            env.monitor_on = True
            done, error = await write_now(env, REG["RRF_CMD"], 2)
            t0 = done + gap
            cmd_error = await write_done_at(env, REG["CMD"], OPC["REPAIR"], t0)
            end = await busy_fall(env, pins, t0)
            await settled(env, end + 2)
            env.monitor_on = False
            if error or cmd_error or not pins.busy(t0):
                failures.append("%s: PSLVERR %d and %d, busy %d in t0" % (
                    label, error, cmd_error, pins.busy(t0)))
            overhead = env.ops[cid][0].cycle - t0 if env.ops[cid] else None
            if overhead is None or overhead > OVERHEAD_LIMIT:
                failures.append("%s: first OP %s cycles after t0" % (label, overhead))
            model = scoreboard.RepairOutcomes(desc, program, faults,
                                              RepairWord.from_registers(fields))
            got = await env.mem_status(cid)
            _, now, flags = await env.rrf_read(cid)
            word = RepairWord.from_registers(now, flags)
            if got >= len(STATUS_NAME) or STATUS_NAME[got] != want or \
                    not model.matching(want, word):
                failures.append("%s: %s with word %s, model %s" % (
                    label, status_text(got), scoreboard.word_text(word),
                    sorted("%s %s" % (leaf.status, scoreboard.word_text(leaf.word))
                           for leaf in model.leaves)[:4]))
            error = await env.read(REG["ERROR"])
            if error:
                failures.append("%s: ERROR %#x" % (label, error))
            env.log.info("%s: %s %s, overhead %s", label, status_text(got),
                         scoreboard.word_text(word), overhead)
    await env.clear_faults()
    assert not failures, "\n".join(failures[:30])
    await final_checks(env)
    hmb_env.export_coverage("rrf_write_right_before_repair")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rrf_write_before_empty_run(dut):
    """With no memory enabled, an RRF_CMD write followed by a TEST or REPAIR
    whose CMD write completes 10 down to 3 cycles later. The command is
    taken and ends at once with IRQ.DONE, RUN_CYCLES equal to its BUSY time,
    every status NOT_TESTED, no OP, no chain load, and the word as written
    (interface 5.1 to 5.3, 6.5, 11.1)."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    failures = []
    cid = HOLE_COLLAR
    fields = start_fields(FULL_START)
    await env.load_program(program_of("march_c"))
    await env.enable([])
    for gap in RRF_GAPS:
        for opcode in ("TEST", "REPAIR"):
            label = "%s %d cycles after an RRF_CMD write" % (opcode, gap)
            await env.rrf_write(cid, [0] * 8)
            await env.write(REG["ERROR"], 0x1F)
            await env.write(REG["IRQ"], IRQ_DONE)
            for i in range(4):
                await env.write(REG["RRF_DATA"] + 4 * i, fields[2 * i] | fields[2 * i + 1] << 16)
            await env.write(REG["RRF_FLAGS"], 0)
            await env.write(REG["RRF_ADDR"], cid)
            await ClockCycles(dut.clk, 12)
            loads = len(env.loads)
            env.clear_ops()
            env.monitor_on = True
            done, error = await write_now(env, REG["RRF_CMD"], 2)
            t0 = done + gap
            cmd_error = await write_done_at(env, REG["CMD"], OPC[opcode], t0)
            end = await busy_fall(env, pins, t0, IDLE_LIMIT)
            await settled(env, end + 4)
            env.monitor_on = False
            if error or cmd_error or not pins.busy(t0):
                failures.append("%s: PSLVERR %d and %d, busy %d in t0" % (
                    label, error, cmd_error, pins.busy(t0)))
            run_cycles = await env.read(REG["RUN_CYCLES"])
            if run_cycles != end - t0 or not pins.irq(end + 1):
                failures.append("%s: RUN_CYCLES %d, busy falls in t0 + %d, irq %d after" % (
                    label, run_cycles, end - t0, pins.irq(end + 1)))
            states = await env.all_status()
            ops = [item for item in range(env.nc) if env.ops[item]]
            dropped = [cycle for cycle in range(t0, end + 4) if not pins.done(cycle)]
            if any(states) or ops or dropped or len(env.loads) != loads:
                failures.append("%s: statuses %s, OPs at %s, repair_done low in %d cycles" % (
                    label, [status_text(item) for item in states], ops, len(dropped)))
            _, now, flags = await env.rrf_read(cid)
            value = await env.read(REG["ERROR"])
            if now != fields or flags or value:
                failures.append("%s: word %s flags %#x, ERROR %#x" % (
                    label, [hex(item) for item in now], flags, value))
            env.log.info("%s: busy falls in t0 + %d", label, end - t0)
    assert not failures, "\n".join(failures[:30])
    await final_checks(env)
    hmb_env.export_coverage("rrf_write_before_empty_run")


# =============================================================================
# 10 FUSE_PROG of a word with spares beyond the descriptor's counts
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_prog_beyond_spare_counts(dut):
    """FUSE_PROG of a word that holds one row spare and one column spare of
    the memory and valid fields beyond its spare counts. Only the memory's
    own spares are programmed, in two records, and the other fields stay
    valid and not fused (interface 12.4). A FUSE_SENSE then merges the two
    records into the file as it is (12.3). Pulses, array, file, FUSE_STATUS
    and collar images against the model."""
    env, fuse = await test_fuse.fuse_powered(dut)
    await fuse.write_word(BEYOND_COLLAR, start_word(FUSE_START))
    result, failures = await test_fuse.program_and_check(env, fuse, {}, "beyond spare counts: ")
    if len(result.written) != 2:
        failures.append("the model programs %d records" % len(result.written))
    await test_fuse.clear_errors(env)
    before = await fuse.file()
    await fuse.command("FUSE_SENSE")
    _, errors = await fuse_env.check_loaded(env, fuse, result.array, collars=[BEYOND_COLLAR],
                                            label="FUSE_SENSE: ", words=before)
    failures += errors
    assert not failures, "\n".join(failures[:30])
    await final_checks(env, fuse=fuse)
    hmb_env.export_coverage("fuse_prog_beyond_spare_counts")


# =============================================================================
# 11 ABORT in REPAIR and the words it keeps
# =============================================================================
def keep_faults(desc):
    return cell_faults(desc, [KEEP_CELL])


def early_faults(desc):
    return cell_faults(desc, [EARLY_CELL], "SA1")


def abort_start(descs, collars):
    """File words before the command, each collar from its own table."""
    table = {KEEP_COLLAR: (KEEP_FIELDS, KEEP_FLAGS),
             RUNNING_COLLAR: (RUNNING_FIELDS, RUNNING_FLAGS),
             IDLE_COLLAR: (IDLE_FIELDS, IDLE_FLAGS)}
    words = empty_file(descs)
    for cid in collars:
        words[cid] = RepairWord.from_registers(*table[cid])
    return words


def first_fail_index(desc, program, faults, repair):
    """Index in the plan of the first read that the model fails."""
    plan = expand(program, desc)
    fails = FaultyMemory(desc, faults).run(program, repair, ops=plan)
    index = {op.cycle: number for number, op in enumerate(plan)}
    return index[fails[0].cycle] if fails else len(plan)


async def write_words(env, words, collars):
    """The start words of collars through RRF_CMD, each accepted, then LOAD."""
    await env.write(REG["ERROR"], 0x1F)
    for cid in collars:
        await env.rrf_write(cid, words[cid].fields, words[cid].flags)
    error = await env.read(REG["ERROR"])
    assert not error, "a start word was refused, ERROR %#x" % error
    await env.run("LOAD", [])


def words_text(words, collars):
    return ", ".join("collar %d %s flags %#x" % (cid, scoreboard.word_text(words[cid]),
                                                 words[cid].flags) for cid in collars)


async def aborted_repair(env, pins, start, collars, enabled, gap=None):
    """REPAIR of enabled from the start words, ended by ABORT. With gap the
    ABORT write completes in t0 + gap, otherwise right after a MEM_STATUS
    read shows collar 2 reported. Returns (t0, ABORT cycle, statuses of
    collar 2 and collar 6 read before a polled ABORT)."""
    await write_words(env, start, collars)
    await env.enable(enabled)
    await ClockCycles(env.dut.clk, 12)
    env.clear_ops()
    env.monitor_on = True
    t0, error = await write_now(env, REG["CMD"], OPC["REPAIR"])
    assert not error, "REPAIR write got PSLVERR"
    seen = None
    if gap is None:
        while True:
            state = await env.mem_status(KEEP_COLLAR)
            if state not in (NOT_TESTED, TESTING) or env.cycle - t0 > REPORT_WAIT:
                break
        seen = (state, await env.mem_status(RUNNING_COLLAR))
        abort, error = await write_now(env, REG["CMD"], OPC["ABORT"])
    else:
        abort = t0 + gap
        error = await write_done_at(env, REG["CMD"], OPC["ABORT"], abort)
    assert not error, "ABORT write got PSLVERR"
    end = await busy_fall(env, pins, abort)
    await settled(env, end + 4)
    env.monitor_on = False
    return t0, abort, seen


async def abort_file_errors(env, start, collars, label, written):
    """Statuses, the words of collars and every collar image after an ABORT
    in REPAIR, against aborted_file. written holds the memories that the
    command wrote spares for, or is None when collar 2 may go either way.
    Returns (failures, whether collar 2 lost its fresh spares)."""
    failures = []
    states = await env.all_status()
    if any(state != NOT_TESTED for state in states):
        failures.append("%s: statuses %s, every memory NOT_TESTED expected" % (
            label, [status_text(state) for state in states]))
    words = dict(start)
    for cid in collars:
        _, fields, flags = await env.rrf_read(cid)
        words[cid] = RepairWord.from_registers(fields, flags)
    options = [set(), {KEEP_COLLAR}] if written is None else [written]
    models = [aborted_file(start, item) for item in options]
    found = [(item, model) for item, model in zip(options, models)
             if all(words[cid] == model[cid] for cid in collars)]
    if not found:
        failures.append("%s: %s, model %s" % (label, words_text(words, collars), " or ".join(
            words_text(model, collars) for model in models)))
        return failures, None
    written, model = found[0]
    failures += await hmb_env.image_errors(env, model, "%s: " % label, words=model)
    status = await env.status()
    error = await env.read(REG["ERROR"])
    if status & (ST_BUSY | ST_LOAD_ERROR) or not status & ST_REPAIR_DONE or \
            error & (ERR_CMD | ERR_LOAD):
        failures.append("%s: STATUS %#x ERROR %#x after the command" % (label, status, error))
    return failures, KEEP_COLLAR in written


async def retest_errors(env, cid, program, faults, repair):
    """TEST of one memory after the ABORT, its status and port OPs against
    the model with repair applied."""
    failures = []
    desc = env.descs[cid]
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", [cid])
    env.monitor_on = False
    fails, _, _ = expected_result(desc, program, faults, repair)
    want = FAIL if fails else PASS
    got = await env.mem_status(cid)
    if got != want:
        failures.append("TEST after the ABORT: collar %d %s, model %s" % (
            cid, status_text(got), STATUS_NAME[want]))
    failures += ["TEST after the ABORT: %s" % line for line in compare_ops(
        cid, desc, expand(program, desc), env.ops[cid], env.dw, repair)[:3]]
    return failures


async def keep_word_abort(dut, faults_of, gap):
    """Powers up, loads collar 2's start word, the faults that faults_of
    gives for it and March C, and ends a REPAIR of collar 2 alone with an
    ABORT completing in t0 + gap. Returns the environment and the run."""
    env = await powered(dut)
    pins = Pins(env)
    desc = env.descs[KEEP_COLLAR]
    program = program_of("march_c")
    start = abort_start(env.descs, [KEEP_COLLAR])
    run = SimpleNamespace(program=program, desc=desc, faults=faults_of(desc), start=start,
                          repair=start[KEEP_COLLAR].repair(desc), plan=expand(program, desc))
    await env.clear_faults()
    await env.load_faults(KEEP_COLLAR, run.faults)
    await env.load_program(program)
    run.t0, run.abort, _ = await aborted_repair(env, pins, start, [KEEP_COLLAR],
                                                [KEEP_COLLAR], gap)
    run.seen = env.ops[KEEP_COLLAR]
    run.first = first_fail_index(desc, program, run.faults, run.repair)
    return env, run


async def keep_word_errors(env, run):
    """The OPs issued against the plan, the word and images after the ABORT,
    and a TEST that must show both start spares at the SRAM port."""
    errors = scoreboard.prefix_errors(KEEP_COLLAR, run.desc, run.plan, run.seen, env.dw,
                                      run.repair, "REPAIR march")[:3]
    file_errors, _ = await abort_file_errors(env, run.start, [KEEP_COLLAR],
                                             "ABORT in t0 + %d" % (run.abort - run.t0), set())
    errors += file_errors
    errors += await retest_errors(env, KEEP_COLLAR, run.program, run.faults, run.repair)
    return errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_keeps_unrepaired_word(dut):
    """REPAIR of collar 2 from a word with two fresh spares, ended by an
    ABORT completing in t0 + 200, before the march reads its stuck cell. The
    command wrote no spare for the memory, so it is NOT_TESTED and keeps its
    spares and fresh flags, and the chains still hold them (interface 5.5).
    A TEST then shows spare row 0 on row 5 and spare IO 0 on IO 26 at the
    SRAM port (9.2, 9.3)."""
    env, run = await keep_word_abort(dut, keep_faults, KEEP_ABORT)
    failures = []

    # the ABORT cut the march before its first failing read
    if not run.seen or len(run.seen) > run.first:
        failures.append("collar %d issued %d OPs before the ABORT, the first failing read "
                        "is OP %d" % (KEEP_COLLAR, len(run.seen), run.first))
    env.log.info("ABORT in t0 + %d after %d OPs of collar %d", run.abort - run.t0,
                 len(run.seen), KEEP_COLLAR)

    failures += await keep_word_errors(env, run)
    assert not failures, "\n".join(failures[:30])
    await env.clear_faults()
    await final_checks(env)
    hmb_env.export_coverage("abort_keeps_unrepaired_word")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_after_failing_read(dut):
    """REPAIR of collar 2 from the same word, with a stuck-at-1 cell at
    address 0, ended by an ABORT completing in t0 + 400. The first failing
    read and its fail come well before the ABORT, but the march never ends,
    so the command writes no spare for the memory. It is NOT_TESTED and
    keeps its spares and fresh flags, and the chains still hold them
    (interface 5.5). A TEST then shows both spares at the SRAM port."""
    env, run = await keep_word_abort(dut, early_faults, EARLY_ABORT)
    failures = []

    # the first failing read before the ABORT, the march cut
    seen = run.seen
    failing = seen[run.first].cycle - run.t0 if len(seen) > run.first else None
    if (failing is None or failing + ROUND_TRIP > run.abort - run.t0
            or len(seen) >= len(run.plan)):
        failures.append("collar %d issued %d of %d OPs, the first failing read is OP %d "
                        "(in t0 + %s), ABORT in t0 + %d" % (
                            KEEP_COLLAR, len(seen), len(run.plan), run.first, failing,
                            run.abort - run.t0))
    env.log.info("ABORT in t0 + %d after %d OPs of collar %d, first failing read in t0 + %s",
                 run.abort - run.t0, len(seen), KEEP_COLLAR, failing)

    failures += await keep_word_errors(env, run)
    assert not failures, "\n".join(failures[:30])
    await env.clear_faults()
    await final_checks(env)
    hmb_env.export_coverage("abort_after_failing_read")


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def abort_after_repair_write(dut):
    """REPAIR of collar 2 as above beside collar 6, which has no fault and
    fresh spares and is still testing when collar 2 reports. An ABORT right
    after collar 2 reads REPAIRED takes every fresh spare of collar 2, the
    new one and those from before, and sets it NOT_TESTED. ABORTs completing
    in every cycle from collar 2's last OP to its report leave collar 2
    either its start word (nothing written) or that word without its fresh
    spares (a repair written, also when the ABORT dropped the report), never
    a new spare. Collar 6 and collar 12, which is not enabled, keep their
    spares and fresh flags, and the chains hold the file (interface 5.5)."""
    env = await powered(dut)
    pins = Pins(env)
    failures = []
    program = program_of("march_c")
    desc = env.descs[KEEP_COLLAR]
    collars = [KEEP_COLLAR, RUNNING_COLLAR, IDLE_COLLAR]
    enabled = [KEEP_COLLAR, RUNNING_COLLAR]
    start = abort_start(env.descs, collars)
    faults = keep_faults(desc)
    repair = start[KEEP_COLLAR].repair(desc)
    plan = expand(program, desc)
    running = len(expand(program, env.descs[RUNNING_COLLAR]))
    await env.clear_faults()
    await env.load_faults(KEEP_COLLAR, faults)
    await env.load_program(program)

    # ABORT after the report
    t0, abort, seen = await aborted_repair(env, pins, start, collars, enabled)
    label = "ABORT in t0 + %d after collar %d read %s" % (abort - t0, KEEP_COLLAR,
                                                          status_text(seen[0]))
    if seen != (REPAIRED, TESTING):
        failures.append("%s: collars %d and %d were %s and %s before the ABORT" % (
            label, KEEP_COLLAR, RUNNING_COLLAR, status_text(seen[0]), status_text(seen[1])))
    ops = env.ops[KEEP_COLLAR]
    failures += ["%s: %s" % (label, line) for line in compare_ops(
        KEEP_COLLAR, desc, plan, ops, env.dw, repair)[:3]]
    errors, _ = await abort_file_errors(env, start, collars, label, {KEEP_COLLAR})
    failures += errors
    assert ops, "collar %d issued no OP" % KEEP_COLLAR
    last = ops[-1].cycle - t0
    report = abort - t0
    env.log.info("collar %d: last OP in t0 + %d, REPAIRED read by t0 + %d", KEEP_COLLAR,
                 last, report)

    # ABORT in every cycle from the last OP to the report
    gaps = range(last - 8, min(report + 4, last + SWEEP_MOST))
    outcomes = {}
    for gap in gaps:
        t0, abort, _ = await aborted_repair(env, pins, start, collars, enabled, gap)
        label = "ABORT in t0 + %d" % gap
        if len(env.ops[RUNNING_COLLAR]) >= running:
            failures.append("%s: collar %d ran its whole march" % (label, RUNNING_COLLAR))
        failures += scoreboard.prefix_errors(KEEP_COLLAR, desc, plan, env.ops[KEEP_COLLAR],
                                             env.dw, repair, label)[:3]
        errors, lost = await abort_file_errors(env, start, collars, label, None)
        failures += errors
        outcomes[gap] = lost
    kept = [gap for gap, lost in outcomes.items() if lost is False]
    dropped = [gap for gap, lost in outcomes.items() if lost]
    env.log.info("ABORT in t0 + %d to %d: collar %d kept its word for %s, lost its fresh "
                 "spares for %s", gaps[0], gaps[-1], KEEP_COLLAR, kept, dropped)
    assert not failures, "\n".join(failures[:30])
    await env.clear_faults()
    await final_checks(env)
    hmb_env.export_coverage("abort_after_repair_write")


# =============================================================================
# 12 A faulty spare row above free ones
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def faulty_spare_above_free(dut):
    """REPAIR of collar 0 whose word holds only row spare 3, fused on row 4,
    while IO 0 of spare row 3 is stuck. No row spare is left above spare 3,
    so the cell takes column spare 0 and the memory is REPAIRED in one round
    with no spare below spare 3 written (interface 9.2, 10.1, 10.3). A TEST
    with the new word then passes."""
    env = await powered(dut)
    failures = []
    program = program_of("mats_plus")
    desc = env.descs[ABOVE_COLLAR]
    start = empty_file(env.descs)
    start[ABOVE_COLLAR] = RepairWord.from_registers(ABOVE_FIELDS)
    faults = [fault("SA1", ABOVE_SPARE_WORD, 0, space="SPARE_ROW")]
    model = scoreboard.RepairOutcomes(desc, program, faults, start[ABOVE_COLLAR])
    await env.clear_faults()
    await env.load_faults(ABOVE_COLLAR, faults)
    await write_words(env, start, [ABOVE_COLLAR])
    await env.load_program(program)
    env.clear_ops()
    env.monitor_on = True
    await env.run("REPAIR", [ABOVE_COLLAR])
    env.monitor_on = False

    got = await env.mem_status(ABOVE_COLLAR)
    _, fields, flags = await env.rrf_read(ABOVE_COLLAR)
    word = RepairWord.from_registers(fields, flags)
    leaves = model.matching(STATUS_NAME[got], word) if got < len(STATUS_NAME) else []
    if not leaves:
        failures.append("collar %d %s with word %s flags %#x, model ends %s" % (
            ABOVE_COLLAR, status_text(got), scoreboard.word_text(word), flags,
            sorted("%s %s" % (leaf.status, scoreboard.word_text(leaf.word))
                   for leaf in model.leaves)[:4]))
    below = [slot for slot in range(3) if fields[slot]]
    if below:
        failures.append("collar %d: row spares %s below spare 3 written, RRF_DATA %s" % (
            ABOVE_COLLAR, below, ["%#010x" % (fields[2 * i] | fields[2 * i + 1] << 16)
                                  for i in range(4)]))
    plan = expand(program, desc)
    chunks = scoreboard.split_marches(env.ops[ABOVE_COLLAR], len(plan))
    if leaves:
        failures += scoreboard.march_errors(env, ABOVE_COLLAR, chunks,
                                            model.repairs_for(leaves[0], word), plan, False,
                                            "collar %d" % ABOVE_COLLAR)[:3]
    start[ABOVE_COLLAR] = word
    failures += await hmb_env.image_errors(env, start, "after REPAIR: ", words=start)

    # a TEST with the new word passes
    repair = word.repair(desc)
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", [ABOVE_COLLAR])
    env.monitor_on = False
    fails, _, _ = expected_result(desc, program, faults, repair)
    got = await env.mem_status(ABOVE_COLLAR)
    if got != PASS or fails:
        failures.append("TEST after the REPAIR: collar %d %s, PASS expected, the model %s "
                        "with this word" % (ABOVE_COLLAR, status_text(got),
                                            "fails" if fails else "passes"))
    failures += ["TEST after the REPAIR: %s" % line for line in compare_ops(
        ABOVE_COLLAR, desc, plan, env.ops[ABOVE_COLLAR], env.dw, repair)[:3]]
    assert not failures, "\n".join(failures[:30])
    await env.clear_faults()
    await final_checks(env)
    hmb_env.export_coverage("faulty_spare_above_free")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "unmapped_and_read_only",
    "clk_reset_restores_registers",
    "refused_program_changes_nothing",
    "nothing_to_start",
    "repair_with_nothing_repaired",
    "irq_pin_and_clear_bits",
    "access_while_busy",
    "repair_from_a_start_word",
    "rrf_write_right_before_repair",
    "rrf_write_before_empty_run",
    "fuse_prog_beyond_spare_counts",
    "abort_keeps_unrepaired_word",
    "abort_after_failing_read",
    "abort_after_repair_write",
    "faulty_spare_above_free",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_spec_probes(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_spec_probes_stimulus():
    """The map agrees with the environment's offsets, the chained program
    breaks the looping-pause rule, and the model gives each fault map the
    outcome its case relies on."""
    for name, addr in hmb_env.REG.items():
        key = name if name in ADDRESS else name + "0"
        assert ADDRESS[key] == addr, name
    for name, addr in FLOG.items():
        key = "FLOG_" + name if "FLOG_" + name in ADDRESS else "FLOG_%s0" % name
        assert ADDRESS[key] == addr, name
    assert len(ADDRESS) == len(REGISTERS)
    for name, value in PATTERNS.items():
        assert value != RESET_VALUES[name] and value != FIELDS[name] and value & ~FIELDS[name] == 0

    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "units" / "seq"))
    import seq_model

    elements = [seq_model.Element(
        ops=[(op[0] == "w", int(op[1])) for op in element.ops],
        down=element.down, col_fast=element.col_fast, bg=element.bg, last=element.last,
        pause=element.pause_length if element.pause else None, loop_en=element.loop_en,
        loop_to=element.loop_to, loop_count=element.loop_count) for element in chained_program()]
    assert seq_model.chained_zero_loops(elements) == [1]

    descs = hmb_env.build_descriptors("test")
    program = program_of("march_c")
    desc = descs[FAIL_COLLAR]
    fails, _, _ = expected_result(desc, program, [
        fault("SA1", desc.address(STUCK_CELL[0], 0), STUCK_CELL[1])])
    assert fails
    assert descs[HEAVY_COLLAR].weight > RESULT_BUDGET >= sum(
        descs[cid].weight for cid in (FAIL_COLLAR, PASS_COLLAR))
    assert all(descs[cid].weight > SKIP_BUDGET for cid in SKIP_COLLARS)

    desc = descs[IRREPARABLE_COLLAR]
    model = scoreboard.RepairOutcomes(desc, program, cell_faults(desc, IRREPARABLE_CELLS),
                                      RepairWord())
    assert model.statuses() == {"IRREPARABLE"}
    assert len(model.leaves[0].repairs) == 1

    desc = descs[HOLE_COLLAR]
    model = scoreboard.RepairOutcomes(desc, program, cell_faults(desc, HOLE_CELLS),
                                      start_word(HOLE_START))
    assert model.statuses() == {"REPAIRED"}
    for leaf in model.leaves:
        for slot, addr in list(HOLE_START.items()) + list(HOLE_NEW.items()):
            assert leaf.word.spares[slot].valid and leaf.word.spares[slot].addr == addr

    desc = descs[BEYOND_COLLAR]
    assert desc.spare_rows == desc.spare_cols == 2
    assert all(addr < (desc.rows if slot < 4 else desc.width)
               for slot, addr in BEYOND_START.items())
    model = scoreboard.RepairOutcomes(desc, program, cell_faults(desc, BEYOND_CELLS),
                                      start_word(BEYOND_START))
    assert model.statuses() == {"REPAIRED"}
    assert len(BEYOND_CELLS) <= 16

    words = fuse_model.empty_file(descs)
    words[BEYOND_COLLAR] = start_word(FUSE_START)
    result = fuse_model.program(words, {}, 0, descs, records=hmb_env.records_of(BUILD))
    assert [fuse_model.decode(word) for _, word in result.written] == [
        fuse_model.Record(BEYOND_COLLAR, fuse_env.ROW, 0, 5),
        fuse_model.Record(BEYOND_COLLAR, fuse_env.COLUMN, 0, 3)] and not result.error

    desc = descs[HOLE_COLLAR]
    faults = cell_faults(desc, FULL_CELLS)
    full = start_word(FULL_START)
    assert not set(FULL_START.values()) & {3}
    assert scoreboard.RepairOutcomes(desc, program, faults, full).statuses() == {"IRREPARABLE"}
    model = scoreboard.RepairOutcomes(desc, program, faults, RepairWord())
    assert model.statuses() == {"REPAIRED"}
    assert all(leaf.word.repair(desc).rows == {0: 3} and not leaf.word.repair(desc).cols
               for leaf in model.leaves)

    desc = descs[KEEP_COLLAR]
    start = abort_start(descs, [KEEP_COLLAR, RUNNING_COLLAR, IDLE_COLLAR])
    assert start[KEEP_COLLAR].fields == KEEP_FIELDS and start[KEEP_COLLAR].flags == 0x11
    repair = start[KEEP_COLLAR].repair(desc)
    assert repair == hmb_env.Repair(rows={0: 5}, cols={0: 26})
    first = first_fail_index(desc, program, keep_faults(desc), repair)
    assert KEEP_ABORT + OVERHEAD_LIMIT < first < len(expand(program, desc))
    model = scoreboard.RepairOutcomes(desc, program, keep_faults(desc), start[KEEP_COLLAR])
    assert model.statuses() == {"REPAIRED"}
    assert all(len(leaf.repairs) == 2 and sum(spare.valid for spare in leaf.word.spares) == 3
               for leaf in model.leaves)
    assert len(expand(program, descs[RUNNING_COLLAR])) > 2 * len(expand(program, desc)) + 1024
    assert all(word.flags and word.repair(descs[cid]) for cid, word in start.items()
               if cid in (KEEP_COLLAR, RUNNING_COLLAR, IDLE_COLLAR))
    faults = early_faults(desc)
    plan = expand(program, desc)
    first = first_fail_index(desc, program, faults, repair)
    assert desc.address(EARLY_CELL[0], 0) == 0 and plan[first].elem == 1
    assert first + OVERHEAD_LIMIT + ROUND_TRIP < EARLY_ABORT < len(plan)
    model = scoreboard.RepairOutcomes(desc, program, faults, start[KEEP_COLLAR])
    assert model.statuses() == {"REPAIRED"}
    assert all(leaf.word != start[KEEP_COLLAR] for leaf in model.leaves)

    desc = descs[ABOVE_COLLAR]
    program = program_of("mats_plus")
    model = scoreboard.RepairOutcomes(desc, program, [fault("SA1", ABOVE_SPARE_WORD, 0,
                                                            space="SPARE_ROW")],
                                      RepairWord.from_registers(ABOVE_FIELDS))
    assert model.statuses() == {"REPAIRED"}
    assert all(leaf.word.fields == ABOVE_REPAIRED and not leaf.word.flags and
               len(leaf.repairs) == 2 for leaf in model.leaves)
