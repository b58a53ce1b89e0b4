# =============================================================================
# fuse.py : fuse records, sense and merge, program order, chain images
# =============================================================================

from dataclasses import dataclass, field, replace

from .memory import Repair

FUSE_RECORDS = 256
RECORD_BITS = 32
MARKER_BIT = 31
CHECK_LOW = 6
CHECK_MASK = 0x1F
ZERO_BIT = 5
ROW, COLUMN = 0, 1
SPARES = 8
ADDR_MASK = 0x3FFF


# =============================================================================
# Record format
# =============================================================================
@dataclass(frozen=True)
class Record:
    collar: int
    kind: int
    index: int
    addr: int

    @property
    def slot(self):
        """Spare field of the repair register file word (rows 0-3, columns 4-7)."""
        return self.index + (4 if self.kind == COLUMN else 0)


def check_bits(word):
    """Number of 0 bits among record bits 31:6 (bit 5 stays zero)."""
    return sum(1 for bit in range(CHECK_LOW, RECORD_BITS) if not (word >> bit) & 1)


def encode(record):
    word = (1 << MARKER_BIT) | (record.collar & 0xFF) << 23 | (record.kind & 1) << 22
    word |= (record.index & 3) << 20 | (record.addr & ADDR_MASK) << 6
    return word | check_bits(word)


def decode(word):
    """Fields of a record, whether or not it is valid."""
    return Record(collar=(word >> 23) & 0xFF, kind=(word >> 22) & 1,
                  index=(word >> 20) & 3, addr=(word >> 6) & ADDR_MASK)


def classify(word, descs):
    """'blank', 'valid' or 'bad' under the validity rules of the record format."""
    if word == 0:
        return "blank"
    if not (word >> MARKER_BIT) & 1 or (word >> ZERO_BIT) & 1:
        return "bad"
    if (word & CHECK_MASK) != check_bits(word):
        return "bad"
    record = decode(word)
    if record.collar >= len(descs):
        return "bad"
    desc = descs[record.collar]
    if record.index >= (desc.spare_cols if record.kind == COLUMN else desc.spare_rows):
        return "bad"
    return "valid" if in_memory(desc, record.kind, record.addr) else "bad"


def in_memory(desc, kind, addr):
    """A row below the memory's rows, or an IO below its width."""
    return addr < (desc.width if kind == COLUMN else desc.rows)


def program_order(word):
    """Bits pulsed for a record: the marker first, then the other 1 bits upward."""
    return [MARKER_BIT] + [bit for bit in range(MARKER_BIT) if (word >> bit) & 1]


# =============================================================================
# Repair register file word
# =============================================================================
@dataclass(frozen=True)
class Spare:
    valid: bool = False
    fused: bool = False
    fresh: bool = False
    addr: int = 0

    @property
    def field(self):
        """Register field: [15] valid, [14] fused, [13:0] address."""
        return int(self.valid) << 15 | int(self.fused) << 14 | (self.addr & ADDR_MASK)


@dataclass
class RepairWord:
    spares: list = field(default_factory=lambda: [Spare() for _ in range(SPARES)])

    @classmethod
    def from_registers(cls, fields, flags=0):
        return cls([Spare(valid=bool(value >> 15 & 1), fused=bool(value >> 14 & 1),
                          fresh=bool(flags >> slot & 1), addr=value & ADDR_MASK)
                    for slot, value in enumerate(fields)])

    def copy(self):
        return RepairWord(list(self.spares))

    @property
    def fields(self):
        return [spare.field for spare in self.spares]

    @property
    def flags(self):
        return sum(int(spare.fresh) << slot for slot, spare in enumerate(self.spares))

    def repair(self, desc=None):
        """Valid spares as a Repair, limited to the descriptor's spares when given."""
        rows = desc.spare_rows if desc else 4
        cols = desc.spare_cols if desc else 4
        result = Repair()
        for slot, spare in enumerate(self.spares):
            if not spare.valid:
                continue
            if slot < 4 and slot < rows:
                result.rows[slot] = spare.addr
            elif slot >= 4 and slot - 4 < cols:
                result.cols[slot - 4] = spare.addr
        return result

    def __eq__(self, other):
        return isinstance(other, RepairWord) and self.spares == other.spares


def rrf_write_refused(desc, fields):
    """An RRF_CMD write is refused when a field it marks valid names a row or
    IO not below the memory's, whatever the descriptor's spare counts."""
    for slot, value in enumerate(fields):
        kind = COLUMN if slot >= 4 else ROW
        if value >> 15 & 1 and not in_memory(desc, kind, value & ADDR_MASK):
            return True
    return False


def rrf_write(word, desc, fields, flags):
    """The file word after an RRF_CMD write, and whether it was refused."""
    if rrf_write_refused(desc, fields):
        return word.copy(), True
    return RepairWord.from_registers(fields, flags), False


def records_of(build):
    """FUSE_RECORDS of a build."""
    return build.get("fuse_records", FUSE_RECORDS)


def empty_file(descs):
    return {cid: RepairWord() for cid in range(len(descs))}


# =============================================================================
# Sense and merge
# =============================================================================
@dataclass
class SenseResult:
    next: int
    bad: int
    reads: int
    words: dict
    bad_indexes: list


def sense(array, descs, words=None, records=FUSE_RECORDS):
    """Read records from index 0 up to the first blank one and merge each valid
    record into its collar's word. array maps index to record word; missing
    indexes are blank. words is the file before the sense (cleared when None)."""
    words = {cid: word.copy() for cid, word in (words or empty_file(descs)).items()}
    bad = []
    index = 0
    while index < records:
        word = array.get(index, 0) if isinstance(array, dict) else array[index]
        kind = classify(word, descs)
        if kind == "blank":
            break
        if kind == "bad":
            bad.append(index)
        else:
            record = decode(word)
            target = words[record.collar]
            target.spares[record.slot] = Spare(valid=True, fused=True, fresh=False,
                                               addr=record.addr)
        index += 1
    reads = index + 1 if index < records else records
    return SenseResult(next=index, bad=len(bad), reads=reads, words=words,
                       bad_indexes=bad)


# =============================================================================
# Program
# =============================================================================
@dataclass
class ProgramResult:
    words: dict
    array: dict
    next: int
    error: bool
    written: list
    pulses: list


def program(words, array, next_index, descs, stuck=None, abort_after=None,
            records=FUSE_RECORDS):
    """FUSE_PROG on a file: one record per valid, unfused spare of the
    descriptor in collar order, rows then columns. stuck maps a record index to its
    stuck-at-0 mask. abort_after ends the command after that many records.
    Returns the new file, the new array, NEXT, the error flag, the records
    written as (index, intended word) and the pulses as (index, bit)."""
    words = {cid: word.copy() for cid, word in words.items()}
    array = dict(array) if isinstance(array, dict) else dict(enumerate(array))
    stuck = stuck or {}
    written = []
    pulses = []
    error = False
    for cid in sorted(words):
        desc = descs[cid]
        slots = list(range(desc.spare_rows)) + [4 + j for j in range(desc.spare_cols)]
        for slot in slots:
            spare = words[cid].spares[slot]
            if not spare.valid or spare.fused:
                continue
            if not in_memory(desc, COLUMN if slot >= 4 else ROW, spare.addr):
                continue
            if abort_after is not None and len(written) >= abort_after:
                return ProgramResult(words, array, next_index, error, written, pulses)
            if next_index >= records:
                return ProgramResult(words, array, next_index, True, written, pulses)
            record = Record(collar=cid, kind=COLUMN if slot >= 4 else ROW,
                            index=slot % 4, addr=spare.addr)
            intended = encode(record)
            pulses += [(next_index, bit) for bit in program_order(intended)]
            result = array.get(next_index, 0) | (intended & ~stuck.get(next_index, 0))
            array[next_index] = result
            written.append((next_index, intended))
            next_index += 1
            if result != intended:
                return ProgramResult(words, array, next_index, True, written, pulses)
            words[cid].spares[slot] = replace(spare, fused=True)
    return ProgramResult(words, array, next_index, error, written, pulses)


# =============================================================================
# Chain image
# =============================================================================
def chain_image(desc, word):
    """Collar image: per row spare its valid bit and row address, then per
    column spare its valid bit and IO index, each LSB first from bit 0."""
    image = 0
    position = 0
    for slot in list(range(desc.spare_rows)) + [4 + j for j in range(desc.spare_cols)]:
        spare = word.spares[slot]
        bits = desc.row_bits if slot < 4 else desc.io_bits
        image |= int(spare.valid) << position
        image |= (spare.addr & ((1 << bits) - 1)) << (position + 1)
        position += 1 + bits
    assert position == desc.img_len
    return image


def image_repair(desc, image):
    """The repair a collar applies when it holds an image."""
    result = Repair()
    position = 0
    for slot in list(range(desc.spare_rows)) + [4 + j for j in range(desc.spare_cols)]:
        bits = desc.row_bits if slot < 4 else desc.io_bits
        valid = (image >> position) & 1
        addr = (image >> (position + 1)) & ((1 << bits) - 1)
        if valid:
            if slot < 4:
                result.rows[slot] = addr
            else:
                result.cols[slot - 4] = addr
        position += 1 + bits
    return result


def power_on_images(array, descs, records=FUSE_RECORDS):
    """Chain image of every collar after a clk reset: a sense on a cleared file."""
    result = sense(array, descs, records=records)
    return {cid: chain_image(descs[cid], word) for cid, word in result.words.items()}
