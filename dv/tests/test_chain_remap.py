# =============================================================================
# test_chain_remap.py : chain loads, collar remap and functional blocking
# =============================================================================

import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import hmb_env
import known_issues
from fuse_env import check_port_remap, expected_repair
from hmb_env import (ERR_LOAD, FAIL, PASS, REG, ST_BUSY, ST_LOAD_ERROR,
                     ST_REPAIR_DONE, STATUS_NAME, compare_ops, expand, fault,
                     final_checks, powered, program_of)
from hmb_model.fuse import RepairWord, Spare, chain_image, rrf_write_refused
from hmb_model.memory import FaultyMemory

WATCHDOG_US = 2000
FULL_DEPTH = 7
BIG = 6
IRQ_DONE = 1
MAX_LOADS = 16
ADDR_ONES = 0x3FFF


# =============================================================================
# Shared steps
# =============================================================================
def limit_of(desc, slot):
    return desc.rows if slot < 4 else desc.width


async def write_file(env, words):
    for cid, word in sorted(words.items()):
        await env.rrf_write(cid, word.fields, word.flags)


async def load_errors(env, words, label):
    """LOAD of every chain: one fall and rise of repair_done, the images at
    the rise and after the command equal to the model, no chain check error
    and IRQ.DONE. Returns error lines."""
    errors = []
    want = [chain_image(desc, words[cid]) for cid, desc in enumerate(env.descs)]
    mark = len(env.loads)
    await env.command("LOAD")
    await env.wait_idle(poll=8)
    loads = env.loads_since(mark)
    if len(loads) != 1:
        errors.append("%s: repair_done rose %d times in one LOAD" % (label, len(loads)))
    for name, images in [("at the rise", loads[0] if loads else None),
                         ("after the command", env.collar_images())]:
        if images is None:
            continue
        for cid, (held, image) in enumerate(zip(images, want)):
            if held != image:
                errors.append("%s: collar %d holds %s %s, model %s" % (
                    label, cid, hmb_env.image_text(env.descs[cid], held), name,
                    hmb_env.image_text(env.descs[cid], image)))
    status = await env.status()
    error = await env.read(REG["ERROR"])
    if status & (ST_BUSY | ST_LOAD_ERROR) or not status & ST_REPAIR_DONE or error & ERR_LOAD:
        errors.append("%s: STATUS %#x ERROR %#x after LOAD" % (label, status, error))
    if not int(env.dut.repair_done.value):
        errors.append("%s: repair_done low after LOAD" % label)
    if not (await env.read(REG["IRQ"])) & IRQ_DONE:
        errors.append("%s: IRQ.DONE not set by LOAD" % label)
    await env.write(REG["IRQ"], IRQ_DONE)
    return errors


async def watch_blocking(env, violations):
    """func_busy of every collar is high in every cycle with repair_done low."""
    dut = env.dut
    every = (1 << env.nc) - 1
    while True:
        await FallingEdge(dut.clk)
        if int(dut.rst_n.value) and not int(dut.repair_done.value) and \
                int(dut.func_busy.value) != every:
            violations.append("cycle %d: func_busy %#x with repair_done low" % (
                env.cycle, int(dut.func_busy.value)))


# =============================================================================
# Chain words
# =============================================================================
def every_spare_last(desc):
    """Every field valid at the last row or IO of the memory."""
    return RepairWord([Spare(valid=True, addr=limit_of(desc, slot) - 1)
                       for slot in range(8)])


def every_address_bit():
    """Every field not valid, with every address bit set, fused and fresh."""
    return RepairWord([Spare(valid=False, fused=True, fresh=True, addr=ADDR_ONES)
                       for _ in range(8)])


def alternate_word(desc, parity):
    """Fields of one parity valid at the last line of the memory shifted right
    by the spare index, the others not valid at the complement of that line.
    The complement can lie beyond the memory, so it is only ever loaded into
    a field that is not valid."""
    spares = []
    for slot in range(8):
        line = (limit_of(desc, slot) - 1) >> (slot % 4)
        if slot % 2 == parity:
            spares.append(Spare(valid=True, addr=line))
        else:
            spares.append(Spare(valid=False, addr=~line & ADDR_ONES))
    return RepairWord(spares)


def alternate_loads(descs):
    """Two loads that swap the valid fields and complement every address, so
    together they set every image bit of every collar once as 1 and once as 0."""
    return [{cid: alternate_word(desc, parity) for cid, desc in enumerate(descs)}
            for parity in (0, 1)]


def random_word(rng, desc):
    spares = []
    for slot in range(8):
        if rng.random() < 0.6:
            addr = rng.randrange(limit_of(desc, slot))
            spares.append(Spare(valid=True, fused=rng.random() < 0.3,
                                fresh=rng.random() < 0.3, addr=addr))
        else:
            spares.append(Spare(fused=rng.random() < 0.3, addr=rng.getrandbits(14)))
    return RepairWord(spares)


def chain_loads(descs):
    """File contents of the LOADs as (uniform, mixed). The mixed loads are the
    two alternating ones, then random ones up to MAX_LOADS in all."""
    rng = random.Random("chain-loads")
    uniform = [{cid: every_spare_last(desc) for cid, desc in enumerate(descs)},
               {cid: every_address_bit() for cid in range(len(descs))},
               {cid: RepairWord() for cid in range(len(descs))}]
    mixed = alternate_loads(descs)
    while len(uniform) + len(mixed) < MAX_LOADS:
        mixed.append({cid: random_word(rng, desc) for cid, desc in enumerate(descs)})
    return uniform, mixed


def untried(descs, loads):
    """Collars with an image bit that the loads never set to 1 or never to 0.
    Pass the mixed loads only, because a uniform image hides a shift along
    the chain."""
    ones = [0] * len(descs)
    zeros = [0] * len(descs)
    for words in loads:
        for cid, desc in enumerate(descs):
            image = chain_image(desc, words[cid])
            ones[cid] |= image
            zeros[cid] |= ~image & ((1 << desc.img_len) - 1)
    return [cid for cid, desc in enumerate(descs)
            if (ones[cid] & zeros[cid]) != (1 << desc.img_len) - 1]


# =============================================================================
# 1 Chain load of every field
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def chain_every_field(dut):
    """LOADs that set every image bit of every collar both ways, with valid
    spares beyond the descriptor's counts, against the model's images."""
    env = await powered(dut)
    violations = []
    cocotb.start_soon(watch_blocking(env, violations))
    uniform, mixed = chain_loads(env.descs)
    missing = untried(env.descs, mixed)
    assert not missing, "chain loads leave image bits of collars %s untried" % missing
    loads = uniform + mixed
    failures = []
    for number, words in enumerate(loads):
        label = "load %d" % number
        await write_file(env, words)
        failures += await load_errors(env, words, label)
        if number == 0:
            failures += await hmb_env.image_errors(env, words, label + ": ")
        if number in (0, len(loads) - 1):
            for cid, desc in enumerate(env.descs):
                failures += ["%s: %s" % (label, line) for line in await check_port_remap(
                    env, cid, expected_repair(desc, words[cid]))]
        if failures:
            break
    failures += violations[:4]
    assert not failures, "\n".join(failures[:20])
    await write_file(env, {cid: RepairWord() for cid in range(env.nc)})
    await env.run("LOAD", [])
    await final_checks(env)
    hmb_env.export_coverage("chain_every_field")


# =============================================================================
# Remap configurations
# =============================================================================
def edges(count):
    """First and last two of count lines, repeated on memories of fewer
    than four."""
    return [min(max(line, 0), count - 1) for line in (0, count - 1, 1, count - 2)]


def edge_rows(desc):
    return edges(desc.rows)


def edge_ios(desc):
    return edges(desc.width)


def remap_word(desc, config):
    """Configurations 0 to 3 rotate the spares over the first and last two
    rows and IOs. Configuration 4 puts spares in pairs on one row or IO, so
    the higher index must win."""
    spares = [Spare() for _ in range(8)]
    for index in range(desc.spare_rows):
        position = (index + config) % 4 if config < 4 else index // 2
        spares[index] = Spare(valid=True, addr=edge_rows(desc)[position])
    for index in range(desc.spare_cols):
        position = (index + config) % 4 if config < 4 else index // 2
        spares[4 + index] = Spare(valid=True, addr=edge_ios(desc)[position])
    return RepairWord(spares)


def remap_faults(desc, repair, rng):
    """Faults that a correct remap hides, and faults in the spares in use
    that it shows; returns (hidden, shown)."""
    hidden, shown = [], []
    middle = desc.rows // 2
    kinds = ("SA0", "SA1")
    columns = sorted({0, desc.mux - 1})
    for row in sorted(set(repair.rows.values())):
        users = sorted(index for index, value in repair.rows.items() if value == row)
        column = rng.choice(columns)
        hidden.append(fault(rng.choice(kinds), desc.address(row, column),
                            rng.randrange(desc.width)))
        for index in users[:-1]:
            hidden.append(fault(rng.choice(kinds), index * desc.mux + column,
                                rng.randrange(desc.width), space="SPARE_ROW"))
        if not shown:
            shown.append(fault(rng.choice(kinds), users[-1] * desc.mux + column,
                               rng.randrange(desc.width), space="SPARE_ROW"))
    for io in sorted(set(repair.cols.values())):
        users = sorted(index for index, value in repair.cols.items() if value == io)
        addr = desc.address(middle, rng.choice(columns))
        hidden.append(fault(rng.choice(kinds), addr, io))
        for index in users[:-1]:
            hidden.append(fault(rng.choice(kinds), addr, index, space="SPARE_IO"))
        if len(shown) < 2:
            shown.append(fault(rng.choice(kinds), addr, users[-1], space="SPARE_IO"))
    return hidden, shown


def access_addresses(desc):
    rows = sorted(set(edge_rows(desc)) | {desc.rows // 2})
    columns = sorted({0, desc.mux - 1})
    return [desc.address(row, column) for row in rows for column in columns]


def port_write_errors(env, cid, op, data, mask, repair):
    """SRAM-port fields of one functional write under a repair."""
    desc = env.descs[cid]
    full = (1 << desc.width) - 1
    errors = []
    want_mask = mask & full
    want_data = data & want_mask
    beyond = ((1 << env.mdw) - 1) & ~full
    for io, spare in hmb_env.col_spares(repair, desc.width):
        want_mask |= ((mask >> io) & 1) << (env.dw + spare)
        want_data |= ((data & mask) >> io & 1) << (env.dw + spare)
        beyond &= ~(1 << (env.dw + spare))
    if op.wmask != want_mask or op.wdata & op.wmask != want_data:
        errors.append("collar %d write of %d: data %#x mask %#x, expected data %#x "
                      "under mask %#x" % (cid, op.addr, op.wdata, op.wmask, want_data,
                                          want_mask))
    if op.wdata & beyond:
        errors.append("collar %d write of %d drives data bits %#x outside its IOs "
                      "and spares in use" % (cid, op.addr, op.wdata & beyond))
    return errors


async def functional_remap(env, cid, repair, faults, rng):
    """Full and masked functional writes, then reads, at the edge rows: the
    port fields and the read data against the faulty-memory model."""
    desc = env.descs[cid]
    model = FaultyMemory(desc, faults)
    addresses = access_addresses(desc)
    accesses = []
    for masked in (False, True):
        for addr in addresses:
            data = rng.getrandbits(desc.width)
            mask = rng.getrandbits(desc.width) if masked else (1 << desc.width) - 1
            await env.func_access(cid, True, addr, data, mask)
            model.write(addr, data, repair, mask)
            accesses.append((True, addr, data, mask))
    errors = []
    for addr in addresses:
        got = await env.func_access(cid, False, addr)
        want = model.read(addr, repair)
        accesses.append((False, addr, got, want))
        if got != want:
            errors.append("collar %d functional read of %d (row %d): %#x, model %#x" % (
                cid, addr, addr >> desc.mux_log2, got, want))
    return accesses, errors


def port_errors(env, cid, accesses, repair):
    desc = env.descs[cid]
    ops = env.ops[cid]
    if len(ops) != len(accesses):
        return ["collar %d: %d port accesses for %d functional accesses" % (
            cid, len(ops), len(accesses))]
    errors = []
    for op, (write, addr, data, mask) in zip(ops, accesses):
        spare = hmb_env.row_spare(repair, addr >> desc.mux_log2)
        if bool(op.write) != write or op.addr != addr or bool(op.spare_en) != \
                (spare is not None) or (spare is not None and op.spare_row != spare):
            errors.append("collar %d %s of %d: port %r, spare row expected %s" % (
                cid, "write" if write else "read", addr, op, spare))
        elif write:
            errors += port_write_errors(env, cid, op, data, mask, repair)
    return errors[:4]


# =============================================================================
# 2 Remap at the edges
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def remap_edges(dut):
    """Every spare row and IO of every collar on the first and last rows and
    IOs, and pairs of spares on one line, in functional and test mode."""
    env = await powered(dut)
    program = program_of("mats_plus")
    march = [cid for cid in range(env.nc) if cid not in (BIG, FULL_DEPTH)]
    failures = []
    for config in range(5):
        rng = random.Random("remap-%d" % config)
        words = {cid: remap_word(desc, config) for cid, desc in enumerate(env.descs)}
        repairs = {cid: expected_repair(desc, words[cid]) for cid, desc in enumerate(env.descs)}
        faults = {cid: remap_faults(desc, repairs[cid], rng)
                  for cid, desc in enumerate(env.descs)}
        await write_file(env, words)
        failures += await load_errors(env, words, "config %d" % config)

        # functional mode, every fault present
        await env.clear_faults()
        for cid in range(env.nc):
            await env.load_faults(cid, faults[cid][0] + faults[cid][1])
        for cid in range(env.nc):
            env.clear_ops()
            env.monitor_on = True
            accesses, errors = await functional_remap(
                env, cid, repairs[cid], faults[cid][0] + faults[cid][1], rng)
            env.monitor_on = False
            failures += ["config %d: %s" % (config, line) for line in
                         errors[:2] + port_errors(env, cid, accesses, repairs[cid])]

        # test mode, hidden faults only
        await env.clear_faults()
        for cid in march:
            await env.load_faults(cid, faults[cid][0])
        env.clear_ops()
        env.monitor_on = True
        await env.run("TEST", march, program)
        env.monitor_on = False
        states = await env.all_status()
        for cid in march:
            desc = env.descs[cid]
            failures += ["config %d: %s" % (config, line) for line in compare_ops(
                cid, desc, expand(program, desc), env.ops[cid], env.dw, repairs[cid])[:2]]
            fails = FaultyMemory(desc, faults[cid][0]).run(program, repairs[cid])
            want = FAIL if fails else PASS
            hmb_env.cover_status(states[cid], "TEST")
            if states[cid] != want:
                failures.append("config %d: collar %d status %s, model %s" % (
                    config, cid, STATUS_NAME[states[cid]] if states[cid] < 7 else states[cid],
                    STATUS_NAME[want]))
        if failures:
            break
    await env.clear_faults()
    assert not failures, "\n".join(failures[:20])
    await write_file(env, {cid: RepairWord() for cid in range(env.nc)})
    await env.run("LOAD", [])
    await final_checks(env)
    hmb_env.export_coverage("remap_edges")


# =============================================================================
# 3 Functional port beside a march
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def functional_beside_march(dut):
    """func_busy covers the march of its own collar only. A functional request
    on that collar is ignored, and other collars serve theirs meanwhile."""
    env = await powered(dut)
    tested = 10
    others = [0, 3]
    program = program_of("march_c")
    desc = env.descs[tested]
    samples = []

    async def sample():
        while True:
            await FallingEdge(dut.clk)
            samples.append((env.cycle, int(dut.func_busy.value)))

    sampler = cocotb.start_soon(sample())
    await env.load_program(program)
    await env.enable([tested])
    env.clear_ops()
    env.monitor_on = True
    await env.command("TEST")
    await ClockCycles(dut.clk, 300)

    # request on the collar under test, held for four cycles
    env._set_field("req", tested, 1, 1)
    env._set_field("we", tested, 1, 1)
    env._set_field("addr", tested, 5, env.aw)
    env._set_field("wdata", tested, (1 << desc.width) - 1, env.dw)
    env._set_field("wmask", tested, (1 << desc.width) - 1, env.dw)
    await ClockCycles(dut.clk, 4)
    env._set_field("req", tested, 0, 1)
    env._set_field("we", tested, 0, 1)

    # other collars meanwhile
    failures = []
    rng = random.Random("beside")
    for cid in others:
        other = env.descs[cid]
        for addr in (0, other.words - 1, other.words // 2):
            data = rng.getrandbits(other.width)
            await env.func_access(cid, True, addr, data)
            got = await env.func_access(cid, False, addr)
            if got != data:
                failures.append("collar %d read of %d during the march: %#x, wrote %#x" % (
                    cid, addr, got, data))
    if not int(dut.busy.value):
        failures.append("the march ended before the functional accesses did")
    await env.wait_idle(poll=8)
    env.monitor_on = False
    sampler.cancel()

    failures += compare_ops(tested, desc, expand(program, desc), env.ops[tested], env.dw)[:3]
    status = await env.mem_status(tested)
    if status != PASS:
        failures.append("collar %d status %s" % (tested, STATUS_NAME[status]))
    busy = {cycle for cycle, value in samples if (value >> tested) & 1}
    ops = env.ops[tested]
    late = [op.cycle for op in ops if op.cycle not in busy]
    if late:
        failures.append("collar %d OPs at cycles %s with func_busy low" % (tested, late[:4]))
    rises = [cycle for (cycle, value), (_, before) in zip(samples[1:], samples)
             if (value >> tested) & 1 and not (before >> tested) & 1]
    if len(rises) != 1 or (ops and rises[0] >= ops[0].cycle):
        failures.append("func_busy of collar %d rose at cycles %s, first OP at %s" % (
            tested, rises[:4], ops[0].cycle if ops else None))
    if (samples[-1][1] >> tested) & 1:
        failures.append("func_busy of collar %d high after the command" % tested)
    held = [cycle for cycle, value in samples if value & ~(1 << tested)]
    if held:
        failures.append("func_busy of another collar high at cycles %s" % held[:4])
    assert not failures, "\n".join(failures[:20])
    await final_checks(env)
    hmb_env.export_coverage("functional_beside_march")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "chain_every_field",
    "remap_edges",
    "functional_beside_march",
]


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_chain_remap(results, testcase):
    hmb_env.check_top_case(results, testcase)


def test_chain_remap_stimulus():
    """The alternating loads reach every image bit both ways in every build
    table, while either one alone leaves every collar short. Every load is a
    file word that RRF_CMD accepts. The remap configurations put every spare
    index on both edge rows and IOs, and the hidden faults leave MATS+ passing
    in the model."""
    for build in hmb_env.BUILDS:
        descs = hmb_env.build_descriptors(build)
        uniform, mixed = chain_loads(descs)
        assert len(uniform) + len(mixed) == MAX_LOADS, build
        spared = [cid for cid, desc in enumerate(descs) if desc.img_len]
        for single in alternate_loads(descs):
            assert untried(descs, [single]) == spared, build
        assert not untried(descs, alternate_loads(descs)), build
        assert not untried(descs, mixed), build
        for number, words in enumerate(uniform + mixed):
            for cid, desc in enumerate(descs):
                assert not rrf_write_refused(desc, words[cid].fields), (build, number, cid)
    descs = hmb_env.build_descriptors("test")
    program = program_of("mats_plus")
    for cid, desc in enumerate(descs):
        rows = {(index, addr) for config in range(4)
                for index, addr in remap_word(desc, config).repair(desc).rows.items()}
        assert {(i, r) for i in range(desc.spare_rows) for r in (0, desc.rows - 1)} <= rows
        cols = {(index, addr) for config in range(4)
                for index, addr in remap_word(desc, config).repair(desc).cols.items()}
        assert {(j, k) for j in range(desc.spare_cols) for k in (0, desc.width - 1)} <= cols
        if cid in (BIG, FULL_DEPTH):
            continue
        for config in range(5):
            repair = expected_repair(desc, remap_word(desc, config))
            hidden, shown = remap_faults(desc, repair, random.Random(config))
            assert len(hidden) + len(shown) <= 16
            assert not FaultyMemory(desc, hidden).run(program, repair), (cid, config)
