# =============================================================================
# test_seq.py : sequencer and address generator unit tests
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from seq_model import (
    AFAIL_W, CMD_END, CMD_IDLE, CMD_OP, CMD_SELECT, CMD_W, DATA_W, FAIL_W,
    MARCH_COMPLEXITY, MARCH_TABLE, NUM_ELEMS, TAG_MOD, BG_CHECKER, BG_COL_STRIPE,
    BG_ROW_STRIPE, BG_SOLID, Element, Geometry, decode_afail, decode_cmd,
    encode_fail, expand, padded, parse_march,
)

NUM_SLOTS = 8
START_TO_SELECT = 2
START_TO_OP = 3
FAIL_TO_AFAIL = 2
MAX_ROUND_TRIP = 31


# =============================================================================
# Bench
# =============================================================================
class Job:
    """One memory run on one slot."""

    def __init__(self, geom, mem, earliest=0, fail_rate=0.0, delay=(8, 8), seed=0):
        self.geom = geom
        self.mem = mem
        self.earliest = earliest
        self.fail_rate = fail_rate
        self.delay = delay
        self.rng = random.Random(seed)
        self.end_valid = bool(seed & 1)
        self.start = None
        self.end = None
        self.issued = []
        self.fails = []

    def fail_bits(self, write):
        if write or self.rng.random() >= self.fail_rate:
            return 0
        return self.rng.getrandbits(DATA_W) | 1

    def return_delay(self):
        return self.rng.randint(*self.delay)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.program = []
        self.cycle = 0
        self.slot_inputs = {}

    async def reset(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.uc_we.value = 0
        dut.uc_elem.value = 0
        dut.uc_word.value = 0
        dut.uc_wdata.value = 0
        dut.start.value = 0
        dut.mem.value = 0
        dut.rows.value = 0
        dut.mux_log2.value = 0
        dut.row_mask.value = 0
        dut.col_mask.value = 0
        dut.row_twist.value = 0
        dut.slot_abort.value = 0
        dut.halt.value = 0
        dut.fail.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def load(self, program):
        """Write the store through the microcode port and read it back."""
        dut = self.dut
        self.program = padded(program)
        image = [el.words() for el in self.program]
        for elem, (ops, ctrl) in enumerate(image):
            for word, value in ((0, ops), (1, ctrl)):
                dut.uc_we.value = 1
                dut.uc_elem.value = elem
                dut.uc_word.value = word
                dut.uc_wdata.value = value
                await FallingEdge(dut.clk)
        dut.uc_we.value = 0
        for elem, (ops, ctrl) in enumerate(image):
            for word, value in ((0, ops), (1, ctrl)):
                dut.uc_elem.value = elem
                dut.uc_word.value = word
                await FallingEdge(dut.clk)
                got = dut.uc_rdata.value.to_unsigned()
                assert got == value, f"store e{elem} w{word}: {got:#x} != {value:#x}"

    def _field(self, value, slot, width):
        return (value >> (slot * width)) & ((1 << width) - 1)

    async def run(self, jobs, aborts=(), halts=None, bogus=(), max_cycles=40000):
        """Run per-slot job lists; return the logs for checking."""
        dut = self.dut
        halts = halts or {}
        queue = {s: list(jobs.get(s, [])) for s in range(NUM_SLOTS)}
        active = {s: None for s in range(NUM_SLOTS)}
        last_end = {s: -10 for s in range(NUM_SLOTS)}
        selected = {s: None for s in range(NUM_SLOTS)}
        returns = {s: {} for s in range(NUM_SLOTS)}
        last_return = {s: -1 for s in range(NUM_SLOTS)}
        pending_bogus = sorted(bogus, key=lambda b: b[1])
        log = {
            "lane": {s: {} for s in range(NUM_SLOTS)},
            "busy": {s: {} for s in range(NUM_SLOTS)},
            "end_sent": {s: set() for s in range(NUM_SLOTS)},
            "afail": {s: {} for s in range(NUM_SLOTS)},
            "tag_err": {s: set() for s in range(NUM_SLOTS)},
            "returned": {s: {} for s in range(NUM_SLOTS)},
            "bogus": {s: set() for s in range(NUM_SLOTS)},
        }
        idle_cycles = 0
        start_cycle = self.cycle
        while True:
            n = self.cycle
            cmd = dut.cmd.value.to_unsigned()
            busy = dut.busy.value.to_unsigned()
            end_sent = dut.end_sent.value.to_unsigned()
            afail = dut.afail.value.to_unsigned()
            tag_err = dut.tag_err.value.to_unsigned()

            # observe lanes and play the collars
            for s in range(NUM_SLOTS):
                lane = decode_cmd(self._field(cmd, s, CMD_W))
                log["lane"][s][n] = lane
                log["busy"][s][n] = (busy >> s) & 1
                if (end_sent >> s) & 1:
                    log["end_sent"][s].add(n)
                word = decode_afail(self._field(afail, s, AFAIL_W))
                if word["valid"] or word["last"]:
                    log["afail"][s][n] = word
                if (tag_err >> s) & 1:
                    log["tag_err"][s].add(n)
                job = active[s]
                if lane["kind"] == CMD_SELECT:
                    selected[s] = lane["addr"] & 0xFF
                elif lane["kind"] in (CMD_OP, CMD_END) and job is not None:
                    bits = 0
                    if lane["kind"] == CMD_OP:
                        job.issued.append(lane)
                        bits = job.fail_bits(lane["write"])
                    if bits or lane["kind"] == CMD_END:
                        at = max(n + job.return_delay(), last_return[s] + 1)
                        assert at - n <= MAX_ROUND_TRIP
                        last_return[s] = at
                        last = lane["kind"] == CMD_END
                        valid = not last or job.end_valid
                        returns[s][at] = (valid, last, selected[s], lane["tag"], bits,
                                          len(job.issued) - 1, job)
                    if lane["kind"] == CMD_END:
                        job.end = n
                        last_end[s] = n
                        active[s] = None

            # drive the inputs of this cycle
            start = 0
            for s in range(NUM_SLOTS):
                # a slot is released only after its END has come back
                if active[s] is None and queue[s] and n >= queue[s][0].earliest \
                        and n > last_end[s] and not returns[s]:
                    job = queue[s].pop(0)
                    job.start = n
                    active[s] = job
                    start |= 1 << s
                    self._set_slot(s, job)
            dut.start.value = start
            dut.slot_abort.value = int(n in aborts)
            halt = 0
            for s, at in halts.items():
                if n >= at and active[s] is not None:
                    halt |= 1 << s
            dut.halt.value = halt

            fail = 0
            for s in range(NUM_SLOTS):
                if n in returns[s]:
                    valid, last, collar, tag, bits, index, job = returns[s].pop(n)
                    fail |= encode_fail(valid, last, collar, tag, bits) << (s * FAIL_W)
                    log["returned"][s][n] = (valid, last, bits, index, job)
            while pending_bogus and pending_bogus[0][1] <= n:
                s, at, kind = pending_bogus[0]
                if n in log["returned"][s]:
                    break
                pending_bogus.pop(0)
                fail |= self._bogus(s, kind, active[s], selected[s], log) << (s * FAIL_W)
                log["bogus"][s].add(n)
            dut.fail.value = fail

            await FallingEdge(dut.clk)
            self.cycle += 1
            done = all(not queue[s] and active[s] is None and not returns[s]
                       for s in range(NUM_SLOTS)) and not pending_bogus
            idle_cycles = idle_cycles + 1 if done else 0
            if idle_cycles > 8:
                break
            assert self.cycle - start_cycle < max_cycles, "run did not finish"
        return log

    def _bogus(self, s, kind, job, collar, log):
        issued = len(job.issued) if job is not None else 0
        if kind == "future":
            return encode_fail(1, 0, collar or 0, (issued + 10) % TAG_MOD, 0x5A)
        if kind == "collar":
            tag = (issued - 1) % TAG_MOD
            return encode_fail(1, 0, (collar or 0) ^ 0x5A, tag, 0xA5)
        if kind == "repeat":
            # the tag of the fail accepted last, already retired
            returned = [r for r in log["returned"][s].values() if r[0] and not r[1]]
            tag = returned[-1][4].issued[returned[-1][3]]["tag"] if returned else 0
            return encode_fail(1, 0, collar or 0, tag, 0x77)
        # a tag that was already issued and is no longer in flight
        return encode_fail(1, 0, collar or 0, 0, 0x3C)

    def _set_slot(self, s, job):
        dut = self.dut
        fields = (
            ("mem", job.mem, 8), ("rows", job.geom.rows, 15), ("mux_log2", job.geom.mux_log2, 3),
            ("row_mask", job.geom.row_mask, 14), ("col_mask", job.geom.col_mask, 4),
            ("row_twist", job.geom.row_twist, 1),
        )
        for name, value, width in fields:
            mask = ((1 << width) - 1) << (s * width)
            old = self.slot_inputs.get(name, 0)
            self.slot_inputs[name] = (old & ~mask) | (value << (s * width))
            getattr(dut, name).value = self.slot_inputs[name]


# =============================================================================
# Checks
# =============================================================================
def expected_lane(job, program, stop):
    """Expected lane words from SELECT to END, by cycle."""
    issue = expand(program, job.geom)
    first_op = job.start + START_TO_OP
    end = first_op + len(issue)
    if stop is not None:
        end = min(end, max(stop, job.start + START_TO_SELECT) + 1)
    lanes = {job.start + 1: None, job.start + START_TO_SELECT: ("select", job.mem)}
    tag = 0
    for i, item in enumerate(issue):
        cycle = first_op + i
        if cycle >= end:
            break
        if item is None:
            lanes[cycle] = None
        else:
            lanes[cycle] = ("op", item, tag)
            tag = (tag + 1) % TAG_MOD
    lanes[end] = ("end", tag)
    return lanes, [i for i in issue if i is not None]


def stop_cycle(job, aborts, halts, slot):
    cands = [a for a in aborts if a >= job.start]
    if slot in halts:
        cands.append(max(halts[slot], job.start + START_TO_SELECT))
    cands = [c for c in cands if c <= (job.end or 1 << 30)]
    return min(cands) if cands else None


def check(log, jobs, program, aborts=(), halts=None):
    halts = halts or {}
    for s in range(NUM_SLOTS):
        lane_log = log["lane"][s]
        owned = set()
        for job in jobs.get(s, []):
            assert job.start is not None and job.end is not None, f"slot {s} job never ran"
            stop = stop_cycle(job, aborts, halts, s)
            lanes, ops = expected_lane(job, program, stop)
            for cycle, want in sorted(lanes.items()):
                got = lane_log[cycle]
                owned.add(cycle)
                where = f"slot {s} mem {job.mem} cycle {cycle - job.start}"
                if want is None:
                    assert got["kind"] == CMD_IDLE and got == decode_cmd(0), f"{where}: {got}"
                elif want[0] == "select":
                    assert got["kind"] == CMD_SELECT and got["addr"] & 0xFF == want[1], \
                        f"{where}: {got}"
                elif want[0] == "end":
                    assert got["kind"] == CMD_END and got["tag"] == want[1], f"{where}: {got}"
                    assert cycle == job.end
                else:
                    _, item, tag = want
                    exp = {"kind": CMD_OP, "write": item.write, "data": item.data,
                           "bg": item.bg, "row_par": item.row_par, "col_par": item.col_par,
                           "addr": item.addr, "tag": tag}
                    assert got == exp, f"{where}: got {got} expected {exp}"
            for cycle in range(job.start + 1, job.end + 1):
                assert log["busy"][s][cycle] == 1, f"slot {s} busy low at {cycle}"
            assert job.end in log["end_sent"][s]
            job.ops = ops
        # quiet outside the runs
        for cycle, got in lane_log.items():
            if cycle not in owned:
                assert got["kind"] == CMD_IDLE, f"slot {s} stray {got} at {cycle}"
        ends = {job.end for job in jobs.get(s, [])}
        assert log["end_sent"][s] == ends, f"slot {s} end_sent {log['end_sent'][s]}"
        busy_cycles = {c for c, b in log["busy"][s].items() if b}
        want_busy = set()
        for job in jobs.get(s, []):
            want_busy |= set(range(job.start + 1, job.end + 1))
        assert busy_cycles == want_busy, f"slot {s} busy mismatch"

        # attributed fails and drops
        want_afail = {}
        for cycle, (valid, last, bits, index, job) in log["returned"][s].items():
            want_afail[cycle + FAIL_TO_AFAIL] = (valid, last, bits, index, job)
        missing = sorted(set(want_afail) - set(log["afail"][s]))
        extra = sorted(set(log["afail"][s]) - set(want_afail))
        assert not missing and not extra, \
            f"slot {s} afail missing {[(c, want_afail[c][:2], want_afail[c][3], want_afail[c][4].start, want_afail[c][4].end) for c in missing]} extra {extra} tag_err {sorted(log['tag_err'][s])}"
        for cycle, (valid, last, bits, index, job) in want_afail.items():
            got = log["afail"][s][cycle]
            assert (got["valid"], got["last"]) == (int(valid), int(last))
            if last:
                assert got["bits"] == 0
                continue
            item = job.ops[index]
            exp = {"valid": 1, "last": 0, "row": item.lrow, "col": item.lcol,
                   "elem": item.elem, "op": item.op, "loop": item.loop, "bits": bits}
            assert got == exp, f"slot {s} afail at {cycle}: {got} != {exp}"
        want_err = {c + FAIL_TO_AFAIL for c in log["bogus"][s]}
        assert log["tag_err"][s] == want_err, \
            f"slot {s} tag_err {sorted(log['tag_err'][s])} != {sorted(want_err)}"


async def run_and_check(bench, program, jobs, aborts=(), halts=None, bogus=()):
    await bench.load(program)
    log = await bench.run(jobs, aborts=aborts, halts=halts, bogus=bogus)
    check(log, jobs, bench.program, aborts=aborts, halts=halts)
    return log


# =============================================================================
# Geometries
# =============================================================================
GEOMETRIES = [
    Geometry(rows=16),
    Geometry(rows=12, mux_log2=1, row_mask=3, col_mask=1, row_twist=1),
    Geometry(rows=20, mux_log2=2, col_mask=2),
    Geometry(rows=5, mux_log2=1),
    Geometry(rows=24, mux_log2=2, row_mask=4, col_mask=3, row_twist=1),
    Geometry(rows=7),
    Geometry(rows=3, mux_log2=3, col_mask=5),
    Geometry(rows=1),
]


def march(name, **overrides):
    program = parse_march(MARCH_TABLE[name])
    for el in program:
        for key, value in overrides.items():
            setattr(el, key, value)
    return program


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_store_readback(dut):
    """Store words read back as written, reserved control bits as zero."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(1)
    for elem in range(NUM_ELEMS):
        for word in (0, 1):
            value = rng.getrandbits(32)
            dut.uc_we.value = 1
            dut.uc_elem.value = elem
            dut.uc_word.value = word
            dut.uc_wdata.value = value
            await FallingEdge(dut.clk)
            dut.uc_we.value = 0
            await FallingEdge(dut.clk)
            want = value if word == 0 else value & 0x00FF07FF
            assert dut.uc_rdata.value.to_unsigned() == want


@cocotb.test()
async def test_march_table(dut):
    """Every algorithm of the march table, exact sequence and cycle count."""
    bench = Bench(dut)
    await bench.reset()
    for number, name in enumerate(MARCH_TABLE):
        program = march(name)
        jobs = {}
        for s in range(NUM_SLOTS):
            geom = GEOMETRIES[(s + number) % len(GEOMETRIES)]
            jobs[s] = [Job(geom, mem=s + 1, earliest=bench.cycle + s % 3,
                           fail_rate=0.1, delay=(5, 23), seed=number * 8 + s)]
        await run_and_check(bench, program, jobs)
        for s, (job,) in jobs.items():
            words = job.geom.words
            assert job.end - job.start - START_TO_OP == MARCH_COMPLEXITY[name] * words, name


@cocotb.test()
async def test_orders_and_backgrounds(dut):
    """Both orders and directions, every background, reversals with no gap."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(ops=[(1, 0)], bg=BG_SOLID),
        Element(ops=[(0, 0), (1, 1)], col_fast=True, bg=BG_CHECKER),
        Element(ops=[(0, 1)], down=True, bg=BG_ROW_STRIPE),
        Element(ops=[(0, 1), (1, 0)], down=True, col_fast=True, bg=BG_COL_STRIPE),
        Element(ops=[(0, 0)], col_fast=True, bg=BG_CHECKER),
        Element(ops=[(1, 1), (0, 1), (1, 0)], down=True, bg=BG_CHECKER),
        Element(ops=[(0, 0)], bg=BG_ROW_STRIPE, last=True),
    ]
    jobs = {s: [Job(GEOMETRIES[s], mem=16 + s, fail_rate=0.05, delay=(4, 30), seed=s)]
            for s in range(NUM_SLOTS)}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_single_word(dut):
    """Single-word and single-row memories with one-operation elements."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(ops=[(1, 0)]),
        Element(ops=[(0, 0)], down=True),
        Element(ops=[(1, 1)], col_fast=True),
        Element(ops=[(0, 1)], down=True, col_fast=True, loop_en=True, loop_to=1,
                loop_count=2),
        Element(ops=[(0, 1)], last=True),
    ]
    geoms = [Geometry(rows=1), Geometry(rows=1, mux_log2=2), Geometry(rows=2),
             Geometry(rows=1, mux_log2=1, col_mask=1), Geometry(rows=2, mux_log2=1)]
    jobs = {s: [Job(g, mem=s, fail_rate=0.3, delay=(4, 12), seed=s)]
            for s, g in enumerate(geoms)}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_loops_and_pauses(dut):
    """Loops with one counter, loop_to clamping, pauses of exact length."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(ops=[(1, 0)]),
        Element(pause=1),
        Element(ops=[(0, 0), (1, 1)]),
        Element(pause=5),
        Element(ops=[(0, 1), (1, 0)], down=True, loop_en=True, loop_to=2, loop_count=3),
        Element(pause=2, loop_en=True, loop_to=15, loop_count=1),
        Element(ops=[(0, 0)], col_fast=True, loop_en=True, loop_to=6, loop_count=1),
        Element(pause=3),
        Element(ops=[(0, 0)], last=True),
    ]
    jobs = {s: [Job(GEOMETRIES[s], mem=s, fail_rate=0.05, delay=(6, 20), seed=s)]
            for s in range(NUM_SLOTS)}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_zero_pause_and_no_last(dut):
    """A zero-length pause issues nothing and the program stops at element 15."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(ops=[(1, 0), (0, 0)]),
        Element(pause=0),
        Element(ops=[(0, 0), (1, 1)], down=True),
        Element(pause=0, loop_en=True, loop_to=2, loop_count=1),
    ]
    program += [Element(ops=[(0, 1)]) for _ in range(NUM_ELEMS - len(program))]
    jobs = {s: [Job(GEOMETRIES[s], mem=s, fail_rate=0.05, delay=(6, 20), seed=s)]
            for s in range(NUM_SLOTS - 1)}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_zero_pause_single_word(dut):
    """Zero-length pauses between one-cycle elements cost no cycle."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(pause=0),
        Element(ops=[(1, 0)]),
        Element(pause=0),
        Element(pause=0),
        Element(ops=[(0, 0)], down=True),
        Element(pause=0),
        Element(ops=[(1, 1)], loop_en=True, loop_to=2, loop_count=2),
        Element(pause=0),
        Element(ops=[(0, 1)]),
        Element(pause=0, last=True),
    ]
    geoms = [Geometry(rows=1), Geometry(rows=2), Geometry(rows=1, mux_log2=1)]
    jobs = {s: [Job(g, mem=s, fail_rate=0.3, delay=(4, 12), seed=s)]
            for s, g in enumerate(geoms)}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_zero_pause_loop(dut):
    """A zero-length pause that loops, between one-cycle elements."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(ops=[(1, 0)]),
        Element(ops=[(0, 0)], down=True),
        Element(pause=0, loop_en=True, loop_to=1, loop_count=2),
        Element(ops=[(0, 0)], last=True),
    ]
    geoms = [Geometry(rows=1), Geometry(rows=3)]
    jobs = {s: [Job(g, mem=s, fail_rate=0.3, delay=(4, 12), seed=s)]
            for s, g in enumerate(geoms)}
    await run_and_check(bench, program, jobs)
    # a looping zero-length pause first, in the middle and at the end
    program = [
        Element(pause=0, loop_en=True, loop_to=0, loop_count=3),
        Element(ops=[(1, 1)]),
        Element(ops=[(0, 1)], down=True),
        Element(pause=0, loop_en=True, loop_to=1, loop_count=1),
        Element(pause=0),
        Element(ops=[(0, 1)], col_fast=True),
        Element(pause=0, loop_en=True, loop_to=5, loop_count=0, last=True),
    ]
    geoms = [Geometry(rows=1), Geometry(rows=2), Geometry(rows=1, mux_log2=1)]
    jobs = {s: [Job(g, mem=s, fail_rate=0.3, delay=(4, 12), seed=s)]
            for s, g in enumerate(geoms)}
    await run_and_check(bench, program, jobs)
    # zero-length pauses that loop to themselves
    program = [
        Element(ops=[(1, 0)]),
        Element(pause=0, loop_en=True, loop_to=1, loop_count=2),
        Element(ops=[(0, 0)], down=True),
        Element(pause=0, loop_en=True, loop_to=15, loop_count=1),
        Element(ops=[(0, 0)], last=True),
    ]
    jobs = {s: [Job(g, mem=s, fail_rate=0.3, delay=(4, 12), seed=s)]
            for s, g in enumerate(geoms)}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_back_to_back(dut):
    """Several memories per slot in turn, all slots at once, staggered starts."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March C")
    rng = random.Random(7)
    jobs = {}
    for s in range(NUM_SLOTS):
        jobs[s] = []
        for k in range(3):
            geom = GEOMETRIES[rng.randrange(len(GEOMETRIES))]
            jobs[s].append(Job(geom, mem=rng.randrange(256), earliest=bench.cycle + rng.randrange(20),
                               fail_rate=0.1, delay=(4, 28), seed=s * 10 + k))
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_fail_attribution(dut):
    """Dense fails at varied delays keep their history entry."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March SS")
    jobs = {}
    for s in range(NUM_SLOTS):
        low = 4 + 3 * s
        jobs[s] = [Job(GEOMETRIES[s], mem=100 + s, fail_rate=0.6, delay=(low, min(low + 6, 31)),
                       seed=50 + s)]
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_tag_errors(dut):
    """Unknown tags, a wrong collar and stale fails are dropped and flagged."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March X")
    base = bench.cycle + 20 * 16 * 2
    jobs = {0: [Job(Geometry(rows=16), mem=3, fail_rate=0.2, delay=(8, 16), seed=3)],
            1: [Job(Geometry(rows=20, mux_log2=2), mem=4, fail_rate=0.2, delay=(8, 16), seed=4)]}
    bogus = [(0, bench.cycle + 40, "future"), (0, bench.cycle + 60, "collar"),
             (1, bench.cycle + 45, "collar"), (1, bench.cycle + 90, "future"),
             (0, bench.cycle + 70, "repeat"), (1, bench.cycle + 100, "repeat"),
             (0, base, "stale"), (2, bench.cycle + 30, "stale")]
    await run_and_check(bench, program, jobs, bogus=bogus)


@cocotb.test()
async def test_abort(dut):
    """Abort mid-element ends every active lane once, fails still attributed."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March B")
    jobs = {}
    for s in range(NUM_SLOTS):
        jobs[s] = [Job(GEOMETRIES[s], mem=s, earliest=bench.cycle + s, fail_rate=0.2,
                       delay=(5, 25), seed=s)]
    # the abort lands in the start cycle of slot 7 and the first cycle of slot 6
    abort = bench.cycle + 7
    await run_and_check(bench, program, jobs, aborts=(abort,))
    # abort in the middle of a pause
    program = [Element(ops=[(1, 0)]), Element(pause=40), Element(ops=[(0, 0)], last=True)]
    jobs = {s: [Job(GEOMETRIES[s], mem=s, fail_rate=0.2, delay=(5, 25), seed=s)]
            for s in range(2)}
    await run_and_check(bench, program, jobs, aborts=(bench.cycle + 16 + 3 + 30,))


@cocotb.test()
async def test_halt(dut):
    """A halt ends one slot while the others run to completion."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March A")
    jobs = {s: [Job(GEOMETRIES[s], mem=s, fail_rate=0.1, delay=(5, 25), seed=s)]
            for s in range(4)}
    await run_and_check(bench, program, jobs, halts={1: bench.cycle + 37, 2: bench.cycle + 1})


@cocotb.test()
async def test_full_depth(dut):
    """16K-word memories, both orders, counters across their full range."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(ops=[(1, 0)], col_fast=True, bg=BG_CHECKER),
        Element(ops=[(0, 0)], down=True, last=True),
    ]
    jobs = {0: [Job(Geometry(rows=16384), mem=7, fail_rate=0.001, delay=(6, 24), seed=1)],
            1: [Job(Geometry(rows=1023, mux_log2=4, row_mask=0, col_mask=9), mem=8,
                    fail_rate=0.001, delay=(6, 24), seed=2)]}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_random_programs(dut):
    """Random programs over random geometries against the expansion."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(2024)
    for trial in range(6):
        count = rng.randint(1, NUM_ELEMS)
        program = []
        for e in range(count):
            if rng.random() < 0.2:
                el = Element(pause=rng.choice([0, 0, 1, 2, 5]))
            else:
                ops = [(rng.random() < 0.5, rng.randint(0, 1)) for _ in range(rng.randint(1, 8))]
                el = Element(ops=ops, down=rng.random() < 0.5, col_fast=rng.random() < 0.5,
                             bg=rng.randrange(4))
            # one counter, so a loop body never holds another loop
            if rng.random() < 0.2:
                free = e
                while free > 0 and not program[free - 1].loop_en:
                    free -= 1
                el.loop_en = True
                el.loop_to = rng.randint(free, e) if rng.random() < 0.8 else NUM_ELEMS - 1
                el.loop_count = rng.randint(0, 2)
            program.append(el)
        program[-1].last = True
        jobs = {}
        for s in range(NUM_SLOTS):
            geom = GEOMETRIES[rng.randrange(len(GEOMETRIES))]
            jobs[s] = [Job(geom, mem=rng.randrange(256), earliest=bench.cycle + rng.randrange(5),
                           fail_rate=0.1, delay=(4, 30), seed=trial * 8 + s)]
        await run_and_check(bench, program, jobs)


# =============================================================================
# Runner
# =============================================================================
def run_bench(test_filter):
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = Path(os.environ.get("HMB_BUILD", root / "build")) / "units" / "seq"
    sources = [root / "rtl/pkg/hmb_pkg.sv", root / "rtl/build/test/hmb_build_pkg.sv"]
    for flist in ("rtl/if/if.f", "rtl/common/common.f", "rtl/agen/agen.f", "rtl/seq/seq.f",
                  "rtl/agen/agen_sva.f", "rtl/seq/seq_sva.f"):
        for line in (root / flist).read_text().split():
            sources.append(root / line)
    sources.append(here / "hmb_seq_tb.sv")
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="hmb_seq_tb",
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL",
                    "-O2", "--x-assign", "unique", "--x-initial", "unique"],
    )
    results = runner.test(
        hdl_toplevel="hmb_seq_tb",
        test_module="test_seq",
        build_dir=build,
        test_dir=build,
        test_filter=test_filter,
        plusargs=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(here), os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} cocotb tests failed"


def test_seq():
    run_bench(None)
