# =============================================================================
# test_random.py : constrained-random top-level regression
# =============================================================================

import os
import random
import sys
import time

import cocotb
import pytest
from cocotb.triggers import ClockCycles, Timer

import diag_env
import fuse_env
import hmb_env
import scoreboard
import random_env
from random_env import FuncTraffic, Routed, run_diag_routed
from fuse_env import FuseEnv, check_port_remap, expected_repair
from scoreboard import prefix_errors
from hmb_env import (ERR_CMD, ERR_FUSE, ERR_LOAD, ERR_TAG, ERR_WEIGHT, FAIL,
                     IRREPARABLE, NOT_TESTED, OPC, PASS, REG, REPAIRED,
                     SKIPPED, ST_BUSY, ST_LOAD_ERROR, ST_REPAIR_DONE, ST_STOPPED,
                     STATUS_NAME, TESTING, Env, compare_ops, expand)
from hmb_model import fuse as fuse_model
from hmb_model.diag import (check_stops, compare_log, diag_memories,
                            predict_logs)
from hmb_model.fuse import RepairWord, Spare, chain_image, image_repair
from hmb_model.memory import Repair
import tap_env
from tap_env import Tap

WATCHDOG_US = 40000
CI_SEEDS = [1, 2, 3, 4]
CI_STEPS = 9
SOAK_STEPS = 14
FULL_DEPTH = 7
IRQ_DONE = 1

# Plan caps of the soak profiles, in OPs per memory
LONG_PLAN_OPS = 20000
FULL_DEPTH_OPS = 100000

STEP_WEIGHTS = [("TEST", 5), ("REPAIR", 6), ("DIAG", 4), ("LOAD", 2), ("FUSE_PROG", 2),
                ("FUSE_SENSE", 1), ("RESET", 2), ("IDLE_COMMANDS", 1)]
REFUSED_OPCODES = [0, 7, 9, 10, 11, 12, 13, 14, 15]

# Share of commands with functional traffic on the other collars
TRAFFIC_SHARE = 0.4

# Shares of steps with TAP traffic in soak seeds: a microcode load, counter
# reads, RRF writes, a DIAG with its resumes and dump, and an APB and TAP
# exchange. A TAP access takes about 1,200 clk cycles, so the CI seeds draw
# them at CI_TAP_SCALE of these shares.
TAP_MICROCODE = 0.25
TAP_COUNTERS = 0.2
TAP_RRF = 0.3
TAP_DIAG = 0.4
TAP_EXCHANGE = 0.15
CI_TAP_SCALE = 0.15

# Shares of a pending TAP write across an idle clk reset, and of a stuck
# fuse bit under a FUSE_PROG record
PENDING_RESET = 0.5
STUCK_FUSE = 0.3


class CheckFailed(Exception):
    pass


class Profile:
    """Stimulus that only soak seeds draw, so that the CI seeds stay short:
    the 16K-word collar, programs of up to 16 elements on longer plans, and
    DIAG of every memory."""

    def __init__(self, seed, soak):
        self.full_depth = soak and seed % 8 == 1
        self.long_programs = soak and seed % 2 == 0
        self.diag_all = soak and seed % 4 == 2
        self.diag_full_depth = soak and seed % 8 == 2
        self.rng = random.Random("random-wide-%d" % seed)

    def text(self):
        parts = [name for name in ("full_depth", "long_programs", "diag_all",
                                   "diag_full_depth")
                 if getattr(self, name)]
        return ", ".join(parts) or "plain"

    def elements(self):
        return 16 if self.long_programs else 7

    def cap(self, collars):
        if FULL_DEPTH in collars:
            return FULL_DEPTH_OPS
        return LONG_PLAN_OPS if self.long_programs else scoreboard.MAX_PLAN_OPS


# =============================================================================
# Bench
# =============================================================================
class Bench:
    """Model state beside the design: repair register file, collar repairs,
    fuse array, and a record of the stimulus for a short failing case."""

    def __init__(self, env, fuse, tap, seed, soak=False):
        self.env = env
        self.fuse = fuse
        self.tap = tap
        self.seed = seed
        self.rng = random.Random("random-%d" % seed)
        # Stimulus added later draws from its own generator, so that a seed
        # keeps its earlier sequence wherever the addition does not act.
        self.extra = random.Random("random-extra-%d" % seed)
        self.traffic_rng = random.Random("random-traffic-%d" % seed)
        self.tap_rng = random.Random("random-tap-%d" % seed)
        self.tap_scale = 1.0 if soak else CI_TAP_SCALE
        self.fuse_rng = random.Random("random-fuse-%d" % seed)
        self.stuck = {}
        self.descs = env.descs
        self.nc = env.nc
        self.rrf = {cid: RepairWord() for cid in range(self.nc)}
        self.loaded = {cid: Repair() for cid in range(self.nc)}
        self.array = {}
        self.next = 0
        self.budget = 0xFFF
        self.story = []
        self.errors = []
        self.error_bits = 0
        self.faulty = set()
        self.load_mark = len(env.loads)
        self.invariants = scoreboard.Invariants()
        self.profile = Profile(seed, soak)

    # -------------------------------------------------------------------------
    # Records and failures
    # -------------------------------------------------------------------------
    def note(self, text):
        self.story.append(text)
        self.env.log.info("seed %d: %s", self.seed, text)

    def fail(self, lines):
        if lines:
            self.errors += lines
            raise CheckFailed()

    def report(self):
        return "seed %d\nstimulus:\n  %s\nchecks failed:\n  %s" % (
            self.seed, "\n  ".join(self.story[-12:]), "\n  ".join(self.errors[:20]))

    # -------------------------------------------------------------------------
    # Register access over APB or the TAP
    # -------------------------------------------------------------------------
    def use_tap(self, rng=None):
        return self.tap is not None and (rng or self.rng).random() < 0.2

    async def write(self, addr, data, tap=False):
        if tap:
            await self.tap.write(addr, data)
        else:
            await self.env.write(addr, data)

    async def command(self, opcode, busy=False, tap=False):
        """CMD write; returns its completion cycle (None over the TAP)."""
        hmb_env.cover_command(opcode, busy)
        if tap:
            await self.tap.write(REG["CMD"], opcode)
            return None
        return await self.env.command(opcode)

    async def enable(self, collars, tap=False):
        if not tap:
            await self.env.enable(collars)
            return
        words = [0] * 8
        for cid in collars:
            words[cid // 32] |= 1 << (cid % 32)
        for index, word in enumerate(words[:(self.nc + 31) // 32]):
            await self.tap.write(REG["ENABLE"] + 4 * index, word)

    async def file_word(self, cid):
        _, fields, flags = await self.env.rrf_read(cid)
        return RepairWord.from_registers(fields, flags)

    # -------------------------------------------------------------------------
    # Step end checks
    # -------------------------------------------------------------------------
    async def end_checks(self, label, expect_done=True):
        env = self.env
        errors = []
        if env.sram_errors():
            errors.append("%s: SRAM model saw %d port protocol errors" % (label, env.sram_errors()))
        error = await env.read(REG["ERROR"])
        if error & ERR_TAG or await env.read(REG["CNT_TAGERR"]):
            errors.append("%s: ERROR %#x CNT_TAGERR %d, a fail was dropped" % (
                label, error, await env.read(REG["CNT_TAGERR"])))
        if error & ERR_LOAD:
            errors.append("%s: ERROR.LOAD set" % label)
        want = self.error_bits & (ERR_CMD | ERR_WEIGHT | ERR_FUSE)
        if error & (ERR_CMD | ERR_WEIGHT | ERR_FUSE) != want:
            errors.append("%s: ERROR %#x, expected CMD/WEIGHT/FUSE bits %#x" % (
                label, error, want))
        status = await env.status()
        if status & (ST_BUSY | ST_LOAD_ERROR) or not status & ST_REPAIR_DONE:
            errors.append("%s: STATUS %#x at the end" % (label, status))
        if expect_done and not (await env.read(REG["IRQ"])) & IRQ_DONE:
            errors.append("%s: IRQ.DONE not set" % label)
        errors += await hmb_env.image_errors(env, self.rrf, "%s: " % label)
        errors += self.load_errors(label)
        self.fail(errors)
        await env.write(REG["ERROR"], 0x1F)
        await env.write(REG["IRQ"], IRQ_DONE)
        self.error_bits = 0

    def load_errors(self, label):
        """The images of the last chain load since the previous check against
        the file model; loads inside a REPAIR are checked by its rounds."""
        loads = self.env.loads_since(self.load_mark)
        self.load_mark = len(self.env.loads)
        if not loads:
            return []
        self.invariants.loads += 1
        errors = []
        for cid, desc in enumerate(self.descs):
            want = chain_image(desc, self.rrf[cid])
            if loads[-1][cid] != want:
                errors.append("%s: collar %d held %s after the last load, model %s" % (
                    label, cid, hmb_env.image_text(desc, loads[-1][cid]),
                    hmb_env.image_text(desc, want)))
        return errors[:6]

    # -------------------------------------------------------------------------
    # Functional traffic
    # -------------------------------------------------------------------------
    def traffic(self, tested, stable=None):
        """Functional accesses beside a command, drawn with TRAFFIC_SHARE, on
        collars without faults whose repair the command keeps (stable)."""
        rng = self.traffic_rng
        if rng.random() >= TRAFFIC_SHARE:
            return None
        idle = [cid for cid in range(self.nc) if cid not in tested and cid not in self.faulty
                and (stable is None or cid in stable)]
        repairs = {cid: self.loaded[cid] for cid in range(self.nc)}
        gap = rng.choice([(1, 8), (4, 40), (20, 200)])
        return FuncTraffic(self.env, idle, tested, repairs, random.Random(rng.random()),
                           gap=gap).start()

    async def watched_traffic(self, stable):
        """Traffic beside a command that tests no memory, with the port
        monitor on for it."""
        traffic = self.traffic([], stable)
        if traffic is not None:
            self.env.clear_ops()
            self.env.monitor_on = True
        return traffic

    async def unwatch_traffic(self, traffic, label):
        if traffic is not None:
            await self.end_traffic(traffic, label)
            self.env.monitor_on = False
            self.env.clear_ops()

    async def end_traffic(self, traffic, label, ops=None):
        """Stop the traffic and take its accesses out of the port record."""
        if traffic is None:
            return
        await traffic.stop()
        if ops is not None:
            saved = self.env.ops
            self.env.ops = ops
        errors = traffic.strip()
        if ops is not None:
            self.env.ops = saved
        self.note("  functional traffic: %s" % traffic.summary())
        self.invariants.functional += traffic.reads_checked
        self.fail(["%s: %s" % (label, line) for line in errors])

    async def remap_checks(self, collars, label):
        errors = []
        for cid in sorted(set(collars)):
            lines = await check_port_remap(self.env, cid, self.loaded[cid],
                                           rng=random.Random(self.rng.random()))
            errors += ["%s: %s" % (label, line) for line in lines]
        self.fail(errors)

    async def file_checks(self, collars, label):
        errors = []
        for cid in sorted(set(collars)):
            word = await self.file_word(cid)
            if word != self.rrf[cid]:
                errors.append("%s: collar %d file word %s flags %#x, model %s flags %#x" % (
                    label, cid, scoreboard.word_text(word), word.flags,
                    scoreboard.word_text(self.rrf[cid]), self.rrf[cid].flags))
        self.fail(errors)

    def sample(self, count, exclude=()):
        pool = [cid for cid in range(self.nc) if cid not in exclude]
        return self.rng.sample(pool, min(count, len(pool)))

    # -------------------------------------------------------------------------
    # Repair register file writes and LOAD
    # -------------------------------------------------------------------------
    def random_word(self, desc):
        word = RepairWord()
        for slot in range(desc.spare_rows):
            if self.rng.random() < 0.3:
                word.spares[slot] = Spare(valid=True, fused=self.rng.random() < 0.2,
                                          addr=self.rng.randrange(desc.rows))
        for slot in range(desc.spare_cols):
            if self.rng.random() < 0.3:
                word.spares[4 + slot] = Spare(valid=True, fused=self.rng.random() < 0.2,
                                              addr=self.rng.randrange(desc.width))
        return word

    async def write_word(self, cid, word, tap=False):
        if tap:
            await self.tap_rrf_write(cid, word)
        else:
            await self.env.rrf_write(cid, word.fields, word.flags)
        self.rrf[cid] = word.copy()

    async def tap_rrf_write(self, cid, word):
        """RRF_CMD write with every register written over the TAP."""
        fields = word.fields
        writes = [(REG["RRF_DATA"] + 4 * index, fields[2 * index] | fields[2 * index + 1] << 16)
                  for index in range(4)]
        writes += [(REG["RRF_FLAGS"], word.flags), (REG["RRF_ADDR"], cid), (REG["RRF_CMD"], 2)]
        await random_env.tap_write_run(self.tap, writes)
        for _ in range(200):
            if (await self.env.status()) & hmb_env.ST_RRF_READY:
                return
        self.fail(["RRF_READY stays low after an RRF_CMD write over the TAP"])

    def over_tap(self, share):
        """Draws a step's TAP traffic."""
        return self.tap is not None and self.tap_rng.random() < share * self.tap_scale

    def port(self, share, read_budget=0, cmd_share=0.0):
        """Register access with a share of the writes over the TAP."""
        return Routed(self.env, self.tap, self.tap_rng, write_share=share,
                      read_budget=read_budget, cmd_share=cmd_share)

    async def load(self, label, tap=False, abort_at=None):
        """LOAD of every chain; ABORT has no effect on it."""
        fuse_mark = self.fuse.mark()
        stable = [cid for cid in range(self.nc)
                  if expected_repair(self.descs[cid], self.rrf[cid]) == self.loaded[cid]]
        traffic = await self.watched_traffic(stable)
        await self.command(OPC["LOAD"], tap=tap)
        if abort_at is not None:
            await ClockCycles(self.env.dut.clk, abort_at)
            busy = bool((await self.env.status()) & ST_BUSY)
            await self.command(OPC["ABORT"], busy=busy, tap=self.use_tap(self.extra))
            if busy:
                hmb_env.cover_event("abort_load")
        await self.env.wait_idle(poll=8)
        await self.unwatch_traffic(traffic, label)
        if not self.fuse.done_falls_since(fuse_mark):
            self.fail(["%s: LOAD did not drop repair_done" % label])
        for cid in range(self.nc):
            self.loaded[cid] = expected_repair(self.descs[cid], self.rrf[cid])
        await self.end_checks(label)

    async def settle_file(self, collars, clear=0.0):
        """Make the file words of collars free of fresh flags, clear some of
        them, and load where a collar's repair differs from the file."""
        changed = []
        for cid in collars:
            word = self.rrf[cid]
            if self.rng.random() < clear:
                word = RepairWord()
            elif word.flags:
                word = scoreboard.clear_fresh(word)
            if word != self.rrf[cid]:
                await self.write_word(cid, word)
        for cid in collars:
            if expected_repair(self.descs[cid], self.rrf[cid]) != self.loaded[cid]:
                changed.append(cid)
        if changed:
            self.note("LOAD before the command for collars %s" % changed)
            await self.load("LOAD before the command")
            await self.remap_checks(changed, "after LOAD")

    # -------------------------------------------------------------------------
    # Stimulus choices
    # -------------------------------------------------------------------------
    def pick_collars(self, most, exclude=(), full_ok=True):
        full = full_ok and self.profile.full_depth and self.profile.rng.random() < 0.3
        pool = [cid for cid in range(self.nc) if (cid != FULL_DEPTH or full)
                and cid not in exclude]
        chosen = self.rng.sample(pool, self.rng.randint(1, min(most, len(pool))))
        if full and FULL_DEPTH not in chosen:
            chosen[self.profile.rng.randrange(len(chosen))] = FULL_DEPTH
        return sorted(chosen)

    def pick_program(self, collars, noisy=None):
        cap = self.profile.cap(collars)
        while True:
            if noisy is None and self.rng.random() < 0.45:
                key, program = scoreboard.table_program(self.rng)
                hmb_env.cover_march(collars[0], key, "plain")
            else:
                key = "random"
                chance = noisy if noisy is not None else (0.1 if self.rng.random() < 0.15 else 0)
                program = scoreboard.random_program(self.rng, chance,
                                                    most=self.profile.elements())
            if scoreboard.short_enough(program, [self.descs[cid] for cid in collars], cap):
                return key, program

    async def pick_budget(self, collars):
        if self.rng.random() < 0.7:
            budget = 0xFFF
        else:
            weights = sorted(self.descs[cid].weight for cid in collars)
            budget = self.rng.randint(max(1, weights[0] - 2), sum(weights) + 4)
        if budget != self.budget:
            await self.env.write(REG["BUDGET"], budget)
            self.budget = budget
        return budget

    async def load_faults(self, faults):
        await self.env.clear_faults()
        self.faulty = {cid for cid, items in faults.items() if items}
        for cid, items in sorted(faults.items()):
            if items:
                await self.env.load_faults(cid, items)
            for item in items:
                hmb_env.cover_fault(item.kind, item.space)

    def faults_text(self, faults):
        parts = []
        for cid, items in sorted(faults.items()):
            text = " ".join("%s%s@%d.%d%s" % (
                item.kind, "" if item.space == "MAIN" else "/" + item.space,
                item.index, item.bit,
                ">%d" % item.target if item.kind == "AF_MAP" else
                ("<%d.%d" % (item.aggressor_index, item.aggressor_bit)
                 if item.kind.startswith("CF") else "")) for item in items)
            parts.append("c%d[%s]" % (cid, text))
        return " ".join(parts)

    async def disturb(self, duration, allow_real):
        """Commands while busy at a random cycle: refused with ERROR.CMD."""
        if self.rng.random() < 0.5 or duration < 60:
            if duration > 300 and self.extra.random() < 0.5:
                return await self.idle_only_write(duration)
            return 0
        wait = self.rng.randint(4, max(5, duration // 3))
        await ClockCycles(self.env.dut.clk, wait)
        if not (await self.env.status()) & ST_BUSY:
            return wait
        opcodes = REFUSED_OPCODES + ([1, 2, 3, 4, 5, 6] if allow_real else [])
        opcode = self.rng.choice(opcodes)
        await self.command(opcode, busy=True)
        self.error_bits |= ERR_CMD
        hmb_env.cover_event("cmd_while_busy")
        self.note("  CMD %d while busy after %d cycles, refused" % (opcode, wait))
        return wait

    async def idle_only_write(self, duration):
        """A write to an idle-only register while busy: PSLVERR, no change
        and no ERROR bit."""
        env = self.env
        rng = self.extra
        element = rng.randrange(16)
        name, addr = rng.choice([
            ("BUDGET", REG["BUDGET"]),
            ("ENABLE", REG["ENABLE"] + 4 * rng.randrange((self.nc + 31) // 32)),
            ("UC_OPS", REG["UC_OPS"] + 8 * element),
            ("UC_CTRL", REG["UC_CTRL"] + 8 * element),
            ("FLOG_CTRL", diag_env.FLOG["CTRL"])])
        wait = rng.randint(4, max(5, duration // 3))
        await ClockCycles(env.dut.clk, wait)
        before = await env.read(addr)
        if not (await env.status()) & ST_BUSY:
            return wait
        data = rng.getrandbits(32)
        _, refused = await diag_env.raw_access(env, addr, write=True, data=data)
        after = await env.read(addr)
        self.note("  %s write %#x at %#x while busy after %d cycles" % (name, data, addr, wait))
        if not refused or after != before:
            self.fail(["%s write while busy: PSLVERR %d, %#x before and %#x after" % (
                name, refused, before, after)])
        return wait


# =============================================================================
# TEST and REPAIR
# =============================================================================
async def march_step(bench, opcode):
    env = bench.env
    rng = bench.rng
    name = "TEST" if opcode == OPC["TEST"] else "REPAIR"
    # the outcome search of a REPAIR on 16K words is too slow for the soak
    collars = bench.pick_collars(8, full_ok=name == "TEST")
    if name == "REPAIR":
        await bench.settle_file(collars, clear=0.3)
    key, program = bench.pick_program(collars)
    budget = await bench.pick_budget(collars)
    abort_stop = int(rng.random() < 0.2)
    await env.write(REG["CTRL"], abort_stop)

    # faults and model outcome
    faults, models = {}, {}
    for cid in collars:
        desc = env.descs[cid]
        items = scoreboard.random_faults(rng, desc, extras=rng.randint(0, 3))
        while True:
            if name == "TEST":
                items = scoreboard.settle_faults(desc, program, items, [bench.loaded[cid]])
                model = None
                break
            model = scoreboard.RepairOutcomes(desc, program, items, bench.rrf[cid])
            unsettled = [leaf for leaf in model.leaves
                         if scoreboard.fails_signature(desc, program, items, leaf.repairs) is None]
            if not unsettled:
                break
            movable = [item for item in items if item.kind not in ("SA0", "SA1")]
            if not movable:
                break
            items.remove(movable[-1])
        faults[cid] = items
        models[cid] = model
    await bench.load_faults(faults)
    if bench.over_tap(TAP_MICROCODE):
        port = bench.port(0.5)
        await port.load_program(program)
        bench.note("  microcode with %d of its writes over the TAP" % len(port.routed))
    else:
        await env.load_program(program)
    bench.note("%s collars %s budget %d ABORT_STOP %d program %s %s faults %s" % (
        name, collars, budget, abort_stop, key, scoreboard.notation(program),
        bench.faults_text(faults)))

    plans = {cid: expand(program, env.descs[cid]) for cid in collars}
    run = [cid for cid in collars if env.descs[cid].weight <= budget]
    duration = max([len(plans[cid]) for cid in run] or [0])
    tap = bench.use_tap()
    if tap:
        bench.note("  ENABLE and the command over the TAP")
    await bench.enable(collars, tap=tap)
    env.clear_ops()
    env.monitor_on = True
    fuse_mark = bench.fuse.mark()
    load_mark = len(env.loads)
    await bench.command(opcode, tap=tap)
    traffic = bench.traffic(collars)
    waited = await bench.disturb(duration, allow_real=duration > 300)
    action = rng.choices(["none", "abort", "reset"], [7, 2, 1])[0]
    if action != "none":
        delay = rng.randint(1, max(2, int(duration * (2.5 if name == "REPAIR" else 1.1))))
        await ClockCycles(env.dut.clk, max(1, delay - waited))
        if action == "reset":
            await bench.end_traffic(traffic, "%s before the reset" % name)
            env.monitor_on = False
            bench.note("  reset %d cycles after the command" % delay)
            hmb_env.cover_event("reset_march")
            await reset_and_check(bench, "reset during %s" % name)
            return
        for state in await env.all_status():
            if state == TESTING:
                hmb_env.cover_status(state, name)
        busy = bool((await env.status()) & ST_BUSY)
        abort_tap = bench.use_tap(bench.extra)
        await bench.command(OPC["ABORT"], busy=busy, tap=abort_tap)
        bench.note("  ABORT %d cycles after the command (%s)%s" % (
            delay, "busy" if busy else "idle", " over the TAP" if abort_tap else ""))
        if busy:
            hmb_env.cover_event("abort_march")
        aborted = busy
    else:
        aborted = False
    await env.wait_idle(poll=8)
    await bench.end_traffic(traffic, name)
    env.monitor_on = False
    if len(run) < len(collars):
        hmb_env.cover_event("weight_skip")

    errors = []
    label = "%s" % name
    states = await env.all_status()
    for cid in range(env.nc):
        if cid not in collars and states[cid] != NOT_TESTED:
            errors.append("%s: collar %d not enabled, status %s" % (
                label, cid, STATUS_NAME[states[cid]] if states[cid] < 7 else states[cid]))
        if cid not in collars and env.ops[cid]:
            errors.append("%s: collar %d not enabled, %d OPs" % (label, cid, len(env.ops[cid])))
    if len(run) < len(collars):
        bench.error_bits |= ERR_WEIGHT

    firsts, marches, rounds = {}, [], {}
    for cid in collars:
        desc = env.descs[cid]
        got = states[cid]
        hmb_env.cover_status(got, name)
        ops = env.ops[cid]
        plan = plans[cid]
        if ops:
            firsts[cid] = ops[0].cycle
        if desc.weight > budget:
            if got not in (SKIPPED, NOT_TESTED) or (got == NOT_TESTED and not aborted) or ops:
                errors.append("%s: collar %d weight %d above BUDGET %d, status %s, %d OPs" % (
                    label, cid, desc.weight, budget, STATUS_NAME[got] if got < 7 else got,
                    len(ops)))
            continue
        chunks = scoreboard.split_marches(ops, len(plan))
        for chunk in chunks:
            marches.append((cid, chunk[0].cycle, chunk[-1].cycle))
        if traffic is not None:
            errors += ["%s: %s" % (label, line) for line in traffic.inside_marches(cid, chunks)]
        if name == "TEST":
            fails = scoreboard.filled_memory(desc, faults[cid], "zero").run(
                program, bench.loaded[cid], ops=plan)
            want = FAIL if fails else PASS
            if got != want and not (aborted and got == NOT_TESTED):
                errors.append("%s: collar %d status %s, model %s (%d fails: %s)" % (
                    label, cid, STATUS_NAME[got] if got < 7 else got, STATUS_NAME[want],
                    len(fails), scoreboard.fails_text(fails)))
            partial = aborted or (abort_stop and want == FAIL)
            if got == want and want == PASS and len(ops) != len(plan):
                errors.append("%s: collar %d PASS after %d of %d OPs" % (
                    label, cid, len(ops), len(plan)))
            errors += scoreboard.march_errors(env, cid, chunks[:1], [bench.loaded[cid]], plan,
                                              partial, label)
            if len(chunks) > 1:
                errors.append("%s: collar %d ran more than one march" % (label, cid))
            continue

        # REPAIR
        word = await bench.file_word(cid)
        model = models[cid]
        status_name = STATUS_NAME[got] if got < 7 else str(got)
        if aborted and got == NOT_TESTED:
            allowed = scoreboard.aborted_words(bench.rrf[cid], len(chunks) > 1)
            if word not in allowed:
                errors.append("%s: collar %d NOT_TESTED after ABORT with word %s, model %s" % (
                    label, cid, scoreboard.word_text(word),
                    " or ".join(scoreboard.word_text(item) for item in allowed)))
            else:
                bench.rrf[cid] = word
            # the dropped spares' indexes come from the chain loads
            errors += scoreboard.aborted_repair_errors(env, cid, model, chunks, plan,
                                                       env.loads_since(load_mark), label)
            bench.invariants.retests_after_abort += max(0, len(chunks) - 1)
            continue
        leaves = model.matching(status_name, word)
        if got == REPAIRED:
            bench.invariants.repaired += 1
            errors += scoreboard.uncovered_errors(desc, faults[cid], program, plan,
                                                  word.repair(desc), label, cid, "file word")
            held = image_repair(desc, env.collar_images()[cid])
            errors += scoreboard.uncovered_errors(desc, faults[cid], program, plan, held,
                                                  label, cid, "collar image")
            added = [slot for slot in range(8) if word.spares[slot].valid and
                     not bench.rrf[cid].spares[slot].valid]
            hmb_env.cover_repair(len([s for s in added if s < 4]),
                                 len([s for s in added if s >= 4]))
        if not leaves:
            if model.complete or status_name not in model.statuses():
                errors.append("%s: collar %d %s with %s flags %#x, model allows %s" % (
                    label, cid, status_name, scoreboard.word_text(word), word.flags,
                    "; ".join(sorted({"%s %s" % (leaf.status, scoreboard.word_text(leaf.word))
                                      for leaf in model.leaves})[:6])))
            bench.rrf[cid] = word
            continue
        partial = aborted or (abort_stop and got == IRREPARABLE)
        found = None
        for leaf in leaves:
            repairs = model.repairs_for(leaf, word)
            if not scoreboard.march_errors(env, cid, chunks, repairs, plan, partial, label):
                found = leaf
                break
        if found is None:
            errors += scoreboard.march_errors(env, cid, chunks,
                                              model.repairs_for(leaves[0], word), plan,
                                              partial, label)
        elif not aborted and not partial and len(chunks) != len(found.repairs):
            errors.append("%s: collar %d ran %d marches, model %d" % (
                label, cid, len(chunks), len(found.repairs)))
        if found is not None:
            rounds[cid] = model.repairs_for(found, word)
        bench.rrf[cid] = word

    # counters, order and budget
    counts = [sum(1 for cid in collars if states[cid] == code)
              for code in (PASS, FAIL, REPAIRED, IRREPARABLE)]
    reader = bench.port(0, read_budget=2) if bench.over_tap(TAP_COUNTERS) else env
    got_counts = [await reader.read(REG[reg]) for reg in ("CNT_PASS", "CNT_FAIL", "CNT_REPAIR",
                                                          "CNT_IRREP")]
    if counts != got_counts:
        errors.append("%s: counters %s, statuses give %s" % (label, got_counts, counts))
    errors += ["%s: %s" % (label, line) for line in scoreboard.order_errors(
        env.descs, {cid: firsts[cid] for cid in firsts})]
    errors += ["%s: %s" % (label, line) for line in scoreboard.schedule_errors(
        env.descs, marches, budget, env.build["slots"])]
    if name == "TEST":
        for cid in collars:
            word = await bench.file_word(cid)
            if word != bench.rrf[cid]:
                errors.append("%s: TEST changed the file word of collar %d" % (label, cid))
    bench.fail(errors)

    # every reload of the rounds, then the reload after a repair round
    if name == "REPAIR" and not aborted and len(rounds) == len(run):
        untouched = {cid: expected_repair(env.descs[cid], bench.rrf[cid])
                     for cid in range(env.nc) if cid not in run}
        errors += scoreboard.reload_errors(env.descs, env.loads_since(load_mark), rounds,
                                           untouched, label)
        bench.fail(errors)
    if bench.fuse.done_falls_since(fuse_mark):
        for cid in range(env.nc):
            bench.loaded[cid] = expected_repair(env.descs[cid], bench.rrf[cid])
    elif name == "REPAIR" and any(states[cid] == REPAIRED for cid in collars):
        bench.fail(["%s: a memory is REPAIRED but no chain load followed" % label])
    await bench.file_checks(collars, label)
    await bench.remap_checks([cid for cid in collars if states[cid] in (REPAIRED, NOT_TESTED)] +
                             bench.sample(1), "%s remap" % label)
    await bench.end_checks(label)


# =============================================================================
# DIAG
# =============================================================================
async def diag_step(bench):
    env = bench.env
    rng = bench.rng
    if bench.profile.diag_all and bench.profile.rng.random() < 0.4:
        collars = [cid for cid in range(env.nc)
                   if cid != FULL_DEPTH or bench.profile.diag_full_depth]
    else:
        collars = bench.pick_collars(4)
    for cid in collars:
        if bench.loaded[cid].rows or bench.loaded[cid].cols:
            await bench.write_word(cid, RepairWord())
    await bench.settle_file(collars)
    stop_n = rng.choice([0, 1, 2, rng.randint(3, 15), rng.randint(16, 96),
                         rng.randint(97, 255)])
    noisy = 0.3 if stop_n > 15 else None
    if len(collars) > 4 or FULL_DEPTH in collars:
        # fails from the faults alone keep the stops of long runs few
        noisy = 0.0
    key, program = bench.pick_program(collars, noisy=noisy)
    budget = await bench.pick_budget(collars)
    faults = {}
    for cid in collars:
        desc = env.descs[cid]
        faults[cid] = scoreboard.settle_faults(
            desc, program, scoreboard.random_faults(rng, desc, extras=rng.randint(0, 2)),
            [Repair()])
    runs, skipped = diag_memories(env.descs, collars, program, faults, budget)
    await bench.load_faults(faults)
    abort_at_stop = rng.random() < 0.15
    abort_running = not abort_at_stop and rng.random() < 0.15
    reset_at = "none"
    if not abort_at_stop and not abort_running:
        reset_at = bench.extra.choices(["none", "stop", "running"], [8, 1, 1])[0]
    bench.note("DIAG collars %s budget %d STOP_N %d program %s %s faults %s%s" % (
        collars, budget, stop_n, key, scoreboard.notation(program), bench.faults_text(faults),
        " abort at a stop" if abort_at_stop else (" abort while running" if abort_running
                                                  else "")))
    if skipped:
        bench.error_bits |= ERR_WEIGHT
    await env.write(REG["CTRL"], 0)

    was_reset = False
    traffic = None

    async def on_stop(env, outcome, stop):
        nonlocal was_reset
        if abort_at_stop:
            diag_env.cover_diag_event("abort_while_stopped")
            return "abort"
        if reset_at == "stop" and bench.extra.random() < 0.5:
            await bench.end_traffic(traffic, "DIAG before the reset")
            env.monitor_on = False
            bench.note("  reset at stop %d" % (len(outcome.stops) - 1))
            await reset_and_check(bench, "reset during DIAG")
            was_reset = True
            return "leave"
        if rng.random() < 0.2:
            await bench.command(rng.choice(REFUSED_OPCODES[2:] + [1, 2, 3, 4]), busy=True)
            bench.error_bits |= ERR_CMD
        return "resume"

    async def after_start(env, outcome):
        nonlocal was_reset, traffic
        traffic = bench.traffic(collars)
        total = sum(len(run.plan) for run in runs) or 1
        if reset_at == "running":
            delay = bench.extra.randint(1, total)
            await ClockCycles(env.dut.clk, delay)
            await bench.end_traffic(traffic, "DIAG before the reset")
            env.monitor_on = False
            bench.note("  reset %d cycles after the command" % delay)
            await reset_and_check(bench, "reset during DIAG")
            was_reset = True
            return
        if not abort_running:
            return
        await ClockCycles(env.dut.clk, rng.randint(1, total))
        status = await env.status()
        if not status & ST_BUSY:
            return
        collar = diag_env.running_collar(env, collars)
        issued = len(env.ops[collar]) if collar is not None else 0
        await bench.command(OPC["ABORT"], busy=True)
        outcome.aborted = True
        if not status & ST_STOPPED:
            diag_env.cover_diag_event("abort_while_running")
            return

        # The wait can outlast a stop, and the ABORT then ends a stopped memory.
        if collar is None:
            outcome.errors.append("stop %d: STOPPED before any OP" % len(outcome.stops))
            return
        stop = diag_env.Stop(collar, issued, None)
        stop.action = "abort"
        outcome.stops.append(stop)
        bench.note("  ABORT at stop %d of collar %d" % (len(outcome.stops) - 1, collar))
        diag_env.cover_diag_event("abort_while_stopped")

    async def before_end():
        if traffic is not None:
            await traffic.stop()

    if bench.over_tap(TAP_DIAG):
        port = bench.port(0.3, read_budget=2, cmd_share=0.6)
    else:
        port = Routed(env, None, bench.extra)
    outcome = await run_diag_routed(port, collars, program, stop_n, on_stop=on_stop,
                                    after_start=after_start, before_end=before_end)
    if port.routed:
        bench.note("  over the TAP: %s" % ", ".join(port.routed[:12]))
    if was_reset:
        values = [await env.read(diag_env.FLOG[reg]) for reg in ("CTRL", "STATUS", "PTR")]
        bench.fail(["reset during DIAG: FLOG_CTRL, FLOG_STATUS and FLOG_PTR %s after it" % [
            "%#x" % value for value in values]] if any(values) else [])
        return
    await bench.end_traffic(traffic, "DIAG", ops=outcome.ops)
    if outcome.aborted:
        errors = await diag_abort_errors(env, runs, skipped, stop_n, outcome)
    else:
        errors = await diag_env.check_diag(env, runs, skipped, stop_n, outcome)
        bench.invariants.fails += sum(len(stop.image.entries) for stop in outcome.stops) + \
            len(outcome.final.entries)
    bench.fail(["DIAG: %s" % line for line in errors])
    await bench.file_checks(collars, "DIAG")
    await bench.end_checks("DIAG")


async def diag_abort_errors(env, runs, skipped, stop_n, outcome):
    """After ABORT in DIAG: the running memory has issued a prefix of its plan
    and is NOT_TESTED, the log holds every fail of the reads issued since
    the last clear, and later memories did not run."""
    errors = list(outcome.errors)
    order = [run.collar for run in runs]
    ran = [run for run in runs if outcome.ops[run.collar]]
    last = ran[-1] if ran else None
    stops = [(stop.collar, stop.resume) for stop in outcome.stops]
    if last is not None:
        issued = len(outcome.ops[last.collar])
        cut = [(collar, resume) for collar, resume in stops]
        if not outcome.stops or outcome.stops[-1].action != "abort":
            cut.append((last.collar, issued))
        if outcome.stops and outcome.stops[-1].action == "abort":
            # ABORT ends the memory, so no later stop is due
            errors += [line for line in check_stops(runs[:order.index(last.collar) + 1],
                                                    stop_n, stops)
                       if "no stop for fail" not in line]
        images = predict_logs(runs[:order.index(last.collar) + 1], cut)
        errors += compare_log("log after ABORT", images[len(cut) - 1], outcome.final.entries,
                              outcome.final.dropped)
    states = await env.all_status()
    for run in runs:
        ops = outcome.ops[run.collar]
        resumes = {stop.resume for stop in outcome.stops if stop.collar == run.collar}
        if len(ops) > len(run.plan):
            errors.append("collar %d: %d OPs, plan %d" % (run.collar, len(ops), len(run.plan)))
        errors += diag_env.check_port(env, _Prefix(run, len(ops)), resumes, ops)
        want = FAIL if run.fails else PASS
        if run is last or run.collar > (last.collar if last else -1):
            allowed = (NOT_TESTED, want) if run is last and len(ops) == len(run.plan) \
                else (NOT_TESTED,)
        else:
            allowed = (want,)
        if states[run.collar] not in allowed:
            errors.append("collar %d status %s after ABORT, expected %s" % (
                run.collar, states[run.collar], "/".join(STATUS_NAME[s] for s in allowed)))
    for cid in skipped:
        if states[cid] not in (SKIPPED, NOT_TESTED):
            errors.append("collar %d over the budget, status %d" % (cid, states[cid]))
    return errors


class _Prefix:
    """A diagnosis memory run cut to the OPs issued before ABORT."""

    def __init__(self, run, count):
        self.collar = run.collar
        self.desc = run.desc
        self.plan = run.plan[:count]


# =============================================================================
# LOAD, fuses and resets
# =============================================================================
async def load_step(bench):
    env = bench.env
    rng = bench.rng
    collars = bench.sample(rng.randint(1, 3))
    tap_rrf = bench.over_tap(TAP_RRF)
    for number, cid in enumerate(collars):
        await bench.write_word(cid, bench.random_word(env.descs[cid]), tap=tap_rrf and not number)
    if tap_rrf:
        bench.note("RRF write of collar %d over the TAP" % collars[0])
    await bench.file_checks(collars, "RRF writes")
    tap = bench.use_tap()
    abort_at = rng.randint(1, 200) if rng.random() < 0.3 else None
    bench.note("LOAD after writing collars %s%s%s" % (
        ", ".join("%d %s" % (cid, scoreboard.word_text(bench.rrf[cid])) for cid in collars),
        " over the TAP" if tap else "", " ABORT after %d" % abort_at if abort_at else ""))
    await bench.load("LOAD", tap=tap, abort_at=abort_at)
    await bench.remap_checks(collars + bench.sample(1), "LOAD remap")


async def fuse_prog_step(bench):
    env = bench.env
    rng = bench.rng
    fuse = bench.fuse
    before = {cid: word.copy() for cid, word in bench.rrf.items()}
    nxt, _ = await fuse.status()
    if nxt != bench.next:
        bench.fail(["FUSE_STATUS.NEXT %d, model %d" % (nxt, bench.next)])
    full = fuse_model.program(before, bench.array, nxt, env.descs, stuck=bench.stuck,
                              records=fuse.records)
    if full.written and bench.fuse_rng.random() < STUCK_FUSE:
        index, intended = bench.fuse_rng.choice(full.written)
        ones = [bit for bit in range(32) if intended >> bit & 1]
        mask = sum(1 << bit for bit in bench.fuse_rng.sample(ones, bench.fuse_rng.randint(1, 2)))
        await fuse.preload({index: mask}, stuck=True)
        bench.stuck[index] = mask
        bench.note("stuck-at-0 fuse bits %#x in record %d" % (mask, index))
        full = fuse_model.program(before, bench.array, nxt, env.descs, stuck=bench.stuck,
                                  records=fuse.records)
    abort = rng.random() < 0.3 and len(full.written) > 0
    bench.note("FUSE_PROG with %d records to write at %d%s" % (
        len(full.written), nxt, " and ABORT" if abort else ""))
    tap = bench.use_tap(bench.extra)
    if tap:
        bench.note("  FUSE_PROG over the TAP")
    mark = fuse.mark()
    traffic = await bench.watched_traffic(range(env.nc))
    await bench.command(OPC["FUSE_PROG"], tap=tap)
    if abort:
        await ClockCycles(env.dut.clk, rng.randint(1, 40 * 16 * max(1, len(full.written))))
        busy = bool((await env.status()) & ST_BUSY)
        await bench.command(OPC["ABORT"], busy=busy, tap=bench.use_tap(bench.extra))
        if busy:
            fuse_env.cover_event("abort_prog")
    await env.wait_idle(poll=8)
    await bench.unwatch_traffic(traffic, "FUSE_PROG")
    pulses = fuse.pulses_since(mark)
    records = sorted({pulse.index for pulse in pulses})
    result = fuse_model.program(before, bench.array, nxt, env.descs, stuck=bench.stuck,
                                records=fuse.records, abort_after=len(records))
    errors = fuse_env.program_errors(result, pulses, fuse.senses_since(mark))
    got_array = await fuse.array()
    want_array = {k: v for k, v in result.array.items() if v}
    if got_array != want_array:
        errors.append("array differs from the model at %s" % sorted(
            k for k in set(got_array) | set(want_array) if got_array.get(k) != want_array.get(k)))
    if fuse.done_falls_since(mark):
        errors.append("FUSE_PROG loaded the chains")
    bench.fail(["FUSE_PROG: %s" % line for line in errors])
    bench.array = dict(result.array)
    bench.next = result.next
    bench.rrf = {cid: word.copy() for cid, word in result.words.items()}
    if result.error:
        bench.error_bits |= ERR_FUSE
    await bench.file_checks(bench.sample(4) + [cid for cid in range(env.nc)
                                               if before[cid] != bench.rrf[cid]][:6],
                            "FUSE_PROG")
    got_next, _ = await fuse.status()
    bench.fail([] if got_next == bench.next else
               ["FUSE_PROG: NEXT %d, model %d" % (got_next, bench.next)])
    if result.written:
        fuse_env.cover_event("prog_append")
    await bench.end_checks("FUSE_PROG")
    if rng.random() < 0.6:
        bench.note("power-on after FUSE_PROG")
        await reset_and_check(bench, "power-on after FUSE_PROG")


async def fuse_sense_step(bench):
    env = bench.env
    fuse = bench.fuse
    model = fuse_model.sense(bench.array, env.descs, words=bench.rrf, records=fuse.records)
    abort = bench.rng.random() < 0.3
    bench.note("FUSE_SENSE on %d records%s" % (model.next, " and ABORT" if abort else ""))
    tap = bench.use_tap(bench.extra)
    if tap:
        bench.note("  FUSE_SENSE over the TAP")
    mark = fuse.mark()
    stable = [cid for cid in range(env.nc)
              if expected_repair(env.descs[cid], model.words[cid]) == bench.loaded[cid]]
    traffic = await bench.watched_traffic(stable)
    await bench.command(OPC["FUSE_SENSE"], tap=tap)
    if abort:
        await ClockCycles(env.dut.clk, bench.rng.randint(1, 3 * max(1, model.next)))
        busy = bool((await env.status()) & ST_BUSY)
        await bench.command(OPC["ABORT"], busy=busy)
        if busy:
            fuse_env.cover_event("abort_sense")
    await env.wait_idle(poll=8)
    await bench.unwatch_traffic(traffic, "FUSE_SENSE")
    if not fuse.done_falls_since(mark):
        bench.fail(["FUSE_SENSE did not reload the chains"])
    bench.rrf = {cid: word.copy() for cid, word in model.words.items()}
    for cid in range(env.nc):
        bench.loaded[cid] = expected_repair(env.descs[cid], bench.rrf[cid])
    if model.bad:
        bench.error_bits |= ERR_FUSE
    nxt, bad = await fuse.status()
    fuse_env.cover_bad(bad)
    bench.fail([] if (nxt, bad) == (model.next, model.bad) else
               ["FUSE_SENSE: FUSE_STATUS NEXT %d BAD %d, model %d %d" % (
                   nxt, bad, model.next, model.bad)])
    await bench.file_checks(range(env.nc), "FUSE_SENSE")
    await bench.remap_checks(bench.sample(3), "FUSE_SENSE remap")
    await bench.end_checks("FUSE_SENSE")


async def reset_and_check(bench, label, cycles=None, intended=None):
    """clk reset with an APB access in the first cycle after it, then the
    power-on sense, merge and load from the fused image. intended holds the
    records of a FUSE_PROG that the reset may cut."""
    env = bench.env
    fuse = bench.fuse
    cycles = cycles or bench.rng.randint(3, 8)
    first = bench.rng.choice([REG["STATUS"], REG["ID"], REG["CONFIG"], REG["ERROR"]])
    await env.reset(cycles, first_addr=first)
    await env.power_on(limit=60000)
    bench.budget = 0xFFF

    # a program pulse cut by the reset leaves a record with missing ones
    got_array = await fuse.array()
    errors = []
    intended = intended or {}
    changed = [index for index in sorted(set(got_array) | set(bench.array))
               if got_array.get(index, 0) != bench.array.get(index, 0)]
    fused = dict(bench.array)
    for number, index in enumerate(changed):
        old, new = bench.array.get(index, 0), got_array.get(index, 0)
        want = intended.get(index)
        if index < bench.next or want is None or old or new & ~want:
            errors.append("%s: fuse record %d changed from %08x to %08x" % (
                label, index, old, new))
            continue
        if number < len(changed) - 1 and new != want:
            errors.append("%s: fuse record %d is %08x, model %08x, before the cut one" % (
                label, index, new, want))
            continue
        if new != want:
            fuse_env.cover_event("reset_prog")
        fused[index] = new
    # The fused image comes from the model's records. A record that the reset
    # cut is taken as read back, once the checks above have accepted it.
    bench.array = got_array
    model = fuse_model.sense(fused, env.descs, records=fuse.records)
    bench.next = model.next
    bench.rrf = {cid: word.copy() for cid, word in model.words.items()}
    for cid in range(env.nc):
        bench.loaded[cid] = expected_repair(env.descs[cid], bench.rrf[cid])
    nxt, bad = await fuse.status()
    fuse_env.cover_bad(bad)
    if (nxt, bad) != (model.next, model.bad):
        errors.append("%s: FUSE_STATUS NEXT %d BAD %d, model %d %d" % (
            label, nxt, bad, model.next, model.bad))
    states = await env.all_status()
    if any(states):
        errors.append("%s: memory status %s after reset" % (label, states))
    for reg in ("CNT_PASS", "CNT_FAIL", "CNT_REPAIR", "CNT_IRREP", "CNT_TAGERR", "CTRL"):
        value = await env.read(REG[reg])
        if value:
            errors.append("%s: %s %#x after reset" % (label, reg, value))
    if await env.read(REG["BUDGET"]) != 0xFFF:
        errors.append("%s: BUDGET not reset" % label)
    bench.fail(errors)
    bench.error_bits = ERR_FUSE if model.bad else 0
    await bench.file_checks(range(env.nc), label)
    await bench.remap_checks(bench.sample(4, exclude=(FULL_DEPTH,)), "%s remap" % label)
    await bench.end_checks(label, expect_done=False)


async def reset_step(bench):
    """A reset at a random cycle of a LOAD, FUSE_PROG or FUSE_SENSE, or while idle."""
    env = bench.env
    rng = bench.rng
    kind = rng.choice(["LOAD", "FUSE_PROG", "FUSE_SENSE", "idle"])
    delay = rng.randint(1, 300 if kind != "FUSE_PROG" else 2500)
    bench.note("reset %d cycles into %s" % (delay, kind))
    intended = None
    if kind == "FUSE_PROG":
        nxt, _ = await bench.fuse.status()
        intended = dict(fuse_model.program(bench.rrf, bench.array, nxt, env.descs,
                                           stuck=bench.stuck,
                                           records=bench.fuse.records).written)
    if kind != "idle":
        await bench.command(OPC[kind])
    pending = None
    if kind == "idle" and bench.over_tap(PENDING_RESET):
        pending = await pending_tap_write(bench)
    else:
        await ClockCycles(env.dut.clk, delay)
    if kind == "LOAD" and (await env.status()) & ST_BUSY:
        hmb_env.cover_event("reset_load")
    await reset_and_check(bench, "reset during %s" % kind, intended=intended)
    if pending is not None:
        await pending_tap_checks(bench, *pending)


async def idle_commands_step(bench):
    env = bench.env
    opcodes = bench.rng.sample(REFUSED_OPCODES + [OPC["ABORT"]], 4)
    bench.note("idle commands %s" % opcodes)
    for opcode in opcodes:
        tap = bench.use_tap()
        if tap:
            bench.note("  CMD %d over the TAP" % opcode)
        await bench.command(opcode, tap=tap)
        if opcode != OPC["ABORT"]:
            bench.error_bits |= ERR_CMD
    await ClockCycles(env.dut.clk, 4)
    status = await env.status()
    bench.fail([] if not status & ST_BUSY else ["idle commands left BUSY set"])
    await bench.end_checks("idle commands", expect_done=False)


async def command_sweep(bench):
    """Every opcode but ABORT while a March C runs on the 1K-word memory,
    each refused with ERROR.CMD and leaving the march untouched, then every
    refused opcode and ABORT while idle."""
    env = bench.env
    cid = 6
    desc = env.descs[cid]
    program = hmb_env.program_of("march_c")
    opcodes = [op for op in range(16) if op != OPC["ABORT"]]
    bench.rng.shuffle(opcodes)
    bench.note("TEST of collar %d with opcodes %s while busy" % (cid, opcodes))
    await env.clear_faults()
    await env.write(REG["CTRL"], 0)
    await env.load_program(program)
    await env.enable([cid])
    env.clear_ops()
    env.monitor_on = True
    await bench.command(OPC["TEST"])
    hmb_env.cover_march(cid, "march_c", "plain")
    await ClockCycles(env.dut.clk, bench.rng.randint(1, 200))
    hmb_env.cover_status(await env.mem_status(cid), "TEST")
    for opcode in opcodes:
        await bench.command(opcode, busy=True)
    hmb_env.cover_event("cmd_while_busy")
    await env.wait_idle(poll=8)
    env.monitor_on = False
    errors = compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw,
                         bench.loaded[cid])
    state = await env.mem_status(cid)
    hmb_env.cover_status(state, "TEST")
    if state != PASS:
        errors.append("collar %d status %d after the sweep" % (cid, state))
    bench.error_bits |= ERR_CMD
    bench.fail(["command sweep: %s" % line for line in errors])
    await bench.end_checks("command sweep")
    for opcode in REFUSED_OPCODES + [OPC["ABORT"]]:
        await bench.command(opcode)
    bench.error_bits |= ERR_CMD
    await bench.end_checks("idle sweep", expect_done=False)

    # a memory over the budget and ABORT in the march of the other
    heavy = 3
    await env.write(REG["BUDGET"], desc.weight)
    await env.enable([cid, heavy])
    for name in ("TEST", "REPAIR"):
        env.clear_ops()
        env.monitor_on = True
        await bench.command(OPC[name])
        await ClockCycles(env.dut.clk, bench.rng.randint(60, 400))
        await bench.command(OPC["ABORT"], busy=True)
        await env.wait_idle(poll=8)
        env.monitor_on = False
        errors = prefix_errors(cid, desc, expand(program, desc), env.ops[cid], env.dw,
                               bench.loaded[cid], name)
        states = await env.all_status()
        hmb_env.cover_status(states[cid], name)
        hmb_env.cover_status(states[heavy], name)
        if (states[cid], states[heavy]) != (NOT_TESTED, SKIPPED) or env.ops[heavy]:
            errors.append("%s: statuses %s and %s after ABORT, %d OPs on collar %d" % (
                name, states[cid], states[heavy], len(env.ops[heavy]), heavy))
        bench.error_bits |= ERR_WEIGHT
        bench.fail(["budget and ABORT sweep: %s" % line for line in errors])
        await bench.file_checks([cid, heavy], "budget and ABORT sweep")
        await bench.end_checks("budget and ABORT sweep")
    hmb_env.cover_event("abort_march")
    hmb_env.cover_event("weight_skip")
    await env.write(REG["BUDGET"], 0xFFF)


# =============================================================================
# APB and TAP at once
# =============================================================================
# Registers that both ports write in an exchange, with their stored bits
EXCHANGE_REGISTERS = [
    ("BUDGET", REG["BUDGET"], 0xFFF),
    ("CTRL", REG["CTRL"], 0x3),
    ("RRF_ADDR", REG["RRF_ADDR"], 0xFF),
    ("RRF_DATA1", REG["RRF_DATA"] + 4, 0xFFFFFFFF),
    ("UC_OPS5", REG["UC_OPS"] + 8 * 5, 0xFFFFFFFF),
    ("FLOG_PTR", diag_env.FLOG["PTR"], 0x7F),
]

# clk cycles after the TAP scan enters Exit1-DR. Update-DR acts 1.5 tck
# periods (15 cycles) after it, so an APB write that completes by then is
# served first. The request crosses in two synchronizer flops and is served
# within a few cycles, so an APB write that starts 40 cycles after Exit1-DR
# is served last. In between either order is allowed.
APB_FIRST_BY = 8
TAP_FIRST_FROM = 40


async def exchange_step(bench):
    """APB and TAP writes to one register or to CMD close together, or a
    trst_n pulse after a TAP write."""
    rng = bench.tap_rng
    kind = rng.choices(["register", "command", "trst"], [5, 2, 2])[0]
    if kind == "register":
        await register_exchange(bench)
    elif kind == "command":
        await command_exchange(bench)
    else:
        await trst_exchange(bench)


async def register_exchange(bench):
    env = bench.env
    tap = bench.tap
    rng = bench.tap_rng
    name, addr, bits = rng.choice(EXCHANGE_REGISTERS)
    tap_value = rng.getrandbits(32) & bits
    apb_value = rng.getrandbits(32) & bits
    offset = rng.randint(0, 50)
    task = await random_env.tap_write_at(tap, env, addr, tap_value, offset)
    _, error, _, _ = await hmb_env.pin_transfer(env, addr, True, apb_value)
    await task
    capture = await random_env.tap_result(tap)
    final = await env.read(addr)
    if offset <= APB_FIRST_BY:
        allowed = {tap_value}
    elif offset >= TAP_FIRST_FROM:
        allowed = {apb_value}
    else:
        allowed = {tap_value, apb_value}
    bench.note("%s written over the TAP (%#x) and APB (%#x) %d cycles after Exit1-DR: %#x" % (
        name, tap_value, apb_value, offset, final))
    errors = []
    if error or capture.error or capture.data:
        errors.append("%s exchange: PSLVERR %d, TAP %r" % (name, error, capture))
    if final not in allowed:
        errors.append("%s exchange at offset %d: %#x, expected %s" % (
            name, offset, final, " or ".join("%#x" % value for value in sorted(allowed))))
    bench.fail(errors)
    if name == "BUDGET":
        bench.budget = final
    elif name == "CTRL":
        await env.write(REG["CTRL"], 0)


async def command_exchange(bench):
    """LOAD written on both ports close together: exactly one runs and the
    other is refused with ERROR.CMD (4.1 and 5.1)."""
    env = bench.env
    rng = bench.tap_rng
    offset = rng.randint(0, 40)
    mark = bench.fuse.mark()
    bench.note("LOAD over the TAP and APB %d cycles after Exit1-DR" % offset)
    task = await random_env.tap_write_at(bench.tap, env, REG["CMD"], OPC["LOAD"], offset)
    hmb_env.cover_command(OPC["LOAD"], False)
    _, error, _, _ = await hmb_env.pin_transfer(env, REG["CMD"], True, OPC["LOAD"])
    await task
    capture = await random_env.tap_result(bench.tap)
    await env.wait_idle(poll=8)
    falls = len(bench.fuse.done_falls_since(mark))
    errors = []
    if error or capture.error:
        errors.append("LOAD exchange: PSLVERR %d, TAP %r" % (error, capture))
    if falls != 1:
        errors.append("LOAD exchange: %d chain loads, expected one" % falls)
    bench.fail(errors)
    bench.error_bits |= ERR_CMD
    for cid in range(bench.nc):
        bench.loaded[cid] = expected_repair(bench.descs[cid], bench.rrf[cid])
    await bench.end_checks("LOAD exchange")


async def trst_exchange(bench):
    """trst_n with a TAP write pending: the scan stops in Run-Test/Idle one
    tck edge after Update-DR, so the TAP cannot see the acknowledge fall.
    The result is cleared, and the clk side finishes the write once it has
    taken the request, which it has 20 clk cycles after the scan."""
    env = bench.env
    tap = bench.tap
    rng = bench.tap_rng
    name, addr, bits = rng.choice(EXCHANGE_REGISTERS)
    before = await env.read(addr)
    value = rng.getrandbits(32) & bits
    await tap.ir(tap_env.IR_REG_ACCESS)
    word = tap_env.reg_word(addr, value, write=True, start=True)
    await tap.scan_bits([word >> bit & 1 for bit in range(tap_env.REG_DR_W)])
    wait = rng.randint(0, 40)
    await ClockCycles(env.dut.clk, wait)
    await tap.trst()
    capture = await tap.scan_reg()
    await ClockCycles(env.dut.clk, 20)
    final = await env.read(addr)
    bench.note("trst_n %d cycles after a TAP write of %s (%#x, before %#x): %#x" % (
        wait, name, value, before, final))
    allowed = {value} if wait >= 20 else {before, value}
    errors = []
    if capture.raw != 1 << 32:
        errors.append("trst_n with a TAP write of %s pending: %r, expected READY alone" % (
            name, capture))
    if final not in allowed:
        errors.append("trst_n %d cycles after a TAP write of %s: %#x, expected %s" % (
            wait, name, final, " or ".join("%#x" % item for item in sorted(allowed))))
    check = await tap.read(addr)
    if check != final:
        errors.append("TAP read of %s after trst_n: %#x, APB %#x" % (name, check, final))
    bench.fail(errors)
    if name == "BUDGET":
        bench.budget = final
    elif name == "CTRL":
        await env.write(REG["CTRL"], 0)


async def pending_tap_write(bench):
    """Start a TAP write of BUDGET or CTRL and return when its request has
    risen, so that rst_n falls with the access pending or just served."""
    env = bench.env
    rng = bench.tap_rng
    name = rng.choice(["BUDGET", "CTRL"])
    value = rng.randint(1, 0xFFE) if name == "BUDGET" else rng.randint(1, 3)
    offset = rng.randint(16, 80)
    bench.note("  TAP write of %s (%#x) pending, rst_n %d cycles after Exit1-DR" % (
        name, value, offset))
    task = await random_env.tap_write_at(bench.tap, env, REG[name], value, offset)
    return name, task


async def pending_tap_checks(bench, name, task):
    """The write pending over the reset completes with READY, with ERROR when
    it was still pending, and it is never served after the reset."""
    env = bench.env
    await task
    capture = await random_env.tap_result(bench.tap)
    errors = []
    if not capture.ready or capture.data or capture.upper:
        errors.append("TAP write of %s pending over rst_n: %r" % (name, capture))
    value = await env.read(REG[name])
    if value != (0xFFF if name == "BUDGET" else 0):
        errors.append("TAP write of %s pending over rst_n: %#x after the reset" % (name, value))
    bench.note("  pending TAP write completed with ERROR %d" % capture.error)
    bench.fail(errors)


# =============================================================================
# Sequence
# =============================================================================
def start_array(rng, descs, bad):
    """Fuse image at the first power-on: valid records and bad ones."""
    items = fuse_env.random_records(descs, rng.randint(bad, 10), rng)
    for index in rng.sample(sorted(items), bad):
        word = items[index]
        ones = [bit for bit in range(6, 31) if word >> bit & 1]
        choice = rng.randrange(3)
        if choice == 0 and ones:
            items[index] = word & ~(1 << rng.choice(ones))
        elif choice == 1:
            items[index] = (word & ~0x1F) | ((word + 1) & 0x1F)
        else:
            items[index] = word & ~(1 << 31)
        assert fuse_model.classify(items[index], descs) == "bad"
    return items


async def clear_time_zero_preload(env, fuse):
    """Undo an eFuse preload write taken at time zero; returns the records
    and stuck masks it changed."""
    dut = env.dut
    written = await fuse.array()
    stuck = {}
    for index in range(fuse.records):
        dut.efuse_peek_addr.value = index
        await Timer(10, unit="ps")
        if int(dut.efuse_peek_stuck.value):
            stuck[index] = 0
    dut.efuse_peek_addr.value = 0
    if written or stuck:
        await fuse.reset_with({index: 0 for index in written}, stuck=stuck)
    return sorted(written), sorted(stuck)


async def random_run(dut, seed, steps, soak=False):
    env = Env(dut)
    dut.efuse_preload_stuck.value = 0
    dut.efuse_peek_addr.value = 0
    fuse = FuseEnv(env)
    await env.start(seed=seed)

    # The preload port is not yet driven at the first clock edge, so its
    # random initial value can write one record or stuck mask. Such a write
    # is cleared under a second reset, to start from blank fuses.
    written, stuck = await clear_time_zero_preload(env, fuse)
    await env.power_on(limit=60000)
    tap = await Tap(dut).start()
    bench = Bench(env, fuse, tap, seed, soak=soak)
    bench.note("profile %s" % bench.profile.text())
    hmb_env.cover_event("reset_power_on")
    if written or stuck:
        bench.note("cleared a time-zero preload of records %s, stuck masks %s" % (
            written, stuck))
    try:
        bench.fail(await hmb_env.image_errors(env, bench.rrf, "power-on on blank fuses: "))
        items = start_array(bench.rng, env.descs, seed % 4)
        bench.note("power-on with fuse records %s" % {k: "%08x" % v for k, v in items.items()})
        await fuse.reset_with(items)
        bench.array = dict(items)
        bench.next = len(items)
        await env.power_on(limit=60000)
        await reset_and_check(bench, "first power-on")
        await command_sweep(bench)
        kinds, weights = zip(*STEP_WEIGHTS)
        for number in range(steps):
            kind = bench.rng.choices(kinds, weights)[0]
            if bench.over_tap(TAP_EXCHANGE):
                await exchange_step(bench)
            if kind in ("TEST", "REPAIR"):
                await march_step(bench, OPC[kind])
            elif kind == "DIAG":
                await diag_step(bench)
            elif kind == "LOAD":
                await load_step(bench)
            elif kind == "FUSE_PROG":
                await fuse_prog_step(bench)
            elif kind == "FUSE_SENSE":
                await fuse_sense_step(bench)
            elif kind == "RESET":
                await reset_step(bench)
            else:
                await idle_commands_step(bench)
        assert not tap.violations, "TAP monitor:\n" + "\n".join(tap.violations)
        assert int(dut.efuse_errors.value) == 0, "eFuse model saw a protocol error"
    except CheckFailed:
        raise AssertionError(bench.report()) from None
    finally:
        env.log.info("seed %d: %d steps run", seed, len(bench.story))
        env.log.info("seed %d: %s", seed, bench.invariants.text())
        hmb_env.export_coverage(bench_name(seed))


def bench_name(seed):
    return "seed_%d" % seed


def seeded_test(seed):
    async def body(dut):
        await random_run(dut, seed, CI_STEPS)
    body.__name__ = bench_name(seed)
    body.__qualname__ = body.__name__
    body.__doc__ = "Random command sequence on seed %d." % seed
    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(body)


seed_1 = seeded_test(1)
seed_2 = seeded_test(2)
seed_3 = seeded_test(3)
seed_4 = seeded_test(4)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def soak(dut):
    """Random command sequence on the seed given by HMB_RANDOM_SEED."""
    seed = int(os.environ.get("HMB_RANDOM_SEED", "0"))
    assert seed, "HMB_RANDOM_SEED not set"
    await random_run(dut, seed, SOAK_STEPS, soak=True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rrf_write_beyond_memory(dut):
    """RRF_CMD writes whose spare names the row or IO just beyond its memory
    are refused with ERROR.CMD and leave the word unchanged, and the same
    spares just inside are stored."""
    env = Env(dut)
    await env.start()
    await env.power_on()
    errors = []
    for cid in range(env.nc):
        desc = env.descs[cid]
        slots = list(range(desc.spare_rows)) + [4 + j for j in range(desc.spare_cols)]
        for slot in (slots[0], slots[-1]):
            limit = desc.rows if slot < 4 else desc.width
            before = (await env.rrf_read(cid))[1]
            for addr, refused in ((limit, True), (limit - 1, False)):
                fields = [0] * 8
                fields[slot] = 1 << 15 | addr
                await env.write(REG["ERROR"], 0x1F)
                await env.rrf_write(cid, fields)
                after = (await env.rrf_read(cid))[1]
                error = await env.read(REG["ERROR"])
                want = before if refused else fields
                if after != want or bool(error & ERR_CMD) != refused:
                    errors.append("collar %d spare %d address %d: word %s ERROR %#x, "
                                  "expected %s and ERROR.CMD %d" % (
                                      cid, slot, addr, ["%04x" % f for f in after], error,
                                      ["%04x" % f for f in want], refused))
                before = after
        await env.rrf_write(cid, [0] * 8)
    assert not errors, "\n".join(errors[:20])
    await env.run("LOAD", [])
    assert not env.sram_errors()
    hmb_env.export_coverage("rrf_write_beyond_memory")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def power_on_initial_state(dut):
    """Reset and power-on from the simulator's random initial state, with
    every checker running from its first reset."""
    env = Env(dut)
    await env.start()
    await env.power_on()
    status = await env.status()
    assert status == ST_REPAIR_DONE | hmb_env.ST_RRF_READY, "STATUS %#x after power-on" % status


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tap_first_access(dut):
    """The first REG_ACCESS write after power-on completes and takes effect,
    whatever the simulator's random initial state."""
    env = Env(dut)
    await env.start()
    await env.power_on()
    tap = await Tap(dut).start()
    await ClockCycles(dut.clk, 200)
    await tap.write(REG["ENABLE"], 1)
    assert await env.read(REG["ENABLE"]) == 1, "TAP write of ENABLE not applied"
    assert not tap.violations, "TAP monitor:\n" + "\n".join(tap.violations)


# =============================================================================
# Runner
# =============================================================================
TESTS = [bench_name(seed) for seed in CI_SEEDS] + ["rrf_write_beyond_memory"]
SOURCES = hmb_env.TOP_SOURCES
FILE_LISTS = hmb_env.TOP_FILE_LISTS


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_random(results, testcase):
    hmb_env.check_top_case(results, testcase)


# Initial-state seeds of the soak that stopped on a checker before reset,
# and on which the first TAP access hung, each beside one that passed. The
# seeds are looped over in one test, because the module's runner takes its
# cases from the pytest parameter named testcase.
STATE_SEEDS = [1, 103, 106]
TAP_SEEDS = [1, 101, 102, 108]


def initial_state_runs(testcase, seeds):
    """Runs testcase once per initial-state seed; returns failure lines."""
    hmb_env.sim_build(hmb_env.TOP_NAME, "hmb_tb_top", SOURCES, FILE_LISTS)
    failures = []
    for seed in seeds:
        label = "%s_%d" % (testcase, seed)
        total, failed = hmb_env.sim_run(hmb_env.TOP_NAME, "hmb_tb_top", __name__, testcase,
                                        seed=seed, label=label)
        if total != 1 or failed:
            failures.append("%s failed on initial-state seed %d\n%s" % (
                testcase, seed, hmb_env.failure_text(hmb_env.sim_log(hmb_env.TOP_NAME, label))))
    return failures


def test_power_on_initial_state():
    """power_on_initial_state on several random initial states."""
    failures = initial_state_runs("power_on_initial_state", STATE_SEEDS)
    assert not failures, "\n".join(failures)


def test_tap_first_access():
    """tap_first_access on several random initial states."""
    failures = initial_state_runs("tap_first_access", TAP_SEEDS)
    assert not failures, "\n".join(failures)


def soak_main(first, count):
    """Seeds first to first + count - 1 in parallel simulators; prints one
    line per seed and returns the number of failing seeds."""
    import concurrent.futures

    hmb_env.share_job_server()
    hmb_env.sim_build(hmb_env.TOP_NAME, "hmb_tb_top", SOURCES, FILE_LISTS)
    seeds = list(range(first, first + count))

    def one(seed):
        label = "soak_%d" % seed
        start = time.monotonic()
        result = hmb_env.sim_run(hmb_env.TOP_NAME, "hmb_tb_top", "test_random", "soak",
                                 seed=seed, label=label,
                                 extra_env={"HMB_RANDOM_SEED": str(seed)})
        seconds = time.monotonic() - start
        return seed, result, seconds, hmb_env.sim_log(hmb_env.TOP_NAME, label)

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=hmb_env.JOBS) as pool:
        for seed, (total, fails), seconds, log in pool.map(one, seeds):
            verdict = "passed" if total == 1 and not fails else "FAILED"
            print("SOAK seed=%d %s %.0f s" % (seed, verdict, seconds), flush=True)
            if verdict == "FAILED":
                failed += 1
                print(hmb_env.failure_text(log), flush=True)
    print("SOAK seeds=%d failed=%d" % (len(seeds), failed))
    return failed


if __name__ == "__main__":
    sys.exit(1 if soak_main(int(sys.argv[1]), int(sys.argv[2])) else 0)
