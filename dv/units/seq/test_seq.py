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
    BG_ROW_STRIPE, BG_SOLID, Element, Geometry, chained_zero_loops, decode_afail, decode_cmd,
    encode_fail, expand, padded, parse_march, FLOG_DEPTH, FLOG_ENTRY_W, FlogModel,
    decode_flog_entry,
)

NUM_SLOTS = 8
START_TO_SELECT = 1
START_TO_OP = 2
FAIL_TO_AFAIL = 2
MAX_ROUND_TRIP = 31
TABLE_SETTLE = 4
DIAG_SLOT = 0


def round_trip(distance, read_lat):
    """Longest lane to fail lane round trip allowed for a memory."""
    return 2 * distance + read_lat + 8


def drain(distance, read_lat):
    """Cycles from a stop to the last result in the log: round trip, fail
    lookup and the log write."""
    return round_trip(distance, read_lat) + FAIL_TO_AFAIL + 1


# =============================================================================
# Bench
# =============================================================================
class Hold:
    """A diagnosis stop of slot 0 before issue index `index`, left by `action`
    (resume, abort or halt) `wait` cycles after STOPPED, or after the stop
    itself when `early`, or ignored when the stop comes after END."""

    def __init__(self, index, action="resume", wait=3, early=False):
        self.index = index
        self.action = action
        self.wait = wait
        self.early = early
        self.stop = None
        self.stopped = None
        self.leave = None


class Job:
    """One memory run on one slot."""

    def __init__(self, geom, mem, earliest=0, fail_rate=0.0, delay=(8, 8), seed=0,
                 distance=0, read_lat=1, holds=()):
        self.geom = geom
        self.mem = mem
        self.earliest = earliest
        self.fail_rate = fail_rate
        self.delay = delay
        self.distance = distance
        self.read_lat = read_lat
        self.holds = sorted(holds, key=lambda hold: hold.index)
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
        dut.uc_strb.value = 0xF
        dut.start.value = 0
        dut.mem.value = 0
        dut.rows.value = 0
        dut.mux_log2.value = 0
        dut.row_mask.value = 0
        dut.col_mask.value = 0
        dut.row_twist.value = 0
        dut.distance.value = 0
        dut.read_lat.value = 0
        dut.diag_stop.value = 0
        dut.diag_resume.value = 0
        dut.flog_en.value = 0
        dut.diag_mode.value = 0
        dut.flog_arm.value = 0
        dut.flog_stop_n.value = 0
        dut.flog_rd_req.value = 0
        dut.flog_rd_entry.value = 0
        dut.slot_abort.value = 0
        dut.halt.value = 0
        dut.fail.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def load(self, program, readback=True, reverse=False):
        """Write the store through the microcode port, check that uc_ready
        stays low while the tables settle, check uc_program_ok against the
        pause chain rule, and read the store back."""
        dut = self.dut
        self.program = padded(program)
        image = [el.words() for el in self.program]
        order = list(enumerate(image))
        if reverse:
            order.reverse()
        for elem, (ops, ctrl) in order:
            for word, value in ((0, ops), (1, ctrl)):
                dut.uc_we.value = 1
                dut.uc_elem.value = elem
                dut.uc_word.value = word
                dut.uc_wdata.value = value
                await FallingEdge(dut.clk)
                assert dut.uc_ready.value == 0, "uc_ready high right after a store write"
        dut.uc_we.value = 0
        if not readback:
            return
        for _ in range(TABLE_SETTLE - 1):
            await FallingEdge(dut.clk)
            assert dut.uc_ready.value == 0, "uc_ready high before the tables settle"
        await FallingEdge(dut.clk)
        assert dut.uc_ready.value == 1, "uc_ready low after the tables settle"
        chained = chained_zero_loops(self.program)
        assert dut.uc_program_ok.value == int(not chained), \
            f"uc_program_ok {int(dut.uc_program_ok.value)}, chained pauses at {chained}"
        for elem, (ops, ctrl) in enumerate(image):
            for word, value in ((0, ops), (1, ctrl)):
                dut.uc_elem.value = elem
                dut.uc_word.value = word
                await FallingEdge(dut.clk)
                got = dut.uc_rdata.value.to_unsigned()
                assert got == value, f"store e{elem} w{word}: {got:#x} != {value:#x}"

    def _field(self, value, slot, width):
        return (value >> (slot * width)) & ((1 << width) - 1)

    async def run(self, jobs, aborts=(), halts=None, bogus=(), flog=None, max_cycles=40000):
        """Run per-slot job lists; return the logs for checking. With a fail
        log model, the log stops slot 0 and is read out while stopped."""
        dut = self.dut
        halts = halts or {}
        assert not chained_zero_loops(self.program), "the program may not be run"
        dut.flog_en.value = int(flog is not None)
        dut.diag_mode.value = int(flog is not None)
        if flog is not None:
            dut.flog_stop_n.value = flog.stop_n
            dut.flog_arm.value = 1
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.flog_arm.value = 0
            flog.clear()
        reads = []
        queue = {s: list(jobs.get(s, [])) for s in range(NUM_SLOTS)}
        active = {s: None for s in range(NUM_SLOTS)}
        last_end = {s: -10 for s in range(NUM_SLOTS)}
        end_back = {s: -10 for s in range(NUM_SLOTS)}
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
            "stopped": set(),
            "flog_stop": set(),
            "flog_reads": [],
        }
        diag_job = None
        hold_halt = False
        idle_cycles = 0
        start_cycle = self.cycle
        while True:
            n = self.cycle
            if int(dut.diag_stopped.value):
                log["stopped"].add(n)
            if int(dut.flog_stop.value):
                log["flog_stop"].add(n)
            if reads and reads[0][0] == n - 1:
                _, _, want = reads.pop(0)
                assert int(dut.flog_rd_valid.value) == 1, f"no fail log answer at {n}"
                got = dut.flog_rd_data.value.to_unsigned()
                log["flog_reads"].append((n, want, decode_flog_entry(got) if got else None))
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
                        if job.holds:
                            assert at - n <= round_trip(job.distance, job.read_lat)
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
            ready = int(dut.uc_ready.value)
            if ready:
                assert dut.uc_program_ok.value == 1, f"uc_program_ok low at {n}"
            for s in range(NUM_SLOTS):
                # a slot is released only after its END has passed the fail
                # lookup, and nothing starts while the tables settle
                if active[s] is None and queue[s] and n >= queue[s][0].earliest \
                        and n > last_end[s] and not returns[s] and ready \
                        and n > end_back[s] + FAIL_TO_AFAIL:
                    job = queue[s].pop(0)
                    job.start = n
                    job.gap = 0
                    job.plan = [i for i in expand(self.program, job.geom) if i is not None]
                    job.items = len(expand(self.program, job.geom))
                    if s == DIAG_SLOT and flog is not None:
                        flog.start()
                    active[s] = job
                    start |= 1 << s
                    self._set_slot(s, job)
                    if s == DIAG_SLOT:
                        diag_job = job
                        hold_halt = False
            dut.start.value = start

            # diagnosis stop and resume of slot 0, played as the fail log
            # and the scheduler would
            stop, resume, abort = 0, 0, n in aborts
            job = diag_job
            pending = [h for h in job.holds if h.leave is None] if job else []
            if pending:
                hold = pending[0]
                if hold.stop is None and n >= job.start + START_TO_SELECT + hold.index + job.gap:
                    hold.stop = n
                if hold.stop is not None:
                    stop = 1
                    if n in log["stopped"] and hold.stopped is None:
                        hold.stopped = n
                    if flog is not None and hold.stopped == n:
                        # read every entry and the one above the count
                        assert dut.flog_count.value == len(flog.entries), \
                            f"fail log count {int(dut.flog_count.value)} at {n}"
                        assert dut.flog_dropped.value == flog.dropped
                        entries = list(flog.entries) + [None]
                        for entry, want in enumerate(entries[:FLOG_DEPTH]):
                            reads.append((n + entry, entry, want))
                        hold.wait = len(reads) + 1
                    leave_at = hold.stop if hold.early else hold.stopped
                    if leave_at is not None and n == leave_at + hold.wait:
                        hold.leave = n
                        if hold.action == "resume":
                            resume = 1
                            job.gap += n + 1 - hold.stop
                            if flog is not None:
                                flog.clear()
                        elif hold.action == "abort":
                            abort = True
                        else:
                            hold_halt = True
            if job is not None and job.end is not None and not returns[DIAG_SLOT]:
                # END has come back, which clears the stop in the log
                for hold in pending:
                    hold.leave = hold.leave if hold.leave is not None else n
                diag_job = None
            elif job is not None and any(h.leave is not None and h.action != "resume"
                                         for h in job.holds):
                stop = 1
            dut.diag_stop.value = stop
            dut.diag_resume.value = resume
            if reads and reads[0][0] == n:
                dut.flog_rd_req.value = 1
                dut.flog_rd_entry.value = reads[0][1]
            else:
                dut.flog_rd_req.value = 0
            dut.slot_abort.value = int(abort)
            halt = 0
            for s, at in halts.items():
                if n >= at and active[s] is not None:
                    halt |= 1 << s
            if hold_halt and active[DIAG_SLOT] is not None:
                halt |= 1 << DIAG_SLOT
            dut.halt.value = halt

            fail = 0
            for s in range(NUM_SLOTS):
                if n in returns[s]:
                    valid, last, collar, tag, bits, index, job = returns[s].pop(n)
                    fail |= encode_fail(valid, last, collar, tag, bits) << (s * FAIL_W)
                    log["returned"][s][n] = (valid, last, bits, index, job)
                    if last:
                        end_back[s] = n
                    if s == DIAG_SLOT and flog is not None and valid and not last \
                            and flog.fail(job.mem, job.plan[index], bits):
                        # the log stops the slot two cycles after the lookup
                        stop_at = n + FAIL_TO_AFAIL + 1
                        hold = Hold(stop_at - job.start - START_TO_SELECT - job.gap)
                        if hold.index > job.items:
                            hold.action = "ignore"
                        hold.stop = stop_at
                        job.holds.append(hold)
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

    async def read_log(self, flog):
        """Read every entry of the fail log and compare it with the model."""
        dut = self.dut
        assert dut.flog_count.value == len(flog.entries), \
            f"fail log count {int(dut.flog_count.value)}, expected {len(flog.entries)}"
        assert dut.flog_dropped.value == flog.dropped, \
            f"fail log dropped {int(dut.flog_dropped.value)}, expected {flog.dropped}"
        # one read answers in the next cycle only
        dut.flog_rd_req.value = 1
        dut.flog_rd_entry.value = 0
        await FallingEdge(dut.clk)
        dut.flog_rd_req.value = 0
        assert int(dut.flog_rd_valid.value) == 1, "no fail log answer"
        await FallingEdge(dut.clk)
        self.cycle += 2
        assert int(dut.flog_rd_valid.value) == 0, "fail log answer held"
        # back-to-back reads, one answer per cycle
        got = []
        for entry in range(FLOG_DEPTH):
            dut.flog_rd_req.value = 1
            dut.flog_rd_entry.value = entry
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert int(dut.flog_rd_valid.value) == 1, f"no answer for entry {entry}"
            value = dut.flog_rd_data.value.to_unsigned()
            got.append(decode_flog_entry(value) if value else None)
        dut.flog_rd_req.value = 0
        want = list(flog.entries) + [None] * (FLOG_DEPTH - len(flog.entries))
        for entry, (g, w) in enumerate(zip(got, want)):
            assert g == w, f"fail log entry {entry}: {g} != {w}"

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
            ("row_twist", job.geom.row_twist, 1), ("distance", job.distance, 3),
            ("read_lat", job.read_lat, 2),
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
    """Expected lane words from SELECT to END, by cycle. A held item goes out
    in the cycle after the resume, and an abort or halt of a held slot
    replaces the item of that cycle by END."""
    issue = expand(program, job.geom)
    items = {}
    holds = {h.index: h for h in job.holds if h.stop is not None and h.action != "ignore"}
    cycle = job.start
    end = None
    for index in range(len(issue) + 1):
        cycle += 1
        hold = holds.get(index)
        if hold is not None:
            assert hold.stop == cycle, f"stop at {hold.stop}, item {index} due at {cycle}"
            if hold.action != "resume":
                end = hold.leave + 1
                break
            cycle = hold.leave + 1
        if index == len(issue):
            end = cycle + 1
        else:
            items[cycle + 1] = issue[index]
    if stop is not None:
        end = min(end, max(stop, job.start + START_TO_SELECT) + 1)
    lanes = {c: None for c in range(job.start + 1, end)}
    lanes[job.start + START_TO_SELECT] = ("select", job.mem)
    tag = 0
    for cycle, item in sorted(items.items()):
        if cycle >= end:
            break
        if item is not None:
            lanes[cycle] = ("op", item, tag)
            tag = (tag + 1) % TAG_MOD
    lanes[end] = ("end", tag)
    return lanes, [i for i in issue if i is not None]


def expected_stopped(job):
    """Cycles with STOPPED high: from the drain after each stop to the cycle
    that resumes, aborts or halts."""
    cycles = set()
    for hold in job.holds:
        if hold.action == "ignore":
            assert hold.stopped is None, f"stop after END taken at {hold.stop}"
            continue
        first = hold.stop + drain(job.distance, job.read_lat)
        if hold.leave < first:
            assert hold.stopped is None, f"STOPPED at {hold.stopped} during the drain"
            continue
        assert hold.stopped == first, f"STOPPED at {hold.stopped}, expected {first}"
        cycles |= set(range(first, hold.leave + 1))
    return cycles


def stop_cycle(job, aborts, halts, slot):
    cands = [a for a in aborts if a >= job.start]
    if slot in halts:
        cands.append(max(halts[slot], job.start + START_TO_SELECT))
    cands = [c for c in cands if c <= (job.end or 1 << 30)]
    return min(cands) if cands else None


def check(log, jobs, program, aborts=(), halts=None, flog=None):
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

    # diagnosis stop of slot 0: every result is back before STOPPED
    want_stopped = set()
    for job in jobs.get(DIAG_SLOT, []):
        want_stopped |= expected_stopped(job)
    assert log["stopped"] == want_stopped, \
        f"STOPPED {sorted(log['stopped'])} != {sorted(want_stopped)}"
    late = sorted(set(log["afail"][DIAG_SLOT]) & log["stopped"])
    assert not late, f"attributed fails while stopped at {late}"

    # fail log stops and the entries read while stopped
    rises = {c for c in log["flog_stop"] if c - 1 not in log["flog_stop"]}
    want_rises = set()
    if flog is not None:
        want_rises = {h.stop for job in jobs.get(DIAG_SLOT, []) for h in job.holds}
    assert rises == want_rises, f"fail log stop at {sorted(rises)}, expected {sorted(want_rises)}"
    for cycle, want, got in log["flog_reads"]:
        assert got == want, f"fail log read at {cycle}: {got} != {want}"


async def run_and_check(bench, program, jobs, aborts=(), halts=None, bogus=(), flog=None):
    await bench.load(program)
    log = await bench.run(jobs, aborts=aborts, halts=halts, bogus=bogus, flog=flog)
    check(log, jobs, bench.program, aborts=aborts, halts=halts, flog=flog)
    if flog is not None:
        await bench.read_log(flog)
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
async def test_store_masked_write(dut):
    """A write with some byte strobes low keeps those bytes of the stored
    word, and the readback follows the address one cycle later."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(2)
    ctrl_bits = 0x00FF07FF
    stored = {}
    for elem in range(NUM_ELEMS):
        for word in (0, 1):
            value = rng.getrandbits(32)
            dut.uc_we.value = 1
            dut.uc_elem.value = elem
            dut.uc_word.value = word
            dut.uc_wdata.value = value
            dut.uc_strb.value = 0xF
            await FallingEdge(dut.clk)
            stored[elem, word] = value if word == 0 else value & ctrl_bits
    for _ in range(4 * NUM_ELEMS):
        elem = rng.randrange(NUM_ELEMS)
        word = rng.randrange(2)
        value = rng.getrandbits(32)
        strb = rng.randrange(16)
        mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        dut.uc_we.value = 1
        dut.uc_elem.value = elem
        dut.uc_word.value = word
        dut.uc_wdata.value = value
        dut.uc_strb.value = strb
        await FallingEdge(dut.clk)
        merged = (stored[elem, word] & ~mask) | (value & mask)
        stored[elem, word] = merged if word == 0 else merged & ctrl_bits
        dut.uc_we.value = 0
        await FallingEdge(dut.clk)
        got = dut.uc_rdata.value.to_unsigned()
        assert got == stored[elem, word], \
            f"e{elem} w{word} strobes {strb:#x}: {got:#x} != {stored[elem, word]:#x}"
    dut.uc_strb.value = 0xF
    for (elem, word), want in stored.items():
        dut.uc_elem.value = elem
        dut.uc_word.value = word
        await FallingEdge(dut.clk)
        got = dut.uc_rdata.value.to_unsigned()
        assert got == want, f"store e{elem} w{word}: {got:#x} != {want:#x}"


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


@cocotb.test()
async def test_table_ready(dut):
    """A start in the first cycle with uc_ready high runs the new program."""
    bench = Bench(dut)
    await bench.reset()
    geoms = [Geometry(rows=1), Geometry(rows=2, mux_log2=1), Geometry(rows=3)]
    jobs = {s: [Job(g, mem=s, fail_rate=0.2, delay=(4, 12), seed=s)] for s, g in enumerate(geoms)}
    await run_and_check(bench, march("March C"), jobs)
    # element 0 is written last, so every table stage changes with that write
    program = [
        Element(pause=0),
        Element(ops=[(0, 1), (1, 0)], down=True, col_fast=True, bg=BG_CHECKER,
                loop_en=True, loop_to=1, loop_count=1),
        Element(pause=2),
        Element(ops=[(1, 1)], last=True),
    ]
    await bench.load(program, readback=False, reverse=True)
    jobs = {s: [Job(g, mem=8 + s, fail_rate=0.2, delay=(4, 12), seed=s)] for s, g in enumerate(geoms)}
    log = await bench.run(jobs)
    check(log, jobs, bench.program)
    starts = {job.start for (job,) in jobs.values()}
    assert starts == {min(starts)}, f"starts {starts}"
    waits = [c for c in range(min(log["lane"][0]), min(starts))]
    assert len(waits) == TABLE_SETTLE, f"started {len(waits)} cycles after the last write"


# =============================================================================
# Diagnosis stop and resume
# =============================================================================
def diag_job(geom, holds, distance=6, read_lat=3, fail_rate=0.3, seed=1):
    trip = round_trip(distance, read_lat)
    return Job(geom, mem=0x42, fail_rate=fail_rate, delay=(max(4, trip - 6), trip), seed=seed,
               distance=distance, read_lat=read_lat, holds=holds)


def index_of(program, geom, elem, op=0, loop=0, offset=0):
    """Issue index of an operation, or of a pause cycle with offset."""
    for index, item in enumerate(expand(program, geom)):
        if item is not None and (item.elem, item.op, item.loop) == (elem, op, loop):
            return index + offset
    raise ValueError("no such operation")


@cocotb.test()
async def test_stop_resume_points(dut):
    """Stops at an element boundary, a direction reversal, inside a loop and
    in a pause resume with the exact sequence, tags and attribution."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March C")
    geom = Geometry(rows=4, mux_log2=1, row_mask=1, col_mask=1)
    holds = [Hold(index_of(program, geom, 2)), Hold(index_of(program, geom, 4), wait=0),
             Hold(index_of(program, geom, 4) + 5, wait=7)]
    jobs = {DIAG_SLOT: [diag_job(geom, holds)]}
    await run_and_check(bench, program, jobs)

    # inside the second pass of a loop and in the middle of a pause
    program = [
        Element(ops=[(1, 0)]),
        Element(ops=[(0, 0), (1, 1)], loop_en=False),
        Element(pause=12),
        Element(ops=[(0, 1), (1, 0)], down=True, loop_en=True, loop_to=1, loop_count=2),
        Element(ops=[(0, 0)], last=True),
    ]
    geom = Geometry(rows=5, mux_log2=1)
    pause = index_of(program, geom, 3) - 12
    holds = [Hold(index_of(program, geom, 1, op=1, loop=1) + 4), Hold(pause + 7, wait=1),
             Hold(index_of(program, geom, 3, loop=2) - 1, wait=2)]
    jobs = {DIAG_SLOT: [diag_job(geom, holds, distance=2, read_lat=1, seed=2)]}
    await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_stop_every_item(dut):
    """A stop before every issue cycle of a short program with loops, pauses
    and one-cycle elements, including the END cycle."""
    bench = Bench(dut)
    await bench.reset()
    program = [
        Element(ops=[(1, 0)]),
        Element(pause=0),
        Element(ops=[(0, 0)], down=True),
        Element(pause=2, loop_en=True, loop_to=1, loop_count=1),
        Element(ops=[(0, 0), (1, 1)], col_fast=True),
        Element(pause=0, loop_en=True, loop_to=4, loop_count=1),
        Element(ops=[(0, 1)], down=True, last=True),
    ]
    await bench.load(program)
    for geom, distance, read_lat in ((Geometry(rows=1), 0, 1), (Geometry(rows=2), 3, 2)):
        count = len(expand(program, geom))
        for index in range(count + 1):
            jobs = {DIAG_SLOT: [diag_job(geom, [Hold(index, wait=index % 3)], distance=distance,
                                         read_lat=read_lat, seed=index)]}
            log = await bench.run(jobs)
            check(log, jobs, bench.program)


@cocotb.test()
async def test_stop_end(dut):
    """Abort and halt of a stopped or draining slot send END. A stop after
    END is ignored, and a stop in the first operation cycle holds before it."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March X")
    geom = Geometry(rows=6, mux_log2=1)
    count = len(expand(program, geom))
    cases = [
        [Hold(20, action="abort", wait=4)],
        [Hold(9), Hold(31, action="halt", wait=0)],
        [Hold(count + 1, action="ignore")],
        [Hold(count + 2, action="ignore")],
        [Hold(0, wait=2), Hold(1, wait=0)],
        [Hold(14, action="abort", wait=5, early=True)],
        [Hold(25, action="halt", wait=0, early=True)],
    ]
    for number, holds in enumerate(cases):
        jobs = {DIAG_SLOT: [diag_job(geom, holds, distance=number % 7, read_lat=1 + number % 3,
                                     seed=number)]}
        await run_and_check(bench, program, jobs)


@cocotb.test()
async def test_stop_other_slots(dut):
    """A stopped slot 0 leaves the other slots running, and back-to-back
    memories on slot 0 each restart the stop."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March Y")
    jobs = {DIAG_SLOT: [diag_job(Geometry(rows=7), [Hold(11), Hold(30, wait=5)], seed=3),
                        diag_job(Geometry(rows=3, mux_log2=2), [Hold(2, wait=1)], distance=1,
                                 read_lat=2, seed=4)]}
    for s in range(1, NUM_SLOTS):
        jobs[s] = [Job(GEOMETRIES[s], mem=s, fail_rate=0.1, delay=(4, 30), seed=20 + s)]
    await run_and_check(bench, program, jobs)


def pause_loop(loop_to, loop_count, last=False):
    """A looping pause of length zero."""
    return Element(pause=0, loop_en=True, loop_to=loop_to, loop_count=loop_count, last=last)


@cocotb.test()
async def test_zero_pause_chain(dut):
    """uc_program_ok is low exactly for programs in which a looping
    zero-length pause reaches another one, and the allowed programs around
    that rule run without a gap between one-cycle elements."""
    bench = Bench(dut)
    await bench.reset()
    refused = [
        # successor, directly and through a transparent pause
        [Element(ops=[(1, 0)]), pause_loop(1, 2), pause_loop(2, 1),
         Element(ops=[(0, 0)], down=True, last=True)],
        [Element(ops=[(1, 0)]), Element(ops=[(0, 0)], down=True), pause_loop(2, 1),
         Element(pause=0), pause_loop(4, 0), Element(ops=[(0, 0)], last=True)],
        # loop target, directly and through a transparent pause
        [Element(ops=[(1, 0)]), pause_loop(1, 1), Element(ops=[(0, 0)], down=True),
         pause_loop(1, 2), Element(ops=[(0, 0)], last=True)],
        [Element(ops=[(1, 0)]), Element(pause=0), pause_loop(1, 1),
         Element(ops=[(0, 0)], down=True), pause_loop(1, 1), Element(ops=[(0, 0)], last=True)],
        # at the start, and at the end of a program without last
        [pause_loop(0, 1), pause_loop(1, 2), Element(ops=[(1, 0)], last=True)],
        [Element(ops=[(1, 0)]) for _ in range(NUM_ELEMS - 2)]
        + [pause_loop(14, 1), pause_loop(13, 1)],
    ]
    allowed = [
        # a single looping zero-length pause
        [Element(ops=[(1, 0)]), Element(ops=[(0, 0)], down=True), pause_loop(1, 2),
         Element(ops=[(0, 0)], last=True)],
        # loops to themselves, directly, clamped and through a transparent pause
        [Element(ops=[(1, 0)]), pause_loop(1, 2), Element(ops=[(0, 0)], down=True),
         pause_loop(15, 1), Element(ops=[(0, 0)], last=True)],
        [Element(pause=0), pause_loop(0, 2), Element(ops=[(1, 1)]), Element(pause=0),
         pause_loop(3, 1), Element(ops=[(0, 1)], down=True), Element(ops=[(0, 1)], last=True)],
        # looping zero-length pauses after the last element
        [Element(ops=[(1, 0)]), Element(ops=[(0, 0)], down=True), pause_loop(1, 1, last=True),
         pause_loop(3, 1), pause_loop(2, 2), Element(pause=0), pause_loop(6, 0)],
        [Element(ops=[(1, 0)]), pause_loop(1, 1), Element(pause=0, last=True), pause_loop(3, 2),
         pause_loop(0, 1)],
    ]
    for program in refused:
        assert chained_zero_loops(program), "the model allows a chained program"
        await bench.load(program)
    geoms = [Geometry(rows=1), Geometry(rows=1, mux_log2=1), Geometry(rows=2)]
    for number, program in enumerate(allowed):
        assert not chained_zero_loops(program), "the model refuses an allowed program"
        jobs = {s: [Job(g, mem=s, fail_rate=0.3, delay=(4, 12), seed=number * 4 + s)]
                for s, g in enumerate(geoms)}
        await run_and_check(bench, program, jobs)
        for (job,) in jobs.values():
            assert job.end - job.start - START_TO_OP == len(expand(program, job.geom))
        # the flag falls again when a chained program follows
        await bench.load(refused[number])


@cocotb.test()
async def test_ready_next(dut):
    """uc_ready_next rises exactly one cycle ahead of uc_ready after every
    store write, and uc_program_ok is already final when it rises."""
    bench = Bench(dut)
    await bench.reset()
    chained = [Element(ops=[(1, 0)]), pause_loop(1, 2), pause_loop(2, 1),
               Element(ops=[(0, 0)], down=True, last=True)]
    programs = [march("March C"), chained, march("MATS+"), chained]
    for program in programs:
        await bench.load(program, readback=False)
        want_ok = int(not chained_zero_loops(padded(program)))
        trace = []
        for _ in range(TABLE_SETTLE + 2):
            trace.append((int(dut.uc_ready_next.value), int(dut.uc_ready.value),
                          int(dut.uc_program_ok.value)))
            await FallingEdge(dut.clk)
        # the trace starts in the cycle after the last write
        want = [(int(n >= TABLE_SETTLE - 1), int(n >= TABLE_SETTLE)) for n in range(len(trace))]
        assert [t[:2] for t in trace] == want, f"ready_next, ready: {trace}"
        oks = {ok for ready_next, _, ok in trace if ready_next}
        assert oks == {want_ok}, f"program_ok {oks} while ready_next, model {want_ok}"


# =============================================================================
# Fail log
# =============================================================================
@cocotb.test()
async def test_flog_stop_resume(dut):
    """The log stops slot 0 on the STOP_N-th fail, holds every fail of the
    drain, reads back in arrival order and restarts at every resume."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March C")
    for number, (stop_n, geom) in enumerate(((5, Geometry(rows=8, mux_log2=1, row_mask=2)),
                                              (1, Geometry(rows=6, mux_log2=1)),
                                              (17, Geometry(rows=16, mux_log2=2, col_mask=1)))):
        flog = FlogModel(stop_n)
        job = diag_job(geom, [], distance=number * 3, read_lat=1 + number, fail_rate=0.3,
                       seed=40 + number)
        job.mem = 0x80 + number
        await run_and_check(bench, program, {DIAG_SLOT: [job]}, flog=flog)
        assert sum(h.action == "resume" for h in job.holds) >= 2, "too few stops"


@cocotb.test()
async def test_flog_limits(dut):
    """STOP_N above 96 stops at the 96th fail, STOP_N of zero never stops and
    a full log counts drops. The log keeps the fails of every memory of a
    run, and the stop count restarts with each memory."""
    bench = Bench(dut)
    await bench.reset()
    program = march("March SS")
    geom = Geometry(rows=12, mux_log2=1)
    flog = FlogModel(200)
    job = diag_job(geom, [], fail_rate=0.6, seed=50)
    await run_and_check(bench, program, {DIAG_SLOT: [job]}, flog=flog)
    assert job.holds and job.holds[0].stop is not None

    flog = FlogModel(0)
    job = diag_job(geom, [], fail_rate=0.6, seed=51)
    await run_and_check(bench, program, {DIAG_SLOT: [job]}, flog=flog)
    assert flog.dropped > 0 and not job.holds

    flog = FlogModel(40)
    jobs = {DIAG_SLOT: [diag_job(Geometry(rows=40), [], fail_rate=0.5, seed=52),
                        diag_job(Geometry(rows=20, mux_log2=1), [], distance=2, read_lat=2,
                                 fail_rate=0.5, seed=53)]}
    jobs[DIAG_SLOT][1].mem = 0x17
    await run_and_check(bench, march("March X"), jobs, flog=flog)
    for job in jobs[DIAG_SLOT]:
        assert any(h.action == "resume" for h in job.holds), "memory never stopped"


# =============================================================================
# Runner
# =============================================================================
def run_bench(test_filter, macros=False):
    """macros builds the RAM wrappers on the platform macro models."""
    import sys

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    sys.path.insert(0, str(root / "dv" / "tests"))
    import hmb_env

    sources = [root / "rtl/pkg/hmb_pkg.sv", root / "rtl/build/test/hmb_build_pkg.sv"]
    for flist in ("rtl/if/if.f", "rtl/common/common.f", "rtl/agen/agen.f", "rtl/seq/seq.f",
                  "rtl/flog/flog.f", "rtl/agen/agen_sva.f", "rtl/seq/seq_sva.f",
                  "rtl/flog/flog_sva.f"):
        for line in (root / flist).read_text().split():
            sources.append(root / line)
    sources.append(here / "hmb_seq_tb.sv")
    name = "unit_seq"
    defines = []
    if macros:
        name = "unit_seq_macros"
        defines = ["-DHMB_RAM_MACROS"]
        sources += [root / line for line in (root / "rtl/common/macros.f").read_text().split()]
    hmb_env.sim_build(
        name, "hmb_seq_tb", sources, public=True, timescale=None,
        args=["--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL",
              "--x-assign", "unique", "--x-initial", "unique"] + defines)
    label = os.environ.get("PYTEST_CURRENT_TEST", "all").split("::")[-1].split()[0]
    total, failed = hmb_env.sim_run(
        name, "hmb_seq_tb", "test_seq", label=label, plusargs=["+verilator+rand+reset+2"],
        extra_env={} if test_filter is None else {"COCOTB_TEST_FILTER": test_filter})
    assert total > 0 and failed == 0, "%d of %d cocotb tests failed\n%s" % (
        failed, total, hmb_env.failure_text(hmb_env.sim_log(name, label)))


def test_seq():
    run_bench(r"^(?!.*\.test_zero_pause_chain$)")


def test_seq_zero_pause_chain():
    run_bench(r"\.test_zero_pause_chain$")


# The tag history and the fail log sit in register file macros in this build.
def test_seq_ram_macros():
    run_bench(r"^(?!.*\.test_zero_pause_chain$)", macros=True)
