# =============================================================================
# seq_model.py : march program encoding and expansion for the sequencer bench
# =============================================================================

from dataclasses import dataclass, field
from typing import List, Optional

NUM_ELEMS = 16
TAG_MOD = 64

# bit layouts of the test bus and history words, MSB first in the spec tables
CMD_IDLE, CMD_SELECT, CMD_OP, CMD_END = 0, 1, 2, 3
BG_SOLID, BG_CHECKER, BG_ROW_STRIPE, BG_COL_STRIPE = 0, 1, 2, 3
CMD_W = 28
FAIL_W = 160
AFAIL_W = 179
DATA_W = 144


@dataclass
class Element:
    ops: List[tuple] = field(default_factory=list)  # (is_write, data)
    down: bool = False
    col_fast: bool = False
    bg: int = BG_SOLID
    last: bool = False
    pause: Optional[int] = None
    loop_en: bool = False
    loop_to: int = 0
    loop_count: int = 0

    def words(self):
        """Return (UC_OPS, UC_CTRL) register values."""
        if self.pause is not None:
            ops = self.pause & 0xFFFFFFFF
        else:
            assert 1 <= len(self.ops) <= 8
            ops = (len(self.ops) - 1) << 16
            for i, (is_write, data) in enumerate(self.ops):
                ops |= int(is_write) << i
                ops |= int(data) << (8 + i)
        ctrl = (
            int(self.down)
            | int(self.col_fast) << 1
            | (self.bg & 3) << 2
            | int(self.last) << 4
            | int(self.pause is not None) << 5
            | int(self.loop_en) << 6
            | (self.loop_to & 0xF) << 7
            | (self.loop_count & 0xFF) << 16
        )
        return ops, ctrl


@dataclass
class Geometry:
    rows: int
    mux_log2: int = 0
    row_mask: int = 0
    col_mask: int = 0
    row_twist: int = 0

    @property
    def words(self):
        return self.rows << self.mux_log2


@dataclass
class Op:
    write: int
    data: int
    bg: int
    row_par: int
    col_par: int
    addr: int
    lrow: int
    lcol: int
    elem: int
    op: int
    loop: int


def parse_march(text):
    """Build elements from notation such as 'any:W0; up:R0,W1; down:R1'."""
    elems = []
    for part in text.split(";"):
        part = part.strip()
        if not part:
            continue
        order, ops = part.split(":")
        seq = []
        for token in ops.split(","):
            token = token.strip().upper()
            seq.append((token[0] == "W", int(token[1])))
        elems.append(Element(ops=seq, down=(order.strip() == "down")))
    elems[-1].last = True
    return elems


# Table II of the BIST/BISR overview, "any order" run ascending
MARCH_TABLE = {
    "ATS": "any:W0; any:R0,W1; any:R1",
    "MATS": "any:W0; any:R0,W1; any:R1",
    "MATS+": "any:W0; up:R0,W1; down:R1,W0",
    "MATS++": "any:W0; up:R0,W1; down:R1,W0,R0",
    "March A": "any:W0; up:R0,W1,W0,W1; up:R1,W0,W1; down:R1,W0,W1,W0; down:R0,W1,W0",
    "March B": "any:W0; up:R0,W1,R1,W0,R0,W1; up:R1,W0,W1; down:R1,W0,W1,W0; down:R0,W1,W0",
    "March C": "any:W0; up:R0,W1; up:R1,W0; any:R0; down:R0,W1; down:R1,W0; any:R0",
    "March X": "any:W0; up:R0,W1; down:R1,W0; any:R0",
    "March Y": "any:W0; up:R0,W1,R1; down:R1,W0,R0; any:R0",
    "March LA": "any:W0; up:R0,W1,W0,W1,R1; up:R1,W0,W1,W0,R0; "
    "down:R0,W1,W0,W1,R1; down:R1,W0,W1,W0,R0; down:R0",
    "March SR+": "down:W0; up:R0,R0,W1,R1,R1,W0,R0; down:R0; up:W1; "
    "down:R1,R1,W0,R0,R0,W1,R1; up:R1",
    "March SS": "any:W0; up:R0,R0,W0,R0,W1; up:R1,R1,W1,R1,W0; "
    "down:R0,R0,W0,R0,W1; down:R1,R1,W1,R1,W0; any:R0",
}

# operations per word, from the same table
MARCH_COMPLEXITY = {
    "ATS": 4, "MATS": 4, "MATS+": 5, "MATS++": 6, "March A": 15, "March B": 17,
    "March C": 11, "March X": 6, "March Y": 8, "March LA": 22, "March SR+": 18,
    "March SS": 22,
}


def address_order(geom, down, col_fast):
    mux = 1 << geom.mux_log2
    if col_fast:
        order = [(r, m) for r in range(geom.rows) for m in range(mux)]
    else:
        order = [(r, m) for m in range(mux) for r in range(geom.rows)]
    if down:
        order.reverse()
    return order


def padded(program):
    """The full store image: unused elements are single-write elements."""
    return list(program) + [Element(ops=[(1, 0)]) for _ in range(NUM_ELEMS - len(program))]


def chained_zero_loops(program):
    """Looping zero-length pauses of the program whose successor or loop
    target, after transparent pauses, is another looping zero-length pause.
    A program with any of them must not be run."""
    program = padded(program)
    end = next((e for e, el in enumerate(program) if el.last), NUM_ELEMS - 1)

    def zero_loop(e):
        return e is not None and program[e].pause == 0 and program[e].loop_en

    def landing(e):
        while e <= end and program[e].pause == 0 and not program[e].loop_en:
            e += 1
        return e if e <= end else None

    chained = []
    for e in range(end + 1):
        if not zero_loop(e):
            continue
        after = landing(e + 1)
        again = landing(min(program[e].loop_to, e))
        if zero_loop(after) or (zero_loop(again) and again != e):
            chained.append(e)
    return chained


def expand(program, geom):
    """Cycle-by-cycle issue of a program: an Op, or None for a pause cycle."""
    program = padded(program)
    issue = []
    elem, loop = 0, 0
    while True:
        el = program[elem]
        if el.pause is not None:
            issue.extend([None] * el.pause)
        else:
            for r, m in address_order(geom, el.down, el.col_fast):
                lrow = r ^ geom.row_mask
                if geom.row_twist and (r >> 1) & 1:
                    lrow ^= 1
                lcol = m ^ geom.col_mask
                addr = ((lrow << geom.mux_log2) | lcol) & 0x3FFF
                for index, (is_write, data) in enumerate(el.ops):
                    issue.append(
                        Op(int(is_write), int(data), el.bg, r & 1, m & 1, addr,
                           lrow, lcol, elem, index, loop)
                    )
        if el.loop_en and loop < el.loop_count:
            elem = min(el.loop_to, elem)
            loop += 1
            continue
        if el.loop_en:
            loop = 0
        if el.last or elem == NUM_ELEMS - 1:
            break
        elem += 1
    return issue


def decode_cmd(value):
    return {
        "kind": (value >> 26) & 3,
        "write": (value >> 25) & 1,
        "data": (value >> 24) & 1,
        "bg": (value >> 22) & 3,
        "row_par": (value >> 21) & 1,
        "col_par": (value >> 20) & 1,
        "addr": (value >> 6) & 0x3FFF,
        "tag": value & 0x3F,
    }


def encode_fail(valid, last, collar, tag, bits):
    return (
        (bits & ((1 << DATA_W) - 1))
        | (tag & 0x3F) << 144
        | (collar & 0xFF) << 150
        | int(last) << 158
        | int(valid) << 159
    )


def decode_afail(value):
    where = (value >> 144) & ((1 << 33) - 1)
    return {
        "valid": (value >> 178) & 1,
        "last": (value >> 177) & 1,
        "row": (where >> 19) & 0x3FFF,
        "col": (where >> 15) & 0xF,
        "elem": (where >> 11) & 0xF,
        "op": (where >> 8) & 0x7,
        "loop": where & 0xFF,
        "bits": value & ((1 << DATA_W) - 1),
    }


# =============================================================================
# Fail log
# =============================================================================
FLOG_DEPTH = 128
FLOG_STOP_MAX = 96
FLOG_ENTRY_W = 185
DROP_MAX = 0xFFFF


def decode_flog_entry(value):
    where = (value >> 144) & ((1 << 33) - 1)
    return {
        "collar": (value >> 177) & 0xFF,
        "row": (where >> 19) & 0x3FFF,
        "col": (where >> 15) & 0xF,
        "elem": (where >> 11) & 0xF,
        "op": (where >> 8) & 0x7,
        "loop": where & 0xFF,
        "bits": value & ((1 << DATA_W) - 1),
    }


class FlogModel:
    """Fail log of the diagnosis slot: entries in arrival order, the memory's
    fail count and the stop at STOP_N (above 96 taken as 96, 0 never)."""

    def __init__(self, stop_n):
        self.stop_n = stop_n
        self.limit = min(stop_n, FLOG_STOP_MAX)
        self.entries = []
        self.dropped = 0
        self.fails = 0

    def clear(self):
        self.entries = []
        self.dropped = 0
        self.fails = 0

    def start(self):
        self.fails = 0

    def fail(self, collar, op, bits):
        """Log one attributed fail; return True when it reaches STOP_N."""
        if len(self.entries) < FLOG_DEPTH:
            self.entries.append({"collar": collar, "row": op.lrow, "col": op.lcol,
                                 "elem": op.elem, "op": op.op, "loop": op.loop, "bits": bits})
        else:
            self.dropped = min(self.dropped + 1, DROP_MAX)
        self.fails += 1
        return self.limit != 0 and self.fails == self.limit
