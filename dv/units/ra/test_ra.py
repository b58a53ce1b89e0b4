# =============================================================================
# test_ra.py : RA1 slices with the RA2 solver
# =============================================================================

import importlib.util
import os
import pathlib
import random
import sys

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = pathlib.Path(os.environ.get("HMB_BUILD", ROOT / "build")) / "ra"
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(HERE))

from hmb_model import Descriptor, expand, load_program  # noqa: E402
from hmb_model.memory import FaultyMemory  # noqa: E402
from hmb_model.ra import check_cover, normalized_repair_rate, repair_rate, solve  # noqa: E402
from hmb_model.rounds import free_spares  # noqa: E402
from hmb_model.workload import fault_maps  # noqa: E402

# =============================================================================
# Bench build table
# =============================================================================
# The bench uses its own descriptor table, so that eight slots can run
# workload maps (256 rows by 64 IOs) on distinct collars at once.
# fields: rows, mux_log2, width, read_lat, distance, spare_rows, spare_cols,
#         row_mask, col_mask, row_twist, weight, chain
WORKLOAD = list(range(0, 8))
SMALL = list(range(8, 24))
WIDE = 24
DEEP = 29
KWORD = 30
NO_ROWS = 31

COLLARS = (
    [(256, 0, 64, 1, 0, 4, 4, 0, 0, 0, 8, c % 4) for c in WORKLOAD]
    + [(16, 0, 16, 1, 0, 4, 4, 0, 0, 0, 4, c % 4) for c in SMALL]
    + [
        (32, 1, 144, 1, 0, 4, 4, 0, 0, 0, 40, 0),
        (20, 2, 32, 3, 0, 2, 2, 0, 0, 0, 20, 1),
        (40, 0, 20, 3, 0, 1, 3, 0, 0, 0, 8, 2),
        (24, 2, 12, 2, 0, 3, 1, 0, 0, 0, 8, 3),
        (48, 2, 40, 2, 0, 4, 2, 0, 0, 0, 16, 0),
        (16384, 0, 8, 1, 0, 4, 4, 0, 0, 0, 8, 1),
        (64, 4, 32, 1, 0, 4, 4, 0, 0, 0, 8, 2),
        (8, 0, 4, 1, 0, 0, 2, 0, 0, 0, 4, 3),
    ]
)

BENCH = dict(slots=8, fanout=4, branch=[0] * 8, fuse_records=256, collars=COLLARS)
DESCS = [Descriptor(*collar) for collar in COLLARS]
NUM_SLOTS = BENCH["slots"]

# =============================================================================
# Word formats
# =============================================================================
AFAIL_W = 1 + 1 + 14 + 4 + 4 + 3 + 8 + 144
SPARE_W = 17
MODE_TEST, MODE_REPAIR, MODE_RETEST = 0, 1, 2
PASS, FAIL, REPAIRED, IRREPARABLE = 2, 3, 4, 5
STATUS_NAME = {0: "NOT_TESTED", 1: "TESTING", 2: "PASS", 3: "FAIL", 4: "REPAIRED",
               5: "IRREPARABLE", 6: "SKIPPED"}

ROUND_TRIP = 12
REPORT_LIMIT = 1024
TIMEOUT = 20000
SETTLE = 8
QUEUE_WINDOW = 64
NRR_TARGET = 0.999


def pack_fail(row=0, col=0, elem=0, op=0, loop=0, bits=0, last=False):
    return (1 << 178 | int(last) << 177 | row << 163 | col << 159 | elem << 155
            | op << 152 | loop << 144 | bits)


END_WORD = pack_fail(last=True)


def spare_field(valid, addr, fused=False, fresh=False):
    return int(valid) << 16 | int(fused) << 15 | int(fresh) << 14 | addr


def pack_word(rows=(), cols=(), fused=True, fresh=False):
    """Word with valid spares at the given indexes: rows/cols map index to address."""
    word = 0
    for index, addr in dict(rows).items():
        word |= spare_field(True, addr, fused, fresh) << (SPARE_W * index)
    for index, addr in dict(cols).items():
        word |= spare_field(True, addr, fused, fresh) << (SPARE_W * (4 + index))
    return word


def unpack_word(word):
    fields = []
    for index in range(8):
        value = word >> (SPARE_W * index) & ((1 << SPARE_W) - 1)
        fields.append(dict(valid=value >> 16 & 1, fused=value >> 15 & 1,
                           fresh=value >> 14 & 1, addr=value & 0x3FFF))
    return fields[:4], fields[4:]


def bits_of(ios):
    mask = 0
    for io in ios:
        mask |= 1 << io
    return mask


# =============================================================================
# Jobs
# =============================================================================
class Job:
    """One memory on one slot: its fail words, END and the expected result."""

    def __init__(self, name, mem, items, end, mode=MODE_REPAIR, preload=0,
                 rows_avail=None, cols_avail=None, stop_on_halt=False, must_rows=(),
                 must_cols=()):
        desc = DESCS[mem]
        rows, cols = unpack_word(preload)
        self.name = name
        self.mem = mem
        self.desc = desc
        self.items = sorted(items)
        self.end = end
        self.mode = mode
        self.preload = preload
        self.free_rows = free_spares(desc.spare_rows, [i for i in range(4) if rows[i]["valid"]])
        self.free_cols = free_spares(desc.spare_cols, [j for j in range(4) if cols[j]["valid"]])
        self.rows_avail = len(self.free_rows) if rows_avail is None else rows_avail
        self.cols_avail = len(self.free_cols) if cols_avail is None else cols_avail
        self.stop_on_halt = stop_on_halt
        self.must_rows = list(must_rows)
        self.must_cols = list(must_cols)
        self.cells = set()
        for _, row, _, _, _, _, bits in self.items:
            self.cells.update((row, io) for io in range(desc.width) if bits >> io & 1)
        assert not self.items or self.items[0][0] >= 2 and self.items[-1][0] < end

        self.start = None
        self.fed = 0
        self.end_cycle = None
        self.last_fail_cycle = None
        self.halt_cycle = None
        self.released = []
        self.reports = []
        self.writes = []
        self.final = None
        self.settle = None

    def describe(self):
        return "%s (mem %d, mode %d, spares left %d/%d, cells %s)" % (
            self.name, self.mem, self.mode, self.rows_avail, self.cols_avail,
            sorted(self.cells) if len(self.cells) <= 12 else "%d cells" % len(self.cells))


def job_from_cells(name, mem, cells, rng, first=4, repeats=1, gap=2, split=True, **options):
    """Fail words for a cell set: one word per row and column-mux position."""
    desc = DESCS[mem]
    by_row = {}
    for row, io in cells:
        by_row.setdefault(row, []).append(io)
    words = []
    for row, ios in by_row.items():
        if split and desc.mux > 1 and len(ios) > 1 and rng.random() < 0.5:
            cut = rng.randint(1, len(ios) - 1)
            parts = [ios[:cut], ios[cut:]]
        else:
            parts = [ios]
        for part in parts:
            col = rng.randrange(desc.mux)
            for _ in range(rng.randint(1, repeats)):
                words.append((row, col, bits_of(part)))
    rng.shuffle(words)
    items = []
    offset = first
    for row, col, bits in words:
        items.append((offset, row, col, rng.randrange(16), rng.randrange(8),
                      rng.randrange(4), bits))
        offset += 1 + rng.randrange(gap + 1)
    return Job(name, mem, items, offset + rng.randrange(gap + 1), **options)


def job_from_words(name, mem, words, first=4, end_gap=1, **options):
    """Directed job: words are (row, bits) or (row, col, bits), one per cycle."""
    items = []
    offset = first
    for word in words:
        row, col, bits = word if len(word) == 3 else (word[0], 0, word[1])
        items.append((offset, row, col, 1, 0, 0, bits))
        offset += 1
    return Job(name, mem, items, offset - 1 + end_gap, **options)


def job_from_march(name, mem, faults, key="march_c", first=6, **options):
    """Fails of a faulty memory under a march, at their round-trip offsets."""
    desc = DESCS[mem]
    program = load_program(key)
    ops = expand(program, desc)
    fails = FaultyMemory(desc, faults).run(program, ops=ops)
    items = [(first + fail.cycle + ROUND_TRIP, fail.row, fail.col, fail.elem, fail.op,
              fail.loop, fail.bits) for fail in fails]
    return Job(name, mem, items, first + ops[-1].cycle + ROUND_TRIP + 1, **options)


# =============================================================================
# Bench
# =============================================================================
class RaBench:
    def __init__(self, dut, seed=1, stall=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.stall = stall
        self.cycle = 0
        self.slots = [None] * NUM_SLOTS
        self.queue = []
        self.done = []
        self.active = {}
        self.mirror = {}
        self.errors = []
        self.fails_value = None
        self.released_value = 0
        self.start_value = 0
        self.bd_busy = False
        self.fields = dict(mem=[0] * NUM_SLOTS, mode=[0] * NUM_SLOTS,
                           rows=[0] * NUM_SLOTS, cols=[0] * NUM_SLOTS)

    def error(self, text):
        self.errors.append(text)
        self.dut._log.error(text)

    async def reset(self, clock=True):
        dut = self.dut
        if clock:
            Clock(dut.clk, 2, unit="ns").start()
        for name in ("start", "mem", "mode", "rows_avail", "cols_avail", "sched_abort",
                     "abort_stop_en", "report_abort", "fails", "rrf_stall", "bd_we", "bd_addr",
                     "bd_wdata"):
            getattr(dut, name).value = 0
        dut.rrf_rd_lat.value = 2
        dut.rst_n.value = 0
        self.mirror = {mem: 0 for mem in range(256)}
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # =========================================================================
    # Run loop
    # =========================================================================
    # Inputs are written at the falling edge and outputs read after them in the
    # same time step, so combinational outputs (the RRF grant) see this cycle's
    # inputs.
    async def run(self, jobs, limit=2_000_000):
        dut = self.dut
        self.queue.extend(jobs)
        target = len(self.done) + len(jobs)
        first = self.cycle
        while len(self.done) < target:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle - first > limit:
                self.error("run limit of %d cycles reached with %d memories open"
                           % (limit, target - len(self.done)))
                break
            self._drive()
            await ReadOnly()
            self._sample()
        await FallingEdge(dut.clk)
        dut.fails.value = 0
        dut.start.value = 0
        dut.bd_we.value = 0
        self.fails_value = 0
        return self.done

    def _sample(self):
        dut = self.dut
        if int(dut.report_valid.value):
            mem = int(dut.report_mem.value)
            status = int(dut.report_status.value)
            job = self.active.get(mem)
            if job is None:
                self.error("report for mem %d (%s) at cycle %d with no memory in flight"
                           % (mem, STATUS_NAME.get(status, status), self.cycle))
            else:
                job.reports.append((self.cycle, status))

        # released may be a pulse or a level, so its rising edges are counted
        released = int(dut.released.value)
        rising = released & ~self.released_value
        self.released_value = released
        halt = int(dut.halt.value)
        for slot, job in enumerate(self.slots):
            if job is None:
                if rising >> slot & 1:
                    self.error("released on idle slot %d at cycle %d" % (slot, self.cycle))
                continue
            if rising >> slot & 1:
                job.released.append(self.cycle)
            # the start is seen at the edge that ends its cycle
            if halt >> slot & 1 and job.halt_cycle is None and job.start is not None \
                    and self.cycle > job.start:
                job.halt_cycle = self.cycle

        if int(dut.rrf_gnt.value):
            addr = int(dut.rrf_addr.value)
            job = self.active.get(addr)
            if int(dut.rrf_we.value):
                data = int(dut.rrf_wdata.value)
                self.mirror[addr] = data
                if job is None:
                    self.error("RRF write to mem %d at cycle %d with no memory in flight"
                               % (addr, self.cycle))
                else:
                    job.writes.append((self.cycle, data))

    def _drive(self):
        dut = self.dut
        fails = 0
        starts = 0
        preload = None
        changed = False

        # finished memories
        for mem, job in list(self.active.items()):
            if job.end_cycle is None:
                continue
            waited = self.cycle - job.end_cycle
            if job.settle is None and ((job.reports and job.released) or waited > TIMEOUT):
                job.settle = self.cycle + SETTLE
            if job.settle is not None and self.cycle >= job.settle:
                job.final = self.mirror[mem]
                del self.active[mem]
                self.done.append(job)
                self.check(job)

        for slot in range(NUM_SLOTS):
            job = self.slots[slot]
            if job is not None and job.end_cycle is not None:
                if job.released or self.cycle - job.end_cycle > TIMEOUT:
                    self.slots[slot] = None
                    job = None

            if job is None:
                if preload is not None:
                    continue
                job = self._next_job()
                if job is None:
                    continue
                # preload the RRF word in this cycle and start in the next
                preload = job
                self.mirror[job.mem] = job.preload
                self.active[job.mem] = job
                self.slots[slot] = job
                job.start = self.cycle + 1
                continue

            offset = self.cycle - job.start
            if offset == 0:
                starts |= 1 << slot
                self.fields["mem"][slot] = job.mem
                self.fields["mode"][slot] = job.mode
                self.fields["rows"][slot] = job.rows_avail
                self.fields["cols"][slot] = job.cols_avail
                changed = True
            if job.end_cycle is not None:
                continue
            if job.stop_on_halt and job.halt_cycle is not None:
                cut = job.halt_cycle - job.start + ROUND_TRIP
                job.items = [item for item in job.items if item[0] <= cut]
                job.end = min(job.end, max(cut, offset) + 1)
            while job.fed < len(job.items) and job.items[job.fed][0] < offset:
                job.fed += 1
            if job.fed < len(job.items) and job.items[job.fed][0] == offset:
                _, row, col, elem, op, loop, bits = job.items[job.fed]
                fails |= pack_fail(row, col, elem, op, loop, bits) << (slot * AFAIL_W)
                job.last_fail_cycle = self.cycle
                job.fed += 1
            elif offset >= job.end:
                fails |= END_WORD << (slot * AFAIL_W)
                job.end_cycle = self.cycle

        if preload is not None:
            dut.bd_we.value = 1
            dut.bd_addr.value = preload.mem
            dut.bd_wdata.value = preload.preload
            self.bd_busy = True
        elif self.bd_busy:
            dut.bd_we.value = 0
            self.bd_busy = False
        if starts or self.start_value:
            dut.start.value = starts
            self.start_value = starts
        if changed:
            dut.mem.value = sum(value << (8 * s) for s, value in enumerate(self.fields["mem"]))
            dut.mode.value = sum(value << (2 * s) for s, value in enumerate(self.fields["mode"]))
            dut.rows_avail.value = sum(v << (3 * s) for s, v in enumerate(self.fields["rows"]))
            dut.cols_avail.value = sum(v << (3 * s) for s, v in enumerate(self.fields["cols"]))
        if fails != self.fails_value:
            dut.fails.value = fails
            self.fails_value = fails
        if self.stall:
            dut.rrf_stall.value = int(self.rng.random() < self.stall)

    def _next_job(self):
        # a short window keeps the scan cheap when every memory is in flight
        for index, job in enumerate(self.queue[:QUEUE_WINDOW]):
            if job.mem not in self.active:
                return self.queue.pop(index)
        return None

    # =========================================================================
    # Checks against the model
    # =========================================================================
    def check(self, job):
        problems = []
        if len(job.reports) != 1:
            problems.append("%d reports %s" % (len(job.reports), [
                STATUS_NAME.get(status, status) for _, status in job.reports]))
        if len(job.released) != 1:
            problems.append("released %d times" % len(job.released))
        status = job.reports[0][1] if job.reports else None

        old_rows, old_cols = unpack_word(job.preload)
        new_rows, new_cols = unpack_word(job.final)
        added_rows = [i for i in range(4) if new_rows[i]["valid"] and not old_rows[i]["valid"]]
        added_cols = [j for j in range(4) if new_cols[j]["valid"] and not old_cols[j]["valid"]]
        for index in range(4):
            if old_rows[index]["valid"] and new_rows[index] != old_rows[index]:
                problems.append("row spare %d changed" % index)
            if old_cols[index]["valid"] and new_cols[index] != old_cols[index]:
                problems.append("column spare %d changed" % index)

        solution = None
        if job.mode == MODE_TEST:
            expected = FAIL if job.cells else PASS
        elif not job.cells:
            expected = PASS
        else:
            solution = solve(job.cells, job.rows_avail, job.cols_avail)
            expected = REPAIRED if solution.repairable else IRREPARABLE
        allowed = [expected]
        if job.mode == MODE_RETEST and expected == PASS:
            allowed.append(REPAIRED)
        if status not in allowed:
            problems.append("status %s, expected %s" % (
                STATUS_NAME.get(status, status), STATUS_NAME[expected]))

        if expected == REPAIRED and status == REPAIRED:
            rows = [new_rows[i]["addr"] for i in added_rows]
            cols = [new_cols[j]["addr"] for j in added_cols]
            if len(rows) + len(cols) != solution.spares:
                problems.append("%d spares written (rows %s, IOs %s), minimum %d (e.g. rows %s, "
                                "IOs %s)" % (len(rows) + len(cols), rows, cols, solution.spares,
                                             solution.rows, solution.cols))
            if not check_cover(job.cells, rows, cols):
                left = sorted(cell for cell in job.cells
                              if cell[0] not in rows and cell[1] not in cols)
                problems.append("cells left uncovered %s by rows %s, IOs %s" % (left, rows, cols))
            if added_rows != job.free_rows[:len(added_rows)]:
                problems.append("row spares at %s, free from %s" % (added_rows, job.free_rows))
            if added_cols != job.free_cols[:len(added_cols)]:
                problems.append("column spares at %s, free from %s" % (added_cols, job.free_cols))
            # must-repair lines take the first free indexes of their kind
            for index, addr in zip(job.free_rows, job.must_rows):
                if not new_rows[index]["valid"] or new_rows[index]["addr"] != addr:
                    problems.append("must-repair row %d not in row spare %d" % (addr, index))
            for index, addr in zip(job.free_cols, job.must_cols):
                if not new_cols[index]["valid"] or new_cols[index]["addr"] != addr:
                    problems.append("must-repair IO %d not in column spare %d" % (addr, index))
            if len(rows) > job.rows_avail or len(cols) > job.cols_avail:
                problems.append("more spares than left")
            for field in [new_rows[i] for i in added_rows] + [new_cols[j] for j in added_cols]:
                if not field["fresh"] or field["fused"]:
                    problems.append("new spare flags fresh %d fused %d" % (
                        field["fresh"], field["fused"]))
                    break
            if any(row >= job.desc.rows for row in rows) or any(io >= job.desc.width
                                                                for io in cols):
                problems.append("spare address outside the memory")
        elif job.writes and job.mode == MODE_TEST:
            problems.append("RRF written in a TEST run")
        elif added_rows or added_cols:
            problems.append("spares written (rows %s, IOs %s) for a memory not repaired" % (
                [new_rows[i]["addr"] for i in added_rows],
                [new_cols[j]["addr"] for j in added_cols]))

        job.expected = expected
        job.status = status
        job.problems = problems
        if problems:
            self.error("%s: %s" % (job.describe(), "; ".join(problems)))

    def report_latency(self, job):
        if not job.reports:
            return None, None
        cycle = job.reports[0][0]
        from_fail = cycle - job.last_fail_cycle if job.last_fail_cycle is not None else None
        return from_fail, cycle - job.end_cycle


def assert_clean(bench):
    assert not bench.errors, "%d failures:\n%s" % (len(bench.errors), "\n".join(bench.errors))


async def new_bench(dut, seed=1, stall=0.0):
    bench = RaBench(dut, seed, stall)
    await bench.reset()
    return bench


# =============================================================================
# Directed cases
# =============================================================================
@cocotb.test()
async def spare_column_count(dut):
    """A word with as many failing bits as spare columns, and one more."""
    bench = await new_bench(dut)
    four = bits_of([3, 9, 20, 41])
    five = bits_of([3, 9, 20, 41, 60])
    no_rows = pack_word(rows={0: 1, 1: 2, 2: 3, 3: 4})
    jobs = [
        job_from_words("four bits, 4/4", 0, [(10, four)]),
        job_from_words("four bits, 0/4", 1, [(10, four)], preload=no_rows),
        job_from_words("five bits, 4/4", 2, [(10, five)], must_rows=[10]),
        job_from_words("five bits, 0/4", 3, [(10, five)], preload=no_rows),
        job_from_words("four bits, 1/1 after a single cell", 4, [(7, 1 << 50), (10, four)],
                       preload=pack_word(rows={0: 1, 1: 2, 2: 3}, cols={0: 1, 1: 2, 2: 4})),
        job_from_words("four bits repeated, 0/4", 5, [(10, four)] * 6,
                       preload=pack_word(rows={0: 1, 1: 2, 2: 3, 3: 4})),
        job_from_words("one cell repeated, 4/0", 6, [(30, 1 << 7)] * 8,
                       preload=pack_word(cols={0: 1, 1: 2, 2: 3, 3: 4})),
        job_from_words("144-bit word, top IOs", WIDE, [(5, bits_of([143, 140, 128, 100]))]),
        job_from_words("144-bit word, five top IOs", WIDE, [(6, bits_of([143, 142, 141, 139, 71]))],
                       must_rows=[6]),
        job_from_words("every IO of a 144-bit word", WIDE, [(9, 1, (1 << 144) - 1)], must_rows=[9]),
        job_from_words("every IO of a 144-bit word, 0/4", WIDE, [(9, 1, (1 << 144) - 1)],
                       preload=pack_word(rows={0: 1, 1: 2, 2: 3, 3: 4})),
    ]
    await bench.run(jobs)
    assert_clean(bench)


@cocotb.test()
async def must_repair_over_stored_cells(dut):
    """A must-repair row and column that cover cells already stored."""
    bench = await new_bench(dut)
    jobs = [
        job_from_words("row promoted by count", 0, [
            (20, 1 << 2), (20, 1 << 9), (33, 1 << 2), (34, 1 << 9), (20, bits_of([11, 12, 13]))],
            must_rows=[20]),
        job_from_words("row promoted by word", 1, [
            (20, 1 << 2), (21, 1 << 2), (20, 1 << 9), (22, 1 << 9),
            (20, bits_of([11, 12, 13, 14, 15]))], must_rows=[20]),
        job_from_words("column promoted by count", 2, [
            (r, 1 << 17) for r in (3, 8, 12, 40)] + [(3, 1 << 5), (8, 1 << 6), (60, 1 << 17)],
            must_cols=[17]),
        job_from_words("row then column over one cell", 3, [
            (5, bits_of([1, 2, 3, 4, 5])), (6, 1 << 3), (7, 1 << 3), (8, 1 << 3), (9, 1 << 3),
            (10, 1 << 3)], must_rows=[5], must_cols=[3]),
        job_from_words("bits in a must-repair column do not count", 4, [
            (1, 1 << 5), (2, 1 << 5), (50, bits_of([5, 10, 11, 12])),
            (70, bits_of([30, 31, 32, 33]))],
            preload=pack_word(rows={0: 200, 1: 201, 2: 202}), must_rows=[70], must_cols=[5]),
        job_from_words("words in a must-repair row are dropped", 5, [
            (10, bits_of([1, 2, 3, 4, 5])), (10, bits_of([6, 7, 8, 9, 20])), (10, 1 << 40),
            (11, 1 << 40)],
            preload=pack_word(rows={0: 200, 1: 201, 2: 202})),
    ]
    await bench.run(jobs)
    assert_clean(bench)


@cocotb.test()
async def last_fail_before_end(dut):
    """R-5: a fail on the last read just before END, then back-to-back memories."""
    bench = await new_bench(dut)
    jobs = []
    for index, mem in enumerate(SMALL[:8]):
        jobs.append(job_from_words("last read fails", mem, [(index, 1 << (index + 2))], first=40))
    for mem in SMALL[8:16]:
        jobs.append(job_from_words("clean follower", mem, [], first=3))
    jobs.append(job_from_words("fail then END next cycle", WIDE, [(0, 1), (31, 1 << 143)]))
    await bench.run(jobs)
    assert_clean(bench)
    for job in bench.done:
        assert job.items or job.status == PASS


@cocotb.test()
async def dr6_must_repair_drops_cells(dut):
    """R-6: R = C = 1 with (0,3), (1,3), (5,7), and a bit line plus scattered cells."""
    bench = await new_bench(dut)
    one_one = pack_word(rows={0: 9, 1: 10, 2: 11}, cols={0: 12, 1: 13, 2: 14})
    scattered = [(20 + 3 * k, 1 << (30 + 2 * k)) for k in range(7)]
    jobs = [
        job_from_words("R-6 R=C=1", SMALL[0], [(0, 1 << 3), (1, 1 << 3), (5, 1 << 7)],
                       preload=one_one),
        job_from_words("R-6 bit line and seven cells", 0,
                       [(r, 1 << 5) for r in (1, 4, 7, 10, 13)] + scattered, must_cols=[5]),
        job_from_words("R-6 cells first, then bit line", 1,
                       scattered + [(r, 1 << 5) for r in (1, 4, 7, 10, 13)]),
        job_from_words("R-6 eight scattered is irreparable", 2,
                       [(r, 1 << 5) for r in (1, 4, 7, 10, 13)] + scattered + [(90, 1 << 63)]),
    ]
    await bench.run(jobs)
    assert_clean(bench)


@cocotb.test()
async def dr7_full_store_then_promotion(dut):
    """R-7: 32 stored cells, then a fail that promotes a stored row."""
    bench = await new_bench(dut)
    words = []
    for row in range(4):
        words += [(row, 1 << (8 + 4 * row + k)) for k in range(4)]
    for col in range(4):
        words += [(10 + 4 * col + k, 1 << col) for k in range(4)]
    jobs = [
        job_from_words("R-7 row promotion", 0, words + [(0, 1 << 40)], must_rows=[0]),
        job_from_words("R-7 column promotion", 1, words + [(50, 1 << 0)], must_cols=[0]),
        job_from_words("R-7 full store, new cell", 2, words + [(60, 1 << 61)]),
    ]
    await bench.run(jobs)
    assert_clean(bench)


@cocotb.test()
async def extra_entry_published(dut):
    """A word that inserts into the extra entries while the store holds 30 cells."""
    bench = await new_bench(dut)
    # Thirty cells on four columns and four rows, one per word, fill entries
    # 0 to 29. The last word repeats the cells of IOs 0 and 1 on row 10, so
    # its first two ports insert nothing and its third cell goes to entry 32.
    # That cell needs a ninth line.
    words = []
    for col, rows in enumerate([(10, 11, 12, 13), (10, 14, 15, 16), (17, 18, 19, 20),
                                (21, 22, 23, 24)]):
        words += [(row, 1 << col) for row in rows]
    for row in range(3):
        words += [(row, 1 << (8 + 4 * row + k)) for k in range(4)]
    words += [(3, 1 << 40), (3, 1 << 44)]
    last = (10, bits_of([0, 1, 50]))
    jobs = [
        job_from_words("extra entry, ninth line", 0, words + [last]),
        job_from_words("extra entry, cell on a stored row", 1,
                       words + [(3, bits_of([40, 44, 45]))]),
    ]
    await bench.run(jobs)
    for job in jobs:
        if len(job.cells) != 31:
            bench.error("%s: %d cells, 31 intended" % (job.describe(), len(job.cells)))
    assert_clean(bench)


@cocotb.test()
async def early_abort_and_halt(dut):
    """Pivots above the spares left: irreparable, and halt with ABORT_STOP."""
    bench = await new_bench(dut)
    diagonal = [(10 * k, 1 << (5 * k)) for k in range(9)]
    dut.abort_stop_en.value = 1
    aborting = [
        job_from_words("nine pivots", 0, diagonal + [(200, 1 << 63)] * 20, stop_on_halt=True),
        job_from_words("two pivots, 1/0", 2, [(3, 1), (4, 2)], stop_on_halt=True,
                       preload=pack_word(rows={0: 1, 1: 2, 2: 9}, cols={0: 1, 1: 2, 2: 3, 3: 4})),
        job_from_words("no row spares, three IOs", NO_ROWS, [(1, 1 << 0), (2, 1 << 1),
                                                              (3, 1 << 2)], stop_on_halt=True),
    ]
    running = [
        job_from_words("eight pivots", 1, diagonal[:8]),
        job_from_words("no row spares in the descriptor", NO_ROWS, [(1, 1 << 0), (2, 1 << 1)]),
    ]
    await bench.run(aborting + running)
    for job in aborting:
        if job.halt_cycle is None:
            bench.error("%s with ABORT_STOP: halt never asserted" % job.describe())
    for job in running:
        if job.halt_cycle is not None:
            bench.error("%s: halt asserted" % job.describe())

    dut.abort_stop_en.value = 0
    quiet = job_from_words("nine pivots without ABORT_STOP", 3, diagonal)
    await bench.run([quiet])
    if quiet.halt_cycle is not None:
        bench.error("%s: halt asserted" % quiet.describe())
    assert_clean(bench)


@cocotb.test()
async def reset_mid_run(dut):
    """Reset with every slot busy, then memories from the first cycle after it."""
    bench = await new_bench(dut, seed=3)
    rng = random.Random(3)
    busy = cocotb.start_soon(bench.run(random_jobs(rng, 16)))
    await ClockCycles(dut.clk, 25)
    busy.cancel()
    # the file read latency is free, so a longer one is used after the reset
    bench = RaBench(dut, seed=5, stall=0.2)
    await bench.reset(clock=False)
    dut.rrf_rd_lat.value = 5
    await bench.run(random_jobs(rng, 40))
    assert_clean(bench)


@cocotb.test()
async def run_modes(dut):
    """TEST reports PASS or FAIL and writes nothing; RETEST adds spares after fused ones."""
    bench = await new_bench(dut)
    earlier = pack_word(rows={0: 30, 2: 31}, cols={1: 5}, fused=False, fresh=True)
    jobs = [
        job_from_words("test with fails", 0, [(4, 1 << 3), (9, bits_of(range(10)))],
                       mode=MODE_TEST),
        job_from_words("test clean", 1, [], mode=MODE_TEST),
        job_from_words("retest fails", 2, [(4, 1 << 3), (9, bits_of([1, 2])), (12, 1 << 2)],
                       mode=MODE_RETEST, preload=earlier),
        job_from_words("retest clean", 3, [], mode=MODE_RETEST, preload=earlier),
        job_from_words("repair after fused spares", 4, [(7, 1 << 3), (8, 1 << 3), (9, 1 << 60),
                                                         (9, 1 << 61)],
                       preload=pack_word(rows={1: 100}, cols={0: 33, 2: 34})),
    ]
    await bench.run(jobs)
    assert_clean(bench)


@cocotb.test()
async def column_mux_positions_merge(dut):
    """Fails on one IO of a row at several column-mux positions are one cell."""
    bench = await new_bench(dut)
    jobs = [
        job_from_words("one cell at 16 positions, 1/0", KWORD,
                       [(7, m, 1 << 4) for m in range(16)],
                       preload=pack_word(rows={0: 1, 1: 2, 2: 3}, cols={0: 1, 1: 2, 2: 3, 3: 4})),
        job_from_words("row split over positions, 4/4", KWORD,
                       [(9, 0, bits_of([1, 2])), (9, 5, bits_of([3, 4])), (9, 9, 1 << 1)]),
        job_from_words("row split over positions, 0/4", KWORD,
                       [(9, 0, bits_of([1, 2])), (9, 5, bits_of([3, 4])), (9, 9, 1 << 1)],
                       preload=pack_word(rows={0: 1, 1: 2, 2: 3, 3: 4})),
        job_from_words("deep row addresses", DEEP, [(16383, 1), (16382, 1), (8191, 2), (0, 2)]),
    ]
    await bench.run(jobs)
    assert_clean(bench)


# =============================================================================
# Random maps
# =============================================================================
def random_map(rng, desc):
    """Clustered cells: singles, partial rows and partial columns in a window."""
    rows = min(desc.rows, rng.choice([6, 12, 24, 64]))
    ios = min(desc.width, rng.choice([6, 12, 24, 64]))
    base_row = rng.randrange(desc.rows - rows + 1)
    base_io = rng.randrange(desc.width - ios + 1)
    cells = set()
    for _ in range(rng.choice([0, 1, 2, 3, 4, 6, 8, 10, 14])):
        kind = rng.random()
        row = base_row + rng.randrange(rows)
        io = base_io + rng.randrange(ios)
        if kind < 0.6:
            cells.add((row, io))
        elif kind < 0.8:
            for _ in range(rng.randint(2, 6)):
                cells.add((row, base_io + rng.randrange(ios)))
        else:
            for _ in range(rng.randint(2, 6)):
                cells.add((base_row + rng.randrange(rows), io))
    return cells


def random_preload(rng, desc):
    rows = {i: rng.randrange(desc.rows) for i in range(desc.spare_rows) if rng.random() < 0.2}
    cols = {j: rng.randrange(desc.width) for j in range(desc.spare_cols) if rng.random() < 0.2}
    return pack_word(rows, cols, fused=rng.random() < 0.5, fresh=rng.random() < 0.5)


def random_jobs(rng, count):
    mems = [m for m in range(len(COLLARS)) if m != DEEP]
    jobs = []
    for index in range(count):
        mem = rng.choice(mems)
        desc = DESCS[mem]
        mode = rng.choice([MODE_REPAIR] * 8 + [MODE_TEST, MODE_RETEST])
        jobs.append(job_from_cells("random %d" % index, mem, random_map(rng, desc), rng,
                                   first=rng.randint(2, 12), repeats=rng.choice([1, 1, 2, 3]),
                                   gap=rng.choice([0, 0, 1, 3]), mode=mode,
                                   preload=random_preload(rng, desc)))
    return jobs


@cocotb.test()
async def random_maps(dut):
    """Random clustered maps against the exhaustive optimum, with RRF stalls."""
    count = int(os.environ.get("HMB_RA_MAPS", "1500"))
    bench = await new_bench(dut, seed=11, stall=0.3)
    rng = random.Random(11)
    done = await bench.run(random_jobs(rng, count))
    tally = {}
    for job in done:
        tally[STATUS_NAME.get(job.expected)] = tally.get(STATUS_NAME.get(job.expected), 0) + 1
    dut._log.info("random maps: %d, expected outcomes %s", len(done), tally)
    assert_clean(bench)


@cocotb.test()
async def dense_maps(dut):
    """Many fails on a few rows and IOs, back to back, to stress RA1 forwarding."""
    count = int(os.environ.get("HMB_RA_MAPS", "1500")) // 2
    bench = await new_bench(dut, seed=21, stall=0.5)
    rng = random.Random(21)
    jobs = []
    for index in range(count):
        mem = rng.choice(WORKLOAD + SMALL + [WIDE, KWORD])
        desc = DESCS[mem]
        rows = rng.sample(range(desc.rows), rng.randint(2, 6))
        ios = rng.sample(range(desc.width), rng.randint(2, 8))
        cells = {(rng.choice(rows), rng.choice(ios)) for _ in range(rng.randint(1, 16))}
        preload = pack_word({i: 0 for i in range(4) if rng.random() < 0.35},
                            {j: 0 for j in range(4) if rng.random() < 0.35})
        jobs.append(job_from_cells("dense %d" % index, mem, cells, rng, first=2,
                                   repeats=rng.randint(1, 4), gap=0, preload=preload))
    await bench.run(jobs)
    assert_clean(bench)


# =============================================================================
# Report latency
# =============================================================================
def full_search_cells(rng, rows, ios):
    """A repairable 4/4 map whose cells are all non-single, needing 7 or 8 spares."""
    while True:
        cells = set()
        lines_rows = rng.sample(range(rows), 4)
        lines_cols = rng.sample(range(ios), 4)
        for row in lines_rows:
            for io in rng.sample([c for c in range(ios) if c not in lines_cols], 2):
                cells.add((row, io))
        for io in lines_cols:
            for row in rng.sample([r for r in range(rows) if r not in lines_rows], 2):
                cells.add((row, io))
        solution = solve(cells, 4, 4)
        singles = [cell for cell in cells
                   if sum(1 for other in cells if other[0] == cell[0]) == 1
                   and sum(1 for other in cells if other[1] == cell[1]) == 1]
        if solution.repairable and solution.spares >= 7 and not singles:
            return cells


@cocotb.test()
async def report_latency(dut):
    """R-4 and R-11: cycles from the last fail to the report."""
    bench = await new_bench(dut, seed=4)
    rng = random.Random(4)
    jobs = []
    for mem in SMALL:
        cells = full_search_cells(rng, 16, 16)
        faults = [dict(kind=rng.choice(["SA0", "SA1"]), index=row, bit=io) for row, io in cells]
        jobs.append(job_from_march("R-4 full search", mem, faults))
    done = await bench.run(jobs)
    worst = 0
    for job in done:
        from_fail, from_end = bench.report_latency(job)
        dut._log.info("mem %2d: last fail to report %s cycles, END to report %s cycles",
                      job.mem, from_fail, from_end)
        if from_fail is None or from_fail > REPORT_LIMIT:
            bench.error("%s: report %s cycles after the last fail, limit %d" % (
                job.describe(), from_fail, REPORT_LIMIT))
        worst = max(worst, from_fail or 0)
    dut._log.info("R-4: worst last fail to report %d cycles over %d memories", worst, len(done))

    # early fails only, and a fail on the last read, on a 1K-word memory
    early = job_from_words("R-11 early fails", KWORD, [(3, 0, 1 << 4), (5, 1, 1 << 6),
                                                        (3, 2, 1 << 9)], first=20)
    early.end = 11 * 1024 + 20
    late = job_from_words("R-11 fail on the last read", KWORD, [(3, 0, 1 << 4), (5, 1, 1 << 6)],
                          first=20)
    late.items.append((11 * 1024 + 19, 40, 15, 6, 0, 0, 1 << 31))
    late.end = 11 * 1024 + 20
    late.cells.add((40, 31))
    done = await bench.run([early, late])
    for job in done[-2:]:
        from_fail, from_end = bench.report_latency(job)
        dut._log.info("%s: last fail to report %s, END to report %s", job.name, from_fail,
                      from_end)
        if from_end is None or from_end > REPORT_LIMIT:
            bench.error("%s: report %s cycles after END" % (job.describe(), from_end))
    assert_clean(bench)


# =============================================================================
# Normalized repair rate
# =============================================================================
@cocotb.test(skip=os.environ.get("HMB_NRR") != "1")
async def normalized_repair_rate_run(dut):
    """Workload maps through the RTL, against the exhaustive search."""
    count = int(os.environ.get("HMB_NRR_MAPS", "20000"))
    bench = await new_bench(dut, seed=7)
    rng = random.Random(7)
    maps = fault_maps(count)
    jobs = []
    for fault_map in maps:
        job = job_from_cells("map %d" % fault_map.index, WORKLOAD[fault_map.index % 8],
                             fault_map.cells, rng, first=rng.randint(2, 8), repeats=2, gap=2)
        job.map = fault_map
        jobs.append(job)
    done = await bench.run(jobs, limit=50_000_000)

    # fault-free maps are tested but count as neither repairable nor repaired
    faulty = repairable = repaired = 0
    misses = []
    for job in done:
        if not job.cells:
            continue
        faulty += 1
        if not solve(job.cells, 4, 4).repairable:
            continue
        repairable += 1
        if job.status == REPAIRED and not job.problems:
            repaired += 1
        else:
            misses.append(job)
    rate = normalized_repair_rate(repaired, repairable)
    for job in misses:
        dut._log.warning("miss: map %d, faults %s, reported %s, %s", job.map.index,
                         job.map.faults, STATUS_NAME.get(job.status), "; ".join(job.problems))
    latencies = [bench.report_latency(job)[1] for job in done if job.reports]
    summary = ("maps %d, faulty %d, repairable %d, repaired %d, repair rate %.2f%%, "
               "normalized repair rate %.3f%% (target %.1f%%), misses %d, "
               "worst END to report %d cycles"
               % (len(done), faulty, repairable, repaired,
                  100 * repair_rate(repaired, faulty), 100 * rate, 100 * NRR_TARGET,
                  len(misses), max(latencies)))
    dut._log.info(summary)
    (BUILD / "nrr.txt").write_text(summary + "\n")
    other = [error for error in bench.errors if not error.startswith("map ")]
    assert not other, "\n".join(other)
    assert rate >= NRR_TARGET, "normalized repair rate %.3f%% below target" % (100 * rate)


# =============================================================================
# Runner
# =============================================================================
def _file_list(name):
    return [ROOT / line.strip() for line in (ROOT / name).read_text().splitlines()
            if line.strip() and not line.startswith(("//", "#"))]


def _build():
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env

    spec = importlib.util.spec_from_file_location(
        "gen_build_pkg", ROOT / "rtl" / "build" / "gen_build_pkg.py")
    generator = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(generator)
    generator.check("ra", BENCH)
    package = BUILD / "hmb_build_pkg.sv"
    text = generator.render("ra", BENCH)
    BUILD.mkdir(parents=True, exist_ok=True)
    if not package.exists() or package.read_text() != text:
        package.write_text(text)

    interfaces = [path for path in _file_list("rtl/if/if.f") if path.parent.name == "if"]
    sources = ([HERE / "hmb_ra_tb.vlt", ROOT / "rtl" / "pkg" / "hmb_pkg.sv", package]
               + interfaces + _file_list("rtl/common/common.f") + _file_list("rtl/ra1/ra1.f")
               + _file_list("rtl/ra2/ra2.f") + [HERE / "hmb_ra_tb.sv"])
    # The harness ports are public through hmb_ra_tb.vlt. Public access to
    # every net slows the units down by three orders of magnitude.
    hmb_env.sim_build("unit_ra", "hmb_ra_tb", sources,
                      args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"], public=False)


def _run(testcase, label, extra_env=None):
    _build()
    import hmb_env

    total, failed = hmb_env.sim_run("unit_ra", "hmb_ra_tb", "test_ra", testcase=testcase,
                                    label=label, extra_env=extra_env, plusargs=[])
    assert total > 0 and failed == 0, "%d of %d cocotb tests failed\n%s" % (
        failed, total, hmb_env.failure_text(hmb_env.sim_log("unit_ra", label)))


DEFAULT_CASES = ["spare_column_count", "must_repair_over_stored_cells", "last_fail_before_end",
                 "dr6_must_repair_drops_cells", "dr7_full_store_then_promotion",
                 "extra_entry_published", "early_abort_and_halt", "reset_mid_run", "run_modes",
                 "column_mux_positions_merge",
                 "random_maps", "dense_maps", "report_latency"]


# The directed cases take seconds and the map runs minutes, so that a mutant
# caught by a directed case need not wait for the maps
MAP_CASES = ["random_maps", "dense_maps", "report_latency"]
BENCH_GROUPS = {
    "directed": [case for case in DEFAULT_CASES if case not in MAP_CASES],
    "maps": MAP_CASES,
}


@pytest.mark.parametrize("group", BENCH_GROUPS)
def test_ra_bench(group):
    _run(BENCH_GROUPS[group], group)


def test_ra_nrr():
    _run(["normalized_repair_rate_run"], "nrr", {"HMB_NRR": "1"})
