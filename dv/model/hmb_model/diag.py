# =============================================================================
# diag.py : fail log of a DIAG command with stop and resume
# =============================================================================

from typing import NamedTuple

from .march import element_sequence, expand
from .memory import FaultyMemory

FLOG_DEPTH = 128
STOP_MAX = 96
DROPPED_MAX = 0xFFFF
ENTRY_WORDS = 7
BITS_WORDS = 5

# a stop is required only when END follows the nth read by more than the
# round trip plus this many cycles for the count and the halt
COUNT_SLACK = 2

# cycles of OPs allowed past one round trip after the nth read before the
# slot stops (the last OP may follow the returned fail by three cycles)
STOP_SLACK = 3

# cycles from a lane to the SRAM port of a collar at distance 0
LANE_TO_PORT = 3


class LogEntry(NamedTuple):
    collar: int
    elem: int
    op: int
    loop: int
    row: int
    col: int
    bits: int

    def text(self):
        return "c%d e%d o%d l%d r%d m%d bits=%x" % self


class LogImage(NamedTuple):
    entries: list
    dropped: int


class StopWindow(NamedTuple):
    nth: int
    nth_op: int
    last_issue: int
    required: bool
    allowed: bool


# =============================================================================
# Entry layout
# =============================================================================
def entry_words(entry):
    """FLOG_DATA[0..6] of one entry."""
    words = [
        (entry.collar & 0xFF) | (entry.elem & 0xF) << 8 | (entry.op & 0x7) << 12
        | (entry.loop & 0xFF) << 16,
        (entry.row & 0x3FFF) | (entry.col & 0xF) << 16,
    ]
    for index in range(BITS_WORDS):
        words.append(entry.bits >> (32 * index) & 0xFFFFFFFF)
    words[6] &= 0xFFFF
    return words


def decode_entry(words):
    bits = 0
    for index in range(BITS_WORDS):
        bits |= words[2 + index] << (32 * index)
    return LogEntry(collar=words[0] & 0xFF, elem=words[0] >> 8 & 0xF, op=words[0] >> 12 & 0x7,
                    loop=words[0] >> 16 & 0xFF, row=words[1] & 0x3FFF,
                    col=words[1] >> 16 & 0xF, bits=bits)


# =============================================================================
# Timing bounds
# =============================================================================
def round_trip(desc):
    """Longest lane-to-slot round trip of a collar."""
    return 2 * desc.distance + desc.read_lat + 8


def first_return(desc):
    """Earliest cycle, after its issue, that a read's fail reaches the slot:
    lane to port, read latency, compare and the way back."""
    return LANE_TO_PORT + desc.distance + desc.read_lat + 1 + desc.distance


def effective_stop(stop_n):
    return min(stop_n & 0xFF, STOP_MAX)


# =============================================================================
# Memories of one command
# =============================================================================
def trailing_pause(program):
    """Pause cycles after the last OP. END waits for them, so a slot can
    still stop there."""
    cycles = 0
    for index, _ in element_sequence(program):
        element = program[index]
        cycles = cycles + element.pause_length if element.pause else 0
    return cycles


class MemoryRun:
    """Plan and fails of one memory in a DIAG command."""

    def __init__(self, collar, desc, program, faults=()):
        self.collar = collar
        self.desc = desc
        self.plan = expand(program, desc)
        self.end = self.plan[-1].cycle + trailing_pause(program) if self.plan else -1
        self.fails = FaultyMemory(desc, faults).run(program, ops=self.plan)
        index = {op.cycle: number for number, op in enumerate(self.plan)}
        self.fail_ops = [index[fail.cycle] for fail in self.fails]
        self.entries = [LogEntry(collar, fail.elem, fail.op, fail.loop, fail.row, fail.col,
                                 fail.bits) for fail in self.fails]

    def fails_between(self, first_op, end_op):
        """Positions in the fail list of reads issued in [first_op, end_op)."""
        return [k for k, number in enumerate(self.fail_ops) if first_op <= number < end_op]

    def window(self, first_op, stop_n):
        """Where a stop may fall once the count restarts at first_op."""
        n = effective_stop(stop_n)
        if n == 0:
            return None
        counted = self.fails_between(first_op, len(self.plan))
        if len(counted) < n:
            return None
        nth = counted[n - 1]
        nth_op = self.fail_ops[nth]
        issue = self.plan[nth_op].cycle
        to_end = self.end - issue
        trip = round_trip(self.desc)
        return StopWindow(nth=nth, nth_op=nth_op, last_issue=issue + trip + STOP_SLACK,
                          required=to_end >= trip + COUNT_SLACK,
                          allowed=to_end >= first_return(self.desc) - 1)


def diag_memories(descs, collars, program, faults=None, budget=0xFFF):
    """Memories run by DIAG in ID order, and those skipped by the budget."""
    faults = faults or {}
    runs, skipped = [], []
    for collar in sorted(set(collars)):
        if collar >= len(descs):
            continue
        if descs[collar].weight > budget:
            skipped.append(collar)
            continue
        runs.append(MemoryRun(collar, descs[collar], program, faults.get(collar, ())))
    return runs, skipped


def uninterrupted_log(runs):
    """Every fail of the command in issue order, as the log holds them."""
    return [entry for run in runs for entry in run.entries]


def log_image(entries):
    """Log content after the given fails arrived into an empty log."""
    held = list(entries[:FLOG_DEPTH])
    return LogImage(held, min(len(entries) - len(held), DROPPED_MAX))


# =============================================================================
# Stop and resume
# =============================================================================
def predict_logs(runs, stops):
    """Log images read at each stop and at the end.

    ``stops`` lists (collar, resume) in order, ``resume`` being the index of
    the first operation not issued when the slot stopped. Every fail of a
    read issued before the stop is in the stop's log, and RESUME clears it.
    """
    by_collar = {run.collar: run for run in runs}
    order = [run.collar for run in runs]
    images = []
    pending = []
    position = {collar: 0 for collar in order}
    done = set()
    for collar, resume in stops:
        for other in order:
            if other == collar:
                break
            if other in done:
                continue
            run = by_collar[other]
            pending += run.entries[position[other]:]
            position[other] = len(run.entries)
            done.add(other)
        run = by_collar[collar]
        taken = run.fails_between(0, resume)
        end = taken[-1] + 1 if taken else 0
        end = max(end, position[collar])
        pending += run.entries[position[collar]:end]
        position[collar] = end
        images.append(log_image(pending))
        pending = []
    for collar in order:
        pending += by_collar[collar].entries[position[collar]:]
    images.append(log_image(pending))
    return images


def reference_stops(runs, stop_n, delay):
    """Stops of a design that issues for ``delay`` cycles after the read
    that reaches STOP_N and stops unless END is out by then."""
    stops = []
    for run in runs:
        first = 0
        while True:
            window = run.window(first, stop_n)
            if window is None:
                break
            limit = run.plan[window.nth_op].cycle + delay
            if run.end + 1 <= limit:
                break
            resume = next((number for number in range(window.nth_op + 1, len(run.plan))
                           if run.plan[number].cycle > limit), len(run.plan))
            stops.append((run.collar, resume))
            first = resume
    return stops


def check_stops(runs, stop_n, stops):
    """Where the slots stopped, against the stop rules; returns error lines."""
    errors = []
    by_collar = {run.collar: run for run in runs}
    order = [run.collar for run in runs]
    seen = {collar: [] for collar in order}
    last_rank = -1
    for number, (collar, resume) in enumerate(stops):
        if collar not in by_collar:
            errors.append("stop %d on collar %d, which DIAG does not run" % (number, collar))
            continue
        rank = order.index(collar)
        if rank < last_rank:
            errors.append("stop %d on collar %d after a later memory ran" % (number, collar))
        last_rank = rank
        seen[collar].append(resume)

    for collar in order:
        run = by_collar[collar]
        first = 0
        for resume in seen[collar]:
            window = run.window(first, stop_n)
            label = "collar %d stop after OP %d (count from OP %d)" % (collar, resume, first)
            if window is None:
                errors.append("%s: fewer than %d fails counted, no stop due" % (
                    label, effective_stop(stop_n)))
            else:
                last = run.plan[resume - 1].cycle if resume else -1
                if resume <= window.nth_op:
                    errors.append("%s: the fail %d (OP %d) that reaches STOP_N not issued" % (
                        label, window.nth + 1, window.nth_op))
                elif last > window.last_issue:
                    errors.append("%s: OPs issued until cycle +%d, more than one round trip "
                                  "(%d cycles) after the stopping read at +%d" % (
                                      label, last, round_trip(run.desc),
                                      run.plan[window.nth_op].cycle))
                if not window.allowed:
                    errors.append("%s: END was already issued when the count reached STOP_N"
                                  % label)
            if resume < first:
                errors.append("%s: resumed before the previous stop" % label)
            first = resume
        window = run.window(first, stop_n)
        if window is not None and window.required:
            errors.append("collar %d: no stop for fail %d (OP %d, element %d) although %d "
                          "cycles to END follow it" % (
                              collar, window.nth + 1, window.nth_op,
                              run.plan[window.nth_op].elem,
                              run.end - run.plan[window.nth_op].cycle))
    return errors


def compare_log(label, want, entries, dropped):
    """Read log against the prediction; returns error lines."""
    errors = []
    if len(entries) != len(want.entries):
        errors.append("%s: %d entries, model %d" % (label, len(entries), len(want.entries)))
    if dropped != want.dropped:
        errors.append("%s: DROPPED %d, model %d" % (label, dropped, want.dropped))
    for index, (expected, got) in enumerate(zip(want.entries, entries)):
        if expected != got:
            errors.append("%s entry %d: %s, model %s" % (label, index, got.text(),
                                                          expected.text()))
        if len(errors) > 8:
            break
    return errors


# =============================================================================
# Stop position
# =============================================================================
def stop_kind(plan, resume):
    """Where in the program a resume point falls."""
    if resume <= 0:
        return "start"
    if resume >= len(plan):
        return "end"
    before, after = plan[resume - 1], plan[resume]
    if after.cycle - before.cycle > 1:
        return "pause"
    if after.loop != before.loop:
        return "loop"
    if after.elem != before.elem:
        reversed_order = (after.phys_row, after.phys_col) == (before.phys_row, before.phys_col)
        return "reversal" if reversed_order else "boundary"
    return "element"
