# =============================================================================
# ra.py : reference repair analysis by exhaustive search
# =============================================================================

from dataclasses import dataclass, field
from itertools import combinations
from typing import NamedTuple


@dataclass
class Solution:
    repairable: bool
    rows: list = field(default_factory=list)
    cols: list = field(default_factory=list)

    @property
    def spares(self):
        return len(self.rows) + len(self.cols) if self.repairable else None


def check_cover(cells, rows, cols):
    """True when every cell (row, IO) lies on a chosen row or column."""
    rows = set(rows)
    cols = set(cols)
    return all(row in rows or col in cols for row, col in cells)


# =============================================================================
# Branch search
# =============================================================================
def solve(cells, spare_rows, spare_cols):
    """Minimum repair of a cell set with at most spare_rows rows and spare_cols IOs.

    Every repair covers the first uncovered cell with its row or its column,
    so branching on that choice visits every minimal repair.
    """
    cells = sorted(set(cells))
    best = [None]

    def branch(rows, cols):
        used = len(rows) + len(cols)
        if best[0] is not None and used >= best[0][0]:
            return
        for row, col in cells:
            if row not in rows and col not in cols:
                break
        else:
            best[0] = (used, sorted(rows), sorted(cols))
            return
        if len(rows) < spare_rows:
            branch(rows | {row}, cols)
        if len(cols) < spare_cols:
            branch(rows, cols | {col})

    branch(frozenset(), frozenset())
    if best[0] is None:
        return Solution(False)
    return Solution(True, best[0][1], best[0][2])


# =============================================================================
# Subset enumeration
# =============================================================================
def solve_by_subsets(cells, spare_rows, spare_cols):
    """Same result as solve() by trying every set of rows; for cross-checks."""
    cells = set(cells)
    faulty_rows = sorted({row for row, _ in cells})
    best = None
    for count in range(min(spare_rows, len(faulty_rows)) + 1):
        for rows in combinations(faulty_rows, count):
            chosen = set(rows)
            cols = sorted({col for row, col in cells if row not in chosen})
            if len(cols) > spare_cols:
                continue
            if best is None or count + len(cols) < len(best[0]) + len(best[1]):
                best = (sorted(rows), cols)
    if best is None:
        return Solution(False)
    return Solution(True, *best)


def repairable(cells, spare_rows, spare_cols):
    return solve(cells, spare_rows, spare_cols).repairable


# =============================================================================
# RA1 early abort
# =============================================================================
STORE_CELLS = 32


class Abort(NamedTuple):
    index: int
    reason: str


def pivots(cells):
    """Pivots of a store: cells that share no row or column with an earlier pivot."""
    rows, cols = set(), set()
    for row, col in cells:
        if row not in rows and col not in cols:
            rows.add(row)
            cols.add(col)
    return len(rows)


def early_abort(fails, spare_rows, spare_cols):
    """First fail word after which RA1 holds the memory irreparable, or None.

    The fail words are taken in arrival order with the must-repair, store and
    pivot rules of RA1. Pivots are counted over the store in store order.
    """
    rows_left, cols_left = spare_rows, spare_cols
    must_rows, must_cols = set(), set()
    store = []
    for index, fail in enumerate(fails):
        row = fail.row
        if row in must_rows:
            continue
        bits = {io for io in range(fail.bits.bit_length())
                if fail.bits >> io & 1 and io not in must_cols}
        if not bits:
            continue

        # row must-repair
        stored_row = [cell for cell in store if cell[0] == row]
        new = sorted(io for io in bits if (row, io) not in store)
        if len(bits) > cols_left or len(stored_row) + len(new) > cols_left:
            if not rows_left:
                return Abort(index, "must-repair row without a spare row")
            rows_left -= 1
            must_rows.add(row)
            store = [cell for cell in store if cell[0] != row]
        else:
            # Column must-repair. A spare column is left here, because with
            # none left every new cell makes its row must-repair above.
            for io in new:
                if sum(1 for cell in store if cell[1] == io) + 1 > rows_left:
                    cols_left -= 1
                    must_cols.add(io)
                    store = [cell for cell in store if cell[1] != io]
            for io in new:
                if io in must_cols:
                    continue
                if len(store) == STORE_CELLS:
                    return Abort(index, "full store")
                store.append((row, io))
        if pivots(store) > rows_left + cols_left:
            return Abort(index, "%d pivots, %d spares left" % (pivots(store),
                                                              rows_left + cols_left))
    return None


# =============================================================================
# Metrics
# =============================================================================
def repair_rate(repaired, tested):
    return repaired / tested if tested else 1.0


def normalized_repair_rate(repaired, repairable_count):
    return repaired / repairable_count if repairable_count else 1.0
