# =============================================================================
# test_rrf.py : repair register file, fuse and distribution unit tests
# =============================================================================

import collections
import pathlib
import random
import re
import subprocess
import sys

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(HERE))

from hmb_model import BUILDS, build_descriptors  # noqa: E402
from hmb_model import fuse as fmodel  # noqa: E402

# =============================================================================
# Build and specification constants
# =============================================================================
DESCS = build_descriptors("test")
NC = len(DESCS)
FUSE_RECORDS = fmodel.records_of(BUILDS["test"])
NUM_CHAINS = 4
CHAIN_MAX = 256
CSR_WAIT_MAX = 4
PULSE_CYCLES = 16
LOAD_BUDGET = 5000
CLK_NS = 2

FUSE, RA2, RDIST, SCHED, CSR = range(5)
PORT_NAMES = ("fuse", "ra2", "rdist", "sched", "csr")
DRIVEN = (RA2, SCHED, CSR)
RDATA = ("fuse_rdata", "ra2_rdata", "rdist_rdata", "sched_rdata", "csr_rdata")

SPARE_BITS = 17
COLLAR_W = 8
WORD_MASK = (1 << (8 * SPARE_BITS)) - 1

SENSE_LATENCIES = (1, 3, 4, 8, 16)


# =============================================================================
# Word formats
# =============================================================================
def pack(word):
    """rrf_word_t of a model word: spare s at bits 17s, [16] valid, [15]
    fused, [14] fresh, [13:0] address."""
    value = 0
    for slot, spare in enumerate(word.spares):
        field = (int(spare.valid) << 16 | int(spare.fused) << 15 | int(spare.fresh) << 14
                 | (spare.addr & fmodel.ADDR_MASK))
        value |= field << (SPARE_BITS * slot)
    return value


def unpack(value):
    spares = []
    for slot in range(fmodel.SPARES):
        field = value >> (SPARE_BITS * slot)
        spares.append(fmodel.Spare(valid=bool(field >> 16 & 1), fused=bool(field >> 15 & 1),
                                   fresh=bool(field >> 14 & 1), addr=field & fmodel.ADDR_MASK))
    return fmodel.RepairWord(spares)


def show(value):
    parts = []
    for slot, spare in enumerate(unpack(value).spares):
        if spare.valid or spare.fused or spare.fresh or spare.addr:
            parts.append("%s%d:%s%s%s%d" % ("r" if slot < 4 else "c", slot % 4,
                                            "v" if spare.valid else "-",
                                            "f" if spare.fused else "-",
                                            "n" if spare.fresh else "-", spare.addr))
    return "{%s}" % " ".join(parts)


def random_word(rng, valid=0.5):
    spares = [fmodel.Spare(valid=rng.random() < valid, fused=rng.random() < 0.3,
                           fresh=rng.random() < 0.3, addr=rng.randrange(1 << 14))
              for _ in range(fmodel.SPARES)]
    return pack(fmodel.RepairWord(spares))


def chain_contents(words):
    """Content of each chain after a load of the given words, bit 0 at the tail."""
    contents = [0] * NUM_CHAINS
    position = [0] * NUM_CHAINS
    for cid in reversed(range(NC)):
        desc = DESCS[cid]
        image = fmodel.chain_image(desc, unpack(words[cid]))
        contents[desc.chain] |= image << position[desc.chain]
        position[desc.chain] += desc.img_len
    return contents


def record(cid, kind, index, addr):
    return fmodel.encode(fmodel.Record(collar=cid, kind=kind, index=index, addr=addr))


# =============================================================================
# Bench
# =============================================================================
class Access:
    __slots__ = ("write", "addr", "data", "raised", "granted", "result")

    def __init__(self, write, addr, data=0):
        self.write = write
        self.addr = addr
        self.data = data
        self.raised = None
        self.granted = None
        self.result = None

    @property
    def done(self):
        return self.granted is not None and (self.write or self.result is not None)


class Requester:
    """A bench-driven RRF port: queued accesses first, then the traffic source."""

    def __init__(self):
        self.queue = collections.deque()
        self.current = None
        self.source = None
        self.waits = []

    def next_access(self, bench):
        if self.queue:
            return self.queue.popleft()
        if self.source is not None:
            return self.source(bench)
        return None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.words = {cid: 0 for cid in range(NC)}
        self.pending = [collections.deque() for _ in PORT_NAMES]
        self.requesters = {port: Requester() for port in DRIVEN}
        self.csr_count = 0
        self.reset_left = 0
        self.in_reset = True
        self.reset_end = None
        self.ready_since = None
        self.pulses = set()
        self.auto_load = False
        self.ra2_burst = [0, 0]
        self.load_busy_seen = True
        self.preloads = collections.deque()
        self.peeks = collections.deque()
        self.peeked = {}
        self.peek_addr = None
        self.tick = Event()

        self.load_words = {}
        self.load_checks = 0
        self.loads_done = 0
        self.load_started = None
        self.last_repair_done = 0
        self.check_chains_at = None
        self.first_shift = None
        self.busy_after_reset = None
        self.base = None

        self.sense_cycles = []
        self.reset_senses = 0
        self.fuse_errs = 0
        self.err_cycles = []
        self.fuse_dones = 0
        self.sensed_at = None
        self.ready_at = None
        self.repair_at = None
        self.fuse_writes = []
        self.prog_high = 0
        self.prog_start_pulse = None
        self.prog_pulses = []
        self.prog_cut = []
        self.was_sensed = 0
        self.was_ready = 0

    # -------------------------------------------------------------------------
    # Reporting
    # -------------------------------------------------------------------------
    def error(self, text):
        text = "cycle %d: %s" % (self.cycle, text)
        if len(self.errors) < 30:
            self.dut._log.error(text)
        self.errors.append(text)

    def check(self, condition, text):
        if not condition:
            self.error(text)
        return condition

    def finish(self):
        self.dut._log.info("RESET_SENSE resets=%d first efuse_sense checked in cycle 1"
                           % self.reset_senses)
        assert not self.errors, "%d errors, first: %s" % (len(self.errors), self.errors[0])

    # -------------------------------------------------------------------------
    # Start and cycle loop
    # -------------------------------------------------------------------------
    async def start(self, array=None, reset_cycles=4):
        dut = self.dut
        for name in ("ra2_req", "ra2_we", "ra2_addr", "ra2_wdata", "sched_req", "sched_we",
                     "sched_addr", "sched_wdata", "csr_req", "csr_we", "csr_addr", "csr_wdata",
                     "sense_start", "prog_start", "fuse_abort", "load_req",
                     "efuse_preload_we", "efuse_preload_stuck", "efuse_preload_addr",
                     "efuse_preload_data", "efuse_peek_addr"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        # the eFuse array outlives a test, so every record is written
        for index in range(FUSE_RECORDS):
            self.preloads.append((index, (array or {}).get(index, 0)))
        self.reset_left = reset_cycles + len(self.preloads)
        cocotb.start_soon(self._loop())
        await self.reset_done()

    async def next(self, count=1):
        for _ in range(count):
            await self.tick.wait()

    async def until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            assert self.cycle - start < limit, "%s not reached in %d cycles" % (what, limit)
            await self.next()
        return self.cycle - start

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            self._sample()
            event, self.tick = self.tick, Event()
            event.set()

    # -------------------------------------------------------------------------
    # Drive
    # -------------------------------------------------------------------------
    def _drive(self):
        dut = self.dut
        if self.reset_left:
            self.reset_left -= 1
            dut.rst_n.value = 0
            if not self.in_reset:
                self._enter_reset()
            self.in_reset = True
        else:
            dut.rst_n.value = 1
            if self.in_reset:
                self.reset_end = self.cycle
                self.ready_since = None
            self.in_reset = False

        if self.preloads:
            index, word = self.preloads.popleft()
            dut.efuse_preload_we.value = 1
            dut.efuse_preload_addr.value = index
            dut.efuse_preload_data.value = word
        else:
            dut.efuse_preload_we.value = 0
        self.peek_addr = None
        if self.peeks:
            self.peek_addr = self.peeks.popleft()
            dut.efuse_peek_addr.value = self.peek_addr

        pulses = set() if self.in_reset else self.pulses
        for name in ("sense_start", "prog_start", "fuse_abort", "load_req"):
            getattr(dut, name).value = int(name in pulses)
        if self.auto_load and not self.in_reset and not self.load_busy_seen and \
                self.check_chains_at is None:
            dut.load_req.value = 1
        if not self.in_reset:
            self.pulses = set()

        for port, requester in self.requesters.items():
            name = PORT_NAMES[port]
            if self.in_reset:
                requester.current = None
            elif requester.current is None:
                access = requester.next_access(self)
                if access is not None:
                    access.raised = self.cycle
                    requester.current = access
            access = requester.current
            getattr(dut, name + "_req").value = int(access is not None)
            if access is not None:
                getattr(dut, name + "_we").value = int(access.write)
                getattr(dut, name + "_addr").value = access.addr
                getattr(dut, name + "_wdata").value = access.data if access.write else 0

    def _enter_reset(self):
        """Reads in flight are lost and the clear pass zeroes every word."""
        for queue in self.pending:
            queue.clear()
        self.words = {cid: 0 for cid in range(NC)}
        self.csr_count = 0
        self.load_words = {}
        self.check_chains_at = None
        self.load_started = None
        self.first_shift = None
        if self.prog_high:
            self.prog_cut.append(self.prog_start_pulse)
        self.prog_high = 0

    # -------------------------------------------------------------------------
    # Sample and check
    # -------------------------------------------------------------------------
    def _sample(self):
        dut = self.dut
        if self.base is None:
            self.base = (int(dut.efuse_errors.value), int(dut.efuse_shorts.value),
                         int(dut.efuse_blows.value))
        if self.peek_addr is not None:
            self.peeked[self.peek_addr] = int(dut.efuse_peek_data.value)
        prog = int(dut.efuse_prog.value)
        if self.in_reset:
            self.check(not prog, "efuse_prog high while rst_n is low")
            self.load_busy_seen = True
            return

        gnt = int(dut.gnt_vec.value)
        req = int(dut.req_vec.value)
        rvalid = int(dut.rvalid_vec.value)
        ready = int(dut.rrf_ready.value)
        self._arbiter(req, gnt, ready)
        if gnt:
            self._grant(gnt.bit_length() - 1)
        if rvalid:
            self._returns(rvalid)
        for port, queue in enumerate(self.pending):
            if queue and queue[0][0] < self.cycle:
                self.error("%s read of collar %d granted in cycle %d has no rvalid"
                           % (PORT_NAMES[port], queue[0][1], queue[0][0] - 2))
                queue.popleft()

        self._fuse(prog)
        self._load()

    def _arbiter(self, req, gnt, ready):
        if ready and self.ready_since is None:
            self.ready_since = self.cycle
        if not ready:
            if gnt & ~(1 << FUSE):
                self.error("grant %s during the clear pass" % self._names(gnt))
        else:
            if req >> CSR & 1 and self.csr_count >= CSR_WAIT_MAX:
                expected = 1 << CSR
            else:
                expected = req & -req
            if gnt != expected:
                self.error("grant %s for requests %s (register wait %d), expected %s"
                           % (self._names(gnt), self._names(req), self.csr_count,
                              self._names(expected)))
        if req >> CSR & 1:
            self.csr_count = 0 if gnt >> CSR & 1 else min(self.csr_count + 1, CSR_WAIT_MAX)

    @staticmethod
    def _names(vector):
        return "+".join(PORT_NAMES[p] for p in range(5) if vector >> p & 1) or "none"

    def _grant(self, port):
        dut = self.dut
        write = int(dut.we_vec.value) >> port & 1
        addr = int(dut.addr_vec.value) >> (COLLAR_W * port) & 0xFF
        access = None
        if port in self.requesters:
            requester = self.requesters[port]
            access = requester.current
            if access is None:
                self.error("grant on idle port %s" % PORT_NAMES[port])
                return
            access.granted = self.cycle
            start = access.raised
            if port == CSR and self.ready_since is not None:
                start = max(start, self.ready_since)
            requester.waits.append(self.cycle - start)
            if port == CSR and self.cycle - start > CSR_WAIT_MAX:
                self.error("register access to collar %d waited %d cycles after its request"
                           % (addr, self.cycle - start))
            requester.current = None
            data = access.data
        elif port == FUSE:
            data = int(dut.fuse_wdata.value)
        else:
            data = None
        if not self.check(addr < NC, "%s access to collar %d" % (PORT_NAMES[port], addr)):
            return
        if write:
            if not self.check(port != RDIST, "write on the distribution port"):
                return
            self.words[addr] = data & WORD_MASK
            if port == FUSE:
                self.fuse_writes.append((self.cycle, addr, data))
        else:
            self.pending[port].append((self.cycle + 2, addr, self.words[addr], access))

    def _returns(self, rvalid):
        dut = self.dut
        for port in range(5):
            if not rvalid >> port & 1:
                continue
            queue = self.pending[port]
            if not queue or queue[0][0] != self.cycle:
                self.error("rvalid on %s without a read granted two cycles before"
                           % PORT_NAMES[port])
                continue
            _, addr, expected, access = queue.popleft()
            value = int(getattr(dut, RDATA[port]).value)
            if value != expected:
                self.error("%s read of collar %d returned %s, expected %s"
                           % (PORT_NAMES[port], addr, show(value), show(expected)))
            if access is not None:
                access.result = value
            if port == RDIST:
                self.load_words[addr] = value

    def _fuse(self, prog):
        dut = self.dut
        sense = int(dut.efuse_sense.value)
        if sense:
            self.sense_cycles.append(self.cycle)

        # first sense in the second cycle with rst_n high
        if self.cycle <= self.reset_end + 1:
            first = self.cycle == self.reset_end + 1
            self.check(sense == first, "efuse_sense %d in cycle %d after reset, expected the "
                       "first sense in cycle 1" % (sense, self.cycle - self.reset_end))
            self.reset_senses += first

        if int(dut.fuse_err.value):
            self.fuse_errs += 1
            self.err_cycles.append(self.cycle)
        if int(dut.fuse_done.value):
            self.fuse_dones += 1
        sensed = int(dut.fuse_sensed.value)
        if sensed and not self.was_sensed:
            self.sensed_at = self.cycle
        self.was_sensed = sensed
        ready = int(dut.rrf_ready.value)
        if ready and not self.was_ready:
            self.ready_at = self.cycle
        self.was_ready = ready
        if prog:
            if not self.prog_high:
                self.prog_start_pulse = (int(dut.efuse_addr.value), int(dut.efuse_bit.value))
                self.check(not int(dut.efuse_sense.value), "efuse_prog with efuse_sense")
            self.prog_high += 1
        elif self.prog_high:
            self.prog_pulses.append(self.prog_start_pulse)
            self.check(self.prog_high == PULSE_CYCLES,
                       "program pulse of %d cycles on record %d bit %d"
                       % ((self.prog_high,) + self.prog_start_pulse))
            self.prog_high = 0

    def _load(self):
        dut = self.dut
        busy = int(dut.load_busy.value)
        self.load_busy_seen = bool(busy)
        if busy and self.load_started is None:
            self.load_started = self.cycle
        if self.cycle == self.reset_end:
            self.busy_after_reset = busy
        if self.first_shift is None and int(dut.chain_shift.value):
            self.first_shift = self.cycle
        repair = int(dut.repair_done.value)
        if repair and not self.last_repair_done:
            self.repair_at = self.cycle
        self.last_repair_done = repair
        if int(dut.load_done.value):
            self.loads_done += 1
            self.load_started = None
            self.check_chains_at = self.cycle + 1
        elif self.check_chains_at == self.cycle:
            self.check_chains_at = None
            self._check_chains()

    def _check_chains(self):
        dut = self.dut
        self.load_checks += 1
        self.check(not int(dut.load_error.value), "chain check failed after a load")
        self.check(int(dut.repair_done.value), "repair_done low after a load")
        missing = [cid for cid in range(NC) if cid not in self.load_words]
        if not self.check(not missing, "load did not read collars %s" % missing):
            return
        state = int(dut.chain_state.value)
        expected = chain_contents(self.load_words)
        for k in range(NUM_CHAINS):
            seen = state >> (CHAIN_MAX * k) & ((1 << CHAIN_MAX) - 1)
            self.check(seen == expected[k], "chain %d holds %#x, expected %#x"
                       % (k, seen, expected[k]))
        self.load_words = {}

    # -------------------------------------------------------------------------
    # Test helpers
    # -------------------------------------------------------------------------
    def efuse_counts(self):
        """eFuse protocol errors and short pulses since the bench started."""
        return ((int(self.dut.efuse_errors.value) - self.base[0]) & 0xFF,
                (int(self.dut.efuse_shorts.value) - self.base[1]) & 0xFF)

    def efuse_blows(self):
        return (int(self.dut.efuse_blows.value) - self.base[2]) & 0xFFFF

    def reset(self, cycles):
        self.reset_left = cycles

    def pulse(self, name):
        self.pulses.add(name)

    async def csr(self, accesses, limit=4000):
        requester = self.requesters[CSR]
        requester.queue.extend(accesses)
        await self.until(lambda: all(access.done for access in accesses), limit,
                         "register accesses")
        return accesses

    async def read_file(self):
        """Every word through the register port."""
        accesses = [Access(False, cid) for cid in range(NC)]
        await self.csr(accesses)
        return {access.addr: access.result for access in accesses}

    async def write_file(self, words):
        accesses = [Access(True, cid, value) for cid, value in sorted(words.items())]
        await self.csr(accesses)

    async def preload(self, array):
        for index, word in sorted(array.items()):
            self.preloads.append((index, word))
        await self.until(lambda: not self.preloads, 2 * len(array) + 10, "eFuse preload")
        await self.next(2)

    async def peek(self, indexes):
        self.peeked = {}
        self.peeks.extend(indexes)
        await self.until(lambda: not self.peeks, len(indexes) + 10, "eFuse peek")
        await self.next(2)
        return dict(self.peeked)

    async def reset_done(self):
        await self.until(lambda: not self.reset_left and not self.in_reset, 1000, "reset end")

    async def power_on(self, limit=20000):
        """Wait for the power-on load after a reset."""
        await self.reset_done()
        await self.until(lambda: self.repair_at is not None and self.repair_at > self.reset_end
                         and self.check_chains_at is None, limit, "repair_done")
        await self.next(2)

    def compare_file(self, seen, expected, what):
        for cid in range(NC):
            self.check(seen[cid] == expected[cid], "%s: collar %d holds %s, expected %s"
                       % (what, cid, show(seen[cid]), show(expected[cid])))


# -----------------------------------------------------------------------------
# Traffic sources
# -----------------------------------------------------------------------------
def ra2_stream(bench):
    return Access(True, bench.rng.randrange(NC), random_word(bench.rng))


def ra2_bursts(bench):
    """Write bursts of up to 40 cycles with gaps of up to 12 cycles."""
    state = bench.ra2_burst
    if state[0] == 0 and state[1] == 0:
        state[0] = bench.rng.randint(1, 40)
        state[1] = bench.rng.randint(0, 12)
    if state[0]:
        state[0] -= 1
        return ra2_stream(bench)
    state[1] -= 1
    return None


def sched_random(bench):
    if bench.rng.random() < 0.25:
        write = bench.rng.random() < 0.3
        return Access(write, bench.rng.randrange(NC), random_word(bench.rng) if write else 0)
    return None


def csr_random(bench, write_share=0.5):
    rng = bench.rng
    write = rng.random() < write_share
    return Access(write, rng.randrange(NC), random_word(rng) if write else 0)


def csr_sparse(bench):
    return csr_random(bench) if bench.rng.random() < 0.3 else None


def wait_summary(waits):
    counts = collections.Counter(waits)
    return " ".join("%d:%d" % (wait, counts[wait]) for wait in sorted(counts))


# =============================================================================
# Register port under traffic
# =============================================================================
@cocotb.test(timeout_time=400, timeout_unit="us")
async def register_wait_ra2_stream(dut):
    """Register accesses back to back against an RA2 write on every cycle, with
    a chain load waiting behind the stream."""
    bench = Bench(dut, seed=11)
    await bench.start()
    await bench.power_on()

    bench.requesters[RA2].source = ra2_stream
    checks = bench.load_checks
    bench.pulse("load_req")
    accesses = [csr_random(bench) for _ in range(400)]
    await bench.csr(accesses, limit=400 * (CSR_WAIT_MAX + 2))
    bench.requesters[RA2].source = None
    await bench.until(lambda: bench.load_checks == checks + 1, 2000, "load behind the stream")
    await bench.next(8)

    waits = bench.requesters[CSR].waits
    dut._log.info("RRF_CSR_WAIT case=ra2_stream accesses=%d max=%d histogram %s"
                  % (len(waits), max(waits), wait_summary(waits)))
    bench.check(max(waits) <= CSR_WAIT_MAX, "register wait above %d" % CSR_WAIT_MAX)
    bench.check(len(bench.requesters[RA2].waits) > 1000, "RA2 stream too short")
    final = await bench.read_file()
    bench.compare_file(final, bench.words, "file after the stream")
    bench.finish()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def register_wait_mixed_traffic(dut):
    """Register accesses against RA2 bursts, scheduler reads and writes and
    back-to-back chain loads, with every load's chain content checked."""
    bench = Bench(dut, seed=12)
    await bench.start()
    await bench.power_on()

    bench.requesters[RA2].source = ra2_bursts
    bench.requesters[SCHED].source = sched_random
    bench.requesters[CSR].source = csr_random
    bench.auto_load = True
    loads = bench.load_checks
    await bench.next(6000)
    bench.requesters[CSR].source = csr_sparse
    await bench.next(3000)
    bench.auto_load = False
    for port in DRIVEN:
        bench.requesters[port].source = None
    await bench.until(lambda: not int(dut.load_busy.value) and bench.check_chains_at is None,
                      4000, "last load")
    await bench.next(8)

    waits = bench.requesters[CSR].waits
    dut._log.info("RRF_CSR_WAIT case=mixed accesses=%d max=%d histogram %s loads=%d"
                  % (len(waits), max(waits), wait_summary(waits), bench.load_checks - loads))
    bench.check(max(waits) <= CSR_WAIT_MAX, "register wait above %d" % CSR_WAIT_MAX)
    bench.check(bench.load_checks - loads >= 10, "only %d loads under traffic"
                % (bench.load_checks - loads))
    final = await bench.read_file()
    bench.compare_file(final, bench.words, "file after the traffic")
    bench.finish()


# =============================================================================
# Fuse records beyond the memory
# =============================================================================
ROW, COLUMN = fmodel.ROW, fmodel.COLUMN

# record word, then the spare it sets as (collar, slot, address), or None when bad
BEYOND_RECORDS = [
    (record(0, ROW, 0, 15), (0, 0, 15)),            # last row of 16
    (record(0, ROW, 0, 16), None),                  # first row past the end
    (record(0, ROW, 1, 0x3FFF), None),              # largest address field
    (record(0, ROW, 1, 5), (0, 1, 5)),
    (record(0, COLUMN, 0, 8), None),                # width 8, io_bits 3
    (record(0, COLUMN, 1, 7), (0, 5, 7)),
    (record(0, COLUMN, 1, 200), None),              # keeps IO 7
    (record(1, ROW, 2, 11), (1, 2, 11)),            # rows 12, row_bits 4
    (record(1, ROW, 2, 12), None),
    (record(1, ROW, 3, 13), None),
    (record(1, COLUMN, 3, 16), None),               # width 16, io_bits 4
    (record(1, COLUMN, 3, 15), (1, 7, 15)),
    (record(3, COLUMN, 0, 143), (3, 4, 143)),       # width 144, io_bits 8
    (record(3, COLUMN, 1, 144), None),
    (record(3, COLUMN, 2, 255), None),
    (record(3, COLUMN, 3, 256), None),
    (record(7, ROW, 0, 1023), (7, 0, 1023)),        # rows 1024, row_bits 10
    (record(7, ROW, 0, 1024), None),                # keeps row 1023
    (record(7, ROW, 3, 5000), None),
    (record(14, ROW, 1, 1), None),                  # one row, row_bits 1
    (record(14, ROW, 1, 0), (14, 1, 0)),
    (record(14, COLUMN, 2, 48), None),              # width 48, io_bits 6
    (record(5, ROW, 0, 39), (5, 0, 39)),            # rows 40
    (record(5, ROW, 0, 40), None),                  # keeps row 39
    (record(16, ROW, 0, 3), None),                  # collar beyond NC
    (record(2, ROW, 2, 1), None),                   # two spare rows
    (record(4, COLUMN, 1, 2), None),                # one spare column
    (record(9, ROW, 1, 3) & ~(1 << 31), None),      # marker missing
    (record(9, ROW, 1, 3) ^ 1, None),               # check bit wrong
    (record(15, COLUMN, 3, 35), (15, 7, 35)),       # width 36, io_bits 6
    (record(15, COLUMN, 3, 36), None),              # keeps IO 35
    (record(15, ROW, 2, 60), None),                 # rows 60
    (record(11, COLUMN, 0, 0), (11, 4, 0)),         # the alias target itself
]

# spares written through the register port before FUSE_PROG, as
# (collar, slot, address, programmed)
BEYOND_WRITES = [
    (0, 2, 16, False),
    (0, 3, 0, True),
    (0, 4, 9, False),
    (0, 6, 3, True),
    (2, 0, 19, True),
    (2, 1, 20, False),
    (2, 3, 7, False),                               # beyond the two spare rows
    (2, 4, 31, True),
    (2, 5, 32, False),
    (4, 2, 24, False),
    (4, 4, 11, True),
    (4, 5, 3, False),                               # beyond the one spare column
    (7, 1, 1024, False),
    (7, 6, 64, False),
    (7, 7, 63, True),
    (11, 3, 0x2000, False),
    (11, 5, 16, False),
    (11, 6, 15, True),
]


def limit_of(cid, slot):
    desc = DESCS[cid]
    return desc.width if slot >= 4 else desc.rows


def valid_spares(words):
    """Valid spares of packed words as {(collar, slot): address}."""
    return {(cid, slot): spare.addr for cid, value in words.items()
            for slot, spare in enumerate(unpack(value).spares) if spare.valid}


def image_spares(bench):
    """Valid spares that the collars would apply, read back from the chains."""
    state = int(bench.dut.chain_state.value)
    position = [0] * NUM_CHAINS
    result = {}
    for cid in reversed(range(NC)):
        desc = DESCS[cid]
        offset = CHAIN_MAX * desc.chain + position[desc.chain]
        image = state >> offset & ((1 << desc.img_len) - 1)
        repair = fmodel.image_repair(desc, image)
        result.update({(cid, index): addr for index, addr in repair.rows.items()})
        result.update({(cid, 4 + index): addr for index, addr in repair.cols.items()})
        position[desc.chain] += desc.img_len
    return result


def check_no_alias(bench, expected, what):
    """The chains apply exactly the expected spares, each inside its memory."""
    seen = image_spares(bench)
    for (cid, slot), addr in sorted(seen.items()):
        bench.check((cid, slot) in expected and addr < limit_of(cid, slot),
                    "%s: collar %d spare %d applies address %d (limit %d), expected %s"
                    % (what, cid, slot, addr, limit_of(cid, slot), expected.get((cid, slot))))
    for key, addr in sorted(expected.items()):
        bench.check(seen.get(key) == addr, "%s: collar %d spare %d applies %s, expected %d"
                    % ((what,) + key + (seen.get(key), addr)))


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def fuse_addresses_beyond_memory(dut):
    """Records whose row or IO lies beyond the memory are bad and repair
    nothing, while valid records beside them still merge. FUSE_PROG leaves
    valid spares beyond the memory unfused and writes no record for them."""
    bench = Bench(dut, seed=21)
    array = {index: word for index, (word, _) in enumerate(BEYOND_RECORDS)}
    kept = {}
    for _, spare in BEYOND_RECORDS:
        if spare is not None:
            kept[spare[:2]] = spare[2]
    bad = sum(spare is None for _, spare in BEYOND_RECORDS)
    await bench.start(array=array)
    await bench.power_on()

    # power-on sense and load
    expected = fmodel.sense(array, DESCS, records=FUSE_RECORDS)
    words = {cid: pack(word) for cid, word in expected.words.items()}
    bench.check(expected.bad == bad and valid_spares(words) == kept,
                "model: %d bad records and spares %s, expected %d and %s"
                % (expected.bad, valid_spares(words), bad, kept))
    bench.check(int(dut.next_rec.value) == len(array), "NEXT %d, expected %d"
                % (int(dut.next_rec.value), len(array)))
    bench.check(int(dut.bad_recs.value) == bad, "BAD %d, expected %d"
                % (int(dut.bad_recs.value), bad))
    bench.check(bench.fuse_errs == bad, "%d err pulses for %d bad records"
                % (bench.fuse_errs, bad))
    bench.check(bench.fuse_dones == 0, "done pulse at power-on")
    seen = await bench.read_file()
    bench.compare_file(seen, words, "power-on sense")
    check_images(bench, words, "power-on load")
    check_no_alias(bench, kept, "power-on load")
    for index, (word, spare) in enumerate(BEYOND_RECORDS):
        fields = fmodel.decode(word)
        slot = fields.slot
        if spare is None and fields.collar < NC and slot < 8 and \
                fields.addr >= limit_of(fields.collar, slot):
            dut._log.info("FUSE_BEYOND record=%d collar=%d spare=%d address=%d limit=%d "
                          "file=%s" % (index, fields.collar, slot, fields.addr,
                                       limit_of(fields.collar, slot),
                                       show(seen[fields.collar])))

    # register writes keep addresses beyond the memory as written
    rng = bench.rng
    changes = {}
    for cid, slot, addr, _ in BEYOND_WRITES:
        word = unpack(changes.get(cid, words[cid]))
        word.spares[slot] = fmodel.Spare(valid=True, fused=False, fresh=rng.random() < 0.5,
                                         addr=addr)
        changes[cid] = pack(word)
    await bench.write_file(changes)
    words.update(changes)
    seen = await bench.read_file()
    bench.compare_file(seen, words, "file after the register writes")
    checks = bench.load_checks
    bench.pulse("load_req")
    await bench.until(lambda: bench.load_checks == checks + 1, 2000, "load of the written file")

    # FUSE_PROG programs only the spares inside their memory
    result = fmodel.program({cid: unpack(value) for cid, value in words.items()}, array,
                            len(array), DESCS, records=FUSE_RECORDS)
    planned = [(cid, slot, addr) for cid, slot, addr, programmed in BEYOND_WRITES if programmed]
    written = [(fields.collar, fields.slot, fields.addr)
               for fields in (fmodel.decode(word) for _, word in result.written)]
    bench.check(written == planned and not result.error, "model: FUSE_PROG writes %s, "
                "expected %s" % (written, planned))
    errs, pulses, blows = bench.fuse_errs, len(bench.prog_pulses), bench.efuse_blows()
    bench.pulse("prog_start")
    await bench.until(lambda: bench.fuse_dones == 1, 60000, "FUSE_PROG done")
    await bench.next(4)

    end = len(array) + len(planned)
    programmed = await bench.peek(range(len(array), end + 2))
    for index in range(len(array), end + 2):
        bench.check(programmed[index] == result.array.get(index, 0),
                    "record %d holds %#010x, expected %#010x"
                    % (index, programmed[index], result.array.get(index, 0)))
    bench.check(bench.prog_pulses[pulses:] == result.pulses, "program pulses %s, expected %s"
                % (bench.prog_pulses[pulses:], result.pulses))
    bench.check(int(dut.next_rec.value) == end, "NEXT %d after FUSE_PROG, expected %d"
                % (int(dut.next_rec.value), end))
    bench.check(bench.fuse_errs == errs, "err pulse during FUSE_PROG")
    bench.check(bench.efuse_counts() == (0, 0), "eFuse protocol errors and short pulses %s"
                % (bench.efuse_counts(),))
    bench.check(bench.efuse_blows() - blows == len(result.pulses), "%d bits blown, expected %d"
                % (bench.efuse_blows() - blows, len(result.pulses)))
    words = {cid: pack(word) for cid, word in result.words.items()}
    seen = await bench.read_file()
    bench.compare_file(seen, words, "fused flags after FUSE_PROG")
    for cid, slot, addr, programmed in BEYOND_WRITES:
        spare = unpack(seen[cid]).spares[slot]
        bench.check(spare.valid and spare.addr == addr and spare.fused == programmed,
                    "collar %d spare %d after FUSE_PROG: valid %d fused %d address %d, "
                    "expected valid, fused %d, address %d"
                    % (cid, slot, spare.valid, spare.fused, spare.addr, programmed, addr))

    # a reset senses the new records and nothing beyond the memory
    bench.reset(4)
    await bench.power_on()
    again = fmodel.sense(result.array, DESCS, records=FUSE_RECORDS)
    words = {cid: pack(word) for cid, word in again.words.items()}
    restored = dict(kept)
    restored.update({(cid, slot): addr for cid, slot, addr in planned})
    bench.check(valid_spares(words) == restored and again.bad == bad,
                "model: sense after FUSE_PROG gives %s with %d bad, expected %s with %d"
                % (valid_spares(words), again.bad, restored, bad))
    check_images(bench, words, "power-on load after FUSE_PROG")
    check_no_alias(bench, restored, "power-on load after FUSE_PROG")
    seen = await bench.read_file()
    bench.compare_file(seen, words, "sense after FUSE_PROG")
    bench.check(int(dut.next_rec.value) == end, "NEXT %d after the second sense, expected %d"
                % (int(dut.next_rec.value), end))
    bench.check(int(dut.bad_recs.value) == bad, "BAD %d after the second sense, expected %d"
                % (int(dut.bad_recs.value), bad))
    dut._log.info("FUSE_BEYOND records=%d bad=%d merged=%d programmed=%d skipped=%d next=%d"
                  % (len(array), bad, len(kept), len(planned),
                     len(BEYOND_WRITES) - len(planned), end))
    bench.finish()


# =============================================================================
# eFuse sense latency
# =============================================================================
def draw_address(rng, cid, kind, beyond=0.1):
    """A row or IO inside the memory, or with the given share one beyond it."""
    limit = DESCS[cid].width if kind == COLUMN else DESCS[cid].rows
    if rng.random() < beyond:
        return rng.randrange(limit, 1 << 14)
    return rng.randrange(limit)


def latency_array(rng):
    """Valid records in runs on one collar, replacements, records beyond the
    memory and three other bad records."""
    array = {}
    index = 0
    for _ in range(12):
        cid = rng.randrange(NC)
        desc = DESCS[cid]
        for _ in range(rng.randint(1, 4)):
            kind = rng.choice([k for k, count in ((ROW, desc.spare_rows),
                                                  (COLUMN, desc.spare_cols)) if count])
            count = desc.spare_rows if kind == ROW else desc.spare_cols
            array[index] = record(cid, kind, rng.randrange(count),
                                  draw_address(rng, cid, kind, 0.2))
            index += 1
    array[index] = record(NC, ROW, 0, 1)
    array[index + 1] = record(3, ROW, 1, 7) ^ 0x4
    array[index + 2] = record(15, COLUMN, 0, 5)
    array[index + 3] = record(7, ROW, 2, 1024)
    array[index + 4] = record(3, COLUMN, 1, 144)
    return array


def full_array(rng):
    array = {}
    for index in range(FUSE_RECORDS):
        cid = index % NC
        desc = DESCS[cid]
        array[index] = record(cid, ROW, rng.randrange(desc.spare_rows),
                              draw_address(rng, cid, ROW))
    return array


def merge_counts(array):
    """Valid and bad records that a sense on a cleared file reads."""
    result = fmodel.sense(array, DESCS, records=FUSE_RECORDS)
    return result.next - result.bad, result.bad


def check_images(bench, words, what):
    """Chain content against the images of the given words."""
    state = int(bench.dut.chain_state.value)
    contents = chain_contents(words)
    for k in range(NUM_CHAINS):
        seen = state >> (CHAIN_MAX * k) & ((1 << CHAIN_MAX) - 1)
        bench.check(seen == contents[k], "%s: chain %d holds %#x, expected %#x"
                    % (what, k, seen, contents[k]))


async def sense_checked(bench, array, what, words=None, start=None):
    """Compare NEXT, BAD, err pulses, sense count and the file with the model."""
    dut = bench.dut
    expected = fmodel.sense(array, DESCS, words=words, records=FUSE_RECORDS)
    reads = len([c for c in bench.sense_cycles if start is None or c >= start])
    errs = len([c for c in bench.err_cycles if start is None or c >= start])
    bench.check(errs == expected.bad, "%s: %d err pulses, expected %d" % (what, errs,
                                                                           expected.bad))
    bench.check(reads == expected.reads, "%s: %d senses, expected %d" % (what, reads,
                                                                         expected.reads))
    bench.check(int(dut.next_rec.value) == expected.next, "%s: NEXT %d, expected %d"
                % (what, int(dut.next_rec.value), expected.next))
    bench.check(int(dut.bad_recs.value) == expected.bad, "%s: BAD %d, expected %d"
                % (what, int(dut.bad_recs.value), expected.bad))
    bench.check(bench.efuse_counts()[0] == 0, "%s: eFuse protocol errors %d"
                % (what, bench.efuse_counts()[0]))
    seen = await bench.read_file()
    bench.compare_file(seen, {cid: pack(word) for cid, word in expected.words.items()}, what)
    return expected


def sensed_words(array):
    return {cid: pack(word) for cid, word in
            fmodel.sense(array, DESCS, records=FUSE_RECORDS).words.items()}


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def sense_latency(dut):
    """Power-on sense, FUSE_SENSE and a minimum-length reset in mid-sense at the
    harness's eFuse sense latency."""
    bench = Bench(dut, seed=31)
    # The latency comes from a plusarg, which the model reads in its first
    # evaluation, so it is read after that.
    await Timer(1, unit="ns")
    latency = int(dut.sense_latency.value)
    wanted = cocotb.plusargs.get("EFUSE_SENSE_LAT")
    assert wanted is None or int(wanted) == latency, \
        "harness latency %d, plusarg %s" % (latency, wanted)
    rng = bench.rng
    array = latency_array(rng)
    first_read = Access(False, NC - 1)
    bench.requesters[CSR].queue.append(first_read)
    await bench.start(array=array, reset_cycles=latency + 1)
    await bench.power_on()
    check_images(bench, sensed_words(array), "power-on load")
    expected = await sense_checked(bench, array, "power-on sense")
    start = bench.reset_end
    bench.check(first_read.raised == start and first_read.granted == bench.ready_at,
                "register read raised in cycle %s after reset and granted in cycle %s, "
                "expected 0 and the end of the clear pass (%d)"
                % (first_read.raised - start, first_read.granted - start, bench.ready_at - start))
    first, last = bench.sense_cycles[0] - start, bench.sense_cycles[-1] - start
    merge_end = max([cycle for cycle, _, _ in bench.fuse_writes] or [start]) - start
    load = bench.repair_at - bench.sensed_at
    valid, bad = merge_counts(array)
    dut._log.info("FUSE_SENSE_TIME latency=%d records=%d valid=%d bad=%d first=%d last=%d "
                  "merged=%d ready=%d sensed=%d repair_done=%d register_read=%d"
                  % (latency, expected.reads, valid, bad, first, last, merge_end,
                     bench.ready_at - start, bench.sensed_at - start, bench.repair_at - start,
                     first_read.granted - start))
    bench.check(valid >= 20 and bad >= 5, "stimulus merges %d records with %d bad" % (valid, bad))
    bench.check(first == 1, "first efuse_sense in cycle %d after reset, expected 1" % first)
    # a record takes the sense latency plus one cycle while the queue has room
    bound = (expected.reads - 1) * (latency + 1) + NC + 8
    bench.check(last - first <= bound, "sense of %d records took %d cycles, bound %d"
                % (expected.reads, last - first, bound))
    bench.check(bench.sensed_at >= max(bench.ready_at, start + merge_end),
                "sensed before the clear pass end or the last merge write")
    bench.check(bench.repair_at - max(bench.ready_at, start + merge_end) <= LOAD_BUDGET,
                "power-on load took %d cycles" % load)

    # FUSE_SENSE on a file changed through the register port, with records appended
    words = {cid: random_word(rng, 0.3) for cid in rng.sample(range(NC), 5)}
    await bench.write_file(words)
    current = {cid: unpack(words[cid]) if cid in words else expected.words[cid]
               for cid in range(NC)}
    more = {expected.next + k: record(cid, ROW, 0, draw_address(rng, cid, ROW, 0.2))
            for k, cid in enumerate(sorted(words))}
    array.update(more)
    await bench.preload(more)
    mark = bench.cycle
    bench.pulse("sense_start")
    await bench.until(lambda: bench.fuse_dones == 1, 20000, "FUSE_SENSE done")
    await bench.next(4)
    await sense_checked(bench, array, "FUSE_SENSE", words=current, start=mark)
    checks = bench.load_checks
    bench.pulse("load_req")
    await bench.until(lambda: bench.load_checks == checks + 1, 2000, "load after FUSE_SENSE")

    # full array, cut by a reset that lasts one cycle longer than the latency
    array = full_array(rng)
    await bench.preload(array)
    bench.reset(latency + 1)
    await bench.reset_done()
    mark = bench.cycle
    await bench.until(lambda: len([c for c in bench.sense_cycles if c >= mark]) >= 40,
                      2000, "40 senses")
    bench.reset(latency + 1)
    await bench.power_on(limit=40000)
    check_images(bench, sensed_words(array), "power-on load of the full array")
    await sense_checked(bench, array, "full array after a reset in mid-sense",
                        start=bench.reset_end)
    bench.check(int(dut.next_rec.value) == FUSE_RECORDS, "NEXT %d on a full array"
                % int(dut.next_rec.value))

    # spares beyond the memory are not left to program on a full array
    words = sensed_words(array)
    changes = {}
    for cid, slot, addr in ((7, 1, DESCS[7].rows), (3, 6, DESCS[3].width + 56)):
        word = unpack(changes.get(cid, words[cid]))
        word.spares[slot] = fmodel.Spare(valid=True, fresh=True, addr=addr)
        changes[cid] = pack(word)
    await bench.write_file(changes)
    words.update(changes)
    await full_array_program(bench, array, words, False)

    # a spare inside the memory ends FUSE_PROG with an error
    word = unpack(words[3])
    word.spares[7] = fmodel.Spare(valid=True, fresh=True, addr=DESCS[3].width - 1)
    words[3] = pack(word)
    await bench.write_file({3: words[3]})
    await full_array_program(bench, array, words, True)
    bench.finish()


async def full_array_program(bench, array, words, error):
    """FUSE_PROG on a full array: no pulse, the file unchanged, and an err
    pulse only when a spare inside its memory is left to program."""
    dut = bench.dut
    plan = fmodel.program({cid: unpack(value) for cid, value in words.items()}, array,
                          FUSE_RECORDS, DESCS, records=FUSE_RECORDS)
    bench.check(plan.error == error and not plan.written, "model: FUSE_PROG on a full array "
                "gives error %d with %d records" % (plan.error, len(plan.written)))
    errs, dones, pulses = bench.fuse_errs, bench.fuse_dones, len(bench.prog_pulses)
    bench.pulse("prog_start")
    await bench.until(lambda: bench.fuse_dones == dones + 1, 4000, "FUSE_PROG done")
    await bench.next(4)
    raised = bench.fuse_errs - errs
    bench.check(bool(raised) == error, "FUSE_PROG on a full array raised %d err pulses, "
                "expected %s" % (raised, "an error" if error else "none"))
    bench.check(len(bench.prog_pulses) == pulses and not bench.prog_high,
                "program pulse on a full array")
    bench.check(int(dut.next_rec.value) == FUSE_RECORDS, "NEXT %d after FUSE_PROG on a full "
                "array" % int(dut.next_rec.value))
    seen = await bench.read_file()
    bench.compare_file(seen, words, "FUSE_PROG on a full array")


# =============================================================================
# Reset in mid-traffic
# =============================================================================
@cocotb.test(timeout_time=1500, timeout_unit="us")
async def reset_mid_traffic(dut):
    """Resets in mid-traffic, mid-load and mid-clear-pass, each followed by
    requests on every bench port in the first cycle after reset."""
    bench = Bench(dut, seed=41)
    await bench.start()
    await bench.power_on()
    rng = bench.rng

    rounds = ((700, 3, False), (1500, 1, True), (900, 6, True), (0, 2, True), (300, 2, True))
    for round_index, (run, length, loads_on) in enumerate(rounds):
        bench.requesters[RA2].source = ra2_bursts
        bench.requesters[SCHED].source = sched_random
        bench.requesters[CSR].source = csr_sparse
        bench.auto_load = loads_on
        await bench.next(run)
        if round_index == 3:
            await bench.until(lambda: int(dut.chain_shift.value) != 0, 4000, "chain shift")
            await bench.next(rng.randrange(20, 200))
        bench.auto_load = False
        for port in DRIVEN:
            bench.requesters[port].source = None
            bench.requesters[port].queue.clear()
        if round_index == 4:
            bench.reset(2)
            await bench.reset_done()
            await bench.next(rng.randrange(3, NC - 3))

        # requests for the first cycle after reset
        target, other = rng.sample(range(NC), 2)
        data = random_word(rng)
        first_read = Access(False, target)
        first_write = Access(True, other, data)
        later_read = Access(False, other)
        load_busy = int(bench.load_busy_seen)
        bench.reset(length)
        await bench.next()
        bench.requesters[CSR].queue.append(first_read)
        bench.requesters[RA2].queue.append(first_write)
        bench.requesters[SCHED].queue.append(later_read)
        bench.pulse("sense_start")
        dones, loads = bench.fuse_dones, bench.loads_done
        await bench.reset_done()
        end = bench.reset_end
        await bench.power_on()

        bench.check(first_read.raised == end and first_write.raised == end,
                    "requests not raised in the first cycle after reset")
        bench.check(bench.ready_at == end + NC, "clear pass ended %d cycles after reset, "
                    "expected %d" % (bench.ready_at - end, NC))
        bench.check(first_read.granted == bench.ready_at,
                    "register read granted %s cycles after reset, expected at the end of the "
                    "clear pass (%d)" % (first_read.granted - end, bench.ready_at - end))
        bench.check(first_read.result == 0, "first register read returned %s"
                    % show(first_read.result or 0))
        bench.check(later_read.result == data, "scheduler read after the first RA2 write "
                    "returned %s, expected %s" % (show(later_read.result or 0), show(data)))
        bench.check(bench.first_shift > bench.sensed_at, "chain shift in cycle %d after reset, "
                    "before the sense ended in cycle %d" % (bench.first_shift - end,
                                                            bench.sensed_at - end))
        await bench.next(400)
        bench.check(bench.loads_done == loads + 1, "%d loads after reset, expected the power-on "
                    "load only" % (bench.loads_done - loads))
        bench.check(bench.fuse_dones == dones, "FUSE_SENSE taken in the first cycle after reset")
        expected = {cid: 0 for cid in range(NC)}
        expected[other] = data
        seen = await bench.read_file()
        bench.compare_file(seen, expected, "file after reset round %d" % round_index)
        dut._log.info("RESET_ROUND %d length=%d load_busy=%d clear=%d first_read=%d "
                      "repair_done=%d" % (round_index, length, load_busy, bench.ready_at - end,
                                          first_read.granted - end, bench.repair_at - end))
    bench.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def load_request_first_cycle(dut):
    """A load request in the first cycle after reset, with fuse records to merge."""
    bench = Bench(dut, seed=43)
    rng = bench.rng
    array = {}
    for index, cid in enumerate((15, 14, 12, 9, 3, 0, 15, 7)):
        desc = DESCS[cid]
        array[index] = record(cid, ROW, rng.randrange(desc.spare_rows),
                              draw_address(rng, cid, ROW, 0.0))
    # one record beyond the memory among them
    array[len(array)] = record(3, ROW, 2, DESCS[3].rows)
    await bench.start(array=array)
    await bench.power_on()
    words = sensed_words(array)
    check_images(bench, words, "power-on load")

    loads = bench.loads_done
    bench.reset(3)
    await bench.next()
    bench.pulse("load_req")
    await bench.power_on()
    end = bench.reset_end
    dut._log.info("LOAD_FIRST_CYCLE busy=%d first_shift=%d clear=%d sensed=%d repair_done=%d"
                  % (bench.busy_after_reset, bench.first_shift - end, bench.ready_at - end,
                     bench.sensed_at - end, bench.repair_at - end))
    check_images(bench, words, "load requested in the first cycle after reset")
    bench.check(bench.first_shift > bench.sensed_at, "chain shift in cycle %d after reset, "
                "before the fuse sense ended in cycle %d" % (bench.first_shift - end,
                                                            bench.sensed_at - end))
    await bench.next(400)
    bench.check(bench.loads_done == loads + 1, "%d loads after reset, expected the power-on "
                "load only" % (bench.loads_done - loads))
    seen = await bench.read_file()
    bench.compare_file(seen, words, "file after the load")
    bench.finish()


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def reset_mid_program(dut):
    """Reset cutting a FUSE_PROG pulse, the half-programmed record at the next
    sense, and a second FUSE_PROG behind it."""
    bench = Bench(dut, seed=42)
    array = {0: record(1, ROW, 0, 5), 1: record(6, COLUMN, 2, 17)}
    await bench.start(array=array)
    await bench.power_on()
    sensed = await sense_checked(bench, array, "power-on sense")

    words = {cid: pack(word) for cid, word in sensed.words.items()}
    word = unpack(words[3])
    word.spares[0] = fmodel.Spare(valid=True, addr=0x15)
    word.spares[5] = fmodel.Spare(valid=True, fresh=True, addr=0x6A)
    words[3] = pack(word)
    await bench.write_file({3: words[3]})
    plan = fmodel.program({cid: unpack(value) for cid, value in words.items()}, array,
                          sensed.next, DESCS, records=FUSE_RECORDS)
    first_pulses = len(fmodel.program_order(plan.written[0][1]))
    cut_after = first_pulses + 3
    pulses = len(bench.prog_pulses)
    bench.pulse("prog_start")
    await bench.until(lambda: len(bench.prog_pulses) - pulses >= cut_after
                      and bench.prog_high >= 5, 20000, "pulse to cut")
    cut = bench.prog_start_pulse
    bench.reset(3)
    await bench.power_on()
    done = bench.prog_pulses[pulses:]
    bench.check(done == plan.pulses[:cut_after] and cut == plan.pulses[cut_after],
                "pulses before the reset %s then %s, expected %s"
                % (done, cut, plan.pulses[:cut_after + 1]))
    bench.check(bench.prog_cut[-1:] == [cut], "cut pulse not seen")

    # the array holds the first record and the bits of the second pulsed in full
    expected_array = dict(array)
    for index, bit in done:
        expected_array[index] = expected_array.get(index, 0) | 1 << bit
    indexes = range(sensed.next, sensed.next + 3)
    peeked = await bench.peek(indexes)
    for index in indexes:
        bench.check(peeked[index] == expected_array.get(index, 0),
                    "record %d holds %#010x after the cut, expected %#010x"
                    % (index, peeked[index], expected_array.get(index, 0)))
    after = await sense_checked(bench, expected_array, "sense after the cut",
                                start=bench.reset_end)
    bench.check(after.bad == 1, "half-programmed record not counted bad")

    # the spare cut in mid-record is programmed again behind the bad record
    words = {cid: pack(word) for cid, word in after.words.items()}
    word = unpack(words[3])
    word.spares[5] = fmodel.Spare(valid=True, fresh=True, addr=0x6A)
    words[3] = pack(word)
    await bench.write_file({3: words[3]})
    plan = fmodel.program({cid: unpack(value) for cid, value in words.items()},
                          expected_array, after.next, DESCS, records=FUSE_RECORDS)
    dones, pulses = bench.fuse_dones, len(bench.prog_pulses)
    bench.pulse("prog_start")
    await bench.until(lambda: bench.fuse_dones == dones + 1, 20000, "FUSE_PROG done")
    await bench.next(4)
    bench.check(bench.prog_pulses[pulses:] == plan.pulses, "second FUSE_PROG pulses %s, "
                "expected %s" % (bench.prog_pulses[pulses:], plan.pulses))
    bench.check(int(dut.next_rec.value) == plan.next, "NEXT %d, expected %d"
                % (int(dut.next_rec.value), plan.next))
    seen = await bench.read_file()
    bench.compare_file(seen, {cid: pack(word) for cid, word in plan.words.items()},
                       "file after the second FUSE_PROG")
    bench.reset(3)
    await bench.power_on()
    await sense_checked(bench, plan.array, "sense after the second FUSE_PROG",
                        start=bench.reset_end)
    bench.check(bench.efuse_counts() == (0, 1), "eFuse protocol errors and short pulses %s, "
                "expected the one cut pulse" % (bench.efuse_counts(),))
    bench.finish()


# =============================================================================
# Records with 1s missing
# =============================================================================
def ones_of(word):
    return [bit for bit in range(32) if word >> bit & 1]


def drop_bits(word, bits):
    for bit in bits:
        word &= ~(1 << bit)
    return word


def damaged_records(rng, word):
    """Copies of a record with some of its 1s blank: every cut of the
    program order, each single 1, random sets, pairs of one parity lane of
    the former check, and 1s missing from the check field only."""
    ones = ones_of(word)
    order = fmodel.program_order(word)
    damaged = [drop_bits(word, order[cut:]) for cut in range(1, len(order))]
    damaged += [drop_bits(word, [bit]) for bit in ones]
    for _ in range(6):
        damaged.append(drop_bits(word, rng.sample(ones, rng.randint(2, len(ones) - 1))))
    for lane in range(6):
        pair = [bit for bit in ones if bit >= 6 and (bit - 6) % 6 == lane][:2]
        if len(pair) == 2:
            damaged.append(drop_bits(word, pair))
    check_ones = [bit for bit in ones if bit < 5]
    if check_ones:
        damaged.append(drop_bits(word, check_ones))
    return [value for value in damaged if value not in (0, word)]


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def fuse_missing_ones(dut):
    """Records with any set of their 1s blank, as a cut FUSE_PROG or a weak
    bit leaves them, are bad at the sense, and the valid records between
    them still merge."""
    bench = Bench(dut, seed=47)
    rng = bench.rng

    # A row record for collar 0x82 cut after bit 23 keeps the marker and the
    # low fields but reads collar 0, which an interleaved parity accepts.
    cut_82 = drop_bits(record(0x82, ROW, 0, 5), range(24, 31))
    sources = [record(3, COLUMN, 1, 77), record(7, ROW, 3, 1000), record(0, ROW, 1, 15),
               record(15, COLUMN, 3, 35), record(12, ROW, 0, 0)]
    array = {0: cut_82}
    index = 1
    for word in sources:
        for damaged in damaged_records(rng, word)[:40]:
            if index >= FUSE_RECORDS - 1:
                break
            array[index] = damaged
            index += 1
        if index < FUSE_RECORDS - 1:
            array[index] = word
            index += 1
    kinds = collections.Counter(fmodel.classify(word, DESCS) for word in array.values())
    damaged_kinds = collections.Counter(
        fmodel.classify(word, DESCS) for word in array.values() if word not in sources)
    bench.check(damaged_kinds == collections.Counter({"bad": len(array) - len(sources)}),
                "model: damaged records classed %s" % dict(damaged_kinds))
    bench.check(fmodel.classify(cut_82, DESCS) == "bad" and fmodel.decode(cut_82).collar == 0,
                "model: cut record %#010x classed %s" % (cut_82, fmodel.classify(cut_82, DESCS)))

    await bench.start(array=array)
    await bench.power_on()
    sensed = await sense_checked(bench, array, "power-on sense")
    bench.check(sensed.bad == kinds["bad"] and sensed.next == len(array),
                "model: sense reads %d records with %d bad, expected %d with %d"
                % (sensed.next, sensed.bad, len(array), kinds["bad"]))
    check_images(bench, sensed_words(array), "power-on load")
    dut._log.info("FUSE_MISSING_ONES records=%d bad=%d valid=%d"
                  % (len(array), kinds["bad"], kinds["valid"]))
    bench.finish()


# =============================================================================
# Runner
# =============================================================================
MAIN_CASES = ["register_wait_ra2_stream", "register_wait_mixed_traffic",
              "fuse_addresses_beyond_memory", "sense_latency", "reset_mid_traffic",
              "load_request_first_cycle", "reset_mid_program", "fuse_missing_ones"]


def _file_list(name):
    return [ROOT / line.strip() for line in (ROOT / name).read_text().splitlines()
            if line.strip().endswith(".sv")]


def _build(name, latency, macros=False):
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env

    sources = ([HERE / "hmb_rrf_tb.vlt", ROOT / "rtl" / "pkg" / "hmb_pkg.sv",
                ROOT / "rtl" / "build" / "test" / "hmb_build_pkg.sv"]
               + _file_list("rtl/if/if.f") + _file_list("rtl/common/common.f")
               + _file_list("rtl/common/common_sva.f") + _file_list("rtl/rrf/rrf.f")
               + _file_list("rtl/rrf/rrf_sva.f") + _file_list("rtl/fuse/fuse.f")
               + _file_list("rtl/fuse/fuse_sva.f") + _file_list("rtl/rdist/rdist.f")
               + _file_list("rtl/rdist/rdist_sva.f")
               + [ROOT / "dv" / "tb" / "hmb_efuse_model.sv", HERE / "hmb_rrf_tb.sv"])
    args = None
    if macros:
        sources += _file_list("rtl/common/macros.f")
        args = hmb_env.SIM_ARGS + ["-DHMB_RAM_MACROS"]
    hmb_env.sim_build(name, "hmb_rrf_tb", sources, parameters={"EFUSE_SENSE_LAT": latency},
                      args=args, public=False, timescale=None)
    return hmb_env


def _run(name, latency, cases, label, macros=False, plusargs=None):
    hmb_env = _build(name, latency, macros)
    total, failed = hmb_env.sim_run(name, "hmb_rrf_tb", "test_rrf", testcase=cases,
                                    label=label, plusargs=plusargs)
    log = hmb_env.sim_log(name, label)
    errors = [line.strip() for line in log.splitlines() if " ERROR " in line][:10]
    assert total == len(cases) and failed == 0, "%d of %d cocotb tests failed\n%s\n%s" % (
        failed, total, "\n".join(errors), hmb_env.failure_text(log))


@pytest.mark.parametrize("case", MAIN_CASES)
def test_rrf_bench(case):
    _run("unit_rrf", 2, [case], case)


# The register file words sit in register file macros in this build.
def test_rrf_ram_macros():
    _run("unit_rrf_macros", 2, MAIN_CASES, "ram_macros", macros=True)


# The eFuse model takes its sense latency at run time, so every latency
# shares the bench model.
@pytest.mark.parametrize("latency", SENSE_LATENCIES)
def test_rrf_sense_latency(latency):
    plusargs = ["+verilator+rand+reset+2", "+verilator+seed+1", "+EFUSE_SENSE_LAT=%d" % latency]
    _run("unit_rrf", 2, ["sense_latency"], "sense_latency_%d" % latency, plusargs=plusargs)


# =============================================================================
# Chain field limit
# =============================================================================
# A collar of more than 16,384 rows needs one row address bit more than an RRF
# spare holds. The streamer of its chain must stop the elaboration, because it
# would otherwise stream the address cut to its low bits.
def _lint_chain(folder, table, chain):
    package = folder / "hmb_build_pkg.sv"
    package.write_text(table)
    result = subprocess.run(
        ["verilator", "--lint-only", "--top-module", "hmb_rdist_chain", "-GCHAIN=%d" % chain,
         str(ROOT / "rtl" / "pkg" / "hmb_pkg.sv"), str(package),
         str(ROOT / "rtl" / "rdist" / "hmb_rdist_chain.sv")],
        capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


def test_rdist_wide_field(tmp_path):
    collar, rows = 7, 20000
    row_bits = (rows - 1).bit_length()
    chain = DESCS[collar].chain
    table = (ROOT / "rtl" / "build" / "test" / "hmb_build_pkg.sv").read_text()
    line = re.search(r"^\s*8'd%d\s*: d = .*$" % collar, table, re.MULTILINE).group(0)
    wide = re.sub(r"rows: 15'd\d+", "rows: 15'd%d" % rows, line)
    wide = re.sub(r"row_bits: 4'd\d+", "row_bits: 4'd%d" % row_bits, wide)
    assert "rows: 15'd%d" % rows in wide and "row_bits: 4'd%d" % row_bits in wide, wide

    status, output = _lint_chain(tmp_path, table, chain)
    assert status == 0 and "does not fit" not in output, output

    status, output = _lint_chain(tmp_path, table.replace(line, wide), chain)
    message = "a kept field of %d bits does not fit" % (row_bits + 1)
    assert status != 0 and message in output, output
