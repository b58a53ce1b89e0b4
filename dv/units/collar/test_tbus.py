# =============================================================================
# test_tbus.py : test bus latency and lane ownership tests
# =============================================================================

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from collar_model import KIND_END, KIND_OP, KIND_SELECT, Cmd, pack_fail

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

# collar widths and distances of the test build
TABLE = (ROOT / "rtl/build/test/hmb_build_pkg.sv").read_text()
WIDTH = [int(v) for v in re.findall(r"width: 8'd(\d+)", TABLE)]
DISTANCE = [int(v) for v in re.findall(r"distance: 3'd(\d)", TABLE)]
NUM_SLOTS = 8
CMD_BITS = 28
FAIL_BITS = 160

# control bits: command kind, fail valid and last
CMD_CTRL = 0x3 << (CMD_BITS - 2)
FAIL_CTRL = 0x3 << (FAIL_BITS - 2)

# test bus share of the command latency and of the fail return
CMD_STAGES = 1
FAIL_STAGES = 3
COLLAR_FAIL = 3


def session(collar, rng, ops):
    cmds = [Cmd(kind=KIND_SELECT, addr=collar, tag=0)]
    for k in range(ops):
        cmds.append(Cmd(kind=KIND_OP, write=rng.randrange(2), data=rng.randrange(2),
                        bg=rng.randrange(4), addr=rng.randrange(1 << 14), tag=k + 1))
    cmds.append(Cmd(kind=KIND_END, tag=ops + 1))
    return cmds


async def play(dut, plan, cycles):
    """plan: {lane: (collar, start, cmds)}. Returns per-cycle samples."""
    lane_drive = {}
    hop_expect = {}
    fail_drive = {}
    lane_expect = {}
    rng = random.Random(11)
    for lane, (collar, start, cmds) in plan.items():
        dist = DISTANCE[collar]
        for k, cmd in enumerate(cmds):
            lane_drive[(start + k, lane)] = cmd.pack()
            arrive = start + k + CMD_STAGES + dist
            hop_expect[(arrive, collar)] = cmd.pack()
            if cmd.kind == KIND_OP and rng.random() < 0.5:
                # a collar drives no fail bit above its memory's width
                bits = rng.getrandbits(144) & ((1 << WIDTH[collar]) - 1)
                word = pack_fail(1, 0, collar, cmd.tag, bits | 1)
            elif cmd.kind == KIND_END:
                word = pack_fail(0, 1, collar, cmd.tag, 0)
            else:
                continue
            back = arrive + COLLAR_FAIL
            fail_drive[(back, collar)] = word
            lane_expect[(back + dist + FAIL_STAGES, lane)] = word

    errors = []
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        lanes = 0
        for lane in range(NUM_SLOTS):
            lanes |= lane_drive.get((cycle, lane), 0) << (CMD_BITS * lane)
        dut.lane_cmd.value = lanes
        fails = 0
        for collar in range(len(DISTANCE)):
            fails |= fail_drive.get((cycle, collar), 0) << (FAIL_BITS * collar)
        dut.hop_fail.value = fails
        await ReadOnly()
        hops = int(dut.hop_cmd.value)
        for collar in range(len(DISTANCE)):
            got = (hops >> (CMD_BITS * collar)) & ((1 << CMD_BITS) - 1)
            want = hop_expect.get((cycle, collar), 0)
            # the other fields of an IDLE command carry no meaning
            if want == 0:
                got &= CMD_CTRL
            if got != want:
                errors.append(f"cycle {cycle} collar {collar}: hop {got:#x} expected {want:#x}")
        lane_fail = int(dut.lane_fail.value)
        for lane in range(NUM_SLOTS):
            got = (lane_fail >> (FAIL_BITS * lane)) & ((1 << FAIL_BITS) - 1)
            want = lane_expect.get((cycle, lane), 0)
            # nor do those of a fail word without valid and last
            if want == 0:
                got &= FAIL_CTRL
            if got != want:
                errors.append(f"cycle {cycle} lane {lane}: fail {got:#x} expected {want:#x}")
    await FallingEdge(dut.clk)
    return errors, len(hop_expect), len(lane_expect)


def initial_seed():
    """Seed of the random initial state, or None when the registers start at zero."""
    if "verilator+rand+reset+2" not in cocotb.plusargs:
        return None
    for name in cocotb.plusargs:
        if name.startswith("verilator+seed+"):
            return int(name.rsplit("+", 1)[1])
    return None


async def reset(dut, cycles=3):
    Clock(dut.clk, 2, unit="ns").start()
    dut.lane_cmd.value = 0
    dut.hop_fail.value = 0
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_short_reset(dut):
    """One reset cycle from the random initial state: no stray command or fail
    word, and sessions started at once on every lane arrive intact. It runs
    first, while the unreset bits still hold their random start values."""
    seed = initial_seed()
    assert seed is not None, "registers do not start at random values"
    dut._log.info("random initial state, seed %d", seed)
    await reset(dut, cycles=1)
    rng = random.Random(31)
    plan = {}
    for lane, collar in enumerate(rng.sample(range(len(DISTANCE)), NUM_SLOTS)):
        plan[lane] = (collar, 0, session(collar, rng, rng.randrange(1, 6)))
    errors, hops, fails = await play(dut, plan, 40)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
    assert hops > 2 * NUM_SLOTS and fails >= NUM_SLOTS


@cocotb.test()
async def test_latency_per_distance(dut):
    """Every collar gets its lane 1 + d cycles later and returns fails d + 3 cycles later."""
    await reset(dut)
    rng = random.Random(int(os.environ.get("TBUS_SEED", "9")))
    total_hops = total_fails = 0
    for group in (range(0, 8), range(8, 16)):
        plan = {}
        lanes = list(range(NUM_SLOTS))
        rng.shuffle(lanes)
        for lane, collar in zip(lanes, group):
            plan[lane] = (collar, rng.randrange(4), session(collar, rng, rng.randrange(1, 12)))
        errors, hops, fails = await play(dut, plan, 40)
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
        total_hops += hops
        total_fails += fails
    assert total_hops > 32 and total_fails > 16


@cocotb.test()
async def test_leaf_sharing(dut):
    """Collars of one leaf follow different lanes at once, back to back."""
    await reset(dut)
    rng = random.Random(12)
    for leaf in range(4):
        plan = {}
        for k, collar in enumerate(range(4 * leaf, 4 * leaf + 4)):
            lane = (k * 3 + leaf) % NUM_SLOTS
            plan[lane] = (collar, k, session(collar, rng, 6 + k))
        errors, hops, fails = await play(dut, plan, 40)
        assert not errors, f"leaf {leaf}: {len(errors)} mismatches, first: {errors[0]}"
        assert hops > 0 and fails > 0


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

def file_list(name):
    lines = (ROOT / name).read_text().split()
    return [ROOT / line for line in lines if line.endswith(".sv")]


def test_tbus_unit():
    import sys

    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env

    sources = [
        ROOT / "rtl/pkg/hmb_pkg.sv",
        ROOT / "rtl/build/test/hmb_build_pkg.sv",
        ROOT / "rtl/if/hmb_tbus_if.sv",
        ROOT / "rtl/if/hmb_collar_bus_if.sv",
        *file_list("rtl/tbus/tbus.f"),
        *file_list("rtl/tbus/tbus_sva.f"),
        HERE / "hmb_tbus_tb.sv",
    ]
    # registers start at random values, as in the top-level builds
    seed = int(os.environ.get("HMB_SEED", "1"))
    hmb_env.sim_build("unit_tbus", "hmb_tbus_tb", sources, public=True, timescale=None,
                      args=["--assert", "-Wno-fatal", "--x-assign", "unique",
                            "--x-initial", "unique"])
    total, failed = hmb_env.sim_run("unit_tbus", "hmb_tbus_tb", "test_tbus", seed=seed)
    assert total > 0 and failed == 0, "seed %d: %d of %d tests failed\n%s" % (
        seed, failed, total, hmb_env.failure_text(hmb_env.sim_log("unit_tbus", "all")))
