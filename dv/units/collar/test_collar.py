# =============================================================================
# test_collar.py : collar unit tests
# =============================================================================

import copy
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from collar_model import (
    BG_CHECKER,
    BG_COL_STRIPE,
    BG_ROW_STRIPE,
    BG_SOLID,
    KIND_END,
    KIND_OP,
    KIND_SELECT,
    PORT_DW,
    Cmd,
    CollarModel,
    Desc,
    Inputs,
    Sram,
    build_image,
    expand,
    unpack_fail,
)

# -----------------------------------------------------------------------------
# Units of the harness (hmb_collar_tb.sv)
# -----------------------------------------------------------------------------
UNITS = [
    Desc(ident=3, rows=16, mux=0, width=8, lat=1, spare_rows=4, spare_cols=4),
    Desc(ident=77, rows=12, mux=1, width=16, lat=2, spare_rows=2, spare_cols=3),
    Desc(ident=250, rows=20, mux=2, width=144, lat=3, spare_rows=4, spare_cols=4),
    Desc(ident=0, rows=8, mux=0, width=12, lat=2, spare_rows=0, spare_cols=0),
    Desc(ident=129, rows=5, mux=3, width=33, lat=1, spare_rows=1, spare_cols=1),
    Desc(ident=14, rows=4, mux=4, width=20, lat=3, spare_rows=3, spare_cols=2),
    # the geometry of unit 0 under another ID and row count
    Desc(ident=201, rows=12, mux=0, width=8, lat=1, spare_rows=4, spare_cols=4),
]
SHARED = (0, 6)

NUM_FAULTS = 4
ALL_BGS = (BG_SOLID, BG_CHECKER, BG_ROW_STRIPE, BG_COL_STRIPE)

# SRAM contents persist across tests in one simulation, and so do the mirrors
SRAMS = [Sram(desc) for desc in UNITS]


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Stim:
    """Per-cycle inputs of one unit."""

    def __init__(self, desc, repair_done=1):
        self.desc = desc
        self.cycles = []
        self.repair_done = repair_done
        self.tag = 0
        self.marks = {}

    def _base(self):
        return Inputs(repair_done=self.repair_done)

    def mark(self, name):
        self.marks[name] = len(self.cycles)

    def idle(self, count=1):
        for _ in range(count):
            self.cycles.append(self._base())

    def command(self, cmd):
        inp = self._base()
        inp.cmd = cmd
        self.cycles.append(inp)

    def select(self, ident=None):
        ident = self.desc.ident if ident is None else ident
        self.command(Cmd(kind=KIND_SELECT, addr=ident, tag=self._next_tag()))

    def op(self, addr, write, data, bg, row_par=None, col_par=None):
        if row_par is None:
            row_par = (addr >> self.desc.mux) & 1
        if col_par is None:
            col_par = addr & 1
        self.command(Cmd(kind=KIND_OP, write=write, data=data, bg=bg,
                         row_par=row_par, col_par=col_par, addr=addr,
                         tag=self._next_tag()))

    def end(self):
        self.command(Cmd(kind=KIND_END, tag=self._next_tag()))

    def _next_tag(self):
        tag = self.tag
        self.tag = (self.tag + 1) & 0x3F
        return tag

    def chain(self, bits):
        """Shift a bit list into the chain with repair_done low."""
        self.repair_done = 0
        for bit in bits:
            inp = self._base()
            inp.chain_shift = 1
            inp.chain_si = bit
            self.cycles.append(inp)
        self.idle(2)
        self.repair_done = 1

    def load(self, image):
        self.chain([(image >> k) & 1 for k in range(self.desc.img_len)])

    def reset(self, count):
        for _ in range(count):
            inp = self._base()
            inp.rst_n = 0
            self.cycles.append(inp)

    def pad(self, length):
        self.idle(length - len(self.cycles))

    def func(self, addr, write=0, wdata=0, wmask=0, req=1):
        inp = self._base()
        inp.func_req = req
        inp.func_we = write
        inp.func_addr = addr
        inp.func_wdata = wdata
        inp.func_wmask = wmask
        self.cycles.append(inp)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.handles = [dut.g_unit[k] for k in range(len(UNITS))]
        self.models = [CollarModel(desc, SRAMS[k]) for k, desc in enumerate(UNITS)]
        self.errors = []
        self.checked = 0
        self.trace = [[] for _ in UNITS]
        self.cycle = 0
        self.low_edges = 0

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        for k in range(len(UNITS)):
            self.drive(k, Inputs(repair_done=0))
            self.set_faults(k, [])
        await self.reset()

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def drive(self, unit, inp):
        handle = self.handles[unit]
        handle.cmd.value = inp.cmd.pack()
        handle.chain_shift.value = inp.chain_shift
        handle.chain_si.value = inp.chain_si
        handle.repair_done.value = inp.repair_done
        handle.func_req.value = inp.func_req
        handle.func_we.value = inp.func_we
        handle.func_addr.value = inp.func_addr
        handle.func_wdata.value = inp.func_wdata
        handle.func_wmask.value = inp.func_wmask

    def set_faults(self, unit, faults):
        """faults: list of (spare, location, bit, value)."""
        assert len(faults) <= NUM_FAULTS
        handle = self.handles[unit]
        enable = spare = loc = bit = value = 0
        for index, (f_spare, f_loc, f_bit, f_value) in enumerate(faults):
            enable |= 1 << index
            spare |= f_spare << index
            loc |= f_loc << (14 * index)
            bit |= f_bit << (8 * index)
            value |= f_value << index
        handle.fault_en.value = enable
        handle.fault_spare.value = spare
        handle.fault_loc.value = loc
        handle.fault_bit.value = bit
        handle.fault_value.value = value
        self.models[unit].sram.faults = list(faults)

    def sample(self, unit):
        handle = self.handles[unit]
        return dict(
            req=int(handle.mem_req.value),
            we=int(handle.mem_we.value),
            addr=int(handle.mem_addr.value),
            spare_en=int(handle.mem_spare_row_en.value),
            spare_row=int(handle.mem_spare_row.value),
            wdata=int(handle.mem_wdata.value),
            wmask=int(handle.mem_wmask.value),
            fail=int(handle.fail.value),
            busy=int(handle.func_busy.value),
            func_rdata=int(handle.func_rdata.value),
            chain_so=int(handle.chain_so.value),
        )

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            for unit in range(len(UNITS)):
                if int(self.handles[unit].func_busy.value) != 1:
                    self.error(f"unit {unit}: func_busy low in reset")
                self.checked += 1
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for model in self.models:
            model.reset()
        for unit in range(len(UNITS)):
            self.drive(unit, Inputs(repair_done=0))

    def compare(self, unit, exp, got, payload=True):
        where = f"unit {unit} cycle {self.cycle}"
        port = exp["port"]
        self.checked += 1
        if got["req"] != port["req"]:
            self.error(f"{where}: mem_req {got['req']} expected {port['req']}")
            return
        if port["req"]:
            for name in ("we", "addr", "spare_en"):
                if got[name] != port[name]:
                    self.error(f"{where}: mem_{name} {got[name]:#x} expected {port[name]:#x}")
            if port["spare_en"] and got["spare_row"] != port["spare_row"]:
                self.error(f"{where}: mem_spare_row {got['spare_row']} expected {port['spare_row']}")
            if port["we"]:
                for name in ("wdata", "wmask"):
                    if got[name] != port[name]:
                        self.error(f"{where}: mem_{name} {got[name]:#x} expected {port[name]:#x}")
        got_fail = unpack_fail(got["fail"])
        exp_fail = unpack_fail(exp["fail"])
        if payload:
            fail_ok = got["fail"] == exp["fail"]
        else:
            fail_ok = all(got_fail[key] == exp_fail[key] for key in ("valid", "last"))
        if not fail_ok:
            self.error(f"{where}: fail {got_fail} expected {exp_fail}")
        if got["busy"] != exp["busy"]:
            self.error(f"{where}: func_busy {got['busy']} expected {exp['busy']}")
        if got["chain_so"] != exp["chain_so"]:
            self.error(f"{where}: chain_so {got['chain_so']} expected {exp['chain_so']}")
        if exp["func_rdata"] is not None and got["func_rdata"] != exp["func_rdata"]:
            self.error(f"{where}: func_rdata {got['func_rdata']:#x} expected {exp['func_rdata']:#x}")

    async def run(self, stims, tail=12):
        """Play every unit's stimulus side by side and check each cycle."""
        for trace in self.trace:
            trace.clear()
        length = max(len(stim.cycles) for stim in stims if stim is not None) + tail
        for step in range(length):
            await RisingEdge(self.dut.clk)
            inputs = []
            for unit, stim in enumerate(stims):
                if stim is None:
                    inp = Inputs(repair_done=1)
                elif step < len(stim.cycles):
                    inp = stim.cycles[step]
                else:
                    inp = Inputs(repair_done=stim.repair_done)
                inputs.append(inp)
                self.drive(unit, inp)
            self.dut.rst_n.value = inputs[0].rst_n
            await ReadOnly()
            # Only the valid and last bits of the fail word are reset, so its
            # other fields are checked from the second reset edge on.
            payload = self.low_edges != 1
            for unit, inp in enumerate(inputs):
                exp = self.models[unit].step(copy.copy(inp))
                got = self.sample(unit)
                self.trace[unit].append(got)
                self.compare(unit, exp, got, payload)
            self.low_edges = self.low_edges + 1 if inputs[0].rst_n == 0 else 0
            self.cycle += 1
        await FallingEdge(self.dut.clk)

    def finish(self):
        assert self.checked > 0, "nothing was checked"
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


async def make_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def fails_of(trace):
    """(cycle, fail dict) of every fail word in a unit's trace."""
    words = []
    for cycle, got in enumerate(trace):
        word = unpack_fail(got["fail"])
        if word["valid"] or word["last"]:
            words.append((cycle, word))
    return words


def sample_addresses(desc, count, rng):
    if desc.words <= count:
        return list(range(desc.words))
    return sorted(rng.sample(range(desc.words), count))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_backgrounds(dut):
    """Every background and data value on every unit, with exact latencies."""
    bench = await make_bench(dut)
    rng = random.Random(1)
    stims = []
    for desc in UNITS:
        stim = Stim(desc)
        stim.idle(2)
        stim.select()
        addrs = sample_addresses(desc, 12, rng)
        for bg in ALL_BGS:
            for data in (0, 1):
                for addr in addrs:
                    stim.op(addr, 1, data, bg)
                for addr in addrs:
                    stim.op(addr, 0, data, bg)
                # inverted data fails every IO
                stim.op(addrs[0], 0, data ^ 1, bg)
        # a mismatched background fails a pattern of IOs
        stim.op(addrs[-1], 1, 0, BG_ROW_STRIPE, row_par=1, col_par=0)
        stim.op(addrs[-1], 0, 0, BG_COL_STRIPE, row_par=1, col_par=0)
        stim.end()
        stims.append(stim)
    await bench.run(stims)

    for unit, desc in enumerate(UNITS):
        trace = bench.trace[unit]
        words = fails_of(trace)
        first_op = next(k for k, inp in enumerate(stims[unit].cycles) if inp.cmd.kind == KIND_OP)
        first_req = next(k for k, got in enumerate(trace) if got["req"])
        assert first_req - first_op == 2, f"unit {unit}: port latency {first_req - first_op}"
        read_fail = [w for w in words if not w[1]["last"]]
        assert len(read_fail) == 9, f"unit {unit}: {len(read_fail)} read fails"
        # first inverted read is op index 2 * len(addrs) of the first pass
        fail_cycle, word = read_fail[0]
        assert word["bits"] == desc.io_mask
        assert word["collar"] == desc.ident
        ends = [w for w in words if w[1]["last"]]
        assert len(ends) == 1 and ends[0][0] > read_fail[-1][0]
        end_cmd = next(k for k, inp in enumerate(stims[unit].cycles) if inp.cmd.kind == KIND_END)
        assert ends[0][0] - end_cmd == 3 + desc.lat, f"unit {unit}: END latency"
        assert ends[0][1]["tag"] == stims[unit].cycles[end_cmd].cmd.tag
        assert ends[0][1]["bits"] == 0
    bench.finish()


@cocotb.test()
async def test_read_latency(dut):
    """A failing read returns its fail word 3 + read_lat cycles after the OP."""
    bench = await make_bench(dut)
    stims = []
    for desc in UNITS:
        stim = Stim(desc)
        stim.select()
        stim.op(1, 1, 0, BG_SOLID)
        stim.idle(3)
        stim.mark("read")
        stim.op(1, 0, 1, BG_SOLID)
        stim.end()
        stims.append(stim)
    await bench.run(stims)
    for unit, desc in enumerate(UNITS):
        words = fails_of(bench.trace[unit])
        assert len(words) == 2
        (fail_cycle, word), (end_cycle, end_word) = words
        assert fail_cycle - stims[unit].marks["read"] == 3 + desc.lat
        assert word["bits"] == desc.io_mask and not word["last"]
        assert word["tag"] == stims[unit].cycles[stims[unit].marks["read"]].cmd.tag
        assert end_word["last"] and end_cycle == fail_cycle + 1
    bench.finish()


@cocotb.test()
async def test_stuck_faults(dut):
    """Stuck-at cells give fail words with the faulty IOs."""
    bench = await make_bench(dut)
    rng = random.Random(2)
    stims = []
    expected = []
    for unit, desc in enumerate(UNITS):
        faults = []
        locs = rng.sample(range(desc.words), 3)
        for loc in locs:
            faults.append((False, loc, rng.randrange(desc.width), rng.randrange(2)))
        bench.set_faults(unit, faults)
        stim = Stim(desc)
        stim.select()
        for data in (0, 1):
            for addr in range(desc.words):
                stim.op(addr, 1, data, BG_SOLID)
            for addr in range(desc.words):
                stim.op(addr, 0, data, BG_SOLID)
        stim.end()
        stims.append(stim)
        expected.append({(loc, data) for (_, loc, _, value) in faults for data in (0, 1)
                         if value != data})
    await bench.run(stims)
    for unit, desc in enumerate(UNITS):
        reads = [w for _, w in fails_of(bench.trace[unit]) if not w["last"]]
        assert len(reads) == len(expected[unit]), f"unit {unit}"
        bench.set_faults(unit, [])
    bench.finish()


def row_case(desc):
    """Row spare image with a double match on row 2 and an invalid spare on row 3."""
    last_row = desc.rows - 1
    if desc.spare_rows >= 4:
        rows = [(1, 2), (1, last_row), (1, 2), (0, 3)]
        winner = {2: 2, last_row: 1}
    elif desc.spare_rows == 3:
        rows = [(1, 2), (1, 2), (0, 3)]
        winner = {2: 1}
    elif desc.spare_rows == 2:
        rows = [(1, 2), (1, 2)]
        winner = {2: 1}
    elif desc.spare_rows == 1:
        rows = [(1, 2)]
        winner = {2: 0}
    else:
        rows = []
        winner = {}
    return rows, winner


@cocotb.test()
async def test_row_repair(dut):
    """Row spares redirect accesses, the higher index wins, in test and functional mode."""
    bench = await make_bench(dut)
    stims = []
    cases = []
    for unit, desc in enumerate(UNITS):
        rows, winner = row_case(desc)
        image = build_image(desc, rows=rows)
        cases.append((rows, winner))
        stim = Stim(desc)
        if desc.img_len:
            stim.load(image)
        # a stuck cell in main row 2 and in a losing spare row is never seen
        faults = []
        if desc.spare_rows >= 1:
            faults.append((False, 2 << desc.mux, 0, 1))
        if desc.spare_rows >= 2:
            faults.append((True, 0 << desc.mux, 0, 1))
        bench.set_faults(unit, faults)
        stim.select()
        for row in range(min(desc.rows, 6)):
            for col in range(1 << desc.mux):
                addr = (row << desc.mux) | col
                stim.op(addr, 1, 0, BG_SOLID)
                stim.op(addr, 0, 0, BG_SOLID)
        stim.end()
        stim.idle(4 + desc.lat)
        stim.mark("func")
        for row in range(min(desc.rows, 6)):
            stim.func(row << desc.mux, write=1, wdata=0x5A, wmask=(1 << desc.width) - 1)
            stim.func(row << desc.mux)
        stims.append(stim)
    await bench.run(stims)

    for unit, desc in enumerate(UNITS):
        rows, winner = cases[unit]
        seen = {}
        for got in bench.trace[unit]:
            if got["req"]:
                row = got["addr"] >> desc.mux
                seen.setdefault(row, set()).add((got["spare_en"], got["spare_row"] if got["spare_en"] else 0))
        for row, accesses in seen.items():
            want = (1, winner[row]) if row in winner else (0, 0)
            assert accesses == {want}, f"unit {unit} row {row}: {accesses} expected {want}"
        assert not [w for _, w in fails_of(bench.trace[unit]) if not w["last"]], f"unit {unit}"
        bench.set_faults(unit, [])
    bench.finish()


def col_case(desc):
    """Column spare image with two spares on IO 5 and an invalid spare."""
    high_io = min(5, desc.width - 1)
    if desc.spare_cols >= 4:
        cols = [(1, high_io), (1, high_io), (1, 2), (0, 7 % desc.width)]
    elif desc.spare_cols == 3:
        cols = [(1, high_io), (1, high_io), (0, 2)]
    elif desc.spare_cols == 2:
        cols = [(1, high_io), (1, high_io)]
    elif desc.spare_cols == 1:
        cols = [(1, high_io)]
    else:
        cols = []
    winner = {}
    losers = []
    for spare, (valid, io) in enumerate(cols):
        if valid:
            if io in winner:
                losers.append(winner[io])
            winner[io] = spare
    return cols, winner, losers


@cocotb.test()
async def test_column_repair(dut):
    """Spare IOs take the data and mask of their IO and replace it on reads."""
    bench = await make_bench(dut)
    rng = random.Random(3)
    stims = []
    cases = []
    for unit, desc in enumerate(UNITS):
        cols, winner, losers = col_case(desc)
        cases.append((cols, winner))
        image = build_image(desc, cols=cols)
        stim = Stim(desc)
        if desc.img_len:
            stim.load(image)
        # the repaired IO is stuck in the array, and so is a losing spare IO
        faults = []
        for io in winner:
            faults.append((False, 1, io, 1))
        for spare in losers:
            faults.append((False, 1, PORT_DW + spare, 1))
        bench.set_faults(unit, faults)
        stim.select()
        for bg in ALL_BGS:
            for data in (0, 1):
                stim.op(1, 1, data, bg)
                stim.op(1, 0, data, bg)
        stim.end()
        stim.idle(4 + desc.lat)
        stim.mark("func")
        for _ in range(6):
            wdata = rng.getrandbits(PORT_DW)
            wmask = rng.getrandbits(PORT_DW)
            stim.func(1, write=1, wdata=wdata, wmask=wmask)
            stim.func(1)
            stim.idle(desc.lat)
        stims.append(stim)
    await bench.run(stims)

    for unit, desc in enumerate(UNITS):
        cols, winner = cases[unit]
        spare_writes = 0
        for got in bench.trace[unit]:
            if got["req"] and got["we"]:
                word_bits = got["wdata"] & desc.io_mask
                for j, (valid, io) in enumerate(cols):
                    lane = (got["wdata"] >> (PORT_DW + j)) & 1
                    mask = (got["wmask"] >> (PORT_DW + j)) & 1
                    if valid:
                        assert lane == ((word_bits >> io) & 1)
                        spare_writes += mask
                    else:
                        assert lane == 0 and mask == 0
                assert got["wdata"] >> (PORT_DW + len(cols)) == 0
        if cols:
            assert spare_writes > 0, f"unit {unit}: no spare IO written"
        assert not [w for _, w in fails_of(bench.trace[unit]) if not w["last"]], f"unit {unit}"
        bench.set_faults(unit, [])
    bench.finish()


@cocotb.test()
async def test_column_winner_fault(dut):
    """A stuck cell on the winning spare IO is reported on the repaired IO."""
    bench = await make_bench(dut)
    stims = []
    targets = []
    for unit, desc in enumerate(UNITS):
        cols, winner, _ = col_case(desc)
        stim = Stim(desc)
        if desc.img_len:
            stim.load(build_image(desc, cols=cols))
        faults = [(False, 2, PORT_DW + spare, 1) for io, spare in winner.items()]
        bench.set_faults(unit, faults)
        targets.append(sum(1 << io for io in winner))
        stim.select()
        stim.op(2, 1, 0, BG_SOLID)
        stim.op(2, 0, 0, BG_SOLID)
        stim.end()
        stims.append(stim)
    await bench.run(stims)
    for unit, desc in enumerate(UNITS):
        reads = [w for _, w in fails_of(bench.trace[unit]) if not w["last"]]
        if targets[unit]:
            assert len(reads) == 1 and reads[0]["bits"] == targets[unit], f"unit {unit}"
        else:
            assert not reads
        bench.set_faults(unit, [])
    bench.finish()


@cocotb.test()
async def test_functional_blocking(dut):
    """func_busy covers repair_done low and the whole test, and blocks requests."""
    bench = await make_bench(dut)
    stims = []
    for desc in UNITS:
        stim = Stim(desc, repair_done=0)
        stim.mark("blocked")
        for addr in range(4):
            stim.func(addr, write=1, wdata=0xFFFF, wmask=0xFFFF)
        stim.repair_done = 1
        stim.mark("open")
        for addr in range(4):
            stim.func(addr, write=1, wdata=0x1234, wmask=0xFFFF)
        stim.select()
        stim.mark("selected")
        for addr in range(4):
            inp = Inputs(cmd=Cmd(kind=KIND_OP, write=0, addr=addr, tag=addr + 1),
                         func_req=1, func_we=1, func_addr=addr)
            stim.cycles.append(inp)
        stim.end()
        for _ in range(8):
            stim.func(0)
        stims.append(stim)
    await bench.run(stims)
    for unit, desc in enumerate(UNITS):
        trace = bench.trace[unit]
        marks = stims[unit].marks
        for k in range(marks["blocked"], marks["open"]):
            assert trace[k]["busy"] == 1 and trace[k]["req"] == 0
        for k in range(marks["open"], marks["selected"] - 1):
            assert trace[k]["busy"] == 0 and trace[k]["req"] == 1
        end_word = [c for c, w in fails_of(trace) if w["last"]]
        assert len(end_word) == 1
        for k in range(marks["selected"] - 1, end_word[0]):
            assert trace[k]["busy"] == 1, f"unit {unit} cycle {k}"
        assert trace[end_word[0]]["busy"] == 0
    bench.finish()


@cocotb.test()
async def test_chain_segment(dut):
    """The repair register shifts toward chain_so and returns its old content."""
    bench = await make_bench(dut)
    rng = random.Random(4)
    stims = []
    images = []
    for desc in UNITS:
        first = rng.getrandbits(desc.img_len) if desc.img_len else 0
        second = rng.getrandbits(desc.img_len) if desc.img_len else 0
        images.append((first, second))
        stim = Stim(desc)
        stim.mark("first")
        stim.load(first)
        stim.idle(3)
        stim.mark("second")
        bits = [(second >> k) & 1 for k in range(desc.img_len)]
        stim.repair_done = 0
        for k, bit in enumerate(bits):
            # pauses in the shift hold the register
            if k % 7 == 3:
                stim.idle()
            inp = stim._base()
            inp.chain_shift = 1
            inp.chain_si = bit
            stim.cycles.append(inp)
        stim.idle()
        stim.repair_done = 1
        if not desc.img_len:
            for bit in (1, 0, 1, 1):
                inp = stim._base()
                inp.chain_si = bit
                stim.cycles.append(inp)
        stims.append(stim)
    await bench.run(stims)
    for unit, desc in enumerate(UNITS):
        trace = bench.trace[unit]
        stim = stims[unit]
        first, _ = images[unit]
        start = stim.marks["second"]
        out = []
        for k in range(start, len(stim.cycles)):
            if stim.cycles[k].chain_shift:
                out.append(trace[k]["chain_so"])
        assert out == [(first >> k) & 1 for k in range(desc.img_len)], f"unit {unit}"
        if not desc.img_len:
            for k, inp in enumerate(stim.cycles):
                assert trace[k]["chain_so"] == inp.chain_si
    bench.finish()


@cocotb.test()
async def test_end_after_fail(dut):
    """END follows the last read's fail word on the next cycle."""
    bench = await make_bench(dut)
    stims = []
    for desc in UNITS:
        stim = Stim(desc)
        stim.select()
        stim.op(0, 1, 1, BG_CHECKER)
        stim.op(0, 0, 0, BG_CHECKER)
        stim.end()
        stims.append(stim)
    await bench.run(stims)
    for unit, desc in enumerate(UNITS):
        words = fails_of(bench.trace[unit])
        assert len(words) == 2
        (c_read, w_read), (c_end, w_end) = words
        assert c_end == c_read + 1
        assert w_read["bits"] == desc.io_mask and not w_read["last"]
        assert w_end["last"] and w_end["collar"] == desc.ident
        assert w_end["tag"] == (w_read["tag"] + 1) & 0x3F
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random images, faults, sessions and functional traffic against the model."""
    bench = await make_bench(dut)
    rng = random.Random(int(os.environ.get("COLLAR_SEED", "5")))
    stims = []
    for unit, desc in enumerate(UNITS):
        stim = Stim(desc)
        faults = []
        for _ in range(rng.randrange(NUM_FAULTS + 1)):
            spare = rng.random() < 0.3 and desc.spare_rows > 0
            loc = rng.randrange((4 << desc.mux) if spare else desc.words)
            bit = rng.randrange(PORT_DW + 4) if rng.random() < 0.2 else rng.randrange(desc.width)
            faults.append((spare, loc, bit, rng.randrange(2)))
        bench.set_faults(unit, faults)
        for _ in range(3):
            if desc.img_len:
                rows = [(rng.randrange(2), rng.randrange(desc.rows)) for _ in range(desc.spare_rows)]
                cols = [(rng.randrange(2), rng.randrange(1 << desc.io_bits))
                        for _ in range(desc.spare_cols)]
                stim.load(build_image(desc, rows=rows, cols=cols))
            stim.select()
            for _ in range(rng.randrange(20, 60)):
                if rng.random() < 0.1:
                    stim.idle(rng.randrange(1, 3))
                stim.op(rng.randrange(desc.words), rng.randrange(2), rng.randrange(2),
                        rng.choice(ALL_BGS), rng.randrange(2), rng.randrange(2))
            stim.end()
            stim.idle(rng.randrange(0, 6))
            for _ in range(rng.randrange(5, 20)):
                stim.func(rng.randrange(desc.words), write=rng.randrange(2),
                          wdata=rng.getrandbits(PORT_DW), wmask=rng.getrandbits(PORT_DW),
                          req=int(rng.random() < 0.8))
        stims.append(stim)
    await bench.run(stims)
    for unit in range(len(UNITS)):
        bench.set_faults(unit, [])
    total = sum(len(fails_of(trace)) for trace in bench.trace)
    assert total > 0
    bench.finish()


@cocotb.test()
async def test_shared_geometry(dut):
    """Two collars of one geometry answer only their own ID and return it."""
    bench = await make_bench(dut)
    stims = [None] * len(UNITS)
    for unit, other in (SHARED, SHARED[::-1]):
        desc = UNITS[unit]
        stim = Stim(desc)
        stim.idle(2)
        stim.mark("foreign")
        stim.select(UNITS[other].ident)
        stim.idle(4)
        stim.select()
        stim.op(5, 1, 0, BG_SOLID)
        stim.op(5, 0, 1, BG_SOLID)
        stim.end()
        stims[unit] = stim
    await bench.run(stims)
    for unit, other in (SHARED, SHARED[::-1]):
        trace = bench.trace[unit]
        foreign = stims[unit].marks["foreign"]
        assert all(got["busy"] == 0 and got["req"] == 0
                   for got in trace[foreign:foreign + 5]), f"unit {unit} took a foreign SELECT"
        words = fails_of(trace)
        assert len(words) == 2, f"unit {unit}: {len(words)} fail words"
        for _, word in words:
            assert word["collar"] == UNITS[unit].ident != UNITS[other].ident
    bench.finish()


@cocotb.test()
async def test_reset_mid_session(dut):
    """A reset in mid-test releases the collar and clears its repair register."""
    bench = await make_bench(dut)
    rng = random.Random(6)
    stims = [Stim(desc) for desc in UNITS]
    for stim, desc in zip(stims, UNITS):
        if desc.img_len:
            stim.load(rng.getrandbits(desc.img_len))
    length = max(len(stim.cycles) for stim in stims)
    for stim, desc in zip(stims, UNITS):
        stim.pad(length)
        stim.select()
        for _ in range(10):
            stim.op(rng.randrange(desc.words), rng.randrange(2), 0, BG_SOLID)
    length = max(len(stim.cycles) for stim in stims)
    for stim, desc in zip(stims, UNITS):
        stim.pad(length)
        stim.mark("reset")
        stim.reset(2)
        # functional access in the first cycle after reset
        stim.mark("after")
        stim.func(0, write=1, wdata=0xA5, wmask=0xFF)
        stim.func(0)
        stim.idle(desc.lat)
        stim.select()
        stim.op(0, 0, 0, BG_SOLID)
        stim.end()
    await bench.run(stims)
    for unit, desc in enumerate(UNITS):
        trace = bench.trace[unit]
        after = stims[unit].marks["after"]
        assert trace[after]["busy"] == 0 and trace[after]["req"] == 1, f"unit {unit}"
        assert trace[after]["spare_en"] == 0
        assert trace[after]["wmask"] >> PORT_DW == 0
        for k in range(stims[unit].marks["reset"] + 1, after):
            assert trace[k]["busy"] == 1 and trace[k]["req"] == 0
    bench.finish()


@cocotb.test()
async def test_background_values(dut):
    """Written words match hand-computed patterns for two geometries."""
    bench = await make_bench(dut)
    stims = []
    for desc in UNITS:
        stim = Stim(desc)
        stim.select()
        for bg in ALL_BGS:
            stim.op(0, 1, 0, bg, row_par=1, col_par=0)
        stim.end()
        stims.append(stim)
    await bench.run(stims)
    # unit 0 has no column mux, so the column stripe is the IO parity
    writes = [got["wdata"] & 0xFF for got in bench.trace[0] if got["req"] and got["we"]]
    assert writes == [0x00, 0x55, 0xFF, 0xAA]
    # unit 1 uses col_par, here 0, for the column stripe
    writes = [got["wdata"] & 0xFFFF for got in bench.trace[1] if got["req"] and got["we"]]
    assert writes == [0x0000, 0xFFFF, 0xFFFF, 0x0000]
    assert expand(UNITS[0], 0, BG_CHECKER, 1, 0) == 0x55
    bench.finish()


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def file_list(name):
    lines = (ROOT / name).read_text().split()
    return [ROOT / line for line in lines if line.endswith(".sv")]


def test_collar_unit():
    import sys

    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env

    sources = [
        ROOT / "rtl/pkg/hmb_pkg.sv",
        ROOT / "rtl/build/test/hmb_build_pkg.sv",
        ROOT / "rtl/if/hmb_collar_if.sv",
        *file_list("rtl/collar/collar.f"),
        *file_list("rtl/collar/collar_sva.f"),
        HERE / "hmb_collar_tb_sram.sv",
        HERE / "hmb_collar_tb.sv",
    ]
    # random register state at time zero, so only the reset makes the
    # collar's outputs known
    hmb_env.sim_build("unit_collar", "hmb_collar_tb", sources, public=True, timescale=None,
                      args=["--assert", "-Wno-fatal", "--x-initial", "unique"])
    total, failed = hmb_env.sim_run("unit_collar", "hmb_collar_tb", "test_collar")
    assert total > 0 and failed == 0, "%d of %d tests failed\n%s" % (
        failed, total, hmb_env.failure_text(hmb_env.sim_log("unit_collar", "all")))
