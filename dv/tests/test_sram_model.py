# =============================================================================
# test_sram_model.py : SRAM model against the Python faulty memory
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import hmb_env
from hmb_env import Fault, FaultyMemory, fault_entry
from hmb_model import Descriptor

# =============================================================================
# Geometry under test
# =============================================================================
PARAMS = dict(ROWS=10, MUX_LOG2=2, WIDTH=12, READ_LAT=2, SPARE_ROWS=2,
              SPARE_COLS=3, PORT_AW=6, PORT_DW=16)
DESC = Descriptor(rows=10, mux_log2=2, width=12, read_lat=2, spare_rows=2,
                  spare_cols=3)
CELL_W = 12 + 3

FAULTS = [
    Fault(kind="SA0", index=3, bit=2),
    Fault(kind="SA1", index=7, bit=11),
    Fault(kind="TF_UP", index=12, bit=0),
    Fault(kind="TF_DOWN", index=12, bit=5),
    Fault(kind="CF_INV", index=20, bit=4, aggressor_index=21, aggressor_bit=4,
          trigger="up"),
    Fault(kind="CF_ID", index=22, bit=9, aggressor_index=5, aggressor_bit=1,
          trigger="down", value=1),
    Fault(kind="AF_MAP", index=30, target=31),
    Fault(kind="SA1", space="SPARE_IO", index=9, bit=1),
    Fault(kind="SA0", space="SPARE_ROW", index=5, bit=3),
]


def to_port(value):
    main = value & 0xFFF
    spare = value >> 12
    return main | (spare << 16)


def from_port(value):
    return (value & 0xFFF) | (((value >> 16) & 7) << 12)


def force_stuck(model):
    """Apply the model's stuck-at cells to content copied into it."""
    for (space, index), mask in model.stuck_mask.items():
        words = model.array[space]
        if index < len(words):
            words[index] = (words[index] & ~mask) | model.stuck_value[space, index]


async def drive(dut, steps, model, words):
    """Apply port steps; compare each read with the model after the latency."""
    pending = []
    checked = 0
    for step in list(steps) + [None] * 4:
        await FallingEdge(dut.clk)
        if pending and pending[0][0] == 0:
            _, want = pending.pop(0)
            got = from_port(int(dut.rdata.value))
            assert got == want, "read data %x, model %x" % (got, want)
            checked += 1
        pending = [(left - 1, want) for left, want in pending]
        if step is None:
            dut.req.value = 0
            continue
        write, spare, addr, row, value, mask = step
        dut.req.value = 1
        dut.we.value = write
        dut.addr.value = addr
        dut.spare_row_en.value = int(spare)
        dut.spare_row.value = row
        dut.wdata.value = to_port(value & mask)
        dut.wmask.value = to_port(mask)
        if spare:
            space, index = "SPARE_ROW", row * DESC.mux + (addr & (DESC.mux - 1))
        else:
            space, index = "MAIN", model.decoder.get(addr, addr)
        assert index < words[space]
        if write:
            model._write_word(space, index, value & mask, mask)
        else:
            pending.append((PARAMS["READ_LAT"] - 1, model.array[space][index]))
    return checked


@cocotb.test(timeout_time=200, timeout_unit="us")
async def sram_model_random(dut):
    """Random port traffic with faults against FaultyMemory."""
    rng = random.Random(5)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("req", "we", "addr", "spare_row_en", "spare_row", "wdata",
                 "wmask", "fault_we", "fault_index", "fault_data"):
        getattr(dut, name).value = 0
    dut.fault_clear.value = 1
    await RisingEdge(dut.clk)
    dut.fault_clear.value = 0
    words = {"MAIN": DESC.words, "SPARE_ROW": DESC.spare_rows * DESC.mux}

    # known content first, without faults
    clean = FaultyMemory(DESC, [])
    full = (1 << CELL_W) - 1
    init = [(1, False, a, 0, rng.getrandbits(CELL_W), full) for a in range(DESC.words)]
    init += [(1, True, a, s, rng.getrandbits(CELL_W), full)
             for s in range(DESC.spare_rows) for a in range(DESC.mux)]
    await drive(dut, init, clean, words)

    await RisingEdge(dut.clk)
    for index, item in enumerate(FAULTS):
        dut.fault_we.value = 1
        dut.fault_index.value = index
        dut.fault_data.value = fault_entry(DESC, item)
        await RisingEdge(dut.clk)
    dut.fault_we.value = 0
    model = FaultyMemory(DESC, FAULTS)
    model.array = {space: list(values) for space, values in clean.array.items()}
    force_stuck(model)

    steps = []
    for _ in range(3000):
        spare = rng.random() < 0.2
        row = rng.randrange(DESC.spare_rows) if spare else 0
        addr = rng.randrange(DESC.words)
        write = rng.random() < 0.5
        mask = full if rng.random() < 0.5 else rng.getrandbits(CELL_W)
        steps.append((int(write), spare, addr, row, rng.getrandbits(CELL_W), mask))
    checked = await drive(dut, steps, model, words)
    assert checked > 1000, "too few reads checked"
    assert int(dut.error_count.value) == 0, "model flagged a port error"


def test_sram_model():
    hmb_env.simulate(
        "sram_model", "hmb_sram_model", "test_sram_model",
        ["dv/tb/hmb_tb_pkg.sv", "dv/tb/hmb_sram_model.sv"],
        parameters=PARAMS)
