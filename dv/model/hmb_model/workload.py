# =============================================================================
# workload.py : Polya-Eggenberger fault maps for repair-rate runs
# =============================================================================

import math
import random
from dataclasses import dataclass, field

A = 1.0
ALPHA = 0.6212
BETA = 3.230

ROWS = 256
IOS = 64
SPARE_ROWS = 4
SPARE_COLS = 4

P_SINGLE = 0.8
P_ROW = 0.1
LINE_MIN = 2
LINE_MAX = 8

SEED = 2024


def polya_pmf(k, a=A, alpha=ALPHA, beta=BETA):
    log_p = (math.lgamma(alpha + k) - math.lgamma(k + 1) - math.lgamma(alpha)
             + k * math.log(a * beta) - (alpha + k) * math.log(1 + a * beta))
    return math.exp(log_p)


def sample_count(rng, a=A, alpha=ALPHA, beta=BETA):
    """Draw a fault count by inverting the cumulative distribution."""
    target = rng.random()
    total = 0.0
    k = 0
    while True:
        total += polya_pmf(k, a, alpha, beta)
        if total >= target or k >= 10000:
            return k
        k += 1


@dataclass
class FaultMap:
    index: int
    count: int
    faults: list = field(default_factory=list)
    cells: list = field(default_factory=list)


def fault_map(rng, index=0, rows=ROWS, ios=IOS):
    """One map: k faults, each a single cell, a row fault or a column fault.
    On a memory of fewer than eight rows or IOs a line takes at most all of them."""
    count = sample_count(rng)
    faults = []
    cells = set()
    for _ in range(count):
        draw = rng.random()
        if draw < P_SINGLE:
            cell = (rng.randrange(rows), rng.randrange(ios))
            faults.append(("cell", cell))
            cells.add(cell)
        elif draw < P_SINGLE + P_ROW:
            row = rng.randrange(rows)
            chosen = rng.sample(range(ios), min(rng.randint(LINE_MIN, LINE_MAX), ios))
            faults.append(("row", row, sorted(chosen)))
            cells.update((row, io) for io in chosen)
        else:
            io = rng.randrange(ios)
            chosen = rng.sample(range(rows), min(rng.randint(LINE_MIN, LINE_MAX), rows))
            faults.append(("col", io, sorted(chosen)))
            cells.update((row, io) for row in chosen)
    return FaultMap(index, count, faults, sorted(cells))


def fault_maps(count, seed=SEED):
    rng = random.Random(seed)
    return [fault_map(rng, index) for index in range(count)]
