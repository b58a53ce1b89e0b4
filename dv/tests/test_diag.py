# =============================================================================
# test_diag.py : diagnosis, stop and resume and the fail log
# =============================================================================

import os
import re

import cocotb
import pytest
from cocotb.triggers import ClockCycles

import hmb_env
from diag_env import (CONFIG_FAIL_LOG, FLOG, check_diag, cover_diag_event,
                      cover_scenario, diag_case, export_coverage, faults_for_nth,
                      high_address, load_diag_faults, raw_access, read_entry,
                      read_log, run_diag, seeded, stuck_fault)
from hmb_env import (ERR_CMD, ERR_WEIGHT, LANE_TO_PORT, NOT_TESTED, OPC, REG, ST_BUSY,
                     ST_STOPPED, STATUS_NAME, Env, expand, fault, final_checks, parse,
                     powered, program_of)
from hmb_model import Descriptor
from hmb_model import diag as model
from hmb_model.memory import Fault
from hmb_model.ra import early_abort

WATCHDOG_US = 2000

# collars by read latency and distance
NEAR = 0          # read latency 1, distance 0
LONGEST = 11      # read latency 3, distance 6, the longest round trip
MIDDLE = 1        # read latency 2, distance 1
FAR_FAST = 6      # read latency 1, distance 6
KIND_COLLARS = [NEAR, MIDDLE, FAR_FAST, LONGEST]

PAUSE = 200


# =============================================================================
# Shared steps
# =============================================================================
async def command_refused(env, opcode, busy):
    """Write a command that must be refused; returns an error line or None."""
    await env.write(REG["ERROR"], ERR_CMD)
    await env.command(opcode)
    hmb_env.cover_command(OPC.get(opcode, opcode), busy)
    await ClockCycles(env.dut.clk, 2)
    if not (await env.read(REG["ERROR"])) & ERR_CMD:
        return "%s with %s did not set ERROR.CMD" % (opcode, "BUSY" if busy else "idle")
    await env.write(REG["ERROR"], ERR_CMD)
    return None


def report(env, failures):
    for line in failures:
        env.log.error(line)
    assert not failures, "%d failures, the first:\n%s" % (len(failures),
                                                          "\n".join(failures[:30]))


# =============================================================================
# Stop scenarios
# =============================================================================
CALIBRATION = "{any(w0); up(r0); up(r0)}"


async def calibrate(env, collars):
    """Stop delay and resume latency of each collar, from a stop inside an
    element, which the scenarios use to aim a stop at a chosen OP.

    The delay is the number of cycles of OPs issued after the read that
    reaches STOP_N. The resume latency is the number of cycles from the
    RESUME write to the lane cycle of the next OP.
    """
    program = parse(CALIBRATION)
    faults, targets = {}, {}
    for cid in collars:
        desc = env.descs[cid]
        plan = expand(program, desc)
        targets[cid] = desc.words + desc.words // 2
        faults[cid] = [stuck_fault(plan[targets[cid]], 0)]
    errors, runs, outcome = await diag_case(env, collars, program, faults, 1, "calibration")
    timing = {}
    for run in runs:
        first = next((stop for stop in outcome.stops if stop.collar == run.collar), None)
        if first is None or not targets[run.collar] < first.resume < len(run.plan):
            errors.append("calibration: collar %d did not stop inside its element" % run.collar)
            continue
        delay = run.plan[first.resume - 1].cycle - run.plan[targets[run.collar]].cycle
        latency = (outcome.ops[run.collar][first.resume].cycle - first.resume_cycle
                   - (LANE_TO_PORT + run.desc.distance))
        timing[run.collar] = (delay, latency)
        env.log.info("calibration collar %d: stop %d cycles after the read, resume "
                     "latency %d cycles", run.collar, delay, latency)
    return timing, errors


def scenario(kind, desc, delay):
    """Program, target read, extra cells and the resume point aimed at."""
    words = desc.words
    if kind == "boundary":
        program = parse("{any(w0); up(r0); up(r0,w1); down(r1,w0)}")
        aim = 2 * words
        target = aim - 1 - delay
        return program, target, [], aim, target >= words
    if kind == "loop":
        program = parse("{any(w0); up(w1); down(r1); up(r1,w0); down(r0)}")
        program[2].loop_en, program[2].loop_to, program[2].loop_count = True, 1, 2
        aim = 3 * words
        target = aim - 1 - delay
        return program, target, [], aim, target >= 2 * words
    if kind == "reversal":
        program = parse("{any(w0); up(r0,w1); down(r1,w0); up(r0)}")
        plan = expand(program, desc)
        target = words + 2 * (words - 1)
        after = plan[target + 2]
        assert after.addr == plan[target].addr and after.elem == 2
        return program, target, [stuck_fault(after, 1)], target + 2, True
    if kind == "pause":
        program = parse("{any(w0); up(r0); pause(%d); down(r0,w1); up(r1)}" % PAUSE)
        target = 2 * words - 1
        return program, target, [], 2 * words, True
    raise ValueError(kind)


def candidates_before(program, desc, target):
    plan = expand(program, desc)
    return len({plan[i].addr for i in range(target) if not plan[i].write} -
               {plan[target].addr})


async def stop_scenario(dut, kind):
    """Stops aimed at one kind of position, n = 1, 2 and random, on collars
    with every read latency and distance 0 and 6."""
    env = await powered(dut)
    timing, failures = await calibrate(env, KIND_COLLARS)
    collars = [cid for cid in KIND_COLLARS if cid in timing]
    rng = seeded("stop", kind)
    setups = {}
    for cid in collars:
        setups[cid] = scenario(kind, env.descs[cid], timing[cid][0])
        if not setups[cid][4]:
            env.log.info("%s: collar %d too small for a stop delay of %d", kind, cid,
                         timing[cid][0])
    collars = [cid for cid in collars if setups[cid][4]]
    room = {cid: candidates_before(setups[cid][0], env.descs[cid], setups[cid][1]) + 1
            for cid in collars}
    drawn = min(rng.randint(3, 15), max(room.values()))
    for stop_n in (1, 2, drawn):
        # memories too small for a large n sit out the drawn run
        faults = {}
        for cid in [cid for cid in collars if room[cid] >= stop_n]:
            program, target, extra, aim, _ = setups[cid]
            faults[cid], reached = faults_for_nth(env.descs[cid], program, target, stop_n,
                                                  seeded(kind, cid, stop_n), extra)
            assert reached == stop_n, "collar %d: only %d fails placed" % (cid, reached)
        program = setups[collars[0]][0]
        errors, runs, outcome = await diag_case(env, sorted(faults), program, faults,
                                                stop_n, "%s n=%d" % (kind, stop_n))
        failures += errors
        cover_scenario(kind, stop_n)
        for run in runs:
            program, target, extra, aim, _ = setups[run.collar]
            first = next((stop for stop in outcome.stops if stop.collar == run.collar), None)
            if first is None:
                continue
            env.log.info("%s n=%d collar %d: read OP %d stopped the slot before OP %d, "
                         "aimed at OP %d (%s)", kind, stop_n, run.collar, target,
                         first.resume, aim, model.stop_kind(run.plan, first.resume))
            if kind == "pause" and first.resume == aim:
                failures += check_remaining_pause(env, run, outcome, first, target,
                                                  timing[run.collar], stop_n)
    report(env, failures)
    await final_checks(env)
    export_coverage("stop_" + kind)


def check_remaining_pause(env, run, outcome, stop, target, timing, stop_n):
    """After RESUME the slot idles for exactly the pause cycles left at the stop."""
    delay, latency = timing
    desc = run.desc
    last = run.plan[stop.resume - 1].cycle
    spent = run.plan[target].cycle + delay - last
    left = PAUSE - spent
    first = (outcome.ops[run.collar][stop.resume].cycle - stop.resume_cycle
             - (LANE_TO_PORT + desc.distance))
    want = latency + left
    cover_diag_event("remaining_pause")
    env.log.info("pause n=%d collar %d: stopped %d cycles into the pause, next OP %d "
                 "cycles after RESUME, expected %d", stop_n, run.collar, spent, first, want)
    if abs(first - want) > 1:
        return ["pause n=%d collar %d: next OP %d lane cycles after RESUME, expected %d "
                "(resume latency %d plus %d pause cycles left)" % (
                    stop_n, run.collar, first, want, latency, left)]
    return []


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def stop_boundary(dut):
    """Stop aimed exactly at an element boundary."""
    await stop_scenario(dut, "boundary")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def stop_reversal(dut):
    """Stop on a fail on the last read before a direction reversal."""
    await stop_scenario(dut, "reversal")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def stop_loop(dut):
    """Stop aimed exactly at the loop back of a loop body."""
    await stop_scenario(dut, "loop")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def stop_pause(dut):
    """Stop that falls inside a retention pause."""
    await stop_scenario(dut, "pause")


# =============================================================================
# Design review case R-1
# =============================================================================
def review_faults(desc, first):
    """Stuck-at cells on consecutive words, one coupling pair and one SA0 cell."""
    width = desc.width
    items = [fault("SA1", first + k, (3 * k) % width) for k in range(6)]
    items.append(fault("CF_INV", first + 10, 3 % width, aggressor_index=first + 8,
                       aggressor_bit=3 % width, trigger="up"))
    items.append(fault("SA0", first + 13, 2 % width))
    return items


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def design_review(dut):
    """March C stopped on the nth fail of up(r0,w1), resumed, whole log and
    port OPs against the model (design review case R-1)."""
    env = await powered(dut)
    program = program_of("march_c")
    failures = []
    faults = {NEAR: review_faults(env.descs[NEAR], 2),
              LONGEST: review_faults(env.descs[LONGEST], 4)}
    for stop_n, collars in ((3, [NEAR, LONGEST]), (5, [LONGEST]), (1, [NEAR, LONGEST])):
        runs, _ = model.diag_memories(env.descs, collars, program, faults)
        for run in runs:
            nth = run.fails[stop_n - 1]
            assert nth.elem == 1 and run.fails[stop_n].elem == 1, \
                "collar %d: fail %d not inside up(r0,w1)" % (run.collar, stop_n)
        chosen = {cid: faults[cid] for cid in collars}
        errors, runs, outcome = await diag_case(env, collars, program, chosen, stop_n,
                                                "march_c n=%d" % stop_n)
        failures += errors
        cover_scenario("design_review", stop_n)
    for cid in (NEAR, LONGEST):
        repair, fields, flags = await env.rrf_read(cid)
        if fields != [0] * 8 or flags:
            failures.append("collar %d: DIAG wrote the repair register file %r" % (cid, fields))
    report(env, failures)
    await final_checks(env)
    export_coverage("design_review")


# =============================================================================
# Overflow and log access
# =============================================================================
def looped_march(passes):
    program = parse("{any(w0); up(r0,w1); down(r1,w0)}")
    program[2].loop_en, program[2].loop_to, program[2].loop_count = True, 1, passes - 1
    return program


def many_faults(desc, count):
    items = []
    for k in range(count):
        kind = "SA1" if k % 2 == 0 else "SA0"
        items.append(fault(kind, (5 * k + 1) % desc.words, (7 * k) % desc.width))
    return items


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def overflow_and_dump(dut):
    """More than 128 fails without a stop, dumps while running and after,
    the pointer wrap, zero entries above COUNT and STOP_N above 96."""
    env = await powered(dut)
    failures = []

    # presence and reset values
    config = await env.read(REG["CONFIG"])
    if not config & CONFIG_FAIL_LOG:
        failures.append("CONFIG %#x reports no fail log" % config)
    for name in ("CTRL", "STATUS", "PTR"):
        value = await env.read(FLOG[name])
        if value:
            failures.append("FLOG_%s reads %#x after reset" % (name, value))
    await env.write(FLOG["CTRL"], 0xFFFFFFFF)
    if await env.read(FLOG["CTRL"]) != 0xFF:
        failures.append("FLOG_CTRL reserved bits writable")
    await env.write(FLOG["PTR"], 0xFFFFFFFF)
    if await env.read(FLOG["PTR"]) != 0x7F:
        failures.append("FLOG_PTR reserved bits writable")
    await env.write(FLOG["STATUS"], 0, error=True)
    await env.write(FLOG["DATA"], 0, error=True)

    # overflow across two memories, dump refused while running
    program = looped_march(10)
    faults = {NEAR: many_faults(env.descs[NEAR], 1), LONGEST: many_faults(env.descs[LONGEST], 16)}
    runs, _ = model.diag_memories(env.descs, [NEAR, LONGEST], program, faults)
    total = sum(len(run.fails) for run in runs)
    assert total > model.FLOG_DEPTH + 20, "only %d fails" % total
    refused = []

    async def probe(env, outcome):
        data, error = await raw_access(env, FLOG["CTRL"], write=True, data=7)
        if not error or await env.read(FLOG["CTRL"]) != 0:
            failures.append("FLOG_CTRL written while running")
        counts = []
        for _ in range(12):
            await ClockCycles(env.dut.clk, 40)
            status = await env.status()
            if not status & ST_BUSY:
                break
            data, error = await raw_access(env, FLOG["DATA"] + 4 * (len(counts) % 7))
            refused.append((data, error))
            value, error = await raw_access(env, FLOG["STATUS"])
            if error:
                failures.append("FLOG_STATUS refused while running")
            counts.append(value & 0xFF)
        if counts != sorted(counts) or not counts or counts[-1] == 0:
            failures.append("FLOG_STATUS.COUNT while running: %r" % counts)

    await load_diag_faults(env, faults)
    outcome = await run_diag(env, [NEAR, LONGEST], program, 0, after_start=probe)
    failures += ["overflow: %s" % e for e in
                 await check_diag(env, runs, [], 0, outcome)]
    if not refused or any(item != (0, 1) for item in refused):
        failures.append("FLOG_DATA while running: (data, PSLVERR) %r" % refused[:4])
    cover_diag_event("dump_refused_running")
    cover_diag_event("dump_served_idle")
    if outcome.final.dropped == total - model.FLOG_DEPTH:
        cover_diag_event("log_overflow")

    # pointer wrap and entries above COUNT
    await env.write(FLOG["PTR"], 127)
    words = await read_entry(env)
    want = model.entry_words(model.uninterrupted_log(runs)[127])
    if words != want:
        failures.append("entry 127 reads %r, model %r" % (words, want))
    if await env.read(FLOG["PTR"]) != 0:
        failures.append("FLOG_PTR does not wrap from 127 to 0")
    cover_diag_event("pointer_wrap")

    # STOP_N above 96 is taken as 96; entries at and above COUNT read zero
    stopped = {}

    async def above_count(env, outcome, stop):
        count = len(stop.image.entries)
        await env.write(FLOG["PTR"], count)
        stopped[stop.resume] = await read_entry(env)
        cover_diag_event("dump_served_stopped")

    program = looped_march(8)
    faults = {LONGEST: many_faults(env.descs[LONGEST], 16)}
    errors, runs, outcome = await diag_case(env, [LONGEST], program, faults, 200,
                                            "STOP_N 200", on_stop=above_count)
    failures += errors
    if await env.read(FLOG["CTRL"]) != 200:
        failures.append("FLOG_CTRL does not hold 200")
    if not outcome.stops or len(outcome.stops[0].image.entries) < 96:
        failures.append("STOP_N 200: no stop on the 96th fail")
    for resume, words in stopped.items():
        if any(words):
            failures.append("entry above COUNT reads %r while stopped" % words)
    cover_diag_event("stop_n_above_96")
    report(env, failures)
    await final_checks(env)
    export_coverage("overflow_and_dump")


# =============================================================================
# Commands around a stop
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def commands_while_stopped(dut):
    """TEST, DIAG, RESUME and ABORT while stopped and while running, DIAG
    with nothing enabled and with a memory over the budget."""
    env = await powered(dut)
    failures = []
    program = program_of("march_c")
    faults = {NEAR: review_faults(env.descs[NEAR], 2),
              LONGEST: review_faults(env.descs[LONGEST], 4)}

    # RESUME while idle
    message = await command_refused(env, "RESUME", False)
    failures += [message] if message else []
    cover_diag_event("resume_while_idle")

    # commands while stopped, then ABORT at the second stop
    async def stopped_commands(env, outcome, stop):
        if len(outcome.stops) == 1:
            count = (await env.read(FLOG["STATUS"])) & 0xFF
            for opcode, event in (("TEST", "test_while_stopped"),
                                  ("DIAG", "diag_while_stopped")):
                message = await command_refused(env, opcode, True)
                if message:
                    failures.append(message + " while stopped")
                status = await env.status()
                if status & (ST_BUSY | ST_STOPPED) != ST_BUSY | ST_STOPPED:
                    failures.append("%s while stopped left STATUS %#x" % (opcode, status))
                cover_diag_event(event)
            if (await env.read(FLOG["STATUS"])) & 0xFF != count:
                failures.append("refused commands changed the log")
            cover_diag_event("resume_while_stopped")
            return "resume"
        return "abort"

    runs, _ = model.diag_memories(env.descs, [NEAR, LONGEST], program, faults)
    await load_diag_faults(env, faults)
    await env.write(REG["IRQ"], 1)
    outcome = await run_diag(env, [NEAR, LONGEST], program, 3, on_stop=stopped_commands)
    failures += outcome.errors
    cover_diag_event("abort_while_stopped")
    if len(outcome.stops) != 2 or not outcome.aborted:
        failures.append("abort while stopped: %d stops, aborted %s" % (
            len(outcome.stops), outcome.aborted))
    else:
        last = outcome.stops[-1]
        failures += await check_aborted(env, runs, outcome, last.collar, last.resume,
                                        last.image.entries, "abort while stopped")

    # RESUME while running is refused and leaves the march alone
    async def resume_running(env, outcome):
        await ClockCycles(env.dut.clk, 150)
        message = await command_refused(env, "RESUME", True)
        if message:
            failures.append(message + " while running")
        cover_diag_event("resume_while_running")

    runs, _ = model.diag_memories(env.descs, [LONGEST], program, faults)
    outcome = await run_diag(env, [LONGEST], program, 0, after_start=resume_running)
    failures += ["RESUME while running: %s" % e for e in
                 await check_diag(env, runs, [], 0, outcome)]

    # ABORT while running
    async def abort_running(env, outcome):
        await ClockCycles(env.dut.clk, 120)
        await env.command("ABORT")
        hmb_env.cover_command(OPC["ABORT"], True)
        outcome.aborted = True

    runs, _ = model.diag_memories(env.descs, [LONGEST, 12], program, faults)
    await env.write(REG["IRQ"], 1)
    outcome = await run_diag(env, [LONGEST, 12], program, 0, after_start=abort_running)
    failures += outcome.errors
    done = len(outcome.ops[LONGEST])
    if not 0 < done < len(runs[0].plan):
        failures.append("abort while running came after %d of %d OPs" % (
            done, len(runs[0].plan)))
    fails = runs[0].fails_between(0, done)
    failures += await check_aborted(env, runs, outcome, LONGEST, None,
                                    [runs[0].entries[k] for k in fails], "abort while running")
    cover_diag_event("abort_while_running")

    # nothing enabled clears the log and ends at once
    await env.write(REG["IRQ"], 1)
    await env.write(REG["ERROR"], 0x1F)
    outcome = await run_diag(env, [], None, 0)
    if (await env.read(FLOG["STATUS"])) or outcome.final.entries:
        failures.append("DIAG with nothing enabled left the log with %d entries" % len(
            outcome.final.entries))
    if (await env.read(REG["ERROR"])) & ERR_CMD or not (await env.read(REG["IRQ"])) & 1:
        failures.append("DIAG with nothing enabled: ERROR.CMD set or IRQ.DONE clear")
    if await env.all_status() != [NOT_TESTED] * env.nc:
        failures.append("DIAG with nothing enabled: a memory status is not NOT_TESTED")
    cover_diag_event("diag_nothing_enabled")

    # budget rule
    await env.write(REG["BUDGET"], 30)
    heavy = 3
    assert env.descs[heavy].weight > 30 >= env.descs[NEAR].weight
    errors, runs, outcome = await diag_case(env, [NEAR, heavy], program,
                                            {NEAR: faults[NEAR]}, 3, "budget 30", budget=30)
    failures += errors
    if not (await env.read(REG["ERROR"])) & ERR_WEIGHT:
        failures.append("DIAG over the budget did not set ERROR.WEIGHT")
    await env.write(REG["BUDGET"], 0xFFF)
    await env.write(REG["ERROR"], ERR_WEIGHT)
    cover_diag_event("diag_weight_skip")
    report(env, failures)
    await final_checks(env)
    export_coverage("commands_while_stopped")


async def check_aborted(env, runs, outcome, collar, issued, logged, label):
    """State after an ABORT in DIAG: the memory and every later one
    NOT_TESTED, the port OPs a prefix of the plan, collars released."""
    errors = []
    status = await env.status()
    if status & (ST_BUSY | ST_STOPPED):
        errors.append("%s: STATUS %#x after the command" % (label, status))
    if not (await env.read(REG["IRQ"])) & 1:
        errors.append("%s: IRQ.DONE not set" % label)
    states = await env.all_status()
    order = [run.collar for run in runs]
    for run in runs[order.index(collar):]:
        if states[run.collar] != NOT_TESTED:
            errors.append("%s: collar %d status %s" % (label, run.collar,
                                                        STATUS_NAME[states[run.collar]]))
        if run.collar != collar and outcome.ops[run.collar]:
            errors.append("%s: collar %d started after the abort" % (label, run.collar))
    run = runs[order.index(collar)]
    ops = outcome.ops[collar]
    if issued is not None and len(ops) != issued:
        errors.append("%s: %d OPs after the stop at OP %d" % (label, len(ops), issued))
    errors += model_prefix(env, run, ops)
    if (int(env.dut.func_busy.value) >> collar) & 1:
        errors.append("%s: collar %d still selected" % (label, collar))
    image = await read_log(env, errors, label)
    if image.entries != logged:
        errors.append("%s: log holds %d entries, %d expected" % (
            label, len(image.entries), len(logged)))
    return errors


def model_prefix(env, run, ops):
    errors = []
    for index, (want, got) in enumerate(zip(run.plan, ops)):
        image = hmb_env.port_image(run.desc, want, None, env.dw)
        if (bool(got.write), got.addr) != image[:2]:
            errors.append("collar %d OP %d differs from the plan" % (run.collar, index))
            break
    return errors


# =============================================================================
# Reset while stopped
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def reset_while_stopped(dut):
    """rst_n while stopped, an APB access in the first cycle after reset,
    then a full DIAG."""
    env = await powered(dut)
    failures = []
    program = program_of("march_c")
    faults = {LONGEST: review_faults(env.descs[LONGEST], 4)}

    async def reset_now(env, outcome, stop):
        await env.reset(6, first_addr=FLOG["STATUS"])
        return "leave"

    await load_diag_faults(env, faults)
    outcome = await run_diag(env, [LONGEST], program, 2, on_stop=reset_now)
    if not outcome.stops:
        failures.append("no stop before the reset")
    value, _ = env.first_result
    if value:
        failures.append("FLOG_STATUS reads %#x in the first access after reset" % value)
    status = await env.status()
    if status & ST_STOPPED or not status & ST_BUSY:
        failures.append("STATUS %#x after reset, expected BUSY without STOPPED" % status)
    await env.power_on()
    cover_diag_event("reset_while_stopped")
    if await env.all_status() != [NOT_TESTED] * env.nc:
        failures.append("a memory status survived the reset")
    if int(dut.func_busy.value):
        failures.append("func_busy %#x after power-on" % int(dut.func_busy.value))
    errors, runs, outcome = await diag_case(env, [LONGEST], program, faults, 2, "after reset")
    failures += errors
    report(env, failures)
    await final_checks(env)
    export_coverage("reset_while_stopped")


# =============================================================================
# Fail on the last read
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def last_read_before_end(dut):
    """STOP_N reached on the last read before END: the memory completes and
    the next one runs."""
    env = await powered(dut)
    failures = []
    program = program_of("march_c")
    faults = {cid: [fault("SA1", high_address(env.descs[cid]), 5 % env.descs[cid].width)]
              for cid in (NEAR, LONGEST)}
    runs, _ = model.diag_memories(env.descs, [NEAR, LONGEST], program, faults)
    for run in runs:
        assert run.fail_ops[-1] == len(run.plan) - 1 and len(run.fails) == 4
    for stop_n in (4, 1):
        errors, runs, outcome = await diag_case(env, [NEAR, LONGEST], program, faults,
                                                stop_n, "last read n=%d" % stop_n)
        failures += errors
        for run in runs:
            stops = [stop for stop in outcome.stops if stop.collar == run.collar]
            if stop_n == 4 and stops:
                failures.append("collar %d stopped on its last read" % run.collar)
        cover_scenario("last_read", stop_n)
    cover_diag_event("last_read_completes")
    report(env, failures)
    await final_checks(env)
    export_coverage("last_read_before_end")


# =============================================================================
# Early abort under DIAG
# =============================================================================
MUST_ROW = 5        # one spare row, three spare IOs


def diagonal_faults(desc, count):
    """SA1 cells on distinct rows and IOs, a pivot each."""
    return [fault("SA1", desc.address(2 * k + 1, 0), (3 * k) % desc.width)
            for k in range(count)]


def wide_row_faults(desc, rows, count):
    """count SA1 cells in one word of each row."""
    return [fault("SA1", desc.address(row, 0), (5 * k) % desc.width)
            for row in rows for k in range(count)]


def abort_points(runs):
    """Position in the fail list and plan index of the read that makes each
    memory irreparable."""
    points = {}
    for run in runs:
        found = early_abort(run.fails, run.desc.spare_rows, run.desc.spare_cols)
        assert found is not None, "collar %d: no early abort in the model" % run.collar
        points[run.collar] = (found.index, run.fail_ops[found.index])
        assert run.fail_ops[found.index] < len(run.plan) // 2, \
            "collar %d: early abort in the second half of the program" % run.collar
    return points


async def spares_unused(env, collars):
    errors = []
    for cid in collars:
        repair, _, _ = await env.rrf_read(cid)
        if repair.rows or repair.cols:
            errors.append("collar %d: valid spares %r before the test" % (cid, repair))
    return errors


async def halts_under_test(env, program, faults, points, label):
    """TEST with ABORT_STOP set: every memory stops after its abort read and
    ends FAIL."""
    errors = []
    collars = sorted(faults)
    await load_diag_faults(env, faults)
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", collars, program)
    env.monitor_on = False
    for cid in collars:
        desc = env.descs[cid]
        plan = expand(program, desc)
        seen = env.ops[cid]
        number, op = points[cid]
        env.log.info("%s: collar %d issued %d of %d OPs, RA1 abort on fail %d (OP %d)",
                     label, cid, len(seen), len(plan), number + 1, op)
        if not op < len(seen) < len(plan):
            errors.append("%s: collar %d issued %d of %d OPs, RA1 abort on fail %d "
                          "(OP %d)" % (label, cid, len(seen), len(plan), number + 1, op))
        errors += ["%s: %s" % (label, error) for error in
                   hmb_env.compare_ops(cid, desc, plan[:len(seen)], seen, env.dw)[:3]]
        state = await env.mem_status(cid)
        if state != hmb_env.FAIL:
            errors.append("%s: collar %d status %s, expected FAIL" % (
                label, cid, STATUS_NAME[state] if state < 7 else state))
    counts = (await env.read(REG["CNT_PASS"]), await env.read(REG["CNT_FAIL"]))
    if counts != (0, len(collars)):
        errors.append("%s: CNT_PASS %d CNT_FAIL %d, expected 0 and %d" % (
            label, counts[0], counts[1], len(collars)))
    return errors


def ran_to_end(runs, outcome, points, label):
    errors = []
    for run in runs:
        issued = len(outcome.ops[run.collar])
        number, op = points[run.collar]
        if issued != len(run.plan):
            errors.append("%s: collar %d issued %d of %d OPs with ABORT_STOP set, RA1 "
                          "abort on fail %d (OP %d)" % (label, run.collar, issued,
                                                         len(run.plan), number + 1, op))
    return errors


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def early_abort_diag(dut):
    """ABORT_STOP set and more pivots than spares: TEST stops both memories,
    DIAG runs them to the end with the whole log, the next TEST stops them
    again."""
    env = await powered(dut)
    program = program_of("march_c")
    faults = {2: diagonal_faults(env.descs[2], 5),
              LONGEST: diagonal_faults(env.descs[LONGEST], 9)}
    collars = sorted(faults)
    runs, _ = model.diag_memories(env.descs, collars, program, faults)
    points = abort_points(runs)
    failures = await spares_unused(env, collars)
    await env.write(REG["CTRL"], 1)

    failures += await halts_under_test(env, program, faults, points, "TEST before DIAG")

    errors, runs, outcome = await diag_case(env, collars, program, faults, 0, "DIAG")
    failures += errors
    failures += ran_to_end(runs, outcome, points, "DIAG")

    # the next TEST takes ABORT_STOP again
    failures += await halts_under_test(env, program, faults, points, "TEST after DIAG")
    control = await env.read(REG["CTRL"])
    if control != 1:
        failures.append("CTRL reads %#x after DIAG" % control)
    await env.write(REG["CTRL"], 0)
    cover_diag_event("early_abort_runs_on")
    report(env, failures)
    await final_checks(env)
    export_coverage("early_abort_diag")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def early_abort_diag_resume(dut):
    """ABORT_STOP set, STOP_N on a fail after each early abort: the stops, the
    log at each stop and the whole program after every RESUME."""
    env = await powered(dut)
    program = program_of("march_c")
    faults = {MUST_ROW: wide_row_faults(env.descs[MUST_ROW], (3, 10, 17), 4),
              2: diagonal_faults(env.descs[2], 5)}
    collars = sorted(faults)
    runs, _ = model.diag_memories(env.descs, collars, program, faults)
    points = abort_points(runs)
    # the first stop falls on the fail after the later abort
    stop_n = max(number for number, _ in points.values()) + 2
    for run in runs:
        window = run.window(0, stop_n)
        assert window is not None and window.required and window.nth > points[run.collar][0], \
            "collar %d: no stop due after the early abort" % run.collar
    failures = await spares_unused(env, collars)
    await env.write(REG["CTRL"], 1)

    errors, runs, outcome = await diag_case(env, collars, program, faults, stop_n,
                                            "DIAG STOP_N %d" % stop_n)
    failures += errors
    failures += ran_to_end(runs, outcome, points, "DIAG STOP_N %d" % stop_n)
    for run in runs:
        _, op = points[run.collar]
        first = next((stop for stop in outcome.stops if stop.collar == run.collar), None)
        if first is None or first.resume <= op:
            failures.append("collar %d: no stop after the RA1 abort at OP %d" % (
                run.collar, op))
    await env.write(REG["CTRL"], 0)
    cover_diag_event("early_abort_runs_on")
    report(env, failures)
    await final_checks(env)
    export_coverage("early_abort_diag_resume")


# =============================================================================
# Build without the fail log
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fail_log_absent(dut):
    """FAIL_LOG_EN = 0: reset, power-on, DIAG and RESUME refused, FLOG
    registers zero, a TEST run."""
    env = Env(dut)
    await env.start()
    status, waits = env.first_result
    failures = []
    if not status & ST_BUSY:
        failures.append("STATUS.BUSY low during power-on")
    await env.power_on()
    config = await env.read(REG["CONFIG"])
    if config & CONFIG_FAIL_LOG:
        failures.append("CONFIG %#x reports a fail log" % config)
    for opcode, event in (("DIAG", "diag_refused_absent"), ("RESUME", "resume_refused_absent")):
        message = await command_refused(env, opcode, False)
        failures += [message] if message else []
        if (await env.status()) & ST_BUSY:
            failures.append("%s started without the fail log" % opcode)
        cover_diag_event(event)
    await env.write(FLOG["CTRL"], 5)
    await env.write(FLOG["PTR"], 3)
    for offset in [FLOG["CTRL"], FLOG["STATUS"], FLOG["PTR"]] + [FLOG["DATA"] + 4 * w
                                                               for w in range(7)]:
        data, error = await raw_access(env, offset)
        if data or error:
            failures.append("FLOG register %#x: data %#x PSLVERR %d" % (offset, data, error))
    cid = NEAR
    program = program_of("march_c")
    await env.load_faults(cid, [fault("SA0", 3, 1)])
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", [cid], program)
    env.monitor_on = False
    errors = hmb_env.compare_ops(cid, env.descs[cid], expand(program, env.descs[cid]),
                                 env.ops[cid], env.dw)
    failures += errors
    if await env.mem_status(cid) != hmb_env.FAIL:
        failures.append("TEST without the fail log: collar %d not FAIL" % cid)
    report(env, failures)
    await final_checks(env)
    export_coverage("fail_log_absent")


# =============================================================================
# Model rules
# =============================================================================
TINY = Descriptor(rows=8, mux_log2=1, width=8, read_lat=3, distance=6)


def tiny_runs():
    program = program_of("march_c")
    faults = {0: [Fault("SA1", index=k, bit=k) for k in range(2, 8)] +
              [Fault("CF_INV", index=12, bit=1, aggressor_index=10, aggressor_bit=1)],
              1: [Fault("SA0", index=9, bit=4)]}
    return model.diag_memories([TINY, TINY], [0, 1], program, faults)[0]


def test_model_entry_layout():
    entry = model.LogEntry(collar=0xA5, elem=0xC, op=5, loop=0x7E, row=0x2ABC, col=9,
                           bits=(1 << 143) | (1 << 64) | 3)
    words = model.entry_words(entry)
    assert words[0] == 0x7E_5CA5 and words[1] == 0x9_2ABC
    assert words[2] == 3 and words[4] == 1 and words[6] == 0x8000
    assert model.decode_entry(words) == entry


@pytest.mark.parametrize("stop_n", [1, 2, 3, 5, 96, 200])
def test_model_resume_keeps_every_fail(stop_n):
    runs = tiny_runs()
    whole = model.uninterrupted_log(runs)
    for delay in range(model.first_return(TINY) - 1, model.round_trip(TINY) + 1):
        stops = model.reference_stops(runs, stop_n, delay)
        assert model.check_stops(runs, stop_n, stops) == []
        images = model.predict_logs(runs, stops)
        assert [entry for image in images for entry in image.entries] == whole
        for image in images[:-1]:
            assert model.effective_stop(stop_n) <= len(image.entries) <= model.FLOG_DEPTH


def test_model_flags_late_and_missing_stops():
    runs = tiny_runs()
    late = model.reference_stops(runs, 2, model.round_trip(TINY) + model.STOP_SLACK + 1)
    assert late and any("round trip" in e for e in model.check_stops(runs, 2, late))
    stops = model.reference_stops(runs, 2, 10)
    assert any("no stop" in e for e in model.check_stops(runs, 2, stops[:-1]))
    high = high_address(TINY)
    runs = model.diag_memories([TINY], [0], program_of("march_c"),
                               {0: [Fault("SA1", index=high, bit=2)]})[0]
    assert runs[0].fail_ops[-1] == len(runs[0].plan) - 1
    assert model.check_stops(runs, 4, []) == []
    assert any("END" in e for e in model.check_stops(runs, 4, [(0, len(runs[0].plan))]))


def test_model_overflow():
    entries = [model.LogEntry(0, 1, 0, 0, k, 0, 1) for k in range(300)]
    image = model.log_image(entries)
    assert image.entries == entries[:128] and image.dropped == 172


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "design_review",
    "stop_boundary",
    "stop_reversal",
    "stop_loop",
    "stop_pause",
    "overflow_and_dump",
    "commands_while_stopped",
    "reset_while_stopped",
    "last_read_before_end",
    "early_abort_diag",
    "early_abort_diag_resume",
]
ABSENT_TESTS = ["fail_log_absent"]

SOURCES = hmb_env.TOP_SOURCES
ABSENT_NAME = "top_diag_absent"
ABSENT_FILE_LISTS = ["rtl/hmb_test.f", "rtl/hmb_sva.f"]


def absent_parameters():
    """Options of the testbench top that it declares, every one left out, so
    that the build has no fail log and shares the options-off model."""
    header = (hmb_env.ROOT / SOURCES[-1]).read_text().split(") (")[0]
    options = dict(FAIL_LOG_EN=0, FUSE_EN=0, TAP_EN=0)
    return {name: value for name, value in options.items()
            if re.search(r"\b%s\b" % name, header)}


def selected(request, function):
    return [item.callspec.params["testcase"] for item in request.session.items
            if item.module.__name__ == __name__ and item.originalname == function
            and hasattr(item, "callspec")]


def run_build(name, file_lists, parameters, cases):
    if not cases:
        return {}
    hmb_env.sim_build(name, "hmb_tb_top", SOURCES, file_lists, parameters)
    seed = int(os.environ.get("HMB_SEED", "1"))
    return hmb_env.sim_run_many(name, "hmb_tb_top", "test_diag", cases, seed)


# The fail log cases share the test build's model.
@pytest.fixture(scope="module")
def results(request):
    return run_build(hmb_env.TOP_NAME, hmb_env.TOP_FILE_LISTS, None,
                     selected(request, "test_diag"))


@pytest.fixture(scope="module")
def absent_results(request):
    return run_build(ABSENT_NAME, ABSENT_FILE_LISTS, absent_parameters(),
                     selected(request, "test_diag_absent"))


def check_result(name, results, testcase):
    total, failed = results[testcase]
    log = hmb_env.sim_log(name, testcase)
    assert total == 1, "%s did not run\n%s" % (testcase, hmb_env.failure_text(log))
    assert failed == 0, "%s failed\n%s" % (testcase, hmb_env.failure_text(log))


@pytest.mark.parametrize("testcase", TESTS)
def test_diag(results, testcase):
    check_result(hmb_env.TOP_NAME, results, testcase)


@pytest.mark.parametrize("testcase", ABSENT_TESTS)
def test_diag_absent(absent_results, testcase):
    check_result(ABSENT_NAME, absent_results, testcase)
