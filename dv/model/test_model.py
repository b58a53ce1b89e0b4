# =============================================================================
# test_model.py : unit tests of the reference model
# =============================================================================

import itertools
import random
import zlib

import pytest

from hmb_model import Descriptor, descriptor, expand, load_program, op_count, parse
from hmb_model import chain, fuse
from hmb_model.fuse import Record
from hmb_model.march import address_order, expected_word
from hmb_model.memory import Fail, FaultyMemory, Repair, failing_cells
from hmb_model.microcode import (ALGORITHMS, CASES, OPS_PER_WORD, Element, build_image,
                                 decode, decode_program, encode, encode_program,
                                 image_text, load_image)
from hmb_model.ra import (check_cover, early_abort, normalized_repair_rate, repair_rate,
                          solve, solve_by_subsets)
from hmb_model.rounds import (REPAIR_ROUNDS, aborted_file, allocate, free_spares,
                              repair_rounds, spares_left)
from hmb_model.workload import ALPHA, BETA, fault_maps, polya_pmf

SMALL = Descriptor(rows=5, mux_log2=1, width=4)
FLAT = Descriptor(rows=8, mux_log2=0, width=8)

# geometries of test build collars 0 and 2
SHORT = Descriptor(rows=16, mux_log2=0, width=8)
NARROW = Descriptor(rows=20, mux_log2=2, width=32, spare_rows=2, spare_cols=2)


# =============================================================================
# Microcode
# =============================================================================
def test_encode_known_words():
    assert encode(Element(ops=("r0", "w1"))) == (0x00010202, 0)
    assert encode(Element(ops=("r1", "w0"), down=True)) == (0x00010102, 0x1)
    element = Element(ops=("w0",), col_fast=True, bg=2, loop_en=True, loop_to=3,
                      loop_count=7, last=True)
    assert encode(element) == (0x1, 0x2 | 2 << 2 | 1 << 4 | 1 << 6 | 3 << 7 | 7 << 16)
    assert encode(Element(pause=True, pause_length=0x12345678)) == (0x12345678, 1 << 5)


def test_encode_decode_round_trip():
    rng = random.Random(1)
    for _ in range(500):
        ops = tuple(rng.choice(("r0", "r1", "w0", "w1")) for _ in range(rng.randint(1, 8)))
        element = Element(ops=ops, down=rng.random() < 0.5, col_fast=rng.random() < 0.5,
                          bg=rng.randrange(4), last=rng.random() < 0.5,
                          loop_en=rng.random() < 0.5, loop_to=rng.randrange(16),
                          loop_count=rng.randrange(256))
        assert decode(*encode(element)) == element


def test_parse_spacing_and_modifiers():
    program = parse("{ any (w0) ; col bg=checker up (r0, w1) ; down(r1,w0) }")
    assert [element.ops for element in program] == [("w0",), ("r0", "w1"), ("r1", "w0")]
    assert program[1].col_fast and program[1].bg == 1 and program[2].down and program[2].last


def test_program_stops_at_last():
    words = encode_program(parse("{any(w0); up(r0)}"))
    assert len(words) == 16 and words[2:] == [(0, 0)] * 14
    assert len(decode_program(words)) == 2


@pytest.mark.parametrize("key", sorted(ALGORITHMS))
def test_image_files_match_table(key):
    path = CASES / (key + ".json")
    assert path.read_text() == image_text(build_image(key))
    image = load_image(key)
    assert image.name == ALGORITHMS[key][0]
    assert image.program == parse(image.notation)


# =============================================================================
# March expansion
# =============================================================================
@pytest.mark.parametrize("key", sorted(ALGORITHMS))
@pytest.mark.parametrize("collar", [0, 1, 2, 4, 8, 13])
def test_op_counts(key, collar):
    desc = descriptor(collar)
    ops = expand(load_program(key), desc)
    assert len(ops) == OPS_PER_WORD[key] * desc.words == op_count(load_program(key), desc)
    assert [op.cycle for op in ops] == list(range(len(ops)))


def test_row_fast_and_column_fast_order():
    assert address_order(SMALL)[:6] == [(0, 0), (1, 0), (2, 0), (3, 0), (4, 0), (0, 1)]
    assert address_order(SMALL, col_fast=True)[:4] == [(0, 0), (0, 1), (1, 0), (1, 1)]
    assert address_order(SMALL, down=True) == address_order(SMALL)[::-1]
    assert address_order(SMALL, down=True, col_fast=True)[0] == (4, 1)


def test_ops_per_address_before_moving_on():
    ops = expand(parse("{down(r0,w1,r1)}"), SMALL)
    assert [(op.phys_row, op.phys_col, op.op) for op in ops[:4]] == [
        (4, 1, 0), (4, 1, 1), (4, 1, 2), (3, 1, 0)]
    assert [op.write for op in ops[:3]] == [False, True, False]


@pytest.mark.parametrize("collar", range(16))
def test_scrambling_is_a_permutation(collar):
    desc = descriptor(collar)
    ops = expand(parse("{up(w0)}"), desc)
    assert sorted(op.addr for op in ops) == list(range(desc.words))
    for op in ops:
        assert op.row == desc.logical_row(op.phys_row) and op.row < desc.rows
        assert op.addr == (op.row << desc.mux_log2) | (op.phys_col ^ desc.col_mask)


def test_row_twist_by_hand():
    desc = Descriptor(rows=12, mux_log2=1, width=16, row_mask=3, col_mask=1, row_twist=1)
    ops = expand(parse("{up(w0)}"), desc)
    assert [op.row for op in ops[:4]] == [3, 2, 0, 1]
    assert [op.addr for op in ops[:4]] == [7, 5, 1, 3]


def test_backgrounds():
    assert expected_word(0, 1, 0, 0, 8, 0) == 0xAA
    assert expected_word(0, 1, 1, 0, 8, 0) == 0x55
    assert expected_word(1, 1, 0, 0, 8, 0) == 0x55
    assert expected_word(0, 1, 0, 1, 8, 2) == 0xFF
    assert expected_word(0, 1, 1, 1, 8, 2) == 0x00
    assert expected_word(0, 2, 1, 0, 8, 0) == 0xFF
    assert expected_word(0, 3, 0, 0, 8, 0) == 0xAA
    assert expected_word(1, 3, 0, 1, 4, 1) == 0x0
    assert expected_word(1, 0, 1, 1, 4, 1) == 0xF
    ops = expand(parse("{bg=checker up(w0)}"), FLAT)
    assert [op.expected for op in ops[:2]] == [0xAA, 0x55]


def test_pause_gap_and_loops():
    program = parse("{up(w0); pause(10); pause(5); up(r0)}")
    ops = expand(program, FLAT)
    assert ops[7].cycle == 7 and ops[8].cycle == 8 + 15 and ops[-1].cycle == 15 + 15
    assert expand(parse("{pause(7); up(w0); pause(3)}"), FLAT)[0].cycle == 0

    program = parse("{any(w0); up(r0,w1); down(r1,w0)}")
    program[2].loop_en = True
    program[2].loop_to = 1
    program[2].loop_count = 2
    ops = expand(program, FLAT)
    assert len(ops) == 8 + 3 * 32
    assert [op.loop for op in ops[8::16]] == [0, 0, 1, 1, 2, 2]
    assert [op.elem for op in ops[8::16]] == [1, 2, 1, 2, 1, 2]


def test_loop_to_above_element_is_clamped():
    program = parse("{up(w0); up(r0)}")
    program[1].loop_en = True
    program[1].loop_to = 9
    program[1].loop_count = 1
    ops = expand(program, FLAT)
    assert [op.elem for op in ops[::8]] == [0, 1, 1]


# =============================================================================
# Faulty memory
# =============================================================================
MARCH_C = "march_c"


def run(faults, repair=None, desc=FLAT, key=MARCH_C):
    return FaultyMemory(desc, faults).run(load_program(key), repair)


def test_fault_free_memory_passes():
    for key in ALGORITHMS:
        assert run([], key=key) == []


def test_stuck_at_fails_by_hand():
    fails = run([dict(kind="SA0", index=3, bit=5)])
    assert [(f.addr, f.elem, f.op, f.bits) for f in fails] == [(3, 2, 0, 0x20), (3, 5, 0, 0x20)]
    fails = run([dict(kind="SA1", index=6, bit=0)])
    assert [(f.elem, f.op) for f in fails] == [(1, 0), (3, 0), (4, 0), (6, 0)]


def test_transition_faults():
    assert [(f.elem, f.op) for f in run([dict(kind="TF_UP", index=2, bit=1)])] == [(2, 0), (5, 0)]
    assert [(f.elem, f.op) for f in run([dict(kind="TF_DOWN", index=2, bit=1)])] == [
        (3, 0), (4, 0), (6, 0)]


def test_coupling_faults():
    # the aggressor at 2 rises in elements 1 and 4, each time before the victim is read
    fails = run([dict(kind="CF_INV", index=5, bit=0, aggressor_index=2, aggressor_bit=3,
                      trigger="up")])
    assert [(f.addr, f.elem, f.op) for f in fails] == [(5, 1, 0), (5, 5, 0)]
    fails = run([dict(kind="CF_ID", index=1, bit=7, aggressor_index=6, aggressor_bit=7,
                      trigger="down", value=1)])
    assert [(f.addr, f.elem) for f in fails] == [(1, 3), (1, 4)]


def test_address_decoder_fault():
    fails = run([dict(kind="AF_MAP", index=4, target=6)])
    assert {f.addr for f in fails} == {4, 6}
    assert failing_cells(fails) == {(row, io) for row in (4, 6) for io in range(8)}


def test_row_and_column_repair():
    faults = [dict(kind="SA0", index=3, bit=5), dict(kind="SA1", index=7, bit=1)]
    assert run(faults, Repair.of(rows=[3, 7])) == []
    assert run(faults, Repair.of(cols=[5, 1])) == []
    assert failing_cells(run(faults, Repair.of(rows=[3]))) == {(7, 1)}


def test_higher_spare_index_wins():
    faults = [dict(kind="SA1", space="SPARE_ROW", index=0, bit=2)]
    assert run(faults, Repair.of(rows=[4])) != []
    assert run(faults, Repair(rows={0: 4, 1: 4})) == []
    faults = [dict(kind="SA0", space="SPARE_IO", index=3, bit=0),
              dict(kind="SA0", index=3, bit=6)]
    assert failing_cells(run(faults, Repair(cols={0: 6}))) == {(3, 6)}
    assert run(faults, Repair(cols={0: 6, 2: 6})) == []


def test_spare_row_faults_by_column_mux_position():
    faults = [dict(kind="SA1", space="SPARE_ROW", index=1 * 2 + 1, bit=3)]
    fails = run(faults, Repair(rows={1: 2}), desc=SMALL)
    assert {(f.addr, f.row, f.col) for f in fails} == {(5, 2, 1)}


def test_spare_io_in_spare_row():
    faults = [dict(kind="SA1", space="SPARE_ROW", index=0, bit=FLAT.width + 1),
              dict(kind="SA1", index=5, bit=2)]
    assert failing_cells(run(faults, Repair(rows={0: 5}))) == set()
    assert failing_cells(run(faults, Repair(rows={0: 5}, cols={1: 2}))) == {(5, 2)}


# =============================================================================
# Repair analysis
# =============================================================================
def test_textbook_cases():
    solution = solve([(0, 3), (1, 3), (5, 7)], 1, 1)
    assert solution.repairable and solution.rows == [5] and solution.cols == [3]
    assert not solve([(0, 0), (1, 1), (2, 2)], 1, 1).repairable
    assert solve([(0, 0), (1, 1), (2, 2)], 2, 1).spares == 3
    assert solve([], 0, 0).spares == 0
    cells = [(4, io) for io in range(5)] + [(9, 1)]
    assert solve(cells, 1, 4).spares == 2 and solve(cells, 1, 4).rows == [4]
    assert not solve(cells, 0, 4).repairable
    cross = [(r, 2) for r in range(6)] + [(3, c) for c in range(6)]
    assert solve(cross, 1, 1).spares == 2


def test_check_cover():
    assert check_cover([(0, 3), (1, 3), (5, 7)], [5], [3])
    assert not check_cover([(0, 3), (1, 3), (5, 7)], [0, 1], [])


def test_search_methods_agree():
    rng = random.Random(5)
    for _ in range(400):
        cells = {(rng.randrange(8), rng.randrange(8)) for _ in range(rng.randint(0, 14))}
        spare_rows, spare_cols = rng.randint(0, 4), rng.randint(0, 4)
        first = solve(cells, spare_rows, spare_cols)
        second = solve_by_subsets(cells, spare_rows, spare_cols)
        assert first.repairable == second.repairable
        if first.repairable:
            assert first.spares == second.spares
            assert check_cover(cells, first.rows, first.cols)
            assert len(first.rows) <= spare_rows and len(first.cols) <= spare_cols


def fail_words(*words):
    return [Fail(addr=0, row=row, col=0, elem=1, op=0, loop=0, bits=bits, cycle=k)
            for k, (row, bits) in enumerate(words)]


def test_early_abort_by_hand():
    diagonal = fail_words(*[(k, 1 << k) for k in range(5)])
    assert early_abort(diagonal[:4], 2, 2) is None
    assert early_abort(diagonal, 2, 2).index == 4
    assert early_abort(diagonal + diagonal, 4, 4) is None

    # a wide word takes the only spare row, a second one has none left
    wide = fail_words((3, 0xF), (3, 0xF), (7, 0xF0), (9, 1))
    assert early_abort(wide[:2], 1, 3) is None
    found = early_abort(wide, 1, 3)
    assert found.index == 2 and "row" in found.reason

    # one IO on three rows takes the spare column, and every later cell then
    # makes its row must-repair until the spare rows run out
    column = fail_words((1, 4), (2, 4), (3, 4), (1, 8), (2, 8), (3, 8))
    assert early_abort(column[:5], 2, 1) is None
    found = early_abort(column, 2, 1)
    assert found.index == 5 and "row" in found.reason

    # cells dropped on a must-repair line are not counted again
    assert early_abort(fail_words((1, 4), (2, 4), (3, 4), (4, 4), (5, 4)), 2, 1) is None

    # 32 cells fill the store, and the 33rd new cell finds it full
    block = fail_words(*[(row, sum(1 << ((row + k) % 8) for k in range(4)))
                         for row in range(8)])
    assert early_abort(block, 4, 4) is None
    found = early_abort(block + fail_words((8, 1 << 8)), 4, 4)
    assert found.index == 8 and found.reason == "full store"


def test_early_abort_is_irreparable():
    rng = random.Random(9)
    aborts = 0
    for _ in range(400):
        words = [(rng.randrange(8), rng.randrange(1, 1 << 8) & rng.randrange(1, 1 << 8))
                 for _ in range(rng.randint(1, 14))]
        words = [(row, bits) for row, bits in words if bits]
        spare_rows, spare_cols = rng.randint(0, 4), rng.randint(0, 4)
        fails = fail_words(*words)
        found = early_abort(fails, spare_rows, spare_cols)
        if found is None or found.reason == "full store":
            continue
        aborts += 1
        cells = failing_cells(fails[:found.index + 1])
        assert not solve(cells, spare_rows, spare_cols).repairable, (words, found)
    assert aborts > 50


# =============================================================================
# Repair rounds
# =============================================================================
def spare_row_chain(count):
    """A must-repair row whose first count spare rows are faulty."""
    faults = [dict(kind="SA1", index=5, bit=bit) for bit in range(5)]
    faults += [dict(kind="SA0", space="SPARE_ROW", index=i, bit=i + 1) for i in range(count)]
    return faults


def test_rounds_pass_and_one_round():
    program = load_program("march_c")
    assert repair_rounds(FLAT, program, []).status == "PASS"
    outcome = repair_rounds(FLAT, program, [dict(kind="SA0", index=3, bit=6)])
    assert outcome.status == "REPAIRED" and len(outcome.rounds) == 2
    assert outcome.repair == Repair(rows={0: 3})
    assert outcome.rounds[0].added == Repair(rows={0: 3}) and not outcome.rounds[1].fails


def test_rounds_faulty_spare_rows():
    program = load_program("march_c")
    for count in range(REPAIR_ROUNDS):
        outcome = repair_rounds(FLAT, program, spare_row_chain(count))
        assert outcome.status == "REPAIRED" and len(outcome.rounds) == count + 2
        assert outcome.repair == Repair(rows={i: 5 for i in range(count + 1)})
        for number, step in enumerate(outcome.rounds[1:-1]):
            assert step.cells == {(5, number + 1)}
            assert step.added == Repair(rows={number + 1: 5})
    outcome = repair_rounds(FLAT, program, spare_row_chain(REPAIR_ROUNDS))
    assert outcome.status == "IRREPARABLE" and len(outcome.rounds) == REPAIR_ROUNDS + 1
    assert outcome.rounds[-1].cells == {(5, REPAIR_ROUNDS)}


def test_rounds_start_from_valid_spares():
    # Row spare 1 and column spare 1 are valid, so the must-repair row takes
    # row spare 2, and the retest that fails on spare row 2 takes row spare 3.
    program = load_program("march_c")
    faults = [dict(kind="SA1", index=5, bit=bit) for bit in range(5)]
    faults += [dict(kind="SA0", space="SPARE_ROW", index=2, bit=3),
               dict(kind="SA0", index=1, bit=7)]
    outcome = repair_rounds(FLAT, program, faults, Repair(rows={1: 2}, cols={1: 7}))
    assert outcome.status == "REPAIRED" and len(outcome.rounds) == 3
    assert outcome.rounds[0].cells == {(5, io) for io in range(5)}
    assert outcome.rounds[0].added == Repair(rows={2: 5})
    assert outcome.rounds[1].cells == {(5, 3)}
    assert outcome.rounds[1].added == Repair(rows={3: 5})
    assert outcome.repair == Repair(rows={1: 2, 2: 5, 3: 5}, cols={1: 7})
    assert not repair_rounds(FLAT, program, spare_row_chain(0),
                             Repair(rows={i: i for i in range(4)})).rounds[0].solution.repairable


# =============================================================================
# Spare order
# =============================================================================
def test_free_spares_above_highest_valid():
    assert free_spares(4, {}) == [0, 1, 2, 3]
    assert free_spares(4, {0: 9}) == [1, 2, 3]
    assert free_spares(4, {1: 9}) == [2, 3]
    assert free_spares(4, {0: 1, 2: 5}) == [3]
    assert free_spares(4, {3: 4}) == []
    assert free_spares(0, {}) == []

    # fields at or above the descriptor's count are not looked at
    assert free_spares(2, {2: 18, 3: 19}) == [0, 1]
    assert spares_left(NARROW, Repair(rows={2: 18, 3: 19}, cols={2: 30, 3: 31})) == (
        [0, 1], [0, 1])
    assert spares_left(SHORT, Repair(rows={1: 15}, cols={0: 7})) == ([2, 3], [1, 2, 3])
    assert spares_left(SHORT, None) == ([0, 1, 2, 3], [0, 1, 2, 3])


def test_allocate_right_above_highest_valid():
    after, added = allocate(SHORT, Repair(rows={1: 15}, cols={0: 7}), [3], [2])
    assert added == Repair(rows={2: 3}, cols={1: 2})
    assert after == Repair(rows={1: 15, 2: 3}, cols={0: 7, 1: 2})
    after, added = allocate(SHORT, Repair(rows={0: 6, 1: 9}), [11, 4], [])
    assert added == Repair(rows={2: 4, 3: 11})


def test_rounds_new_rows_consecutive():
    # two rows of five failing IOs need two row spares, 2 and 3 above row
    # spare 1, and row spare 0 stays free
    program = load_program("march_c")
    faults = [dict(kind="SA1", index=row, bit=bit) for row in (3, 5) for bit in range(5)]
    outcome = repair_rounds(FLAT, program, faults, Repair(rows={1: 6}))
    assert outcome.status == "REPAIRED" and len(outcome.rounds) == 2
    assert outcome.rounds[0].added == Repair(rows={2: 3, 3: 5})
    assert 0 not in outcome.repair.rows


def test_rounds_lines_that_do_not_fit():
    # Row spare 2 and column spare 3 are valid, so one row spare is left and
    # no column spare. Two single cells need two lines, so the memory is
    # irreparable and nothing is written.
    program = load_program("march_c")
    faults = [dict(kind="SA0", index=1, bit=2), dict(kind="SA1", index=4, bit=5)]
    start = Repair(rows={2: 6}, cols={3: 1})
    outcome = repair_rounds(FLAT, program, faults, start)
    assert outcome.status == "IRREPARABLE" and len(outcome.rounds) == 1
    assert outcome.rounds[0].cells == {(1, 2), (4, 5)}
    assert not outcome.rounds[0].solution.repairable
    assert outcome.repair == start and outcome.rounds[0].added == Repair()


def test_rounds_faulty_spare_above_free():
    # Row spare 3 serves row 4 and spare row 3 has IO 0 stuck. No row spare
    # is left above it, so the cell takes column spare 0 and the retest
    # passes, reading IO 0 from spare IO 0 of spare row 3.
    program = load_program("mats_plus")
    faults = [dict(kind="SA1", space="SPARE_ROW", index=3, bit=0)]
    outcome = repair_rounds(SHORT, program, faults, Repair(rows={3: 4}))
    assert outcome.status == "REPAIRED" and len(outcome.rounds) == 2
    assert outcome.rounds[0].cells == {(4, 0)}
    assert outcome.rounds[0].added == Repair(cols={0: 0})
    assert outcome.repair == Repair(rows={3: 4}, cols={0: 0})


# =============================================================================
# ABORT in REPAIR
# =============================================================================
def word_of(fields, flags):
    return fuse.RepairWord.from_registers(fields, flags)


def test_abort_keeps_words_not_written():
    # Row spare 0 on row 5 and column spare 0 on IO 26, both fresh
    # (RRF_DATA 0x00008005, 0, 0x0000801A, 0 and RRF_FLAGS 0x11).
    words = {2: word_of([0x8005, 0, 0, 0, 0x801A, 0, 0, 0], 0x11),
             6: word_of([0xC003, 0x8007, 0, 0, 0, 0, 0, 0x8001], 0x82)}
    after = aborted_file(words, written=set())
    assert after == words
    assert after[2].fields == [0x8005, 0, 0, 0, 0x801A, 0, 0, 0] and after[2].flags == 0x11
    assert after[6].flags == 0x82


def test_abort_drops_fresh_spares_of_written_memories():
    # Collar 2 got row spare 1 on row 12 in this command, beside its two
    # fresh spares from before. Collar 6 was not written and the retest of
    # collar 9 has ended, so both keep their words. Collar 12 keeps the spares whose
    # fresh flag is clear.
    written = word_of([0x8005, 0x800C, 0, 0, 0x801A, 0, 0, 0], 0x13)
    other = word_of([0xC003, 0x8007, 0, 0, 0, 0, 0, 0x8001], 0x82)
    passed = word_of([0x8002, 0, 0, 0, 0, 0, 0, 0], 0x01)
    mixed = word_of([0xC003, 0x8007, 0, 0, 0x8004, 0, 0, 0], 0x02)
    after = aborted_file({2: written, 6: other, 9: passed, 12: mixed},
                         written={2, 9, 12}, ended={9})
    assert after[2].fields == [0] * 8 and after[2].flags == 0
    assert after[6] == other and after[6].flags == 0x82
    assert after[9] == passed and after[9].flags == 0x01
    assert after[12].fields == [0xC003, 0, 0, 0, 0x8004, 0, 0, 0] and after[12].flags == 0


def test_rates():
    assert repair_rate(90, 100) == 0.9
    assert normalized_repair_rate(90, 90) == 1.0


# =============================================================================
# Workload
# =============================================================================
def test_polya_distribution():
    total = sum(polya_pmf(k) for k in range(400))
    mean = sum(k * polya_pmf(k) for k in range(400))
    assert total == pytest.approx(1.0, abs=1e-9)
    assert mean == pytest.approx(ALPHA * BETA, rel=1e-6)
    assert polya_pmf(0) == pytest.approx((1 + BETA) ** -ALPHA)


def test_fault_maps_are_reproducible():
    first = fault_maps(300)
    assert [m.cells for m in first] == [m.cells for m in fault_maps(300)]
    counts = [m.count for m in first]
    assert sum(counts) / len(counts) == pytest.approx(ALPHA * BETA, rel=0.25)
    for fault_map in first:
        assert all(0 <= row < 256 and 0 <= io < 64 for row, io in fault_map.cells)
        for fault in fault_map.faults:
            if fault[0] != "cell":
                assert 2 <= len(fault[2]) <= 8


# =============================================================================
# Fuse records
# =============================================================================
# Every collar takes every field value, so a record is valid or bad by its
# bits alone.
WIDE = [Descriptor(rows=16384, mux_log2=0, width=144)] * 256


def reference_record(collar, kind, index, addr):
    """Record built from its bit string, apart from the model's encoder."""
    upper = "1" + format(collar, "08b") + str(kind) + format(index, "02b") + format(addr, "014b")
    return int(upper + "0" + format(upper.count("0"), "05b"), 2)


def sample_records(count, seed=1812):
    rng = random.Random(seed)
    records = [Record(0, fuse.ROW, 0, 0), Record(255, fuse.COLUMN, 3, 143),
               Record(255, fuse.ROW, 3, 16383), Record(128, fuse.COLUMN, 0, 0)]
    while len(records) < count:
        kind = rng.choice((fuse.ROW, fuse.COLUMN))
        addr = rng.randrange(144 if kind == fuse.COLUMN else 16384)
        records.append(Record(rng.randrange(256), kind, rng.randrange(4), addr))
    return records


def ones(word):
    return [bit for bit in range(fuse.RECORD_BITS) if (word >> bit) & 1]


def test_fuse_record_known_words():
    assert fuse.encode(Record(0, fuse.ROW, 0, 0)) == 0x80000019
    assert fuse.encode(Record(255, fuse.COLUMN, 3, 0x3FFF)) == 0xFFFFFFC0
    assert fuse.encode(Record(0x81, fuse.COLUMN, 2, 5)) == 0xC0E00153
    for record in sample_records(64):
        word = fuse.encode(record)
        assert word == reference_record(record.collar, record.kind, record.index, record.addr)
        assert fuse.decode(word) == record
        assert fuse.classify(word, WIDE) == "valid"


def test_fuse_record_zero_bit_and_count():
    word = fuse.encode(Record(3, fuse.ROW, 1, 77))
    assert fuse.classify(word | 1 << fuse.ZERO_BIT, WIDE) == "bad"
    for delta in (1, 2, 31):
        assert fuse.classify(word ^ (word & 0x1F) ^ ((word + delta) & 0x1F), WIDE) == "bad"
    assert fuse.classify(word & ~(1 << fuse.MARKER_BIT), WIDE) == "bad"
    assert fuse.classify(0, WIDE) == "blank"


def test_fuse_record_cut_in_program_order():
    """A record cut after any number of its pulses reads back bad, and one cut
    before its first pulse reads back blank."""
    for record in sample_records(200):
        word = fuse.encode(record)
        order = fuse.program_order(word)
        assert order[0] == fuse.MARKER_BIT
        assert order[1:] == sorted(order[1:]) and sorted(order) == ones(word)
        assert fuse.classify(0, WIDE) == "blank"
        for done in range(1, len(order)):
            cut = sum(1 << bit for bit in order[:done])
            assert fuse.classify(cut, WIDE) == "bad", (record, done, hex(cut))
        assert fuse.classify(sum(1 << bit for bit in order), WIDE) == "valid"


def test_fuse_record_missing_ones():
    """Every record with one, two or three of its 1s missing reads back bad."""
    for record in sample_records(64, seed=2718):
        word = fuse.encode(record)
        bits = ones(word)
        for size in (1, 2, 3):
            for dropped in itertools.combinations(bits, size):
                weak = word & ~sum(1 << bit for bit in dropped)
                assert fuse.classify(weak, WIDE) == "bad", (record, dropped)


def test_rrf_write_limits():
    desc = Descriptor(rows=12, mux_log2=1, width=20, spare_rows=2, spare_cols=1)
    before = fuse.RepairWord.from_registers([0x8001] + [0] * 7, 0x01)
    valid = 1 << 15
    accepted = [[0] * 8,
                [valid | 11] + [0] * 3 + [valid | 19] + [0] * 3,
                [0, 0, 0, valid | 11, 0, 0, 0, valid | 19],
                [0x7FFF, 0x3FFF, 12, 0x400C] + [20, 0x4014, 0x3FFF, 0x7FFF]]
    refused = [[valid | 12] + [0] * 7,
               [0] * 4 + [valid | 20] + [0] * 3,
               [0, 0, 0, valid | 0x3FFF] + [0] * 4,
               [0] * 7 + [valid | 0x4000 | 24],
               [valid | 11] * 4 + [valid | 19] * 3 + [valid | 20]]
    for fields in accepted:
        word, was_refused = fuse.rrf_write(before, desc, fields, 0xA5)
        assert not was_refused and word.fields == fields and word.flags == 0xA5
    for fields in refused:
        word, was_refused = fuse.rrf_write(before, desc, fields, 0xA5)
        assert was_refused and word == before


def test_chain_crc_matches_zlib():
    rng = random.Random(31)
    for size in (0, 1, 4, 37):
        data = bytes(rng.getrandbits(8) for _ in range(size))
        bits = [bit for byte in data for bit in chain.bits_of(byte, 8)]
        assert chain.crc32(bits) == zlib.crc32(data)


def test_chain_load_returns_old_content():
    """An unbroken load leaves every image in place and returns the old
    content then the header. A link held at the opposite of one bit fails
    the check while that bit still has to leave the tail, and leaves a
    wrong image once it is new content."""
    descs = [descriptor(collar) for collar in range(16)]
    rng = random.Random(47)
    for number in range(chain.CHAINS):
        order = chain.members(descs, number)
        held = {cid: rng.getrandbits(descs[cid].img_len) for cid in range(16)}
        images = {cid: rng.getrandbits(descs[cid].img_len) for cid in range(16)}
        model, passed = chain.load(descs, number, held, images)
        assert passed and model.images() == {cid: images[cid] for cid in order}
        assert model.returned == chain.expected_return(descs, number, held)

        link = order[1]
        passing = sum(descs[cid].img_len for cid in order[:2]) + chain.HEADER_BITS
        for edge, leaves in ((passing - 1, True), (passing, False)):
            probe = chain.Chain(descs, number, held)
            stream = chain.load_stream(descs, number, images)
            for bit in stream[:edge]:
                probe.shift(bit)
            forced = {edge: {link: 1 - probe.output(link)}}
            model, passed = chain.load(descs, number, held, images, forced)
            assert passed != leaves
            wrong = model.images() != {cid: images[cid] for cid in order}
            assert wrong != leaves
