# =============================================================================
# rounds.py : repair rounds of one memory in a REPAIR command
# =============================================================================

from dataclasses import dataclass, field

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


def allocate(desc, repair, rows, cols):
    """New lines on the lowest free spare indexes, each kind in ascending
    address order; returns (repair after, lines added by index)."""
    after = copy_repair(repair)
    added = Repair()
    free_rows = [i for i in range(desc.spare_rows) if i not in after.rows]
    free_cols = [j for j in range(desc.spare_cols) if j not in after.cols]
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
        step.solution = solve(cells, desc.spare_rows - len(repair.rows),
                              desc.spare_cols - len(repair.cols))
        if not step.solution.repairable:
            break
        repair, step.added = allocate(desc, repair, step.solution.rows, step.solution.cols)
    return Outcome("IRREPARABLE", history, repair)
