# =============================================================================
# random_env.py : functional traffic and TAP routing for random runs
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import diag_env
import hmb_env
from hmb_env import OPC, REG
from tap_env import tap_result


# =============================================================================
# Functional port traffic
# =============================================================================
class Access:
    __slots__ = ("cycle", "write", "addr", "data", "mask")

    def __init__(self, cycle, write, addr, data, mask):
        self.cycle = cycle
        self.write = write
        self.addr = addr
        self.data = data
        self.mask = mask

    def __repr__(self):
        return "%s@%d c%d" % ("W" if self.write else "R", self.addr, self.cycle)


class FuncTraffic:
    """Functional accesses beside a command, one at a time.

    Idle collars hold no fault and keep their repair through the command,
    so a read returns the bits written before it (the model keeps the value
    and the mask of known bits per address). On collars under test a
    request is raised only in a cycle after one with func_busy high. A
    request in a cycle with func_busy high must leave no trace at the port.
    """

    def __init__(self, env, idle, tested, repairs, rng, gap=(1, 40)):
        self.env = env
        self.idle = sorted(idle)
        self.tested = sorted(tested)
        self.repairs = repairs
        self.rng = rng
        self.gap = gap
        self.known = {cid: {} for cid in self.idle}
        self.addrs = {}
        for cid in self.idle + self.tested:
            words = env.descs[cid].words
            self.addrs[cid] = rng.sample(range(words), min(6, words))
        self.served = {cid: [] for cid in self.idle + self.tested}
        self.refused = {cid: [] for cid in self.idle + self.tested}
        self.reads_checked = 0
        self.errors = []
        self.running = False
        self.task = None

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())
        return self

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task
            self.task = None

    async def _run(self):
        env = self.env
        rng = self.rng
        while self.running:
            await ClockCycles(env.dut.clk, rng.randint(*self.gap))
            if not self.running:
                break
            if self.tested and (not self.idle or rng.random() < 0.3):
                await self._one(rng.choice(self.tested), under_test=True)
            elif self.idle:
                await self._one(rng.choice(self.idle), under_test=False)

    async def _one(self, cid, under_test):
        env = self.env
        dut = env.dut
        rng = self.rng
        desc = env.descs[cid]
        full = (1 << desc.width) - 1
        await ReadOnly()
        if under_test and not (int(dut.func_busy.value) >> cid) & 1:
            await RisingEdge(dut.clk)
            return
        await RisingEdge(dut.clk)
        known = self.known.get(cid, {})
        addr = rng.choice(self.addrs[cid])
        write = not under_test and (addr not in known or rng.random() < 0.5)
        data = rng.getrandbits(desc.width)
        mask = full if rng.random() < 0.6 else rng.getrandbits(desc.width)
        env._set_field("req", cid, 1, 1)
        env._set_field("we", cid, int(write), 1)
        env._set_field("addr", cid, addr, env.aw)
        env._set_field("wdata", cid, data, env.dw)
        env._set_field("wmask", cid, mask, env.dw)
        await ReadOnly()
        busy = (int(dut.func_busy.value) >> cid) & 1
        cycle = env.cycle
        await RisingEdge(dut.clk)
        env._set_field("req", cid, 0, 1)
        env._set_field("we", cid, 0, 1)
        if busy:
            self.refused[cid].append(cycle)
            return
        self.served[cid].append(Access(cycle, write, addr, data, mask))
        if under_test:
            return
        if write:
            value, bits = known.get(addr, (0, 0))
            known[addr] = ((value & ~mask) | (data & mask), bits | mask)
            return

        # a load in the read latency shifts the column repair
        steady = True
        for _ in range(desc.read_lat - 1):
            await ReadOnly()
            steady = steady and bool(int(dut.repair_done.value))
            await RisingEdge(dut.clk)
        await ReadOnly()
        steady = steady and bool(int(dut.repair_done.value))
        got = (int(dut.func_rdata.value) >> (cid * env.dw)) & full
        value, bits = known[addr]
        if steady:
            self.reads_checked += 1
            if (got ^ value) & bits:
                self.errors.append("functional read of collar %d address %d on cycle %d: "
                                   "%#x, model %#x on bits %#x" % (cid, addr, cycle, got,
                                                                   value, bits))
        await RisingEdge(dut.clk)

    # -------------------------------------------------------------------------
    # Port checks
    # -------------------------------------------------------------------------
    def strip(self):
        """Take the served functional accesses out of env.ops. Every access
        served on an idle collar must be at the port on its own cycle, with
        the repair the collar holds, and nothing else may be there."""
        env = self.env
        errors = list(self.errors)
        for cid in self.idle:
            desc = env.descs[cid]
            ops = env.ops[cid]
            served = self.served[cid]
            if len(ops) != len(served):
                errors.append("collar %d idle: %d port accesses for %d functional accesses "
                              "(%d refused)" % (cid, len(ops), len(served),
                                                len(self.refused[cid])))
            for access, op in zip(served, ops):
                line = self._port_error(cid, desc, access, op)
                if line:
                    errors.append(line)
                    break
            env.ops[cid] = []
        for cid in self.tested:
            cycles = {access.cycle for access in self.served[cid]}
            env.ops[cid] = [op for op in env.ops[cid] if op.cycle not in cycles]
        return errors[:8]

    def _port_error(self, cid, desc, access, op):
        repair = self.repairs[cid]
        io_mask = (1 << desc.width) - 1
        row = access.addr >> desc.mux_log2
        spare = hmb_env.row_spare(repair, row)
        want = (access.cycle, bool(access.write), access.addr, spare is not None, spare or 0)
        have = (op.cycle, bool(op.write), op.addr, bool(op.spare_en),
                op.spare_row if op.spare_en else 0)
        if want != have:
            return "collar %d functional %r: port %r, expected %r" % (cid, access, have, want)
        if not access.write:
            return None
        data, mask = access.data & io_mask, access.mask & io_mask
        for io, slot in hmb_env.col_spares(repair, desc.width):
            data |= (access.data >> io & 1) << (self.env.dw + slot)
            mask |= (access.mask >> io & 1) << (self.env.dw + slot)
        if op.wmask != mask or op.wdata & mask != data & mask:
            return "collar %d functional %r: port data %#x mask %#x, expected %#x %#x" % (
                cid, access, op.wdata, op.wmask, data, mask)
        return None

    def inside_marches(self, cid, chunks):
        """Accesses served on a collar under test inside one of its marches."""
        errors = []
        for access in self.served.get(cid, []):
            for chunk in chunks:
                if chunk and chunk[0].cycle <= access.cycle <= chunk[-1].cycle:
                    errors.append("collar %d served functional %r inside a march" % (
                        cid, access))
                    break
        return errors[:3]

    def summary(self):
        served = sum(len(items) for items in self.served.values())
        refused = sum(len(items) for items in self.refused.values())
        return "%d served, %d refused, %d reads checked" % (served, refused,
                                                           self.reads_checked)


# =============================================================================
# Register access over either port
# =============================================================================
class Routed:
    """An Env whose register accesses go over the TAP for a drawn share.

    Reads over the TAP cost about a thousand clk cycles each, so they are
    drawn from a small budget. Attributes other than the routing state are
    the Env's own, also when set.
    """

    _OWN = ("_env", "_tap", "_rng", "write_share", "read_budget", "cmd_share", "routed")

    def __init__(self, env, tap, rng, write_share=0.5, read_budget=4, cmd_share=0.5):
        object.__setattr__(self, "_env", env)
        object.__setattr__(self, "_tap", tap)
        object.__setattr__(self, "_rng", rng)
        object.__setattr__(self, "write_share", write_share)
        object.__setattr__(self, "read_budget", read_budget)
        object.__setattr__(self, "cmd_share", cmd_share)
        object.__setattr__(self, "routed", [])

    def __getattr__(self, name):
        return getattr(self._env, name)

    def __setattr__(self, name, value):
        if name in self._OWN:
            object.__setattr__(self, name, value)
        else:
            setattr(self._env, name, value)

    def _note(self, kind, addr):
        self.routed.append("%s %#x" % (kind, addr))

    async def read(self, addr, error=False):
        if self._tap is not None and not error and self.read_budget > 0 and \
                self._rng.random() < 0.5:
            object.__setattr__(self, "read_budget", self.read_budget - 1)
            self._note("read", addr)
            return await self._tap.read(addr)
        return await self._env.read(addr, error=error)

    async def write(self, addr, data, strb=-1, error=False):
        if self._tap is not None and strb == -1 and not error and \
                self._rng.random() < self.write_share:
            self._note("write", addr)
            await self._tap.write(addr, data)
            return
        await self._env.write(addr, data, strb=strb, error=error)

    async def command(self, opcode):
        """CMD write; over the TAP it returns the cycle the access completed."""
        code = OPC.get(opcode, opcode)
        if self._tap is not None and self._rng.random() < self.cmd_share:
            self._note("CMD %d" % code, REG["CMD"])
            await self._tap.write(REG["CMD"], code)
            return self._env.cycle
        return await self._env.command(opcode)

    async def status(self):
        return await self.read(REG["STATUS"])

    async def mem_status(self, cid):
        word = await self.read(REG["MEM_STATUS"] + 4 * (cid // 8))
        return (word >> (4 * (cid % 8))) & 0xF

    async def load_program(self, program):
        """The program's own elements go over the TAP at the write share,
        back to back, after every other element word over APB."""
        routed = []
        for number, (ops, ctrl) in enumerate(hmb_env.encode_words(program)):
            for addr, data in ((REG["UC_OPS"] + 8 * number, ops),
                               (REG["UC_CTRL"] + 8 * number, ctrl)):
                if self._tap is not None and number < len(program) and \
                        self._rng.random() < self.write_share:
                    self._note("write", addr)
                    routed.append((addr, data))
                else:
                    await self._env.write(addr, data)
        if routed:
            await tap_write_run(self._tap, routed)

    async def enable(self, collars):
        words = [0] * 8
        for cid in collars:
            words[cid // 32] |= 1 << (cid % 32)
        for index, word in enumerate(words[:(self._env.nc + 31) // 32]):
            await self.write(REG["ENABLE"] + 4 * index, word)


async def tap_write_at(tap, env, addr, data, offset):
    """Start a TAP write and return offset clk cycles after its scan enters
    Exit1-DR, 1.5 tck periods before Update-DR acts; the scan task is
    returned for joining."""
    tap.on_exit1.clear()
    task = cocotb.start_soon(tap.scan_reg(addr, data, write=True, start=True))
    await tap.on_exit1.wait()
    if offset:
        await ClockCycles(env.dut.clk, offset)
    return task


async def tap_write_run(tap, writes):
    """TAP writes back to back, one scan each. The scan that starts a write
    captures the result of the one before, which is complete after four tck
    cycles in Run-Test/Idle before Capture-DR (16.2). The driver leaves out
    its idle cycles on every other scan, so they are walked here. A write
    that is not complete then is an error, because the next START would
    have been ignored."""
    for number, (addr, data) in enumerate(writes):
        if number:
            await tap.walk([0] * 4)
            tap.resync()
        capture = await tap.scan_reg(addr, data, write=True, start=True)
        if number:
            _check_write(capture, writes[number - 1])
    _check_write(await tap_result(tap), writes[-1])


def _check_write(capture, access):
    addr, data = access
    assert capture.ready, "TAP write of %#x (%#x) not complete at the next scan's " \
        "Capture-DR: %r" % (addr, data, capture)
    assert not capture.error and not capture.data, "TAP write of %#x (%#x): %r" % (
        addr, data, capture)


# =============================================================================
# DIAG over either port
# =============================================================================
async def run_diag_routed(port, collars, program, stop_n, on_stop=None, after_start=None,
                          before_end=None, limit=2_000_000, poll=8):
    """diag_env.run_diag with its port accesses routed over the port given
    (a Routed env)."""
    return await diag_env.run_diag(port._env, collars, program, stop_n, on_stop=on_stop,
                                   after_start=after_start, before_end=before_end,
                                   limit=limit, poll=poll, port=port)
