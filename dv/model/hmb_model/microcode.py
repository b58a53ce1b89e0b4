# =============================================================================
# microcode.py : march element words and algorithm images
# =============================================================================

import json
import pathlib
import re
from dataclasses import dataclass, field

NUM_ELEMS = 16
MAX_OPS = 8
CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"

BG_SOLID = 0
BG_CHECKER = 1
BG_ROW_STRIPE = 2
BG_COL_STRIPE = 3

# =============================================================================
# UC_CTRL and UC_OPS fields
# =============================================================================
CTRL_DOWN = 0
CTRL_COL_FAST = 1
CTRL_BG = 2
CTRL_LAST = 4
CTRL_PAUSE = 5
CTRL_LOOP_EN = 6
CTRL_LOOP_TO = 7
CTRL_LOOP_COUNT = 16

OPS_WRITE = 0
OPS_DATA = 8
OPS_LAST_OP = 16


@dataclass
class Element:
    ops: tuple = ()
    down: bool = False
    col_fast: bool = False
    bg: int = BG_SOLID
    last: bool = False
    pause: bool = False
    pause_length: int = 0
    loop_en: bool = False
    loop_to: int = 0
    loop_count: int = 0

    def __post_init__(self):
        self.ops = tuple(op.lower() for op in self.ops)
        for op in self.ops:
            if op not in ("r0", "r1", "w0", "w1"):
                raise ValueError("bad operation %r" % op)
        if not self.pause and not 1 <= len(self.ops) <= MAX_OPS:
            raise ValueError("an element has 1 to 8 operations")


def encode(element):
    """Return the (UC_OPS, UC_CTRL) words of one element."""
    ctrl = (int(element.down) << CTRL_DOWN
            | int(element.col_fast) << CTRL_COL_FAST
            | (element.bg & 3) << CTRL_BG
            | int(element.last) << CTRL_LAST
            | int(element.pause) << CTRL_PAUSE
            | int(element.loop_en) << CTRL_LOOP_EN
            | (element.loop_to & 0xF) << CTRL_LOOP_TO
            | (element.loop_count & 0xFF) << CTRL_LOOP_COUNT)
    if element.pause:
        return element.pause_length & 0xFFFFFFFF, ctrl

    ops = (len(element.ops) - 1) << OPS_LAST_OP
    for index, op in enumerate(element.ops):
        ops |= (op[0] == "w") << (OPS_WRITE + index)
        ops |= (op[1] == "1") << (OPS_DATA + index)
    return ops, ctrl


def decode(ops, ctrl):
    """Return the element held in a (UC_OPS, UC_CTRL) pair."""
    pause = bool(ctrl >> CTRL_PAUSE & 1)
    element = dict(
        down=bool(ctrl >> CTRL_DOWN & 1),
        col_fast=bool(ctrl >> CTRL_COL_FAST & 1),
        bg=ctrl >> CTRL_BG & 3,
        last=bool(ctrl >> CTRL_LAST & 1),
        pause=pause,
        loop_en=bool(ctrl >> CTRL_LOOP_EN & 1),
        loop_to=ctrl >> CTRL_LOOP_TO & 0xF,
        loop_count=ctrl >> CTRL_LOOP_COUNT & 0xFF,
    )
    if pause:
        return Element(pause_length=ops & 0xFFFFFFFF, **element)

    count = (ops >> OPS_LAST_OP & 7) + 1
    names = []
    for index in range(count):
        kind = "w" if ops >> (OPS_WRITE + index) & 1 else "r"
        names.append(kind + str(ops >> (OPS_DATA + index) & 1))
    return Element(ops=tuple(names), **element)


# =============================================================================
# Programs
# =============================================================================
def encode_program(program):
    """Return the 16 (UC_OPS, UC_CTRL) pairs of a program, unused ones zero."""
    if not 1 <= len(program) <= NUM_ELEMS:
        raise ValueError("a program has 1 to 16 elements")
    words = [encode(element) for element in program]
    if not program[-1].last and len(program) < NUM_ELEMS:
        words[-1] = (words[-1][0], words[-1][1] | 1 << CTRL_LAST)
    return words + [(0, 0)] * (NUM_ELEMS - len(words))


def decode_program(words):
    """Return the elements that run: element 0 to the first with last set."""
    program = []
    for ops, ctrl in list(words)[:NUM_ELEMS]:
        element = decode(ops, ctrl)
        program.append(element)
        if element.last:
            break
    return program


_TERM = re.compile(r"\s*(any|up|down|pause)\s*\(([^)]*)\)\s*$")


def parse(notation):
    """Parse a march in text notation, e.g. "{any(w0); up(r0,w1); down(r1)}".

    An element may be preceded by modifiers "col" (column-fast) and
    "bg=<solid|checker|row|col>", e.g. "col bg=checker up(r0,w1)".
    "pause(<cycles>)" gives a pause element.
    """
    body = notation.strip()
    if body.startswith("{") and body.endswith("}"):
        body = body[1:-1]
    program = []
    backgrounds = dict(solid=BG_SOLID, checker=BG_CHECKER, row=BG_ROW_STRIPE,
                       col=BG_COL_STRIPE)
    for text in filter(None, (part.strip() for part in body.split(";"))):
        words = text.split()
        modifiers, term = words[:-1], words[-1]
        while modifiers and not _TERM.match(term):
            term = modifiers.pop() + term
        match = _TERM.match(term)
        if not match:
            raise ValueError("bad march element %r" % text)
        order, args = match.groups()
        options = {}
        for modifier in modifiers:
            if modifier == "col":
                options["col_fast"] = True
            elif modifier.startswith("bg="):
                options["bg"] = backgrounds[modifier[3:]]
            else:
                raise ValueError("bad modifier %r" % modifier)
        if order == "pause":
            program.append(Element(pause=True, pause_length=int(args, 0), **options))
        else:
            ops = tuple(op.strip() for op in args.split(","))
            program.append(Element(ops=ops, down=order == "down", **options))
    program[-1].last = True
    return program


# =============================================================================
# Algorithm table
# =============================================================================
ALGORITHMS = {
    "ats":            ("ATS",      "{any(w0); any(r0,w1); any(r1)}"),
    "mats":           ("MATS",     "{any(w0); any(r0,w1); any(r1)}"),
    "mats_plus":      ("MATS+",    "{any(w0); up(r0,w1); down(r1,w0)}"),
    "mats_plus_plus": ("MATS++",   "{any(w0); up(r0,w1); down(r1,w0,r0)}"),
    "march_a":        ("March A",  "{any(w0); up(r0,w1,w0,w1); up(r1,w0,w1); "
                                   "down(r1,w0,w1,w0); down(r0,w1,w0)}"),
    "march_b":        ("March B",  "{any(w0); up(r0,w1,r1,w0,r0,w1); up(r1,w0,w1); "
                                   "down(r1,w0,w1,w0); down(r0,w1,w0)}"),
    "march_c":        ("March C",  "{any(w0); up(r0,w1); up(r1,w0); any(r0); "
                                   "down(r0,w1); down(r1,w0); any(r0)}"),
    "march_x":        ("March X",  "{any(w0); up(r0,w1); down(r1,w0); any(r0)}"),
    "march_y":        ("March Y",  "{any(w0); up(r0,w1,r1); down(r1,w0,r0); any(r0)}"),
    "march_la":       ("March LA", "{any(w0); up(r0,w1,w0,w1,r1); up(r1,w0,w1,w0,r0); "
                                   "down(r0,w1,w0,w1,r1); down(r1,w0,w1,w0,r0); down(r0)}"),
    "march_sr_plus":  ("March SR+", "{down(w0); up(r0,r0,w1,r1,r1,w0,r0); down(r0); up(w1); "
                                    "down(r1,r1,w0,r0,r0,w1,r1); up(r1)}"),
    "march_ss":       ("March SS", "{any(w0); up(r0,r0,w0,r0,w1); up(r1,r1,w1,r1,w0); "
                                   "down(r0,r0,w0,r0,w1); down(r1,r1,w1,r1,w0); any(r0)}"),
}

# operations per address, from the algorithm table
OPS_PER_WORD = {
    "ats": 4, "mats": 4, "mats_plus": 5, "mats_plus_plus": 6, "march_a": 15,
    "march_b": 17, "march_c": 11, "march_x": 6, "march_y": 8, "march_la": 22,
    "march_sr_plus": 18, "march_ss": 22,
}


@dataclass
class Image:
    key: str
    name: str
    notation: str
    words: list = field(default_factory=list)

    @property
    def program(self):
        return decode_program(self.words)


def build_image(key):
    name, notation = ALGORITHMS[key]
    return Image(key, name, notation, encode_program(parse(notation)))


def image_text(image):
    rows = ['    {"uc_ops": "0x%08x", "uc_ctrl": "0x%08x"}' % word for word in image.words]
    return ("{\n"
            '  "name": %s,\n'
            '  "notation": %s,\n'
            '  "elements": [\n%s\n  ]\n'
            "}\n") % (json.dumps(image.name), json.dumps(image.notation), ",\n".join(rows))


def write_images(folder=CASES):
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    for key in ALGORITHMS:
        (folder / (key + ".json")).write_text(image_text(build_image(key)))


def load_image(key, folder=CASES):
    """Load dv/tests/cases/<key>.json (or a path) as an Image."""
    path = pathlib.Path(key)
    if not path.suffix:
        path = pathlib.Path(folder) / (key + ".json")
    record = json.loads(path.read_text())
    words = [(int(word["uc_ops"], 0), int(word["uc_ctrl"], 0))
             for word in record["elements"]]
    return Image(path.stem, record["name"], record["notation"], words)


def load_program(key, folder=CASES):
    return load_image(key, folder).program


if __name__ == "__main__":
    write_images()
