# =============================================================================
# test_busy_edges.py : command acceptance at the edges of BUSY
# =============================================================================

import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

import diag_env
import hmb_env
import known_issues
from diag_env import FLOG
from hmb_env import (CTRL_IRQ_EN, ERR_CMD, FAIL, IRREPARABLE, NOT_TESTED, OPC,
                     PASS, REG, ST_BUSY, ST_REPAIR_DONE, ST_RRF_READY, ST_STOPPED,
                     STATUS_NAME, Env, compare_ops, encode_words, expand, expected_result,
                     fault, final_checks, parse, pin_transfer, powered, program_of)
from hmb_model import diag as diag_model
from tap_env import Tap, monotone, tap_result
from test_status_timing import (CTRL_ABORT_STOP, ENABLE_SETTLE, PIVOT_COLLAR, SHORT_COLLAR,
                                Pins, accepted_run, busy_fall, clear_flags, edge_errors,
                                falling_at, load_end, load_end_seen, pivot_faults, pivot_read,
                                prepare_short, read_take_at, read_taken, release_cycle,
                                settled, write_done_at, write_now)

WATCHDOG_US = 4000
TAP_NS = 20
IRQ_DONE = 1

# March C ends with any(r0) in element 6; turning it descending changes the
# port order of the last 16 reads of the short collar and nothing else
LAST_ELEMENT = 6

# longest hold of a command behind a microcode write, interface 5.1
HOLD_LIMIT = 4

# ERROR reads taken from t0 + 2, the first take after a CMD write on one port,
# to the cycle after the longest hold
ERROR_PROBES = range(2, 2 + HOLD_LIMIT)

# overhead limit from the CMD write to the first OP, interface 6.5
OVERHEAD_LIMIT = 16

# a program that breaks the looping-pause rule of interface 7.2 through
# element 2, and runs once element 2 no longer loops
LOOP_NOTATION = "{up(w0); pause(0); pause(0); up(r0)}"
LOOP_ELEMENT = 2

FAULT_CELL = (3, 1)

# clk cycles from the TAP's Exit1-DR to the APB setup phase, across the
# cycle (about 22) in which the TAP write completes
SWEEP_OFFSETS = range(10, 34)

# collar 5 reads its fifth pivot cell (SA1) in the first read element, and
# collar 6 its first fail of nine SA0 pivot cells in the second
LATE_COLLAR = 6
LATE_CELLS = [(3, 1), (9, 5), (15, 9), (21, 13), (27, 17), (33, 21), (39, 25), (45, 29),
              (51, 2)]
CTRL_CHANGE = 1500

# CMD values that interface 5.1 gives no command
UNDEFINED_OPCODES = range(10, 16)

# unknown opcode written this many cycles into a TEST of the short collar
BUSY_WRITE = 20

# one SA1 cell of the short collar, which fails four reads of March C, and
# a stop on every fail
STOP_CELL = (3, 1)
STOP_N = 1

# cycles a stopped slot must stay without OPs after a refused RESUME
QUIET_LIMIT = 200


# =============================================================================
# Shared steps
# =============================================================================
def programs():
    """March C and the same program with its last element descending."""
    old = program_of("march_c")
    new = program_of("march_c")
    new[LAST_ELEMENT].down = True
    return old, new


def looping(chained):
    program = parse(LOOP_NOTATION)
    program[1].loop_en = True
    program[1].loop_to = 0
    program[1].loop_count = 1
    if chained:
        program[LOOP_ELEMENT].loop_en = True
        program[LOOP_ELEMENT].loop_to = LOOP_ELEMENT
        program[LOOP_ELEMENT].loop_count = 1
    return program


def last_ctrl(program):
    _, ctrl = encode_words(program)[LAST_ELEMENT]
    return REG["UC_CTRL"] + 8 * LAST_ELEMENT, ctrl


def ops_match(env, plan):
    return not compare_ops(SHORT_COLLAR, env.descs[SHORT_COLLAR], plan,
                           env.ops[SHORT_COLLAR], env.dw)


def is_prefix(env, plan):
    seen = env.ops[SHORT_COLLAR]
    return len(seen) <= len(plan) and not compare_ops(
        SHORT_COLLAR, env.descs[SHORT_COLLAR], plan[:len(seen)], seen, env.dw)


async def tap_started(tap, env, addr, data):
    """Start a TAP write; returns (scan task, cycle in which it enters
    Exit1-DR)."""
    tap.on_exit1.clear()
    task = cocotb.start_soon(tap.scan_reg(addr, data, write=True, start=True))
    await tap.on_exit1.wait()
    return task, env.cycle


async def tap_powered(dut):
    env = await powered(dut, irq=True)
    pins = Pins(env)
    tap = await Tap(dut, TAP_NS).start()
    return env, pins, tap


def wait_errors(label, presented, done, tap_done):
    """An APB write whose access phase starts in presented completes in the
    next cycle, but a CMD write waits in the cycle after the TAP command's
    write completes in tap_done."""
    want = presented + 1
    if want == tap_done + 1:
        want += 1
    if done == want:
        return []
    return ["%s: APB write presented in T%+d completes in T%+d, expected T%+d" % (
        label, presented - tap_done, done - tap_done, want - tap_done)]


def first_high(pins, after, last):
    for cycle in range(after, last + 1):
        if pins.busy(cycle):
            return cycle
    return None


# =============================================================================
# 1 TAP and APB commands in adjacent cycles
# =============================================================================
async def race(env, pins, tap, tap_opcode, offset):
    """A TAP CMD write and an APB TEST whose setup phase comes offset clk
    cycles after the TAP scan enters Exit1-DR. Returns the observations."""
    dut = env.dut
    await clear_flags(env)
    await ClockCycles(dut.clk, 8)
    before = await env.mem_status(SHORT_COLLAR)
    env.clear_ops()
    env.monitor_on = True
    task, mark = await tap_started(tap, env, REG["CMD"], tap_opcode)
    apb = None
    value = 0
    if offset is not None:
        for _ in range(offset):
            await RisingEdge(dut.clk)
        _, error, waits, cycle = await pin_transfer(env, REG["CMD"], write=True,
                                                    data=OPC["TEST"])
        hmb_env.cover_command(OPC["TEST"], False)
        value, _, _ = await read_taken(env, REG["ERROR"])
        apb = (cycle, error, cycle - waits)
    await task
    capture = await tap_result(tap)
    await ClockCycles(dut.clk, 40)
    await env.wait_idle()
    quiet = env.cycle
    await ClockCycles(dut.clk, 8)
    await settled(env, quiet + 4)
    env.monitor_on = False
    return dict(mark=mark, apb=apb, error_after=value, capture=capture, before=before,
                error=await env.read(REG["ERROR"]), irq=await env.read(REG["IRQ"]),
                status=await env.mem_status(SHORT_COLLAR), quiet=quiet)


async def tap_latency(env, pins, tap, opcode):
    """Cycles from Exit1-DR to the completion of a TAP CMD write alone,
    seen as the rise of busy."""
    seen = await race(env, pins, tap, opcode, None)
    rise = first_high(pins, seen["mark"], seen["quiet"])
    assert rise is not None, "TAP CMD %d alone: busy never rose" % opcode
    return rise - seen["mark"]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_abort_beside_apb_test(dut):
    """An ABORT over the TAP and a TEST over APB, with the APB write moved
    one cycle at a time across the cycle T in which the TAP write completes
    (the busy pulse of the ABORT alone). The APB write completes in the
    cycle after its access phase starts, except that a CMD write waits in
    T + 1, so one whose access phase starts in T completes in T + 2. With
    the APB write completing in cycle c: c <= T runs the TEST first, so the
    ABORT ends it (NOT_TESTED, no ERROR.CMD, irq in the cycle after busy
    falls), and c >= T + 2 runs the whole TEST after the ignored ABORT,
    which sets no IRQ.DONE. A TEST completing in T + 1 would be judged
    against the one-cycle BUSY of the ABORT and refused, with no IRQ.DONE."""
    env, pins, tap = await tap_powered(dut)
    await prepare_short(env)
    plan = expand(program_of("march_c"), env.descs[SHORT_COLLAR])
    failures = []
    latency = await tap_latency(env, pins, tap, OPC["ABORT"])
    deltas, offers = set(), set()
    for offset in range(max(0, latency - 7), latency + 4):
        seen = await race(env, pins, tap, OPC["ABORT"], offset)
        apb, error, presented = seen["apb"]
        tap_done = seen["mark"] + latency
        delta = apb - tap_done
        deltas.add(delta)
        offers.add(presented - tap_done)
        label = "TEST in T%+d" % delta
        if error or seen["capture"].error:
            failures.append("%s: PSLVERR %d, TAP ERROR %d" % (label, error,
                                                            seen["capture"].error))
        failures += wait_errors(label, presented, apb, tap_done)
        end = await busy_fall(env, pins, apb)
        trace = pins.trace(min(apb, tap_done) - 1, max(apb, tap_done) + 2)
        if delta <= 0:
            if pins.busy(apb - 1) or not all(pins.busy(c) for c in range(apb, end)):
                failures.append("%s: busy not high from the TEST write to its end (%s)" % (
                    label, trace))
            if seen["error_after"] & ERR_CMD or seen["error"]:
                failures.append("%s: ERROR %#x after the TEST, %#x at the end" % (
                    label, seen["error_after"], seen["error"]))
            if seen["status"] != NOT_TESTED or not is_prefix(env, plan) or \
                    len(env.ops[SHORT_COLLAR]) >= len(plan):
                failures.append("%s: the ABORT did not end the TEST: %s, %d OPs" % (
                    label, STATUS_NAME[seen["status"]], len(env.ops[SHORT_COLLAR])))
            if any(pins.irq(c) for c in range(apb, end + 1)) or not pins.irq(end + 1):
                failures.append("%s: irq not rising in the cycle after busy falls in %d "
                                "(%s)" % (label, end, pins.trace(end - 1, end + 2)))
        else:
            pulse = [pins.busy(c) for c in (tap_done - 1, tap_done, tap_done + 1)]
            if pulse != [0, 1, 0]:
                failures.append("%s: busy around the ABORT is %s (%s)" % (label, pulse, trace))
        if delta == 1:
            high = [c for c in range(apb, seen["quiet"]) if pins.busy(c)]
            rises = [c for c in range(seen["mark"], seen["quiet"]) if pins.irq(c)]
            if high or rises or not seen["error_after"] & ERR_CMD:
                failures.append("%s: busy high in %s, irq high in %s, ERROR %#x two "
                                "cycles after the write" % (label, high[:4], rises[:4],
                                                           seen["error_after"]))
            if env.ops[SHORT_COLLAR] or seen["status"] != seen["before"]:
                failures.append("%s: the refused TEST ran (%d OPs, %s)" % (
                    label, len(env.ops[SHORT_COLLAR]), STATUS_NAME[seen["status"]]))
        if delta >= 2:
            gap = [c for c in range(tap_done + 1, apb) if pins.busy(c)]
            if gap or not all(pins.busy(c) for c in range(apb, end)):
                failures.append("%s: busy not low before the TEST and high from its "
                                "write (%s)" % (label, trace))
            if seen["error_after"] & ERR_CMD or seen["error"]:
                failures.append("%s: ERROR %#x" % (label, seen["error"]))
            if seen["status"] != PASS or not ops_match(env, plan):
                failures.append("%s: TEST %s with %d OPs, the march has %d" % (
                    label, STATUS_NAME[seen["status"]], len(env.ops[SHORT_COLLAR]),
                    len(plan)))
            rises = [c for c in range(seen["mark"], end + 1) if pins.irq(c)]
            if rises or not pins.irq(end + 1):
                failures.append("%s: irq high in %s, %d in the cycle after busy falls" % (
                    label, rises[:4], pins.irq(end + 1)))
        env.log.info("%s: APB write presented in %d, done in %d, TAP write in %d, busy "
                     "falls in %d", label, presented, apb, tap_done, end)
    if {-1, 0} - deltas or 0 not in offers:
        failures.append("the sweep completed the TEST in T%s, presented it in T%s" % (
            sorted(deltas), sorted(offers)))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_abort_beside_apb_test")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_load_beside_apb_test(dut):
    """A LOAD over the TAP and a TEST over APB in adjacent cycles and in
    one shared take cycle. The write completing first runs, the other is
    refused with ERROR.CMD, and busy rises in the write cycle of the one
    that runs. A shared take cycle serves APB first, so the TEST runs when
    both writes would complete in T. A CMD write waits in T + 1, so an APB
    write whose access phase starts in T completes in T + 2 and the others
    in the cycle after their access phase starts."""
    env, pins, tap = await tap_powered(dut)
    await prepare_short(env)
    plan = expand(program_of("march_c"), env.descs[SHORT_COLLAR])
    failures = []
    latency = await tap_latency(env, pins, tap, OPC["LOAD"])
    deltas, offers = set(), set()
    for offset in range(max(0, latency - 6), latency + 3):
        seen = await race(env, pins, tap, OPC["LOAD"], offset)
        apb, error, presented = seen["apb"]
        tap_done = seen["mark"] + latency
        delta = apb - tap_done
        deltas.add(delta)
        offers.add(presented - tap_done)
        label = "TEST in T%+d" % delta
        winner = apb if delta <= 0 else tap_done
        rise = first_high(pins, seen["mark"], seen["quiet"])
        end = await busy_fall(env, pins, winner)
        done = [pins.done(c) for c in range(seen["mark"], seen["quiet"])]
        if error or seen["capture"].error:
            failures.append("%s: PSLVERR %d, TAP ERROR %d" % (label, error,
                                                            seen["capture"].error))
        failures += wait_errors(label, presented, apb, tap_done)
        if rise != winner:
            failures.append("%s: busy rises in %s, the %s write completes in %d" % (
                label, rise, "TEST" if delta <= 0 else "LOAD", winner))
        if not seen["error"] & ERR_CMD or seen["error"] & ~ERR_CMD:
            failures.append("%s: ERROR %#x at the end" % (label, seen["error"]))
        if delta <= 0:
            if seen["status"] != PASS or not ops_match(env, plan) or not all(done):
                failures.append("%s: TEST %s, %d OPs, repair_done fell %d times" % (
                    label, STATUS_NAME[seen["status"]], len(env.ops[SHORT_COLLAR]),
                    done.count(0)))
        else:
            if not seen["error_after"] & ERR_CMD:
                failures.append("%s: ERROR.CMD clear two cycles after the TEST write" % label)
            if env.ops[SHORT_COLLAR] or all(done):
                failures.append("%s: %d OPs, repair_done never fell" % (
                    label, len(env.ops[SHORT_COLLAR])))
        if not pins.irq(end + 1) or pins.irq(end):
            failures.append("%s: irq not rising in the cycle after busy falls in %d" % (
                label, end))
        env.log.info("%s (presented in T%+d): busy rises in %s, falls in %d", label,
                     presented - tap_done, rise, end)
    if {-1, 0} - deltas or 0 not in offers:
        failures.append("the sweep completed the TEST in T%s, presented it in T%s" % (
            sorted(deltas), sorted(offers)))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("tap_load_beside_apb_test")


# =============================================================================
# 2 Microcode write and command over the two ports
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def microcode_and_command_across_ports(dut):
    """The last element of March C turned descending by a UC_CTRL write over
    one port, and TEST written over the other, moved one cycle at a time
    across the microcode write. Either the microcode write is refused as
    idle-only and the old march runs, or it is taken and the march at the
    port is the new one, also when CMD follows it at once. The outcome
    switches once over the sweep."""
    env, pins, tap = await tap_powered(dut)
    await prepare_short(env)
    desc = env.descs[SHORT_COLLAR]
    old, new = programs()
    plans = {"old": expand(old, desc), "new": expand(new, desc)}
    addr, old_ctrl = last_ctrl(old)
    _, new_ctrl = last_ctrl(new)
    failures = []

    for order in ("TAP microcode, APB CMD", "APB microcode, TAP CMD"):
        outcomes = []
        for offset in SWEEP_OFFSETS:
            await env.write(addr, old_ctrl)
            await clear_flags(env)
            await ClockCycles(dut.clk, 12)
            env.clear_ops()
            env.monitor_on = True
            if order.startswith("TAP"):
                task, _ = await tap_started(tap, env, addr, new_ctrl)
                for _ in range(offset):
                    await RisingEdge(dut.clk)
                _, cmd_error, _, t0 = await pin_transfer(env, REG["CMD"], write=True,
                                                         data=OPC["TEST"])
                await task
                capture = await tap_result(tap)
                taken, other_error = not capture.error, cmd_error
            else:
                task, _ = await tap_started(tap, env, REG["CMD"], OPC["TEST"])
                for _ in range(offset):
                    await RisingEdge(dut.clk)
                _, uc_error, _, _ = await pin_transfer(env, addr, write=True, data=new_ctrl)
                await task
                capture = await tap_result(tap)
                taken, other_error = not uc_error, capture.error
                t0 = None
            hmb_env.cover_command(OPC["TEST"], False)
            await env.wait_idle()
            env.monitor_on = False
            label = "%s, offset %d" % (order, offset)
            stored = await env.read(addr)
            error = await env.read(REG["ERROR"])
            run = [key for key, plan in plans.items() if ops_match(env, plan)]
            want = "new" if taken else "old"
            if other_error or error or run != [want] or stored != (new_ctrl if taken
                                                                   else old_ctrl):
                failures.append("%s: microcode write %s, march seen %s, UC_CTRL %#x, "
                                "CMD error %d, ERROR %#x" % (
                                    label, "taken" if taken else "refused", run or "neither",
                                    stored, other_error, error))
            if t0 is not None and env.ops[SHORT_COLLAR] and \
                    env.ops[SHORT_COLLAR][0].cycle - t0 > OVERHEAD_LIMIT:
                failures.append("%s: first OP in t0 + %d" % (
                    label, env.ops[SHORT_COLLAR][0].cycle - t0))
            outcomes.append(want)
        env.log.info("%s by offset: %s", order, " ".join(outcomes))
        first, last = ("old", "new") if order.startswith("TAP") else ("new", "old")
        if not monotone(outcomes, first, last) or outcomes[0] != first or \
                outcomes[-1] != last:
            failures.append("%s: outcomes by offset %s" % (order, " ".join(outcomes)))
    await env.write(addr, old_ctrl)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env, tap=tap)
    hmb_env.export_coverage("microcode_and_command_across_ports")


# =============================================================================
# 3 Second command while the first is held
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def second_command_while_held(dut):
    """A UC_CTRL write, a TEST at once (held for the tables) and then, as
    soon as APB allows, LOAD, an unknown opcode, RESUME, ABORT or a BUDGET
    write. The TEST is held for at most four cycles after t0, and a CMD
    write waits while it is held and in the cycle after the hold ends, so
    the second CMD write completes no later than t0 + 6. LOAD, 9 and RESUME
    are refused with ERROR.CMD and the TEST runs whole, ABORT ends the TEST
    without ERROR.CMD, and the idle-only BUDGET write gets PSLVERR and
    changes nothing. busy stays high from t0 to the end and irq rises in the cycle
    after."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    await prepare_short(env)
    program = program_of("march_c")
    plan = expand(program, env.descs[SHORT_COLLAR])
    addr, ctrl = last_ctrl(program)
    failures = []
    seconds = [("LOAD", REG["CMD"], OPC["LOAD"]), ("opcode 9", REG["CMD"], 9),
               ("RESUME", REG["CMD"], OPC["RESUME"]), ("ABORT", REG["CMD"], OPC["ABORT"]),
               ("BUDGET", REG["BUDGET"], 0x7FF)]
    ends_test = ("ABORT",)
    for name, second, data in seconds:
        await clear_flags(env)
        await ClockCycles(dut.clk, 12)
        env.clear_ops()
        env.monitor_on = True
        await write_now(env, addr, ctrl)
        _, error, _, t0 = await pin_transfer(env, REG["CMD"], write=True, data=OPC["TEST"])
        _, refused, _, t1 = await pin_transfer(env, second, write=True, data=data)
        value, _, _ = await read_taken(env, REG["ERROR"])
        hmb_env.cover_command(OPC["TEST"], False)
        end = await busy_fall(env, pins, t0)
        await settled(env, end + 4)
        await env.wait_idle()
        env.monitor_on = False
        status = await env.mem_status(SHORT_COLLAR)
        error_end = await env.read(REG["ERROR"])
        label = "TEST then %s" % name
        if error:
            failures.append("%s: TEST write got PSLVERR" % label)
        if t1 > t0 + 2 + HOLD_LIMIT:
            failures.append("%s: second write completes in t0 + %d" % (label, t1 - t0))
        if pins.busy(t0 - 1) or not all(pins.busy(c) for c in range(t0, end)):
            failures.append("%s: busy not high from t0 to the end (%s)" % (
                label, pins.trace(t0 - 1, t1 + 1)))
        if any(pins.irq(c) for c in range(t0, end + 1)) or not pins.irq(end + 1):
            failures.append("%s: irq not rising in the cycle after busy falls in %d" % (
                label, end))
        seen = env.ops[SHORT_COLLAR]
        if seen and seen[0].cycle - t0 > OVERHEAD_LIMIT:
            failures.append("%s: first OP in t0 + %d" % (label, seen[0].cycle - t0))
        if second == REG["BUDGET"]:
            budget = await env.read(REG["BUDGET"])
            if not refused or budget != 0xFFF or error_end:
                failures.append("%s: PSLVERR %d, BUDGET %#x, ERROR %#x" % (
                    label, refused, budget, error_end))
        elif name in ends_test:
            if refused or value & ERR_CMD or error_end:
                failures.append("%s: PSLVERR %d, ERROR %#x after it, %#x at the end" % (
                    label, refused, value, error_end))
            if status != NOT_TESTED or not is_prefix(env, plan) or len(seen) >= len(plan):
                failures.append("%s: %s with %d OPs" % (label, STATUS_NAME[status], len(seen)))
            hmb_env.cover_command(data, True)
        else:
            if refused or not value & ERR_CMD or error_end != ERR_CMD:
                failures.append("%s: PSLVERR %d, ERROR %#x two cycles after, %#x at the "
                                "end" % (label, refused, value, error_end))
            hmb_env.cover_command(data, True)
        if name not in ends_test:
            done = [pins.done(c) for c in range(t0, end + 2)]
            if status != PASS or not ops_match(env, plan) or not all(done):
                failures.append("%s: TEST %s with %d OPs, repair_done fell %d times" % (
                    label, STATUS_NAME[status], len(seen), done.count(0)))
        env.log.info("%s: t0 %d, second write t0 + %d, end t0 + %d", label, t0, t1 - t0,
                     end - t0)
    await env.write(REG["ERROR"], 0x1F)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("second_command_while_held")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def microcode_rule_at_the_write(dut):
    """A TEST against a program that breaks the looping-pause rule is refused
    by the register file: busy stays low from t0 - 1 to t0 + 8, ERROR.CMD is
    set in the read two cycles after t0 and no OP reaches the port. When the
    last microcode write makes the program valid and TEST follows at once,
    the held TEST runs that program. When it makes the program invalid, the
    held TEST is judged when its hold ends in h, with t0 < h <= t0 + 4: busy
    high from t0 to h and low from h + 1 on, ERROR.CMD clear in ERROR reads
    taken up to h + 1 and set from h + 2, the cycle after busy falls, no OP
    and no IRQ.DONE. A second TEST
    written at once waits through h + 1 and completes in
    max(t0 + 3, h + 2)."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    desc = env.descs[SHORT_COLLAR]
    valid, chained = looping(False), looping(True)
    plan = expand(valid, desc)
    element = REG["UC_CTRL"] + 8 * LOOP_ELEMENT
    failures = []
    await env.enable([SHORT_COLLAR])

    # stored program already invalid
    await env.load_program(chained)
    await clear_flags(env)
    await ClockCycles(dut.clk, 12)
    env.clear_ops()
    env.monitor_on = True
    t0, error = await write_now(env, REG["CMD"], OPC["TEST"])
    hmb_env.cover_command(OPC["TEST"], False)
    value, _, take = await read_taken(env, REG["ERROR"])
    await ClockCycles(dut.clk, 200)
    env.monitor_on = False
    await settled(env, t0 + 8)
    seen = [pins.busy(c) for c in range(t0 - 1, t0 + 9)]
    if error or any(seen) or not value & ERR_CMD or env.ops[SHORT_COLLAR]:
        failures.append("stored invalid: PSLVERR %d, busy %s from t0 - 1, ERROR %#x in "
                        "t0 + %d, %d OPs" % (error, seen, value, take - t0,
                                             len(env.ops[SHORT_COLLAR])))
    hmb_env.cover_event("refused_option")

    # last write makes it valid
    label = "made valid"
    await env.load_program(chained)
    _, ctrl = encode_words(valid)[LOOP_ELEMENT]
    await clear_flags(env)
    await ClockCycles(dut.clk, 12)
    env.clear_ops()
    env.monitor_on = True
    await write_now(env, element, ctrl)
    _, error, _, t0 = await pin_transfer(env, REG["CMD"], write=True, data=OPC["TEST"])
    hmb_env.cover_command(OPC["TEST"], False)
    await env.wait_idle()
    env.monitor_on = False
    end = await busy_fall(env, pins, t0)
    value = await env.read(REG["ERROR"])
    status = await env.mem_status(SHORT_COLLAR)
    if error or value or status != PASS or not ops_match(env, plan) or \
            not all(pins.busy(c) for c in range(t0, end)):
        failures.append("%s: PSLVERR %d, ERROR %#x, %s, %d OPs of %d" % (
            label, error, value, STATUS_NAME[status], len(env.ops[SHORT_COLLAR]),
            len(plan)))

    # last write makes it invalid
    _, ctrl = encode_words(chained)[LOOP_ELEMENT]
    for probe in list(ERROR_PROBES) + [None]:
        await env.load_program(valid)
        await clear_flags(env)
        await ClockCycles(dut.clk, 12)
        env.clear_ops()
        env.monitor_on = True
        await write_now(env, element, ctrl)
        _, error, _, t0 = await pin_transfer(env, REG["CMD"], write=True, data=OPC["TEST"])
        hmb_env.cover_command(OPC["TEST"], False)
        if probe is None:
            label = "made invalid, second TEST"
            _, refused, _, t1 = await pin_transfer(env, REG["CMD"], write=True,
                                                   data=OPC["TEST"])
            hmb_env.cover_command(OPC["TEST"], True)
        else:
            label = "made invalid, ERROR read in t0 + %d" % probe
            value, _, take = await read_take_at(env, REG["ERROR"], t0 + probe)
        await ClockCycles(dut.clk, 200)
        env.monitor_on = False
        await settled(env, t0 + 200)
        fall = await busy_fall(env, pins, t0)
        trace = pins.trace(t0 - 1, t0 + 7)
        error_end = await env.read(REG["ERROR"])
        irq = await env.read(REG["IRQ"])
        if error or pins.busy(t0 - 1) or not pins.busy(t0) or \
                not t0 + 2 <= fall <= t0 + 1 + HOLD_LIMIT:
            failures.append("%s: PSLVERR %d, busy not high from t0 through a hold of one "
                            "to four cycles (%s)" % (label, error, trace))
        high = [c for c in range(fall, t0 + 200) if pins.busy(c)]
        rises = [c for c in range(t0 - 1, t0 + 200) if pins.irq(c)]
        if high or rises or irq & IRQ_DONE:
            failures.append("%s: busy high in %s after the hold, irq high in %s, IRQ %#x" % (
                label, high[:4], rises[:4], irq))
        if error_end != ERR_CMD or env.ops[SHORT_COLLAR]:
            failures.append("%s: ERROR %#x, %d OPs" % (label, error_end,
                                                      len(env.ops[SHORT_COLLAR])))
        if probe is None:
            want = max(t0 + 3, fall + 1)
            if refused or t1 != want:
                failures.append("%s: PSLVERR %d, completes in t0 + %d, hold ends in "
                                "t0 + %d so expected t0 + %d" % (
                                    label, refused, t1 - t0, fall - 1 - t0, want - t0))
        elif bool(value & ERR_CMD) != (take >= fall + 1):
            failures.append("%s: ERROR %#x, hold ends in t0 + %d so ERROR.CMD %s (%s)" % (
                label, value, fall - 1 - t0, "set" if take >= fall + 1 else "clear", trace))
    await env.load_program(program_of("march_c"))
    await env.write(REG["ERROR"], 0x1F)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("microcode_rule_at_the_write")


# =============================================================================
# 4 ABORT and RESUME during power-on and while idle
# =============================================================================
async def power_on_again(env, pins, span):
    """Reset; returns (release cycle, predicted load end)."""
    mark = env.cycle
    await env.reset()
    release = release_cycle(pins, mark)
    return release, release + span


def power_on_busy_errors(pins, label, release, end, free):
    """busy high from the release to the load end, low from free on."""
    errors = []
    low = [c for c in range(release, end + 1) if not pins.busy(c)]
    high = [c for c in range(free, free + 40) if pins.busy(c)]
    if low or high:
        errors.append("%s: busy low in %s of the power-on, high in %s after it (%s)" % (
            label, low[:4], high[:4], pins.trace(end - 1, end + 3)))
    return errors


async def idle_after_power_on(env, label):
    errors = []
    status = await env.status()
    if status != ST_REPAIR_DONE | ST_RRF_READY:
        errors.append("%s: STATUS %#x after the power-on" % (label, status))
    if any(env.collar_images()):
        errors.append("%s: a collar holds a repair after the power-on load" % label)
    _, fields, _ = await env.rrf_read(env.nc - 1)
    if any(fields):
        errors.append("%s: collar %d file word %s after the clear pass" % (
            label, env.nc - 1, fields))
    return errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_abort_resume(dut):
    """ABORT and RESUME written during the power-on sequence. First ABORT
    early in the clear pass, RESUME after it, ABORT during the chain load and
    RESUME completing in the load end cycle: no PSLVERR, each RESUME sets
    ERROR.CMD by the read two cycles after it, and the sequence is not
    shortened (busy from the release to the load end of an undisturbed
    power-on, low from the cycle after, the last collar's file word cleared
    and every collar image zero). Then ABORT completing in load end + 1,
    judged against BUSY set in the load end: repair_done stays high, no
    load runs, and busy is low from load end + 2 on. Every ABORT is ignored
    and leaves ERROR.CMD clear in the read two cycles after it, and neither
    sequence sets IRQ.DONE."""
    env = Env(dut)
    pins = Pins(env)
    await env.start()
    release = release_cycle(pins)
    end = await load_end_seen(env, release)
    span = end - release
    await env.write(REG["CTRL"], CTRL_IRQ_EN)
    await env.rrf_write(env.nc - 1, [0x8001] + [0] * 7)
    await env.run("LOAD", [])
    failures = []
    errors_seen = {}

    # commands through the sequence
    release, predicted = await power_on_again(env, pins, span)
    cycle, error_abort = await write_now(env, REG["CMD"], OPC["ABORT"])
    hmb_env.cover_command(OPC["ABORT"], True)
    # the clear pass takes one word per cycle from the release
    assert cycle < release + env.nc, "ABORT in release + %d, after the clear pass" % (
        cycle - release)
    errors_seen["ABORT early"], _, _ = await read_taken(env, REG["ERROR"])
    await env.write(REG["ERROR"], 0x1F)
    cycle, error_resume = await write_now(env, REG["CMD"], OPC["RESUME"])
    hmb_env.cover_command(OPC["RESUME"], True)
    value, _, _ = await read_taken(env, REG["ERROR"])
    assert cycle < predicted - 40, "RESUME came after the power-on"
    if error_abort or error_resume or not value & ERR_CMD:
        failures.append("early: PSLVERR %d and %d, ERROR %#x after RESUME" % (
            error_abort, error_resume, value))
    await env.write(REG["ERROR"], 0x1F)
    error = await write_done_at(env, REG["CMD"], OPC["ABORT"], predicted - 20)
    errors_seen["ABORT in the load"], _, _ = await read_taken(env, REG["ERROR"])
    await env.write(REG["ERROR"], 0x1F)
    error |= await write_done_at(env, REG["CMD"], OPC["RESUME"], predicted)
    value, _, _ = await read_taken(env, REG["ERROR"])
    if error or not value & ERR_CMD:
        failures.append("late: PSLVERR %d, ERROR %#x after the RESUME in the load end" % (
            error, value))
    await ClockCycles(dut.clk, 60)
    await settled(env, predicted + 50)
    seen = load_end(pins, release)
    if seen != predicted:
        failures.append("load end in %s, undisturbed in release + %d" % (
            None if seen is None else seen - release, span))
    else:
        failures += power_on_busy_errors(pins, "ABORT and RESUME", release, seen, seen + 1)
    failures += await idle_after_power_on(env, "ABORT and RESUME")
    error = await env.read(REG["ERROR"])
    irq = await env.read(REG["IRQ"])
    if error & ~ERR_CMD or irq & IRQ_DONE:
        failures.append("ERROR %#x, IRQ %#x after the power-on" % (error, irq))

    # ABORT just after the load end
    await env.write(REG["ERROR"], 0x1F)
    release, predicted = await power_on_again(env, pins, span)
    error = await write_done_at(env, REG["CMD"], OPC["ABORT"], predicted + 1)
    errors_seen["ABORT in load end + 1"], _, _ = await read_taken(env, REG["ERROR"])
    await ClockCycles(dut.clk, 60)
    await settled(env, predicted + 50)
    seen = load_end(pins, release)
    low = [c for c in range(predicted, predicted + 50) if not pins.done(c)]
    if error or seen != predicted or low:
        failures.append("ABORT in load end + 1: PSLVERR %d, load end release + %s, "
                        "repair_done low in %s" % (error, None if seen is None
                                                   else seen - release, low[:4]))
    else:
        failures += power_on_busy_errors(pins, "ABORT in load end + 1", release, seen,
                                         seen + 2)
    failures += await idle_after_power_on(env, "ABORT in load end + 1")
    error = await env.read(REG["ERROR"])
    irq = await env.read(REG["IRQ"])
    if error or irq & IRQ_DONE:
        failures.append("ABORT in load end + 1: ERROR %#x, IRQ %#x after the power-on" % (
            error, irq))
    refused = {key: "%#x" % value for key, value in errors_seen.items() if value & ERR_CMD}
    if refused:
        failures.append("ERROR.CMD after an ABORT during the power-on: %s" % refused)
    await env.write(REG["ERROR"], 0x1F)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("power_on_abort_resume")


async def snapshot(env):
    """Every register an ABORT or RESUME while idle must leave alone."""
    names = ["STATUS", "IRQ", "CNT_PASS", "CNT_FAIL", "CNT_REPAIR", "CNT_IRREP",
             "CNT_TAGERR", "RUN_CYCLES"]
    state = {name: await env.read(REG[name]) for name in names}
    for index in range(2):
        state["MEM_STATUS%d" % index] = await env.read(REG["MEM_STATUS"] + 4 * index)
    state["FLOG_STATUS"] = await env.read(FLOG["STATUS"])
    state["FLOG_DATA0"] = await env.read(FLOG["DATA"])
    state["images"] = tuple(env.collar_images())
    state["repair_done"] = int(env.dut.repair_done.value)
    return state


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_commands_change_nothing(dut):
    """After a DIAG with fails, ABORT, RESUME and opcode 9 while idle leave
    STATUS, MEM_STATUS, the counters, RUN_CYCLES, the fail log and the
    repair registers as they were, with ERROR.CMD for RESUME and 9 only.
    None of them sets IRQ.DONE, so irq stays low. Each is then followed by
    a TEST written at once, completing in t1 no earlier than t0 + 3 and so
    judged against BUSY clear. It runs: busy high in t0 alone before t1 and
    from t1 to the end, the whole march at the port and irq low up to the
    end and high in the cycle after."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    desc = env.descs[SHORT_COLLAR]
    program = program_of("march_c")
    plan = expand(program, desc)
    failures = []
    await env.load_faults(SHORT_COLLAR, [fault("SA1", desc.address(FAULT_CELL[0], 0),
                                               FAULT_CELL[1])])
    await env.load_program(program)
    await env.enable([SHORT_COLLAR])
    await env.write(FLOG["CTRL"], 0)
    await env.run("DIAG", [SHORT_COLLAR])
    count = (await env.read(FLOG["STATUS"])) & 0xFF
    assert count, "the DIAG logged no fail"

    # alone
    for opcode in (OPC["ABORT"], OPC["RESUME"], 9):
        await clear_flags(env)
        before = await snapshot(env)
        t0, error = await write_now(env, REG["CMD"], opcode)
        hmb_env.cover_command(opcode, False)
        await ClockCycles(dut.clk, 12)
        await settled(env, t0 + 10)
        after = await snapshot(env)
        value = await env.read(REG["ERROR"])
        changed = sorted(name for name in before if before[name] != after[name])
        want = 0 if opcode == OPC["ABORT"] else ERR_CMD
        rises = [c - t0 for c in range(t0 - 1, t0 + 10) if pins.irq(c)]
        if error or changed or value != want or rises:
            failures.append("opcode %d alone: PSLVERR %d, ERROR %#x, changed %s, irq high "
                            "in t0 + %s" % (opcode, error, value, changed, rises))

    # followed by TEST
    for opcode in (OPC["ABORT"], OPC["RESUME"], 9):
        await clear_flags(env)
        await ClockCycles(dut.clk, 8)
        env.clear_ops()
        env.monitor_on = True
        t0, error = await write_now(env, REG["CMD"], opcode)
        _, error_test, _, t1 = await pin_transfer(env, REG["CMD"], write=True,
                                                  data=OPC["TEST"])
        hmb_env.cover_command(OPC["TEST"], False)
        end = await busy_fall(env, pins, t1)
        await settled(env, end + 2)
        await env.wait_idle()
        env.monitor_on = False
        label = "opcode %d then TEST" % opcode
        seen = [pins.busy(c) for c in range(t0 - 1, t1 + 1)]
        want = [0, 1] + [0] * (t1 - t0 - 1) + [1]
        if seen != want or not all(pins.busy(c) for c in range(t1, end)):
            failures.append("%s: busy from t0 - 1 is %s, expected %s" % (label, seen, want))
        if any(pins.irq(c) for c in range(t0 - 1, end + 1)) or not pins.irq(end + 1):
            failures.append("%s: irq not rising in the cycle after busy falls in %d" % (
                label, end))
        status = await env.mem_status(SHORT_COLLAR)
        value = await env.read(REG["ERROR"])
        want = 0 if opcode == OPC["ABORT"] else ERR_CMD
        if error or error_test or value != want or status != FAIL or \
                len(env.ops[SHORT_COLLAR]) != len(plan) or \
                compare_ops(SHORT_COLLAR, desc, plan, env.ops[SHORT_COLLAR], env.dw):
            failures.append("%s: PSLVERR %d %d, ERROR %#x, %s, %d OPs of %d" % (
                label, error, error_test, value, STATUS_NAME[status],
                len(env.ops[SHORT_COLLAR]), len(plan)))
        hmb_env.cover_status(status, "TEST")

    await env.write(REG["ERROR"], 0x1F)
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("idle_commands_change_nothing")


# =============================================================================
# 5 ABORT at the end of a run
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_at_the_end(dut):
    """ABORT completing one cycle before, in and one cycle after the cycle
    busy falls at the end of a TEST of the short collar, placed from an
    undisturbed run. ABORT is never refused, so ERROR stays clear. In end + 1
    it is judged against BUSY clear and ignored: busy high in end + 1 alone,
    the TEST PASS with its whole march and irq high from end + 1. In the end
    cycle it is judged against BUSY set and holds BUSY in its write cycle,
    so busy falls in end + 1, one cycle later than the run alone, and irq
    keeps its place after the run and rises in end + 1, the cycle busy falls.
    The TEST has already ended, so it stays PASS with its whole march. In
    end - 1 the memory is PASS or NOT_TESTED, and in end - 1 and end + 1 irq
    rises in the cycle after busy falls."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    await prepare_short(env)
    plan = expand(program_of("march_c"), env.descs[SHORT_COLLAR])
    t0, end, failures = await accepted_run(env, pins, "reference", "TEST", rise=False)
    length = end - t0
    for offset in (1, 0, -1):
        await clear_flags(env)
        await ClockCycles(dut.clk, 12)
        env.clear_ops()
        env.monitor_on = True
        t0, _ = await write_now(env, REG["CMD"], OPC["TEST"])
        hmb_env.cover_command(OPC["TEST"], False)
        end = t0 + length
        error = await write_done_at(env, REG["CMD"], OPC["ABORT"], end + offset)
        hmb_env.cover_command(OPC["ABORT"], offset <= 0)
        fall = await busy_fall(env, pins, t0)
        await ClockCycles(dut.clk, 40)
        await settled(env, end + 30)
        await env.wait_idle()
        env.monitor_on = False
        label = "ABORT in end %+d" % offset
        status = await env.mem_status(SHORT_COLLAR)
        value = await env.read(REG["ERROR"])
        irq = await env.read(REG["IRQ"])
        if error or value or not irq & IRQ_DONE:
            failures.append("%s: PSLVERR %d, ERROR %#x, IRQ %#x" % (label, error, value, irq))
        rise = fall if offset == 0 else fall + 1
        if pins.irq(rise - 1) or not pins.irq(rise):
            failures.append("%s: irq not rising in end %+d, busy falls in end %+d (%s)" % (
                label, rise - end, fall - end, pins.trace(fall - 1, fall + 2)))
        if offset >= 0:
            if status != PASS or not ops_match(env, plan) or \
                    await env.read(REG["CNT_PASS"]) != 1:
                failures.append("%s: %s, %d OPs of %d" % (
                    label, STATUS_NAME[status], len(env.ops[SHORT_COLLAR]), len(plan)))
            want = [1, 0, 1, 0, 0] if offset else [1, 1, 0, 0, 0]
            seen = [pins.busy(c) for c in range(end - 1, end + 4)]
            high = [c for c in range(end + 4, end + 30) if pins.busy(c)]
            early = [c for c in range(t0, rise) if pins.irq(c)]
            quiet = [c for c in range(rise, end + 30) if not pins.irq(c)]
            if seen != want or high or early or quiet:
                failures.append("%s: busy from end - 1 is %s, expected %s, busy high in %s, "
                                "irq high in %s, low in %s (%s)" % (
                                    label, seen, want, high[:4], early[:4], quiet[:4],
                                    pins.trace(end - 1, end + 3)))
        if offset < 0:
            if status not in (PASS, NOT_TESTED) or not is_prefix(env, plan):
                failures.append("%s: %s with %d OPs" % (label, STATUS_NAME[status],
                                                       len(env.ops[SHORT_COLLAR])))
            env.log.info("%s: busy falls in end %+d, %s", label, fall - end,
                         STATUS_NAME[status])
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("abort_at_the_end")


# =============================================================================
# 6 CTRL.ABORT_STOP changed during a run
# =============================================================================
def late_faults(desc):
    return [fault("SA0", desc.address(row, 0), io) for row, io in LATE_CELLS]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_stop_per_memory(dut):
    """REPAIR of collars 5 and 6, both irreparable by one pivot, with
    CTRL.ABORT_STOP written at t0 + 1500, after the early abort of collar 5
    and before the first fail of collar 6. Set before and cleared at
    t0 + 1500, collar 5 stops early and collar 6 runs its whole march.
    Cleared before and set at t0 + 1500, collar 5 runs its whole march and
    collar 6 stops early. Both end IRREPARABLE and every OP seen follows
    the plan."""
    env = await powered(dut, irq=True)
    program = program_of("march_c")
    collars = (PIVOT_COLLAR, LATE_COLLAR)
    faults = {PIVOT_COLLAR: pivot_faults(env.descs[PIVOT_COLLAR]),
              LATE_COLLAR: late_faults(env.descs[LATE_COLLAR])}
    plans = {cid: expand(program, env.descs[cid]) for cid in collars}
    await env.load_program(program)
    await env.clear_faults()
    for cid in collars:
        await env.load_faults(cid, faults[cid])
    failures = []
    runs = [("cleared in the run", CTRL_ABORT_STOP, 0, PIVOT_COLLAR),
            ("set in the run", 0, CTRL_ABORT_STOP, LATE_COLLAR)]
    for label, before, after, stopped in runs:
        for cid in collars:
            await env.rrf_write(cid, [0] * 8)
        await env.run("LOAD", [])
        await env.write(REG["CTRL"], CTRL_IRQ_EN | before)
        await env.enable(collars)
        await ClockCycles(dut.clk, 12)
        env.clear_ops()
        env.monitor_on = True
        t0, _ = await write_now(env, REG["CMD"], OPC["REPAIR"])
        hmb_env.cover_command(OPC["REPAIR"], False)
        error = await write_done_at(env, REG["CTRL"], CTRL_IRQ_EN | after, t0 + CTRL_CHANGE)
        await env.wait_idle()
        env.monitor_on = False
        await env.write(REG["CTRL"], CTRL_IRQ_EN)
        if error:
            failures.append("%s: CTRL write while busy got PSLVERR" % label)
        for cid in collars:
            desc = env.descs[cid]
            seen = env.ops[cid]
            status = await env.mem_status(cid)
            hmb_env.cover_status(status, "REPAIR")
            full = len(seen) == len(plans[cid])
            if status != IRREPARABLE or full == (cid == stopped) or \
                    compare_ops(cid, desc, plans[cid][:len(seen)], seen, env.dw):
                failures.append("%s: collar %d %s with %d OPs of %d" % (
                    label, cid, STATUS_NAME[status], len(seen), len(plans[cid])))
        env.log.info("%s: OPs %s", label, [len(env.ops[cid]) for cid in collars])
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("abort_stop_per_memory")


# =============================================================================
# 7 Unknown opcodes while idle and while busy
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def unknown_opcodes_in_states(dut):
    """Opcodes 10 to 15, which name no command. While idle each is passed
    on and refused: busy high in the write cycle t0 alone, ERROR.CMD set in
    the ERROR read taken in t0 + 2, no OP, and no IRQ.DONE, so irq stays
    low. While a TEST of the short collar runs, each written in t0 + 20 is
    ignored: ERROR.CMD set in the read taken two cycles after its write,
    and busy, irq and the march exactly as in an undisturbed TEST."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    await prepare_short(env)
    plan = expand(program_of("march_c"), env.descs[SHORT_COLLAR])
    failures = []

    # idle
    for opcode in UNDEFINED_OPCODES:
        await clear_flags(env)
        await ClockCycles(dut.clk, 4)
        env.clear_ops()
        env.monitor_on = True
        t0, error = await write_now(env, REG["CMD"], opcode)
        hmb_env.cover_command(opcode, False)
        value, _, _ = await read_take_at(env, REG["ERROR"], t0 + 2)
        await settled(env, t0 + 12)
        env.monitor_on = False
        status = await env.status()
        irq = await env.read(REG["IRQ"])
        label = "opcode %d idle" % opcode
        seen = [pins.busy(c) for c in range(t0 - 1, t0 + 8)]
        rises = [c - t0 for c in range(t0 - 1, t0 + 12) if pins.irq(c)]
        if error or value != ERR_CMD or status & ST_BUSY:
            failures.append("%s: PSLVERR %d, ERROR %#x in t0 + 2, STATUS %#x after" % (
                label, error, value, status))
        if seen != [0, 1] + [0] * 7:
            failures.append("%s: busy from t0 - 1 is %s" % (label, seen))
        if rises or irq & IRQ_DONE or env.ops[SHORT_COLLAR]:
            failures.append("%s: irq high in t0 + %s, IRQ %#x, %d OPs" % (
                label, rises[:4], irq, len(env.ops[SHORT_COLLAR])))

    # busy
    t0, end, errors = await accepted_run(env, pins, "reference", "TEST")
    failures += errors
    length = end - t0
    for opcode in UNDEFINED_OPCODES:
        await clear_flags(env)
        await ClockCycles(dut.clk, ENABLE_SETTLE)
        env.clear_ops()
        env.monitor_on = True
        t0, _ = await write_now(env, REG["CMD"], OPC["TEST"])
        hmb_env.cover_command(OPC["TEST"], False)
        cycle = t0 + BUSY_WRITE
        error = await write_done_at(env, REG["CMD"], opcode, cycle)
        hmb_env.cover_command(opcode, True)
        value, _, take = await read_take_at(env, REG["ERROR"], cycle + 2)
        end = await busy_fall(env, pins, t0)
        await settled(env, end + 4)
        env.monitor_on = False
        label = "opcode %d while busy" % opcode
        errors = edge_errors(pins, label, t0, end)
        status = await env.mem_status(SHORT_COLLAR)
        error_end = await env.read(REG["ERROR"])
        if error or value != ERR_CMD or error_end != ERR_CMD or not pins.busy(take):
            failures.append("%s: PSLVERR %d, ERROR %#x two cycles after, %#x at the end, "
                            "busy %d at the read" % (label, error, value, error_end,
                                                     pins.busy(take)))
        if end - t0 != length:
            errors.append("%s: busy falls in t0 + %d, undisturbed t0 + %d" % (
                label, end - t0, length))
        if status != PASS or not ops_match(env, plan):
            errors.append("%s: TEST %s with %d OPs of %d" % (
                label, STATUS_NAME[status], len(env.ops[SHORT_COLLAR]), len(plan)))
        failures += errors
    hmb_env.cover_event("cmd_while_busy")
    await env.write(REG["ERROR"], 0x1F)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("unknown_opcodes_in_states")


# =============================================================================
# 8 RESUME at the edges of STOPPED
# =============================================================================
def stop_faults(desc):
    return {SHORT_COLLAR: [fault("SA1", desc.address(STOP_CELL[0], 0), STOP_CELL[1])]}


async def poll_stopped(env, first_take, want):
    """STATUS read back to back with the first take in first_take until
    STOPPED reads as want; returns [(take, STATUS)]."""
    await falling_at(env, first_take - 1)
    reads = []
    while True:
        value, _, take = await read_taken(env, REG["STATUS"])
        reads.append((take, value))
        if bool(value & ST_STOPPED) == want:
            return reads
        assert take - first_take < 4000, "STOPPED never read as %d" % want


def first_read(label, runs, want, errors):
    """First take cycle in which STOPPED reads as want, over polls shifted
    by one cycle. No take may read both values, and none after it the other
    value. Returns (that cycle, whether the take before it was read)."""
    takes = {}
    for reads in runs:
        for take, value in reads:
            takes.setdefault(take, set()).add(bool(value & ST_STOPPED))
    first = min(take for take, values in takes.items() if want in values)
    mixed = sorted(take for take, values in takes.items()
                   if len(values) > 1 or (take > first and (not want) in values))
    if mixed:
        errors.append("%s: STOPPED reads differ between runs in takes %s" % (label, mixed[:4]))
    return first, first - 1 in takes


async def diag_started(env):
    await clear_flags(env)
    await ClockCycles(env.dut.clk, ENABLE_SETTLE)
    env.clear_ops()
    env.monitor_on = True
    t0, _ = await write_now(env, REG["CMD"], OPC["DIAG"])
    hmb_env.cover_command(OPC["DIAG"], False)
    return t0


async def diag_finished(env, pins, run, label, t0, stops, logs, resumed):
    """Resume every later stop, then check the stops, logs and OPs against
    the model, busy and irq over the command and the ERROR at the end.
    stops holds the stops met so far and resumed the number of them
    already resumed; logs maps a stop number to the log read there."""
    dut = env.dut
    errors = []
    while True:
        status = await env.status()
        held = len(env.ops[SHORT_COLLAR])
        if status & ST_STOPPED:
            # STOPPED may still read set for a few cycles after a RESUME
            if resumed == len(stops) and stops and held == stops[-1][1]:
                await ClockCycles(dut.clk, 4)
                continue
            if resumed == len(stops):
                stops.append((SHORT_COLLAR, held))
            logs[len(stops) - 1] = await diag_env.read_log(env, errors, label)
            await env.write(REG["CMD"], OPC["RESUME"])
            hmb_env.cover_command(OPC["RESUME"], True)
            resumed += 1
        elif not status & ST_BUSY:
            break
        await ClockCycles(dut.clk, 4)
    end = await busy_fall(env, pins, t0)
    await settled(env, end + 4)
    env.monitor_on = False
    final = await diag_env.read_log(env, errors, label)
    errors += edge_errors(pins, label, t0, end)
    errors += diag_model.check_stops([run], STOP_N, stops)
    images = diag_model.predict_logs([run], stops)
    for number, log in logs.items():
        errors += diag_model.compare_log("%s, stop %d" % (label, number), images[number],
                                         log.entries, log.dropped)
    errors += diag_model.compare_log("%s, end" % label, images[-1], final.entries,
                                     final.dropped)
    errors += diag_env.check_port(env, run, {resume for _, resume in stops},
                                  env.ops[SHORT_COLLAR])
    status = await env.mem_status(SHORT_COLLAR)
    if status != FAIL:
        errors.append("%s: %s after the DIAG" % (label, STATUS_NAME[status]))
    return errors


async def stop_found(dut, stopped_commands):
    """Power up, load the stop case and find the stop point R and f, the
    first cycle in which a STATUS read completing in it returns STOPPED
    set, from three DIAG runs polled one cycle apart. With stopped_commands,
    opcodes 10 to 15 are written at the first stop: each must set ERROR.CMD
    and leave the slot stopped. Returns (env, pins, run, R, f, errors)."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    desc = env.descs[SHORT_COLLAR]
    program = program_of("march_c")
    faults = stop_faults(desc)
    runs, _ = diag_model.diag_memories(env.descs, [SHORT_COLLAR], program, faults)
    run = runs[0]
    await diag_env.load_diag_faults(env, faults)
    await env.load_program(program)
    await env.enable([SHORT_COLLAR])
    await env.write(FLOG["CTRL"], STOP_N)
    errors = []
    polls, points = [], set()
    for phase in range(3):
        label = "stop poll %d" % phase
        t0 = await diag_started(env)
        reads = await poll_stopped(env, t0 + 2 + phase, True)
        polls.append([(take - t0, value) for take, value in reads])
        points.add(len(env.ops[SHORT_COLLAR]))
        if stopped_commands and phase == 0:
            for opcode in UNDEFINED_OPCODES:
                await env.write(REG["ERROR"], 0x1F)
                _, error = await write_now(env, REG["CMD"], opcode)
                hmb_env.cover_command(opcode, True)
                value, _, _ = await read_taken(env, REG["ERROR"])
                status = await env.status()
                if error or value != ERR_CMD or \
                        status & (ST_BUSY | ST_STOPPED) != ST_BUSY | ST_STOPPED or \
                        len(env.ops[SHORT_COLLAR]) not in points:
                    errors.append("opcode %d while stopped: PSLVERR %d, ERROR %#x, "
                                  "STATUS %#x, %d OPs" % (opcode, error, value, status,
                                                          len(env.ops[SHORT_COLLAR])))
            await env.write(REG["ERROR"], 0x1F)
        errors += await diag_finished(env, pins, run, label, t0, [], {}, 0)
    assert len(points) == 1, "the stop point moved between runs: %s" % sorted(points)
    point = points.pop()
    first, resolved = first_read("STOPPED set", polls, True, errors)
    if not resolved:
        errors.append("STOPPED read set in the first take polled, t0 + %d" % first)
    first += 1
    env.log.info("stop at OP %d, first STOPPED read completes in t0 + %d", point, first)
    return env, pins, run, point, first, errors


async def resume_near_stop(env, pins, run, point, first, offset):
    """DIAG with RESUME completing in f + offset and the run resumed to its
    end. Returns (refused, errors): refused when ERROR.CMD is set in the
    read taken two cycles after the RESUME, which must then leave the slot
    stopped at R with no OP for QUIET_LIMIT cycles, and otherwise let it go
    on past R."""
    dut = env.dut
    errors = []
    label = "RESUME in f%+d" % offset
    t0 = await diag_started(env)
    cycle = t0 + first + offset
    env.log.info("%s: DIAG in cycle %d, RESUME in %d", label, t0, cycle)
    error = await write_done_at(env, REG["CMD"], OPC["RESUME"], cycle)
    hmb_env.cover_command(OPC["RESUME"], True)
    value, _, _ = await read_take_at(env, REG["ERROR"], cycle + 2)
    mark = env.cycle
    while len(env.ops[SHORT_COLLAR]) <= point and env.cycle < mark + QUIET_LIMIT:
        await RisingEdge(dut.clk)
    moved = len(env.ops[SHORT_COLLAR]) > point
    stopped = bool(await env.status() & ST_STOPPED)
    refused = bool(value & ERR_CMD)
    if error or value & ~ERR_CMD:
        errors.append("%s: PSLVERR %d, ERROR %#x" % (label, error, value))
    if refused == moved or (refused and not stopped):
        errors.append("%s: ERROR %#x two cycles after, OPs past the stop at OP %d %s, "
                      "STOPPED %d after %d cycles" % (
                          label, value, point, "issued" if moved else "not issued",
                          stopped, QUIET_LIMIT))
    errors += await diag_finished(env, pins, run, label, t0, [(SHORT_COLLAR, point)], {},
                                  1 if moved else 0)
    error_end = await env.read(REG["ERROR"])
    if error_end != (ERR_CMD if refused else 0):
        errors.append("%s: ERROR %#x at the end" % (label, error_end))
    env.log.info("%s: %s", label, "refused" if refused else "taken")
    print("RESUME_EDGE f%+d %s" % (offset, "refused" if refused else "taken"))
    return refused, errors


async def stop_edge_end(env, failures, name):
    await env.write(FLOG["CTRL"], 0)
    await env.write(REG["ERROR"], 0x1F)
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage(name)
    diag_env.export_coverage(name)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def resume_at_the_stop_edges(dut):
    """DIAG of the short collar with one SA1 cell and STOP_N 1, with f the
    first cycle in which a STATUS read completing in it returns STOPPED set.
    Opcodes 10 to 15 written at the stop are ignored with ERROR.CMD and the
    slot stays stopped. RESUME completing in f is judged in its take cycle
    f - 1 or later, all with STOPPED set, so it is taken: no ERROR.CMD and
    the run goes on from R. RESUME completing in f - 3 meets STOPPED clear
    from its take to the cycle after its write, so it is refused with
    ERROR.CMD two cycles after its write, and the slot still stops at R and
    waits for a RESUME. A second RESUME completing in the cycle after the
    first STATUS read with STOPPED clear that follows a taken RESUME is
    refused with ERROR.CMD and changes nothing. Every run is resumed to its
    end and checked against the model."""
    env, pins, run, point, first, failures = await stop_found(dut, True)

    # RESUME in f - 3 and f
    for offset, want in ((-3, True), (0, False)):
        refused, errors = await resume_near_stop(env, pins, run, point, first, offset)
        failures += errors
        if refused != want:
            failures.append("RESUME in f%+d %s, judged with STOPPED %s" % (
                offset, "refused" if refused else "taken", "clear" if want else "set"))

    # first STOPPED clear read after a RESUME in f
    polls = []
    for phase in range(3):
        label = "resume poll %d" % phase
        t0 = await diag_started(env)
        cycle = t0 + first
        await write_done_at(env, REG["CMD"], OPC["RESUME"], cycle)
        hmb_env.cover_command(OPC["RESUME"], True)
        reads = await poll_stopped(env, cycle + 2 + phase, False)
        polls.append([(take - t0, value) for take, value in reads])
        failures += await diag_finished(env, pins, run, label, t0, [(SHORT_COLLAR, point)],
                                        {}, 1)
    clear, resolved = first_read("STOPPED clear", polls, False, failures)
    env.log.info("STOPPED first read clear in t0 + %d%s, RESUME in t0 + %d", clear,
                 "" if resolved else " or earlier", first)

    # second RESUME after the stop ends
    label = "second RESUME"
    t0 = await diag_started(env)
    await write_done_at(env, REG["CMD"], OPC["RESUME"], t0 + first)
    cycle = t0 + clear + 1
    error = await write_done_at(env, REG["CMD"], OPC["RESUME"], cycle)
    hmb_env.cover_command(OPC["RESUME"], True)
    value, _, _ = await read_take_at(env, REG["ERROR"], cycle + 2)
    errors = await diag_finished(env, pins, run, label, t0, [(SHORT_COLLAR, point)], {}, 1)
    error_end = await env.read(REG["ERROR"])
    if error or value != ERR_CMD or error_end != ERR_CMD:
        errors.append("%s in t0 + %d: PSLVERR %d, ERROR %#x two cycles after, %#x at the "
                      "end" % (label, cycle - t0, error, value, error_end))
    failures += errors
    await stop_edge_end(env, failures, "resume_at_the_stop_edges")


async def resume_just_before(dut, offset):
    """RESUME completing in f + offset, one of the two cycles before a STATUS
    read can return STOPPED set, in which the stop is already in force: it is
    taken as a whole."""
    env, pins, run, point, first, failures = await stop_found(dut, False)
    refused, errors = await resume_near_stop(env, pins, run, point, first, offset)
    failures += errors
    if refused:
        failures.append("RESUME in f%+d refused, the stop is in force from f - 2" % offset)
    await stop_edge_end(env, failures, "resume_in_f%d" % offset)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def resume_two_before_stopped(dut):
    """RESUME completing in f - 2, taken as a whole."""
    await resume_just_before(dut, -2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def resume_one_before_stopped(dut):
    """RESUME completing in f - 1, taken as a whole."""
    await resume_just_before(dut, -1)


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "tap_abort_beside_apb_test",
    "tap_load_beside_apb_test",
    "microcode_and_command_across_ports",
    "second_command_while_held",
    "microcode_rule_at_the_write",
    "power_on_abort_resume",
    "idle_commands_change_nothing",
    "abort_at_the_end",
    "abort_stop_per_memory",
    "unknown_opcodes_in_states",
    "resume_at_the_stop_edges",
    "resume_two_before_stopped",
    "resume_one_before_stopped",
]

SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_busy_edges(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_busy_edges_stimulus():
    """The two programs differ only in the order of the last element, and
    the looping-pause programs differ only in element 2."""
    descs = hmb_env.build_descriptors("test")
    desc = descs[SHORT_COLLAR]
    old, new = programs()
    old_plan, new_plan = expand(old, desc), expand(new, desc)
    assert len(old_plan) == len(new_plan) and old_plan != new_plan
    assert old_plan[:-desc.words] == new_plan[:-desc.words]
    valid, chained = encode_words(looping(False)), encode_words(looping(True))
    assert [index for index in range(16) if valid[index] != chained[index]] == [LOOP_ELEMENT]
    assert expand(looping(False), desc)

    program = program_of("march_c")
    early = descs[PIVOT_COLLAR]
    index = pivot_read(early, program)
    assert expand(program, early)[index].cycle + early.distance + 16 < CTRL_CHANGE
    late = descs[LATE_COLLAR]
    fails, cells, solution = expected_result(late, program, late_faults(late))
    assert len(cells) == late.spare_rows + late.spare_cols + 1 and not solution.repairable
    assert len({row for row, _ in LATE_CELLS}) == len({io for _, io in LATE_CELLS}) == len(cells)
    assert min(item.cycle for item in fails) > CTRL_CHANGE + 100

    # the stop polls start before the first fail, and each stop is resumed
    # long before the next fail is read
    runs, _ = diag_model.diag_memories(descs, [SHORT_COLLAR], program, stop_faults(desc))
    cycles = [item.cycle for item in runs[0].fails]
    assert len(cycles) == 4 and cycles[0] > 16
    assert min(later - earlier for earlier, later in zip(cycles, cycles[1:])) > 30
