# =============================================================================
# test_round_trip.py : lane to SRAM port and fail return through bus and collar
# =============================================================================

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from collar_model import BG_SOLID, KIND_END, KIND_OP, KIND_SELECT, Cmd, unpack_fail

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def build_table():
    """Width, read latency and distance of each collar of the test build."""
    text = (ROOT / "rtl/build/test/hmb_build_pkg.sv").read_text()
    pattern = r"width: 8'd(\d+), read_lat: 2'd(\d), distance: 3'd(\d)"
    return [tuple(int(v) for v in m) for m in re.findall(pattern, text)]


TABLE = build_table()
WIDTH = [row[0] for row in TABLE]
READ_LAT = [row[1] for row in TABLE]
DISTANCE = [row[2] for row in TABLE]
NUM_SLOTS = 8
CMD_BITS = 28
FAIL_BITS = 160


@cocotb.test()
async def test_round_trip(dut):
    """An OP reaches the SRAM port 3 + d cycles after the lane and its fail
    returns 2d + read_lat + 7 cycles after the lane."""
    Clock(dut.clk, 2, unit="ns").start()
    dut.lane_cmd.value = 0
    dut.mem_rdata.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    rng = random.Random(21)
    for group in (range(0, 8), range(8, 16)):
        lanes = list(range(NUM_SLOTS))
        rng.shuffle(lanes)
        drive = {}
        want_req = {}
        want_fail = {}
        for lane, collar in zip(lanes, group):
            start = rng.randrange(3)
            d, lat = DISTANCE[collar], READ_LAT[collar]
            cmds = [Cmd(kind=KIND_SELECT, addr=collar, tag=0)]
            for k in range(4):
                cmds.append(Cmd(kind=KIND_OP, write=0, data=1, bg=BG_SOLID,
                                addr=k, tag=k + 1))
            cmds.append(Cmd(kind=KIND_END, tag=5))
            for k, cmd in enumerate(cmds):
                cycle = start + k
                drive[(cycle, lane)] = cmd.pack()
                if cmd.kind == KIND_OP:
                    want_req[(cycle + 3 + d, collar)] = cmd.addr
                if cmd.kind in (KIND_OP, KIND_END):
                    want_fail[(cycle + 2 * d + lat + 7, lane)] = (collar, cmd.tag, cmd.kind)

        errors = []
        for cycle in range(40):
            await RisingEdge(dut.clk)
            word = 0
            for lane in range(NUM_SLOTS):
                word |= drive.get((cycle, lane), 0) << (CMD_BITS * lane)
            dut.lane_cmd.value = word
            await ReadOnly()
            req = int(dut.mem_req.value)
            addrs = int(dut.mem_addr.value)
            for collar in group:
                got = (req >> collar) & 1
                want = (cycle, collar) in want_req
                if got != want:
                    errors.append(f"cycle {cycle} collar {collar}: mem_req {got}")
                elif want and ((addrs >> (14 * collar)) & 0x3FFF) != want_req[(cycle, collar)]:
                    errors.append(f"cycle {cycle} collar {collar}: mem_addr")
            fails = int(dut.lane_fail.value)
            for lane in range(NUM_SLOTS):
                fail = unpack_fail((fails >> (FAIL_BITS * lane)) & ((1 << FAIL_BITS) - 1))
                expect = want_fail.get((cycle, lane))
                if expect is None:
                    if fail["valid"] or fail["last"]:
                        errors.append(f"cycle {cycle} lane {lane}: stray {fail}")
                    continue
                collar, tag, kind = expect
                ok = fail["collar"] == collar and fail["tag"] == tag
                if kind == KIND_OP:
                    ok = ok and fail["valid"] and fail["bits"] == (1 << WIDTH[collar]) - 1
                else:
                    ok = ok and fail["last"] and not fail["valid"]
                if not ok:
                    errors.append(f"cycle {cycle} lane {lane}: {fail} expected {expect}")
        await FallingEdge(dut.clk)
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
        assert len(want_req) == 32 and len(want_fail) == 40


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

def file_list(name):
    lines = (ROOT / name).read_text().split()
    return [ROOT / line for line in lines if line.endswith(".sv")]


def test_round_trip_unit():
    import sys

    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env

    sources = [
        ROOT / "rtl/pkg/hmb_pkg.sv",
        ROOT / "rtl/build/test/hmb_build_pkg.sv",
        ROOT / "rtl/if/hmb_tbus_if.sv",
        ROOT / "rtl/if/hmb_collar_bus_if.sv",
        ROOT / "rtl/if/hmb_collar_if.sv",
        *file_list("rtl/collar/collar.f"),
        *file_list("rtl/tbus/tbus.f"),
        *file_list("rtl/collar/collar_sva.f"),
        *file_list("rtl/tbus/tbus_sva.f"),
        HERE / "hmb_collar_bus_tb.sv",
    ]
    hmb_env.sim_build("unit_round_trip", "hmb_collar_bus_tb", sources, public=True, timescale=None,
                      args=["--assert", "-Wno-fatal", "--x-initial", "unique"])
    total, failed = hmb_env.sim_run("unit_round_trip", "hmb_collar_bus_tb", "test_round_trip",
                                    plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"])
    assert total > 0 and failed == 0, "%d of %d tests failed\n%s" % (
        failed, total, hmb_env.failure_text(hmb_env.sim_log("unit_round_trip", "all")))
