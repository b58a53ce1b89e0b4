# =============================================================================
# ra.py : reference repair analysis by exhaustive search
# =============================================================================

from dataclasses import dataclass, field
from itertools import combinations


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
# Metrics
# =============================================================================
def repair_rate(repaired, tested):
    return repaired / tested if tested else 1.0


def normalized_repair_rate(repaired, repairable_count):
    return repaired / repairable_count if repairable_count else 1.0
