# =============================================================================
# gls_top.py : netlist test of the pnr build
# =============================================================================

import os
import time

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import hmb_env
from hmb_env import (FAIL, ID_VALUE, NOT_TESTED, REG, REPAIRED, ST_BUSY,
                     ST_LOAD_ERROR, ST_REPAIR_DONE, ST_RRF_READY, Env,
                     check_cover, compare_ops, expand, expected_result, fault,
                     program_of)
from netlist import Netlist
from test_top import check_remap, expect_status, final_checks

BUILD = "pnr"
FUSE_STATUS = 0x1E0
WATCHDOG_US = 200
POWER_ON_LIMIT = 1000

# Two collars of different distance and read latency, one stuck-at each
COLLARS = {
    0: [fault("SA0", 5, 3)],
    14: [fault("SA1", 11, 6)],
}


# =============================================================================
# Values with unknown bits
# =============================================================================
def bits_of(handle):
    """Value as a string, bit 0 first."""
    return str(handle.value)[::-1]


def unknown_bits(handle, width=None, lsb=0):
    """Bit positions of handle[lsb +: width] that are X or Z."""
    bits = bits_of(handle)
    width = len(bits) - lsb if width is None else width
    return [b for b in range(width) if bits[lsb + b] not in "01"]


def field(bits, lsb, width):
    """Integer of bits[lsb +: width], or None when a bit is unknown."""
    text = bits[lsb:lsb + width][::-1]
    return int(text, 2) if all(b in "01" for b in text) else None


class GlsEnv(Env):
    """Env whose SRAM-port monitor reads only the collars that request, so
    that unknown fields of idle collars do not stop it. Unknown fields of a
    requesting collar are left to the X monitor."""

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.psel.value) and int(dut.penable.value) and \
                    int(dut.pready.value) and int(dut.pwrite.value) and \
                    (int(dut.paddr.value) & ~3) == REG["CMD"]:
                self.cmd_writes.append((self.cycle, int(dut.pwdata.value) & 0xF))
            if not self.monitor_on:
                continue
            req = bits_of(dut.mem_req)
            if "1" not in req:
                continue
            we = bits_of(dut.mem_we)
            addr = bits_of(dut.mem_addr)
            sen = bits_of(dut.mem_spare_row_en)
            srow = bits_of(dut.mem_spare_row)
            wdata = bits_of(dut.mem_wdata)
            wmask = bits_of(dut.mem_wmask)
            for c in range(self.nc):
                if req[c] != "1":
                    continue
                self.ops[c].append(hmb_env.PortOp(
                    self.cycle, field(we, c, 1), field(addr, c * self.aw, self.aw),
                    field(sen, c, 1), field(srow, 2 * c, 2),
                    field(wdata, c * self.mdw, self.mdw), field(wmask, c * self.mdw, self.mdw)))


# =============================================================================
# Unknown output monitor
# =============================================================================

class XMonitor:
    """Checks every falling edge of clk that each output with a value defined
    by the interface specification is 0 or 1.

    While rst_n is low, after the second rising edge of clk, only the outputs
    that the specification defines during reset are checked. From the first cycle
    with rst_n high, every control output is checked in every cycle, and the
    qualified outputs in the cycles where they carry a value.
    """

    RESET_OUTPUTS = ("pready", "func_busy", "repair_done", "efuse_prog")
    CONTROL_OUTPUTS = ("pready", "repair_done", "busy", "irq", "func_busy",
                       "mem_req", "efuse_sense", "efuse_prog", "tdo_en")

    def __init__(self, env, netlist_path):
        self.env = env
        self.dut = env.dut
        self.netlist_path = netlist_path
        self.checked = 0
        self.reset_checked = 0
        self.finding = None
        self.release = None

    def _fail(self, port, bits, phase):
        cycle = self.env.cycle
        if self.release is not None:
            phase = "%s, cycle %d after rst_n rose" % (phase, cycle - self.release)
        text = "%s bit %s is %s in cycle %d (%s)" % (
            port, bits[0], bits_of(getattr(self.dut, port))[bits[0]], cycle, phase)
        try:
            trace = Netlist(self.netlist_path).trace(self.dut.u_top, port, bits[0])
        except Exception as error:  # the finding stands without its trace
            trace = "driver trace failed: %r" % error
        self.finding = text + "\n" + trace
        self.env.log.error("unknown output: %s", self.finding)
        raise AssertionError("unknown output: " + self.finding)

    def _check(self, port, phase, width=None, lsb=0):
        bits = unknown_bits(getattr(self.dut, port), width, lsb)
        if bits:
            self._fail(port, [lsb + b for b in bits], phase)

    async def run(self):
        dut = self.dut
        env = self.env
        reset_edges = 0
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                reset_edges += 1
                if reset_edges >= 3:
                    for port in self.RESET_OUTPUTS:
                        self._check(port, "reset")
                    self.reset_checked += 1
                continue
            if reset_edges < 3:
                continue
            if self.release is None:
                self.release = env.cycle
            phase = "after reset"
            for port in self.CONTROL_OUTPUTS:
                self._check(port, phase)
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
                self._check("pslverr", phase)
                if not int(dut.pwrite.value):
                    self._check("prdata", phase)
            if int(dut.efuse_sense.value) or int(dut.efuse_prog.value):
                self._check("efuse_addr", phase)
            if int(dut.efuse_prog.value):
                self._check("efuse_bit", phase)
            if int(dut.tdo_en.value):
                self._check("tdo", phase)
            req = int(dut.mem_req.value)
            for c in range(env.nc):
                if not (req >> c) & 1:
                    continue
                self._check("mem_we", phase, 1, c)
                self._check("mem_addr", phase, env.aw, c * env.aw)
                self._check("mem_spare_row_en", phase, 1, c)
                if bits_of(dut.mem_spare_row_en)[c] == "1":
                    self._check("mem_spare_row", phase, 2, 2 * c)
                if bits_of(dut.mem_we)[c] == "1":
                    self._check("mem_wdata", phase, env.mdw, c * env.mdw)
                    self._check("mem_wmask", phase, env.mdw, c * env.mdw)
            self.checked += 1


# =============================================================================
# Test
# =============================================================================
async def progress(env, every=500):
    """Simulated cycles and rate, logged as the run goes."""
    start = time.monotonic()
    while True:
        await ClockCycles(env.dut.clk, every)
        seconds = time.monotonic() - start
        env.log.info("progress: %d cycles, %.1f cycles/s", env.cycle, env.cycle / max(seconds, 1e-9))


async def fuse_checks(env):
    """Power-on state with a blank fuse array."""
    dut = env.dut
    assert int(dut.efuse_errors.value) == 0, \
        "eFuse model saw %d protocol errors" % int(dut.efuse_errors.value)
    word = await env.read(FUSE_STATUS)
    assert word == 0, "FUSE_STATUS %#x with a blank array, expected NEXT 0 and BAD 0" % word


async def power_on(env):
    """Cycles until the busy port falls after reset. The chain load of the
    pnr build shifts at most 248 bits, so the power-on sequence has ended
    long before the limit."""
    dut = env.dut
    start = env.cycle
    while int(dut.busy.value):
        await FallingEdge(dut.clk)
        if env.cycle - start >= POWER_ON_LIMIT:
            status = await env.status()
            error = await env.read(REG["ERROR"])
            raise AssertionError("busy still high %d cycles after reset, repair_done %d, "
                                 "STATUS %#x, ERROR %#x" % (env.cycle - start,
                                                            int(dut.repair_done.value),
                                                            status, error))
    return env.cycle - start


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def repair_two_collars(dut):
    """Reset from X, power-on sense and load, TEST and REPAIR of two collars
    with one stuck-at fault each, repair registers, remap and port checks."""
    wall = time.monotonic()
    env = GlsEnv(dut, build=BUILD)
    dut.efuse_preload_stuck.value = 0
    dut.efuse_peek_addr.value = 0
    monitor = XMonitor(env, os.environ["HMB_GLS_NETLIST"])
    cocotb.start_soon(monitor.run())
    cocotb.start_soon(progress(env))

    # reset and power-on
    await env.start()
    status, waits = env.first_result
    assert waits >= 1, "APB transfer completed without a wait state"
    assert status & ST_BUSY, "STATUS.BUSY low during power-on"
    assert not status & ST_REPAIR_DONE, "STATUS.REPAIR_DONE set right after reset"
    cycles = await power_on(env)
    env.log.info("power-on: busy low %d cycles after reset", cycles)
    status = await env.status()
    assert status == ST_REPAIR_DONE | ST_RRF_READY, "STATUS %#x after power-on" % status
    assert int(dut.busy.value) == 0, "busy port high after power-on"
    assert int(dut.repair_done.value) == 1
    assert await env.read(REG["ID"]) == ID_VALUE
    config = await env.read(REG["CONFIG"])
    assert config & 0x1FF == env.nc, "CONFIG collars %d" % (config & 0x1FF)
    assert (config >> 9) & 0xF == env.build["slots"], "CONFIG slots %d" % ((config >> 9) & 0xF)
    assert (config >> 16) & 7 == 7, "CONFIG options %d, the default build has all three" % (
        (config >> 16) & 7)
    assert await env.read(REG["ERROR"]) == 0, "ERROR set after power-on"
    assert (await env.all_status()) == [NOT_TESTED] * env.nc
    await fuse_checks(env)
    power_on_cycles = env.cycle

    # model
    program = program_of("march_c")
    expected = {}
    for cid, faults in COLLARS.items():
        fails, cells, solution = expected_result(env.descs[cid], program, faults)
        assert cells and solution.repairable, "collar %d: model finds no repairable fault" % cid
        expected[cid] = (cells, solution)
        await env.load_faults(cid, faults)

    # go/no-go test
    env.clear_ops()
    env.monitor_on = True
    await env.run("TEST", list(COLLARS), program)
    env.monitor_on = False
    errors = []
    for cid in COLLARS:
        desc = env.descs[cid]
        errors += compare_ops(cid, desc, expand(program, desc), env.ops[cid], env.dw)
    assert not errors, "\n".join(errors)
    for cid in COLLARS:
        await expect_status(env, cid, FAIL, "TEST")
    assert await env.read(REG["CNT_FAIL"]) == len(COLLARS)
    assert await env.read(REG["CNT_PASS"]) == 0
    assert (await env.read(REG["IRQ"])) & 1, "IRQ.DONE not set after TEST"
    await env.write(REG["IRQ"], 1)
    for cid in COLLARS:
        _, fields, flags = await env.rrf_read(cid)
        assert fields == [0] * 8 and flags == 0, "TEST wrote collar %d's repair word" % cid

    # repair with retest
    env.clear_ops()
    env.monitor_on = True
    await env.run("REPAIR", list(COLLARS))
    env.monitor_on = False
    seen = {cid: list(env.ops[cid]) for cid in COLLARS}
    for cid in COLLARS:
        await expect_status(env, cid, REPAIRED, "REPAIR")
    assert await env.read(REG["CNT_REPAIR"]) == len(COLLARS)
    repairs = {}
    for cid, (cells, solution) in expected.items():
        desc = env.descs[cid]
        repair, fields, flags = await env.rrf_read(cid)
        env.log.info("collar %d: model cells %r, minimum %d spares; RRF %r",
                     cid, sorted(cells), solution.spares, repair)
        assert check_cover(cells, repair.rows.values(), repair.cols.values()), \
            "collar %d: RRF %r leaves a faulty cell uncovered" % (cid, repair)
        assert len(repair.rows) + len(repair.cols) == solution.spares, \
            "collar %d: repair %r not minimal" % (cid, repair)
        assert flags == 0, "collar %d: fresh flags left after a passing retest" % cid
        plan = expand(program, desc)
        assert len(seen[cid]) == 2 * len(plan), \
            "collar %d: %d OPs, expected a march and a retest" % (cid, len(seen[cid]))
        errors = compare_ops(cid, desc, plan, seen[cid][:len(plan)], env.dw)
        errors += compare_ops(cid, desc, plan, seen[cid][len(plan):], env.dw, repair)
        assert not errors, "\n".join(errors)
        repairs[cid] = repair
    status = await env.status()
    assert status & ST_REPAIR_DONE and not status & ST_LOAD_ERROR, "STATUS %#x after REPAIR" % status
    assert int(dut.repair_done.value) == 1

    # functional access through the repair
    for cid, repair in repairs.items():
        await check_remap(env, cid, repair)
    await final_checks(env)
    assert int(dut.efuse_errors.value) == 0, "eFuse model saw a protocol error"

    seconds = time.monotonic() - wall
    env.log.info("X monitor: %d reset cycles and %d cycles after reset checked",
                 monitor.reset_checked, monitor.checked)
    print("GLS cycles=%d power_on_cycles=%d checked_cycles=%d wall_s=%.0f cycles_per_s=%.1f" % (
        env.cycle, power_on_cycles, monitor.checked, seconds, env.cycle / max(seconds, 1e-9)))
