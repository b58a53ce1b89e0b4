# =============================================================================
# test_stress.py : full-rate fail stress of RA1, RA2 and the fail log
# =============================================================================

import itertools
import random

import cocotb
import pytest

import diag_env
import hmb_env
import known_issues
import scoreboard
from hmb_env import (ERR_TAG, PASS, REG, ST_BUSY, STATUS_NAME, TESTING, expand,
                     powered, program_of)
from hmb_model.diag import (MemoryRun, check_stops, compare_log, diag_memories,
                            predict_logs, reference_stops, stop_kind)
from hmb_model.fuse import RepairWord, empty_file
from hmb_model.memory import Repair
from hmb_model.microcode import Element

WATCHDOG_US = 8000
FULL_DEPTH = 7
MARCH_C_OVERHEAD = 16
REPORT_CYCLES = 1024

# March C with every read expecting the complement of the cell, so that
# every read of a fault-free memory fails on every IO (11N operations)
MARCH_C_COMPLEMENT = ("{any(w0); up(r1,w1); up(r0,w0); any(r1); down(r1,w1); "
                      "down(r0,w0); any(r1)}")

# Writes on the solid background and reads on the column stripe: on a
# memory without column mux every read fails on every odd IO, as a stuck-at
# column on each of them would
COLUMN_STRIPE = "{any(w0); bg=col up(r0,r0); bg=col down(r0); bg=col up(r0,r0)}"

STRESS_COLLARS = [0, 1, 2, 3, 4, 5, 6, 8]
COLUMN_COLLARS = [0, 5, 11, 13, 12, 14, 9, 15]


# =============================================================================
# Shared steps
# =============================================================================
async def watch_reports(env, collars, plans):
    """Poll MEM_STATUS until every memory has left TESTING in its first
    march; returns the cycle of the poll that saw each one leave."""
    left = {}
    started = set()
    pending = set(collars)
    while pending:
        cycle = env.cycle
        for word in sorted({cid // 8 for cid in pending}):
            value = await env.read(REG["MEM_STATUS"] + 4 * word)
            for cid in list(pending):
                if cid // 8 != word:
                    continue
                status = (value >> (4 * (cid % 8))) & 0xF
                if status == TESTING:
                    if cid not in started:
                        hmb_env.cover_status(TESTING, "REPAIR")
                    started.add(cid)
                elif cid in started or env.ops[cid]:
                    left[cid] = cycle
                    pending.discard(cid)
        assert env.cycle < 10_000_000
    return left


def report_latency(env, cid, plan, fails, left):
    """Cycles from the later of the last failing read issued and the last OP
    of the first march to the poll that saw the status leave TESTING, as
    ra2_latency measures it."""
    desc = env.descs[cid]
    seen = env.ops[cid][:len(plan)]
    index = {op.cycle: number for number, op in enumerate(plan)}
    issued = [index[fail.cycle] for fail in fails if index[fail.cycle] < len(seen)]
    reference = seen[-1].cycle
    if issued:
        reference = max(reference, seen[issued[-1]].cycle + desc.read_lat)
    return left - reference


async def stress_repair(env, fuse, collars, program, abort_stop, label, overhead=True,
                        every_read=True):
    """REPAIR on eight memories whose reads all fail; returns error lines."""
    errors = []
    models = {cid: scoreboard.RepairOutcomes(env.descs[cid], program, [], RepairWord())
              for cid in collars}
    plans = {cid: expand(program, env.descs[cid]) for cid in collars}
    await env.clear_faults()
    await env.load_program(program)
    await env.write(REG["CTRL"], abort_stop)
    await env.enable(collars)
    env.clear_ops()
    env.monitor_on = True
    mark = fuse.mark()
    t0 = await env.command("REPAIR")
    left = await watch_reports(env, collars, plans)
    await env.wait_idle(poll=8)
    env.monitor_on = False
    states = await env.all_status()
    for cid in collars:
        desc = env.descs[cid]
        plan = plans[cid]
        model = models[cid]
        ops = env.ops[cid]
        first = model.leaves[0].repairs[0]
        fails = scoreboard.filled_memory(desc, [], "zero").run(program, first, ops=plan)
        reads = sum(1 for op in plan if not op.write)
        if (every_read or desc.mux_log2 == 0) and len(fails) != reads:
            errors.append("%s: collar %d model fails %d of %d reads" % (
                label, cid, len(fails), reads))

        # every read of the first march issued on its planned cycle
        seen = ops[:len(plan)]
        partial = bool(abort_stop)
        errors += scoreboard.prefix_errors(cid, desc, plan, seen, env.dw, first, label) \
            if partial else ["%s: %s" % (label, line) for line in
                             hmb_env.compare_ops(cid, desc, plan, seen, env.dw, first)]
        if overhead and seen and len(seen) == len(plan):
            value = seen[-1].cycle - t0 + 1 - len(plan)
            print("STRESS_MARCH_C case=%s collar=%d distance=%d read_lat=%d overhead=%d" % (
                label, cid, desc.distance, desc.read_lat, value))
            if value > MARCH_C_OVERHEAD:
                errors.append("%s: collar %d March C overhead %d cycles, limit %d" % (
                    label, cid, value, MARCH_C_OVERHEAD))

        # report latency after the last fail
        latency = report_latency(env, cid, plan, fails, left[cid])
        print("STRESS_RA2_LATENCY case=%s collar=%d cycles=%d" % (label, cid, latency))
        if latency > REPORT_CYCLES:
            errors.append("%s: collar %d reported %d cycles after its last fail" % (
                label, cid, latency))

        # status, file word and the marches of every round
        _, fields, flags = await env.rrf_read(cid)
        word = RepairWord.from_registers(fields, flags)
        status = STATUS_NAME[states[cid]] if states[cid] < 7 else str(states[cid])
        hmb_env.cover_status(states[cid], "REPAIR")
        leaves = model.matching(status, word)
        if not leaves:
            errors.append("%s: collar %d %s with %s, model allows %s" % (
                label, cid, status, scoreboard.word_text(word),
                "; ".join(sorted({"%s %s" % (leaf.status, scoreboard.word_text(leaf.word))
                                  for leaf in model.leaves}))))
            continue
        chunks = scoreboard.split_marches(ops, len(plan))
        repairs = model.repairs_for(leaves[0], word)
        errors += scoreboard.march_errors(env, cid, chunks, repairs, plan, partial, label)
        if not partial and len(chunks) != len(repairs):
            errors.append("%s: collar %d ran %d marches, model %d" % (
                label, cid, len(chunks), len(repairs)))
    for cid in range(env.nc):
        if cid not in collars and env.ops[cid]:
            errors.append("%s: collar %d not enabled, %d OPs" % (label, cid, len(env.ops[cid])))
    errors += await accounted(env, label)
    if fuse.done_falls_since(mark):
        for cid in collars:
            await env.rrf_write(cid, [0] * 8)
        await env.run("LOAD", [])
    return errors


async def accounted(env, label):
    """No fail dropped: ERROR.TAG and CNT_TAGERR stay zero."""
    errors = []
    error = await env.read(REG["ERROR"])
    tagerr = await env.read(REG["CNT_TAGERR"])
    if error & ERR_TAG or tagerr:
        errors.append("%s: ERROR %#x CNT_TAGERR %d" % (label, error, tagerr))
    if env.sram_errors():
        errors.append("%s: SRAM model saw a port protocol error" % label)
    status = await env.status()
    if status & ST_BUSY:
        errors.append("%s: still busy" % label)
    await env.write(REG["ERROR"], 0x1F)
    await env.write(REG["IRQ"], 1)
    return errors


# =============================================================================
# Tests
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def every_read_fails(dut):
    """Eight memories at once whose every read fails on every IO, with the
    march running to its end and with early abort stopping it."""
    env, fuse = await powered(dut, fuse=True)
    program = hmb_env.parse(MARCH_C_COMPLEMENT)
    errors = await stress_repair(env, fuse, STRESS_COLLARS, program, 0, "full_march")
    errors += await stress_repair(env, fuse, STRESS_COLLARS, program, 1, "early_abort",
                                  overhead=False)
    hmb_env.cover_event("irreparable")
    hmb_env.export_coverage("every_read_fails")
    assert not errors, "\n".join(errors[:30])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stuck_columns(dut):
    """Eight memories whose reads fail on every odd IO or every odd
    column-mux position, so that columns and rows turn must-repair at the
    fail rate of one word per read cycle, followed by retest rounds."""
    env, fuse = await powered(dut, fuse=True)
    program = hmb_env.parse(COLUMN_STRIPE)
    errors = await stress_repair(env, fuse, COLUMN_COLLARS, program, 0, "stuck_columns",
                                 overhead=False, every_read=False)
    hmb_env.export_coverage("stuck_columns")
    assert not errors, "\n".join(errors[:30])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fail_log_full_rate(dut):
    """DIAG on memories whose every read fails: the log fills at one fail
    per cycle, and with STOP_N 96 the stop keeps every fail issued."""
    env, _ = await powered(dut, fuse=True)
    program = hmb_env.parse(MARCH_C_COMPLEMENT)
    collars = [12, 3]
    errors = []
    for stop_n in (0, 96):
        runs, skipped = diag_memories(env.descs, collars, program)
        await env.clear_faults()
        outcome = await diag_env.run_diag(env, collars, program, stop_n)
        lines = await diag_env.check_diag(env, runs, skipped, stop_n, outcome)
        errors += ["STOP_N %d: %s" % (stop_n, line) for line in lines]
        reads = sum(len(run.fails) for run in runs)
        env.log.info("STOP_N %d: %d failing reads, %d stops, %d entries at the end, "
                     "DROPPED %d", stop_n, reads, len(outcome.stops),
                     len(outcome.final.entries), outcome.final.dropped)
        errors += await accounted(env, "STOP_N %d" % stop_n)
    diag_env.cover_diag_event("log_overflow")
    diag_env.export_coverage("fail_log_full_rate")
    assert not errors, "\n".join(errors[:30])


# =============================================================================
# Eight memories at the worst pairs
# =============================================================================
def worst_pairs(descs, count=8):
    """The memories below full depth with the highest distance and read
    latency, and of equal pairs the higher collar ID, which starts later."""
    pool = [cid for cid in range(len(descs)) if cid != FULL_DEPTH]
    ranked = sorted(pool, key=lambda cid: (descs[cid].distance, descs[cid].read_lat, cid),
                    reverse=True)
    return sorted(ranked[:count])


def worst_pair_faults(desc):
    """One stuck-at-1 cell and one stuck-at-0 cell on another row and IO."""
    last = desc.rows - 1
    return [hmb_env.fault("SA1", desc.address(1 % desc.rows, 0), 0),
            hmb_env.fault("SA0", desc.address(last, desc.mux - 1), desc.width - 1)]


async def worst_pairs_run(env, fuse, opcode, enable_last=False):
    """March C on the eight worst-pair memories started by one command. Every
    OP of every march against the model, and the last OP of each first march
    within 11N + 16 cycles of the CMD write. With enable_last the ENABLE word
    that holds the eight is the last write before CMD."""
    collars = worst_pairs(env.descs)
    program = program_of("march_c")
    plans = {cid: expand(program, env.descs[cid]) for cid in collars}
    faults = {cid: worst_pair_faults(env.descs[cid]) if opcode == "REPAIR" else []
              for cid in collars}
    models = {cid: scoreboard.RepairOutcomes(env.descs[cid], program, faults[cid], RepairWord())
              for cid in collars}
    await env.clear_faults()
    for cid in collars:
        if faults[cid]:
            await env.load_faults(cid, faults[cid])
    await env.write(REG["CTRL"], 0)
    await env.load_program(program)
    if enable_last:
        await env.enable([])
    else:
        await env.enable(collars)
    env.clear_ops()
    env.monitor_on = True
    load_mark = len(env.loads)
    if enable_last:
        await env.write(REG["ENABLE"], sum(1 << cid for cid in collars))
    t0 = await env.command(opcode)
    await env.wait_idle(poll=8)
    env.monitor_on = False
    states = await env.all_status()
    errors = []
    rounds, words = {}, {}
    for cid in collars:
        desc = env.descs[cid]
        plan = plans[cid]
        ops = env.ops[cid]
        model = models[cid]
        label = "%s collar %d" % (opcode, cid)
        status = STATUS_NAME[states[cid]] if states[cid] < 7 else str(states[cid])
        hmb_env.cover_status(states[cid], opcode)
        if opcode == "TEST":
            if states[cid] != PASS or model.statuses() != {"PASS"}:
                errors.append("%s: %s, model %s" % (label, status, sorted(model.statuses())))
            errors += ["%s: %s" % (label, line)
                       for line in hmb_env.compare_ops(cid, desc, plan, ops, env.dw)]
        else:
            _, fields, flags = await env.rrf_read(cid)
            word = RepairWord.from_registers(fields, flags)
            leaves = model.matching(status, word)
            if not leaves:
                errors.append("%s: %s with %s, model allows %s" % (
                    label, status, scoreboard.word_text(word),
                    "; ".join(sorted({"%s %s" % (leaf.status, scoreboard.word_text(leaf.word))
                                      for leaf in model.leaves}))))
                continue
            repairs = model.repairs_for(leaves[0], word)
            chunks = scoreboard.split_marches(ops, len(plan))
            errors += scoreboard.march_errors(env, cid, chunks, repairs, plan, False, label)
            if len(chunks) != len(repairs):
                errors.append("%s: %d marches, model %d" % (label, len(chunks), len(repairs)))
            rounds[cid] = repairs
            words[cid] = word
        if len(ops) >= len(plan):
            overhead = ops[len(plan) - 1].cycle - t0 + 1 - len(plan)
            print("WORST_PAIRS case=%s collar=%d distance=%d read_lat=%d overhead=%d" % (
                opcode, cid, desc.distance, desc.read_lat, overhead))
            if overhead > MARCH_C_OVERHEAD:
                errors.append("%s: distance %d read latency %d, last OP of the first march "
                              "%d cycles after 11N from the CMD write, limit %d" % (
                                  label, desc.distance, desc.read_lat, overhead,
                                  MARCH_C_OVERHEAD))
    for cid in range(env.nc):
        if cid not in collars and env.ops[cid]:
            errors.append("%s: collar %d not enabled, %d OPs" % (opcode, cid, len(env.ops[cid])))

    # chain loads of the rounds and every collar's repair registers
    if opcode == "REPAIR" and len(rounds) == len(collars):
        untouched = {cid: Repair() for cid in range(env.nc) if cid not in collars}
        errors += scoreboard.reload_errors(env.descs, env.loads_since(load_mark), rounds,
                                           untouched, opcode)
        expected = empty_file(env.descs)
        expected.update(words)
        errors += await hmb_env.image_errors(env, expected, "%s: " % opcode)
    errors += await accounted(env, opcode)
    return errors


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def worst_pairs_test(dut):
    """TEST of eight memories at the worst distance and read latency pairs."""
    env, fuse = await powered(dut, fuse=True)
    errors = await worst_pairs_run(env, fuse, "TEST")
    hmb_env.export_coverage("worst_pairs_test")
    assert not errors, "\n".join(errors[:30])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def worst_pairs_repair(dut):
    """REPAIR of the same eight memories, each with two stuck-at cells."""
    env, fuse = await powered(dut, fuse=True)
    errors = await worst_pairs_run(env, fuse, "REPAIR")
    hmb_env.export_coverage("worst_pairs_repair")
    assert not errors, "\n".join(errors[:30])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def worst_pairs_enable_last(dut):
    """TEST of the same eight memories with their ENABLE write right before CMD."""
    env, fuse = await powered(dut, fuse=True)
    errors = await worst_pairs_run(env, fuse, "TEST", enable_last=True)
    hmb_env.export_coverage("worst_pairs_enable_last")
    assert not errors, "\n".join(errors[:30])


# =============================================================================
# Stops at every kind of position
# =============================================================================
# One collar per distance, so the aimed stops also spread over distances
AIM_COLLARS = [0, 13, 8, 9, 4, 5, 11, 3, 10, 15, 2, 14]
AIM_BINS = [(1, 1), (2, 2), (3, 15), (16, 96), (97, 255)]
AIM_KINDS = ["element", "boundary", "reversal", "loop", "pause", "end"]
PATTERNS = [("r1",), ("r0", "r1"), ("r1", "r0"), ("r1", "r1"), ("r0", "r0", "r1"),
            ("r0", "r1", "r1"), ("r1", "r0", "r0"), ("r0", "r0", "r0", "r1")]


def aimed_program(kind, pattern, delay, prefix=False):
    """w0 everywhere, an optional element of reads that fail only on
    stuck-at-1 cells, then an element whose reads of 1 fail on every IO,
    followed by the position that the stop is aimed at."""
    program = [Element(ops=("w0",))] + ([Element(ops=("r0",))] if prefix else [])
    program.append(Element(ops=pattern))
    body = len(program) - 1
    if kind == "boundary":
        program.append(Element(ops=("r0",)))
    elif kind == "reversal":
        program.append(Element(ops=("r0",), down=True))
    elif kind == "loop":
        element = program[body]
        element.loop_en, element.loop_to, element.loop_count = True, body, 2
        program.append(Element(ops=("r0",)))
    elif kind == "pause":
        program += [Element(pause=True, pause_length=delay + 12), Element(ops=("r0",))]
    elif kind == "end":
        program.append(Element(pause=True, pause_length=delay + 12))
    program[-1].last = True
    return program


def last_reads(desc, program, count):
    """Stuck-at-1 cells on the last count addresses read, for small n."""
    plan = expand(program, desc)
    addresses = []
    for op in reversed(plan):
        if not op.write and op.addr not in addresses:
            addresses.append(op.addr)
    return [hmb_env.fault("SA1", addr, 0) for addr in addresses[:count]]


def end_case(env, low, rng):
    """STOP_N reached on the last read, with a pause between it and END."""
    if low > 96:
        cid, stop_n, faults = 4, rng.randint(97, 255), []
    elif low > 15:
        cid, faults = 5, []
        stop_n = env.descs[cid].words
    else:
        cid = 0
        stop_n = low
    program = aimed_program("end", ("r0",) if low <= 15 else ("r1",), 40)
    if low <= 15:
        faults = last_reads(env.descs[cid], program, stop_n)
    return cid, program, faults, stop_n


def aim(env, delays, rng):
    """For each stop kind and STOP_N bin, a collar, program and STOP_N whose
    first stop the model's reference stop rule puts at that kind, given
    each collar's measured stop delay. Aimed stops with n from 1 to 15 at
    element boundaries, reversals, loops and pauses are left to test_diag."""
    cases = {}
    for kind in AIM_KINDS:
        for low, high in AIM_BINS:
            if kind == "end":
                cases[kind, low] = end_case(env, low, rng)
                continue
            if kind != "element" and low <= 15:
                continue
            order = AIM_COLLARS[len(cases) % len(AIM_COLLARS):] + AIM_COLLARS
            found = None
            for cid in [c for c in order if c in delays]:
                desc = env.descs[cid]
                delay = delays[cid]
                # up to 16 stuck-at-1 cells before the aimed element tune
                # the count when STOP_N must be exactly 96
                for pattern, extra in itertools.product(
                        PATTERNS, range(17) if low > 96 else [0]):
                    program = aimed_program(kind, pattern, delay, prefix=extra > 0)
                    order = [op.addr for op in expand(program, desc) if op.elem == 1]
                    faults = [hmb_env.fault("SA1", addr, 0) for addr in order[:extra]]
                    run = MemoryRun(cid, desc, program, faults)
                    if len(run.plan) > 4000:
                        continue
                    for stop_n in [96] if low > 96 else range(low, high + 1):
                        if len(run.fails) < stop_n:
                            break
                        stops = reference_stops([run], stop_n, delay)
                        if stops and stop_kind(run.plan, stops[0][1]) == kind:
                            raw = rng.randint(97, 255) if low > 96 else stop_n
                            found = (cid, program, faults, raw)
                            break
                    if found:
                        break
                if found:
                    break
            if found:
                cases[kind, low] = found
    return cases


SCENARIOS = ("boundary", "reversal", "loop", "pause")


async def review_and_last_read(env, rng):
    """March C stopped on the nth fail of up(r0,w1) for n = 2 and 16, and
    STOP_N reached on the last read before END for n = 2, 40 and above 96,
    where the memory completes without a stop."""
    errors = []
    march_c = program_of("march_c")
    cid = 9
    desc = env.descs[cid]
    order = [op.addr for op in expand(march_c, desc) if op.elem == 1 and op.op == 0]
    cases = []
    for stop_n in (2, 16):
        faults = [hmb_env.fault("SA1", addr, rng.randrange(desc.width))
                  for addr in order[:stop_n]]
        cases.append(("design_review", cid, march_c, faults, stop_n))
    tail = hmb_env.parse("{any(w0); up(r0)}")
    cases.append(("last_read", 12, tail, last_reads(env.descs[12], tail, 2), 2))
    every = hmb_env.parse("{any(w0); up(r1)}")
    cases.append(("last_read", 5, every, [], env.descs[5].words))
    cases.append(("last_read", 4, every, [], 97 + rng.randrange(100)))
    for kind, cid, program, faults, stop_n in cases:
        label = "%s STOP_N %d collar %d" % (kind, stop_n, cid)
        runs, skipped = diag_memories(env.descs, [cid], program, {cid: faults})
        await diag_env.load_diag_faults(env, {cid: faults})
        outcome = await diag_env.run_diag(env, [cid], program, stop_n)
        lines = await diag_env.check_diag(env, runs, skipped, stop_n, outcome)
        run = runs[0]
        effective = min(stop_n, 96)
        if kind == "design_review":
            aimed = run.fails[effective - 1].elem == 1 and len(outcome.stops) >= 1
        else:
            aimed = run.fail_ops[effective - 1] == len(run.plan) - 1 and not outcome.stops
        if not aimed:
            lines.append("the stop was not where the case aims it (%d stops)" %
                         len(outcome.stops))
        errors += ["%s: %s" % (label, line) for line in lines]
        errors += await accounted(env, label)
        if not lines:
            diag_env.cover_scenario(kind, stop_n)
    return errors


async def full_depth_stop(env):
    """A stop on the 16K-word memory, ended by ABORT while stopped: the log
    holds every fail issued, and the memory is NOT_TESTED."""
    cid = FULL_DEPTH
    program = hmb_env.parse("{any(w0); up(r1); up(r0)}")
    stop_n = 10
    runs, _ = diag_memories(env.descs, [cid], program)
    await env.clear_faults()

    async def on_stop(env, outcome, stop):
        return "abort"

    outcome = await diag_env.run_diag(env, [cid], program, stop_n, on_stop=on_stop)
    stops = [(stop.collar, stop.resume) for stop in outcome.stops]
    errors = list(outcome.errors)
    if len(stops) != 1:
        return errors + ["collar %d: %d stops before ABORT" % (cid, len(stops))]
    # ABORT ends the memory, so no later stop is due
    errors += [line for line in check_stops(runs, stop_n, stops) if "no stop for fail" not in line]
    image = predict_logs(runs, stops)[0]
    errors += compare_log("collar %d stop" % cid, image, outcome.stops[0].image.entries,
                          outcome.stops[0].image.dropped)
    errors += compare_log("collar %d after ABORT" % cid, image, outcome.final.entries,
                          outcome.final.dropped)
    errors += diag_env.check_port(env, _Cut(runs[0], stops[0][1]), set(),
                                  outcome.ops[cid])
    state = await env.mem_status(cid)
    if state != hmb_env.NOT_TESTED:
        errors.append("collar %d status %d after ABORT while stopped" % (cid, state))
    diag_env.cover_stop(stop_kind(runs[0].plan, stops[0][1]), stop_n, env.descs[cid])
    diag_env.cover_diag_event("abort_while_stopped")
    errors += await accounted(env, "full-depth stop")
    return ["full-depth stop: %s" % line for line in errors]


class _Cut:
    """A diagnosis run cut to the OPs issued before ABORT."""

    def __init__(self, run, count):
        self.collar = run.collar
        self.desc = run.desc
        self.plan = run.plan[:count]


async def measure_delays(env, collars):
    """Cycles of OPs issued after the read that reaches STOP_N, from a stop
    inside an element of reads that all fail."""
    program = hmb_env.parse("{any(w0); up(r1); up(r0)}")
    stop_n = 10
    runs, skipped = diag_memories(env.descs, collars, program)
    await env.clear_faults()
    outcome = await diag_env.run_diag(env, collars, program, stop_n)
    errors = await diag_env.check_diag(env, runs, skipped, stop_n, outcome)
    delays = {}
    for run in runs:
        stop = next((stop for stop in outcome.stops if stop.collar == run.collar), None)
        if stop is None:
            # a memory with fewer reads than STOP_N has no delay to measure
            window = run.window(0, stop_n)
            if window is not None and window.required:
                errors.append("collar %d did not stop for the delay measurement" % run.collar)
            continue
        nth = run.fail_ops[stop_n - 1]
        delays[run.collar] = run.plan[stop.resume - 1].cycle - run.plan[nth].cycle
    return delays, errors


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def diag_stop_positions(dut):
    """DIAG stops aimed at every kind of position (inside an element, at an
    element boundary, a direction reversal, a loop back, a pause and the
    trailing pause before END) for STOP_N from 1 to above 96, with the
    fails of every read at full rate. Each stop is checked against the stop
    rules and the log against the model."""
    env, _ = await powered(dut, fuse=True)
    rng = random.Random("diag_stop_positions")
    await env.write(REG["CTRL"], 0)
    delays, errors = await measure_delays(env, AIM_COLLARS + [6])
    errors += await full_depth_stop(env)
    env.log.info("stop delays %s", delays)
    cases = aim(env, delays, rng)
    for (kind, low), (cid, program, faults, stop_n) in sorted(cases.items()):
        label = "%s STOP_N %d collar %d" % (kind, stop_n, cid)
        runs, skipped = diag_memories(env.descs, [cid], program, {cid: faults})
        await diag_env.load_diag_faults(env, {cid: faults})
        outcome = await diag_env.run_diag(env, [cid], program, stop_n)
        lines = await diag_env.check_diag(env, runs, skipped, stop_n, outcome)
        seen = [stop_kind(runs[0].plan, stop.resume) for stop in outcome.stops]
        if kind == "end" and seen[:1] == ["end"]:
            # The model takes END to follow the last OP, but a trailing
            # pause delays it (interface 6.1), so a stop in that pause is
            # checked here instead: every OP was issued before it.
            lines = [line for line in lines if "END was already issued" not in line]
        env.log.info("%s: aimed %s, stops at %s", label, kind, seen)
        errors += ["%s: %s" % (label, line) for line in lines]
        errors += await accounted(env, label)
        if seen[:1] == [kind] and kind in SCENARIOS:
            diag_env.cover_scenario(kind, stop_n)
    errors += await review_and_last_read(env, rng)
    missing = sorted(set((kind, low) for kind in AIM_KINDS for low, _ in AIM_BINS) - set(cases))
    env.log.info("no aim found for %s", missing)
    diag_env.export_coverage("diag_stop_positions")
    assert not errors, "\n".join(errors[:30])


# =============================================================================
# Stops at a direction reversal for small STOP_N
# =============================================================================
REVERSAL = "{any(w0); up(r0); down(r0); up(r0)}"

# Distances 3, 4 and 5, each with room for the stop delay and 15 fails
# before the reversal
REVERSAL_COLLARS = [3, 10, 15]


def reversal_faults(desc, program, delay, stop_n):
    """Stuck-at-1 cells on the stop_n reads of up(r0) that end delay cycles
    before its last read, so that the stop falls on the reversal to
    down(r0). None when the element is too short."""
    plan = expand(program, desc)
    words = desc.words
    target = 2 * words - 1 - delay
    if target - (stop_n - 1) < words:
        return None
    return [hmb_env.fault("SA1", plan[target - k].addr, 0) for k in range(stop_n)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def diag_stop_reversal(dut):
    """DIAG stops aimed at a direction reversal with STOP_N 1, 2 and a drawn
    value from 3 to 15, from each collar's measured stop delay."""
    env, _ = await powered(dut, fuse=True)
    rng = random.Random("diag_stop_reversal")
    await env.write(REG["CTRL"], 0)
    delays, errors = await measure_delays(env, REVERSAL_COLLARS)
    env.log.info("stop delays %s", delays)
    program = hmb_env.parse(REVERSAL)
    for stop_n in (1, 2, rng.randint(3, 15)):
        for cid in [cid for cid in REVERSAL_COLLARS if cid in delays]:
            label = "reversal STOP_N %d collar %d" % (stop_n, cid)
            faults = reversal_faults(env.descs[cid], program, delays[cid], stop_n)
            if faults is None:
                errors.append("%s: no room for a stop delay of %d" % (label, delays[cid]))
                continue
            runs, skipped = diag_memories(env.descs, [cid], program, {cid: faults})
            aimed = reference_stops(runs, stop_n, delays[cid])
            if not aimed or stop_kind(runs[0].plan, aimed[0][1]) != "reversal":
                errors.append("%s: the model's first stop is not at the reversal" % label)
                continue
            await diag_env.load_diag_faults(env, {cid: faults})
            outcome = await diag_env.run_diag(env, [cid], program, stop_n)
            lines = await diag_env.check_diag(env, runs, skipped, stop_n, outcome)
            seen = [stop_kind(runs[0].plan, stop.resume) for stop in outcome.stops]
            env.log.info("%s: stops at %s", label, seen)
            if seen[:1] != ["reversal"]:
                lines.append("first stop at %s, aimed at the reversal" % seen[:1])
            errors += ["%s: %s" % (label, line) for line in lines]
            errors += await accounted(env, label)
    diag_env.export_coverage("diag_stop_reversal")
    assert not errors, "\n".join(errors[:30])


# =============================================================================
# Runner
# =============================================================================
TESTS = ["every_read_fails", "stuck_columns", "fail_log_full_rate", "diag_stop_positions",
         "worst_pairs_test", "worst_pairs_repair", "worst_pairs_enable_last",
         "diag_stop_reversal"]
SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_stress(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_stress_programs():
    """The stress programs fail every read of a fault-free memory in the
    model (every IO, or every odd IO without column mux)."""
    from hmb_model.memory import FaultyMemory

    descs = hmb_env.build_descriptors("test")
    complement = hmb_env.parse(MARCH_C_COMPLEMENT)
    stripe = hmb_env.parse(COLUMN_STRIPE)
    for cid in STRESS_COLLARS:
        desc = descs[cid]
        plan = expand(complement, desc)
        fails = FaultyMemory(desc).run(complement, ops=plan)
        assert len(plan) == 11 * desc.words
        assert len(fails) == 6 * desc.words
        assert all(fail.bits == (1 << desc.width) - 1 for fail in fails)
    for cid in COLUMN_COLLARS:
        desc = descs[cid]
        fails = FaultyMemory(desc).run(stripe)
        if desc.mux_log2 == 0:
            odd = sum(1 << bit for bit in range(1, desc.width, 2))
            assert len(fails) == 5 * desc.words and all(f.bits == odd for f in fails)
    assert FULL_DEPTH not in STRESS_COLLARS + COLUMN_COLLARS


def test_worst_pairs():
    """The worst-pair memories are eight collars below full depth, no other
    collar has a worse pair, and the model repairs each of their fault sets."""
    descs = hmb_env.build_descriptors("test")
    collars = worst_pairs(descs)
    pairs = sorted(((descs[cid].distance, descs[cid].read_lat) for cid in collars),
                   reverse=True)
    deepest = max(desc.distance for cid, desc in enumerate(descs) if cid != FULL_DEPTH)
    assert len(collars) == 8 and FULL_DEPTH not in collars
    assert pairs[0][0] == deepest
    others = [cid for cid in range(len(descs)) if cid not in collars and cid != FULL_DEPTH]
    assert all((descs[cid].distance, descs[cid].read_lat) <= pairs[-1] for cid in others)
    program = program_of("march_c")
    for cid in collars:
        desc = descs[cid]
        faults = worst_pair_faults(desc)
        model = scoreboard.RepairOutcomes(desc, program, faults, RepairWord())
        assert model.statuses() == {"REPAIRED"}, (cid, model.statuses())
