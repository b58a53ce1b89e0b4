# =============================================================================
# scoreboard.py : random stimulus and model outcomes for top-level runs
# =============================================================================

import itertools
import random

import hmb_env

from hmb_model import expand, op_count
from hmb_model.fuse import Spare, image_repair
from hmb_model.memory import Fault, FaultyMemory, Repair, failing_cells
from hmb_model.microcode import (ALGORITHMS, BG_CHECKER, BG_COL_STRIPE,
                                 BG_ROW_STRIPE, BG_SOLID, Element, load_program)
from hmb_model.ra import solve
from hmb_model.rounds import REPAIR_ROUNDS, drop_fresh, spares_left
from hmb_model.workload import fault_map

BACKGROUNDS = (BG_SOLID, BG_CHECKER, BG_ROW_STRIPE, BG_COL_STRIPE)
PAUSES = (0, 1, 2, 5, 17, 40)

# Runs of one memory are kept short, so a seed stays within the CI budget
MAX_PLAN_OPS = 9000

# Outcome search of a REPAIR command, in model marches
MAX_BRANCHES = 400


# =============================================================================
# Programs
# =============================================================================
def random_program(rng, noisy=0.0, most=7):
    """Valid microcode of 2 to most elements that a fault-free memory passes,
    unless noisy flips reads. The first element writes every address before
    reading it, and an element whose background differs from the last write,
    or that starts a loop body, opens with a write."""
    count = rng.randint(2, most)
    loop_at = rng.randrange(1, count) if count > 1 and rng.random() < 0.4 else None
    loop_to = rng.randint(0, loop_at) if loop_at is not None else None
    program = []
    value, bg_written = 0, None
    for index in range(count):
        if index and rng.random() < 0.2 and index != loop_to:
            program.append(Element(pause=True, pause_length=rng.choice(PAUSES)))
        else:
            bg = rng.choice(BACKGROUNDS)
            width = rng.choice((1, 1, 2, 2, 3, 4, 5, 8))
            opens = index == 0 or bg != bg_written or index == loop_to
            ops = []
            for number in range(width):
                if (number == 0 and opens) or rng.random() < 0.45:
                    value = rng.randrange(2)
                    ops.append("w%d" % value)
                    bg_written = bg
                else:
                    data = value ^ int(rng.random() < noisy)
                    ops.append("r%d" % data)
            program.append(Element(ops=tuple(ops), down=rng.random() < 0.5,
                                   col_fast=rng.random() < 0.4, bg=bg))
        if index == loop_at:
            element = program[-1]
            element.loop_en = True
            element.loop_to = loop_to
            element.loop_count = rng.randint(0, 2)
    program[-1].last = True
    return program


def table_program(rng):
    """An algorithm of the table, sometimes column-fast or on another
    background for the whole program."""
    key = rng.choice(sorted(ALGORITHMS))
    program = load_program(key)
    if rng.random() < 0.4:
        bg = rng.choice(BACKGROUNDS)
        col_fast = rng.random() < 0.5
        for element in program:
            element.bg = bg
            element.col_fast = col_fast
    return key, program


def notation(program):
    """Short text of a program for logs."""
    parts = []
    for element in program:
        if element.pause:
            text = "pause(%d)" % element.pause_length
        else:
            text = "%s%s%s(%s)" % ("col " if element.col_fast else "",
                                   "bg%d " % element.bg if element.bg else "",
                                   "down" if element.down else "up", ",".join(element.ops))
        if element.loop_en:
            text += " loop->%d x%d" % (element.loop_to, element.loop_count)
        parts.append(text)
    return "{" + "; ".join(parts) + "}"


def short_enough(program, descs, cap=MAX_PLAN_OPS):
    return all(op_count(program, desc) <= cap for desc in descs)


# =============================================================================
# Fault maps
# =============================================================================
def polya_faults(rng, desc, limit=16):
    """Stuck-at cells of one Polya-Eggenberger map drawn on the memory's
    logical rows and IOs, each at a random column-mux position."""
    drawn = fault_map(rng, rows=desc.rows, ios=desc.width)
    faults = []
    for row, io in drawn.cells[:limit]:
        addr = desc.address(row, rng.randrange(desc.mux))
        faults.append(Fault(kind=rng.choice(("SA0", "SA1")), index=addr, bit=io))
    return faults


def extra_fault(rng, desc):
    """A transition, coupling, decoder or spare-cell fault."""
    kind = rng.choice(("TF_UP", "TF_DOWN", "CF_INV", "CF_ID", "AF_MAP", "SPARE_ROW",
                       "SPARE_IO"))
    addr = rng.randrange(desc.words)
    bit = rng.randrange(desc.width)
    if kind in ("TF_UP", "TF_DOWN"):
        return Fault(kind=kind, index=addr, bit=bit)
    if kind in ("CF_INV", "CF_ID"):
        return Fault(kind=kind, index=addr, bit=bit,
                     aggressor_index=rng.randrange(desc.words),
                     aggressor_bit=rng.randrange(desc.width),
                     trigger=rng.choice(("up", "down")), value=rng.randrange(2))
    if kind == "AF_MAP":
        target = rng.randrange(desc.words)
        return Fault(kind=kind, index=addr, target=target) if target != addr else None
    if kind == "SPARE_ROW":
        if not desc.spare_rows:
            return None
        return Fault(kind=rng.choice(("SA0", "SA1")), space="SPARE_ROW",
                     index=rng.randrange(desc.spare_rows * desc.mux), bit=bit)
    if not desc.spare_cols:
        return None
    return Fault(kind=rng.choice(("SA0", "SA1")), space="SPARE_IO", index=addr,
                 bit=rng.randrange(desc.spare_cols))


def random_faults(rng, desc, extras=2):
    faults = polya_faults(rng, desc, 16 - extras)
    for _ in range(extras):
        if rng.random() < 0.6:
            item = extra_fault(rng, desc)
            if item is not None:
                faults.append(item)
    return faults


# =============================================================================
# Initial state
# =============================================================================
# The SRAM models start from random contents, which no test can read. A
# fault set is used only where the model's fails do not depend on them.
def filled_memory(desc, faults, fill, seed=0):
    memory = FaultyMemory(desc, faults)
    cell_mask = (1 << (desc.width + desc.spare_cols)) - 1
    rng = random.Random(seed)
    for space, words in memory.array.items():
        for index in range(len(words)):
            if fill == "ones":
                words[index] = cell_mask
            elif fill == "random":
                words[index] = rng.getrandbits(desc.width + desc.spare_cols)
        for (stuck_space, stuck_index), mask in memory.stuck_mask.items():
            if stuck_space == space and stuck_index < len(words):
                value = memory.stuck_value[stuck_space, stuck_index]
                words[stuck_index] = (words[stuck_index] & ~mask) | value
    return memory


FILLS = (("zero", 0), ("ones", 0), ("random", 1), ("random", 2))


def fails_signature(desc, program, faults, repairs):
    """Fails of consecutive marches under the given repairs, per fill."""
    plan = expand(program, desc)
    result = set()
    for fill, seed in FILLS:
        memory = filled_memory(desc, faults, fill, seed)
        result.add(tuple(tuple(memory.run(program, repair, ops=plan)) for repair in repairs))
        if len(result) > 1:
            return None
    return result.pop()


def settle_faults(desc, program, faults, repairs):
    """Drop faults other than stuck-at cells until the fails no longer depend
    on the initial contents under every repair of repairs."""
    faults = list(faults)
    while fails_signature(desc, program, faults, repairs) is None:
        movable = [item for item in faults if item.kind not in ("SA0", "SA1")]
        if not movable:
            return [item for item in faults if item.kind in ("SA0", "SA1")]
        faults.remove(movable[-1])
    return faults


# =============================================================================
# Repair register file words
# =============================================================================
def word_key(word):
    return tuple((s.valid, s.fused, s.fresh, s.addr) for s in word.spares)


def word_text(word):
    out = []
    for slot, spare in enumerate(word.spares):
        if spare.valid:
            out.append("%s%d=%d%s%s" % ("r" if slot < 4 else "c", slot % 4, spare.addr,
                                         "F" if spare.fused else "",
                                         "*" if spare.fresh else ""))
    return "[" + " ".join(out) + "]"


def add_spares(word, rows, cols):
    """rows and cols map a spare index to a new address; fresh is set."""
    result = word.copy()
    for index, addr in rows.items():
        result.spares[index] = Spare(valid=True, fresh=True, addr=addr)
    for index, addr in cols.items():
        result.spares[4 + index] = Spare(valid=True, fresh=True, addr=addr)
    return result


def clear_fresh(word):
    result = word.copy()
    result.spares = [Spare(s.valid, s.fused, False, s.addr) for s in result.spares]
    return result


# =============================================================================
# REPAIR outcomes
# =============================================================================
def minimal_solutions(cells, rows_left, cols_left):
    """Every repair with the minimum number of spares, as (rows, cols)."""
    best = solve(cells, rows_left, cols_left)
    if not best.repairable:
        return None
    total = best.spares
    faulty_rows = sorted({row for row, _ in cells})
    found = []
    for count in range(min(rows_left, len(faulty_rows), total) + 1):
        for rows in itertools.combinations(faulty_rows, count):
            chosen = set(rows)
            cols = sorted({io for row, io in cells if row not in chosen})
            if len(cols) <= cols_left and count + len(cols) == total:
                found.append((list(rows), cols))
    return found


def placements(free, lines):
    """Spare indexes for new lines: the first free indexes, which lie right
    above the highest valid spare, in every order."""
    slots = free[:len(lines)]
    if len(slots) < len(lines):
        return []
    return [dict(zip(order, lines)) for order in itertools.permutations(slots)]


class Leaf:
    __slots__ = ("status", "word", "repairs")

    def __init__(self, status, word, repairs):
        self.status = status
        self.word = word
        self.repairs = repairs


class RepairOutcomes:
    """Every end of a REPAIR command on one memory that the specification
    allows: each minimal repair of each round on the spares right above the
    highest valid one of each kind in any order, up to REPAIR_ROUNDS
    rounds."""

    def __init__(self, desc, program, faults, start):
        self.desc = desc
        self.program = program
        self.plan = expand(program, desc)
        self.faults = faults
        self.start = start
        self.leaves = []
        self.complete = True
        self.marches = 0
        # Without a fault in a spare, the spare indexes of new lines change
        # nothing but the word, so one order is run and words are compared
        # in a form that ignores the order within each kind.
        self.spare_faults = any(item.space != "MAIN" or item.aggressor_space != "MAIN"
                                for item in faults)
        memory = FaultyMemory(desc, faults)
        self._branch(memory, start, [], 0)

    def _branch(self, memory, word, repairs, number):
        desc = self.desc
        if self.marches > MAX_BRANCHES:
            self.complete = False
            return
        repair = word.repair(desc)
        self.marches += 1
        fails = memory.run(self.program, repair, ops=self.plan)
        repairs = repairs + [repair]
        if not fails:
            status = "PASS" if number == 0 else "REPAIRED"
            self.leaves.append(Leaf(status, clear_fresh(word) if number else word, repairs))
            return
        if number == REPAIR_ROUNDS:
            self.leaves.append(Leaf("IRREPARABLE", word, repairs))
            return
        cells = failing_cells(fails)
        free_rows, free_cols = spares_left(desc, repair)
        options = minimal_solutions(cells, len(free_rows), len(free_cols))
        if options is None:
            self.leaves.append(Leaf("IRREPARABLE", word, repairs))
            return
        for rows, cols in options:
            row_maps = placements(free_rows, rows)
            col_maps = placements(free_cols, cols)
            if not self.spare_faults:
                row_maps, col_maps = row_maps[:1], col_maps[:1]
            for row_map in row_maps:
                for col_map in col_maps:
                    state = FaultyMemory(desc, self.faults)
                    state.array = {space: list(words) for space, words in memory.array.items()}
                    self._branch(state, add_spares(word, row_map, col_map), repairs, number + 1)

    def statuses(self):
        return {leaf.status for leaf in self.leaves}

    def key(self, word):
        if self.spare_faults:
            return word_key(word)
        kept, rows, cols, slots = [], [], [], []
        for slot, (old, new) in enumerate(zip(self.start.spares, word.spares)):
            if old.valid or not new.valid:
                kept.append((slot, new.valid, new.fused, new.fresh, new.addr))
            else:
                slots.append(slot)
                (rows if slot < 4 else cols).append((new.fused, new.fresh, new.addr))
        return (tuple(kept), tuple(slots), tuple(sorted(rows)), tuple(sorted(cols)))

    def repairs_for(self, leaf, word):
        """The repair of each march of a leaf, with new lines on the spare
        indexes that word gives them."""
        if self.spare_faults:
            return leaf.repairs
        start = self.start.repair(self.desc)

        # Two new spares can name one line, when a retest fails on the
        # spare row itself. New spares of one kind fill ascending indexes
        # round by round, so the spares of one address pair up in
        # ascending order.
        def pairing(kind, first):
            held = {}
            for slot, spare in enumerate(word.spares[first:first + 4]):
                if spare.valid and not self.start.spares[first + slot].valid:
                    held.setdefault(spare.addr, []).append(slot)
            placed = {}
            for repair in leaf.repairs:
                for slot, addr in getattr(repair, kind).items():
                    if slot not in getattr(start, kind):
                        placed.setdefault(addr, set()).add(slot)
            return {slot: target for addr, slots in placed.items()
                    for slot, target in zip(sorted(slots), held.get(addr, []))}

        rows, cols = pairing("rows", 0), pairing("cols", 4)
        result = []
        for repair in leaf.repairs:
            moved = Repair(dict(start.rows), dict(start.cols))
            for slot, addr in repair.rows.items():
                if slot not in start.rows:
                    moved.rows[rows.get(slot, slot)] = addr
            for slot, addr in repair.cols.items():
                if slot not in start.cols:
                    moved.cols[cols.get(slot, slot)] = addr
            result.append(moved)
        return result

    def matching(self, status, word):
        key = self.key(word)
        return [leaf for leaf in self.leaves
                if leaf.status == status and self.key(leaf.word) == key]


# =============================================================================
# Port checks
# =============================================================================
def split_marches(ops, length):
    return [ops[start:start + length] for start in range(0, len(ops), length)]


def prefix_errors(cid, desc, plan, seen, dw, repair, label):
    if len(seen) > len(plan):
        return ["%s: collar %d issued %d OPs, plan %d" % (label, cid, len(seen), len(plan))]
    return ["%s: %s" % (label, line)
            for line in hmb_env.compare_ops(cid, desc, plan[:len(seen)], seen, dw, repair)]


def march_errors(env, cid, chunks, repairs, plan, partial_last, label):
    """Port OPs of the marches of one memory, each on its planned cycles."""
    errors = []
    desc = env.descs[cid]
    if len(chunks) > len(repairs):
        return ["%s: collar %d ran %d marches, model %d" % (label, cid, len(chunks),
                                                            len(repairs))]
    for number, (seen, repair) in enumerate(zip(chunks, repairs)):
        tag = "%s march %d" % (label, number)
        if number == len(chunks) - 1 and partial_last:
            errors += prefix_errors(cid, desc, plan, seen, env.dw, repair, tag)
        else:
            errors += ["%s: %s" % (tag, line)
                       for line in hmb_env.compare_ops(cid, desc, plan, seen, env.dw, repair)]
    return errors


def schedule_errors(descs, marches, budget, slots):
    """Lane intervals of the marches against the slot count and the budget.
    marches holds (collar, first port cycle, last port cycle)."""
    errors = []
    points = []
    for cid, first, last in marches:
        shift = 3 + descs[cid].distance
        points.append((first - shift, last - shift, cid))
    for cycle in sorted({start for start, _, _ in points}):
        running = [cid for start, end, cid in points if start <= cycle <= end]
        weight = sum(descs[cid].weight for cid in running)
        if len(running) > slots:
            errors.append("lane cycle %d: %d memories issue at once" % (cycle, len(running)))
        if weight > budget:
            errors.append("lane cycle %d: running weight %d above BUDGET %d (%s)" % (
                cycle, weight, budget, running))
        if len(errors) > 3:
            break
    return errors


def order_errors(descs, firsts):
    """First OPs on the lanes in ascending collar ID. firsts maps collar to
    its first port cycle."""
    errors = []
    lanes = sorted((cid, cycle - 3 - descs[cid].distance) for cid, cycle in firsts.items())
    for (low, low_cycle), (high, high_cycle) in zip(lanes, lanes[1:]):
        if high_cycle < low_cycle:
            errors.append("collar %d starts on lane cycle %d, before collar %d at %d" % (
                high, high_cycle, low, low_cycle))
    return errors


def fails_text(fails, limit=3):
    return ", ".join("OP%d r%d m%d bits=%x" % (fail.cycle, fail.row, fail.col, fail.bits)
                     for fail in fails[:limit])


# =============================================================================
# Chain loads
# =============================================================================
def repair_text(repair):
    parts = ["r%d=%d" % item for item in sorted(repair.rows.items())]
    parts += ["c%d=%d" % item for item in sorted(repair.cols.items())]
    return "[" + " ".join(parts) + "]"


def reload_errors(descs, loads, rounds, untouched, label):
    """Collar images at each chain load of a REPAIR command. rounds maps each
    memory run to the repair of each of its marches, untouched maps every
    other collar to its repair. After reload r a memory holds the repair of
    its march r, or of its last march when it ran fewer."""
    errors = []
    want = max((len(repairs) - 1 for repairs in rounds.values()), default=0)
    if len(loads) != want:
        errors.append("%s: %d chain loads in the command, model rounds need %d" % (
            label, len(loads), want))
    for number, images in enumerate(loads[:want], 1):
        for cid, desc in enumerate(descs):
            if cid in rounds:
                repair = rounds[cid][min(number, len(rounds[cid]) - 1)]
            else:
                repair = untouched[cid]
            held = image_repair(desc, images[cid])
            if held != repair:
                errors.append("%s: after reload %d collar %d holds %s, model %s" % (
                    label, number, cid, repair_text(held), repair_text(repair)))
    return errors[:8]


# =============================================================================
# Invariants
# =============================================================================
class Invariants:
    """Counts of the checks behind the three invariants of a random run:
    every fail at its address, no memory REPAIRED with a fault its repair
    leaves uncovered, and every collar holding the file's image after every
    load."""

    def __init__(self):
        self.fails = 0
        self.repaired = 0
        self.loads = 0
        self.functional = 0
        self.retests_after_abort = 0

    def text(self):
        return ("%d logged fails at their address, %d REPAIRED memories covered, "
                "%d loads against the file, %d functional reads, %d retests after "
                "ABORT" % (self.fails, self.repaired, self.loads, self.functional,
                           self.retests_after_abort))


def uncovered_errors(desc, faults, program, plan, repair, label, cid, held):
    """A memory reported REPAIRED must pass the model's retest with the
    repair that held names (the file word or the collar's image)."""
    retest = filled_memory(desc, faults, "zero").run(program, repair, ops=plan)
    if not retest:
        return []
    return ["%s: collar %d REPAIRED with %s %s, model retest fails: %s" % (
        label, cid, held, repair_text(repair), fails_text(retest))]


# =============================================================================
# ABORT after new spares
# =============================================================================
def word_with(start, repair):
    """start with the spares of repair that it does not hold, marked fresh."""
    word = start.copy()
    for slot, addr in repair.rows.items():
        if not start.spares[slot].valid:
            word.spares[slot] = Spare(valid=True, fresh=True, addr=addr)
    for slot, addr in repair.cols.items():
        if not start.spares[4 + slot].valid:
            word.spares[4 + slot] = Spare(valid=True, fresh=True, addr=addr)
    return word


def aborted_words(start, retested):
    """File words that a REPAIR memory may hold when ABORT sets it
    NOT_TESTED. A memory that the command wrote new spares for loses every
    fresh spare, and one without a write keeps its start word. A retest
    shows that spares were written, and the write is not seen otherwise."""
    dropped = drop_fresh(start)
    return [dropped] if retested else [start, dropped]


def aborted_repair_errors(env, cid, model, chunks, plan, loads, label):
    """A REPAIR memory set NOT_TESTED by ABORT after its spares were dropped.

    March k after the first ran with the repair that the k-th chain load of
    the command gave the collar, so the spare indexes of its new lines are
    read from the loads. Every march must match its repair, and the repairs
    must be those of one model outcome, round by round."""
    desc = env.descs[cid]
    held = [model.start.repair(desc)] + [image_repair(desc, images[cid]) for images in loads]
    if len(chunks) > len(held):
        return ["%s: collar %d ran %d marches after %d chain loads" % (
            label, cid, len(chunks), len(held) - 1)]
    used = held[:len(chunks)]
    errors = march_errors(env, cid, chunks, used, plan, True, label)
    if errors or len(chunks) < 2:
        return errors
    word = word_with(model.start, used[-1])
    for leaf in model.leaves:
        if len(leaf.repairs) >= len(used) and \
                model.repairs_for(leaf, word)[:len(used)] == used:
            return []
    if not model.complete:
        return []
    return ["%s: collar %d retested with %s after ABORT, no model outcome has them" % (
        label, cid, ", ".join(repair_text(repair) for repair in used))]
