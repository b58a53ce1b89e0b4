# =============================================================================
# test_status_timing.py : BUSY, IRQ.DONE, ERROR.CMD and STOPPED timing
# =============================================================================

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import diag_env
import hmb_env
import known_issues
from diag_env import FLOG
from hmb_env import (CTRL_IRQ_EN, ERR_CMD, FAIL, IRREPARABLE, NOT_TESTED, OPC, PASS,
                     REG, ST_BUSY, ST_RRF_READY, ST_REPAIR_DONE, ST_STOPPED,
                     STATUS_NAME, Env, compare_ops, expand, expected_result, fault,
                     final_checks, pin_transfer, powered, program_of)
from hmb_model import diag as diag_model

WATCHDOG_US = 2000
IRQ_DONE = 1
CTRL_ABORT_STOP = 1

# Cycle convention of every case: cycle n runs from rising edge n to rising
# edge n + 1 and is sampled at its falling edge. A write is "in cycle t" when
# its APB access completes in t (pready high with penable), as t0 of
# interface 6.5. The register file takes a transfer in the cycle before it
# completes (interface 5.1), so a read with one wait state returns the
# register as it was in the cycle before pready, and a CMD write completing
# in t is judged against BUSY in t - 1.

# a short march, 16 words at distance 0
SHORT_COLLAR = 0

# a march that outlasts every refused write
LONG_COLLAR = 6

# first-batch start, interface 6.5
BATCH_OVERHEAD = 6
ENABLE_SETTLE = 12

# opcodes refused by the register file while BUSY, and those the text also
# lists as passed on to the scheduler
REFUSED_AT_WRITE = ["TEST", "REPAIR", "DIAG", "LOAD", "FUSE_SENSE", "FUSE_PROG"]
PASSED_ON_WHILE_BUSY = [OPC["RESUME"], 0, 9, 15]
PASSED_ON_IDLE = [0, 9, 15, OPC["RESUME"], OPC["ABORT"]]

# five single cells on distinct rows and IOs of a memory with four spares,
# so the fifth is one pivot over the spares (interface 10.2)
PIVOT_COLLAR = 5
PIVOT_CELLS = [(3, 1), (9, 5), (15, 9), (21, 13), (27, 17)]

# two stuck cells of the longest round trip, read 18 cycles apart in the
# first read element, so the second read is issued before the first fail
# can return and its fail arrives after the slot has stopped issuing
DIAG_COLLAR = 11
DIAG_CELLS = [(2, 3), (11, 5)]
DIAG_STOP_N = 1


# =============================================================================
# Pins and timed transfers
# =============================================================================
class Pins:
    """rst_n, busy, irq and repair_done of every cycle."""

    def __init__(self, env):
        self.env = env
        self.at = {}
        cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            self.at[self.env.cycle] = (int(dut.rst_n.value), int(dut.busy.value),
                                       int(dut.irq.value), int(dut.repair_done.value))

    def busy(self, cycle):
        return self.at[cycle][1]

    def irq(self, cycle):
        return self.at[cycle][2]

    def done(self, cycle):
        return self.at[cycle][3]

    def trace(self, first, last):
        """busy/irq of cycles first to last, for messages."""
        return " ".join("%d:%d%d" % (cycle, self.busy(cycle), self.irq(cycle))
                        for cycle in range(first, last + 1) if cycle in self.at)


async def settled(env, cycle):
    """Wait until the sample of cycle is stored."""
    while env.cycle <= cycle:
        await FallingEdge(env.dut.clk)


async def busy_fall(env, pins, after, limit=400000):
    """First cycle after cycle after with busy low."""
    cycle = after + 1
    while True:
        while cycle < env.cycle:
            if not pins.busy(cycle):
                return cycle
            cycle += 1
        assert env.cycle - after < limit, "busy still high %d cycles after cycle %d" % (
            limit, after)
        await FallingEdge(env.dut.clk)


async def falling_at(env, cycle):
    """Wait for the falling edge of cycle, which must lie ahead."""
    while True:
        await FallingEdge(env.dut.clk)
        if env.cycle >= cycle:
            break
    assert env.cycle == cycle, "cycle %d had passed (now %d)" % (cycle, env.cycle)


async def write_done_at(env, addr, data, done):
    """APB write placed to complete in cycle done."""
    await falling_at(env, done - 2)
    _, error, waits, cycle = await pin_transfer(env, addr, write=True, data=data)
    assert cycle == done, "write of %#x completed in cycle %d, not %d (%d wait states)" % (
        addr, cycle, done, waits)
    return error


async def write_now(env, addr, data):
    """APB write with its setup in the next settled cycle; returns
    (completion cycle, PSLVERR)."""
    await FallingEdge(env.dut.clk)
    _, error, _, cycle = await pin_transfer(env, addr, write=True, data=data)
    return cycle, error


async def read_taken(env, addr):
    """APB read right after the current transfer; returns (value, PSLVERR,
    cycle of the take). Fails when the read has other than one wait state,
    because the take cycle is then not known from the pins."""
    value, error, waits, cycle = await pin_transfer(env, addr)
    assert waits == 1, "read of %#x with %d wait states" % (addr, waits)
    return value, error, cycle - 1


async def read_take_at(env, addr, take):
    """APB read taken by the register file in cycle take."""
    await falling_at(env, take - 1)
    return await read_taken(env, addr)


async def clear_flags(env):
    await env.write(REG["ERROR"], 0x1F)
    await env.write(REG["IRQ"], IRQ_DONE)


async def prepare_short(env):
    """March C on the short collar, with the batch settled."""
    await env.load_program(program_of("march_c"))
    await env.enable([SHORT_COLLAR])
    await ClockCycles(env.dut.clk, ENABLE_SETTLE)


def edge_errors(pins, label, t0, end, irq=True, rise=True):
    """busy high from the write cycle t0 to end - 1 and low in end, and irq
    low from t0 to end and high in end + 1. With rise, busy and irq are
    also low in t0 - 1."""
    errors = []
    if rise and pins.busy(t0 - 1):
        errors.append("%s: busy high in cycle %d, before the write completes" % (
            label, t0 - 1))
    low = [cycle for cycle in range(t0, end) if not pins.busy(cycle)]
    if low:
        errors.append("%s: busy low in cycles %s, from the write cycle %d to the end "
                      "(%s)" % (label, low[:4], t0, pins.trace(t0 - 1, t0 + 2)))
    if irq:
        early = [cycle for cycle in range(t0 - 1 if rise else t0, end + 1) if pins.irq(cycle)]
        if early:
            errors.append("%s: irq high in cycles %s, up to the fall of busy in %d" % (
                label, early[:4], end))
        if not pins.irq(end + 1):
            errors.append("%s: irq low in cycle %d, the cycle after busy falls (%s)" % (
                label, end + 1, pins.trace(end - 2, end + 3)))
    return errors


# =============================================================================
# 1 busy port against STATUS.BUSY
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def busy_port_is_status(dut):
    """STATUS polled back to back over a TEST, a LOAD and an unknown opcode,
    each run three times with the polls shifted by one cycle, so every cycle
    from the second after the write to past the end is read at least once.
    Each read is compared with the busy port in its take cycle, the cycle
    before pready. The first read after the CMD write is taken in t0 + 2,
    so busy in t0 and t0 + 1 is left to the port checks of the other
    cases."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    await prepare_short(env)
    failures = []
    for opcode in ("TEST", "LOAD", 9):
        offsets = set()
        ends = set()
        for phase in range(3):
            await clear_flags(env)
            await ClockCycles(dut.clk, 4)
            t0, error = await write_now(env, REG["CMD"], OPC.get(opcode, opcode))
            hmb_env.cover_command(OPC.get(opcode, opcode), False)
            assert not error, "CMD write got PSLVERR"
            await falling_at(env, t0 + 1 + phase)
            reads = []
            low = 0
            while low < 3:
                value, error, take = await read_taken(env, REG["STATUS"])
                reads.append((take, value))
                low = low + 1 if not value & ST_BUSY else 0
                assert take - t0 < 20000, "STATUS BUSY still set"
            await settled(env, reads[-1][0])
            end = await busy_fall(env, pins, t0)
            ends.add(end - t0)
            for take, value in reads:
                offsets.add(take - t0)
                if bool(value & ST_BUSY) != bool(pins.busy(take)):
                    failures.append("%s phase %d: STATUS.BUSY %d, busy port %d in cycle "
                                    "t0 + %d" % (opcode, phase, value & ST_BUSY,
                                                 pins.busy(take), take - t0))
        if len(ends) != 1:
            failures.append("%s: the end moved between runs (%s)" % (opcode, sorted(ends)))
        last = min(ends) + 1
        missing = sorted(set(range(2, last + 1)) - offsets)
        if missing:
            failures.append("%s: cycles t0 + %s never read" % (opcode, missing[:8]))
        env.log.info("%s: %d cycles read, busy falls in t0 + %s", opcode, len(offsets),
                     sorted(ends))
    await env.wait_idle()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("busy_port_is_status")


# =============================================================================
# 2 Accepted command
# =============================================================================
async def accepted_run(env, pins, label, opcode, before=None, rise=True):
    """One command with busy and irq checked in every cycle, in the write
    cycle too with rise; before, when given, writes a microcode element
    right before CMD so that the command is held. Returns (t0, end, errors)."""
    await clear_flags(env)
    env.clear_ops()
    env.monitor_on = True
    await ClockCycles(env.dut.clk, ENABLE_SETTLE)
    if before is not None:
        _, error = await write_now(env, *before)
        assert not error, "%s: microcode write got PSLVERR" % label
        _, error, _, t0 = await pin_transfer(env, REG["CMD"], write=True, data=OPC[opcode])
    else:
        t0, error = await write_now(env, REG["CMD"], OPC[opcode])
    hmb_env.cover_command(OPC[opcode], False)
    errors = ["%s: CMD write got PSLVERR" % label] if error else []
    end = await busy_fall(env, pins, t0)
    await settled(env, end + 5)
    env.monitor_on = False
    errors += edge_errors(pins, label, t0, end, rise=rise)
    if not all(pins.irq(cycle) for cycle in range(end + 1, end + 6)):
        errors.append("%s: irq not held after the end (%s)" % (label, pins.trace(end, end + 5)))
    if await env.read(REG["ERROR"]):
        errors.append("%s: ERROR %#x" % (label, await env.read(REG["ERROR"])))
    if not (await env.read(REG["IRQ"])) & IRQ_DONE:
        errors.append("%s: IRQ.DONE clear after the end" % label)
    return t0, end, errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def accepted_edges(dut):
    """A TEST of the short collar, the same TEST held behind a microcode
    write, and a LOAD: busy is low in t0 - 1 and rises in the write cycle
    t0 (the cycle its access completes with pready), also for the held
    TEST, and irq (IRQ.DONE) rises in the cycle after busy falls."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    await prepare_short(env)
    program = program_of("march_c")
    desc = env.descs[SHORT_COLLAR]
    plan = expand(program, desc)
    last = len(program) - 1
    _, ctrl = hmb_env.encode_words(program)[last]
    failures = []
    cases = [("TEST", "TEST", None),
             ("TEST held by UC_CTRL", "TEST", (REG["UC_CTRL"] + 8 * last, ctrl)),
             ("LOAD", "LOAD", None)]
    for label, opcode, before in cases:
        t0, end, errors = await accepted_run(env, pins, label, opcode, before)
        failures += errors
        if opcode == "TEST":
            failures += ["%s: %s" % (label, line) for line in
                         compare_ops(SHORT_COLLAR, desc, plan, env.ops[SHORT_COLLAR], env.dw)[:3]]
            status = await env.mem_status(SHORT_COLLAR)
            hmb_env.cover_status(status, "TEST")
            if status != PASS:
                failures.append("%s: collar %d %s" % (label, SHORT_COLLAR, STATUS_NAME[status]))
        else:
            low = [cycle for cycle in range(t0 + 1, end) if not pins.done(cycle)]
            if not low or not pins.done(end):
                failures.append("%s: repair_done low in %d cycles, %d at the end" % (
                    label, len(low), pins.done(end)))
        env.log.info("%s: written in %d, busy falls in t0 + %d", label, t0, end - t0)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("accepted_edges")


# =============================================================================
# 3 Refused while busy
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def refused_while_busy(dut):
    """Commands written during a long march: ERROR.CMD set in an ERROR read
    taken two cycles after the write (the cycle its access completes), busy
    high in every cycle and the march and its end unchanged against an
    undisturbed run. The text lists RESUME and unknown opcodes both as
    refused for BUSY, which sets ERROR.CMD from the cycle after the write,
    and as passed on, which sets it two cycles after. The read taken two
    cycles after the write is the first that can follow it on one port, so
    both readings expect ERROR.CMD set there."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    program = program_of("march_c")
    desc = env.descs[LONG_COLLAR]
    plan = expand(program, desc)
    await env.load_program(program)
    await env.enable([LONG_COLLAR])
    failures = []

    # undisturbed run
    t0, end, errors = await accepted_run(env, pins, "reference", "TEST", rise=False)
    failures += errors
    length = end - t0

    # the same run with every refused write
    await clear_flags(env)
    env.clear_ops()
    env.monitor_on = True
    await ClockCycles(dut.clk, ENABLE_SETTLE)
    t0, _ = await write_now(env, REG["CMD"], OPC["TEST"])
    await ClockCycles(dut.clk, 40)
    writes = [OPC[name] for name in REFUSED_AT_WRITE] + PASSED_ON_WHILE_BUSY
    for opcode in writes:
        await env.write(REG["ERROR"], 0x1F)
        cycle, error = await write_now(env, REG["CMD"], opcode)
        hmb_env.cover_command(opcode, True)
        if error:
            failures.append("opcode %d while busy: CMD write got PSLVERR" % opcode)
        value, _, take = await read_take_at(env, REG["ERROR"], cycle + 2)
        if not value & ERR_CMD:
            failures.append("opcode %d written in %d while busy: ERROR.CMD clear in cycle "
                            "write + %d (ERROR %#x)" % (opcode, cycle, take - cycle, value))
        if value & ~ERR_CMD:
            failures.append("opcode %d while busy: ERROR %#x" % (opcode, value))
        if not pins.busy(take):
            failures.append("opcode %d: the march ended before its check" % opcode)
    hmb_env.cover_event("cmd_while_busy")
    end = await busy_fall(env, pins, t0)
    await settled(env, end + 2)
    env.monitor_on = False
    if end - t0 != length:
        failures.append("busy fell %d cycles after the write, %d without the refused writes"
                        % (end - t0, length))
    if not pins.irq(end + 1) or any(pins.irq(cycle) for cycle in range(t0, end + 1)):
        failures.append("irq does not rise in the cycle after busy falls in %d (%s)" % (
            end, pins.trace(end - 2, end + 2)))
    low = [cycle for cycle in range(t0 + 1, end) if not pins.done(cycle)]
    if low:
        failures.append("repair_done low in cycles %s, so a refused LOAD started" % low[:4])
    failures += compare_ops(LONG_COLLAR, desc, plan, env.ops[LONG_COLLAR], env.dw)[:3]
    status = await env.mem_status(LONG_COLLAR)
    hmb_env.cover_status(status, "TEST")
    if status != PASS or await env.read(REG["CNT_PASS"]) != 1:
        failures.append("collar %d %s after the march" % (LONG_COLLAR, STATUS_NAME[status]))
    assert not failures, "\n".join(failures[:20])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage("refused_while_busy")


async def first_idle_read(env, pins):
    """Completion cycle, from t0, of the first STATUS read with BUSY clear
    after a TEST of the short collar. STATUS is polled back to back in three
    runs with the polls shifted by one cycle, so every completion from
    t0 + 3 on is read. Returns (that offset, busy fall offset, errors)."""
    reads = {}
    ends = set()
    errors = []
    for phase in range(3):
        await clear_flags(env)
        await ClockCycles(env.dut.clk, ENABLE_SETTLE)
        t0, error = await write_now(env, REG["CMD"], OPC["TEST"])
        hmb_env.cover_command(OPC["TEST"], False)
        if error:
            errors.append("reference %d: CMD write got PSLVERR" % phase)
        await falling_at(env, t0 + 1 + phase)
        low = 0
        while low < 2:
            value, _, _, cycle = await pin_transfer(env, REG["STATUS"])
            reads.setdefault(cycle - t0, set()).add(bool(value & ST_BUSY))
            low = low + 1 if not value & ST_BUSY else 0
            assert cycle - t0 < 20000, "STATUS BUSY still set"
        end = await busy_fall(env, pins, t0)
        ends.add(end - t0)
    if len(ends) != 1:
        errors.append("reference: the end moved between runs (%s)" % sorted(ends))
    mixed = sorted(number for number, values in reads.items() if len(values) > 1)
    if mixed:
        errors.append("reference: BUSY read both ways in t0 + %s" % mixed[:4])
    offset = min(number for number, values in reads.items() if False in values)
    late = sorted(number for number, values in reads.items()
                  if number > offset and True in values)
    if late:
        errors.append("reference: BUSY clear in a read completing in t0 + %d, set again "
                      "in t0 + %s" % (offset, late[:4]))
    missing = sorted(set(range(3, offset)) - set(reads))
    if missing:
        errors.append("reference: completions in t0 + %s never read" % missing[:8])
    env.log.info("reference: first STATUS read with BUSY clear completes in t0 + %d, "
                 "busy falls in t0 + %s", offset, sorted(ends))
    return offset, min(ends), errors


async def command_at_end(dut, label, offset, accepted, reads=False):
    """A TEST written offset cycles after the end of a running TEST on the
    short collar, as found in undisturbed runs of the same TEST. The end is
    the fall of the busy port, or with reads the completion of the first
    STATUS read with BUSY clear."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    await prepare_short(env)
    desc = env.descs[SHORT_COLLAR]
    plan = expand(program_of("march_c"), desc)
    failures = []
    if reads:
        base, length, errors = await first_idle_read(env, pins)
    else:
        t0, end, errors = await accepted_run(env, pins, "reference", "TEST", rise=False)
        base = length = end - t0
    failures += errors

    await clear_flags(env)
    env.clear_ops()
    env.monitor_on = True
    await ClockCycles(dut.clk, ENABLE_SETTLE)
    t0, _ = await write_now(env, REG["CMD"], OPC["TEST"])
    second = t0 + base + offset
    error = await write_done_at(env, REG["CMD"], OPC["TEST"], second)
    hmb_env.cover_command(OPC["TEST"], not accepted)
    value, _, take = await read_taken(env, REG["ERROR"])
    end = await busy_fall(env, pins, t0)
    if error:
        failures.append("%s: CMD write got PSLVERR" % label)
    assert end == t0 + length, "%s: the first TEST ended in t0 + %d, reference t0 + %d" % (
        label, end - t0, length)
    if accepted:
        if value & ERR_CMD:
            failures.append("%s: TEST written in %d, busy low from %d: ERROR.CMD set in "
                            "cycle write + %d" % (label, second, end, take - second))
        await env.write(REG["IRQ"], IRQ_DONE)
        next_end = await busy_fall(env, pins, second)
        await settled(env, next_end + 2)
        failures += edge_errors(pins, label, second, next_end, irq=False)
        if pins.irq(next_end) or not pins.irq(next_end + 1):
            failures.append("%s: irq does not rise in the cycle after the second TEST "
                            "ends in %d (%s)" % (label, next_end,
                                                 pins.trace(next_end - 1, next_end + 2)))
        ops = env.ops[SHORT_COLLAR]
        failures += ["%s: %s" % (label, line) for line in
                     compare_ops(SHORT_COLLAR, desc, plan, ops[:len(plan)], env.dw)[:2]]
        failures += ["%s, second TEST: %s" % (label, line) for line in
                     compare_ops(SHORT_COLLAR, desc, plan, ops[len(plan):], env.dw)[:2]]
    else:
        if not value & ERR_CMD:
            failures.append("%s: TEST written in %d, busy low from %d: ERROR.CMD clear in "
                            "cycle write + %d" % (label, second, end, take - second))
        await ClockCycles(dut.clk, 2 * length)
        await settled(env, end + 2 * length)
        high = [cycle for cycle in range(end, end + 2 * length) if pins.busy(cycle)]
        if high:
            failures.append("%s: busy high again in cycles %s, so the TEST started" % (
                label, high[:4]))
        ops = env.ops[SHORT_COLLAR]
        if len(ops) != len(plan):
            failures.append("%s: %d OPs at the port, one march has %d" % (
                label, len(ops), len(plan)))
    env.monitor_on = False
    status = await env.mem_status(SHORT_COLLAR)
    if status != PASS:
        failures.append("%s: collar %d %s" % (label, SHORT_COLLAR, STATUS_NAME[status]))
    env.log.info("%s: second TEST written in t0 + %d, first end t0 + %d", label,
                 second - t0, end - t0)
    assert not failures, "\n".join(failures[:20])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def command_in_last_busy_cycle(dut):
    """A TEST whose access completes in the last cycle with busy high at the
    end of a TEST is refused: ERROR.CMD set in the first ERROR read after
    it, busy low from the end on and no OP after the first march."""
    await command_at_end(dut, "last busy cycle", -1, False)
    hmb_env.export_coverage("command_in_last_busy_cycle")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def command_in_first_idle_cycle(dut):
    """A TEST whose access completes in the cycle busy falls at the end of a
    TEST is refused, because it is judged against BUSY in the cycle before,
    which is still set. busy stays low from the end on."""
    await command_at_end(dut, "first idle cycle", 0, False)
    hmb_env.export_coverage("command_in_first_idle_cycle")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def command_at_first_idle_read(dut):
    """A TEST whose access completes in the first cycle in which a STATUS
    read completing in that cycle returns BUSY clear at the end of a TEST is
    accepted: no ERROR.CMD, busy from its write cycle to its end, irq in
    the cycle after and both marches at the port."""
    await command_at_end(dut, "first idle read", 0, True, reads=True)
    hmb_env.export_coverage("command_at_first_idle_read")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def command_before_first_idle_read(dut):
    """A TEST whose access completes one cycle before the first STATUS read
    with BUSY clear at the end of a TEST is refused: ERROR.CMD, busy low
    from the end on and no OP after the first march."""
    await command_at_end(dut, "before first idle read", -1, False, reads=True)
    hmb_env.export_coverage("command_before_first_idle_read")


# =============================================================================
# 4 Passed on and refused while idle
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def refused_when_idle(dut):
    """Unknown opcodes, RESUME while not stopped and ABORT while idle: busy
    high in exactly the write cycle (t0, its pready cycle) and low from
    t0 - 1 to t0 + 7 otherwise, ERROR.CMD set in ERROR reads taken in
    t0 + 2 and t0 + 3 and never set by ABORT. Each opcode is written twice,
    once for each ERROR read. A read taken in t0 + 1 cannot follow the
    write on one port, so that ERROR.CMD is still clear in t0 + 1 is not
    checked."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    failures = []
    irq_seen = {}
    for opcode in PASSED_ON_IDLE:
        for gap in (0, 1):
            await clear_flags(env)
            await ClockCycles(dut.clk, 4)
            t0, error = await write_now(env, REG["CMD"], opcode)
            hmb_env.cover_command(opcode, False)
            value, _, take = await read_take_at(env, REG["ERROR"], t0 + 2 + gap)
            status = await env.status()
            await settled(env, t0 + 8)
            label = "opcode %d, ERROR read in t0 + %d" % (opcode, take - t0)
            if error:
                failures.append("%s: CMD write got PSLVERR" % label)
            want = [0, 1, 0, 0, 0, 0, 0, 0, 0]
            seen = [pins.busy(t0 + offset) for offset in range(-1, 8)]
            if seen != want:
                failures.append("%s: busy in t0 - 1 .. t0 + 7 is %s, expected %s" % (
                    label, seen, want))
            cmd = opcode != OPC["ABORT"]
            if bool(value & ERR_CMD) != cmd:
                failures.append("%s: ERROR %#x, ERROR.CMD expected %s" % (
                    label, value, "set" if cmd else "clear"))
            if status & ST_BUSY:
                failures.append("%s: STATUS %#x afterwards" % (label, status))
            irq_seen[opcode] = [offset for offset in range(8) if pins.irq(t0 + offset)]
    # Whether a refused command sets IRQ.DONE is not stated, so it is only logged
    env.log.info("irq after the refused opcodes (cycles after the write): %s", irq_seen)
    print("REFUSED_IRQ %s" % " ".join("%d:%s" % (opcode, offsets[:1] or "-")
                                      for opcode, offsets in irq_seen.items()))
    assert not failures, "\n".join(failures[:20])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage("refused_when_idle")


# =============================================================================
# 5 Power-on
# =============================================================================
def release_cycle(pins, after=0):
    """First cycle after cycle after with rst_n high and rst_n low before it."""
    cycles = sorted(cycle for cycle in pins.at if cycle > after)
    for previous, cycle in zip(cycles, cycles[1:]):
        if not pins.at[previous][0] and pins.at[cycle][0]:
            return cycle
    raise AssertionError("no release of rst_n after cycle %d" % after)


def load_end(pins, after):
    """First cycle after cycle after with repair_done high. The load end is
    taken as the cycle in which repair_done rises after a passing check
    (interface 11.3)."""
    for cycle in sorted(pins.at):
        if cycle > after and pins.done(cycle):
            return cycle
    return None


def power_on_errors(pins, label, release, end):
    """busy high in every reset cycle but the first few and from the release
    to the load end, low in end + 1."""
    errors = []
    # registers take their reset value on the first edge with rst_n low
    reset = [cycle for cycle in sorted(pins.at) if 3 < cycle < release
             and not pins.at[cycle][0] and not pins.at.get(cycle - 1, (1,))[0]]
    low = [cycle for cycle in reset if not pins.busy(cycle)]
    if low:
        errors.append("%s: busy low in reset cycles %s (STATUS resets to BUSY)" % (
            label, low[:4]))
    low = [cycle for cycle in range(release, end + 1) if not pins.busy(cycle)]
    if low:
        errors.append("%s: busy low in cycles %s of the power-on sequence, load end %d" % (
            label, low[:4], end))
    if pins.busy(end + 1):
        errors.append("%s: busy high in load end + 1 (%s)" % (
            label, pins.trace(end - 1, end + 3)))
    return errors


async def power_on_start(dut):
    """Reset with the pins watched from the first cycle; returns (env,
    pins, release cycle, errors)."""
    env = Env(dut)
    pins = Pins(env)
    await env.start()
    errors = []
    if not env.first_result[0] & ST_BUSY:
        errors.append("STATUS %#x in the first read after reset" % env.first_result[0])
    return env, pins, release_cycle(pins), errors


async def load_end_seen(env, release):
    """Wait for the falling edge of the first cycle with repair_done high."""
    while True:
        await FallingEdge(env.dut.clk)
        if int(env.dut.repair_done.value):
            return env.cycle
        assert env.cycle - release < 20000, "repair_done not reached"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_busy(dut):
    """busy falls one cycle after the power-on load ends (repair_done
    rises). After a second reset a LOAD written in load end + 1, the first
    cycle with busy low, is refused, because it is judged against BUSY in
    the load end, and busy stays low. It is placed from the load end of the
    first power-on, because it must be set up before repair_done rises."""
    env, pins, release, failures = await power_on_start(dut)
    end = await load_end_seen(env, release)
    await settled(env, end + 8)
    failures += power_on_errors(pins, "power-on", release, end)
    high = [cycle for cycle in range(end + 1, end + 8) if pins.busy(cycle)]
    if high:
        failures.append("power-on: busy high again in %s" % high[:4])
    span = end - release
    env.log.info("power-on: released in %d, load end %d", release, end)

    mark = env.cycle
    await env.reset()
    release = release_cycle(pins, mark)
    predicted = release + span
    error = await write_done_at(env, REG["CMD"], OPC["LOAD"], predicted + 1)
    hmb_env.cover_command(OPC["LOAD"], True)
    value, _, take = await read_taken(env, REG["ERROR"])
    await ClockCycles(dut.clk, 600)
    await settled(env, predicted + 600)
    end = load_end(pins, release)
    assert end == predicted, "second power-on: load end in %s, predicted %d from the first, " \
        "so the LOAD could not be placed" % (end, predicted)
    failures += power_on_errors(pins, "second power-on", release, end)
    if error:
        failures.append("LOAD in load end + 1 got PSLVERR")
    if not value & ERR_CMD:
        failures.append("LOAD written in load end + 1 (BUSY set in the load end): "
                        "ERROR.CMD clear in write + %d" % (take - end - 1))
    high = [cycle for cycle in range(end + 1, env.cycle) if pins.busy(cycle)]
    low = [cycle for cycle in range(end, env.cycle) if not pins.done(cycle)]
    if high or low:
        failures.append("LOAD in load end + 1 started: busy high in %s, repair_done low "
                        "in %s" % (high[:4], low[:4]))
    assert not failures, "\n".join(failures[:20])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage("power_on_busy")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_first_command(dut):
    """A LOAD whose access completes in load end + 2, the first write after
    power-on that is judged against BUSY clear, is accepted: busy low in
    load end + 1 and high from the write cycle to the end, repair_done
    falls and rises again, irq rises in the cycle after busy falls and no
    error."""
    env, pins, release, failures = await power_on_start(dut)
    _, error = await write_now(env, REG["CTRL"], CTRL_IRQ_EN)
    if error:
        failures.append("CTRL write during the power-on sequence got PSLVERR")
    end = await load_end_seen(env, release)
    _, error, _, t0 = await pin_transfer(env, REG["CMD"], write=True, data=OPC["LOAD"])
    hmb_env.cover_command(OPC["LOAD"], False)
    await env.write(REG["IRQ"], IRQ_DONE)
    cleared = env.cycle
    assert t0 == end + 2 and not error, "LOAD write completed in load end + %d, PSLVERR %d" % (
        t0 - end, error)
    load = await busy_fall(env, pins, t0, limit=4000)
    await settled(env, load + 2)
    failures += power_on_errors(pins, "power-on", release, end)
    failures += edge_errors(pins, "LOAD in load end + 2", t0, load, irq=False)
    if any(pins.irq(cycle) for cycle in range(cleared + 1, load + 1)) or \
            not pins.irq(load + 1):
        failures.append("LOAD in load end + 2: irq does not rise in cycle %d, the cycle "
                        "after busy falls (%s)" % (load + 1, pins.trace(load - 2, load + 2)))
    if all(pins.done(cycle) for cycle in range(t0 + 1, load)):
        failures.append("LOAD in load end + 2: repair_done never fell, so no load ran")
    error = await env.read(REG["ERROR"])
    status = await env.status()
    if error or status != ST_REPAIR_DONE | ST_RRF_READY:
        failures.append("LOAD in load end + 2: ERROR %#x STATUS %#x" % (error, status))
    env.log.info("power-on: released in %d, load end %d; LOAD %d..%d", release, end, t0, load)
    assert not failures, "\n".join(failures[:20])
    await env.write(REG["ERROR"], 0x1F)
    await final_checks(env)
    hmb_env.export_coverage("power_on_first_command")


# =============================================================================
# 6 CTRL.ABORT_STOP
# =============================================================================
def pivot_faults(desc):
    return [fault("SA1", desc.address(row, 0), io) for row, io in PIVOT_CELLS]


def pivot_read(desc, program):
    """Plan index of the read that fails the fifth distinct cell, the one
    over the spares."""
    plan = expand(program, desc)
    fails, _, _ = expected_result(desc, program, pivot_faults(desc))
    cycles = {op.cycle: index for index, op in enumerate(plan)}
    cells = []
    for item in fails:
        for io in range(desc.width):
            if item.bits >> io & 1 and (item.row, io) not in cells:
                cells.append((item.row, io))
                if len(cells) == desc.spare_rows + desc.spare_cols + 1:
                    return cycles[item.cycle]
    raise AssertionError("fewer cells than spares plus one")


def latest_ctrl_write(desc, program, index):
    """Cycle, from t0, of the latest CTRL write that the early abort must
    see. The read of the fifth cell is sampled in cycle port and its data
    returns in port + read_lat, so RA1 detects the early abort no earlier
    than that cycle, which is the cycle after a write completing in
    port + read_lat - 1."""
    port = BATCH_OVERHEAD + desc.distance + expand(program, desc)[index].cycle
    return port + desc.read_lat - 1


async def abort_stop_run(env, label, before, change=None):
    """REPAIR of the pivot collar with CTRL.ABORT_STOP at before, and with
    a CTRL write of change completing at its latest cycle that must still
    reach the early abort. Returns (OPs seen, errors)."""
    desc = env.descs[PIVOT_COLLAR]
    program = program_of("march_c")
    plan = expand(program, desc)
    index = pivot_read(desc, program)
    errors = []
    await env.rrf_write(PIVOT_COLLAR, [0] * 8)
    await env.run("LOAD", [])
    await env.write(REG["CTRL"], CTRL_IRQ_EN | before)
    await env.write(REG["ENABLE"], 0)
    await env.write(REG["ENABLE"], 1 << PIVOT_COLLAR)
    await ClockCycles(env.dut.clk, ENABLE_SETTLE)
    env.clear_ops()
    env.monitor_on = True
    t0, _ = await write_now(env, REG["CMD"], OPC["REPAIR"])
    hmb_env.cover_command(OPC["REPAIR"], False)
    first = t0 + BATCH_OVERHEAD + desc.distance
    if change is not None:
        error = await write_done_at(env, REG["CTRL"], CTRL_IRQ_EN | change,
                                    t0 + latest_ctrl_write(desc, program, index))
        if error:
            errors.append("%s: CTRL write while busy got PSLVERR" % label)
    await env.wait_idle()
    env.monitor_on = False
    await env.write(REG["CTRL"], CTRL_IRQ_EN)
    seen = env.ops[PIVOT_COLLAR]
    if not seen or seen[0].cycle != first:
        errors.append("%s: first OP in t0 + %s, interface 6.5 gives t0 + %d" % (
            label, seen[0].cycle - t0 if seen else None, first - t0))
    status = await env.mem_status(PIVOT_COLLAR)
    hmb_env.cover_status(status, "REPAIR")
    if status != IRREPARABLE:
        errors.append("%s: collar %d %s" % (label, PIVOT_COLLAR, STATUS_NAME[status]))
    if len(seen) <= index:
        errors.append("%s: %d OPs, the fifth cell is read by OP %d" % (label, len(seen), index))
    elif compare_ops(PIVOT_COLLAR, desc, plan[:len(seen)], seen, env.dw):
        errors.append("%s: the OPs issued differ from the plan" % label)
    env.log.info("%s: %d of %d OPs, fifth cell at OP %d", label, len(seen), len(plan), index)
    return seen, errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_stop_timing(dut):
    """A memory one pivot over its spares under REPAIR: CTRL.ABORT_STOP clear
    lets the march run to its end and set stops it early, both from before
    the command and from a CTRL write completing in the cycle before the
    data of the read that makes the fifth cell returns, the latest write
    that must still reach the early abort. The threshold itself is not
    checked, because no cycle of the early abort is specified."""
    env = await powered(dut, irq=True)
    await env.load_program(program_of("march_c"))
    await env.clear_faults()
    await env.load_faults(PIVOT_COLLAR, pivot_faults(env.descs[PIVOT_COLLAR]))
    plan = expand(program_of("march_c"), env.descs[PIVOT_COLLAR])
    failures = []
    runs = [("clear throughout", 0, None, True),
            ("set before the command", CTRL_ABORT_STOP, None, False),
            ("set by the latest write", 0, CTRL_ABORT_STOP, False),
            ("cleared by the latest write", CTRL_ABORT_STOP, 0, True)]
    for label, before, change, full in runs:
        seen, errors = await abort_stop_run(env, label, before, change)
        failures += errors
        if full and len(seen) != len(plan):
            failures.append("%s: %d OPs, the march has %d" % (label, len(seen), len(plan)))
        if not full and len(seen) >= len(plan):
            failures.append("%s: the whole march ran (%d OPs)" % (label, len(seen)))
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("abort_stop_timing")


# =============================================================================
# 7 DIAG stop, RESUME and FLOG_DATA
# =============================================================================
def diag_faults(desc):
    return [fault("SA1", desc.address(row, 0), io) for row, io in DIAG_CELLS]


async def flog_probe(env, pins, entry_word, errors, limit=4000):
    """FLOG_DATA[0] read back to back until one is served; every refused read
    must come with busy high, and the first served one must return word 0
    of the last entry of the stop. Returns the cycle it was taken."""
    refused = 0
    start = env.cycle
    # the APB master releases the bus on the edge after its last transfer
    await FallingEdge(env.dut.clk)
    while True:
        value, error, waits, cycle = await pin_transfer(env, FLOG["DATA"])
        take = cycle - waits
        if not error:
            break
        refused += 1
        if value:
            errors.append("refused FLOG_DATA read returned %#x" % value)
        await settled(env, take)
        if not pins.busy(take):
            errors.append("FLOG_DATA refused in cycle %d with busy low" % take)
        assert env.cycle - start < limit, "no FLOG_DATA read served"
    if not refused:
        errors.append("the first FLOG_DATA read of the run was served")
    if value != entry_word:
        errors.append("first FLOG_DATA[0] served (cycle %d) reads %#x, the last entry of "
                      "the stop holds %#x" % (take, value, entry_word))
    diag_env.cover_diag_event("dump_refused_running")
    return take


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def diag_stop_status(dut):
    """DIAG with STOP_N 1 on the longest round trip. FLOG_DATA[0] of the last
    entry the first stop must hold is polled from the start: refused with
    PSLVERR while running, and the first read served (STOPPED) already
    returns that entry. Then STATUS, the log against the model, RESUME
    (STOPPED clear, log empty, FLOG_DATA refused again) and every later
    stop. The cycle in which RESUME clears STOPPED is not specified, so
    STATUS is taken five cycles after the write."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    desc = env.descs[DIAG_COLLAR]
    program = program_of("march_c")
    faults = {DIAG_COLLAR: diag_faults(desc)}
    runs, _ = diag_model.diag_memories(env.descs, [DIAG_COLLAR], program, faults)
    run = runs[0]
    errors = []
    await diag_env.load_diag_faults(env, faults)
    await env.write(FLOG["CTRL"], DIAG_STOP_N)
    await env.load_program(program)
    await env.enable([DIAG_COLLAR])
    value, error = await diag_env.raw_access(env, FLOG["DATA"])
    if error:
        errors.append("FLOG_DATA read while idle got PSLVERR")
    diag_env.cover_diag_event("dump_served_idle")
    await ClockCycles(dut.clk, ENABLE_SETTLE)
    env.clear_ops()
    env.monitor_on = True
    t0, _ = await write_now(env, REG["CMD"], OPC["DIAG"])
    hmb_env.cover_command(OPC["DIAG"], False)
    await env.write(FLOG["PTR"], 1)

    # first stop
    want = diag_model.entry_words(run.entries[1])[0]
    take = await flog_probe(env, pins, want, errors)
    status = await env.status()
    count, _, _ = await diag_env.flog_status(env)
    resume = len(env.ops[DIAG_COLLAR])
    stops = [(DIAG_COLLAR, resume)]
    image = diag_model.predict_logs(runs, stops)[0]
    if status & (ST_BUSY | ST_STOPPED) != ST_BUSY | ST_STOPPED:
        errors.append("STATUS %#x after the first served FLOG_DATA read" % status)
    if count != len(image.entries):
        errors.append("COUNT %d at the first stop, model %d" % (count, len(image.entries)))
    log = await diag_env.read_log(env, errors, "stop 0")
    logs = [log]
    if len(env.ops[DIAG_COLLAR]) != resume:
        errors.append("OPs issued while stopped")
    diag_env.cover_diag_event("dump_served_stopped")
    env.log.info("first stop: FLOG_DATA served in t0 + %d, resume at OP %d", take - t0, resume)

    # resume and later stops
    while True:
        await env.write(REG["ERROR"], 0x1F)
        cycle, _ = await write_now(env, REG["CMD"], OPC["RESUME"])
        hmb_env.cover_command(OPC["RESUME"], True)
        value, _, _ = await read_taken(env, REG["ERROR"])
        await falling_at(env, cycle + 4)
        status, _, _ = await read_taken(env, REG["STATUS"])
        count, _, _ = await diag_env.flog_status(env)
        data, refused = await diag_env.raw_access(env, FLOG["DATA"])
        label = "RESUME %d" % len(logs)
        if value & ERR_CMD:
            errors.append("%s: ERROR.CMD set" % label)
        if status & ST_STOPPED or not status & ST_BUSY:
            errors.append("%s: STATUS %#x five cycles after the write" % (label, status))
        if count:
            errors.append("%s: COUNT %d, RESUME clears the log" % (label, count))
        if not refused or data:
            errors.append("%s: FLOG_DATA read while running: PSLVERR %d, data %#x" % (
                label, refused, data))
        diag_env.cover_diag_event("resume_while_stopped")
        while True:
            status = await env.status()
            if status & ST_STOPPED or not status & ST_BUSY:
                break
            await ClockCycles(dut.clk, 8)
        if not status & ST_BUSY:
            break
        stops.append((DIAG_COLLAR, len(env.ops[DIAG_COLLAR])))
        logs.append(await diag_env.read_log(env, errors, "stop %d" % (len(logs))))
    end = await busy_fall(env, pins, t0)
    env.monitor_on = False
    final = await diag_env.read_log(env, errors, "end")

    # against the model
    errors += diag_model.check_stops(runs, DIAG_STOP_N, stops)
    images = diag_model.predict_logs(runs, stops)
    for number, (stop, log) in enumerate(zip(stops, logs)):
        errors += diag_model.compare_log("stop %d at OP %d" % (number, stop[1]),
                                         images[number], log.entries, log.dropped)
    errors += diag_model.compare_log("end", images[-1], final.entries, final.dropped)
    errors += diag_env.check_port(env, run, {resume for _, resume in stops},
                                  env.ops[DIAG_COLLAR])
    low = [cycle for cycle in range(t0, end) if not pins.busy(cycle)]
    if low:
        errors.append("busy low in cycles %s of the DIAG, written in %d" % (low[:4], t0))
    states = await env.all_status()
    for cid, state in enumerate(states):
        want = FAIL if cid == DIAG_COLLAR else NOT_TESTED
        if state != want:
            errors.append("collar %d %s after DIAG" % (cid, STATUS_NAME[state]))
    value, error = await diag_env.raw_access(env, FLOG["DATA"])
    if error:
        errors.append("FLOG_DATA read after the end got PSLVERR")
    env.log.info("DIAG: %d stops at %s", len(stops), [resume for _, resume in stops])
    assert not errors, "\n".join(errors[:20])
    await env.write(FLOG["CTRL"], 0)
    await env.clear_faults()
    await final_checks(env)
    hmb_env.export_coverage("diag_stop_status")
    diag_env.export_coverage("diag_stop_status")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "busy_port_is_status",
    "accepted_edges",
    "refused_while_busy",
    "command_in_last_busy_cycle",
    "command_in_first_idle_cycle",
    "command_at_first_idle_read",
    "command_before_first_idle_read",
    "refused_when_idle",
    "power_on_busy",
    "power_on_first_command",
    "abort_stop_timing",
    "diag_stop_status",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_status_timing(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_status_timing_stimulus():
    """The pivot cells make the memory irreparable in the model with the
    fifth cell over the spares, read late enough for the CTRL write to be
    placed after the CMD write, and the DIAG cells give a first stop whose
    last entry is the second cell, read before the first fail can return."""
    descs = hmb_env.build_descriptors("test")
    program = program_of("march_c")

    desc = descs[PIVOT_COLLAR]
    assert desc.spare_rows + desc.spare_cols + 1 == len(PIVOT_CELLS)
    assert len({row for row, _ in PIVOT_CELLS}) == len({io for _, io in PIVOT_CELLS}) == 5
    _, cells, solution = expected_result(desc, program, pivot_faults(desc))
    assert len(cells) == 5 and not solution.repairable
    index = pivot_read(desc, program)
    assert BATCH_OVERHEAD + desc.distance + expand(program, desc)[index].cycle > 8
    # the CTRL write must complete at least three cycles after the CMD write
    assert latest_ctrl_write(desc, program, index) >= 3

    desc = descs[DIAG_COLLAR]
    runs, _ = diag_model.diag_memories(descs, [DIAG_COLLAR], program,
                                       {DIAG_COLLAR: diag_faults(desc)})
    run = runs[0]
    plan = run.plan
    first, second = run.fail_ops[:2]
    gap = plan[second].cycle - plan[first].cycle
    assert gap < diag_model.first_return(desc)
    window = run.window(0, DIAG_STOP_N)
    later = [number for number in run.fail_ops[2:] if plan[number].cycle <= window.last_issue]
    assert window.nth_op == first and window.required and not later
    for resume in range(second + 1, len(plan)):
        if plan[resume - 1].cycle > window.last_issue:
            break
        image = diag_model.predict_logs(runs, [(DIAG_COLLAR, resume)])[0]
        assert image.entries == run.entries[:2]
    assert diag_model.entry_words(run.entries[1])[0] != 0
    assert OPC["RESUME"] in PASSED_ON_WHILE_BUSY and OPC["ABORT"] in PASSED_ON_IDLE
