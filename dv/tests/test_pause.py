# =============================================================================
# test_pause.py : long pauses and pause element fields
# =============================================================================

import cocotb
import pytest
from cocotb.triggers import ClockCycles

import diag_env
import hmb_env
import known_issues
from hmb_env import (NOT_TESTED, PASS, REG, ST_BUSY, STATUS_NAME, TESTING,
                     compare_ops, expand, final_checks, parse, powered)
from hmb_model.diag import diag_memories
from hmb_model.memory import FaultyMemory
from hmb_model.microcode import Element, encode_program

WATCHDOG_US = 4000

# collars the pause cases run on, none of them with a one-row geometry
PAUSE_COLLARS = [0, 12]
DIAG_COLLARS = [0, 11]
FIELD_COLLARS = [0, 1, 5, 13]

# pause counts above the 13 low bits
PAUSE_BIT_13 = 0x2000 + 5
PAUSE_BIT_16 = 0x1_0003
TRAILING_PAUSE = 0x2000 + 1

# cycles watched for an early end of a pause with one upper bit set
UPPER_BIT_WATCH = (1 << 13) + 200


# =============================================================================
# Shared steps
# =============================================================================
def status_text(status):
    return STATUS_NAME[status] if status < len(STATUS_NAME) else str(status)


async def march(env, label, program, collars):
    """TEST on the collars; returns (port OPs by collar, error lines), with
    every OP in content and cycle and every status against the model."""
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", collars, program, limit=600000)
    env.monitor_on = False
    errors = []
    for cid in collars:
        desc = env.descs[cid]
        errors += ["%s: %s" % (label, line) for line in
                   compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw)[:3]]
        want = PASS if not FaultyMemory(desc).run(program) else hmb_env.FAIL
        status = await env.mem_status(cid)
        if status != want:
            errors.append("%s: collar %d status %s, model %s" % (
                label, cid, status_text(status), status_text(want)))
    return {cid: list(env.ops[cid]) for cid in collars}, errors


def pause_gaps(program, desc, ops):
    """(pause length, cycles from the last OP before the pause to the first
    OP after it at the SRAM port) for every pause between two OPs."""
    plan = expand(program, desc)
    gaps = []
    for index in range(1, min(len(plan), len(ops))):
        planned = plan[index].cycle - plan[index - 1].cycle
        if planned > 1:
            gaps.append((planned - 1, ops[index].cycle - ops[index - 1].cycle))
    return gaps


# =============================================================================
# 1 Pauses above 4,099 cycles
# =============================================================================
def long_pause_program():
    return parse("{up(w0); pause(%d); down(r0,w1); pause(%d); col up(r1)}" % (
        PAUSE_BIT_13, PAUSE_BIT_16))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def long_pauses(dut):
    """Pauses of 0x2005 and 0x10003 cycles, which use bits 13 and 16 of the
    pause count, pass exactly their length between the OPs around them
    (interface 7.2), and a trailing pause of 0x2001 cycles delays the end."""
    env = await powered(dut)
    program = long_pause_program()
    ops, failures = await march(env, "long pauses", program, PAUSE_COLLARS)
    for cid in PAUSE_COLLARS:
        gaps = pause_gaps(program, env.descs[cid], ops[cid])
        if [length for length, _ in gaps] != [PAUSE_BIT_13, PAUSE_BIT_16]:
            failures.append("collar %d: pauses %s at the port" % (cid, gaps))
        for length, seen in gaps:
            env.log.info("collar %d: pause of %d cycles, OPs %d cycles apart", cid,
                         length, seen)
            if seen != length + 1:
                failures.append("collar %d: pause of %d cycles, OPs around it %d cycles "
                                "apart, %d expected" % (cid, length, seen, length + 1))

    # a trailing pause holds END, so the run lasts at least the pause
    program = parse("{up(w1); down(r1); pause(%d)}" % TRAILING_PAUSE)
    ops, errors = await march(env, "trailing pause", program, PAUSE_COLLARS)
    failures += errors
    run_cycles = await env.read(REG["RUN_CYCLES"])
    last = max(ops[cid][-1].cycle for cid in PAUSE_COLLARS if ops[cid])
    first = min(ops[cid][0].cycle for cid in PAUSE_COLLARS if ops[cid])
    env.log.info("trailing pause: RUN_CYCLES %d, OPs over %d cycles", run_cycles,
                 last - first + 1)
    if run_cycles < last - first + 1 + TRAILING_PAUSE:
        failures.append("trailing pause of %d cycles: RUN_CYCLES %d, OPs over %d cycles" % (
            TRAILING_PAUSE, run_cycles, last - first + 1))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("long_pauses")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pause_upper_bits(dut):
    """A pause with one of bits 14 to 31 set and 5 in its low bits issues no
    OP for 2^13 + 200 cycles. ABORT during the pause then ends the memory
    with NOT_TESTED (interface 5.5) and no OP after the pause."""
    env = await powered(dut)
    cid = PAUSE_COLLARS[0]
    words = env.descs[cid].words
    failures = []
    for bit in range(14, 32):
        label = "pause %#x" % ((1 << bit) | 5)
        program = parse("{up(w0); pause(%d); up(r0)}" % ((1 << bit) | 5))
        await env.load_program(program)
        await env.enable([cid])
        env.clear_ops()
        env.monitor_on = True
        await env.command("TEST")
        for _ in range(400):
            if len(env.ops[cid]) >= words:
                break
            await ClockCycles(env.dut.clk, 4)
        else:
            failures.append("%s: %d OPs before the pause" % (label, len(env.ops[cid])))
        await ClockCycles(env.dut.clk, UPPER_BIT_WATCH)
        seen = len(env.ops[cid])
        status = await env.mem_status(cid)
        if seen != words or status != TESTING:
            failures.append("%s: %d OPs and status %s %d cycles into the pause" % (
                label, seen, status_text(status), UPPER_BIT_WATCH))
        await env.command("ABORT")
        await env.wait_idle(limit=5000)
        env.monitor_on = False
        status = await env.mem_status(cid)
        if status != NOT_TESTED or len(env.ops[cid]) != words:
            failures.append("%s: ABORT in the pause left status %s and %d OPs" % (
                label, status_text(status), len(env.ops[cid])))
        await env.write(REG["IRQ"], 1)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("pause_upper_bits")


# =============================================================================
# 2 DIAG stop and RESUME around a long pause
# =============================================================================
def diag_program(pause):
    return parse("{any(w0); up(r0); pause(%d); down(r0,w1); up(r1)}" % pause)


async def stop_in_pause(env, cid, pause):
    """DIAG with STOP_N 1 on a fail of the last read before the pause, so
    the slot stops inside it. Returns (errors, cycles from the RESUME write
    to the first OP after the pause at the SRAM port)."""
    desc = env.descs[cid]
    program = diag_program(pause)
    plan = expand(program, desc)
    target = 2 * desc.words - 1
    faults = {cid: [diag_env.stuck_fault(plan[target], 0)]}
    label = "collar %d pause %#x" % (cid, pause)
    errors, runs, outcome = await diag_env.diag_case(env, [cid], program, faults, 1, label)
    stops = [stop for stop in outcome.stops if stop.collar == cid]
    if not stops or stops[0].resume != target + 1:
        return errors + ["%s: stops before OPs %s, the first before OP %d expected" % (
            label, [stop.resume for stop in stops], target + 1)], None
    stop = stops[0]
    ops = outcome.ops[cid]
    if stop.resume_cycle >= ops[target].cycle + pause:
        errors.append("%s: RESUME written in cycle %d, after the pause would have ended" % (
            label, stop.resume_cycle))
    return errors, ops[target + 1].cycle - stop.resume_cycle


async def stop_before_pause(env, cid, pause):
    """DIAG with STOP_N 1 on a fail of the first read of the element before
    the pause, so that the slot stops inside that element and the whole
    pause runs after RESUME with its exact length."""
    desc = env.descs[cid]
    program = diag_program(pause)
    plan = expand(program, desc)
    target = desc.words
    faults = {cid: [diag_env.stuck_fault(plan[target], 0)]}
    label = "collar %d stop before pause %#x" % (cid, pause)
    errors, runs, outcome = await diag_env.diag_case(env, [cid], program, faults, 1, label)
    stops = [stop.resume for stop in outcome.stops if stop.collar == cid]
    if not stops or not target < stops[0] < 2 * desc.words:
        errors.append("%s: stops before OPs %s, the first inside up(r0) expected" % (
            label, stops))
    ops = outcome.ops[cid]
    last = 2 * desc.words - 1
    if len(ops) > last + 1 and ops[last + 1].cycle - ops[last].cycle != pause + 1:
        errors.append("%s: OPs around the pause %d cycles apart, %d expected" % (
            label, ops[last + 1].cycle - ops[last].cycle, pause + 1))
    return errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def diag_resume_long_pause(dut):
    """A DIAG stop inside a pause of 0x2003 and of 0x12003 cycles resumes
    with the pause cycles left (interface 15.2), so the first OP after
    RESUME comes exactly 0x10000 cycles later with the longer pause. A stop
    just before the pause leaves the whole pause to run after RESUME."""
    env = await powered(dut)
    await env.write(REG["CTRL"], 0)
    short, longer = 0x2003, 0x1_2003
    failures = []
    for cid in DIAG_COLLARS:
        errors, after_short = await stop_in_pause(env, cid, short)
        failures += errors
        errors, after_long = await stop_in_pause(env, cid, longer)
        failures += errors
        env.log.info("collar %d: first OP %s and %s cycles after RESUME", cid,
                     after_short, after_long)
        if after_short is not None and after_long is not None and \
                after_long - after_short != longer - short:
            failures.append("collar %d: first OP after RESUME %d cycles later with a pause "
                            "%d cycles longer" % (cid, after_long - after_short,
                                                  longer - short))
        failures += await stop_before_pause(env, cid, short)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    diag_env.export_coverage("diag_resume_long_pause")


# =============================================================================
# 3 Order and background fields of a pause element
# =============================================================================
def fields_program(pause_fields):
    """Elements of every order and background with pause elements between
    them, one of them looping and one of length zero. pause_fields gives the
    (down, col_fast, bg) of each pause in turn, or None for all clear."""
    program = [
        Element(pause=True, pause_length=9),
        Element(ops=("w0",), col_fast=True, bg=1),
        Element(pause=True, pause_length=37),
        Element(ops=("r0", "w1"), bg=1),
        Element(pause=True, pause_length=0),
        Element(ops=("r1",), down=True, bg=1),
        Element(pause=True, pause_length=5, loop_en=True, loop_to=5, loop_count=2),
        Element(ops=("r1", "w0"), down=True, col_fast=True, bg=1),
        Element(pause=True, pause_length=4200),
        Element(ops=("r0",), bg=1),
        Element(pause=True, pause_length=3, last=True),
    ]
    pauses = [element for element in program if element.pause]
    for element, fields in zip(pauses, pause_fields or [(False, False, 0)] * len(pauses)):
        element.down, element.col_fast, element.bg = fields
    return program


# every pause with its own fields, each field set somewhere
PAUSE_FIELDS = [(True, True, 3), (True, False, 2), (False, True, 3), (True, True, 0),
                (False, False, 2), (True, True, 1)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pause_fields_ignored(dut):
    """Pause elements with down, col_fast and bg set run exactly like the
    same program with those fields clear. Interface 7.1 gives a pause
    element no address and no OP, and 7.2 states that it ignores the three
    fields. The store reads back the fields as written."""
    env = await powered(dut)
    failures = []
    with_fields = fields_program(PAUSE_FIELDS)
    words = encode_program(with_fields)
    await env.load_program(with_fields)
    for index, (ops, ctrl) in enumerate(words):
        got = (await env.read(REG["UC_OPS"] + 8 * index),
               await env.read(REG["UC_CTRL"] + 8 * index))
        if got != (ops, ctrl):
            failures.append("element %d reads back %#010x %#010x, written %#010x %#010x" % (
                index, got[0], got[1], ops, ctrl))
    set_ops, errors = await march(env, "fields set", with_fields, FIELD_COLLARS)
    failures += errors
    clear_ops, errors = await march(env, "fields clear", fields_program(None), FIELD_COLLARS)
    failures += errors
    for cid in FIELD_COLLARS:
        set_run = [(op.cycle - set_ops[cid][0].cycle, op.write, op.addr, op.wdata)
                   for op in set_ops[cid]]
        clear_run = [(op.cycle - clear_ops[cid][0].cycle, op.write, op.addr, op.wdata)
                     for op in clear_ops[cid]]
        if set_run != clear_run:
            first = next((k for k, (a, b) in enumerate(zip(set_run, clear_run)) if a != b),
                         min(len(set_run), len(clear_run)))
            failures.append("collar %d: the runs differ from OP %d (%d and %d OPs)" % (
                cid, first, len(set_run), len(clear_run)))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("pause_fields_ignored")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "long_pauses",
    "pause_upper_bits",
    "diag_resume_long_pause",
    "pause_fields_ignored",
]


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_pause(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_pause_programs():
    """The programs pass on a fault-free memory in the model, their pauses
    use the bits the cases name, and the field program sets every field."""
    descs = hmb_env.build_descriptors("test")
    assert PAUSE_BIT_13 >> 13 == 1 and PAUSE_BIT_16 >> 16 == 1
    assert TRAILING_PAUSE >> 13 == 1
    for cid in PAUSE_COLLARS + DIAG_COLLARS + FIELD_COLLARS:
        for program in (long_pause_program(), diag_program(0x1_2003),
                        fields_program(PAUSE_FIELDS)):
            assert not FaultyMemory(descs[cid]).run(program), (cid, program)
    program = fields_program(PAUSE_FIELDS)
    pauses = [element for element in program if element.pause]
    assert any(element.down for element in pauses)
    assert any(element.col_fast for element in pauses)
    assert {element.bg for element in pauses} == {0, 1, 2, 3}
    for cid in DIAG_COLLARS:
        runs, _ = diag_memories(descs, [cid], diag_program(0x2003))
        assert runs and descs[cid].words >= 16
