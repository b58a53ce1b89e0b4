# =============================================================================
# test_fuse.py : fuse sense, merge and program tests of hmb_top
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import fuse_env
import hmb_env
from fuse_env import (COLUMN, ROW, check_loaded, expected_repair, file_errors,
                      fresh_word, program_errors, record)
from hmb_env import (ERR_CMD, ERR_FUSE, FAIL, ID_VALUE, IRREPARABLE, OPC, PASS,
                     REG, REPAIRED, ST_BUSY, STATUS_NAME, check_cover,
                     expected_result, fault, final_checks, powered, program_of)
from hmb_model import fuse as fuse_model
from hmb_model.rounds import spares_left

WATCHDOG_US = 2000
IRQ_DONE = 1


# =============================================================================
# Shared steps
# =============================================================================
async def fuse_powered(dut, array=None, stuck=None, build="test", seed=1):
    """Power-on, then a clk reset with the array preloaded while rst_n is low."""
    env, fuse = await powered(dut, seed=seed, build=build, fuse=True, limit=60000)
    await hmb_env.check_images(env, fuse_model.empty_file(env.descs), "blank power-on: ")
    if array or stuck:
        await fuse.reset_with(array, stuck)
        await env.power_on(limit=60000)
    return env, fuse


async def clear_errors(env):
    await env.write(REG["ERROR"], 0x1F)
    await env.write(REG["IRQ"], IRQ_DONE)


async def run_status(env, opcode, collars, program):
    await env.run(opcode, collars, program)
    return {cid: await env.mem_status(cid) for cid in collars}


def model_fused_status(desc, program, faults, repair, command):
    """Status the model predicts for a run with a repair already loaded."""
    fails, cells, solution = expected_result(desc, program, faults, repair)
    if not fails:
        return PASS, cells, solution
    if command == "TEST":
        return FAIL, cells, solution
    return (REPAIRED if solution.repairable else IRREPARABLE), cells, solution


def new_spare_errors(desc, before, after, cells, solution, cid):
    """A REPAIR kept the fused spares, added a minimal cover of the new cells
    right above the highest valid spare of each kind, and left nothing
    fresh."""
    errors = []
    added = []
    for slot, (old, new) in enumerate(zip(before.spares, after.spares)):
        if old.valid and new != old:
            errors.append("collar %d spare %d changed from %r to %r" % (cid, slot, old, new))
        if not old.valid and new.valid:
            added.append(slot)
            if new.fused or new.fresh:
                errors.append("collar %d new spare %d: fused %d fresh %d" % (
                    cid, slot, new.fused, new.fresh))
    repair = after.repair(desc)
    if not check_cover(cells, repair.rows.values(), repair.cols.values()):
        errors.append("collar %d repair %r leaves a cell of %r uncovered" % (
            cid, repair, sorted(cells)))
    if solution.repairable and len(added) != solution.spares:
        errors.append("collar %d: %d new spares, model minimum %d" % (
            cid, len(added), solution.spares))
    free_rows, free_cols = spares_left(desc, before.repair(desc))
    for base, free in ((0, free_rows), (4, [4 + j for j in free_cols])):
        mine = [s for s in added if base <= s < base + 4]
        if mine != free[:len(mine)]:
            errors.append("collar %d new spares %r, free from %r" % (cid, mine, free))
    return errors


async def program_and_check(env, fuse, array, label="", stuck=None):
    """FUSE_PROG against the model: pulses, verify senses, array, file,
    FUSE_STATUS and no chain load. Returns the model result and errors."""
    before = await fuse.file()
    nxt, _ = await fuse.status()
    result = fuse_model.program(before, array, nxt, env.descs, stuck=stuck,
                                records=fuse.records)
    await clear_errors(env)
    cycles, mark = await fuse.command("FUSE_PROG")
    errors = program_errors(result, fuse.pulses_since(mark), fuse.senses_since(mark))
    got_array = await fuse.array()
    if got_array != {k: v for k, v in result.array.items() if v}:
        errors.append("array %r, model %r" % (
            {k: "%08x" % v for k, v in got_array.items()},
            {k: "%08x" % v for k, v in result.array.items() if v}))
    errors += file_errors(await fuse.file(), result.words, "after FUSE_PROG: ")
    got_next, _ = await fuse.status()
    if got_next != result.next:
        errors.append("FUSE_STATUS.NEXT %d, model %d" % (got_next, result.next))
    error = await env.read(REG["ERROR"])
    if bool(error & ERR_FUSE) != result.error or error & ERR_CMD:
        errors.append("ERROR %#x after FUSE_PROG, model fuse error %d" % (error, result.error))
    if not (await env.read(REG["IRQ"])) & IRQ_DONE:
        errors.append("IRQ.DONE not set after FUSE_PROG")
    if fuse.done_falls_since(mark):
        errors.append("repair_done fell during FUSE_PROG (chain load)")
    env.log.info("%sFUSE_PROG: %d records in %d cycles, NEXT %d", label,
                 len(result.written), cycles, got_next)
    return result, ["%s%s" % (label, e) for e in errors]


# =============================================================================
# Field repair on top of wafer-sort fuses
# =============================================================================
async def field_repair(dut, on_fused_row):
    cid = 0
    program = program_of("march_c")
    wafer_row, field_row = 5, 11
    array = {0: record(cid, ROW, 0, wafer_row)}
    env, fuse = await fuse_powered(dut, array)
    desc = env.descs[cid]
    faults = [fault("SA0", desc.address(wafer_row, 0), 2)]
    failures = []

    # wafer-sort spare loaded from the fuses
    model, errors = await check_loaded(env, fuse, array, collars=[cid], label="power-on: ")
    failures += errors
    fused = expected_repair(desc, model.words[cid])
    assert fused.rows == {0: wafer_row}, "model image %r" % fused
    await env.load_faults(cid, faults)
    want, _, _ = model_fused_status(desc, program, faults, fused, "TEST")
    got = (await run_status(env, "TEST", [cid], program))[cid]
    if got != want:
        failures.append("TEST with the wafer-sort fuse: %s, model %s" % (
            STATUS_NAME[got], STATUS_NAME[want]))

    # new fault in the field
    if on_fused_row:
        faults.append(fault("SA1", 0, 3, space="SPARE_ROW"))
        fuse_env.cover_event("field_on_fused_row")
    else:
        faults.append(fault("SA1", desc.address(field_row, 0), 6))
        fuse_env.cover_event("field_new_row")
    await env.load_faults(cid, faults)
    before = (await fuse.file([cid]))[cid]
    want, cells, solution = model_fused_status(desc, program, faults, fused, "REPAIR")
    assert want == REPAIRED and cells, "model: %s %r" % (STATUS_NAME[want], cells)
    await clear_errors(env)
    got = (await run_status(env, "REPAIR", [cid], program))[cid]
    if got != want:
        failures.append("REPAIR: %s, model %s" % (STATUS_NAME[got], STATUS_NAME[want]))
    after = (await fuse.file([cid]))[cid]
    failures += new_spare_errors(desc, before, after, cells, solution, cid)
    expected = dict(model.words)
    expected[cid] = after
    failures += await hmb_env.image_errors(env, expected, "REPAIR: ")

    # append only the new spare
    result, errors = await program_and_check(env, fuse, array)
    failures += errors
    if [index for index, _ in result.written] != list(range(1, 1 + solution.spares)):
        failures.append("model wrote %r, expected only the new spares" % result.written)
    fuse_env.cover_event("prog_append")
    array = await fuse.array()

    # both spares from the fuses after a clk reset
    await env.reset()
    await env.power_on()
    model, errors = await check_loaded(env, fuse, array, collars=[cid], label="after reset: ")
    failures += errors
    loaded = expected_repair(desc, model.words[cid])
    if len(loaded.rows) + len(loaded.cols) != 1 + solution.spares:
        failures.append("model image holds %r after the second power-on" % loaded)
    if hmb_env.FaultyMemory(desc, faults).run(program, loaded):
        failures.append("model still fails with the fused repair %r" % loaded)
    got = (await run_status(env, "TEST", [cid], program))[cid]
    if got != PASS:
        failures.append("TEST after the second power-on: %s" % STATUS_NAME[got])
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_field_repair(dut):
    """A wafer-sort row spare, a new field fault, REPAIR, FUSE_PROG and reset."""
    await field_repair(dut, on_fused_row=False)
    hmb_env.export_coverage("fuse_field_repair")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_field_on_fused_row(dut):
    """The field fault lies on the fused spare row itself."""
    await field_repair(dut, on_fused_row=True)
    hmb_env.export_coverage("fuse_field_on_fused_row")


# =============================================================================
# Three programming rounds
# =============================================================================
ROUNDS = [
    ("wafer sort", {0: [("SA0", 2, 0, 1)],
                    4: [("SA1", 7, 1, 3)],
                    13: [("SA0", 9, 0, 0), ("SA1", 9, 0, 5)]}),
    ("final test", {0: [("SA1", 12, 0, 7)],
                    13: [("SA0", 30, 0, 4), ("SA1", 33, 0, 4)]}),
    ("field", {0: [("SA0", 14, 0, 0)],
               4: [("SA0", 20, 2, 9)]}),
]


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def fuse_three_rounds(dut):
    """Wafer sort, final test and field rounds appended; every power-on loads
    their union."""
    env, fuse = await fuse_powered(dut)
    program = program_of("march_c")
    collars = sorted({cid for _, items in ROUNDS for cid in items})
    faults = {cid: [] for cid in collars}
    array = {}
    failures = []
    for name, items in ROUNDS:
        loaded = await fuse.file()
        for cid, cells in items.items():
            desc = env.descs[cid]
            faults[cid] += [fault(kind, desc.address(row, col), io)
                            for kind, row, col, io in cells]
            await env.load_faults(cid, faults[cid])
        expected = {}
        for cid in collars:
            repair = loaded[cid].repair(env.descs[cid])
            expected[cid] = model_fused_status(env.descs[cid], program, faults[cid],
                                               repair, "REPAIR")
        await clear_errors(env)
        got = await run_status(env, "REPAIR", collars, program)
        after = await fuse.file()
        images = dict(loaded)
        for cid in collars:
            want, cells, solution = expected[cid]
            if got[cid] != want:
                failures.append("%s: collar %d %s, model %s" % (
                    name, cid, STATUS_NAME[got[cid]], STATUS_NAME[want]))
            elif want == REPAIRED:
                failures += ["%s: %s" % (name, e) for e in new_spare_errors(
                    env.descs[cid], loaded[cid], after[cid], cells, solution, cid)]
                images[cid] = after[cid]
        failures += await hmb_env.image_errors(env, images, "%s REPAIR: " % name, words=after)
        start, _ = await fuse.status()
        result, errors = await program_and_check(env, fuse, array, label=name + ": ")
        failures += errors
        if result.written and result.written[0][0] != start:
            failures.append("%s: first record at %d, NEXT was %d" % (
                name, result.written[0][0], start))
        array = await fuse.array()
        fuse_env.cover_array(array, env.descs)

        # union of every round so far after a clk reset
        await env.reset()
        await env.power_on()
        model, errors = await check_loaded(
            env, fuse, array, collars=collars if name != "field" else None,
            label="%s, after reset: " % name)
        failures += errors
        if failures:
            break

    got = await run_status(env, "TEST", collars, program)
    for cid in collars:
        if got[cid] != PASS:
            failures.append("TEST after the field round: collar %d %s" % (
                cid, STATUS_NAME[got[cid]]))
    fuse_env.cover_event("three_rounds")
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_three_rounds")


# =============================================================================
# Resets
# =============================================================================
async def wait_reads(fuse, mark, count, limit=20000):
    for _ in range(limit):
        if len(fuse.reads_since(mark)) >= count:
            return
        await RisingEdge(fuse.dut.clk)
    raise AssertionError("only %d fuse reads, waited for %d" % (
        len(fuse.reads_since(mark)), count))


async def reset_checked(env, label):
    """clk reset with an ID read in the first cycle after it."""
    await env.reset(6, first_addr=REG["ID"])
    value, _ = env.first_result
    assert value == ID_VALUE, "%s: first access after reset read %#x" % (label, value)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def fuse_reset_sense(dut):
    """rst_n in mid-sense, during the merge and during FUSE_SENSE."""
    rng = random.Random(11)
    env, fuse = await fuse_powered(dut)
    array = fuse_env.random_records(env.descs, 150, rng)
    array[40] ^= 1
    failures = []
    probe = [0, 3, 7, 13]

    # power-on sense cut after 70 records; senses already issued when rst_n
    # falls may still show in the next cycles, so only those from the fourth
    # reset cycle on count
    mark = fuse.mark()
    await fuse.reset_with(array)
    await wait_reads(fuse, mark, 70)
    mark = fuse.mark()
    cut = env.cycle
    await reset_checked(env, "mid-sense")
    await env.power_on(limit=60000)
    fuse_env.cover_event("reset_sense")
    # The first edge that samples rst_n high ends the release cycle, so a
    # registered efuse_sense can rise in the cycle after it at the earliest.
    senses = [item for item in fuse.senses_since(mark) if item[0] >= cut + 4]
    release = [cycle for cycle in fuse.releases if cycle > cut][0]
    if not senses or senses[0] != (release + 1, 0):
        failures.append("first sense after the reset %r, expected record 0 in cycle %d" % (
            senses[:1], release + 1))
    model, errors = await check_loaded(env, fuse, array, collars=probe, label="mid-sense: ")
    failures += errors
    fuse_env.cover_bad(model.bad)

    # cut in the merge of the last record
    mark = fuse.mark()
    await reset_checked(env, "power-on")
    await wait_reads(fuse, mark, 150)
    await RisingEdge(dut.clk)
    await reset_checked(env, "merge")
    await env.power_on(limit=60000)
    fuse_env.cover_event("reset_merge")
    _, errors = await check_loaded(env, fuse, array, collars=probe, label="merge: ")
    failures += errors

    # cut in FUSE_SENSE; the fresh spare is gone after the clk reset
    await fuse.write_word(3, fresh_word(rows=[(2, 17)]))
    mark = fuse.mark()
    await env.command("FUSE_SENSE")
    await wait_reads(fuse, mark, 50)
    await reset_checked(env, "FUSE_SENSE")
    await env.power_on(limit=60000)
    _, errors = await check_loaded(env, fuse, array, collars=probe, label="FUSE_SENSE cut: ")
    failures += errors

    # an uncut FUSE_SENSE merges into the current file
    await fuse.write_word(3, fresh_word(rows=[(2, 17)]))
    before = await fuse.file()
    await clear_errors(env)
    _, mark = await fuse.command("FUSE_SENSE")
    fuse_env.cover_event("sense_command")
    _, errors = await check_loaded(env, fuse, array, collars=probe, words=before,
                                   label="FUSE_SENSE: ")
    failures += errors
    if not fuse.done_falls_since(mark):
        failures.append("FUSE_SENSE did not reload the chains")
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_reset_sense")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def fuse_reset_prog(dut):
    """rst_n between two bits of a record: the record is bad at the next sense
    and the spare is programmed again in a new record."""
    env, fuse = await fuse_powered(dut)
    cid = 1
    desc = env.descs[cid]
    program = program_of("march_c")
    faults = [fault("SA0", desc.address(6, 1), 9)]
    await env.load_faults(cid, faults)
    failures = []
    got = (await run_status(env, "REPAIR", [cid], program))[cid]
    assert got == REPAIRED, "REPAIR gave %s" % STATUS_NAME[got]
    word = (await fuse.file([cid]))[cid]
    expected = fuse_model.empty_file(env.descs)
    expected[cid] = word
    failures += await hmb_env.image_errors(env, expected, "REPAIR: ")

    # reset once the third pulse of the record has ended
    mark = fuse.mark()
    await env.command("FUSE_PROG")
    for _ in range(5000):
        await FallingEdge(dut.clk)
        pulses = fuse.pulses_since(mark)
        if len(pulses) >= 3 and not int(dut.efuse_prog.value):
            break
    else:
        raise AssertionError("FUSE_PROG gave %d pulses" % len(fuse.pulses_since(mark)))
    await reset_checked(env, "FUSE_PROG")
    await env.power_on()
    fuse_env.cover_event("reset_prog")
    array = await fuse.array()
    model_write = fuse_model.program({cid: word}, {}, 0, env.descs, records=fuse.records)
    if 0 not in array or array[0] == model_write.written[0][1]:
        failures.append("record 0 is %r after the cut, model record %08x" % (
            array.get(0), model_write.written[0][1]))
    elif fuse_model.classify(array[0], env.descs) != "bad":
        failures.append("model takes the cut record %08x as %s" % (
            array[0], fuse_model.classify(array[0], env.descs)))
    model, errors = await check_loaded(env, fuse, array, collars=[cid], label="after cut: ")
    failures += errors
    if model.bad != 1 or model.next != 1:
        failures.append("model NEXT %d BAD %d" % (model.next, model.bad))

    # the spare is found again and written to a new record
    got = (await run_status(env, "REPAIR", [cid], program))[cid]
    if got != REPAIRED:
        failures.append("second REPAIR gave %s" % STATUS_NAME[got])
    expected = dict(model.words)
    expected[cid] = (await fuse.file([cid]))[cid]
    failures += await hmb_env.image_errors(env, expected, "second REPAIR: ")
    result, errors = await program_and_check(env, fuse, array, label="second FUSE_PROG: ")
    failures += errors
    if [index for index, _ in result.written] != [1]:
        failures.append("model wrote %r, expected record 1" % result.written)
    fuse_env.cover_event("reprogram_after_bad")
    array = await fuse.array()
    await env.reset()
    await env.power_on()
    _, errors = await check_loaded(env, fuse, array, collars=[cid], label="final: ")
    failures += errors
    got = (await run_status(env, "TEST", [cid], program))[cid]
    if got != PASS:
        failures.append("TEST with the fused spare: %s" % STATUS_NAME[got])
    assert not failures, "\n".join(failures)
    # the reset may cut the pulse that follows the third one
    await final_checks(env, fuse, shorts=1)
    hmb_env.export_coverage("fuse_reset_prog")


# =============================================================================
# Error cases
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_array_full(dut):
    """The last record programmed, then FUSE_PROG on a full array."""
    rng = random.Random(5)
    cid_full = 15
    desc = hmb_env.build_table("test")[1][cid_full]
    array = {i: record(cid_full, ROW if i % 2 else COLUMN, i % 4,
                       rng.randrange(desc.rows if i % 2 else desc.width))
             for i in range(255)}
    env, fuse = await fuse_powered(dut, array)
    failures = []
    model, errors = await check_loaded(env, fuse, array, collars=[cid_full])
    failures += errors

    # two spares, one record left
    await fuse.write_word(2, fresh_word(rows=[(0, 3)], cols=[(1, 17)]))
    result, errors = await program_and_check(env, fuse, array, label="last record: ")
    failures += errors
    if len(result.written) != 1 or not result.error or result.next != 256:
        failures.append("model: %d written, error %d, NEXT %d" % (
            len(result.written), result.error, result.next))
    fuse_env.cover_event("prog_fills_array")

    # nothing left
    array = await fuse.array()
    result, errors = await program_and_check(env, fuse, array, label="full: ")
    failures += errors
    if result.written or not result.error:
        failures.append("model on a full array: %r error %d" % (result.written, result.error))
    fuse_env.cover_event("prog_full")

    # a sense reads every record
    mark = fuse.mark()
    await env.reset()
    await env.power_on()
    model, errors = await check_loaded(env, fuse, array, collars=[2, cid_full],
                                       label="full array sense: ")
    failures += errors
    reads = len(fuse.reads_since(mark))
    if reads != model.reads:
        failures.append("%d records read at power-on, model %d" % (reads, model.reads))
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_array_full")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_verify_mismatch(dut):
    """A stuck fuse bit fails the verify; NEXT moves on and the command ends."""
    rng = random.Random(9)
    descs = hmb_env.build_table("test")[1]
    array = fuse_env.random_records(descs, 3, rng)
    cid = 5
    word = fresh_word(rows=[(0, 21)], cols=[(2, 13)])
    first = record(cid, ROW, 0, 21)
    stuck_bit = 6
    assert (first >> stuck_bit) & 1
    stuck = {3: 1 << stuck_bit}
    env, fuse = await fuse_powered(dut, array, stuck=stuck)
    _, failures = await check_loaded(env, fuse, array, collars=[], label="power-on: ")
    await fuse.write_word(cid, word)
    result, errors = await program_and_check(env, fuse, array, label="stuck bit: ",
                                             stuck=stuck)
    failures += errors
    if not result.error or result.next != 4 or len(result.written) != 1:
        failures.append("model: error %d NEXT %d written %r" % (
            result.error, result.next, result.written))
    fuse_env.cover_event("verify_mismatch")
    array = await fuse.array()
    if fuse_model.classify(array.get(3, 0), descs) != "bad":
        failures.append("model takes the mismatched record %08x as %s" % (
            array.get(3, 0), fuse_model.classify(array.get(3, 0), descs)))

    # a second FUSE_PROG writes both spares after the failed record
    result, errors = await program_and_check(env, fuse, array, label="retry: ", stuck=stuck)
    failures += errors
    if result.error or [i for i, _ in result.written] != [4, 5]:
        failures.append("model retry: error %d written %r" % (result.error, result.written))
    array = await fuse.array()
    await env.reset()
    await env.power_on()
    model, errors = await check_loaded(env, fuse, array, collars=[cid], label="sense: ")
    failures += errors
    fuse_env.cover_bad(model.bad)
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_verify_mismatch")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_bad_records(dut):
    """Bad records of every kind, a replacing record and the blank end."""
    descs = hmb_env.build_table("test")[1]
    good = record(2, COLUMN, 1, 30)
    array = {
        0: record(0, ROW, 0, 3),
        1: record(1, ROW, 2, 5) ^ (1 << 2),
        2: record(3, COLUMN, 0, 100) & ~(1 << 31),
        3: record(16, ROW, 0, 1),
        4: record(2, ROW, 3, 4),
        5: record(5, COLUMN, 3, 2),
        6: record(0, ROW, 0, 9),
        7: good,
        9: record(4, ROW, 0, 7),
    }
    kinds = [fuse_model.classify(array[i], descs) for i in range(8)]
    assert kinds == ["valid", "bad", "bad", "bad", "bad", "bad", "valid", "valid"], kinds
    for event in ("bad_check", "bad_marker", "bad_collar", "bad_index", "merge_replace",
                  "record_after_blank"):
        fuse_env.cover_event(event)
    fuse_env.cover_array(array, descs)
    env, fuse = await fuse_powered(dut, array)
    failures = []
    model, errors = await check_loaded(env, fuse, array, collars=[0, 1, 2, 3, 4, 5])
    failures += errors
    if (model.next, model.bad) != (8, 5):
        failures.append("model NEXT %d BAD %d" % (model.next, model.bad))
    fuse_env.cover_bad(model.bad)

    # FUSE_SENSE merges into the current file and reloads
    await fuse.write_word(4, fresh_word(rows=[(1, 11)]))
    await fuse.write_word(0, fresh_word(rows=[(1, 2)], fused_rows=[(0, 9)]))
    before = await fuse.file()
    await clear_errors(env)
    _, mark = await fuse.command("FUSE_SENSE")
    _, errors = await check_loaded(env, fuse, array, collars=[0, 4], words=before,
                                   label="FUSE_SENSE: ")
    failures += errors
    if not (await env.read(REG["IRQ"])) & IRQ_DONE:
        failures.append("IRQ.DONE not set after FUSE_SENSE")
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_bad_records")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_bad_address(dut):
    """Records naming a row or IO just beyond their memory are bad, an
    RRF_CMD write naming such a spare is refused, and FUSE_PROG programs the
    spare inside the memory."""
    descs = hmb_env.build_table("test")[1]
    rows, width = descs[13].rows, descs[13].width
    array = {
        0: record(13, ROW, 0, rows),
        1: record(13, COLUMN, 1, width),
        2: record(13, ROW, 1, rows - 1),
        3: record(13, COLUMN, 2, width - 1),
    }
    kinds = [fuse_model.classify(array[i], descs) for i in range(4)]
    assert kinds == ["bad", "bad", "valid", "valid"], kinds
    fuse_env.cover_event("bad_address")
    env, fuse = await fuse_powered(dut, array)
    failures = []
    model, errors = await check_loaded(env, fuse, array, collars=[13])
    failures += errors
    if (model.next, model.bad) != (4, 2):
        failures.append("model NEXT %d BAD %d" % (model.next, model.bad))

    # a write naming spares beyond the memory is refused, the word unchanged
    await clear_errors(env)
    before = (await fuse.file(collars=[2]))[2]
    beyond = fresh_word(rows=[(0, descs[2].rows), (1, descs[2].rows - 1)],
                        cols=[(0, descs[2].width)])
    expected, refused = fuse_model.rrf_write(before, descs[2], beyond.fields, beyond.flags)
    await fuse.write_word(2, beyond)
    after = (await fuse.file(collars=[2]))[2]
    if not refused or not (await env.read(REG["ERROR"])) & ERR_CMD:
        failures.append("RRF_CMD write beyond the memory: refused %s, ERROR %#x" % (
            refused, await env.read(REG["ERROR"])))
    if after != expected:
        failures.append("RRF_CMD write beyond the memory changed the word: %r, model %r" % (
            after, expected))

    # only the spare inside the memory is programmed
    await fuse.write_word(2, fresh_word(rows=[(1, descs[2].rows - 1)]))
    result, errors = await program_and_check(env, fuse, array, "beyond the memory: ")
    failures += errors
    if len(result.written) != 1:
        failures.append("model programs %d records, expected 1" % len(result.written))
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_bad_address")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_nothing_and_busy(dut):
    """FUSE_PROG with nothing to program; commands while busy are refused."""
    rng = random.Random(4)
    env, fuse = await fuse_powered(dut)
    array = fuse_env.random_records(env.descs, 200, rng)
    failures = []

    # refused during the power-on sense
    mark = fuse.mark()
    await fuse.reset_with(array)
    status = await env.status()
    await env.command("FUSE_PROG")
    await env.command("FUSE_SENSE")
    after = await env.status()
    if not status & ST_BUSY or not after & ST_BUSY:
        failures.append("power-on not busy around the command writes (%#x, %#x)" % (
            status, after))
    await env.power_on(limit=60000)
    if fuse.pulses_since(mark):
        failures.append("FUSE_PROG during power-on pulsed %d bits" % len(fuse.pulses_since(mark)))
    if not (await env.read(REG["ERROR"])) & ERR_CMD:
        failures.append("commands during power-on did not set ERROR.CMD")
    model, errors = await check_loaded(env, fuse, array, collars=[], label="power-on: ")
    failures += errors
    fuse_env.cover_event("busy_refused")

    # nothing to program
    await clear_errors(env)
    cycles, mark = await fuse.command("FUSE_PROG")
    print("FUSE_PROG_NOTHING cycles=%d" % cycles)
    if fuse.pulses_since(mark) or (await env.read(REG["ERROR"])):
        failures.append("FUSE_PROG with nothing to program: %d pulses, ERROR %#x" % (
            len(fuse.pulses_since(mark)), await env.read(REG["ERROR"])))
    if not (await env.read(REG["IRQ"])) & IRQ_DONE:
        failures.append("IRQ.DONE not set by FUSE_PROG with nothing to program")
    if cycles > 4 * env.nc + 64:
        failures.append("FUSE_PROG with nothing to program took %d cycles" % cycles)
    fuse_env.cover_event("prog_nothing")

    # commands and idle-only writes while FUSE_PROG runs
    await fuse.write_word(6, fresh_word(rows=[(0, 40), (3, 2)], cols=[(1, 31)]))
    before = await fuse.file()
    result = fuse_model.program(before, array, model.next, env.descs, records=fuse.records)
    await clear_errors(env)
    mark = fuse.mark()
    await env.command("FUSE_PROG")
    await ClockCycles(dut.clk, 40)
    for opcode in ("FUSE_SENSE", "FUSE_PROG", "TEST", "REPAIR", "LOAD"):
        await env.command(opcode)
        hmb_env.cover_command(OPC[opcode], True)
    await env.write(REG["BUDGET"], 5, error=True)
    await env.write(REG["RRF_CMD"], 1, error=True)
    if not (await env.status()) & ST_BUSY:
        failures.append("FUSE_PROG ended before the busy checks")
    await env.wait_idle()
    errors = program_errors(result, fuse.pulses_since(mark), fuse.senses_since(mark))
    failures += ["FUSE_PROG with refused commands: %s" % e for e in errors]
    failures += file_errors(await fuse.file(), result.words, "busy: ")
    if fuse.done_falls_since(mark):
        failures.append("a refused command started a chain load")
    error = await env.read(REG["ERROR"])
    if error & (ERR_CMD | ERR_FUSE) != ERR_CMD:
        failures.append("ERROR %#x after commands while busy" % error)
    if await env.read(REG["BUDGET"]) != 0xFFF:
        failures.append("BUDGET written while busy")

    # FUSE_SENSE and FUSE_PROG refused while TEST runs
    await clear_errors(env)
    await env.load_program(program_of("march_c"))
    await env.enable([7])
    mark = fuse.mark()
    await env.command("TEST")
    await ClockCycles(dut.clk, 30)
    await env.command("FUSE_SENSE")
    await env.command("FUSE_PROG")
    await env.write(REG["CMD"], OPC["ABORT"])
    await env.wait_idle()
    if fuse.senses_since(mark) or fuse.pulses_since(mark):
        failures.append("fuse commands during TEST reached the macro")
    if not (await env.read(REG["ERROR"])) & ERR_CMD:
        failures.append("fuse commands during TEST did not set ERROR.CMD")
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_nothing_and_busy")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_abort(dut):
    """ABORT in FUSE_PROG ends after the record in progress; ABORT does not
    stop FUSE_SENSE."""
    rng = random.Random(8)
    env, fuse = await fuse_powered(dut)
    array = fuse_env.random_records(env.descs, 60, rng)
    await fuse.reset_with(array)
    await env.power_on()
    _, failures = await check_loaded(env, fuse, array, collars=[], label="power-on: ")
    nxt, _ = await fuse.status()

    await fuse.write_word(6, fresh_word(rows=[(0, 40), (1, 41)], cols=[(0, 5)]))
    before = await fuse.file()
    result = fuse_model.program(before, array, nxt, env.descs, abort_after=1,
                                records=fuse.records)
    await clear_errors(env)
    mark = fuse.mark()
    await env.command("FUSE_PROG")
    while len(fuse.pulses_since(mark)) < 2:
        await RisingEdge(dut.clk)
    await env.command("ABORT")
    hmb_env.cover_command(OPC["ABORT"], True)
    await env.wait_idle()
    fuse_env.cover_event("abort_prog")
    errors = program_errors(result, fuse.pulses_since(mark), fuse.senses_since(mark))
    failures += ["ABORT in FUSE_PROG: %s" % e for e in errors]
    failures += file_errors(await fuse.file(), result.words, "ABORT in FUSE_PROG: ")
    got_next, _ = await fuse.status()
    if got_next != result.next:
        failures.append("NEXT %d after ABORT, model %d" % (got_next, result.next))
    if (await env.read(REG["ERROR"])) & (ERR_CMD | ERR_FUSE):
        failures.append("ERROR %#x after ABORT in FUSE_PROG" % await env.read(REG["ERROR"]))

    # FUSE_SENSE runs to its end
    array = await fuse.array()
    before = await fuse.file()
    model = fuse_model.sense(array, env.descs, words=before, records=fuse.records)
    await clear_errors(env)
    mark = fuse.mark()
    await env.command("FUSE_SENSE")
    await wait_reads(fuse, mark, 20)
    await env.command("ABORT")
    await env.wait_idle()
    fuse_env.cover_event("abort_sense")
    if len(fuse.reads_since(mark)) != model.reads:
        failures.append("FUSE_SENSE with ABORT read %d records, model %d" % (
            len(fuse.reads_since(mark)), model.reads))
    _, errors = await check_loaded(env, fuse, array, collars=[6], words=before,
                                   label="ABORT in FUSE_SENSE: ")
    failures += errors
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_abort")


# =============================================================================
# Power-on with fuses on the load build
# =============================================================================
LOAD_BUDGET = 5000


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def fuse_power_on_load(dut):
    """A record for every collar; cycles from the last sensed record to
    repair_done."""
    rng = random.Random(21)
    env, fuse = await fuse_powered(dut, build="load")
    assert env.nc == 256
    array = {}
    for cid, desc in enumerate(env.descs):
        if rng.randrange(2):
            array[cid] = record(cid, ROW, rng.randrange(desc.spare_rows),
                                rng.randrange(desc.rows))
        else:
            array[cid] = record(cid, COLUMN, rng.randrange(desc.spare_cols),
                                rng.randrange(desc.width))
    mark = fuse.mark()
    await fuse.reset_with(array)
    await env.power_on(limit=60000)
    reads = fuse.reads_since(mark)
    rise = fuse.last_rise()
    assert reads and rise is not None, "no fuse read or repair_done rise seen"
    last_read = reads[-1][0]
    cycles = rise - last_read
    env.log.info("power-on: %d records sensed, last at cycle %d, repair_done at %d",
                 len(reads), last_read, rise)
    print("FUSE_POWER_ON cycles=%d" % cycles)
    failures = []
    model = fuse_model.sense(array, env.descs, records=fuse.records)
    if len(reads) != model.reads:
        senses = fuse.senses_since(mark)
        failures.append("%d records sensed, model %d; senses (cycle, record) %r ... %r" % (
            len(reads), model.reads, senses[:3], senses[-3:]))
    if cycles > LOAD_BUDGET:
        failures.append("repair_done %d cycles after the last sensed record, budget %d" % (
            cycles, LOAD_BUDGET))
    probe = [0, 1, 2, 3, 100, 254, 255]
    got = await fuse.file(probe)
    failures += file_errors(got, {cid: model.words[cid] for cid in probe})
    nxt, bad = await fuse.status()
    if (nxt, bad) != (model.next, model.bad):
        failures.append("FUSE_STATUS NEXT %d BAD %d, model %d %d" % (
            nxt, bad, model.next, model.bad))
    failures += await hmb_env.image_errors(env, model.words)
    for cid in probe:
        repair = expected_repair(env.descs[cid], model.words[cid])
        failures += await fuse_env.check_port_remap(env, cid, repair, writes=2)
    fuse_env.cover_event("sense_power_on")
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_power_on_load")


# =============================================================================
# FUSE_EN = 0
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fuse_absent(dut):
    """No fuse controller: ports inactive, fuse commands refused, FUSE_STATUS zero."""
    rng = random.Random(2)
    descs = hmb_env.build_table("test")[1]
    array = fuse_env.random_records(descs, 20, rng)
    env, fuse = await fuse_powered(dut, array)
    failures = []
    config = await env.read(REG["CONFIG"])
    if (config >> 17) & 1:
        failures.append("CONFIG.FUSE_EN set, CONFIG %#x" % config)
    if await env.read(fuse_env.FUSE_STATUS):
        failures.append("FUSE_STATUS %#x" % await env.read(fuse_env.FUSE_STATUS))
    got = await fuse.file()
    for cid, word in got.items():
        if any(word.fields) or word.flags:
            failures.append("collar %d word %r loaded without a fuse controller" % (
                cid, word.fields))
    failures += await hmb_env.image_errors(env, fuse_model.empty_file(env.descs), words=got)
    await fuse.write_word(6, fresh_word(rows=[(0, 40)]))
    for opcode in ("FUSE_SENSE", "FUSE_PROG"):
        await clear_errors(env)
        await env.command(opcode)
        hmb_env.cover_command(OPC[opcode], False)
        await ClockCycles(dut.clk, 8)
        status = await env.status()
        error = await env.read(REG["ERROR"])
        if status & ST_BUSY or error != ERR_CMD:
            failures.append("%s: STATUS %#x ERROR %#x, expected ERROR.CMD only" % (
                opcode, status, error))
    program = program_of("march_c")
    got = await run_status(env, "TEST", [0, 2], program)
    if got != {0: PASS, 2: PASS}:
        failures.append("TEST gave %r" % got)
    if fuse.port_active:
        failures.append("eFuse port active in %d cycles, first at %d" % (
            len(fuse.port_active), fuse.port_active[0]))
    fuse_env.cover_event("option_absent")
    assert not failures, "\n".join(failures)
    await final_checks(env, fuse)
    hmb_env.export_coverage("fuse_absent")


# =============================================================================
# Model checks (no simulator)
# =============================================================================
def test_fuse_record_format():
    descs = hmb_env.build_table("test")[1]
    word = record(3, COLUMN, 2, 0x8F)
    assert word >> 31 == 1 and (word >> 23) & 0xFF == 3 and (word >> 22) & 1 == 1
    assert (word >> 20) & 3 == 2 and (word >> 6) & 0x3FFF == 0x8F
    # bit 5 clear, bits 4:0 the number of 0 bits among bits 31:6
    zeros = sum(1 for b in range(6, 32) if not (word >> b) & 1)
    assert (word >> 5) & 1 == 0 and word & 0x1F == zeros
    assert fuse_model.decode(word) == fuse_model.Record(3, COLUMN, 2, 0x8F)
    assert fuse_model.classify(word, descs) == "valid"
    assert fuse_model.classify(0, descs) == "blank"
    for bit in range(32):
        assert fuse_model.classify(word ^ (1 << bit), descs) == "bad"
    assert fuse_model.classify(record(2, ROW, 2, 1), descs) == "bad"

    # an address beyond the memory makes the record bad
    rows, width = descs[13].rows, descs[13].width
    assert fuse_model.classify(record(13, ROW, 3, rows - 1), descs) == "valid"
    assert fuse_model.classify(record(13, ROW, 3, rows), descs) == "bad"
    assert fuse_model.classify(record(13, COLUMN, 0, width - 1), descs) == "valid"
    assert fuse_model.classify(record(13, COLUMN, 0, width), descs) == "bad"
    assert fuse_model.program_order(word)[0] == 31
    assert fuse_model.program_order(word)[1:] == sorted(
        b for b in range(31) if (word >> b) & 1)


def test_fuse_sense_and_program():
    descs = hmb_env.build_table("test")[1]
    array = {0: record(0, ROW, 0, 3), 1: 5, 2: record(0, ROW, 0, 4), 4: record(1, ROW, 0, 1)}
    model = fuse_model.sense(array, descs)
    assert (model.next, model.bad, model.reads) == (3, 1, 4)
    assert model.words[0].spares[0] == fuse_model.Spare(True, True, False, 4)
    assert not model.words[1].spares[0].valid
    words = dict(model.words)
    words[2] = fresh_word(rows=[(1, 7)], cols=[(0, 3)])
    result = fuse_model.program(words, array, 3, descs, stuck={4: 0})
    assert [i for i, _ in result.written] == [3, 4] and result.error
    result = fuse_model.program(words, {k: v for k, v in array.items() if k != 4}, 3, descs)
    assert [i for i, _ in result.written] == [3, 4] and not result.error
    assert result.words[2].spares[1].fused and result.words[2].spares[4].fused
    again = fuse_model.sense(result.array, descs)
    assert [(s.addr, s.fused, s.fresh) for s in again.words[2].spares if s.valid] == \
        [(7, True, False), (3, True, False)]

    # a spare beyond its memory is left valid and unfused
    words = {2: fresh_word(rows=[(0, descs[2].rows), (1, 5)], cols=[(0, descs[2].width)])}
    result = fuse_model.program(words, {}, 0, descs)
    assert [fuse_model.decode(word) for _, word in result.written] == \
        [fuse_model.Record(2, ROW, 1, 5)] and not result.error
    assert [(s.valid, s.fused) for s in result.words[2].spares[:2]] == [(True, False), (True, True)]
    assert (result.words[2].spares[4].valid, result.words[2].spares[4].fused) == (True, False)


def test_fuse_chain_image():
    descs = hmb_env.build_table("test")[1]
    desc = descs[2]
    word = fresh_word(rows=[(1, 0x13)], cols=[(0, 0x1F)])
    image = fuse_model.chain_image(desc, word)
    row_bits, io_bits = desc.row_bits, desc.io_bits
    want = (1 | 0x13 << 1) << (1 + row_bits)
    want |= (1 | 0x1F << 1) << (2 * (1 + row_bits))
    assert image == want
    repair = fuse_model.image_repair(desc, image)
    assert repair.rows == {1: 0x13} and repair.cols == {0: 0x1F}


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "fuse_field_repair",
    "fuse_field_on_fused_row",
    "fuse_three_rounds",
    "fuse_reset_sense",
    "fuse_reset_prog",
    "fuse_array_full",
    "fuse_verify_mismatch",
    "fuse_bad_records",
    "fuse_bad_address",
    "fuse_nothing_and_busy",
    "fuse_abort",
]

SOURCES = ["dv/tb/hmb_tb_pkg.sv", "dv/tb/hmb_sram_model.sv", "dv/tb/hmb_efuse_model.sv",
           "dv/tb/hmb_tb_top.sv"]

# HMB_SVA=0 leaves the assertion checkers out, for diagnosis only
SVA = os.environ.get("HMB_SVA", "1") != "0"
SUFFIX = "" if SVA else "_nosva"
CHECKERS = ["rtl/hmb_sva.f"] if SVA else []

# The test build is the one test_top.py uses, so both share one simulator.
BUILDS = {
    "test": ("top_test" + SUFFIX, ["rtl/hmb_test.f"] + CHECKERS, {}),
    "load": ("top_load" + SUFFIX, ["rtl/hmb_load.f"] + CHECKERS, {"WITH_SRAM": 0}),
    "options_off": ("top_options_off" + SUFFIX, ["rtl/hmb_test.f"] + CHECKERS,
                    {"FAIL_LOG_EN": 0, "FUSE_EN": 0, "TAP_EN": 0}),
}


def build(key):
    name, file_lists, parameters = BUILDS[key]
    hmb_env.sim_build(name, "hmb_tb_top", SOURCES, file_lists, parameters)
    return name


@pytest.fixture(scope="module")
def results(request):
    """Build once and run the selected tests in parallel simulators."""
    selected = [item.callspec.params["testcase"] for item in request.session.items
                if item.module.__name__ == __name__ and hasattr(item, "callspec")]
    if not selected:
        return {}
    name = build("test")
    seed = int(os.environ.get("HMB_SEED", "1"))
    return hmb_env.sim_run_many(name, "hmb_tb_top", "test_fuse", selected, seed)


def check_result(name, testcase, result):
    total, failed = result
    log = hmb_env.sim_log(name, testcase)
    assert total == 1, "%s did not run\n%s" % (testcase, hmb_env.failure_text(log))
    assert failed == 0, "%s failed\n%s" % (testcase, hmb_env.failure_text(log))


@pytest.mark.parametrize("testcase", TESTS)
def test_fuse(results, testcase):
    check_result(BUILDS["test"][0], testcase, results[testcase])


def test_fuse_power_on_load():
    name = build("load")
    seed = int(os.environ.get("HMB_SEED", "1"))
    check_result(name, "fuse_power_on_load",
                 hmb_env.sim_run(name, "hmb_tb_top", "test_fuse", "fuse_power_on_load", seed))


def test_fuse_absent():
    name = build("options_off")
    seed = int(os.environ.get("HMB_SEED", "1"))
    check_result(name, "fuse_absent",
                 hmb_env.sim_run(name, "hmb_tb_top", "test_fuse", "fuse_absent", seed))
