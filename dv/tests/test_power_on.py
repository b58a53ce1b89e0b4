# =============================================================================
# test_power_on.py : power-on and chain load time on the load build
# =============================================================================

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

import hmb_env
from hmb_env import REG, ST_BUSY, ST_LOAD_ERROR, ST_REPAIR_DONE, ST_RRF_READY, Env
from hmb_model.fuse import RepairWord, empty_file

LOAD_BUDGET = 5000


async def row_remap_seen(env, cid, row, spare):
    """Functional read of a row shows the expected spare row at the port."""
    desc = env.descs[cid]
    env.clear_ops()
    env.monitor_on = True
    await env.func_access(cid, False, desc.address(row, 0))
    env.monitor_on = False
    ops = env.ops[cid]
    assert len(ops) == 1, "collar %d: %d port accesses for one functional read" % (cid, len(ops))
    assert ops[0].spare_en and ops[0].spare_row == spare, \
        "collar %d row %d: port spare row %d/%d, loaded spare %d" % (
            cid, row, ops[0].spare_en, ops[0].spare_row, spare)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def power_on_load_time(dut):
    """Cycles from the end of the clear pass to repair_done with 256 collars."""
    env = Env(dut, build="load")
    await env.start()
    assert env.nc == 256
    start = env.cycle
    last_low = start
    ready_seen = None
    while not int(dut.repair_done.value):
        before = env.cycle
        status = await env.status()
        if status & ST_RRF_READY and ready_seen is None:
            ready_seen = env.cycle
        elif ready_seen is None:
            last_low = before
        assert env.cycle - start < 50000, "repair_done not reached"
    done = env.cycle
    assert ready_seen is not None, "STATUS.RRF_READY never seen before repair_done"
    load = done - last_low
    env.log.info("power-on: clear pass ended within cycles %d..%d, repair_done at %d; "
                 "load took at most %d cycles", last_low - start, ready_seen - start,
                 done - start, load)
    print("POWER_ON_LOAD cycles=%d reset_to_done=%d" % (load, done - start))
    await env.wait_idle()
    status = await env.status()
    assert status == ST_REPAIR_DONE | ST_RRF_READY, "STATUS %#x after power-on" % status
    assert load <= LOAD_BUDGET, "load took %d cycles, budget %d" % (load, LOAD_BUDGET)
    await hmb_env.check_images(env, empty_file(env.descs), "power-on: ")

    # a full image through LOAD, checked at the SRAM ports
    rng = random.Random(3)
    image = {}
    words = {}
    for cid in range(env.nc):
        rows = env.descs[cid].rows
        spare = rng.randrange(4)
        row = rng.randrange(rows)
        fields = [0] * 8
        fields[spare] = 0x8000 | row
        fields[4 + rng.randrange(4)] = 0x8000 | rng.randrange(env.descs[cid].width)
        image[cid] = (row, spare)
        words[cid] = RepairWord.from_registers(fields)
        await env.rrf_write(cid, fields)
    await env.enable([])
    t0 = await env.command("LOAD")
    await env.wait_idle(limit=20000, poll=4)
    status = await env.status()
    print("LOAD_COMMAND cycles=%d" % (env.cycle - t0))
    assert status & ST_REPAIR_DONE and not status & ST_LOAD_ERROR, "STATUS %#x after LOAD" % status
    assert not status & ST_BUSY
    await hmb_env.check_images(env, words, "LOAD: ")
    for cid in (0, 1, 2, 3, 100, 254, 255):
        row, spare = image[cid]
        await row_remap_seen(env, cid, row, spare)
    hmb_env.export_coverage("power_on_load_time")


# HMB_SVA=0 leaves the assertion checkers out, for diagnosis only
SVA = os.environ.get("HMB_SVA", "1") != "0"


def test_power_on_load():
    hmb_env.simulate(
        "top_load" if SVA else "top_load_nosva", "hmb_tb_top", "test_power_on",
        ["dv/tb/hmb_tb_pkg.sv", "dv/tb/hmb_sram_model.sv", "dv/tb/hmb_efuse_model.sv",
         "dv/tb/hmb_tb_top.sv"],
        file_lists=["rtl/hmb_load.f"] + (["rtl/hmb_sva.f"] if SVA else []),
        parameters={"WITH_SRAM": 0}, testcase="power_on_load_time")
