# =============================================================================
# test_sched.py : scheduler command end and run time unit tests
# =============================================================================

import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

from hmb_env import OPC  # noqa: E402

# =============================================================================
# Bench constants
# =============================================================================
CLK_NS = 2
CYCLE_W = 6
LIMIT = 1 << CYCLE_W
ALL_ONES = 0xFFFF_FFFF
RESET_CYCLES = 8
POWER_ON_CYCLES = 12
HOLD = 4
TEST_LIMIT = 200
WATCHDOG_US = 100
OPCODES = dict(OPC, NONE=0)

INPUTS = dict(cmd_valid=0, cmd=0, load_busy=0, load_done=0, rrf_ready=1, fuse_done=0)
OUTPUTS = ("busy", "done", "cmd_err", "run_cycles", "load_req", "sense_start", "prog_start",
           "slot_start")


def reading(cycles):
    """RUN_CYCLES of a command of the given length. The count is CYCLE_W bits
    wide in this bench, and its all-ones value reads as 0xFFFF_FFFF, so a
    command of exactly LIMIT - 1 cycles reads all ones as well."""
    return ALL_ONES if cycles >= LIMIT - 1 else cycles


# =============================================================================
# Bench
# =============================================================================
class Sample:
    def __init__(self, dut, cycle):
        self.cycle = cycle
        for name in OUTPUTS:
            setattr(self, name, int(getattr(dut, name).value))


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.last = 0
        self.commands = 0

    def error(self, text):
        text = "cycle %d: %s" % (self.cycle, text)
        self.dut._log.error(text)
        self.errors.append(text)

    def drive(self, **values):
        for name, default in INPUTS.items():
            getattr(self.dut, name).value = values.get(name, default)

    async def tick(self, **values):
        """Sample the outputs of the next cycle, then drive its inputs."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        sample = Sample(self.dut, self.cycle)
        self.drive(**values)
        return sample

    # -------------------------------------------------------------------------
    # Reset and power-on
    # -------------------------------------------------------------------------
    async def start(self):
        self.dut.rst_n.value = 0
        self.drive(load_busy=1, rrf_ready=0)
        cocotb.start_soon(Clock(self.dut.clk, CLK_NS, unit="ns").start())
        for _ in range(RESET_CYCLES):
            await self.tick(load_busy=1, rrf_ready=0)
        self.dut.rst_n.value = 1
        for _ in range(POWER_ON_CYCLES):
            sample = await self.tick(load_busy=1)
            if not sample.busy:
                self.error("busy low during the power-on load")
        for _ in range(HOLD):
            sample = await self.tick()
        if sample.busy or sample.run_cycles != 0:
            self.error("after power-on: busy %d, RUN_CYCLES %#x" % (sample.busy,
                                                                   sample.run_cycles))

    async def idle(self, cycles):
        for _ in range(cycles):
            sample = await self.tick()
            if sample.busy or sample.done or sample.cmd_err or sample.run_cycles != self.last:
                self.error("idle: busy %d, done %d, cmd_err %d, RUN_CYCLES %#x, expected %#x" % (
                    sample.busy, sample.done, sample.cmd_err, sample.run_cycles, self.last))

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    async def command(self, name, length=None, sense=None, refuse_at=None):
        """Run one command that the bench ends after length cycles, counted
        from its acceptance to its done pulse. FUSE_SENSE passes to its chain
        load after sense cycles. A TEST with no memory enabled ends by itself.
        A LOAD written refuse_at cycles after the acceptance must be refused
        and leave the count alone. Returns the measured length."""
        self.commands += 1
        label = "command %d (%s of %s cycles)" % (self.commands, name, length or "its own")
        await self.idle(self.rng.randrange(1, 4))

        # acceptance cycle
        await self.tick(cmd_valid=1, cmd=OPCODES[name])
        accept = self.cycle

        # bench-driven ends and the pulses they need
        inputs = {}
        pulses = {"load_req": set(), "sense_start": set(), "prog_start": set()}
        if name == "LOAD":
            load_from, end = accept + 2, accept + length - 1
            inputs[end] = dict(load_done=1)
            pulses["load_req"].add(accept + 1)
        elif name == "FUSE_PROG":
            load_from, end = None, accept + length - 1
            inputs[end] = dict(fuse_done=1)
            pulses["prog_start"].add(accept + 1)
        elif name == "FUSE_SENSE":
            load_from, end = accept + sense + 1, accept + length - 1
            inputs[accept + sense - 1] = dict(fuse_done=1)
            inputs[end] = dict(load_done=1)
            pulses["sense_start"].add(accept + 1)
            pulses["load_req"].add(accept + sense)
        else:
            load_from, end = None, None
        if load_from is not None:
            for cycle in range(load_from, end):
                inputs[cycle] = dict(load_busy=1)
        refused = set()
        if refuse_at is not None:
            inputs[accept + refuse_at] = dict(inputs.get(accept + refuse_at, {}), cmd_valid=1,
                                              cmd=OPCODES["LOAD"])
            refused.add(accept + refuse_at + 1)

        # run to the done pulse and a few cycles after it
        samples = []
        limit = accept + (length or TEST_LIMIT) + HOLD
        done_at = None
        while self.cycle < limit:
            sample = await self.tick(**inputs.get(self.cycle + 1, {}))
            samples.append(sample)
            if sample.done and done_at is None:
                done_at = sample.cycle
                limit = min(limit, done_at + HOLD)
        if done_at is None:
            self.error("%s: no done pulse by cycle %d" % (label, limit))
            return None
        measured = done_at - accept
        expected = reading(measured)

        if length is not None and measured != length:
            self.error("%s: done in cycle %d, %d cycles after the acceptance" % (
                label, done_at, measured))
        for sample in samples:
            before = sample.cycle < done_at
            if sample.done and sample.cycle != done_at:
                self.error("%s: second done pulse" % label)
            if sample.busy != before:
                self.error("%s: busy %d, done in cycle %d" % (label, sample.busy, done_at))
            if sample.cmd_err != (sample.cycle in refused):
                self.error("%s: cmd_err %d" % (label, sample.cmd_err))
            if sample.slot_start:
                self.error("%s: a slot started with no memory enabled" % label)
            for pulse, cycles in pulses.items():
                if getattr(sample, pulse) != (sample.cycle in cycles):
                    self.error("%s: %s %d, expected in cycles %s" % (
                        label, pulse, getattr(sample, pulse), sorted(cycles)))
            want = self.last if before else expected
            if sample.run_cycles != want:
                self.error("%s: RUN_CYCLES %#x in cycle %d, expected %#x (done in cycle %d)" % (
                    label, sample.run_cycles, sample.cycle, want, done_at))
        self.dut._log.info("%s: %d cycles, RUN_CYCLES %#x", label, measured, expected)
        self.last = expected
        return measured

    async def refuse(self, name):
        """A command written while idle that the scheduler refuses or, for
        ABORT, ignores. Nothing but cmd_err may change."""
        await self.idle(1)
        await self.tick(cmd_valid=1, cmd=OPCODES[name])
        accept = self.cycle
        for _ in range(HOLD):
            sample = await self.tick()
            err = (name != "ABORT") and sample.cycle == accept + 1
            if (sample.cmd_err != err or sample.busy or sample.done
                    or sample.run_cycles != self.last):
                self.error("%s while idle: cmd_err %d, busy %d, done %d, RUN_CYCLES %#x" % (
                    name, sample.cmd_err, sample.busy, sample.done, sample.run_cycles))

    def check(self):
        assert not self.errors, "%d errors, first: %s" % (len(self.errors), self.errors[0])


# =============================================================================
# Cases
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def short_commands(dut):
    """Commands well inside the count: each reads its own length."""
    bench = Bench(dut)
    await bench.start()
    await bench.command("LOAD", 10)
    await bench.command("FUSE_PROG", 5)
    await bench.command("FUSE_SENSE", 17, sense=6)
    await bench.command("LOAD", 3)
    await bench.command("TEST")
    await bench.command("LOAD", LIMIT // 2)
    await bench.command("FUSE_PROG", 2)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturation(dut):
    """Commands longer than the count read all ones, held while idle and over
    refused commands, and the next command counts from zero again."""
    bench = Bench(dut)
    await bench.start()
    await bench.command("LOAD", 9)
    await bench.command("LOAD", 4 * LIMIT + 5)
    await bench.idle(2 * LIMIT)
    await bench.refuse("NONE")
    await bench.refuse("RESUME")
    await bench.refuse("ABORT")
    await bench.command("LOAD", 7)
    await bench.command("FUSE_PROG", 2 * LIMIT)
    await bench.command("FUSE_PROG", 9)
    await bench.command("FUSE_SENSE", LIMIT + 20, sense=LIMIT - 10)
    await bench.command("TEST")
    await bench.command("LOAD", 3 * LIMIT, refuse_at=LIMIT + 3)
    await bench.command("LOAD", 12, refuse_at=4)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def count_boundary(dut):
    """Lengths around the top of the count, each followed by a short one."""
    bench = Bench(dut)
    await bench.start()
    for length in (LIMIT - 2, LIMIT - 1, LIMIT, LIMIT + 1):
        await bench.command("LOAD", length)
        await bench.command("LOAD", 4)
    for length in (LIMIT - 2, LIMIT):
        await bench.command("FUSE_PROG", length)
        await bench.command("FUSE_PROG", 3)
    bench.check()


# =============================================================================
# Runner
# =============================================================================
TESTS = ["short_commands", "saturation", "count_boundary"]


def _file_list(name):
    return [ROOT / line.strip() for line in (ROOT / name).read_text().splitlines()
            if line.strip().endswith(".sv")]


def test_sched():
    import hmb_env

    sources = ([HERE / "hmb_sched_tb.vlt", ROOT / "rtl" / "pkg" / "hmb_pkg.sv",
                ROOT / "rtl" / "build" / "test" / "hmb_build_pkg.sv"]
               + _file_list("rtl/if/if.f") + _file_list("rtl/sched/sched.f")
               + _file_list("rtl/sched/sched_sva.f") + [HERE / "hmb_sched_tb.sv"])
    hmb_env.sim_build("unit_sched", "hmb_sched_tb", sources, parameters={"CYCLE_W": CYCLE_W},
                      public=False, timescale=None)
    total, failed = hmb_env.sim_run("unit_sched", "hmb_sched_tb", "test_sched", testcase=TESTS)
    log = hmb_env.sim_log("unit_sched", "all")
    errors = [line.strip() for line in log.splitlines() if " ERROR " in line][:10]
    assert total == len(TESTS) and failed == 0, "%d of %d cocotb tests failed\n%s\n%s" % (
        failed, total, "\n".join(errors), hmb_env.failure_text(log))
