# =============================================================================
# collar_model.py : cycle model of a collar and its SRAM
# =============================================================================
"""Reference model of one collar and a fault-injected SRAM, written from the
interface specification. Cycle t is the clock period that starts at rising
edge t. Inputs of cycle t are sampled on edge t + 1."""

from dataclasses import dataclass, field

PORT_DW = 144
PORT_AW = 14
PORT_MDW = PORT_DW + 4
SPARE_ROWS = 4
SPARE_COLS = 4
COLLAR_W = 8

KIND_IDLE = 0
KIND_SELECT = 1
KIND_OP = 2
KIND_END = 3

BG_SOLID = 0
BG_CHECKER = 1
BG_ROW_STRIPE = 2
BG_COL_STRIPE = 3

# collar pipeline, from the collar input to the SRAM port and to the fail word
PORT_DELAY = 2
FAIL_DELAY = 3


def clog2(value):
    bits = 0
    while (1 << bits) < value:
        bits += 1
    return max(bits, 1)


# -----------------------------------------------------------------------------
# Command and fail word formats
# -----------------------------------------------------------------------------
@dataclass
class Cmd:
    kind: int = KIND_IDLE
    write: int = 0
    data: int = 0
    bg: int = BG_SOLID
    row_par: int = 0
    col_par: int = 0
    addr: int = 0
    tag: int = 0

    def pack(self):
        word = self.kind
        word = (word << 1) | self.write
        word = (word << 1) | self.data
        word = (word << 2) | self.bg
        word = (word << 1) | self.row_par
        word = (word << 1) | self.col_par
        word = (word << 14) | self.addr
        word = (word << 6) | self.tag
        return word


def pack_fail(valid, last, collar, tag, bits):
    word = valid
    word = (word << 1) | last
    word = (word << COLLAR_W) | collar
    word = (word << 6) | tag
    word = (word << PORT_DW) | bits
    return word


def unpack_fail(word):
    return dict(
        valid=(word >> 159) & 1,
        last=(word >> 158) & 1,
        collar=(word >> 150) & 0xFF,
        tag=(word >> 144) & 0x3F,
        bits=word & ((1 << PORT_DW) - 1),
    )


# -----------------------------------------------------------------------------
# Descriptor helpers
# -----------------------------------------------------------------------------
@dataclass
class Desc:
    ident: int
    rows: int
    mux: int
    width: int
    lat: int
    spare_rows: int
    spare_cols: int

    @property
    def row_bits(self):
        return clog2(self.rows)

    @property
    def io_bits(self):
        return clog2(self.width)

    @property
    def img_len(self):
        return (self.spare_rows * (1 + self.row_bits)
                + self.spare_cols * (1 + self.io_bits))

    @property
    def words(self):
        return self.rows << self.mux

    @property
    def io_mask(self):
        return (1 << self.width) - 1


def build_image(desc, rows=(), cols=()):
    """Chain image from (valid, row) and (valid, io) pairs, bit 0 first."""
    image = 0
    pos = 0
    row_list = list(rows) + [(0, 0)] * (desc.spare_rows - len(rows))
    col_list = list(cols) + [(0, 0)] * (desc.spare_cols - len(cols))
    for valid, row in row_list[:desc.spare_rows]:
        image |= valid << pos
        image |= (row & ((1 << desc.row_bits) - 1)) << (pos + 1)
        pos += 1 + desc.row_bits
    for valid, io in col_list[:desc.spare_cols]:
        image |= valid << pos
        image |= (io & ((1 << desc.io_bits) - 1)) << (pos + 1)
        pos += 1 + desc.io_bits
    assert pos == desc.img_len
    return image


def decode_image(desc, image):
    rows = []
    cols = []
    pos = 0
    for _ in range(desc.spare_rows):
        rows.append(((image >> pos) & 1,
                     (image >> (pos + 1)) & ((1 << desc.row_bits) - 1)))
        pos += 1 + desc.row_bits
    for _ in range(desc.spare_cols):
        cols.append(((image >> pos) & 1,
                     (image >> (pos + 1)) & ((1 << desc.io_bits) - 1)))
        pos += 1 + desc.io_bits
    return rows, cols


def expand(desc, data, bg, row_par, col_par):
    """Expected word of an OP (bit b is data ^ bg_bit(b))."""
    word = 0
    for bit in range(desc.width):
        col_stripe = (bit & 1) if desc.mux == 0 else col_par
        bg_bit = {
            BG_SOLID: 0,
            BG_CHECKER: row_par ^ col_stripe,
            BG_ROW_STRIPE: row_par,
            BG_COL_STRIPE: col_stripe,
        }[bg]
        word |= (data ^ bg_bit) << bit
    return word


def row_spare(desc, image, addr):
    """(enable, index) for an access, higher index wins."""
    rows, _ = decode_image(desc, image)
    row = addr >> desc.mux
    hit = (0, 0)
    for index, (valid, spare_row) in enumerate(rows):
        if valid and spare_row == row:
            hit = (1, index)
    return hit


def spare_lanes(desc, image, word):
    """Spare IO bits: spare j carries IO k of the word."""
    _, cols = decode_image(desc, image)
    lanes = 0
    for j, (valid, io) in enumerate(cols):
        if valid and io < desc.width:
            lanes |= ((word >> io) & 1) << j
    return lanes


def repaired_read(desc, image, raw):
    """Read word with IO k taken from its spare IO, higher index wins."""
    _, cols = decode_image(desc, image)
    word = raw & desc.io_mask
    for j, (valid, io) in enumerate(cols):
        if valid and io < desc.width:
            bit = (raw >> (PORT_DW + j)) & 1
            word = (word & ~(1 << io)) | (bit << io)
    return word


# -----------------------------------------------------------------------------
# SRAM
# -----------------------------------------------------------------------------
@dataclass
class Sram:
    desc: Desc
    array: dict = field(default_factory=dict)
    spare: dict = field(default_factory=dict)
    faults: list = field(default_factory=list)

    def location(self, addr, spare_en, spare_row):
        if spare_en:
            column = addr & ((1 << self.desc.mux) - 1)
            return True, (spare_row << self.desc.mux) | column
        return False, addr

    def write(self, addr, spare_en, spare_row, data, mask):
        is_spare, loc = self.location(addr, spare_en, spare_row)
        store = self.spare if is_spare else self.array
        if not is_spare and addr >= self.desc.words:
            return
        store[loc] = (store.get(loc, 0) & ~mask) | (data & mask)

    def read(self, addr, spare_en, spare_row):
        is_spare, loc = self.location(addr, spare_en, spare_row)
        if not is_spare and addr >= self.desc.words:
            return 0
        store = self.spare if is_spare else self.array
        word = store.get(loc, 0)
        for f_spare, f_loc, f_bit, f_value in self.faults:
            if f_spare == is_spare and f_loc == loc:
                word = (word & ~(1 << f_bit)) | (f_value << f_bit)
        return word


# -----------------------------------------------------------------------------
# Collar
# -----------------------------------------------------------------------------
@dataclass
class Inputs:
    rst_n: int = 1
    cmd: Cmd = field(default_factory=Cmd)
    chain_shift: int = 0
    chain_si: int = 0
    repair_done: int = 1
    func_req: int = 0
    func_we: int = 0
    func_addr: int = 0
    func_wdata: int = 0
    func_wmask: int = 0


class CollarModel:
    """Collar behaviour as seen at its ports, cycle by cycle."""

    def __init__(self, desc, sram):
        self.desc = desc
        self.sram = sram
        self.reset()

    def reset(self):
        self.image = 0
        self.selected = False
        self.cmd_hist = [Cmd() for _ in range(PORT_DELAY)]
        self.sel_hist = [False] * PORT_DELAY
        self.image_hist = [0] * PORT_DELAY
        self.checks = [None] * self.desc.lat
        self.fail = 0
        self.reads = [None] * self.desc.lat

    def select_hit(self, inp):
        return (inp.cmd.kind == KIND_SELECT
                and (inp.cmd.addr & 0xFF) == self.desc.ident)

    def test_port(self):
        """Test access at the SRAM port this cycle, from the OP two cycles back."""
        cmd = self.cmd_hist[0]
        if not (self.sel_hist[0] and cmd.kind == KIND_OP):
            return None
        image = self.image_hist[0]
        word = expand(self.desc, cmd.data, cmd.bg, cmd.row_par, cmd.col_par)
        spare_en, spare_row_index = row_spare(self.desc, image, cmd.addr)
        port = dict(req=1, we=cmd.write, addr=cmd.addr, spare_en=spare_en,
                    spare_row=spare_row_index, wdata=0, wmask=0, cmd=cmd)
        if cmd.write:
            _, cols = decode_image(self.desc, image)
            mask_lanes = 0
            for j, (valid, io) in enumerate(cols):
                if valid and io < self.desc.width:
                    mask_lanes |= 1 << j
            port["wdata"] = (spare_lanes(self.desc, image, word) << PORT_DW) | word
            port["wmask"] = (mask_lanes << PORT_DW) | self.desc.io_mask
        return port

    def outputs(self, inp):
        """Expected outputs in this cycle."""
        busy = (not inp.rst_n or not inp.repair_done or self.selected
                or self.select_hit(inp))
        if self.selected:
            port = self.test_port() or dict(req=0)
        else:
            access = inp.func_req and not busy
            spare_en, spare_row_index = row_spare(self.desc, self.image, inp.func_addr)
            wdata = inp.func_wdata & self.desc.io_mask
            wmask = inp.func_wmask & self.desc.io_mask
            port = dict(
                req=int(access),
                we=int(access and inp.func_we),
                addr=inp.func_addr,
                spare_en=spare_en,
                spare_row=spare_row_index,
                wdata=(spare_lanes(self.desc, self.image, inp.func_wdata) << PORT_DW) | wdata,
                wmask=(spare_lanes(self.desc, self.image, inp.func_wmask) << PORT_DW) | wmask,
                cmd=None,
            )
        head = self.reads[-1]
        func_rdata = None
        if head is not None and head["functional"]:
            func_rdata = repaired_read(self.desc, self.image, head["raw"])
        if self.desc.img_len:
            chain_so = self.image & 1
        else:
            chain_so = inp.chain_si
        return dict(port=port, busy=int(busy), fail=self.fail,
                    func_rdata=func_rdata, chain_so=chain_so)

    def step(self, inp):
        """Expected outputs of this cycle, then advance over the clock edge."""
        out = self.outputs(inp)

        # SRAM edge, the macro has no reset
        port = out["port"]
        read = None
        if port["req"]:
            if port["we"]:
                self.sram.write(port["addr"], port["spare_en"], port["spare_row"],
                                port["wdata"], port["wmask"])
            else:
                read = dict(raw=self.sram.read(port["addr"], port["spare_en"],
                                               port["spare_row"]),
                            functional=port["cmd"] is None)
        if not inp.rst_n:
            self.reset()
            return out

        # compare on the data returned in this cycle
        check = self.checks[-1]
        head = self.reads[-1]
        fail = 0
        if check is not None and check["end"]:
            fail = pack_fail(0, 1, self.desc.ident, check["tag"], 0)
        elif check is not None:
            got = repaired_read(self.desc, self.image, head["raw"])
            bits = (got ^ check["word"]) & self.desc.io_mask
            if bits:
                fail = pack_fail(1, 0, self.desc.ident, check["tag"], bits)
        self.fail = fail

        # expected fields, aligned with the SRAM port
        cmd = self.cmd_hist[0]
        new_check = None
        if self.sel_hist[0] and cmd.kind == KIND_OP and not cmd.write:
            new_check = dict(end=False, tag=cmd.tag,
                             word=expand(self.desc, cmd.data, cmd.bg, cmd.row_par,
                                         cmd.col_par))
        elif self.sel_hist[0] and cmd.kind == KIND_END:
            new_check = dict(end=True, tag=cmd.tag)

        leaving_end = check is not None and check["end"]
        self.checks = [new_check] + self.checks[:-1]
        self.reads = [read] + self.reads[:-1]

        # selection
        if self.select_hit(inp):
            self.selected = True
        elif leaving_end:
            self.selected = False

        # command history and repair register
        self.cmd_hist = self.cmd_hist[1:] + [inp.cmd]
        self.sel_hist = self.sel_hist[1:] + [self.selected]
        if inp.chain_shift and self.desc.img_len:
            length = self.desc.img_len
            self.image = (inp.chain_si << (length - 1)) | (self.image >> 1)
        self.image_hist = self.image_hist[1:] + [self.image]
        return out
