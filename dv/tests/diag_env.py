# =============================================================================
# diag_env.py : DIAG runs, fail log access and diagnosis cover points
# =============================================================================

import random

from cocotb.triggers import ClockCycles, RisingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

import hmb_env
from hmb_env import (FAIL, NOT_TESTED, PASS, REG, SKIPPED, ST_BUSY, ST_STOPPED,
                     STATUS_NAME, TESTING, expand, fault)
from hmb_model.diag import (ENTRY_WORDS, FLOG_DEPTH, LogImage, check_stops,
                            compare_log, decode_entry, diag_memories,
                            predict_logs, stop_kind)
from hmb_model.memory import FaultyMemory

FLOG = dict(CTRL=0x1B0, STATUS=0x1B4, PTR=0x1B8, DATA=0x1C0)

# reserved bits of the entry words
ENTRY_RESERVED = [0xFF008000, 0xFFF0C000, 0, 0, 0, 0, 0xFFFF0000]

CONFIG_FAIL_LOG = 1 << 16


# =============================================================================
# Raw APB access
# =============================================================================
async def raw_access(env, addr, write=False, data=0):
    """One APB transfer on the pins from the next cycle; returns (prdata, pslverr)."""
    await RisingEdge(env.dut.clk)
    value, error, _, _ = await hmb_env.pin_transfer(env, addr, write, data)
    return value, error


# =============================================================================
# Fail log access
# =============================================================================
async def flog_status(env):
    value = await env.read(FLOG["STATUS"])
    return value & 0xFF, value >> 16, value & 0x0000FF00


async def read_entry(env):
    return [await env.read(FLOG["DATA"] + 4 * word) for word in range(ENTRY_WORDS)]


async def read_log(env, errors, label):
    """Dump the log from entry 0; returns a LogImage of what was read."""
    count, dropped, reserved = await flog_status(env)
    if reserved:
        errors.append("%s: FLOG_STATUS reserved bits %#x" % (label, reserved))
    if count > FLOG_DEPTH:
        errors.append("%s: COUNT %d above the log depth" % (label, count))
        count = FLOG_DEPTH
    await env.write(FLOG["PTR"], 0)
    entries = []
    for index in range(count):
        words = await read_entry(env)
        for word, (value, mask) in enumerate(zip(words, ENTRY_RESERVED)):
            if value & mask:
                errors.append("%s entry %d word %d: reserved bits set (%#x)" % (
                    label, index, word, value))
        entries.append(decode_entry(words))
    pointer = await env.read(FLOG["PTR"])
    if pointer != count % FLOG_DEPTH:
        errors.append("%s: FLOG_PTR %d after reading %d entries" % (label, pointer, count))
    return LogImage(entries, dropped)


# =============================================================================
# DIAG run
# =============================================================================
class Stop:
    __slots__ = ("collar", "resume", "image", "resume_cycle", "action")

    def __init__(self, collar, resume, image):
        self.collar = collar
        self.resume = resume
        self.image = image
        self.resume_cycle = None
        self.action = "resume"


class Outcome:
    def __init__(self):
        self.start = None
        self.stops = []
        self.final = None
        self.errors = []
        self.ops = None
        self.aborted = False


def running_collar(env, collars):
    """The enabled collar with the latest OP at its SRAM port."""
    latest = None
    for cid in collars:
        if env.ops[cid] and (latest is None or env.ops[cid][-1].cycle > env.ops[latest][-1].cycle):
            latest = cid
    return latest


async def load_diag_faults(env, faults):
    await env.clear_faults()
    for cid, items in sorted(faults.items()):
        if items:
            await env.load_faults(cid, items)
            for item in items:
                hmb_env.cover_fault(item.kind, item.space)


async def run_diag(env, collars, program, stop_n, on_stop=None, after_start=None,
                   before_end=None, limit=2_000_000, poll=8, port=None):
    """DIAG with a resume at every stop.

    on_stop may act on a stop first and returns "abort" to end the command
    there, or "leave" to return at once (after a reset). after_start runs
    right after the DIAG write, before_end once the command has ended while
    the port monitor is still on. port, where given, is an env that routes
    the setup, DIAG, RESUME, ABORT and log reads over either access port. A
    RESUME over the TAP completes after the slot has gone on, so STOPPED may
    be set again by then, but only once the memory has issued past the stop.
    An after_start that writes ABORT sets outcome.aborted, and STOPPED is
    then no longer taken as a stop, because it can read set until the
    aborted command has ended.
    """
    routed = port is not None
    port = port if routed else env
    log_port = port if routed and port.read_budget > 0 else env
    outcome = Outcome()
    await port.write(FLOG["CTRL"], stop_n)
    if program is not None:
        await port.load_program(program)
    await port.enable(collars)
    env.clear_ops()
    env.monitor_on = True
    outcome.start = await port.command("DIAG")
    hmb_env.cover_command(hmb_env.OPC["DIAG"], False)
    if after_start is not None:
        await after_start(env, outcome)
    while True:
        status = await env.status()
        # A stop read back after an ABORT from after_start is the one the
        # ABORT ends. Its STOPPED can fall while BUSY stays set for the drain,
        # and FLOG_DATA is refused then, so the log is read once BUSY falls.
        if status & ST_STOPPED and not outcome.aborted:
            label = "stop %d" % len(outcome.stops)
            if not status & ST_BUSY:
                outcome.errors.append("%s: STATUS %#x, STOPPED without BUSY" % (label, status))
            collar = running_collar(env, collars)
            if collar is None:
                outcome.errors.append("%s: STOPPED before any OP" % label)
                break
            resume = len(env.ops[collar])
            image = await read_log(log_port, outcome.errors, label)
            stop = Stop(collar, resume, image)
            outcome.stops.append(stop)
            state = await env.mem_status(collar)
            if state != TESTING:
                outcome.errors.append("%s: collar %d status %s while stopped" % (
                    label, collar, STATUS_NAME[state] if state < 7 else state))
            if on_stop is not None:
                stop.action = await on_stop(env, outcome, stop) or "resume"
            if stop.action == "leave":
                env.monitor_on = False
                outcome.ops = {cid: list(env.ops[cid]) for cid in range(env.nc)}
                return outcome
            if len(env.ops[collar]) != resume:
                outcome.errors.append("%s: collar %d issued %d OPs while stopped" % (
                    label, collar, len(env.ops[collar]) - resume))
            if stop.action == "abort":
                await port.command("ABORT")
                hmb_env.cover_command(hmb_env.OPC["ABORT"], True)
                outcome.aborted = True
                await env.wait_idle(limit=5000)
                break
            stop.resume_cycle = await port.command("RESUME")
            hmb_env.cover_command(hmb_env.OPC["RESUME"], True)
            status = await env.status()
            moved_on = routed and len(env.ops[collar]) != resume
            if status & ST_STOPPED and not moved_on:
                outcome.errors.append("%s: STOPPED still set after RESUME" % label)
            continue
        if status & ST_STOPPED and not status & ST_BUSY:
            outcome.errors.append("after ABORT: STATUS %#x, STOPPED without BUSY" % status)
        if not status & ST_BUSY:
            break
        assert env.cycle - outcome.start < limit, "DIAG still busy after %d cycles" % limit
        await ClockCycles(env.dut.clk, poll)
    if before_end is not None:
        await before_end()
    env.monitor_on = False
    outcome.ops = {cid: list(env.ops[cid]) for cid in range(env.nc)}
    outcome.final = await read_log(env, outcome.errors, "end")
    return outcome


# =============================================================================
# Checks against the model
# =============================================================================
def check_port(env, run, resumes, ops):
    """SRAM-port OPs of one memory against its plan; a gap only at a stop."""
    errors = []
    desc = run.desc
    plan = run.plan
    if len(ops) != len(plan):
        errors.append("collar %d: %d OPs at the port, %d planned" % (
            run.collar, len(ops), len(plan)))
    for index, (want, got) in enumerate(zip(plan, ops)):
        image = hmb_env.port_image(desc, want, None, env.dw)
        have = (bool(got.write), got.addr, bool(got.spare_en),
                got.spare_row if got.spare_en else 0,
                got.wdata if got.write else 0, got.wmask if got.write else 0)
        if image != have:
            errors.append("collar %d OP %d (%s@%d, element %d): port %r, plan %r" % (
                run.collar, index, "W" if want.write else "R", want.addr, want.elem,
                have, image))
        elif index:
            planned = want.cycle - plan[index - 1].cycle
            seen = got.cycle - ops[index - 1].cycle
            if index in resumes:
                if seen <= planned:
                    errors.append("collar %d OP %d: no gap at the resume point" % (
                        run.collar, index))
            elif seen != planned:
                errors.append("collar %d OP %d (element %d): %d cycles after the previous "
                              "OP, plan %d" % (run.collar, index, want.elem, seen, planned))
        if len(errors) > 6:
            break
    return errors


async def check_diag(env, runs, skipped, stop_n, outcome):
    """Log images, stop positions, port OPs and statuses of a finished DIAG."""
    errors = list(outcome.errors)
    stops = [(stop.collar, stop.resume) for stop in outcome.stops]
    errors += check_stops(runs, stop_n, stops)
    images = predict_logs(runs, stops)
    for number, stop in enumerate(outcome.stops):
        errors += compare_log("stop %d (collar %d, resume at OP %d)" % (
            number, stop.collar, stop.resume), images[number], stop.image.entries,
            stop.image.dropped)
    errors += compare_log("log at the end", images[-1], outcome.final.entries,
                          outcome.final.dropped)
    for run in runs:
        resumes = {stop.resume for stop in outcome.stops if stop.collar == run.collar}
        errors += check_port(env, run, resumes, outcome.ops[run.collar])

    # memories not run
    ran = {run.collar: run for run in runs}
    for cid in range(env.nc):
        if cid not in ran and outcome.ops[cid]:
            errors.append("collar %d: %d OPs, but DIAG does not run it" % (
                cid, len(outcome.ops[cid])))

    # statuses and counters
    states = await env.all_status()
    for cid in range(env.nc):
        if cid in skipped:
            want = SKIPPED
        elif cid in ran:
            want = FAIL if ran[cid].fails else PASS
        else:
            want = NOT_TESTED
        if states[cid] != want:
            errors.append("collar %d status %s, expected %s" % (
                cid, STATUS_NAME[states[cid]] if states[cid] < 7 else states[cid],
                STATUS_NAME[want]))
    passing = sum(1 for run in runs if not run.fails)
    failing = len(runs) - passing
    got_pass = await env.read(REG["CNT_PASS"])
    got_fail = await env.read(REG["CNT_FAIL"])
    if (got_pass, got_fail) != (passing, failing):
        errors.append("CNT_PASS %d CNT_FAIL %d, expected %d and %d" % (
            got_pass, got_fail, passing, failing))
    for stop in outcome.stops:
        if stop.collar in ran:
            cover_stop(stop_kind(ran[stop.collar].plan, stop.resume), stop_n,
                       ran[stop.collar].desc)
    return errors


async def diag_case(env, collars, program, faults, stop_n, label, budget=0xFFF,
                    on_stop=None):
    """Load faults, run DIAG with resumes and check everything against the model."""
    runs, skipped = diag_memories(env.descs, collars, program, faults, budget)
    await load_diag_faults(env, faults)
    outcome = await run_diag(env, collars, program, stop_n, on_stop=on_stop)
    errors = await check_diag(env, runs, skipped, stop_n, outcome)
    places = ", ".join("c%d@%d:%d" % (stop.collar, stop.resume, len(stop.image.entries))
                       for stop in outcome.stops[:12])
    env.log.info("%s: STOP_N %d, %d fails, %d stops (%s), %d entries at the end, %d errors",
                 label, stop_n, sum(len(run.fails) for run in runs), len(outcome.stops),
                 places, len(outcome.final.entries), len(errors))
    return ["%s: %s" % (label, error) for error in errors], runs, outcome


# =============================================================================
# Stimulus
# =============================================================================
def stuck_fault(op, bit):
    """A stuck-at cell that makes the read op fail on bit."""
    value = 1 - (op.expected >> bit & 1)
    return fault("SA%d" % value, op.addr, bit)


def faults_for_nth(desc, program, target, n, rng, extra=(), pool=None):
    """Stuck-at cells that make the read at plan index target the nth fail.

    Cells are added at addresses read before the target until exactly n - 1
    fails precede it. Returns (faults, n reached).
    """
    plan = expand(program, desc)
    op = plan[target]
    assert not op.write, "target OP %d is a write" % target
    faults = [stuck_fault(op, 0)] + list(extra)

    def before(items):
        fails = FaultyMemory(desc, items).run(program, ops=plan)
        cycles = [fail.cycle for fail in fails]
        assert op.cycle in cycles, "target OP does not fail"
        return cycles.index(op.cycle)

    count = before(faults)
    assert count <= n - 1, "target OP is already fail %d" % (count + 1)
    if pool is None:
        pool = range(target)
    candidates = sorted({plan[index].addr for index in pool
                         if not plan[index].write and plan[index].addr != op.addr})
    rng.shuffle(candidates)
    first_read = {}
    for index in pool:
        if not plan[index].write:
            first_read.setdefault(plan[index].addr, plan[index])
    for addr in candidates[:64]:
        if count == n - 1 or len(faults) >= 16:
            break
        trial = faults + [stuck_fault(first_read[addr], rng.randrange(desc.width))]
        number = before(trial)
        if number <= n - 1:
            faults, count = trial, number
    return faults, count + 1


def high_address(desc):
    row = desc.logical_row(desc.rows - 1)
    col = desc.logical_col(desc.mux - 1)
    return desc.address(row, col)


def seeded(*key):
    return random.Random(":".join(str(item) for item in key))


# =============================================================================
# Cover points
# =============================================================================
STOP_KINDS = ["element", "boundary", "reversal", "loop", "pause", "end"]
N_BINS = ["1", "2", "3 to 15", "16 to 96", "above 96"]
DIAG_EVENTS = ["log_overflow", "dump_refused_running", "dump_served_stopped",
               "dump_served_idle", "pointer_wrap", "test_while_stopped",
               "diag_while_stopped", "resume_while_stopped", "abort_while_stopped",
               "abort_while_running", "resume_while_idle", "resume_while_running",
               "diag_nothing_enabled", "diag_weight_skip", "reset_while_stopped",
               "last_read_completes", "stop_n_above_96", "diag_refused_absent",
               "resume_refused_absent", "remaining_pause", "early_abort_runs_on"]


def n_bin(stop_n):
    stop_n &= 0xFF
    if stop_n > 96:
        return "above 96"
    if stop_n > 15:
        return "16 to 96"
    if stop_n > 2:
        return "3 to 15"
    return str(stop_n)


# DIAG runs on the test build, and a pair of read latency and distance that
# no collar of its descriptor table has cannot be reached
ABSENT_PAIRS = sorted(set((lat, dist) for lat in (1, 2, 3) for dist in range(7)) -
                      set((desc.read_lat, desc.distance)
                          for desc in hmb_env.build_descriptors("test")))


@CoverPoint("diag.stop.kind", xf=lambda kind, stop_n, desc: kind, bins=STOP_KINDS)
@CoverPoint("diag.stop.n", xf=lambda kind, stop_n, desc: n_bin(stop_n), bins=N_BINS)
@CoverPoint("diag.stop.read_lat", xf=lambda kind, stop_n, desc: desc.read_lat, bins=[1, 2, 3])
@CoverPoint("diag.stop.distance", xf=lambda kind, stop_n, desc: desc.distance,
            bins=list(range(7)))
@CoverCross("diag.stop.kind_x_n", items=["diag.stop.kind", "diag.stop.n"])
@CoverCross("diag.stop.read_lat_x_distance",
            items=["diag.stop.read_lat", "diag.stop.distance"], ign_bins=ABSENT_PAIRS)
def cover_stop(kind, stop_n, desc):
    pass


@CoverPoint("diag.scenario.kind", xf=lambda kind, stop_n: kind,
            bins=["boundary", "reversal", "loop", "pause", "design_review", "last_read"])
@CoverPoint("diag.scenario.n", xf=lambda kind, stop_n: n_bin(stop_n), bins=N_BINS)
# The review case places its fails in up(r0,w1) of March C with stuck-at
# cells, one fail each, and an SRAM model holds 16 faults
@CoverCross("diag.scenario.kind_x_n", items=["diag.scenario.kind", "diag.scenario.n"],
            ign_bins=[("design_review", "above 96")])
def cover_scenario(kind, stop_n):
    pass


@CoverPoint("diag.event.kind", xf=lambda kind: kind, bins=DIAG_EVENTS)
def cover_diag_event(kind):
    pass


def export_coverage(name):
    folder = hmb_env.BUILD / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    coverage_db.export_to_xml(filename=str(folder / ("diag_%s.xml" % name)))

