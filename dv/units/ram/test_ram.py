# =============================================================================
# test_ram.py : RAM wrapper unit tests
# =============================================================================

import pathlib
import random
import re
import sys

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
HARNESS = HERE / "hmb_ram_tb.sv"

CLK_NS = 2
FILL_GAP = 0.2
TRAFFIC_CYCLES = 4000
ENABLE_RATE = 0.7
WRITE_RATE = 0.4
MIN_READS = 200


# =============================================================================
# Geometries
# =============================================================================
def _geometry(name):
    text = HARNESS.read_text()
    found = re.search(r"%s\s*\[\w+\]\s*=\s*'\{([^}]*)\}" % name, text)
    assert found, "%s not found in %s" % (name, HARNESS.name)
    return [int(value) for value in found.group(1).split(",")]


def _number(name):
    found = re.search(r"parameter int\s+%s\s*=\s*(\d+)" % name, HARNESS.read_text())
    assert found, "%s not found in %s" % (name, HARNESS.name)
    return int(found.group(1))


SINGLE = list(zip(_geometry("DEPTH_1RW"), _geometry("WIDTH_1RW")))
DUAL = list(zip(_geometry("DEPTH_1R1W"), _geometry("WIDTH_1R1W")))
ADDR_W = _number("ADDR_W")
WIDTH_W = _number("WIDTH_W")


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


# =============================================================================
# Reference
# =============================================================================
class Wrapper:
    """Reference array of one wrapper and its read of the last cycle."""

    def __init__(self, name, depth, width):
        self.name = name
        self.depth = depth
        self.width = width
        self.words = {}
        self.expected = None
        self.reads = 0
        self.errors = []

    def check(self, rdata, cycle):
        if self.expected is None:
            return
        addr, value = self.expected
        self.expected = None
        if value is None:
            return
        self.reads += 1
        seen = rdata & ((1 << self.width) - 1)
        if seen != value:
            self.errors.append("%s cycle %d: word %d read %#x, expected %#x"
                               % (self.name, cycle, addr, seen, value))

    def data(self, rng):
        return rng.getrandbits(self.width)


class SinglePort(Wrapper):
    def step(self, rng, cycle, fill):
        """Inputs of one cycle: (en, we, addr, wdata)."""
        if fill is not None:
            if rng.random() < FILL_GAP:
                return 0, 0, rng.randrange(self.depth), self.data(rng)
            addr = fill
            value = self.data(rng)
            self.words[addr] = value
            return 1, 1, addr, value
        addr = rng.randrange(self.depth)
        value = self.data(rng)
        if rng.random() >= ENABLE_RATE:
            return 0, rng.getrandbits(1), addr, value
        if rng.random() < WRITE_RATE:
            self.words[addr] = value
            return 1, 1, addr, value
        self.expected = (addr, self.words.get(addr))
        return 1, 0, addr, value


class DualPort(Wrapper):
    def step(self, rng, cycle, fill):
        """Inputs of one cycle: (wen, waddr, wdata, ren, raddr)."""
        raddr = rng.randrange(self.depth)
        ren = rng.random() < ENABLE_RATE
        # The read of the word written on the same edge returns the old word.
        if ren:
            self.expected = (raddr, self.words.get(raddr))
        if fill is not None:
            wen = rng.random() >= FILL_GAP
            waddr = fill if wen else rng.randrange(self.depth)
        else:
            wen = rng.random() < ENABLE_RATE * WRITE_RATE * 2
            waddr = raddr if rng.random() < 0.25 else rng.randrange(self.depth)
        value = self.data(rng)
        if wen:
            self.words[waddr] = value
        return int(wen), waddr, value, int(ren), raddr


def fill_orders(rng, wrappers):
    """Every word of every wrapper in a shuffled order, one list per wrapper."""
    orders = []
    for wrapper in wrappers:
        order = list(range(wrapper.depth))
        rng.shuffle(order)
        orders.append(order)
    return orders


# =============================================================================
# Tests
# =============================================================================
@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_random_traffic(dut):
    """Each wrapper is filled once, then gets random reads and writes with
    random enables, and every read is compared with its reference array."""
    rng = random.Random(5)
    singles = [SinglePort("1rw %dx%d" % item, *item) for item in SINGLE]
    duals = [DualPort("1r1w %dx%d" % item, *item) for item in DUAL]
    single_fill = fill_orders(rng, singles)
    dual_fill = fill_orders(rng, duals)

    for name in ("rw_en", "rw_we", "rw_addr", "rw_wdata", "rd_wen", "rd_waddr", "rd_wdata",
                 "rd_ren", "rd_raddr"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    await FallingEdge(dut.clk)

    # fill, then mixed traffic
    cycle = 0
    while cycle < TRAFFIC_CYCLES or any(single_fill) or any(dual_fill):
        await FallingEdge(dut.clk)
        single_data = int(dut.rw_rdata.value)
        dual_data = int(dut.rd_rdata.value)
        for index, wrapper in enumerate(singles):
            wrapper.check(field(single_data, index, WIDTH_W), cycle)
        for index, wrapper in enumerate(duals):
            wrapper.check(field(dual_data, index, WIDTH_W), cycle)

        steps = []
        for wrapper, order in zip(singles, single_fill):
            fill = order[-1] if order else None
            step = wrapper.step(rng, cycle, fill)
            if order and step[0]:
                order.pop()
            steps.append(step)
        en, we, addr, wdata = zip(*steps)
        dut.rw_en.value = pack(en, 1)
        dut.rw_we.value = pack(we, 1)
        dut.rw_addr.value = pack(addr, ADDR_W)
        dut.rw_wdata.value = pack(wdata, WIDTH_W)

        steps = []
        for wrapper, order in zip(duals, dual_fill):
            fill = order[-1] if order else None
            step = wrapper.step(rng, cycle, fill)
            if order and step[0]:
                order.pop()
            steps.append(step)
        wen, waddr, wdata, ren, raddr = zip(*steps)
        dut.rd_wen.value = pack(wen, 1)
        dut.rd_waddr.value = pack(waddr, ADDR_W)
        dut.rd_wdata.value = pack(wdata, WIDTH_W)
        dut.rd_ren.value = pack(ren, 1)
        dut.rd_raddr.value = pack(raddr, ADDR_W)
        cycle += 1

    # results
    errors = []
    for wrapper in singles + duals:
        dut._log.info("%-14s %5d reads checked, %d wrong"
                      % (wrapper.name, wrapper.reads, len(wrapper.errors)))
        errors += wrapper.errors[:3]
        assert wrapper.reads >= MIN_READS, "%s: only %d reads checked" % (
            wrapper.name, wrapper.reads)
    for line in errors:
        dut._log.error(line)
    assert not errors, "%d wrappers read wrong data, first: %s" % (
        sum(1 for wrapper in singles + duals if wrapper.errors), errors[0])


# =============================================================================
# Runner
# =============================================================================
def _file_list(name):
    return [ROOT / line.strip() for line in (ROOT / name).read_text().splitlines()
            if line.strip().endswith(".sv")]


# The array build keeps the behavioural arrays, the macro build maps every
# geometry of 2,048 bits or more onto the platform macro models.
@pytest.mark.parametrize("build", ["array", "macros"])
def test_ram(build):
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env

    name = "unit_ram" if build == "array" else "unit_ram_macros"
    sources = ([HERE / "hmb_ram_tb.vlt"] + _file_list("rtl/common/common.f")
               + _file_list("rtl/common/common_sva.f") + [HARNESS])
    args = list(hmb_env.SIM_ARGS)
    if build == "macros":
        sources += _file_list("rtl/common/macros.f")
        args.append("-DHMB_RAM_MACROS")
    hmb_env.sim_build(name, "hmb_ram_tb", sources, args=args, public=False, timescale=None)
    total, failed = hmb_env.sim_run(name, "hmb_ram_tb", "test_ram", label=build)
    log = hmb_env.sim_log(name, build)
    errors = [line.strip() for line in log.splitlines() if " ERROR " in line][:10]
    assert total == 1 and failed == 0, "%d of %d cocotb tests failed\n%s\n%s" % (
        failed, total, "\n".join(errors), hmb_env.failure_text(log))
