# =============================================================================
# test_pairs.py : distance and read latency pairs on the sweep build
# =============================================================================

import cocotb
import pytest

import fuse_env
import hmb_env
from hmb_env import (PASS, REG, REPAIRED, STATUS_NAME, FaultyMemory, check_cover,
                     compare_ops, expand, expected_result, fault, final_checks,
                     powered, program_of)

WATCHDOG_US = 8000
POWER_ON_LIMIT = 60000
OVERHEAD_LIMIT = 16
MARCH_C_OPS = 11

# collars 0 to 20 hold one (distance, read latency) pair each
PAIR_COLLARS = list(range(21))
DISTANCES = range(7)
READ_LATENCIES = range(1, 4)


# =============================================================================
# Shared steps
# =============================================================================
async def load_powered(dut):
    env = await powered(dut, build="sweep", limit=POWER_ON_LIMIT)
    pairs = sorted((env.descs[cid].distance, env.descs[cid].read_lat) for cid in PAIR_COLLARS)
    assert pairs == [(d, lat) for d in DISTANCES for lat in READ_LATENCIES], \
        "collars 0 to 20 do not hold every pair: %r" % pairs
    return env


def pair_text(desc):
    return "distance %d read latency %d" % (desc.distance, desc.read_lat)


# =============================================================================
# March C overhead per pair
# =============================================================================
# each order puts a different register write right before CMD
SETUP_ORDERS = [("microcode", "enable", "budget"),
                ("microcode", "budget", "enable"),
                ("enable", "budget", "microcode")]


async def write_setup(env, program, cid, order, budget):
    """Microcode, ENABLE with the collar's word last, and BUDGET, back to
    back in the given order."""
    words = [0] * 8
    words[cid // 32] = 1 << (cid % 32)
    for item in order:
        if item == "microcode":
            await env.load_program(program)
        elif item == "enable":
            for i in sorted(range(8), key=lambda i: i == cid // 32):
                await env.write(REG["ENABLE"] + 4 * i, words[i])
        else:
            await env.write(REG["BUDGET"], budget)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def march_c_pairs(dut):
    """March C on each pair alone: OP sequence and cycles against the model,
    and the overhead from the CMD write to the last OP at the SRAM port."""
    env = await load_powered(dut)
    program = program_of("march_c")
    failures = []
    figures = {}
    for index, cid in enumerate(PAIR_COLLARS):
        desc = env.descs[cid]
        env.clear_ops()
        env.monitor_on = True
        # two budgets above every weight, so that each BUDGET write is a change
        order = SETUP_ORDERS[index % len(SETUP_ORDERS)]
        await write_setup(env, program, cid, order, 0xFFE - index % 2)
        t0 = await env.command("TEST")
        await env.wait_idle(limit=400000, poll=64)
        env.monitor_on = False
        plan = expand(program, desc)
        assert len(plan) == MARCH_C_OPS * desc.words
        seen = env.ops[cid]
        failures += compare_ops(cid, desc, plan, seen, env.dw)
        others = [c for c in range(env.nc) if c != cid and env.ops[c]]
        if others:
            failures.append("collar %d: OPs also at collars %r" % (cid, others[:4]))
        t1 = seen[-1].cycle if seen else t0
        overhead = t1 - t0 + 1 - MARCH_C_OPS * desc.words
        figures[(desc.distance, desc.read_lat)] = (overhead, cid)
        print("MARCH_C_PAIR collar=%d distance=%d read_lat=%d words=%d last=%s overhead=%d" % (
            cid, desc.distance, desc.read_lat, desc.words, order[-1], overhead))
        if overhead > OVERHEAD_LIMIT:
            failures.append("collar %d (%s): overhead %d > %d" % (
                cid, pair_text(desc), overhead, OVERHEAD_LIMIT))
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "TEST")
        if status != PASS:
            failures.append("collar %d status %s" % (cid, STATUS_NAME[status]))
    worst = max(figures, key=lambda pair: figures[pair][0])
    print("MARCH_C_PAIR worst distance=%d read_lat=%d collar=%d overhead=%d limit=%d" % (
        worst[0], worst[1], figures[worst][1], figures[worst][0], OVERHEAD_LIMIT))
    assert len(figures) == len(PAIR_COLLARS)
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("march_c_pairs")


# =============================================================================
# Fail attribution per pair
# =============================================================================
def reversal_reads(program, plan):
    """Last read OP of every element followed by one of the other direction."""
    elements = [e for e, element in enumerate(program) if not element.pause]
    reads = []
    for here, after in zip(elements, elements[1:]):
        if program[here].down != program[after].down:
            mine = [op for op in plan if op.elem == here and not op.write]
            if mine:
                reads.append(mine[-1])
    return reads


def last_read_faults(desc, program, cid):
    """A stuck cell that fails the last read before a direction reversal,
    with the reversal and the bit chosen by the collar."""
    plan = expand(program, desc)
    reads = reversal_reads(program, plan)
    assert reads, "the program has no direction reversal"
    target = reads[cid % len(reads)]
    bit = (5 * cid + 3) % desc.width
    value = (target.expected >> bit) & 1
    faults = [fault("SA1" if value == 0 else "SA0", target.addr, bit)]
    fails = FaultyMemory(desc, faults).run(program, None, ops=plan)
    hits = [f for f in fails if (f.elem, f.op, f.addr) == (target.elem, target.op, target.addr)]
    assert hits and hits[0].bits >> bit & 1, \
        "collar %d: the fault does not fail the read before the reversal" % cid
    return faults


def word_faults(desc, cid, avoid):
    """As many stuck bits in one word as the memory has spare columns, off
    the row and IO of the fault avoid."""
    addr = (97 * cid + 41) % desc.words
    if addr == avoid.index:
        addr = (addr + 1) % desc.words
    kind = "SA0" if cid % 2 else "SA1"
    bits = []
    for step in range(desc.width):
        bit = (cid + 7 * step) % desc.width
        if bit != avoid.bit and bit not in bits:
            bits.append(bit)
    assert len(bits) >= desc.spare_cols
    return [fault(kind, addr, bit) for bit in bits[:desc.spare_cols]]


def word_errors(desc, cid, fields, flags, cells, solution):
    """Valid spares cover the cells with the model's minimum, at the lowest
    indexes of each kind, neither fused nor fresh after a passing retest."""
    errors = []
    rows = [slot for slot in range(4) if fields[slot] >> 15 & 1]
    cols = [slot for slot in range(4) if fields[4 + slot] >> 15 & 1]
    repair = hmb_env.Repair(rows={slot: fields[slot] & 0x3FFF for slot in rows},
                            cols={slot: fields[4 + slot] & 0x3FFF for slot in cols})
    if not check_cover(cells, repair.rows.values(), repair.cols.values()):
        errors.append("collar %d: RRF %r leaves a cell of %r uncovered" % (
            cid, repair, sorted(cells)))
    if len(rows) + len(cols) != solution.spares:
        errors.append("collar %d: %d spares, model minimum %d" % (
            cid, len(rows) + len(cols), solution.spares))
    if rows != list(range(len(rows))) or cols != list(range(len(cols))):
        errors.append("collar %d: spares rows %r columns %r, not the lowest indexes" % (
            cid, rows, cols))
    if any(field >> 14 & 1 for field in fields) or flags:
        errors.append("collar %d: fused or fresh spares, fields %r flags %#x" % (
            cid, ["%04x" % f for f in fields], flags))
    return repair, errors


async def repair_pairs(env, program, scenario, faults_of):
    """One REPAIR command over every pair, which the scheduler spreads over
    all slots, with one fault map each; returns errors."""
    failures = []
    await env.clear_faults()
    expected = {}
    for cid in PAIR_COLLARS:
        desc = env.descs[cid]
        faults = faults_of(desc, cid)
        fails, cells, solution = expected_result(desc, program, faults)
        assert fails and solution.repairable, "%s collar %d: model %r" % (scenario, cid, solution)
        expected[cid] = (faults, cells, solution)
        await env.load_faults(cid, faults)
    await env.write(REG["ERROR"], 0x1F)
    env.clear_ops()
    env.monitor_on = True
    await env.run("REPAIR", PAIR_COLLARS, program, limit=2000000)
    env.monitor_on = False
    count = await env.read(REG["CNT_REPAIR"])
    if count != len(PAIR_COLLARS):
        failures.append("%s: CNT_REPAIR %d, expected %d" % (scenario, count, len(PAIR_COLLARS)))
    repairs = {}
    for cid in PAIR_COLLARS:
        desc = env.descs[cid]
        faults, cells, solution = expected[cid]
        label = "%s collar %d (%s)" % (scenario, cid, pair_text(desc))
        status = await env.mem_status(cid)
        hmb_env.cover_status(status, "REPAIR")
        if status != REPAIRED:
            failures.append("%s: status %s, model REPAIRED with %d spares for %r" % (
                label, STATUS_NAME[status] if status < 7 else status, solution.spares,
                sorted(cells)))
            continue
        _, fields, flags = await env.rrf_read(cid)
        repair, errors = word_errors(desc, cid, fields, flags, cells, solution)
        failures += ["%s: %s" % (label, e) for e in errors]
        if FaultyMemory(desc, faults).run(program, repair):
            failures.append("%s: the model still fails with RRF %r" % (label, repair))
        plan = expand(program, desc)
        seen = env.ops[cid]
        if len(seen) != 2 * len(plan):
            failures.append("%s: %d OPs, expected a march and a retest of %d" % (
                label, len(seen), len(plan)))
        errors = compare_ops(cid, desc, plan, seen[:len(plan)], env.dw)
        errors += compare_ops(cid, desc, plan, seen[len(plan):], env.dw, repair)
        failures += ["%s: %s" % (label, e) for e in errors[:3]]
        repairs[cid] = repair
        hmb_env.cover_repair(len(repair.rows), len(repair.cols))

    # functional accesses clear the OP lists, so they come after every comparison
    for cid, repair in repairs.items():
        label = "%s collar %d" % (scenario, cid)
        failures += ["%s: %s" % (label, e)
                     for e in await fuse_env.check_port_remap(env, cid, repair, writes=2)]
    return failures


def corner_faults(desc, program, cid):
    """Both corner cases in one memory: the stuck cell under the last read
    before a reversal, and a word with a stuck bit per spare column."""
    reversal = last_read_faults(desc, program, cid)
    return reversal + word_faults(desc, cid, reversal[0])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def attribution_pairs(dut):
    """REPAIR of every pair in one command, each memory with a fail on the
    last read before a direction reversal and a word failing on as many bits
    as there are spare columns; status, repair register file and SRAM port
    against the model."""
    env = await load_powered(dut)
    program = program_of("march_c")
    failures = await repair_pairs(env, program, "corner cases",
                                  lambda desc, cid: corner_faults(desc, program, cid))
    hmb_env.cover_event("fail_last_read_before_reversal")
    hmb_env.cover_event("word_fails_equal_spares")
    assert not failures, "\n".join(failures[:30])
    await final_checks(env)
    hmb_env.export_coverage("attribution_pairs")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "march_c_pairs",
    "attribution_pairs",
]

@pytest.fixture(scope="module")
def results(request):
    return hmb_env.sweep_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_pairs(results, testcase):
    hmb_env.check_sweep_case(results, testcase)
