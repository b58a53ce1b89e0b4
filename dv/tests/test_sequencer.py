# =============================================================================
# test_sequencer.py : microcode fields, address orders and back-to-back commands
# =============================================================================

import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import hmb_env
import known_issues
from hmb_env import (ERR_CMD, FAIL, NOT_TESTED, PASS, REG, STATUS_NAME, compare_ops,
                     expand, final_checks, parse, powered)
from hmb_model.memory import FaultyMemory
from hmb_model.microcode import NUM_ELEMS, Element, encode_program

WATCHDOG_US = 2000
FULL_DEPTH = 7

# March C overhead limit of the first batch, interface 6.5
FIRST_BATCH_OVERHEAD = 16

# one collar of each column-mux factor up to 8, twisted rows, all latencies
GEOMETRY = [0, 1, 5, 8, 9, 12, 13, 14]

UC_CTRL_FIELDS = 0x00FF07FF


# =============================================================================
# Programs
# =============================================================================
def element_ops(rng, count, opens, value):
    """Operations of one element that a fault-free memory passes; returns
    (ops, value after the element)."""
    ops = []
    for number in range(count):
        if (number == 0 and opens) or rng.random() < 0.5:
            value = rng.randrange(2)
            ops.append("w%d" % value)
        else:
            ops.append("r%d" % value)
    return ops, value


def op_fields(program):
    """(operation index, write, data) triples that the program's elements hold."""
    seen = set()
    for element in program:
        for number, name in enumerate(element.ops):
            seen.add((number, name[0] == "w", int(name[1])))
    return seen


def largest_program():
    """Sixteen eight-operation elements, one per order and background, with
    every write and data bit at every operation index both ways, and a loop
    back from element 15."""
    loop_to, loop_count = 13, 2
    for attempt in range(200):
        rng = random.Random("largest-%d" % attempt)
        program, value, bg_written = [], 0, None
        for index in range(NUM_ELEMS):
            bg = index >> 2
            opens = index == 0 or bg != bg_written or index == loop_to
            ops, value = element_ops(rng, 8, opens, value)
            if any(name[0] == "w" for name in ops):
                bg_written = bg
            program.append(Element(ops=tuple(ops), down=bool(index & 1),
                                   col_fast=bool(index & 2), bg=bg))
        # the loop body must meet the value it left behind
        program[-1].loop_en, program[-1].loop_to = True, loop_to
        program[-1].loop_count = loop_count
        if len(op_fields(program)) == 32:
            return program
    raise AssertionError("no largest program covers every operation field")


def last_op_program():
    """One element of each length 1 to 8, in random order and fields."""
    rng = random.Random("last-op")
    lengths = list(range(1, 9))
    rng.shuffle(lengths)
    program, value = [], 0
    for index, count in enumerate(lengths):
        ops, value = element_ops(rng, count, index in (0, 5), value)
        program.append(Element(ops=tuple(ops), down=bool(rng.randrange(2)),
                               col_fast=bool(rng.randrange(2)), bg=0))
    # loop_to above its element is taken as the element itself
    program[5].loop_en, program[5].loop_to, program[5].loop_count = True, 14, 3
    program[-1].last = True
    return program


def orders_program():
    """Every order and background once, as single-operation elements that
    write a value and read it back in another order."""
    program = []
    pairs = [((0, 0), (1, 1)), ((1, 0), (0, 1))]
    for bg in range(4):
        for number, (write_order, read_order) in enumerate(pairs):
            if bg & 1:
                write_order, read_order = read_order, write_order
            value = (bg + number) & 1
            for (down, col_fast), name in ((write_order, "w"), (read_order, "r")):
                program.append(Element(ops=("%s%d" % (name, value),), down=bool(down),
                                       col_fast=bool(col_fast), bg=bg))
    program[-1].last = True
    return program


def loop_count_program():
    """An element looping on itself 255 extra times."""
    program = parse("{up(w1); down(r1); col up(r1,w0)}")
    program[1].loop_en, program[1].loop_to, program[1].loop_count = True, 1, 255
    return program


def loops_and_long_pauses():
    """Two loops one after the other, a looping pause of nonzero length and
    pauses of 255, 256 and 4099 cycles."""
    program = parse("{up(w1); down(r1); pause(256); col up(r1,w0); pause(7); "
                    "col down(r0); pause(255); up(r0,w1); pause(4099); down(r1)}")
    program[1].loop_en, program[1].loop_to, program[1].loop_count = True, 0, 2
    program[4].loop_en, program[4].loop_to, program[4].loop_count = True, 4, 3
    program[5].loop_en, program[5].loop_to, program[5].loop_count = True, 5, 4
    return program


def back_to_back_program():
    return parse("{col bg=checker down(w1); bg=checker up(r1,w0,r0); bg=row down(w1,r1); "
                 "col bg=col up(w0); bg=col down(r0)}")


# =============================================================================
# Shared steps
# =============================================================================
def first_batch(env, collars, budget=0xFFF):
    """Memories that start while every slot is free, interface 5.2."""
    batch, weight = [], 0
    for cid in sorted(collars):
        desc = env.descs[cid]
        if desc.weight > budget:
            continue
        if len(batch) == env.build["slots"] or weight + desc.weight > budget:
            break
        batch.append(cid)
        weight += desc.weight
    return batch


def model_status(desc, program):
    return FAIL if FaultyMemory(desc).run(program) else PASS


async def march_errors(env, label, program, collars, t0, states=True):
    """Port OPs, status and first-batch start of every memory of a TEST or a
    REPAIR without fails. Statuses are read only when states is set."""
    errors = []
    states = await env.all_status() if states else None
    batch = first_batch(env, collars) if not program[0].pause else []
    for cid in range(env.nc):
        desc = env.descs[cid]
        seen = env.ops[cid]
        if cid not in collars:
            if seen or (states and states[cid] != NOT_TESTED):
                errors.append("%s: collar %d not enabled, %d OPs, status %s" % (
                    label, cid, len(seen), STATUS_NAME[states[cid]] if states else "-"))
            continue
        errors += ["%s: %s" % (label, line) for line in
                   compare_ops(cid, desc, expand(program, desc), seen, env.dw)[:3]]
        want = model_status(desc, program)
        if states:
            hmb_env.cover_status(states[cid], "TEST")
        if states and states[cid] != want:
            errors.append("%s: collar %d status %s, model %s" % (
                label, cid, STATUS_NAME[states[cid]] if states[cid] < 7 else states[cid],
                STATUS_NAME[want]))
        if cid in batch and seen and seen[0].cycle - t0 > FIRST_BATCH_OVERHEAD:
            errors.append("%s: collar %d of the first batch starts %d cycles after "
                          "the CMD write" % (label, cid, seen[0].cycle - t0))
    return errors


async def run_test(env, label, program, collars):
    env.clear_ops()
    env.monitor_on = True
    t0 = await env.run("TEST", collars, program)
    env.monitor_on = False
    return await march_errors(env, label, program, collars, t0)


async def busy_falls(env):
    """Wait for the end of the command just written. BUSY can rise up to four
    cycles after the CMD write when the command is held for a microcode write."""
    for _ in range(8):
        if int(env.dut.busy.value):
            break
        await FallingEdge(env.dut.clk)
    else:
        raise AssertionError("busy not raised by the command")
    while int(env.dut.busy.value):
        await FallingEdge(env.dut.clk)


# =============================================================================
# 1 Store read-back
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def uc_store_readback(dut):
    """Every UC_OPS and UC_CTRL bit of all 16 elements holds both values."""
    env = await powered(dut)
    rng = random.Random("readback")
    patterns = [0xFFFFFFFF, 0xAAAAAAAA, 0x55555555]
    patterns += [rng.getrandbits(32) for _ in range(2)]
    failures = []
    for pattern in patterns:
        words = [(pattern ^ (e * 0x11111111), ~pattern ^ (e << 7)) for e in range(NUM_ELEMS)]
        words = [(ops & 0xFFFFFFFF, ctrl & 0xFFFFFFFF) for ops, ctrl in words]
        for e, (ops, ctrl) in enumerate(words):
            await env.write(REG["UC_OPS"] + 8 * e, ops)
            await env.write(REG["UC_CTRL"] + 8 * e, ctrl)
        for e, (ops, ctrl) in enumerate(words):
            got_ops = await env.read(REG["UC_OPS"] + 8 * e)
            got_ctrl = await env.read(REG["UC_CTRL"] + 8 * e)
            if got_ops != ops or got_ctrl != ctrl & UC_CTRL_FIELDS:
                failures.append("pattern %#010x element %d: UC_OPS %#010x UC_CTRL %#010x, "
                                "wrote %#010x %#010x" % (pattern, e, got_ops, got_ctrl,
                                                         ops, ctrl & UC_CTRL_FIELDS))

    # a program written over the patterns runs as written
    program = parse("{up(w0); down(r0,w1); up(r1)}")
    for e, (ops, ctrl) in enumerate(encode_program(program)):
        await env.write(REG["UC_OPS"] + 8 * e, ops)
        await env.write(REG["UC_CTRL"] + 8 * e, ctrl)
        if (await env.read(REG["UC_OPS"] + 8 * e), await env.read(REG["UC_CTRL"] + 8 * e)) \
                != (ops, ctrl):
            failures.append("element %d reads back other words after the program" % e)
    failures += await run_test(env, "after read-back", program, [0, 1])
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("uc_store_readback")



@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def uc_store_strobes(dut):
    """UC_OPS and UC_CTRL writes with byte strobes low keep the other bytes of
    the stored word, and a microcode read is answered two cycles later than a
    read of another register (interface 4.1)."""
    env = await powered(dut)
    rng = random.Random("strobes")
    stored = {}
    for e in range(NUM_ELEMS):
        for base, fields in ((REG["UC_OPS"], 0xFFFFFFFF), (REG["UC_CTRL"], UC_CTRL_FIELDS)):
            value = rng.getrandbits(32)
            await env.write(base + 8 * e, value)
            stored[base + 8 * e] = (value & fields, fields)
    failures = []
    for _ in range(64):
        addr = rng.choice(sorted(stored))
        value = rng.getrandbits(32)
        strb = rng.randrange(16)
        mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
        old, fields = stored[addr]
        want = ((old & ~mask) | (value & mask)) & fields
        stored[addr] = (want, fields)
        await env.write(addr, value, strb=strb)
        got = await env.read(addr)
        if got != want:
            failures.append("%#05x after %#010x with pstrb %#x reads %#010x, expected %#010x"
                            % (addr, value, strb, got, want))
    for addr, (want, _) in sorted(stored.items()):
        got = await env.read(addr)
        if got != want:
            failures.append("%#05x reads %#010x at the end, expected %#010x" % (addr, got, want))

    start = env.cycle
    await env.read(REG["ID"])
    plain = env.cycle - start
    start = env.cycle
    await env.read(REG["UC_OPS"] + 8 * 5)
    microcode = env.cycle - start
    if microcode - plain != 2:
        failures.append("a UC_OPS read took %d cycles, an ID read %d" % (microcode, plain))
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("uc_store_strobes")

# =============================================================================
# 2 Operation fields
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def largest_program_slots(dut):
    """The largest program the store holds, then one element of every length,
    on eight memories of different geometry in all eight slots."""
    env = await powered(dut)
    failures = []
    failures += await run_test(env, "largest program", largest_program(), GEOMETRY)
    for cid in GEOMETRY:
        hmb_env.cover_march(cid, "march_c", "loop_pause")
    failures += await run_test(env, "every length", last_op_program(), GEOMETRY)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("largest_program_slots")


# =============================================================================
# 3 Orders and backgrounds on every collar
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def orders_every_collar(dut):
    """Every order and background on the 15 collars below full depth, so that
    slots take a second memory of another geometry."""
    env = await powered(dut)
    collars = [cid for cid in range(env.nc) if cid != FULL_DEPTH]
    failures = await run_test(env, "orders", orders_program(), collars)
    for cid in collars:
        hmb_env.cover_march(cid, "march_c", "col_checker")
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("orders_every_collar")


# =============================================================================
# 4 Loop counts and long pauses
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def loop_count_and_pauses(dut):
    """A loop count of 255, two loops in one program, a looping pause and
    pauses longer than eight and twelve bits."""
    env = await powered(dut)
    failures = []
    failures += await run_test(env, "loop count 255", loop_count_program(), [0, 12])
    failures += await run_test(env, "loops and pauses", loops_and_long_pauses(),
                               [0, 1, 8, 14])
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("loop_count_and_pauses")


# =============================================================================
# 5 Back-to-back commands
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def back_to_back(dut):
    """Commands written as soon as the previous one ends: the same TEST again,
    a new program written right before CMD, another ENABLE, then REPAIR."""
    env = await powered(dut)
    first = [0, 1, 5, 12]
    second = [2, 8, 9, 14]
    program_a = hmb_env.program_of("march_c")
    program_b = back_to_back_program()
    failures = []

    await env.load_program(program_a)
    await env.enable(first)
    env.clear_ops()
    env.monitor_on = True
    t0 = await env.command("TEST")
    await busy_falls(env)
    ops_first = env.ops
    env.clear_ops()
    t1 = await env.command("TEST")
    await busy_falls(env)
    ops_again = env.ops
    env.clear_ops()

    # new program, CMD right after its last word
    await env.load_program(program_b)
    t2 = await env.command("TEST")
    await busy_falls(env)
    ops_program = env.ops
    env.clear_ops()

    # another collar set, CMD right after ENABLE
    await env.enable(second)
    t3 = await env.command("TEST")
    await busy_falls(env)
    ops_enable = env.ops
    env.clear_ops()
    t4 = await env.command("REPAIR")
    await busy_falls(env)
    env.monitor_on = False
    ops_repair = env.ops

    for label, ops, program, collars, t_cmd in (
            ("first TEST", ops_first, program_a, first, t0),
            ("same TEST again", ops_again, program_a, first, t1),
            ("new program", ops_program, program_b, first, t2),
            ("new ENABLE", ops_enable, program_b, second, t3),
            ("REPAIR", ops_repair, program_b, second, t4)):
        env.ops = ops
        failures += await march_errors(env, label, program, collars, t_cmd,
                                       states=label == "REPAIR")
    error = await env.read(REG["ERROR"])
    if error & ERR_CMD:
        failures.append("ERROR.CMD %#x: a back-to-back command was refused" % error)
    for cid in second:
        _, fields, _ = await env.rrf_read(cid)
        if any(fields):
            failures.append("collar %d file word %s after a REPAIR without fails" % (
                cid, ["%04x" % f for f in fields]))
    env.clear_ops()
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("back_to_back")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "uc_store_readback",
    "uc_store_strobes",
    "largest_program_slots",
    "orders_every_collar",
    "loop_count_and_pauses",
    "back_to_back",
]


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_sequencer(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_sequencer_programs():
    """The programs hold what the cases rely on: a fault-free memory passes
    each, the largest fills the store with eight operations per element and
    every field value, and the collar sets fit the run time."""
    descs = hmb_env.build_descriptors("test")
    largest = largest_program()
    assert len(largest) == NUM_ELEMS and all(len(e.ops) == 8 for e in largest)
    assert len(op_fields(largest)) == 32
    assert {(e.down, e.col_fast, e.bg) for e in largest} == \
        {(d, c, b) for d in (False, True) for c in (False, True) for b in range(4)}
    assert {(e.down, e.col_fast, e.bg) for e in orders_program()} == \
        {(d, c, b) for d in (False, True) for c in (False, True) for b in range(4)}
    assert sorted(len(e.ops) for e in last_op_program()) == list(range(1, 9))
    assert len({(descs[c].mux_log2, descs[c].read_lat) for c in GEOMETRY}) >= 6
    for program, collars in ((largest, GEOMETRY), (last_op_program(), GEOMETRY),
                             (orders_program(), range(16)), (loop_count_program(), [0, 12]),
                             (loops_and_long_pauses(), [0, 1, 8, 14]),
                             (back_to_back_program(), [0, 1, 2, 5, 8, 9, 12, 14])):
        for cid in collars:
            if cid == FULL_DEPTH:
                continue
            assert model_status(descs[cid], program) == PASS, (cid, program)
            assert len(expand(program, descs[cid])) <= 16 * 1024 + 1, cid
