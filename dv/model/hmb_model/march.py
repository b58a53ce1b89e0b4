# =============================================================================
# march.py : march program expansion to the exact operation list
# =============================================================================

from typing import NamedTuple

from .microcode import (BG_CHECKER, BG_COL_STRIPE, BG_ROW_STRIPE, BG_SOLID,
                        NUM_ELEMS)

# guards against loop_en elements that re-arm each other forever
MAX_OPS_ISSUED = 1 << 26


class Op(NamedTuple):
    cycle: int
    elem: int
    op: int
    loop: int
    addr: int
    row: int
    col: int
    phys_row: int
    phys_col: int
    write: bool
    data: int
    bg: int
    row_par: int
    col_par: int
    expected: int


# =============================================================================
# Backgrounds
# =============================================================================
def bg_bit(bg, bit, row_par, col_par, mux_log2):
    stripe = bit & 1 if mux_log2 == 0 else col_par
    if bg == BG_SOLID:
        return 0
    if bg == BG_CHECKER:
        return row_par ^ stripe
    if bg == BG_ROW_STRIPE:
        return row_par
    return stripe


def expected_word(data, bg, row_par, col_par, width, mux_log2):
    word = 0
    for bit in range(width):
        word |= (data ^ bg_bit(bg, bit, row_par, col_par, mux_log2)) << bit
    return word


def _pattern_table(desc):
    table = {}
    for data in (0, 1):
        for bg in (BG_SOLID, BG_CHECKER, BG_ROW_STRIPE, BG_COL_STRIPE):
            for row_par in (0, 1):
                for col_par in (0, 1):
                    table[data, bg, row_par, col_par] = expected_word(
                        data, bg, row_par, col_par, desc.width, desc.mux_log2)
    return table


# =============================================================================
# Address order
# =============================================================================
def address_order(desc, down=False, col_fast=False):
    """Physical (row, column-mux position) pairs in visiting order."""
    if col_fast:
        order = [(row, col) for row in range(desc.rows) for col in range(desc.mux)]
    else:
        order = [(row, col) for col in range(desc.mux) for row in range(desc.rows)]
    if down:
        order.reverse()
    return order


# =============================================================================
# Expansion
# =============================================================================
def element_sequence(program):
    """Yield (element index, loop counter) in execution order."""
    loop = 0
    index = 0
    while True:
        yield index, loop
        element = program[index]
        if element.loop_en and loop < element.loop_count:
            loop += 1
            index = min(element.loop_to, index)
            continue
        if element.loop_en:
            loop = 0
        if element.last or index == NUM_ELEMS - 1 or index == len(program) - 1:
            return
        index += 1


def expand(program, desc):
    """Return every OP of a program on one memory, in issue order.

    The cycle of an OP counts from the first OP. OPs are consecutive except
    for the cycles of pause elements.
    """
    patterns = _pattern_table(desc)
    orders = {}
    mapped = {}
    for row in range(desc.rows):
        for col in range(desc.mux):
            lrow = desc.logical_row(row)
            lcol = desc.logical_col(col)
            mapped[row, col] = (lrow, lcol, desc.address(lrow, lcol))

    ops = []
    append = ops.append
    make = tuple.__new__
    cycle = -1
    gap = 0
    for index, loop in element_sequence(program):
        element = program[index]
        if element.pause:
            if ops:
                gap += element.pause_length
            continue

        key = (element.down, element.col_fast)
        if key not in orders:
            orders[key] = address_order(desc, *key)
        steps = [(number, name[0] == "w", int(name[1])) for number, name in enumerate(element.ops)]
        bg = element.bg
        for row, col in orders[key]:
            lrow, lcol, addr = mapped[row, col]
            row_par = row & 1
            col_par = col & 1
            for number, write, data in steps:
                cycle += 1 + gap
                gap = 0
                append(make(Op, (cycle, index, number, loop, addr, lrow, lcol, row, col, write,
                                 data, bg, row_par, col_par,
                                 patterns[data, bg, row_par, col_par])))
        if len(ops) > MAX_OPS_ISSUED:
            raise RuntimeError("program does not terminate")
    return ops


def op_count(program, desc):
    """Number of OPs without building the list."""
    count = 0
    for index, _ in element_sequence(program):
        element = program[index]
        if not element.pause:
            count += len(element.ops) * desc.words
        if count > MAX_OPS_ISSUED:
            raise RuntimeError("program does not terminate")
    return count


def pause_cycles(program):
    return sum(program[index].pause_length
               for index, _ in element_sequence(program) if program[index].pause)
