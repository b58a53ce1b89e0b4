# =============================================================================
# hmb_env.py : shared top-level testbench environment
# =============================================================================

import os
import pathlib
import random
import sys
from xml.etree import ElementTree

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
BUILD = pathlib.Path(os.environ.get("HMB_BUILD", ROOT / "build"))
# The runner hands this search path to the simulator, so both folders go in.
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

from hmb_model import (ALGORITHMS, BUILDS, build_descriptors,  # noqa: E402
                       encode_program, expand, load_program, parse)
from hmb_model.memory import Fault, FaultyMemory, Repair, failing_cells  # noqa: E402
from hmb_model.diag import LANE_TO_PORT  # noqa: E402
from hmb_model.fuse import (RepairWord, chain_image, image_repair,  # noqa: E402
                            records_of)
from hmb_model.ra import check_cover, solve  # noqa: E402
from hmb_model.rounds import REPAIR_ROUNDS, repair_rounds, spares_left  # noqa: E402

# =============================================================================
# Specification constants
# =============================================================================
CLK_NS = 2
PORT_DW_SPARE = 4
IMAGE_W = 80
HEADER = 0x484D4200
ID_VALUE = 0x484D4210
CTRL_IRQ_EN = 2

REG = dict(
    ID=0x000, CONFIG=0x004, CMD=0x008, CTRL=0x00C, STATUS=0x010,
    ERROR=0x014, IRQ=0x018, BUDGET=0x01C, CNT_PASS=0x020, CNT_FAIL=0x024,
    CNT_REPAIR=0x028, CNT_IRREP=0x02C, CNT_TAGERR=0x030, RUN_CYCLES=0x034,
    ENABLE=0x040, MEM_STATUS=0x080, UC_OPS=0x100, UC_CTRL=0x104,
    RRF_ADDR=0x180, RRF_CMD=0x184, RRF_DATA=0x190, RRF_FLAGS=0x1A0,
)

OPC = dict(TEST=1, REPAIR=2, DIAG=3, LOAD=4, FUSE_SENSE=5, FUSE_PROG=6,
           RESUME=7, ABORT=8)

ST_BUSY, ST_STOPPED, ST_REPAIR_DONE, ST_LOAD_ERROR, ST_RRF_READY = 1, 2, 4, 8, 16
ERR_CMD, ERR_WEIGHT, ERR_TAG, ERR_LOAD, ERR_FUSE = 1, 2, 4, 8, 16

NOT_TESTED, TESTING, PASS, FAIL, REPAIRED, IRREPARABLE, SKIPPED = range(7)
STATUS_NAME = ["NOT_TESTED", "TESTING", "PASS", "FAIL", "REPAIRED",
               "IRREPARABLE", "SKIPPED"]

BG_SOLID, BG_CHECKER, BG_ROW, BG_COL = range(4)

FAULT_KINDS = ["SA0", "SA1", "TF_UP", "TF_DOWN", "CF_INV", "CF_ID", "AF_MAP"]


def clog2(value):
    return max(1, (value - 1).bit_length())


# =============================================================================
# Reference model
# =============================================================================
def build_table(name):
    build = BUILDS[name]
    return build, build_descriptors(name)


def program_of(key):
    """Program of an algorithm image in the test cases, or of a notation."""
    if key in ALGORITHMS:
        return load_program(key)
    return parse(key)


def encode_words(program):
    return encode_program(program)


def fault(kind, index, bit=0, space="MAIN", **extra):
    return Fault(kind=kind, space=space, index=index, bit=bit, **extra)


def cell_of(desc, space, index, bit):
    """Physical word and cell bit of the SRAM model."""
    if space == "MAIN":
        return index, bit
    if space == "SPARE_ROW":
        return desc.words + index, bit
    if space == "SPARE_IO":
        return index, desc.width + bit
    raise ValueError(space)


def fault_entry(desc, item):
    """Packed fault table entry of the SRAM model (hmb_tb_pkg::fault_t)."""
    word, bit = cell_of(desc, item.space, item.index, item.bit)
    aggr_word, aggr_bit = 0, 0
    if item.kind in ("CF_INV", "CF_ID"):
        aggr_word, aggr_bit = cell_of(desc, item.aggressor_space,
                                      item.aggressor_index, item.aggressor_bit)
    fields = [
        (1, 1),
        (FAULT_KINDS.index(item.kind), 3),
        (word, 15),
        (bit, 8),
        (aggr_word, 15),
        (aggr_bit, 8),
        (1 if item.trigger == "up" else 0, 1),
        (item.value & 1, 1),
        (item.target or 0, 15),
    ]
    value = 0
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def expected_result(desc, program, faults, repair=None):
    """Model fails, faulty cells and minimum repair of one memory."""
    memory = FaultyMemory(desc, faults)
    fails = memory.run(program, repair)
    cells = failing_cells(fails)
    free_rows, free_cols = spares_left(desc, repair)
    return fails, cells, solve(cells, len(free_rows), len(free_cols))


# =============================================================================
# Testbench environment
# =============================================================================
def to_int(handle):
    return int(handle.value)


async def pin_transfer(env, addr, write=False, data=0, limit=64):
    """One APB transfer driven on the pins, with its setup phase in the
    current cycle; returns (prdata, pslverr, wait states, completion cycle).

    The pins are driven directly where the cycle of the setup phase matters
    or where PSLVERR is part of the check, because the APB master raises
    inside its own task on an unexpected PSLVERR.
    """
    dut = env.dut
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = addr
    dut.pwdata.value = data
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    waits = 0
    while True:
        await FallingEdge(dut.clk)
        if int(dut.pready.value):
            break
        waits += 1
        assert waits < limit, "APB %s of %#x not answered" % (
            "write" if write else "read", addr)
    result = (int(dut.prdata.value), int(dut.pslverr.value), waits, env.cycle)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    return result


class PortOp:
    __slots__ = ("cycle", "write", "addr", "spare_en", "spare_row", "wdata",
                 "wmask")

    def __init__(self, cycle, write, addr, spare_en, spare_row, wdata, wmask):
        self.cycle = cycle
        self.write = write
        self.addr = addr
        self.spare_en = spare_en
        self.spare_row = spare_row
        self.wdata = wdata
        self.wmask = wmask

    def __repr__(self):
        return "%s@%d%s c%d" % ("W" if self.write else "R", self.addr,
                                " s%d" % self.spare_row if self.spare_en else "",
                                self.cycle)


class Env:
    def __init__(self, dut, build="test"):
        self.dut = dut
        self.build, self.descs = build_table(build)
        self.nc = len(self.descs)
        self.dw = max(d.width for d in self.descs)
        self.aw = max(clog2(d.words) for d in self.descs)
        self.mdw = self.dw + PORT_DW_SPARE
        self.cycle = 0
        self.ops = [[] for _ in range(self.nc)]
        self.cmd_writes = []
        self.loads = []
        self.done = 0
        self.monitor_on = False
        self.func = dict(req=0, we=0, addr=0, wdata=0, wmask=0)
        self.log = dut._log
        self.apb = None

    # -------------------------------------------------------------------------
    # Clock, reset, monitors
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles=8, seed=1):
        random.seed(seed)
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pprot",
                     "tck", "tms", "tdi", "func_req", "func_we", "func_addr",
                     "func_wdata", "func_wmask", "fault_we", "fault_collar",
                     "fault_index", "fault_data", "efuse_preload_we",
                     "efuse_preload_addr", "efuse_preload_data",
                     "efuse_preload_stuck", "efuse_peek_addr"):
            getattr(dut, name).value = 0
        dut.pstrb.value = 0xF
        dut.fault_clear.value = 1
        dut.rst_n.value = 0

        # trst_n is driven high for one step before it falls, so that the
        # simulator sees the power-on TAP reset as an edge whatever its
        # random initial value
        dut.trst_n.value = 1
        await Timer(1, unit="ps")
        dut.trst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._monitor())
        await ClockCycles(dut.clk, 2)
        dut.fault_clear.value = 0
        dut.trst_n.value = 1
        self.time_zero_preload = await self.clear_fuse_preload()
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        await self.reset(reset_cycles)

    async def clear_fuse_preload(self):
        """Blank every record and stuck mask that the eFuse model holds, with
        rst_n still low; returns the indexes of (records, masks) cleared.

        The preload port is not yet driven at the first clock edge, so its
        random initial value can write one record or stuck mask.
        """
        dut = self.dut
        records, masks = [], []
        for index in range(records_of(self.build)):
            dut.efuse_peek_addr.value = index
            await Timer(10, unit="ps")
            if int(dut.efuse_peek_data.value):
                records.append(index)
            if int(dut.efuse_peek_stuck.value):
                masks.append(index)
        dut.efuse_peek_addr.value = 0
        for stuck, indexes in ((0, records), (1, masks)):
            for index in indexes:
                await RisingEdge(dut.clk)
                dut.efuse_preload_we.value = 1
                dut.efuse_preload_stuck.value = stuck
                dut.efuse_preload_addr.value = index
                dut.efuse_preload_data.value = 0
        await RisingEdge(dut.clk)
        dut.efuse_preload_we.value = 0
        dut.efuse_preload_stuck.value = 0
        dut.efuse_preload_addr.value = 0
        if records or masks:
            self.log.info("cleared a time-zero eFuse preload: records %s, stuck masks %s",
                          records, masks)
        return records, masks

    async def reset(self, cycles=8, first_addr=REG["STATUS"]):
        """Pulse rst_n, then read first_addr with the setup phase in the first
        cycle after reset; the result is kept in first_result."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert not int(dut.pready.value), "pready high during reset"
            assert int(dut.func_busy.value) == (1 << self.nc) - 1, \
                "func_busy low during reset"
        self.first_result = await self.release(first_addr)

    async def release(self, first_addr=REG["STATUS"]):
        """Raise rst_n and read first_addr with the setup phase in the first
        cycle after reset; returns (read data, wait states)."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        value, error, waits, _ = await pin_transfer(self, first_addr)
        assert not error, "first APB access after reset got PSLVERR"
        return value, waits

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def _monitor(self):
        dut = self.dut
        amask = (1 << self.aw) - 1
        mmask = (1 << self.mdw) - 1
        while True:
            await FallingEdge(dut.clk)
            if int(dut.psel.value) and int(dut.penable.value) and \
                    int(dut.pready.value) and int(dut.pwrite.value) and \
                    (int(dut.paddr.value) & ~3) == REG["CMD"]:
                self.cmd_writes.append((self.cycle, int(dut.pwdata.value) & 0xF))
            done = int(dut.repair_done.value)
            if done and not self.done:
                self.loads.append((self.cycle, self.collar_images()))
            self.done = done
            if not self.monitor_on:
                continue
            req = int(dut.mem_req.value)
            if not req:
                continue
            we = int(dut.mem_we.value)
            addr = int(dut.mem_addr.value)
            sen = int(dut.mem_spare_row_en.value)
            srow = int(dut.mem_spare_row.value)
            wdata = int(dut.mem_wdata.value)
            wmask = int(dut.mem_wmask.value)
            c = 0
            while req:
                if req & 1:
                    self.ops[c].append(PortOp(
                        self.cycle, (we >> c) & 1, (addr >> (c * self.aw)) & amask,
                        (sen >> c) & 1, (srow >> (2 * c)) & 3,
                        (wdata >> (c * self.mdw)) & mmask,
                        (wmask >> (c * self.mdw)) & mmask))
                req >>= 1
                c += 1

    def clear_ops(self):
        self.ops = [[] for _ in range(self.nc)]

    def collar_images(self):
        """Chain image held in every collar's repair registers."""
        value = int(self.dut.collar_image.value)
        mask = (1 << IMAGE_W) - 1
        return [(value >> (cid * IMAGE_W)) & mask for cid in range(self.nc)]

    def loads_since(self, mark):
        """Collar images sampled at each rise of repair_done after mark, a
        length of loads."""
        return [images for _, images in self.loads[mark:]]

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strb=-1, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def status(self):
        return await self.read(REG["STATUS"])

    async def mem_status(self, cid):
        word = await self.read(REG["MEM_STATUS"] + 4 * (cid // 8))
        return (word >> (4 * (cid % 8))) & 0xF

    async def all_status(self):
        result = []
        for i in range((self.nc + 7) // 8):
            word = await self.read(REG["MEM_STATUS"] + 4 * i)
            result += [(word >> (4 * k)) & 0xF for k in range(8)]
        return result[:self.nc]

    async def wait_idle(self, limit=400000, poll=16):
        start = self.cycle
        while True:
            if not (await self.status()) & ST_BUSY:
                return self.cycle - start
            assert self.cycle - start < limit, "still busy after %d cycles" % limit
            await ClockCycles(self.dut.clk, poll)

    async def power_on(self, limit=20000):
        """Wait for the power-on load; returns cycles until repair_done."""
        start = self.cycle
        while not int(self.dut.repair_done.value):
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, "repair_done not reached"
        await self.wait_idle(limit)
        return self.cycle - start

    async def load_program(self, program):
        for e, (ops, ctrl) in enumerate(encode_program(program)):
            await self.write(REG["UC_OPS"] + 8 * e, ops)
            await self.write(REG["UC_CTRL"] + 8 * e, ctrl)

    async def enable(self, collars):
        words = [0] * 8
        for c in collars:
            words[c // 32] |= 1 << (c % 32)
        for i, word in enumerate(words):
            await self.write(REG["ENABLE"] + 4 * i, word)

    async def command(self, opcode):
        """Write CMD; returns the cycle in which the write completed."""
        count = len(self.cmd_writes)
        await self.write(REG["CMD"], OPC.get(opcode, opcode))
        assert len(self.cmd_writes) > count, "CMD write not seen"
        return self.cmd_writes[count][0]

    async def run(self, opcode, collars, program=None, limit=400000):
        if program is not None:
            await self.load_program(program)
        await self.enable(collars)
        t0 = await self.command(opcode)
        await self.wait_idle(limit)
        return t0

    async def rrf_read(self, cid):
        """Repair register file word: (Repair of valid spares, fields, flags)."""
        await self.write(REG["RRF_ADDR"], cid)
        await self.write(REG["RRF_CMD"], 1)
        for _ in range(200):
            if (await self.status()) & ST_RRF_READY:
                break
        else:
            raise AssertionError("RRF_READY stays low after RRF_CMD read")
        fields = []
        for i in range(4):
            word = await self.read(REG["RRF_DATA"] + 4 * i)
            fields += [word & 0xFFFF, word >> 16]
        flags = await self.read(REG["RRF_FLAGS"])
        repair = Repair()
        for s, field in enumerate(fields):
            if field >> 15:
                if s < 4:
                    repair.rows[s] = field & 0x3FFF
                else:
                    repair.cols[s - 4] = field & 0x3FFF
        return repair, fields, flags

    async def rrf_write(self, cid, fields, flags=0):
        for i in range(4):
            await self.write(REG["RRF_DATA"] + 4 * i,
                             fields[2 * i] | (fields[2 * i + 1] << 16))
        await self.write(REG["RRF_FLAGS"], flags)
        await self.write(REG["RRF_ADDR"], cid)
        await self.write(REG["RRF_CMD"], 2)
        for _ in range(200):
            if (await self.status()) & ST_RRF_READY:
                return
        raise AssertionError("RRF_READY stays low after RRF_CMD write")

    # -------------------------------------------------------------------------
    # SRAM faults
    # -------------------------------------------------------------------------
    async def clear_faults(self):
        await RisingEdge(self.dut.clk)
        self.dut.fault_clear.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.fault_clear.value = 0

    async def load_faults(self, cid, faults):
        assert len(faults) <= 16
        dut = self.dut
        for index, fault in enumerate(faults):
            await RisingEdge(dut.clk)
            dut.fault_we.value = 1
            dut.fault_collar.value = cid
            dut.fault_index.value = index
            dut.fault_data.value = fault_entry(self.descs[cid], fault)
        await RisingEdge(dut.clk)
        dut.fault_we.value = 0

    def sram_errors(self):
        return int(self.dut.sram_errors.value)

    # -------------------------------------------------------------------------
    # Functional port
    # -------------------------------------------------------------------------
    def _set_field(self, name, cid, value, width):
        mask = ((1 << width) - 1) << (cid * width)
        self.func[name] = (self.func[name] & ~mask) | ((value << (cid * width)) & mask)
        getattr(self.dut, "func_" + name).value = self.func[name]

    async def func_access(self, cid, write, addr, data=0, mask=None):
        """One functional access; returns read data after the read latency."""
        desc = self.descs[cid]
        dut = self.dut
        if mask is None:
            mask = (1 << desc.width) - 1
        await RisingEdge(dut.clk)
        assert not (int(dut.func_busy.value) >> cid) & 1, "func_busy high"
        self._set_field("req", cid, 1, 1)
        self._set_field("we", cid, int(write), 1)
        self._set_field("addr", cid, addr, self.aw)
        self._set_field("wdata", cid, data, self.dw)
        self._set_field("wmask", cid, mask, self.dw)
        await RisingEdge(dut.clk)
        self._set_field("req", cid, 0, 1)
        self._set_field("we", cid, 0, 1)
        if write:
            return None
        for _ in range(desc.read_lat - 1):
            await RisingEdge(dut.clk)
        await ReadOnly()
        value = (int(dut.func_rdata.value) >> (cid * self.dw)) & ((1 << desc.width) - 1)
        await RisingEdge(dut.clk)
        return value


# =============================================================================
# Checks
# =============================================================================
def image_text(desc, image):
    """Spares of a chain image: r<index>=<row>, c<index>=<IO>."""
    repair = image_repair(desc, image)
    parts = ["r%d=%d" % item for item in sorted(repair.rows.items())]
    parts += ["c%d=%d" % item for item in sorted(repair.cols.items())]
    return "%#x [%s]" % (image, " ".join(parts))


async def image_errors(env, expected=None, label="", words=None):
    """Every collar's repair registers against the chain image of its repair
    register file word, read over the RRF registers, and against the image
    of its model word when expected (collar -> RepairWord) is given. words
    holds file words already read. Returns error lines."""
    images = env.collar_images()
    errors = []
    for cid, desc in enumerate(env.descs):
        if words is not None and cid in words:
            word = words[cid]
        else:
            _, fields, flags = await env.rrf_read(cid)
            word = RepairWord.from_registers(fields, flags)
        held = images[cid]
        image = chain_image(desc, word)
        if held != image:
            errors.append("%scollar %d holds %s, file word gives %s" % (
                label, cid, image_text(desc, held), image_text(desc, image)))
        if expected is not None:
            image = chain_image(desc, expected[cid])
            if held != image:
                errors.append("%scollar %d holds %s, model gives %s" % (
                    label, cid, image_text(desc, held), image_text(desc, image)))
    return errors


async def check_images(env, expected=None, label=""):
    """image_errors as an assertion."""
    errors = await image_errors(env, expected, label)
    assert not errors, "\n".join(errors[:16])


def row_spare(repair, row):
    """Spare row serving a logical row; the highest matching index wins."""
    hits = [index for index, addr in (repair.rows.items() if repair else ())
            if addr == row]
    return max(hits) if hits else None


def col_spares(repair, width):
    """(IO, spare IO) pairs written in parallel: every valid spare naming an IO."""
    return sorted((io, index) for index, io in (repair.cols.items() if repair else ())
                  if io < width)


def port_image(desc, op, repair, dw):
    """Expected SRAM-port fields of one planned OP under a repair."""
    spare = row_spare(repair, op.row)
    io_mask = (1 << desc.width) - 1
    wdata, wmask = 0, 0
    if op.write:
        wdata, wmask = op.expected & io_mask, io_mask
        for io, j in col_spares(repair, desc.width):
            wdata |= ((op.expected >> io) & 1) << (dw + j)
            wmask |= 1 << (dw + j)
    return (bool(op.write), op.addr, spare is not None, spare or 0, wdata, wmask)


def compare_ops(cid, desc, planned, seen, dw, repair=None):
    """Port OPs against the plan, in content and cycle; returns errors."""
    errors = []
    if len(seen) != len(planned):
        errors.append("collar %d: %d OPs at the port, %d planned"
                      % (cid, len(seen), len(planned)))
    base = seen[0].cycle if seen else 0
    for index, (plan, got) in enumerate(zip(planned, seen)):
        want = port_image(desc, plan, repair, dw)
        have = (bool(got.write), got.addr, bool(got.spare_en),
                got.spare_row if got.spare_en else 0,
                got.wdata if got.write else 0, got.wmask if got.write else 0)
        if want != have:
            errors.append("collar %d OP %d (%s@%d cycle +%d): planned %r, port %r"
                          % (cid, index, "W" if plan.write else "R", plan.addr,
                             plan.cycle, want, have))
        elif got.cycle - base != plan.cycle:
            errors.append("collar %d OP %d (%s@%d) on cycle +%d, planned +%d"
                          % (cid, index, "W" if plan.write else "R", plan.addr,
                             got.cycle - base, plan.cycle))
        if len(errors) > 5:
            break
    return errors


# =============================================================================
# Test steps
# =============================================================================
async def powered(dut, seed=1, build="test", irq=False, fuse=False, limit=20000):
    """Clock, reset and the power-on load, with IRQ.DONE enabled on irq.
    Returns the environment, or with fuse the environment and an eFuse
    monitor that watches from the first clock edge."""
    env = Env(dut, build=build)
    monitor = None
    if fuse:
        import fuse_env

        dut.efuse_preload_stuck.value = 0
        dut.efuse_peek_addr.value = 0
        monitor = fuse_env.FuseEnv(env)
    await env.start(seed=seed)
    await env.power_on(limit=limit)
    if irq:
        await env.write(REG["CTRL"], CTRL_IRQ_EN)
    return (env, monitor) if fuse else env


async def final_checks(env, fuse=None, tap=None, shorts=0):
    """Checks that hold at the end of every top-level test, with those of the
    eFuse monitor and the TAP monitor where given. shorts is the number of
    short program pulses that a test causes on purpose."""
    dut = env.dut
    if tap is not None:
        assert not tap.violations, "TAP monitor:\n" + "\n".join(tap.violations)
    assert env.sram_errors() == 0, "SRAM model saw a port protocol error"
    if fuse is not None:
        assert int(dut.efuse_errors.value) == 0, \
            "eFuse model saw %d protocol errors" % int(dut.efuse_errors.value)
        assert int(dut.efuse_shorts.value) <= shorts, \
            "eFuse model saw %d short program pulses" % int(dut.efuse_shorts.value)
        assert not fuse.prog_in_reset, \
            "efuse_prog high with rst_n low in cycles %r" % fuse.prog_in_reset[:4]
    assert not (await env.read(REG["ERROR"])) & ERR_TAG, "ERROR.TAG set"
    assert await env.read(REG["CNT_TAGERR"]) == 0, "CNT_TAGERR not zero"


# =============================================================================
# Simulator runs
# =============================================================================
import atexit  # noqa: E402
import concurrent.futures  # noqa: E402
import contextlib  # noqa: E402
import fcntl  # noqa: E402
import hashlib  # noqa: E402
import json  # noqa: E402
import re  # noqa: E402
import select  # noqa: E402
import shutil  # noqa: E402
import subprocess  # noqa: E402
import tempfile  # noqa: E402
import threading  # noqa: E402

SIM_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-TIMESCALEMOD",
]

# An elaboration-time $error or $fatal is only a warning under -Wno-fatal,
# so every model build turns those two back into errors.
ELAB_ERRORS = ["-Werror-USERERROR", "-Werror-USERFATAL"]

# Line and cover point coverage of the testbench top. Every top-level run
# writes its own coverage.dat, which make coverage merges, so the regression
# models are the coverage models. HMB_COVERAGE=0 builds them without it.
COVERAGE = os.environ.get("HMB_COVERAGE", "1") != "0"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_CONTROL = "dv/coverage/coverage.vlt"

# Verilator and C++ levels, lowered for mutant runs
VERILATOR_OPT = os.environ.get("HMB_VERILATOR_OPT", "-O2")
COMPILER_OPT = os.environ.get("HMB_COMPILER_OPT", "-O1")

# Option-off builds run a few short tests only, so C++ optimization would
# cost more build time than it saves in simulation
SMOKE_BUILDS = ("top_options_off", "top_diag_absent")

# The sweep build's 256 collars carry no line coverage, which only slows
# them down, because make coverage counts the regression's runs alone.
UNCOVERED_BUILDS = ("top_sweep", "top_sweep_nosva")

JOBS = max(1, int(os.environ.get("HMB_JOBS", os.cpu_count() or 4)))
PREFIX = "Vtop"

# Models of another build folder to start from, so that a copy of the
# checkout with a one-line change recompiles only what the change reached
MODEL_SEED = os.environ.get("HMB_MODEL_SEED")

# Suffix of the run folders, so that runs of one test case with different
# plusargs can share a model at the same time
RUN_TAG = os.environ.get("HMB_RUN_TAG", "")


class BuildError(RuntimeError):
    pass


def build_dir(name):
    return BUILD / "sim" / name


def run_dir(name, label):
    return build_dir(name) / ("run_" + label + RUN_TAG)


def model_root():
    return BUILD / "sim" / "models"


# -----------------------------------------------------------------------------
# Job slots
# -----------------------------------------------------------------------------
class JobServer:
    """Slots for builds and simulators, shared through make's FIFO job server.

    Under make the slots are make's own, so that every target of a parallel
    make shares them. Otherwise a FIFO with JOBS slots is created and handed
    to sub-makes and worker processes through MAKEFLAGS. A slot is held only
    while a child process runs, never while waiting for a build.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.fd = None
        self.turn = threading.Condition()
        self.waiting = []

    def _open(self):
        with self.lock:
            if self.fd is not None:
                return
            found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
            if found and os.path.exists(found.group(1)):
                self.fd = os.open(found.group(1), os.O_RDWR | os.O_NONBLOCK)
                return
            folder = tempfile.mkdtemp(prefix="hmb-jobs-")
            atexit.register(shutil.rmtree, folder, True)
            path = os.path.join(folder, "fifo")
            os.mkfifo(path)
            self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
            os.write(self.fd, b"+" * JOBS)
            os.environ["MAKEFLAGS"] = "-j%d --jobserver-auth=fifo:%s" % (JOBS, path)

    @contextlib.contextmanager
    def slot(self):
        """One slot. The threads of a process get theirs in the order they
        asked, so that a module's cases start in the order it lists them."""
        self._open()
        ticket = object()
        with self.turn:
            self.waiting.append(ticket)
            while self.waiting[0] is not ticket:
                self.turn.wait()
        try:
            while True:
                select.select([self.fd], [], [], 1.0)
                try:
                    token = os.read(self.fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    break
        finally:
            with self.turn:
                self.waiting.remove(ticket)
                self.turn.notify_all()
        try:
            yield
        finally:
            os.write(self.fd, token)


JOB_SERVER = JobServer()


def share_job_server():
    """Create the slots before worker processes start, so that they inherit them."""
    JOB_SERVER._open()


# -----------------------------------------------------------------------------
# Model description
# -----------------------------------------------------------------------------
def _portable(path):
    """A path relative to the checkout or to the build folder, so that a copy
    of either finds the same model."""
    path = pathlib.Path(path)
    if not path.is_absolute():
        path = ROOT / path
    for base, label in ((ROOT, "."), (BUILD, "$BUILD")):
        try:
            return str(pathlib.Path(label) / path.resolve().relative_to(base.resolve()))
        except ValueError:
            pass
    return str(path)


def _local(path):
    """A path as Verilator is given it, relative to the checkout inside it."""
    path = pathlib.Path(path)
    path = path if path.is_absolute() else ROOT / path
    try:
        return str(path.resolve().relative_to(ROOT.resolve()))
    except ValueError:
        return str(path)


def _number(text):
    """Value of a Verilog literal, or None."""
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"(\d*)'[sS]?([bBoOdDhH])([0-9a-fA-F]+)", text)
    if sized:
        return int(sized.group(3), {"b": 2, "o": 8, "d": 10, "h": 16}[sized.group(2).lower()])
    return int(text) if re.fullmatch(r"\d+", text) else None


def _defaults(toplevel, sources):
    """Parameter defaults of the top module, where they are literals."""
    for source in reversed(sources):
        path = pathlib.Path(source)
        path = path if path.is_absolute() else ROOT / path
        if path.suffix not in (".sv", ".v") or not path.exists():
            continue
        header = re.search(r"\bmodule\s+%s\b(.*?)\)\s*\(" % re.escape(toplevel),
                           path.read_text(), re.S)
        if header:
            return {name: _number(value) for name, value in re.findall(
                r"\bparameter\b[^=;,]*?\b(\w+)\s*=\s*([^,\n)]+)", header.group(1))}
    return {}


def _model(toplevel, sources, file_lists, parameters, args, public, timescale, compiler):
    """Description and folder of a model. Parameters equal to their default
    are dropped, so that tests asking for the default build share it."""
    defaults = _defaults(toplevel, sources)
    kept = {name: value for name, value in (parameters or {}).items()
            if _number(str(value)) is None or _number(str(value)) != defaults.get(name)}
    spec = dict(
        toplevel=toplevel,
        sources=[_portable(source) for source in sources],
        file_lists=[_portable(item) for item in file_lists],
        parameters=sorted((name, str(value)) for name, value in kept.items()),
        args=list(SIM_ARGS if args is None else args) + ELAB_ERRORS,
        public=bool(public),
        timescale=list(timescale) if timescale else None,
        verilator=VERILATOR_OPT,
        compiler=compiler,
    )
    text = json.dumps(spec, sort_keys=True)
    folder = model_root() / ("%s-%s" % (toplevel, hashlib.sha1(text.encode()).hexdigest()[:10]))
    return spec, folder


def _verilator_command(spec, folder, sources, file_lists):
    from cocotb_tools import config

    libs = config.libs_dir
    command = ["verilator", "-cc", "--exe", "-Mdir", str(folder),
               "--top-module", spec["toplevel"], "--vpi", "--prefix", PREFIX,
               "-o", spec["toplevel"],
               "-LDFLAGS", "-Wl,-rpath,%s -L%s -lcocotbvpi_verilator" % (libs, libs),
               spec["verilator"]]
    if spec["public"]:
        command.append("--public-flat-rw")
    command += spec["args"]
    for item in file_lists:
        command += ["-f", str(item)]
    if spec["timescale"]:
        command += ["--timescale", "%s/%s" % tuple(spec["timescale"])]
    command += ["-G%s=%s" % item for item in spec["parameters"]]
    command.append(str(config.share_dir / "lib" / "verilator" / "verilator.cpp"))
    command += [str(source) for source in sources]
    return command


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
_MODELS = {}
_FOLDER_LOCKS = {}
_REGISTRY_LOCK = threading.Lock()


@contextlib.contextmanager
def _locked(folder):
    """One builder per model, across threads and processes."""
    with _REGISTRY_LOCK:
        lock = _FOLDER_LOCKS.setdefault(folder, threading.Lock())
    with lock:
        folder.parent.mkdir(parents=True, exist_ok=True)
        with open(folder.with_suffix(".lock"), "w") as handle:
            fcntl.flock(handle, fcntl.LOCK_EX)
            yield


def _inputs_digest(spec, folder):
    """Digest of the description and of every file Verilator read, or None."""
    listing = folder / (PREFIX + "__verFiles.dat")
    if not listing.exists():
        return None
    digest = hashlib.sha1(json.dumps(spec, sort_keys=True).encode())
    for line in listing.read_text().splitlines():
        if not line.startswith("S "):
            continue
        name = line.rsplit('"', 2)[-2]
        path = pathlib.Path(name) if os.path.isabs(name) else ROOT / name
        if path.name == "verilator_bin":
            continue
        if not path.exists():
            return None
        digest.update(_portable(path).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def _generated(folder):
    """Content digest and time of the generated C++ files."""
    return {path.name: (hashlib.sha1(_comparable(path)).digest(), path.stat().st_mtime_ns)
            for path in folder.glob(PREFIX + "*")
            if path.suffix in (".cpp", ".h", ".mk")}


def _comparable(path):
    # The makefile names the checkout relative to the model folder; a copied
    # model keeps its objects when only that folder differs.
    text = path.read_bytes()
    if path.suffix == ".mk":
        text = re.sub(rb"VM_USER_DIR = \\\n(  .*\\\n)*", b"", text)
    return text


def _keep_times(folder, before):
    """Give unchanged generated files their old time, so that make recompiles
    only the files a change reached."""
    for name, (digest, mtime) in _generated(folder).items():
        if name in before and before[name][0] == digest:
            os.utime(folder / name, ns=(before[name][1], before[name][1]))


def _compiler_env():
    """The environment of a model's make. Objects go through ccache where it
    is installed, so the Verilator runtime files that every model compiles
    alike are compiled once. A caller's own ccache settings are kept."""
    env = dict(os.environ)
    if shutil.which("ccache") and "OBJCACHE" not in env:
        env.update(OBJCACHE="ccache", CCACHE_BASEDIR=str(ROOT), CCACHE_NOHASHDIR="1",
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                     "include_file_ctime")
        env.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    return env


def _build(spec, folder, sources, file_lists):
    stamp = folder / "inputs.sha1"
    binary = folder / spec["toplevel"]
    with _locked(folder):
        seed = pathlib.Path(MODEL_SEED or "") / folder.name
        if MODEL_SEED and not folder.exists() and seed.is_dir():
            shutil.copytree(seed, folder, symlinks=True)
        if binary.exists() and stamp.exists() and stamp.read_text() == _inputs_digest(spec, folder):
            return
        folder.mkdir(parents=True, exist_ok=True)
        stamp.unlink(missing_ok=True)
        (folder / "failed").unlink(missing_ok=True)
        before = _generated(folder)
        make = ["make", "-f", PREFIX + ".mk", "VM_TRACE=0", "OPT_FAST=" + spec["compiler"]]
        log = folder / "build.log"
        with log.open("w") as output:
            status = 1
            with JOB_SERVER.slot():
                status = subprocess.call(_verilator_command(spec, folder, sources, file_lists),
                                         cwd=ROOT, stdout=output, stderr=subprocess.STDOUT)
            if status == 0:
                _keep_times(folder, before)
                with JOB_SERVER.slot():
                    status = subprocess.call(make, cwd=folder, stdout=output,
                                             stderr=subprocess.STDOUT, env=_compiler_env())
        if status != 0:
            tail = "\n".join(log.read_text().splitlines()[-30:])
            (folder / "failed").write_text(tail + "\n")
            raise BuildError("build of %s failed (%s)\n%s" % (spec["toplevel"], log, tail))
        (folder / "spec.json").write_text(json.dumps(spec, sort_keys=True, indent=1) + "\n")
        stamp.write_text(_inputs_digest(spec, folder) or "")


def sim_build(name, toplevel, sources, file_lists=(), parameters=None, args=None,
              public=None, timescale=("1ns", "1ps")):
    """Build a simulator once per set of sources and options, and recompile
    only the C++ files that a source change reached. Every name asking for
    the same model shares it, in this process and in others."""
    if public is None:
        public = toplevel != "hmb_tb_top"
    controls = []
    if toplevel == "hmb_tb_top":
        # The testbench top's own signals are public through its control
        # file. Public access to every design net slows the model down.
        controls = ["dv/tb/hmb_tb_top.vlt"]
        if COVERAGE and name not in UNCOVERED_BUILDS:
            controls.append(COVERAGE_CONTROL)
            args = list(SIM_ARGS if args is None else args)
            args += [item for item in COVERAGE_ARGS if item not in args]
    sources = [source for source in sources if pathlib.Path(source).suffix == ".vlt"] + \
        controls + [source for source in sources if pathlib.Path(source).suffix != ".vlt"]
    compiler = COMPILER_OPT
    if name in SMOKE_BUILDS and "HMB_COMPILER_OPT" not in os.environ:
        compiler = "-O0"
    spec, folder = _model(toplevel, sources, file_lists, parameters, args, public, timescale,
                          compiler)
    with _REGISTRY_LOCK:
        _MODELS[name] = folder
    build_dir(name).mkdir(parents=True, exist_ok=True)
    (build_dir(name) / "model").write_text(str(folder) + "\n")
    _build(spec, folder, [_local(source) for source in sources],
           [_local(item) for item in file_lists])


def _model_folder(name):
    with _REGISTRY_LOCK:
        if name in _MODELS:
            return _MODELS[name]
    record = build_dir(name) / "model"
    if record.exists():
        return pathlib.Path(record.read_text().strip())
    return build_dir(name)


def up_to_date(name, toplevel):
    """The model of name is built from the present sources."""
    folder = _model_folder(name)
    stamp = folder / "inputs.sha1"
    description = folder / "spec.json"
    if not (folder / toplevel).exists() or not stamp.exists() or not description.exists():
        return False
    return stamp.read_text() == _inputs_digest(json.loads(description.read_text()), folder)


def _private_runner():
    """cocotb's Verilator runner, for the run step."""
    from cocotb_tools.runner import get_runner

    return get_runner("verilator")


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def sim_run(name, toplevel, module, testcase=None, seed=1, label=None, test_dir=None,
            extra_env=None, plusargs=None):
    """Run one cocotb test, a list of them or all of a module; returns
    (tests, failures). The simulator finds the test modules on sys.path."""
    from cocotb_tools.check_results import get_results

    label = label or (testcase if isinstance(testcase, str) else "all")
    folder = run_dir(name, label)
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    results.unlink(missing_ok=True)
    (folder / "coverage.dat").unlink(missing_ok=True)
    if plusargs is None:
        plusargs = ["+verilator+rand+reset+2", "+verilator+seed+%d" % seed]
    runner = _private_runner()
    with JOB_SERVER.slot():
        try:
            runner.test(
                hdl_toplevel=toplevel,
                hdl_toplevel_lang="verilog",
                test_module=module,
                testcase=testcase,
                seed=seed,
                plusargs=list(plusargs) + os.environ.get("HMB_PLUSARGS", "").split(),
                extra_env=dict(extra_env or {}),
                build_dir=_model_folder(name),
                test_dir=test_dir or folder,
                results_xml=str(results),
                log_file=folder / "sim.log",
            )
        except (SystemExit, RuntimeError):
            pass
    if not results.exists():
        return 0, 1
    # a skipped cocotb test ran nothing, so it counts as a failure
    tests, failures = get_results(results)
    skipped = sum(1 for _ in ElementTree.parse(results).iter("skipped"))
    return tests, failures + skipped


def sim_run_many(name, toplevel, module, testcases, seed=1, jobs=None):
    """Run cocotb tests in parallel simulator processes; returns name -> result.
    The job slots bound the parallelism, jobs only caps it further."""
    jobs = jobs or max(1, len(testcases))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {case: pool.submit(sim_run, name, toplevel, module, case, seed)
                   for case in testcases}
        return {case: future.result() for case, future in futures.items()}


def sim_log(name, testcase):
    path = run_dir(name, testcase) / "sim.log"
    return path.read_text() if path.exists() else ""


# -----------------------------------------------------------------------------
# Top-level test modules
# -----------------------------------------------------------------------------
TOP_SOURCES = ["dv/tb/hmb_tb_pkg.sv", "dv/tb/hmb_sram_model.sv", "dv/tb/hmb_efuse_model.sv",
               "dv/tb/hmb_tb_top.sv"]

# HMB_SVA=0 leaves the assertion checkers out, for diagnosis only
TOP_SVA = os.environ.get("HMB_SVA", "1") != "0"
TOP_NAME = "top_test" if TOP_SVA else "top_test_nosva"
TOP_FILE_LISTS = ["rtl/hmb_test.f"] + (["rtl/hmb_sva.f"] if TOP_SVA else [])


def top_results(request, module):
    """Build the test build once and run the selected cases of one test
    module in parallel simulators."""
    selected = [item.callspec.params["testcase"] for item in request.session.items
                if item.module.__name__ == module and hasattr(item, "callspec")]
    sim_build(TOP_NAME, "hmb_tb_top", TOP_SOURCES, TOP_FILE_LISTS)
    seed = int(os.environ.get("HMB_SEED", "1"))
    return sim_run_many(TOP_NAME, "hmb_tb_top", module, selected, seed)


# The sweep build with its SRAM models, for make test-load
SWEEP_NAME = "top_sweep" if TOP_SVA else "top_sweep_nosva"
SWEEP_FILE_LISTS = ["rtl/hmb_sweep.f"] + (["rtl/hmb_sva.f"] if TOP_SVA else [])


def sweep_results(request, module):
    """Build the sweep build once and run the selected cases of one test
    module in parallel simulators."""
    selected = [item.callspec.params["testcase"] for item in request.session.items
                if item.module.__name__ == module and hasattr(item, "callspec")]
    if not selected:
        return {}
    sim_build(SWEEP_NAME, "hmb_tb_top", TOP_SOURCES, SWEEP_FILE_LISTS)
    seed = int(os.environ.get("HMB_SEED", "1"))
    return sim_run_many(SWEEP_NAME, "hmb_tb_top", module, selected, seed)


def check_sweep_case(results, testcase):
    total, failed = results[testcase]
    log = sim_log(SWEEP_NAME, testcase)
    assert total == 1, "%s did not run\n%s" % (testcase, failure_text(log))
    assert failed == 0, "%s failed\n%s" % (testcase, failure_text(log))


def check_top_case(results, testcase):
    total, failed = results[testcase]
    log = sim_log(TOP_NAME, testcase)
    assert total == 1, "%s did not run\n%s" % (testcase, failure_text(log))
    assert failed == 0, "%s failed\n%s" % (testcase, failure_text(log))


def simulate(name, toplevel, module, sources, file_lists=(), parameters=None,
             testcase=None, seed=1):
    """Build and run; fails when a test fails or nothing ran."""
    sim_build(name, toplevel, sources, file_lists, parameters)
    total, failed = sim_run(name, toplevel, module, testcase, seed)
    assert total > 0, "no test ran (see %s)" % run_dir(name, testcase or "all")
    assert failed == 0, "%d of %d tests failed\n%s" % (
        failed, total, failure_text(sim_log(name, testcase or "all")))


def failure_text(log):
    """The assertion lines of a simulator log."""
    lines = log.splitlines()
    keep = [i for i, line in enumerate(lines)
            if "%Error" in line or "failed" in line or "Error:" in line]
    out = []
    for index in keep[:4]:
        out += [line.strip() for line in lines[index:index + 12]]
    return "\n".join(out[-60:])


# =============================================================================
# Cover points
# =============================================================================
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db  # noqa: E402

COLLAR_BINS = list(range(16))


@CoverPoint("top.command.opcode", xf=lambda op, busy: op, bins=list(range(16)))
@CoverPoint("top.command.busy", xf=lambda op, busy: busy, bins=[False, True])
@CoverCross("top.command.opcode_x_busy",
            items=["top.command.opcode", "top.command.busy"])
def cover_command(op, busy):
    pass


@CoverPoint("top.march.collar", xf=lambda cid, key, variant: cid, bins=COLLAR_BINS)
@CoverPoint("top.march.algorithm", xf=lambda cid, key, variant: key,
            bins=list(ALGORITHMS))
@CoverPoint("top.march.variant", xf=lambda cid, key, variant: variant,
            bins=["plain", "col_checker", "row_stripe", "col_stripe", "loop_pause"])
def cover_march(cid, key, variant):
    pass


@CoverPoint("top.memory.status", xf=lambda status, command: status,
            bins=list(range(7)))
@CoverPoint("top.memory.command", xf=lambda status, command: command,
            bins=["TEST", "REPAIR"])
# TEST never analyses, so it reports neither REPAIRED nor IRREPARABLE, and
# FAIL is a TEST status only (interface 5.1 and 5.4)
@CoverCross("top.memory.status_x_command",
            items=["top.memory.status", "top.memory.command"],
            ign_bins=[(REPAIRED, "TEST"), (IRREPARABLE, "TEST"), (FAIL, "REPAIR")])
def cover_status(status, command):
    pass


@CoverPoint("top.fault.kind", xf=lambda kind, space: kind, bins=FAULT_KINDS)
@CoverPoint("top.fault.space", xf=lambda kind, space: space,
            bins=["MAIN", "SPARE_ROW", "SPARE_IO"])
def cover_fault(kind, space):
    pass


@CoverPoint("top.repair.rows", xf=lambda rows, cols: rows, bins=list(range(5)))
@CoverPoint("top.repair.cols", xf=lambda rows, cols: cols, bins=list(range(5)))
def cover_repair(rows, cols):
    pass


@CoverPoint("top.event.kind", xf=lambda kind: kind,
            bins=["reset_power_on", "reset_march", "reset_load", "abort_march",
                  "abort_analysis", "abort_load", "cmd_while_busy",
                  "refused_option", "weight_skip", "budget_hold",
                  "fail_last_read_before_reversal", "word_fails_equal_spares",
                  "must_row_covers_stored", "irreparable", "second_round",
                  "abort_third_round", "reset_functional"])
def cover_event(kind):
    pass


def export_coverage(name):
    folder = BUILD / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    coverage_db.export_to_xml(filename=str(folder / ("top_%s.xml" % name)))
