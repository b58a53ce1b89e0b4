# =============================================================================
# test_tap.py : IEEE 1149.1 TAP and register access tests of hmb_top
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import hmb_env
import tap_env
from hmb_env import (ERR_CMD, FAIL, ID_VALUE, OPC, PASS, REG, ST_BUSY,
                     STATUS_NAME, Env, encode_program, fault, final_checks,
                     powered, program_of)
from tap_env import (IDCODE, IR_BYPASS, IR_CAPTURE, IR_IDCODE, IR_REG_ACCESS,
                     REG_DR_W, Tap, apb_pin_write, monotone, reg_word, release_reset,
                     tap_result)

WATCHDOG_US = 2000
FAST_NS = 20
SLOW_NS = 406
FLOG_CTRL, FLOG_STATUS, FLOG_PTR, FLOG_DATA = 0x1B0, 0x1B4, 0x1B8, 0x1C0


# =============================================================================
# Shared steps
# =============================================================================
async def tap_powered(dut, period_ns=FAST_NS, seed=1, absent=False):
    """Power-on with trst_n low and tck stopped from the random initial state,
    then the JTAG driver."""
    env = await powered(dut, seed=seed)
    tap = await Tap(dut, period_ns, absent=absent).start()
    return env, tap


async def tap_wait_idle(tap, limit=400):
    for _ in range(limit):
        status = await tap.read(REG["STATUS"])
        if not status & ST_BUSY:
            return status
    raise AssertionError("STATUS.BUSY still set after %d TAP reads" % limit)


def bits_of(value, count):
    return [(value >> i) & 1 for i in range(count)]


def value_of(bits):
    return sum(bit << i for i, bit in enumerate(bits))


# =============================================================================
# Instructions and the controller
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_instructions(dut):
    """IDCODE after power-up, IR capture, BYPASS and unknown codes, the
    REG_ACCESS length, and trst_n with tck stopped from random states."""
    env, tap = await tap_powered(dut)
    rng = random.Random(3)
    failures = []

    # power-up: trst_n with tck stopped, Test-Logic-Reset selects IDCODE
    got = await tap.dr(32)
    if got != IDCODE:
        failures.append("DR after power-up %#x, IDCODE %#x" % (got, IDCODE))
    tap_env.cover_instruction("IDCODE")

    captured = await tap.ir(IR_IDCODE)
    if captured != IR_CAPTURE:
        failures.append("IR capture %#x, expected %#x" % (captured, IR_CAPTURE))
    got = await tap.idcode()
    if got != IDCODE:
        failures.append("IDCODE %#x" % got)

    # BYPASS and every unlisted code
    for code in (IR_BYPASS, 0x0, 0x2, 0x3, 0x7, 0x8, 0xE):
        captured = await tap.ir(code)
        pattern = [rng.randrange(2) for _ in range(24)]
        out = await tap.scan_bits(pattern)
        if captured != IR_CAPTURE or out != [0] + pattern[:-1]:
            failures.append("code %#x: IR capture %#x, DR out %r for in %r" % (
                code, captured, out, pattern))
        tap_env.cover_instruction("BYPASS" if code == IR_BYPASS else "other")

    # REG_ACCESS is 46 bits: a longer pattern comes out 46 bits late
    await tap.ir(IR_REG_ACCESS)
    pattern = [rng.randrange(2) for _ in range(REG_DR_W + 20)]
    pattern[-1] = 0
    out = await tap.scan_bits(pattern)
    if out[REG_DR_W:] != pattern[:20]:
        failures.append("REG_ACCESS register is not %d bits: out %r" % (REG_DR_W, out))
    capture = tap_env.Capture(value_of(out[:REG_DR_W]))
    if not capture.ready or capture.upper:
        failures.append("REG_ACCESS capture after power-up %r" % capture)
    tap_env.cover_instruction("REG_ACCESS")

    # the first two tck edges after trst_n rises leave Test-Logic-Reset alone
    for moves, shifting in (([0, 0, 1, 0, 0], False), ([0, 0, 0, 1, 0, 0], True)):
        await tap.trst()
        await tap.walk(moves)
        await Timer(FAST_NS, unit="ns")
        if bool(int(dut.tdo_en.value)) != shifting:
            failures.append("tms %r after trst_n: tdo_en %d" % (moves, int(dut.tdo_en.value)))
        await tap.to_idle()

    # trst_n with tck stopped from random states, one of them Shift-DR
    for trial in range(6):
        await tap.to_idle()
        await tap.random_walk(rng, rng.randrange(1, 40))
        if trial == 0:
            await tap.to_idle()
            await tap.walk([1, 0, 0])
            await Timer(FAST_NS, unit="ns")
            if tap.state != "SHIFT_DR" or not int(dut.tdo_en.value):
                failures.append("Shift-DR with tdo_en %d" % int(dut.tdo_en.value))
        await tap.trst()
        if int(dut.tdo_en.value):
            failures.append("tdo_en high after trst_n from %s" % tap.state)
        got = await tap.dr(32)
        if got != IDCODE:
            failures.append("DR after trst_n %#x" % got)
    tap_env.cover_event("trst_stopped")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_instructions")


# =============================================================================
# ID and IDCODE fields
# =============================================================================
ID_ASCII = b"HMB"
RELEASE_MAJOR, RELEASE_MINOR = 1, 0
PART_NUMBER = 0x484D
MANUFACTURER = 0


def id_field_errors(label, value):
    prefix, major, minor = value >> 8, (value >> 4) & 0xF, value & 0xF
    errors = []
    if prefix != int.from_bytes(ID_ASCII, "big"):
        errors.append("%s %#x: prefix %#x, expected %r in ASCII" % (label, value, prefix,
                                                                    ID_ASCII.decode()))
    if (major, minor) != (RELEASE_MAJOR, RELEASE_MINOR):
        errors.append("%s %#x: release %d.%d, expected %d.%d" % (
            label, value, major, minor, RELEASE_MAJOR, RELEASE_MINOR))
    return errors


def idcode_field_errors(label, value, id_major):
    version, part = value >> 28, (value >> 12) & 0xFFFF
    manufacturer, marker = (value >> 1) & 0x7FF, value & 1
    errors = []
    if version != id_major or version != RELEASE_MAJOR:
        errors.append("%s %#x: version %d, ID major %d, release %d" % (
            label, value, version, id_major, RELEASE_MAJOR))
    if part != PART_NUMBER:
        errors.append("%s %#x: part number %#x, expected %#x" % (label, value, part, PART_NUMBER))
    if manufacturer != MANUFACTURER:
        errors.append("%s %#x: manufacturer %#x, expected %#x" % (
            label, value, manufacturer, MANUFACTURER))
    if not marker:
        errors.append("%s %#x: bit 0 clear" % (label, value))
    return errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_id_fields(dut):
    """ID over APB and REG_ACCESS and IDCODE after reset, decoded field by
    field: the ASCII prefix, release 1.0, and an IDCODE version equal to the
    ID's major version."""
    env, tap = await tap_powered(dut)

    # ID over APB
    ident = await env.read(REG["ID"])
    failures = id_field_errors("ID over APB", ident)
    id_major = (ident >> 4) & 0xF

    # IDCODE selected by Test-Logic-Reset, then by the instruction
    failures += idcode_field_errors("DR after power-up", await tap.dr(32), id_major)
    captured = await tap.ir(IR_IDCODE)
    if captured != IR_CAPTURE:
        failures.append("IR capture %#x, expected %#x" % (captured, IR_CAPTURE))
    failures += idcode_field_errors("IDCODE", await tap.idcode(), id_major)

    # ID over REG_ACCESS
    failures += id_field_errors("ID over the TAP", await tap.read(REG["ID"]))
    tap_env.cover_instruction("IDCODE")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_id_fields")


# =============================================================================
# Register access
# =============================================================================
async def register_checks(env, tap):
    failures = []
    if await tap.read(REG["ID"]) != ID_VALUE:
        failures.append("ID over the TAP")
    config = await tap.read(REG["CONFIG"])
    if config != await env.read(REG["CONFIG"]) or not (config >> 18) & 1:
        failures.append("CONFIG over the TAP %#x" % config)

    await tap.write(REG["CTRL"], 0xFFFFFFFF)
    if await env.read(REG["CTRL"]) != 3:
        failures.append("CTRL after a TAP write: %#x" % await env.read(REG["CTRL"]))
    await env.write(REG["CTRL"], 0)
    await env.write(REG["BUDGET"], 0x123)
    if await tap.read(REG["BUDGET"]) != 0x123:
        failures.append("BUDGET written over APB reads %#x over the TAP" %
                        await tap.read(REG["BUDGET"]))
    await tap.write(REG["BUDGET"], 0xABCDE456)
    if await env.read(REG["BUDGET"]) != 0x456:
        failures.append("BUDGET after a TAP write %#x" % await env.read(REG["BUDGET"]))
    await env.write(REG["BUDGET"], 0xFFF)

    # refused accesses set ERROR in the capture, the next access clears it
    capture = await tap.access(REG["ID"], 0, write=True)
    if not capture.error:
        failures.append("write of ID over the TAP not refused: %r" % capture)
    capture = await tap.access(0x038)
    if not capture.error:
        failures.append("read of an unmapped address not refused: %r" % capture)
    capture = await tap.access(REG["ID"])
    if capture.error or capture.data != ID_VALUE or capture.upper:
        failures.append("read after a refused access: %r" % capture)

    # four Run-Test/Idle cycles between the update and the next capture
    await tap.ir(IR_REG_ACCESS)
    await tap.scan_bits(bits_of(reg_word(REG["CONFIG"], start=True), REG_DR_W))
    await tap.walk([0, 0, 0])
    capture = tap_env.Capture(value_of(await tap.scan_bits([0] * REG_DR_W)))
    if not capture.ready or capture.data != config:
        failures.append("capture after four Run-Test/Idle cycles: %r" % capture)

    # W1C and a command over the TAP
    await tap.write(REG["ERROR"], 0x1F)
    await tap.write(REG["CMD"], 9)
    if not (await tap.read(REG["ERROR"])) & ERR_CMD:
        failures.append("unknown opcode over the TAP did not set ERROR.CMD")
    await tap.write(REG["ERROR"], ERR_CMD)
    if (await env.read(REG["ERROR"])) & ERR_CMD:
        failures.append("ERROR.CMD not cleared by a TAP write of one")
    return failures


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_registers(dut):
    """REG_ACCESS reads, writes and refused accesses at 50 MHz."""
    env, tap = await tap_powered(dut)
    failures = await register_checks(env, tap)
    tap_env.cover_event("tck_fast")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_registers")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def tap_slow_clock(dut):
    """The same register accesses and a LOAD with tck at 2.5 MHz."""
    env, tap = await tap_powered(dut, period_ns=SLOW_NS, seed=2)
    failures = []
    if await tap.idcode() != IDCODE:
        failures.append("IDCODE at the slow rate")
    failures += await register_checks(env, tap)
    await tap.write(REG["CMD"], OPC["LOAD"])
    status = await tap_wait_idle(tap)
    if not status & hmb_env.ST_REPAIR_DONE or status & hmb_env.ST_LOAD_ERROR:
        failures.append("LOAD over the TAP: STATUS %#x" % status)
    tap_env.cover_event("tck_slow")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_slow_clock")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_microcode_readback(dut):
    """UC_OPS and UC_CTRL words written over the TAP read back over the TAP,
    while APB reads the same words at the same time (4.1)."""
    env, tap = await tap_powered(dut)
    rng = random.Random("tap microcode")
    words = {}
    for element in range(16):
        for base, fields in ((REG["UC_OPS"], 0xFFFFFFFF), (REG["UC_CTRL"], 0x00FF07FF)):
            value = rng.getrandbits(32)
            await tap.write(base + 8 * element, value)
            words[base + 8 * element] = value & fields

    apb_reads = []

    async def apb_reader():
        for _ in range(4):
            for addr in sorted(words):
                apb_reads.append((addr, await env.read(addr)))

    task = cocotb.start_soon(apb_reader())
    failures = []
    for addr in sorted(words, reverse=True):
        got = await tap.read(addr)
        if got != words[addr]:
            failures.append("%#05x reads %#010x over the TAP, wrote %#010x" % (addr, got, words[addr]))
    await task
    for addr, got in apb_reads:
        if got != words[addr]:
            failures.append("%#05x reads %#010x over APB, wrote %#010x" % (addr, got, words[addr]))
    assert not failures, "\n".join(failures[:20] + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_microcode_readback")


# =============================================================================
# Runs through the TAP alone
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def tap_full_test(dut):
    """A TEST started, watched and read out through the TAP alone."""
    env, tap = await tap_powered(dut)
    program = program_of("march_c")
    collars = [0, 2]
    faults = {2: [fault("SA0", 33, 4)]}
    await env.load_faults(2, faults[2])
    want = {}
    for cid in collars:
        fails, _, _ = hmb_env.expected_result(env.descs[cid], program, faults.get(cid, []))
        want[cid] = FAIL if fails else PASS
    apb_before = len(env.cmd_writes)

    for element, (ops, ctrl) in enumerate(encode_program(program)):
        if ops or ctrl:
            await tap.write(REG["UC_OPS"] + 8 * element, ops)
            await tap.write(REG["UC_CTRL"] + 8 * element, ctrl)
    await tap.write(REG["ENABLE"], sum(1 << c for c in collars))
    await tap.write(REG["IRQ"], 1)
    await tap.write(REG["CMD"], OPC["TEST"])
    await tap_wait_idle(tap)
    failures = []
    word = await tap.read(REG["MEM_STATUS"])
    for cid in collars:
        got = (word >> (4 * cid)) & 0xF
        if got != want[cid]:
            failures.append("collar %d %s over the TAP, model %s" % (
                cid, STATUS_NAME[got] if got < 7 else got, STATUS_NAME[want[cid]]))
    counts = (await tap.read(REG["CNT_PASS"]), await tap.read(REG["CNT_FAIL"]))
    expected = (list(want.values()).count(PASS), list(want.values()).count(FAIL))
    if counts != expected:
        failures.append("CNT_PASS, CNT_FAIL %r, model %r" % (counts, expected))
    if not (await tap.read(REG["IRQ"])) & 1:
        failures.append("IRQ.DONE not set")
    if len(env.cmd_writes) != apb_before:
        failures.append("a command went over APB")
    tap_env.cover_event("full_test")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_full_test")


def log_entry(cid, item):
    """Fail log entry words of one model fail."""
    words = [cid | item.elem << 8 | item.op << 12 | item.loop << 16,
             item.row | item.col << 16]
    words += [(item.bits >> (32 * w)) & 0xFFFFFFFF for w in range(4)]
    words.append((item.bits >> 128) & 0xFFFF)
    return words


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def tap_fail_log(dut):
    """A DIAG run with fails, its fail log dumped through the TAP."""
    env, tap = await tap_powered(dut)
    cid = 0
    desc = env.descs[cid]
    program = program_of("march_c")
    faults = [fault("SA0", 3, 1), fault("SA1", 9, 5)]
    fails = hmb_env.FaultyMemory(desc, faults).run(program)
    assert 0 < len(fails) < 128
    await env.load_faults(cid, faults)
    await env.load_program(program)
    await env.enable([cid])
    failures = []

    await tap.write(FLOG_CTRL, 0)
    await tap.write(REG["CMD"], OPC["DIAG"])
    await tap_wait_idle(tap)
    status = (await tap.read(REG["MEM_STATUS"])) & 0xF
    if status != FAIL:
        failures.append("DIAG status %s" % (STATUS_NAME[status] if status < 7 else status))
    flog = await tap.read(FLOG_STATUS)
    count, dropped = flog & 0xFF, flog >> 16
    if (count, dropped) != (len(fails), 0):
        failures.append("FLOG_STATUS COUNT %d DROPPED %d, model %d fails" % (
            count, dropped, len(fails)))
    await tap.write(FLOG_PTR, 0)
    for index, item in enumerate(fails[:count]):
        got = [await tap.read(FLOG_DATA + 4 * w) for w in range(7)]
        want = log_entry(cid, item)
        if got != want:
            failures.append("entry %d: %s, model %s" % (
                index, " ".join("%x" % w for w in got), " ".join("%x" % w for w in want)))
            break
    if await tap.read(FLOG_PTR) != count:
        failures.append("FLOG_PTR %d after the dump of %d entries" % (
            await tap.read(FLOG_PTR), count))
    beyond = [await tap.read(FLOG_DATA + 4 * w) for w in range(7)]
    if any(beyond):
        failures.append("entry at COUNT reads %r" % beyond)
    tap_env.cover_event("flog_dump")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_fail_log")


# =============================================================================
# APB and TAP together
# =============================================================================
async def watch_done(env, falls):
    dut = env.dut
    last = int(dut.repair_done.value)
    while True:
        await FallingEdge(dut.clk)
        now = int(dut.repair_done.value)
        if last and not now:
            falls.append(env.cycle)
        last = now


async def tap_write_then(tap, env, addr, data, offset):
    """Start a TAP write and return `offset` clk cycles after its scan enters
    Exit1-DR, which is 1.5 tck periods before Update-DR acts; the scan task is
    returned for joining."""
    tap.on_exit1.clear()
    task = cocotb.start_soon(tap.scan_reg(addr, data, write=True, start=True))
    await tap.on_exit1.wait()
    for _ in range(offset):
        await RisingEdge(env.dut.clk)
    return task


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def tap_contention(dut):
    """APB and TAP writes to one register and to CMD close together: each
    access completes and APB goes first in a shared cycle (4.1)."""
    env, tap = await tap_powered(dut)
    failures = []
    tap_value, apb_value = 0x5A5, 0x3C3

    outcomes = []
    for offset in range(0, 40, 2):
        await env.write(REG["BUDGET"], 0xFFF)
        task = await tap_write_then(tap, env, REG["BUDGET"], tap_value, offset)
        _, error = await apb_pin_write(env, REG["BUDGET"], apb_value)
        await task
        capture = await tap_result(tap)
        final = await env.read(REG["BUDGET"])
        if error or capture.error:
            failures.append("offset %d: pslverr %d, TAP error %d" % (offset, error, capture.error))
        outcomes.append(final)
    env.log.info("BUDGET after TAP then APB by offset: %s",
                 " ".join("%x" % v for v in outcomes))
    if not monotone(outcomes, tap_value, apb_value) or outcomes[0] != tap_value \
            or outcomes[-1] != apb_value:
        failures.append("BUDGET by APB offset %s, expected TAP value then APB value" %
                        " ".join("%x" % v for v in outcomes))
    tap_env.cover_event("same_register")

    # CMD: exactly one command runs, the other is refused
    await env.write(REG["BUDGET"], 0xFFF)
    program = program_of("march_c")
    await env.load_program(program)
    await env.enable([0])
    falls = []
    cocotb.start_soon(watch_done(env, falls))
    ran = []
    for offset in (0, 4, 8, 12, 14, 16, 18, 22, 30, 40):
        await env.write(REG["ERROR"], 0x1F)
        env.clear_ops()
        env.monitor_on = True
        before = len(falls)
        task = await tap_write_then(tap, env, REG["CMD"], OPC["LOAD"], offset)
        _, error = await apb_pin_write(env, REG["CMD"], OPC["TEST"])
        await task
        capture = await tap_result(tap)
        await env.wait_idle()
        env.monitor_on = False
        test_ran = bool(env.ops[0])
        load_ran = len(falls) > before
        error_reg = await env.read(REG["ERROR"])
        if test_ran == load_ran or not error_reg & ERR_CMD or error or capture.error:
            failures.append("CMD offset %d: TEST ran %d, LOAD ran %d, ERROR %#x, "
                            "pslverr %d, TAP error %d" % (offset, test_ran, load_ran,
                                                          error_reg, error, capture.error))
        ran.append("TEST" if test_ran else "LOAD")
        env.log.info("CMD offset %d: %s ran", offset, ran[-1])
    env.log.info("command run by offset: %s", " ".join(ran))
    if not monotone(ran, "TEST", "LOAD") or ran[0] != "TEST":
        failures.append("commands by APB offset %r" % ran)
    tap_env.cover_event("same_cmd")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_contention")


# =============================================================================
# Resets
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_resets(dut):
    """trst_n in Shift-DR, trst_n and rst_n each alone with an access in
    flight, and accesses right after each reset."""
    env, tap = await tap_powered(dut)
    failures = []
    budget = REG["BUDGET"]

    # trst_n in Shift-DR of a START write: nothing is written
    await env.write(budget, 0x0AA)
    await tap.ir(IR_REG_ACCESS)
    await tap.walk([1, 0, 0])
    word = reg_word(budget, 0x777, write=True, start=True)
    for bit in bits_of(word, 30):
        await tap.step(0, bit)
    await Timer(FAST_NS, unit="ns")
    if not int(dut.tdo_en.value):
        failures.append("tdo_en low in Shift-DR (monitor state %s)" % tap.state)
    await tap.trst()
    if int(dut.tdo_en.value):
        failures.append("tdo_en high after trst_n in Shift-DR")
    if await tap.dr(32) != IDCODE:
        failures.append("no IDCODE right after trst_n")
    await ClockCycles(dut.clk, 20)
    if await env.read(budget) != 0x0AA:
        failures.append("BUDGET %#x after trst_n in Shift-DR" % await env.read(budget))
    tap_env.cover_event("trst_shift_dr")

    # trst_n alone after Update-DR with tck stopped: the clk side finishes
    await tap.scan_reg(budget, 0x0EE, write=True, start=True)
    await ClockCycles(dut.clk, 30)
    await tap.trst()
    capture = await tap.scan_reg()
    if capture.raw != 1 << 32:
        failures.append("result not cleared by trst_n: %r" % capture)
    if await env.read(budget) != 0x0EE:
        failures.append("BUDGET %#x, the access before trst_n was lost" % await env.read(budget))
    if await tap.read(budget) != 0x0EE:
        failures.append("TAP read after trst_n")
    tap_env.cover_event("trst_access")

    # rst_n alone with a TAP write in flight: pending while rst_n is low, so a
    # second START is ignored, then refused with ERROR after the reset and
    # never served
    await env.write(budget, 0x0AA)
    task = await tap_write_then(tap, env, budget, 0x0BB, 0)
    dut.rst_n.value = 0
    await task
    during = [await tap.scan_reg(budget, 0x0CC, write=True, start=True), await tap.scan_reg()]
    if any(c.ready for c in during):
        failures.append("READY while rst_n is low with an access in flight: %r" % during)
    first = await release_reset(env, budget)
    if first != 0xFFF:
        failures.append("first read after rst_n: BUDGET %#x" % first)
    await env.power_on()
    capture = await tap_result(tap)
    if capture.raw != 1 << 32 | 1 << 33:
        failures.append("access in flight over rst_n not refused: %r" % capture)
    if await env.read(budget) != 0xFFF:
        failures.append("TAP request served after rst_n: BUDGET %#x" % await env.read(budget))
    await tap.write(budget, 0x0CC)
    if await env.read(budget) != 0x0CC:
        failures.append("TAP write after the refusal: BUDGET %#x" % await env.read(budget))
    await tap.to_reset()
    capture = await tap.scan_reg()
    if capture.raw != 1 << 32:
        failures.append("result not cleared by Test-Logic-Reset: %r" % capture)
    await tap.write(budget, 0x0DD)
    if await env.read(budget) != 0x0DD:
        failures.append("TAP write after Test-Logic-Reset: BUDGET %#x" % await env.read(budget))
    tap_env.cover_event("rst_access")

    # a TAP write whose request rises in the first cycles after rst_n ends
    await env.write(budget, 0xFFF)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    task = cocotb.start_soon(tap.scan_reg(REG["CTRL"], 2, write=True, start=True))
    while tap.state != "EXIT1_DR":
        await RisingEdge(dut.clk)
    # Update-DR acts 1.5 tck periods after Exit1-DR, here 15 clk cycles
    await ClockCycles(dut.clk, 13)
    first = await release_reset(env, REG["ID"])
    if first != ID_VALUE:
        failures.append("first read after rst_n: ID %#x" % first)
    await task
    capture = await tap_result(tap)
    await env.power_on()
    ctrl = await env.read(REG["CTRL"])
    if capture.error or ctrl != 2:
        failures.append("TAP write right after rst_n: %r, CTRL %#x" % (capture, ctrl))
    await env.write(REG["CTRL"], 0)
    tap_env.cover_event("rst_then_access")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_resets")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_power_on_request_high(dut):
    """Power-on with trst_n high throughout and the TAP request flop set
    high: Test-Logic-Reset alone clears the request, and the first accesses
    after it complete with the right data."""
    # Verilator's VPI does not apply a cocotb Force, so the flop is written
    # once. Nothing else writes it while tck is stopped and trst_n is high.
    request = dut.u_top.u_ctrl.g_tap.u_tap.u_cdc.req_tck_q
    request.value = 1
    env = Env(tap_env.TrstHeldHigh(dut))
    await env.start()
    await env.power_on()
    failures = []
    if int(request.value) != 1 or int(dut.trst_n.value) != 1:
        failures.append("request %d trst_n %d before Test-Logic-Reset" % (
            int(request.value), int(dut.trst_n.value)))

    tap = await Tap(dut).start()
    await tap.reset_by_tms()
    capture = await tap.scan_reg()
    if capture.raw != 1 << 32:
        failures.append("capture after Test-Logic-Reset: %r" % capture)
    got = await tap.read(REG["ID"])
    if got != ID_VALUE:
        failures.append("first TAP read: ID %#x, expected %#x" % (got, ID_VALUE))
    await tap.write(REG["BUDGET"], 0x2C5)
    if await env.read(REG["BUDGET"]) != 0x2C5:
        failures.append("TAP write after Test-Logic-Reset: BUDGET %#x" %
                        await env.read(REG["BUDGET"]))
    if await tap.read(REG["BUDGET"]) != 0x2C5:
        failures.append("TAP read of BUDGET after the write")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_power_on_request_high")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_reset_mid_march(dut):
    """trst_n alone while a march runs and APB reads go on, then a TAP read in
    the first scan after it; the clk side is untouched."""
    env, tap = await tap_powered(dut)
    program = program_of("march_c")
    # the 1K-word memory keeps the march running past the TAP read
    collars = [3, 6]
    failures = []
    await env.load_program(program)
    await env.enable(collars)
    env.clear_ops()
    env.monitor_on = True
    await env.command("TEST")
    await ClockCycles(dut.clk, 100)

    # APB reads before, during and after the trst_n pulse
    pulse = cocotb.start_soon(tap.trst())
    reads = 0
    while not pulse.done():
        value = await env.read(REG["ID"])
        reads += 1
        if value != ID_VALUE:
            failures.append("APB read of ID %#x during trst_n" % value)
    await pulse
    status = await tap.read(REG["STATUS"])
    if not status & ST_BUSY:
        failures.append("TAP read right after trst_n: STATUS %#x in mid-march" % status)
    if await env.read(REG["STATUS"]) & ST_BUSY == 0:
        failures.append("the march ended too early to overlap trst_n")
    tap_env.cover_event("trst_mid_march")

    await env.wait_idle()
    env.monitor_on = False
    for cid in collars:
        desc = env.descs[cid]
        errors = hmb_env.compare_ops(cid, desc, hmb_env.expand(program, desc), env.ops[cid],
                                     env.dw)
        failures += errors[:3]
        got = await env.mem_status(cid)
        if got != PASS:
            failures.append("collar %d %s after trst_n in mid-march" % (
                cid, STATUS_NAME[got] if got < 7 else got))
    error = await env.read(REG["ERROR"])
    if error:
        failures.append("ERROR %#x after trst_n in mid-march" % error)
    env.log.info("%d APB reads during the trst_n pulse", reads)
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_reset_mid_march")


# =============================================================================
# TAP_EN = 0
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_absent(dut):
    """No TAP: tdo and tdo_en stay low and REG_ACCESS changes nothing."""
    env, tap = await tap_powered(dut, absent=True)
    failures = []
    if await env.read(REG["ID"]) != ID_VALUE:
        failures.append("ID over APB")
    config = await env.read(REG["CONFIG"])
    if (config >> 18) & 1:
        failures.append("CONFIG.TAP_EN set: %#x" % config)
    got = await tap.dr(32)
    if got:
        failures.append("IDCODE scan returned %#x" % got)
    await tap.scan_reg(REG["CTRL"], 3, write=True, start=True)
    await tap.scan_reg()
    await ClockCycles(dut.clk, 20)
    if await env.read(REG["CTRL"]):
        failures.append("a TAP write reached CTRL")
    program = program_of("march_c")
    await env.run("TEST", [0], program)
    if await env.mem_status(0) != PASS:
        failures.append("TEST on collar 0: %s" % STATUS_NAME[await env.mem_status(0)])
    tap_env.cover_event("option_absent")
    assert not failures, "\n".join(failures + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_absent")


# =============================================================================
# RRF_CMD refusal over the TAP
# =============================================================================
# TAP scans are slow, so a few of the APB cases on one collar
TAP_LIMIT_COLLAR = 5
TAP_LIMIT_CASES = ["below both", "row at rows", "invalid beyond", "column far",
                   "between as column", "cleared"]


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def tap_rrf_cmd_beyond_memory(dut):
    """RRF_CMD writes at, below and beyond the rows and width over the TAP:
    a refusal sets ERROR.CMD and leaves the word, with no ERROR in the
    capture, and the next accepted write takes effect."""
    from test_commands import RrfLimits, rrf_limit_cases

    env, tap = await tap_powered(dut)
    limits = RrfLimits(env.descs)
    failures = []
    cases = {case[0]: case for case in rrf_limit_cases(env.descs, [TAP_LIMIT_COLLAR])}
    for name in TAP_LIMIT_CASES:
        label, cid, fields, flags = cases["collar %d %s" % (TAP_LIMIT_COLLAR, name)]
        word, refused = limits.expect(cid, fields, flags)
        await env.write(REG["ERROR"], 0x1F)
        for i in range(4):
            await tap.write(REG["RRF_DATA"] + 4 * i, fields[2 * i] | fields[2 * i + 1] << 16)
        await tap.write(REG["RRF_FLAGS"], flags)
        await tap.write(REG["RRF_ADDR"], cid)
        capture = await tap.access(REG["RRF_CMD"], 2, write=True)
        if capture.error or capture.data:
            failures.append("%s: RRF_CMD write captured %r" % (label, capture))
        error = await tap.read(REG["ERROR"])
        # read back over APB, which is faster than the TAP
        _, got_fields, got_flags = await env.rrf_read(cid)
        failures += RrfLimits.errors("TAP " + label, refused, error, word, got_fields,
                                     got_flags)
    env.log.info("RRF_CMD writes over the TAP: %d accepted, %d refused",
                 limits.accepts, limits.refusals)
    assert limits.accepts and limits.refusals
    assert not failures, "\n".join(failures[:20] + tap.violations)
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_rrf_cmd_beyond_memory")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "tap_instructions",
    "tap_id_fields",
    "tap_registers",
    "tap_slow_clock",
    "tap_microcode_readback",
    "tap_full_test",
    "tap_fail_log",
    "tap_contention",
    "tap_resets",
    "tap_power_on_request_high",
    "tap_reset_mid_march",
    "tap_rrf_cmd_beyond_memory",
]

SOURCES = ["dv/tb/hmb_tb_pkg.sv", "dv/tb/hmb_sram_model.sv", "dv/tb/hmb_efuse_model.sv",
           "dv/tb/hmb_tb_top.sv"]

# HMB_SVA=0 leaves the assertion checkers out, for diagnosis only
SVA = os.environ.get("HMB_SVA", "1") != "0"
SUFFIX = "" if SVA else "_nosva"
CHECKERS = ["rtl/hmb_sva.f"] if SVA else []

# The same simulators as test_top.py and test_fuse.py
BUILDS = {
    "test": ("top_test" + SUFFIX, ["rtl/hmb_test.f"] + CHECKERS, {}),
    "options_off": ("top_options_off" + SUFFIX, ["rtl/hmb_test.f"] + CHECKERS,
                    {"FAIL_LOG_EN": 0, "FUSE_EN": 0, "TAP_EN": 0}),
}


def build(key):
    name, file_lists, parameters = BUILDS[key]
    hmb_env.sim_build(name, "hmb_tb_top", SOURCES, file_lists, parameters)
    return name


def check_result(name, testcase, result):
    total, failed = result
    log = hmb_env.sim_log(name, testcase)
    assert total == 1, "%s did not run\n%s" % (testcase, hmb_env.failure_text(log))
    assert failed == 0, "%s failed\n%s" % (testcase, hmb_env.failure_text(log))


@pytest.fixture(scope="module")
def results(request):
    """Build once and run the selected tests in parallel simulators."""
    selected = [item.callspec.params["testcase"] for item in request.session.items
                if item.module.__name__ == __name__ and hasattr(item, "callspec")]
    if not selected:
        return {}
    name = build("test")
    seed = int(os.environ.get("HMB_SEED", "1"))
    return hmb_env.sim_run_many(name, "hmb_tb_top", "test_tap", selected, seed)


@pytest.mark.parametrize("testcase", TESTS)
def test_tap(results, testcase):
    check_result(BUILDS["test"][0], testcase, results[testcase])


def test_tap_absent():
    name = build("options_off")
    seed = int(os.environ.get("HMB_SEED", "1"))
    check_result(name, "tap_absent",
                 hmb_env.sim_run(name, "hmb_tb_top", "test_tap", "tap_absent", seed))
