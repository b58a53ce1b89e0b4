# =============================================================================
# test_chain_timing.py : chain check, RUN_CYCLES and start latency
# =============================================================================

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import hmb_env
import known_issues
from hmb_env import (ERR_LOAD, OPC, PASS, REG, REPAIRED, ST_BUSY,
                     ST_LOAD_ERROR, ST_REPAIR_DONE, STATUS_NAME, compare_ops,
                     expand, fault, final_checks, pin_transfer, powered,
                     program_of)
from hmb_model import chain as chains
from hmb_model.fuse import RepairWord, Spare, chain_image
from hmb_model.rounds import repair_rounds

WATCHDOG_US = 2000
CTRL_IRQ_EN = 2
IRQ_DONE = 1
MARCH_C_OPS = 11

# Start figures, interface 6.5
BATCH_OVERHEAD = 6
LANE_TO_PORT = 3
ENABLE_READY = 6
BUDGET_READY = 5

# Lowest eight collars but the full-depth one, distances 0 to 6
BATCH = [0, 1, 2, 3, 4, 5, 8, 11]
SPARE_COLLAR = 14

# A heavy memory alone under BUDGET, then lighter ones that all fit once it ends
LATER_GROUPS = [([3, 4, 5, 8, 9], 40), ([10, 11, 12, 13], 24)]

# One memory each, every distance class and read latency
RUN_COLLARS = [0, 13, 2, 5, 11]

# (label, chain, collar, first forced edge, edges forced)
BREAK_RETURNED = [("old content past collar 5", 1, 5, 20, 3),
                  ("header out of the tail", 3, 15, 240, 4)]
BREAK_IMAGE = ("image of collar 12 past collar 4", 0, 4, 120, 3)
STUCK_COLLAR = 6


# =============================================================================
# Shared steps
# =============================================================================
class Pins:
    """busy, irq, repair_done and func_busy of every cycle."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.task = cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            self.samples.append((self.env.cycle, int(dut.busy.value), int(dut.irq.value),
                                 int(dut.repair_done.value), int(dut.func_busy.value)))

    def since(self, start):
        return [sample for sample in self.samples if sample[0] >= start]

    def end(self, t0):
        """First cycle after t0 with busy low."""
        for cycle, busy, *_ in self.since(t0 + 1):
            if not busy:
                return cycle
        return None


async def command_end(env, pins, opcode, label):
    """Write a command, wait for its end and check BUSY, irq and RUN_CYCLES
    against it. Returns (t0, end cycle, errors)."""
    await env.write(REG["IRQ"], IRQ_DONE)
    t0 = await env.command(opcode)
    await env.wait_idle(poll=8)
    await ClockCycles(env.dut.clk, 2)
    errors = []
    end = pins.end(t0)
    if end is None:
        return t0, None, ["%s: BUSY never fell after the CMD write" % label]
    window = [sample for sample in pins.since(t0 + 1) if sample[0] < end]
    if any(not busy for _, busy, *_ in window):
        errors.append("%s: BUSY low inside the command" % label)
    early = [cycle for cycle, _, irq, *_ in window if irq]
    if early or not pins.samples[-1][2]:
        errors.append("%s: irq high in cycles %s of the command, %d after it" % (
            label, early[:4], pins.samples[-1][2]))
    # A command not held for microcode is accepted in the cycle its CMD
    # write completes, and it has ended in the first cycle with BUSY low.
    run = await env.read(REG["RUN_CYCLES"])
    if run != end - t0:
        errors.append("%s: RUN_CYCLES %d, %d cycles from the CMD write in cycle %d to "
                      "the end in cycle %d" % (label, run, end - t0, t0, end))
    return t0, end, errors


def blocking_errors(env, pins, start, label):
    """func_busy high on every collar in every cycle with repair_done low."""
    every = (1 << env.nc) - 1
    late = [(cycle, func) for cycle, _, _, done, func in pins.since(start)
            if not done and func != every]
    return ["%s: func_busy %#x in cycle %d with repair_done low" % (label, func, cycle)
            for cycle, func in late[:2]]


# =============================================================================
# Chain loads with a broken link
# =============================================================================
def random_file(descs, seed):
    """Random valid spares within every memory."""
    rng = random.Random(seed)
    words = {}
    for cid, desc in enumerate(descs):
        spares = [Spare() for _ in range(8)]
        for index in range(desc.spare_rows):
            spares[index] = Spare(valid=rng.random() < 0.7, addr=rng.randrange(desc.rows))
        for index in range(desc.spare_cols):
            spares[4 + index] = Spare(valid=rng.random() < 0.7, addr=rng.randrange(desc.width))
        words[cid] = RepairWord(spares)
    return words


def file_images(descs, words):
    return {cid: chain_image(desc, words[cid]) for cid, desc in enumerate(descs)}


async def write_file(env, words):
    for cid, word in sorted(words.items()):
        await env.rrf_write(cid, word.fields, word.flags)


def set_force(env, collar=None, value=0):
    top = env.dut.u_top
    if collar is None:
        top.chain_so__VforceEn.value = 0
        top.chain_so__VforceVal.value = 0
        return
    top.chain_so__VforceVal.value = value << collar
    top.chain_so__VforceEn.value = 1 << collar


def break_plan(descs, chain, held, images, forced_link):
    """Shift edges of a broken link: the collar's output is held at the
    opposite of its bit at the first edge for the given count of edges.
    forced_link is (collar, first edge, edges). Returns {edge: {collar: value}}."""
    if forced_link is None:
        return {}
    collar, first, count = forced_link
    model = chains.Chain(descs, chain, held)
    stream = chains.load_stream(descs, chain, images)
    for bit in stream[:first]:
        model.shift(bit)
    value = 1 - model.output(collar)
    return {edge: {collar: value} for edge in range(first, first + count)}


async def follow_load(env, chain, images, forced, loaded):
    """Follow the shift of one chain edge by edge in the model, holding the
    links that forced names before each edge. loaded holds the images of the
    last load. Returns (chain model, check passed, errors)."""
    held = dict(enumerate(env.collar_images()))
    model = chains.Chain(env.descs, chain, held)
    stream = chains.load_stream(env.descs, chain, images)
    for _ in range(200):
        await FallingEdge(env.dut.clk)
        seen = env.collar_images()
        if any(seen[cid] != held[cid] for cid in model.order):
            break
    else:
        return model, False, ["chain %d: no collar ever shifted" % chain]

    # The first edges can leave every image as it was, so the first change
    # is matched against the model's early states.
    limit = min(forced, default=len(stream))
    while True:
        model.shift(stream[model.edges])
        if all(seen[cid] == model.image(cid) for cid in model.order):
            break
        if model.edges >= limit or any(model.image(cid) != held[cid] for cid in model.order):
            return model, False, ["chain %d: the first change matches no model state" % chain]

    # one edge per cycle from here
    errors = []
    while model.edges < len(stream):
        edge = model.edges
        link = forced.get(edge)
        if link:
            (collar, value), = link.items()
            set_force(env, collar, value)
        else:
            set_force(env)
        await FallingEdge(env.dut.clk)
        model.shift(stream[edge], link)
        seen = env.collar_images()
        wrong = [cid for cid in model.order if seen[cid] != model.image(cid)]
        if wrong:
            errors.append("chain %d after shift edge %d: collars %s hold %s, model %s" % (
                chain, edge, wrong, [hex(seen[cid]) for cid in wrong],
                [hex(model.image(cid)) for cid in wrong]))
            break
    set_force(env)
    return model, chains.check(env.descs, chain, model.returned, loaded), errors


async def load_effects(env, pins, label, chain, words, loaded, forced_link=None):
    """One LOAD followed in the model on chain, with its effects checked:
    collar images, STATUS, ERROR.LOAD, repair_done, func_busy, IRQ and
    RUN_CYCLES. loaded holds the images of the last load, the reference of
    the check, and is updated. Returns (check passed in the model, errors)."""
    images = file_images(env.descs, words)
    others = {cid: images[cid] for cid in range(env.nc)
              if env.descs[cid].chain != chain}
    held = dict(enumerate(env.collar_images()))
    forced = break_plan(env.descs, chain, held, images, forced_link)
    await env.write(REG["ERROR"], ERR_LOAD)
    follower = cocotb.start_soon(follow_load(env, chain, images, forced, loaded))
    t0, end, errors = await command_end(env, pins, "LOAD", label)
    model, passed, follow_errors = await follower
    errors += ["%s: %s" % (label, line) for line in follow_errors]
    want = {**others, **model.images()}
    seen = env.collar_images()
    for cid in range(env.nc):
        if seen[cid] != want[cid]:
            errors.append("%s: collar %d holds %s, model %s" % (
                label, cid, hmb_env.image_text(env.descs[cid], seen[cid]),
                hmb_env.image_text(env.descs[cid], want[cid])))

    status = await env.status()
    error = await env.read(REG["ERROR"])
    done = int(env.dut.repair_done.value)
    want_status = ST_REPAIR_DONE if passed else ST_LOAD_ERROR
    if status & (ST_BUSY | ST_LOAD_ERROR | ST_REPAIR_DONE) != want_status:
        errors.append("%s: STATUS %#x, expected %#x" % (label, status, want_status))
    if bool(error & ERR_LOAD) == passed:
        errors.append("%s: ERROR %#x after a load whose check %s" % (
            label, error, "passed" if passed else "failed"))
    if done != passed:
        errors.append("%s: repair_done %d after the load" % (label, done))
    if not (await env.read(REG["IRQ"])) & IRQ_DONE:
        errors.append("%s: IRQ.DONE not set" % label)
    if end is not None:
        window = [sample for sample in pins.since(t0) if sample[0] < end]
        rises = [cycle for (cycle, _, _, now, _), (_, _, _, before, _) in
                 zip(window[1:], window) if now and not before]
        if not any(not sample[3] for sample in window):
            errors.append("%s: repair_done never dropped" % label)
        if len(rises) != int(passed):
            errors.append("%s: repair_done rose in cycles %s" % (label, rises))
        span = chains.chain_length(env.descs, chain) + chains.HEADER_BITS
        if end - t0 < span:
            errors.append("%s: LOAD ended %d cycles after its CMD write, shorter than "
                          "the %d-bit shift" % (label, end - t0, span))
    errors += blocking_errors(env, pins, t0, label)
    loaded.update(images)
    return passed, errors


# =============================================================================
# 1 Broken link while the old content leaves
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def chain_break_returned(dut):
    """A link held at the wrong value while the chain returns its old
    content or header fails the check of that chain only, and the next
    LOAD passes."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    loaded = dict.fromkeys(range(env.nc), 0)
    failures = []
    for number, (label, chain, collar, first, count) in enumerate(BREAK_RETURNED):
        words = random_file(env.descs, "returned-%d" % number)
        await write_file(env, words)
        passed, errors = await load_effects(env, pins, label + ", clean load", chain, words,
                                            loaded)
        failures += errors
        if not passed:
            failures.append("%s: the clean load fails in the model" % label)

        words = random_file(env.descs, "returned-%d-next" % number)
        await write_file(env, words)
        passed, errors = await load_effects(env, pins, label, chain, words,
                                            loaded, (collar, first, count))
        failures += errors
        if passed:
            failures.append("%s: the break passes the check in the model" % label)

        passed, errors = await load_effects(env, pins, label + ", reload", chain, words,
                                            loaded)
        failures += errors
        if not passed:
            failures.append("%s: the reload fails in the model" % label)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("chain_break_returned")


# =============================================================================
# 2 Broken link while a new image passes
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def chain_break_image(dut):
    """A link held at the wrong value while a downstream image passes it
    leaves that image wrong with the check passed. The next LOAD returns the
    wrong image and fails, and the one after passes."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    label, chain, collar, first, count = BREAK_IMAGE
    loaded = dict.fromkeys(range(env.nc), 0)
    failures = []
    words = random_file(env.descs, "image")
    await write_file(env, words)
    _, errors = await load_effects(env, pins, label + ", clean load", chain, words, loaded)
    failures += errors

    words = random_file(env.descs, "image-next")
    await write_file(env, words)
    passed, errors = await load_effects(env, pins, label, chain, words, loaded,
                                        (collar, first, count))
    failures += errors
    wrong = [cid for cid in chains.members(env.descs, chain)
             if env.collar_images()[cid] != chain_image(env.descs[cid], words[cid])]
    if not passed or not wrong:
        failures.append("%s: the model gives check %s and wrong images on %s" % (
            label, "passed" if passed else "failed", wrong))
    for step in ("next load", "load after"):
        passed, errors = await load_effects(env, pins, "%s, %s" % (label, step), chain, words,
                                            loaded)
        failures += errors
        if passed != (step == "load after"):
            failures.append("%s, %s: the model gives check %s" % (
                label, step, "passed" if passed else "failed"))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("chain_break_image")


# =============================================================================
# 3 Link stuck through the power-on load
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def chain_break_power_on(dut):
    """A link stuck at 1 from reset through the power-on load: the load
    fails, the collars behind the link hold ones, BUSY falls, and the next
    two LOADs fail and pass."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    chain = env.descs[STUCK_COLLAR].chain
    order = chains.members(env.descs, chain)
    failures = []

    set_force(env, STUCK_COLLAR, 1)
    await env.reset()
    reset_cycle = env.cycle
    for _ in range(400):
        if not (await env.status()) & ST_BUSY:
            break
        await ClockCycles(dut.clk, 16)
    else:
        failures.append("power-on sequence still busy after the stuck load")
    set_force(env)
    zeros = {cid: 0 for cid in range(env.nc)}
    stuck = {edge: {STUCK_COLLAR: 1} for edge in range(
        chains.chain_length(env.descs, chain) + chains.HEADER_BITS)}
    model, passed = chains.load(env.descs, chain, zeros, zeros, stuck)
    want = {**zeros, **model.images()}
    seen = env.collar_images()
    for cid in range(env.nc):
        if seen[cid] != want[cid]:
            failures.append("power-on: collar %d holds %#x, model %#x" % (
                cid, seen[cid], want[cid]))
    status = await env.status()
    error = await env.read(REG["ERROR"])
    if passed or status & (ST_BUSY | ST_LOAD_ERROR | ST_REPAIR_DONE) != ST_LOAD_ERROR:
        failures.append("power-on: STATUS %#x, model check %s" % (
            status, "passed" if passed else "failed"))
    if not error & ERR_LOAD or int(dut.repair_done.value):
        failures.append("power-on: ERROR %#x, repair_done %d" % (
            error, int(dut.repair_done.value)))
    if all(want[cid] == 0 for cid in order):
        failures.append("power-on: the model leaves no collar wrong")
    failures += blocking_errors(env, pins, reset_cycle, "power-on")

    # the file is still clear after the reset
    await env.write(REG["CTRL"], CTRL_IRQ_EN)
    words = {cid: RepairWord() for cid in range(env.nc)}
    loaded = dict.fromkeys(range(env.nc), 0)
    for step, expect in (("next load", False), ("load after", True)):
        passed, errors = await load_effects(env, pins, "power-on, %s" % step, chain, words,
                                            loaded)
        failures += errors
        if passed != expect:
            failures.append("power-on, %s: the model gives check %s" % (
                step, "passed" if passed else "failed"))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("chain_break_power_on")


# =============================================================================
# 4 RUN_CYCLES of single marches
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def run_cycles_march_c(dut):
    """RUN_CYCLES of March C on one memory of each distance class and read
    latency, of a LOAD, and unchanged by refused and idle commands."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    program = program_of("march_c")
    await env.load_program(program)
    failures = []
    for cid in RUN_COLLARS:
        desc = env.descs[cid]
        label = "March C on collar %d" % cid
        await env.enable([cid])
        env.clear_ops()
        env.monitor_on = True
        t0, end, errors = await command_end(env, pins, "TEST", label)
        env.monitor_on = False
        failures += errors
        seen = env.ops[cid]
        failures += compare_ops(cid, desc, expand(program, desc), seen, env.dw)[:3]
        if not seen or end is None:
            continue
        t1 = seen[-1].cycle
        overhead = t1 - t0 + 1 - MARCH_C_OPS * desc.words
        if overhead != BATCH_OVERHEAD + desc.distance:
            failures.append("%s: overhead %d, expected %d" % (
                label, overhead, BATCH_OVERHEAD + desc.distance))
        # END follows the last read's data back over the distance
        if end < t1 + desc.read_lat + desc.distance + 2:
            failures.append("%s: ended in cycle %d, last OP in cycle %d" % (label, end, t1))
        print("RUN_CYCLES collar=%d distance=%d read_lat=%d words=%d run=%d tail=%d" % (
            cid, desc.distance, desc.read_lat, desc.words, end - t0, end - t1))
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "TEST")
        if status != PASS:
            failures.append("%s: status %s" % (label, STATUS_NAME[status]))

    # LOAD of the clear file
    t0, end, errors = await command_end(env, pins, "LOAD", "LOAD")
    failures += errors
    longest = max(chains.chain_length(env.descs, k) for k in range(chains.CHAINS))
    if end is not None and end - t0 < longest + chains.HEADER_BITS:
        failures.append("LOAD: %d cycles, shorter than the %d-bit shift" % (
            end - t0, longest + chains.HEADER_BITS))

    # refused RESUME and idle ABORT leave the count
    run = await env.read(REG["RUN_CYCLES"])
    for opcode in ("RESUME", "ABORT"):
        await env.command(opcode)
        await ClockCycles(dut.clk, 8)
        if await env.read(REG["RUN_CYCLES"]) != run:
            failures.append("RUN_CYCLES %d after %s while idle, %d before" % (
                await env.read(REG["RUN_CYCLES"]), opcode, run))
    await env.write(REG["ERROR"], 0x1F)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("run_cycles_march_c")


# =============================================================================
# 5 RUN_CYCLES of a REPAIR with a reload
# =============================================================================
REPAIR_COLLARS = [0, 1, 12, 13]


def repair_faults(descs):
    """One repairable fault map per memory, and none on collar 1."""
    return {
        0: [fault("SA0", 5, 3), fault("SA1", 9, 3)],
        12: [fault("SA1", descs[12].address(7, 1), 6)],
        13: [fault("SA0", 40, 2), fault("SA0", 40, 9), fault("SA1", 12, 2)],
    }


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def run_cycles_repair(dut):
    """RUN_CYCLES of a REPAIR of four memories with one reload and retest."""
    env = await powered(dut, irq=True)
    pins = Pins(env)
    program = program_of("march_c")
    faults = repair_faults(env.descs)
    outcomes = {cid: repair_rounds(env.descs[cid], program, faults.get(cid, []))
                for cid in REPAIR_COLLARS}
    for cid, items in faults.items():
        await env.load_faults(cid, items)
    await env.load_program(program)
    await env.enable(REPAIR_COLLARS)
    env.clear_ops()
    env.monitor_on = True
    t0, end, failures = await command_end(env, pins, "REPAIR", "REPAIR")
    env.monitor_on = False
    for cid, outcome in outcomes.items():
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "REPAIR")
        want = PASS if outcome.status == "PASS" else REPAIRED
        if status != want:
            failures.append("collar %d status %s, model %s" % (
                cid, STATUS_NAME[status], outcome.status))
    if end is not None:
        window = [sample for sample in pins.since(t0) if sample[0] < end]
        falls = [cycle for (cycle, _, _, now, _), (_, _, _, before, _) in
                 zip(window[1:], window) if before and not now]
        rises = [cycle for (cycle, _, _, now, _), (_, _, _, before, _) in
                 zip(window[1:], window) if now and not before]
        longest = max(chains.chain_length(env.descs, k) for k in range(chains.CHAINS))
        if len(falls) != 1 or len(rises) != 1 or rises[0] - falls[0] < longest + 32:
            failures.append("REPAIR: repair_done fell in cycles %s and rose in %s" % (
                falls, rises))
        retested = [cid for cid, outcome in outcomes.items() if outcome.status == "REPAIRED"]
        for cid in retested:
            desc = env.descs[cid]
            ops = env.ops[cid]
            plan = len(expand(program, desc))
            if len(ops) != 2 * plan:
                failures.append("collar %d: %d OPs, two marches of %d planned" % (
                    cid, len(ops), plan))
                continue
            if rises and ops[plan].cycle <= rises[0]:
                failures.append("collar %d retest starts in cycle %d, before the reload "
                                "ends in cycle %d" % (cid, ops[plan].cycle, rises[0]))
            if end < ops[-1].cycle + desc.read_lat + desc.distance + 2:
                failures.append("REPAIR ended in cycle %d, collar %d last OP in cycle %d" % (
                    end, cid, ops[-1].cycle))
        print("RUN_CYCLES REPAIR collars=%s run=%d" % (REPAIR_COLLARS, end - t0))
    failures += blocking_errors(env, pins, t0, "REPAIR")
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("run_cycles_repair")


# =============================================================================
# 6 First batch overhead
# =============================================================================
async def timed_write(env, addr, data, after=None, gap=0):
    """APB write on the pins, placed so that it completes gap cycles after
    cycle after. Returns the completion cycle."""
    # start on a falling edge, where env.cycle is settled, so that the setup
    # phase and the one wait state take that cycle and the next
    await FallingEdge(env.dut.clk)
    if after is not None:
        while env.cycle + 2 < after + gap:
            await FallingEdge(env.dut.clk)
    _, error, _, cycle = await pin_transfer(env, addr, write=True, data=data)
    assert not error, "write of %#x refused" % addr
    return cycle


def batch_overhead(desc, gap, ready):
    """Cycles from the CMD write to the first OP at the port when the batch
    is ready ready cycles after a write that completed gap cycles before CMD."""
    return BATCH_OVERHEAD + max(0, ready - gap) + desc.distance


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_batch_overhead(dut):
    """Overhead of every first-batch memory with CMD written 3 to 20 cycles
    after a change of ENABLE or BUDGET and after an unchanged ENABLE."""
    env = await powered(dut, irq=True)
    program = program_of("march_c")
    await env.load_program(program)
    await env.enable(BATCH)
    base = sum(1 << cid for cid in BATCH)
    failures = []
    # (label, register written before CMD, its value, gap, cycles until ready)
    steps = [("ENABLE, gap 20", "ENABLE", base | 1 << SPARE_COLLAR, 20, ENABLE_READY),
             ("ENABLE, gap 6", "ENABLE", base, 6, ENABLE_READY),
             ("ENABLE, gap 5", "ENABLE", base | 1 << SPARE_COLLAR, 5, ENABLE_READY),
             ("ENABLE, gap 4", "ENABLE", base, 4, ENABLE_READY),
             ("ENABLE, gap 3", "ENABLE", base | 1 << SPARE_COLLAR, 3, ENABLE_READY),
             ("unchanged ENABLE, gap 3", "ENABLE", base | 1 << SPARE_COLLAR, 3, 0),
             ("BUDGET, gap 6", "BUDGET", 0xFFE, 6, BUDGET_READY),
             ("BUDGET, gap 5", "BUDGET", 0xFFF, 5, BUDGET_READY),
             ("BUDGET, gap 3", "BUDGET", 0xFFE, 3, BUDGET_READY)]
    for label, register, value, gap, ready in steps:
        await ClockCycles(dut.clk, 4)
        env.clear_ops()
        env.monitor_on = True
        written = await timed_write(env, REG[register], value)
        t0 = await timed_write(env, REG["CMD"], OPC["TEST"], written, gap)
        await env.wait_idle(poll=16)
        env.monitor_on = False
        if t0 - written != gap:
            failures.append("%s: CMD completed %d cycles after the write" % (
                label, t0 - written))
            continue
        for cid in BATCH:
            desc = env.descs[cid]
            seen = env.ops[cid]
            plan = expand(program, desc)
            errors = compare_ops(cid, desc, plan, seen, env.dw)[:2]
            failures += ["%s: %s" % (label, line) for line in errors]
            if errors or not seen:
                continue
            want = batch_overhead(desc, gap, ready)
            first = seen[0].cycle - t0
            overhead = seen[-1].cycle - t0 + 1 - len(plan)
            if first != want or overhead != want:
                failures.append("%s: collar %d (distance %d) first OP %d cycles after CMD, "
                                "March C overhead %d, expected %d" % (
                                    label, cid, desc.distance, first, overhead, want))
        print("FIRST_BATCH %s: %s" % (label, " ".join(
            "%d:%d" % (cid, env.ops[cid][0].cycle - t0) for cid in BATCH if env.ops[cid])))
        if register == "ENABLE" and value >> SPARE_COLLAR & 1 and not env.ops[SPARE_COLLAR]:
            failures.append("%s: collar %d never ran" % (label, SPARE_COLLAR))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("first_batch_overhead")


# =============================================================================
# 7 Later starts
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def later_start_latency(dut):
    """Memories held by BUDGET behind a heavier one start one per cycle when
    it ends, each 3 + d cycles from its lane to its SRAM port."""
    env = await powered(dut, irq=True)
    program = program_of("march_c")
    await env.load_program(program)
    failures = []
    for collars, budget in LATER_GROUPS:
        label = "BUDGET %d, collars %s" % (budget, collars)
        await env.write(REG["BUDGET"], budget)
        env.clear_ops()
        env.monitor_on = True
        await env.run("TEST", collars)
        env.monitor_on = False
        heavy, later = collars[0], collars[1:]
        firsts = {}
        for cid in collars:
            desc = env.descs[cid]
            errors = compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw)[:2]
            failures += ["%s: %s" % (label, line) for line in errors]
            if env.ops[cid]:
                firsts[cid] = env.ops[cid][0].cycle
        if len(firsts) != len(collars):
            continue
        last_heavy = env.ops[heavy][-1].cycle
        # lane cycle of the SELECT: one before the first OP on the lane
        selects = [firsts[cid] - LANE_TO_PORT - env.descs[cid].distance - 1 for cid in later]
        steps = [b - a for a, b in zip(selects, selects[1:])]
        print("LATER_STARTS %s: first OPs %s, SELECT lane cycles %s" % (
            label, [firsts[cid] for cid in later], selects))
        if steps != [1] * (len(later) - 1):
            failures.append("%s: SELECT lane cycles %s of collars %s, one per cycle "
                            "expected" % (label, selects, later))
        if min(firsts[cid] for cid in later) <= last_heavy:
            failures.append("%s: a later memory starts before collar %d ends" % (label, heavy))
        for cid in collars:
            status = await env.mem_status(cid)
            if status != PASS:
                failures.append("%s: collar %d status %s" % (label, cid, STATUS_NAME[status]))
    await env.write(REG["BUDGET"], 0xFFF)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("later_start_latency")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "chain_break_returned",
    "chain_break_image",
    "chain_break_power_on",
    "run_cycles_march_c",
    "run_cycles_repair",
    "first_batch_overhead",
    "later_start_latency",
]


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_chain_timing(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_chain_timing_stimulus():
    """The breaks fail or pass the check in the model as the cases expect,
    the collar sets cover every distance, the later groups are held by
    BUDGET alone and the fault maps need one reload."""
    descs = hmb_env.build_descriptors("test")
    zeros = dict.fromkeys(range(len(descs)), 0)
    for number, (_, chain, collar, first, count) in enumerate(BREAK_RETURNED):
        held = file_images(descs, random_file(descs, "returned-%d" % number))
        images = file_images(descs, random_file(descs, "returned-%d-next" % number))
        forced = break_plan(descs, chain, held, images, (collar, first, count))
        model, passed = chains.load(descs, chain, held, images, forced)
        assert not passed and model.images() == {cid: images[cid] for cid in model.order}

    _, chain, collar, first, count = BREAK_IMAGE
    held = file_images(descs, random_file(descs, "image"))
    images = file_images(descs, random_file(descs, "image-next"))
    forced = break_plan(descs, chain, held, images, (collar, first, count))
    model, passed = chains.load(descs, chain, held, images, forced)
    assert passed and model.images() != {cid: images[cid] for cid in model.order}
    _, passed = chains.load(descs, chain, {**held, **model.images()}, images, loaded=images)
    assert not passed

    chain = descs[STUCK_COLLAR].chain
    stuck = {edge: {STUCK_COLLAR: 1} for edge in range(
        chains.chain_length(descs, chain) + chains.HEADER_BITS)}
    model, passed = chains.load(descs, chain, zeros, zeros, stuck)
    assert not passed and any(model.images().values())

    assert {descs[cid].distance for cid in BATCH} == set(range(7))
    assert SPARE_COLLAR > max(BATCH)
    later = set()
    for collars, budget in LATER_GROUPS:
        weights = [descs[cid].weight for cid in collars]
        assert weights[0] <= budget < weights[0] + weights[1]
        assert sum(weights[1:]) <= budget and len(collars) <= 8
        later |= {descs[cid].distance for cid in collars[1:]}
    assert later == set(range(7))
    assert {descs[cid].distance for cid in RUN_COLLARS} >= {0, 1, 2, 5, 6}
    assert {descs[cid].read_lat for cid in RUN_COLLARS} == {1, 2, 3}

    program = program_of("march_c")
    faults = repair_faults(descs)
    for cid in REPAIR_COLLARS:
        outcome = repair_rounds(descs[cid], program, faults.get(cid, []))
        assert outcome.status == ("REPAIRED" if cid in faults else "PASS"), cid
        assert len(outcome.rounds) == (2 if cid in faults else 1), cid
