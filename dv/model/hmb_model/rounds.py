# =============================================================================
# rounds.py : repair rounds of one memory in a REPAIR command
# =============================================================================

from dataclasses import dataclass, field

from .fuse import Spare
from .march import expand
from .memory import FaultyMemory, Repair, failing_cells
from .ra import solve

REPAIR_ROUNDS = 3


@dataclass
class Round:
    """One march of a memory, its fails and the repair made from them."""
    repair: Repair
    fails: list
    cells: set
    solution: object = None
    added: Repair = field(default_factory=Repair)


@dataclass
class Outcome:
    status: str
    rounds: list
    repair: Repair


def copy_repair(repair):
    return Repair(dict(repair.rows), dict(repair.cols)) if repair else Repair()


# =============================================================================
# Spare order
# =============================================================================
def free_spares(count, valid):
    """Spare indexes of one kind open to new lines: those above the highest
    valid spare below count. A free spare below a valid one is never used,
    because the collar lets the higher index win."""
    top = max((index for index in valid if index < count), default=-1)
    return list(range(top + 1, count))


def spares_left(desc, repair):
    """Free row spares and free column spares of a memory under a repair."""
    repair = repair or Repair()
    return (free_spares(desc.spare_rows, repair.rows),
            free_spares(desc.spare_cols, repair.cols))


def allocate(desc, repair, rows, cols):
    """New lines on consecutive spares right above the highest valid one,
    each kind in ascending address order; returns (repair after, lines
    added by index)."""
    after = copy_repair(repair)
    added = Repair()
    free_rows, free_cols = spares_left(desc, repair)
    assert len(rows) <= len(free_rows) and len(cols) <= len(free_cols)
    for index, row in zip(free_rows, sorted(rows)):
        after.rows[index] = added.rows[index] = row
    for index, io in zip(free_cols, sorted(cols)):
        after.cols[index] = added.cols[index] = io
    return after, added


def repair_rounds(desc, program, faults, start=None, rounds=REPAIR_ROUNDS, memory=None):
    """March, analysis and retest rounds of one memory from the spares valid
    at the start. The status is PASS, REPAIRED or IRREPARABLE.

    The spare index of a new line is exact when a round adds at most one line
    of each kind. The specification fixes no order among several new lines of
    one kind, which this model gives in ascending address.
    """
    memory = memory or FaultyMemory(desc, faults)
    ops = expand(program, desc)
    repair = copy_repair(start)
    history = []
    for number in range(rounds + 1):
        fails = memory.run(program, repair, ops=ops)
        cells = failing_cells(fails)
        step = Round(copy_repair(repair), fails, cells)
        history.append(step)
        if not fails:
            return Outcome("PASS" if number == 0 else "REPAIRED", history, repair)
        if number == rounds:
            break
        free_rows, free_cols = spares_left(desc, repair)
        step.solution = solve(cells, len(free_rows), len(free_cols))
        if not step.solution.repairable:
            break
        repair, step.added = allocate(desc, repair, step.solution.rows, step.solution.cols)
    return Outcome("IRREPARABLE", history, repair)


# =============================================================================
# ABORT
# =============================================================================
def drop_fresh(word):
    """The word with every spare whose fresh flag is set cleared."""
    result = word.copy()
    result.spares = [Spare() if spare.fresh else spare for spare in word.spares]
    return result


def aborted_file(words, written, ended=()):
    """Repair register file after an ABORT ends a REPAIR command. written
    holds the memories that the command wrote new spares for, also those
    whose report the ABORT dropped, and ended those whose retest has ended,
    passed or IRREPARABLE. A memory written whose retest has not ended loses
    its fresh spares, and every other word keeps its spares and fresh
    flags."""
    return {cid: drop_fresh(word) if cid in written and cid not in ended else word.copy()
            for cid, word in words.items()}
