# =============================================================================
# test_fuse_cut.py : cut and full fuse records on the sweep build
# =============================================================================

import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import fuse_env
import hmb_env
import known_issues
from fuse_env import ROW, file_errors, fresh_word, program_errors
from hmb_env import ERR_CMD, ERR_FUSE, ID_VALUE, REG, final_checks, powered
from hmb_model import fuse as fuse_model
from hmb_model.fuse import Record

WATCHDOG_US = 8000
IRQ_DONE = 1
POWER_ON_LIMIT = 60000

# a collar above 0x80, so that the cut can drop a 1 of the collar field
CUT_COLLAR = 0x93
CUT_SLOT = 1
CUT_ADDR = 0x5A3
RECORD_ONES = 15


# =============================================================================
# Shared steps
# =============================================================================
async def reset_checked(env, label):
    """clk reset with an ID read in the first cycle after it, then power-on."""
    await env.reset(6, first_addr=REG["ID"])
    value, _ = env.first_result
    assert value == ID_VALUE, "%s: first access after reset read %#x" % (label, value)
    await env.power_on(limit=POWER_ON_LIMIT)


async def blank_restart(env, fuse):
    """clk reset with every programmed record blanked while rst_n is low."""
    array = await fuse.array()
    await fuse.reset_with({index: 0 for index in array})
    await env.power_on(limit=POWER_ON_LIMIT)
    assert not await fuse.array(), "array not blank after the preload"


async def sensed(env, fuse, array, words, remap, label):
    """File words of the given collars, FUSE_STATUS, ERROR.FUSE and the repair
    of the remap collars after a power-on sense of array, against the model.
    Returns the model's sense result and errors."""
    model = fuse_model.sense(array, env.descs, records=fuse.records)
    errors = file_errors(await fuse.file(words), {cid: model.words[cid] for cid in words},
                         label)
    status = await fuse.status()
    if status != (model.next, model.bad):
        errors.append("%sFUSE_STATUS NEXT %d BAD %d, model %d %d" % (
            (label,) + status + (model.next, model.bad)))
    error = await env.read(REG["ERROR"])
    if bool(error & ERR_FUSE) != bool(model.bad):
        errors.append("%sERROR.FUSE %d with %d bad records" % (
            label, bool(error & ERR_FUSE), model.bad))
    if not int(env.dut.repair_done.value):
        errors.append("%srepair_done low" % label)
    for cid in remap:
        repair = fuse_env.expected_repair(env.descs[cid], model.words[cid])
        errors += ["%s%s" % (label, e)
                   for e in await fuse_env.check_port_remap(env, cid, repair, writes=2)]
    return model, errors


async def program_checked(env, fuse, before, array, label):
    """FUSE_PROG from the file before, which the caller has checked, against
    the model: pulses, verify senses, array, the collar's word and NEXT.
    Returns the model result and errors."""
    nxt, _ = await fuse.status()
    result = fuse_model.program(before, array, nxt, env.descs, records=fuse.records)
    await env.write(REG["ERROR"], 0x1F)
    await env.write(REG["IRQ"], IRQ_DONE)
    _, mark = await fuse.command("FUSE_PROG")
    errors = program_errors(result, fuse.pulses_since(mark), fuse.senses_since(mark))
    got_array = await fuse.array()
    want_array = {index: word for index, word in result.array.items() if word}
    if got_array != want_array:
        errors.append("array %r, model %r" % (
            {k: "%08x" % v for k, v in got_array.items()},
            {k: "%08x" % v for k, v in want_array.items()}))
    # FUSE_PROG changes only fused flags, so the one collar is read back
    errors += file_errors(await fuse.file([CUT_COLLAR]),
                          {CUT_COLLAR: result.words[CUT_COLLAR]}, "after FUSE_PROG: ")
    got_next, _ = await fuse.status()
    if got_next != result.next:
        errors.append("FUSE_STATUS.NEXT %d, model %d" % (got_next, result.next))
    error = await env.read(REG["ERROR"])
    if bool(error & ERR_FUSE) != result.error or error & ERR_CMD:
        errors.append("ERROR %#x after FUSE_PROG, model fuse error %d" % (error, result.error))
    if not (await env.read(REG["IRQ"])) & IRQ_DONE:
        errors.append("IRQ.DONE not set after FUSE_PROG")
    if fuse.done_falls_since(mark):
        errors.append("repair_done fell during FUSE_PROG")
    return result, ["%s%s" % (label, e) for e in errors]


# =============================================================================
# Cut after every pulse
# =============================================================================
async def cut_after(env, fuse, word, count):
    """FUSE_PROG of one spare with rst_n low from the cycle after its count-th
    pulse; returns the model's program result and errors."""
    dut = env.dut
    label = "cut after pulse %d: " % count
    await fuse.write_word(CUT_COLLAR, word)
    before = fuse_model.empty_file(env.descs)
    before[CUT_COLLAR] = word.copy()
    result = fuse_model.program(before, {}, 0, env.descs, records=fuse.records)
    errors = []
    if await fuse.status() != (0, 0):
        errors.append("FUSE_STATUS NEXT %d BAD %d on a blank array" % await fuse.status())
    if [index for index, _ in result.written] != [0]:
        errors.append("model writes %r, expected one record at 0" % result.written)
    mark = fuse.mark()
    t0 = await env.command("FUSE_PROG")
    limit = fuse_env.pulses_end_max(env.nc, count)
    while len(fuse.pulses_since(mark)) < count or int(dut.efuse_prog.value):
        await FallingEdge(dut.clk)
        if env.cycle - t0 > limit:
            raise AssertionError("%sFUSE_PROG gave %d pulses in the %d cycles of interface "
                                 "12.4" % (label, len(fuse.pulses_since(mark)), limit))
    errors += fuse_env.pulse_timing_errors(fuse.pulses_since(mark), t0, env.nc)
    env.log.info("%sfirst pulse %d cycles after the CMD write, at most %d", label,
                 fuse.pulses_since(mark)[0].start - t0, fuse_env.first_pulse_max(env.nc))
    # The edge that ends this cycle samples the reset, so no further pulse starts.
    dut.rst_n.value = 0
    await reset_checked(env, label)
    pulses = fuse.pulses_since(mark)
    have = [(pulse.index, pulse.bit) for pulse in pulses]
    if have != result.pulses[:count]:
        errors.append("pulses %r, model %r" % (have, result.pulses[:count]))
    errors += ["record %d bit %d pulsed for %d cycles" % (p.index, p.bit, p.length)
               for p in pulses if p.length != fuse_env.PULSE_CYCLES]
    return result, ["%s%s" % (label, e) for e in errors]


async def cut_pulses(dut, first, last, name):
    """rst_n after each pulse from first to last of one record in turn: the
    cut record is bad at the next sense, no collar takes its spare, and the
    spare is programmed again at NEXT and applied after a further power-on.
    A cut after the last pulse leaves a whole record, which the model takes
    as valid."""
    env, fuse = await powered(dut, build="sweep", fuse=True, limit=POWER_ON_LIMIT)
    assert env.nc == 256 and CUT_COLLAR < env.nc
    desc = env.descs[CUT_COLLAR]
    assert CUT_SLOT < desc.spare_rows and CUT_ADDR < desc.rows
    intended = fuse_model.encode(Record(CUT_COLLAR, ROW, CUT_SLOT, CUT_ADDR))
    order = fuse_model.program_order(intended)
    word = fresh_word(rows=[(CUT_SLOT, CUT_ADDR)])
    failures = []
    assert len(order) == RECORD_ONES
    last = min(last, len(order))
    for count in range(first, last + 1):
        label = "cut after pulse %d of %d: " % (count, len(order))
        await blank_restart(env, fuse)
        result, errors = await cut_after(env, fuse, word, count)
        failures += errors

        # the sense after the cut
        array = await fuse.array()
        cut = sum(1 << bit for _, bit in result.pulses[:count])
        kind = fuse_model.classify(cut, env.descs)
        if array != {0: cut}:
            failures.append("%sarray %r, expected record 0 = %08x" % (
                label, {k: "%08x" % v for k, v in array.items()}, cut))
        if kind != ("valid" if count == len(order) else "bad"):
            failures.append("%smodel takes the cut record %08x as %s" % (label, cut, kind))
        probe = sorted({CUT_COLLAR, fuse_model.decode(cut).collar} & set(range(env.nc)))
        model, errors = await sensed(env, fuse, array, range(env.nc), probe, label)
        failures += errors
        applied = model.words[CUT_COLLAR].spares[CUT_SLOT].valid
        if count < len(order) and (model.bad, model.next, applied) != (1, 1, False):
            failures.append("%smodel BAD %d NEXT %d spare applied %d" % (
                label, model.bad, model.next, applied))
        fuse_env.cover_event("reset_prog")
        fuse_env.cover_array(array, env.descs)

        # the spare again, in a new record
        await fuse.write_word(CUT_COLLAR, word)
        before = dict(model.words)
        before[CUT_COLLAR] = word.copy()
        result, errors = await program_checked(env, fuse, before, array, label + "again: ")
        failures += errors
        if [index for index, _ in result.written] != [model.next]:
            failures.append("%smodel wrote %r, expected record %d" % (
                label, result.written, model.next))
        fuse_env.cover_event("reprogram_after_bad")

        # a further power-on applies it
        array = await fuse.array()
        await reset_checked(env, label + "final")
        model, errors = await sensed(env, fuse, array, [CUT_COLLAR], [CUT_COLLAR],
                                     label + "final: ")
        failures += errors
        spare = model.words[CUT_COLLAR].spares[CUT_SLOT]
        if not (spare.valid and spare.fused and spare.addr == CUT_ADDR):
            failures.append("%smodel spare after the final sense %r" % (label, spare))
        env.log.info("%srecord %08x, BAD %d NEXT %d", label, cut, model.bad, model.next)
        if len(failures) > 20:
            break
    assert not failures, "\n".join(failures[:30])
    await final_checks(env, fuse)
    hmb_env.export_coverage(name)


# The record has 15 1s, and its cuts are split in two runs that can go in
# parallel simulators.
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_cut_early_pulses(dut):
    """Cuts after pulses 1 to 8."""
    await cut_pulses(dut, 1, 8, "fuse_cut_early_pulses")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_cut_late_pulses(dut):
    """Cuts after pulses 9 to the last."""
    await cut_pulses(dut, 9, 32, "fuse_cut_late_pulses")


# =============================================================================
# Full array
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_full_array(dut):
    """FUSE_RECORDS valid records: the sense sets NEXT to FUSE_RECORDS, and
    FUSE_PROG of a fresh spare sets ERROR.FUSE and gives no pulse."""
    env, fuse = await powered(dut, build="sweep", fuse=True, limit=POWER_ON_LIMIT)
    assert fuse.records == 1024
    array = fuse_env.random_records(env.descs, fuse.records, random.Random(11))
    await fuse.reset_with(array)
    await env.power_on(limit=POWER_ON_LIMIT)
    model, failures = await sensed(env, fuse, array, [CUT_COLLAR], [], "full array: ")
    if (model.next, model.bad) != (fuse.records, 0):
        failures.append("model NEXT %d BAD %d on a full array" % (model.next, model.bad))

    word = fresh_word(rows=[(CUT_SLOT, CUT_ADDR)])
    await fuse.write_word(CUT_COLLAR, word)
    before = dict(model.words)
    before[CUT_COLLAR] = word.copy()
    result, errors = await program_checked(env, fuse, before, array, "full array: ")
    failures += errors
    if not result.error or result.pulses:
        failures.append("model error %d with %d pulses on a full array" % (
            result.error, len(result.pulses)))
    fuse_env.cover_event("prog_full")
    assert not failures, "\n".join(failures[:30])
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_full_array")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "fuse_cut_early_pulses",
    "fuse_cut_late_pulses",
    "fuse_full_array",
]

@pytest.fixture(scope="module")
def results(request):
    return hmb_env.sweep_results(request, __name__)


@pytest.mark.parametrize("testcase", [known_issues.param(case) for case in TESTS])
def test_fuse_cut(results, testcase):
    hmb_env.check_sweep_case(results, testcase)
