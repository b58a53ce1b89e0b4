# =============================================================================
# memory.py : faulty SRAM with collar repair
# =============================================================================

from dataclasses import dataclass, field
from typing import NamedTuple

from .march import expand

KINDS = ("SA0", "SA1", "TF_UP", "TF_DOWN", "CF_INV", "CF_ID", "AF_MAP")
SPACES = ("MAIN", "SPARE_ROW", "SPARE_IO")


class Fail(NamedTuple):
    addr: int
    row: int
    col: int
    elem: int
    op: int
    loop: int
    bits: int
    cycle: int


@dataclass
class Repair:
    """Valid spares by index: rows[i] is a logical row, cols[j] an IO."""
    rows: dict = field(default_factory=dict)
    cols: dict = field(default_factory=dict)

    @classmethod
    def of(cls, rows=(), cols=()):
        return cls(dict(enumerate(rows)), dict(enumerate(cols)))


@dataclass
class Fault:
    kind: str
    space: str = "MAIN"
    index: int = 0
    bit: int = 0
    aggressor_space: str = None
    aggressor_index: int = 0
    aggressor_bit: int = 0
    trigger: str = "up"
    value: int = 0
    target: int = 0

    def __post_init__(self):
        if self.kind not in KINDS or self.space not in SPACES:
            raise ValueError("bad fault %r" % (self,))
        if self.aggressor_space is None:
            self.aggressor_space = self.space

    @classmethod
    def from_dict(cls, record):
        return cls(**record)


# =============================================================================
# Memory
# =============================================================================
class FaultyMemory:
    """SRAM macro with spare rows and spare IOs, behind the collar remap.

    A main word holds the IOs in bits [width-1:0] and spare IO j in bit
    width + j. A spare-row word (index i * mux + m) has the same layout.
    """

    def __init__(self, desc, faults=()):
        self.desc = desc
        self.faults = [fault if isinstance(fault, Fault) else Fault.from_dict(fault)
                       for fault in faults]
        # per word (space, index): masks of the cell faults it holds
        self.stuck_mask = {}
        self.stuck_value = {}
        self.no_rise = {}
        self.no_fall = {}
        self.aggressors = {}
        self.coupling = {}
        self.decoder = {}
        for fault in self.faults:
            space, index, bit = self._cell(fault.space, fault.index, fault.bit)
            word = (space, index)
            if fault.kind in ("SA0", "SA1"):
                self.stuck_mask[word] = self.stuck_mask.get(word, 0) | 1 << bit
                value = self.stuck_value.get(word, 0) & ~(1 << bit)
                self.stuck_value[word] = value | int(fault.kind == "SA1") << bit
            elif fault.kind == "TF_UP":
                self.no_rise[word] = self.no_rise.get(word, 0) | 1 << bit
            elif fault.kind == "TF_DOWN":
                self.no_fall[word] = self.no_fall.get(word, 0) | 1 << bit
            elif fault.kind in ("CF_INV", "CF_ID"):
                aggressor = self._cell(fault.aggressor_space, fault.aggressor_index,
                                       fault.aggressor_bit)
                self.aggressors[aggressor[:2]] = (self.aggressors.get(aggressor[:2], 0)
                                                  | 1 << aggressor[2])
                self.coupling.setdefault(aggressor, []).append((fault, (space, index, bit)))
            else:
                self.decoder[fault.index] = fault.target
        self.reset()

    def _cell(self, space, index, bit):
        if space == "SPARE_IO":
            return ("MAIN", index, self.desc.width + bit)
        return (space, index, bit)

    def reset(self):
        words = {"MAIN": self.desc.words,
                 "SPARE_ROW": self.desc.spare_rows * self.desc.mux}
        self.array = {space: [0] * count for space, count in words.items()}
        for (space, index), mask in self.stuck_mask.items():
            if index < len(self.array[space]):
                self.array[space][index] = self.stuck_value[space, index]

    # =========================================================================
    # Cell level
    # =========================================================================
    def _write_word(self, space, index, value, mask):
        words = self.array[space]
        word = (space, index)
        old = words[index]
        new = (old & ~mask) | (value & mask)
        new &= ~(~old & new & self.no_rise.get(word, 0))
        new |= old & ~new & self.no_fall.get(word, 0)
        stuck = self.stuck_mask.get(word)
        if stuck:
            new = (new & ~stuck) | self.stuck_value[word]
        words[index] = new

        # coupling acts after the word is written, on the final aggressor transitions
        changed = (old ^ new) & self.aggressors.get(word, 0)
        bit = 0
        while changed >> bit:
            if changed >> bit & 1:
                rising = new >> bit & 1
                for fault, (victim_space, victim_index, victim_bit) in self.coupling[
                        space, index, bit]:
                    if (fault.trigger == "up") != bool(rising):
                        continue
                    victims = self.array[victim_space]
                    if victim_index >= len(victims):
                        continue
                    if self.stuck_mask.get((victim_space, victim_index), 0) >> victim_bit & 1:
                        continue
                    if fault.kind == "CF_INV":
                        victims[victim_index] ^= 1 << victim_bit
                    else:
                        victims[victim_index] = ((victims[victim_index] & ~(1 << victim_bit))
                                                 | (fault.value & 1) << victim_bit)
            bit += 1

    # =========================================================================
    # Collar and macro port
    # =========================================================================
    def _remap(self, repair):
        """Row spare per logical row and (IO, spare IO) pairs, higher index winning."""
        rows = {}
        cols = {}
        writes = []
        if repair:
            for index in sorted(repair.rows):
                if index < self.desc.spare_rows:
                    rows[repair.rows[index]] = index
            for index in sorted(repair.cols):
                io = repair.cols[index]
                if index < self.desc.spare_cols and io < self.desc.width:
                    cols[io] = index
                    writes.append((io, index))
        return rows, sorted(cols.items()), writes

    def _locate(self, addr, rows):
        row, col = self.desc.split(addr)
        spare = rows.get(row)
        if spare is not None:
            return "SPARE_ROW", spare * self.desc.mux + col
        return "MAIN", self.decoder.get(addr, addr)

    def _write(self, addr, data, remap, bits=None):
        rows, _, writes = remap
        width = self.desc.width
        full = (1 << width) - 1
        bits = full if bits is None else bits & full
        value = data & full
        mask = bits
        for io, spare in writes:
            value |= (data >> io & 1) << (width + spare)
            mask |= (bits >> io & 1) << (width + spare)
        space, index = self._locate(addr, rows)
        self._write_word(space, index, value, mask)

    def _read(self, addr, remap):
        rows, cols, _ = remap
        width = self.desc.width
        space, index = self._locate(addr, rows)
        raw = self.array[space][index]
        word = raw & ((1 << width) - 1)
        for io, spare in cols:
            word = (word & ~(1 << io)) | ((raw >> (width + spare) & 1) << io)
        return word

    def write(self, addr, data, repair=None, mask=None):
        """A write through the collar; mask is the functional bit mask, and a
        spare IO takes the mask bit of the IO it replaces."""
        self._write(addr, data, self._remap(repair), mask)

    def read(self, addr, repair=None):
        return self._read(addr, self._remap(repair))

    def run(self, program, repair=None, ops=None):
        """Run a program and return one Fail per miscomparing read."""
        remap = self._remap(repair)
        fails = []
        for op in ops if ops is not None else expand(program, self.desc):
            if op.write:
                self._write(op.addr, op.expected, remap)
                continue
            bits = self._read(op.addr, remap) ^ op.expected
            if bits:
                fails.append(Fail(op.addr, op.row, op.col, op.elem, op.op, op.loop,
                                  bits, op.cycle))
        return fails


def failing_cells(fails):
    """Faulty cells (logical row, IO) of a fail list."""
    cells = set()
    for fail in fails:
        bit = 0
        while fail.bits >> bit:
            if fail.bits >> bit & 1:
                cells.add((fail.row, bit))
            bit += 1
    return cells
