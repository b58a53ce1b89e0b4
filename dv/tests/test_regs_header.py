# =============================================================================
# test_regs_header.py : software header against the interface specification
# =============================================================================

import pathlib
import re

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "hmb_regs.h"

MAP_COLUMNS = ["Offset", "Name", "Access", "Reset", "Fields"]
TAP_COLUMNS = ["Code", "Name", "Data register"]

# Both microcode registers are indexed by the element number
COUNT_MACROS = {"UC_OPS": "HMB_UC_ELEMS", "UC_CTRL": "HMB_UC_ELEMS"}


class ParseError(AssertionError):
    pass


# =============================================================================
# Specification tables
# =============================================================================
def list_table(text, title):
    """Header and rows of one list-table, each row a list of cell strings."""
    lines = text.splitlines()
    starts = [i for i, line in enumerate(lines) if line.strip() == ".. list-table:: " + title]
    if len(starts) != 1:
        raise ParseError("%d tables titled %r" % (len(starts), title))
    options, rows = {}, []
    for line in lines[starts[0] + 1:]:
        if not line.strip():
            continue
        if not line.startswith("   "):
            break
        option = re.match(r"^   :([\w-]+):\s*(.*)$", line)
        row = re.match(r"^   \* - (.*)$", line)
        cell = re.match(r"^     - (.*)$", line)
        more = re.match(r"^       (\S.*)$", line)
        if option and not rows:
            options[option.group(1)] = option.group(2)
        elif row:
            rows.append([row.group(1).strip()])
        elif cell and rows:
            rows[-1].append(cell.group(1).strip())
        elif more and rows:
            rows[-1][-1] += " " + more.group(1).strip()
        else:
            raise ParseError("table %r: cannot parse line %r" % (title, line))
    if options.get("header-rows") != "1" or len(rows) < 2:
        raise ParseError("table %r: expected one header row and a body" % title)
    header, body = rows[0], rows[1:]
    for row in body:
        if len(row) != len(header):
            raise ParseError("table %r: row %r has %d cells, header %d" % (
                title, row, len(row), len(header)))
    return header, body


def bit_fields(text, width):
    """[hi:lo] or [bit] fields of a description, as (hi, lo, text) from the
    most significant down. The fields must cover every bit exactly once."""
    parts = re.split(r"\[(\d+)(?::(\d+))?\]", text)
    if parts[0].strip(" ,:"):
        raise ParseError("text before the first field in %r" % text)
    fields = []
    for index in range(1, len(parts), 3):
        high = int(parts[index])
        low = int(parts[index + 1]) if parts[index + 1] is not None else high
        fields.append((high, low, parts[index + 2].strip().rstrip(",.").strip()))
    expected_high = width - 1
    for high, low, _ in fields:
        if high != expected_high or low > high:
            raise ParseError("fields of %r do not cover bits %d:0 in order" % (text, width - 1))
        expected_high = low - 1
    if expected_high != -1:
        raise ParseError("fields of %r stop above bit 0" % text)
    return fields


def number(text):
    return int(text, 0)


def register_map(spec):
    """Registers by name: offset, stride, count, access and reset (None for a
    build-dependent reset), with the field text."""
    header, rows = list_table(spec, "Register map")
    assert header == MAP_COLUMNS, "register map columns %r" % header
    registers, ranges = {}, {}
    for offset, name, access, reset, fields in rows:
        where = re.fullmatch(r"(0x[0-9A-F]{3})(?: \+ (\d+)([a-z]))?", offset)
        label = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\[([a-z])\](?:, ([a-z]) = 0\.\.(\d+))?)?", name)
        mode = re.fullmatch(r"(RO|RW|WO|W1C)(, idle only)?", access)
        value = re.fullmatch(r"0x[0-9A-F]+|\d+|build", reset)
        if not (where and label and mode and value):
            raise ParseError("register map row %r" % [offset, name, access, reset])
        register, index, range_index, last = label.groups()
        if (where.group(3) or None) != index or (range_index and range_index != index):
            raise ParseError("register map row %r: offset and name use other indices"
                             % [offset, name])
        count = None
        if index:
            if last is not None:
                ranges[index] = int(last) + 1
            if index not in ranges:
                raise ParseError("register map row %r: no range for %s" % (name, index))
            count = ranges[index]
        if register in registers:
            raise ParseError("register %s listed twice" % register)
        registers[register] = dict(
            offset=number(where.group(1)),
            stride=int(where.group(2)) if where.group(2) else 0,
            count=count,
            access=mode.group(1),
            reset=None if reset == "build" else number(reset),
            fields=fields)
    return registers


def tap_instructions(spec):
    """TAP instructions by name: code, data register width and its text."""
    header, rows = list_table(spec, "TAP instructions")
    assert header == TAP_COLUMNS, "TAP instruction columns %r" % header
    instructions = {}
    for code, name, register in rows:
        value = re.fullmatch(r"0x[0-9A-F]", code)
        label = re.fullmatch(r"[A-Z][A-Z_]*", name)
        width = re.match(r"(\d+) bits?\b", register)
        if not (value and label and width):
            raise ParseError("TAP instruction row %r" % [code, name, register])
        instructions[name] = dict(code=number(code), width=int(width.group(1)), text=register)
    return instructions


def id_layout(registers):
    """The ID register's fields: ASCII prefix, and the release that the
    field text gives as its example."""
    fields = bit_fields(registers["ID"]["fields"], 32)
    if len(fields) != 3:
        raise ParseError("ID has %d fields, expected prefix, major and minor" % len(fields))
    (prefix_high, prefix_low, prefix_text), (major_high, major_low, major_text), \
        (minor_high, minor_low, minor_text) = fields
    prefix = re.fullmatch(r"(0x[0-9A-F]+) \(``(\w+)`` in ASCII\)", prefix_text)
    release = re.search(r"\((0x[0-9A-F]+) is release (\d+)\.(\d+)\)", minor_text)
    if not (prefix and re.match(r"major\b", major_text) and re.match(r"minor\b", minor_text)
            and release):
        raise ParseError("ID fields %r" % fields)
    return dict(
        prefix=(prefix_high, prefix_low, number(prefix.group(1))),
        ascii=prefix.group(2),
        major=(major_high, major_low),
        minor=(minor_high, minor_low),
        example=number(release.group(1)),
        release=(int(release.group(2)), int(release.group(3))))


def idcode_layout(instructions, major):
    """The IDCODE register's captured value and the value its fields give,
    with the version field taken from the ID register's major version."""
    text = instructions["IDCODE"]["text"]
    width = instructions["IDCODE"]["width"]
    captured = re.fullmatch(r"%d bits, captures (0x[0-9A-F]+): (.*)" % width, text)
    if not captured:
        raise ParseError("IDCODE data register %r" % text)
    composed, named = 0, {}
    for high, low, field in bit_fields(captured.group(2), width):
        constant = re.fullmatch(r"(?:(part number|manufacturer) )?(0x[0-9A-F]+|\d+)", field)
        if re.fullmatch(r"the release's major version", field):
            named["version"], value = (high, low), major
        elif constant:
            value = number(constant.group(2))
            if constant.group(1):
                named[constant.group(1)] = (high, low, value)
        else:
            raise ParseError("IDCODE field [%d:%d] %r" % (high, low, field))
        assert value < 1 << (high - low + 1), "IDCODE field [%d:%d] %r too wide" % (
            high, low, field)
        composed |= value << low
    return dict(captured=number(captured.group(1)), composed=composed, **named)


# =============================================================================
# Software header
# =============================================================================
TOKEN = re.compile(r"\s*(?:(0x[0-9A-Fa-f]+|\d+)[uUlL]*|([A-Za-z_]\w*)|(<<|>>|[-+*|&()]))")


class Header:
    """The header's #define constants, evaluated as unsigned integers."""

    def __init__(self, text):
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S).replace("\\\n", " ")
        self.macros = {}
        for match in re.finditer(r"^#define[ \t]+(\w+)(\(([\w, ]*)\))?[ \t]*(.*)$", text, re.M):
            name, _, params, body = match.groups()
            if name.endswith("_H") and not body:
                continue
            params = [item.strip() for item in params.split(",")] if params else []
            self.macros[name] = (params, body.strip())

    def names(self, pattern):
        return sorted(name for name in self.macros if re.fullmatch(pattern, name))

    def value(self, name, *args):
        if name not in self.macros:
            raise ParseError("%s is not defined in the header" % name)
        params, body = self.macros[name]
        if len(params) != len(args):
            raise ParseError("%s takes %d arguments" % (name, len(params)))
        return self._evaluate(body, dict(zip(params, args)))

    def _evaluate(self, body, bindings):
        body = re.sub(r"\(\s*unsigned\s*\)", " ", body)
        pieces, position = [], 0
        while position < len(body):
            token = TOKEN.match(body, position)
            if not token or token.end() == position:
                if not body[position:].strip():
                    break
                raise ParseError("cannot evaluate %r" % body)
            position = token.end()
            literal, name, operator = token.groups()
            if literal:
                pieces.append(str(int(literal, 0)))
            elif name in bindings:
                pieces.append("(%d)" % bindings[name])
            elif name:
                pieces.append("(%d)" % self.value(name))
            else:
                pieces.append(operator)
        return eval("".join(pieces), {"__builtins__": {}})


@pytest.fixture(scope="module")
def spec():
    return SPEC.read_text()


@pytest.fixture(scope="module")
def header():
    return Header(HEADER.read_text())


# =============================================================================
# Register map
# =============================================================================
def test_register_offsets(spec, header):
    registers = register_map(spec)
    errors = []
    for name, register in registers.items():
        macro = "HMB_%s_OFFSET" % name
        if register["count"] is None:
            if header.value(macro) != register["offset"]:
                errors.append("%s %#x, map %#x" % (macro, header.value(macro), register["offset"]))
            continue
        count_macro = COUNT_MACROS.get(name, "HMB_%s_COUNT" % name)
        if header.value(count_macro) != register["count"]:
            errors.append("%s %d, map %d" % (count_macro, header.value(count_macro),
                                             register["count"]))
        for index in range(register["count"]):
            want = register["offset"] + register["stride"] * index
            if header.value(macro, index) != want:
                errors.append("%s(%d) %#x, map %#x" % (macro, index, header.value(macro, index),
                                                       want))
    for macro in header.names(r"HMB_\w+_OFFSET"):
        if macro[len("HMB_"):-len("_OFFSET")] not in registers:
            errors.append("%s names no register of the map" % macro)
    assert not errors, "\n".join(errors)


def test_reset_values(spec, header):
    registers = register_map(spec)
    macros = header.names(r"HMB_\w+_RESET")
    assert macros, "no reset value in the header"
    errors = []
    for macro in macros:
        name = macro[len("HMB_"):-len("_RESET")]
        if name not in registers or registers[name]["reset"] is None:
            errors.append("%s names no register with a fixed reset" % macro)
        elif header.value(macro) != registers[name]["reset"]:
            errors.append("%s %#x, map %#x" % (macro, header.value(macro),
                                               registers[name]["reset"]))
    assert not errors, "\n".join(errors)


# =============================================================================
# ID and IDCODE
# =============================================================================
def test_id_value(spec, header):
    registers = register_map(spec)
    layout = id_layout(registers)
    assert registers["ID"]["access"] == "RO"

    prefix_high, prefix_low, prefix = layout["prefix"]
    text = layout["ascii"].encode("ascii")
    assert len(text) * 8 == prefix_high - prefix_low + 1, "ID prefix width"
    assert prefix == int.from_bytes(text, "big"), "ID prefix %#x is not %r" % (prefix, text)

    # the field text's example must agree with the field positions
    (major_high, major_low), (minor_high, minor_low) = layout["major"], layout["minor"]
    major, minor = layout["release"]
    example = layout["example"]
    assert (example >> minor_low) & ((1 << (minor_high - minor_low + 1)) - 1) == minor
    assert example >> major_low == major, "release example %#x" % example

    value = prefix << prefix_low | major << major_low | minor << minor_low
    assert registers["ID"]["reset"] == value, "map reset %#x, fields give %#x" % (
        registers["ID"]["reset"], value)
    assert header.value("HMB_ID_VALUE") == value, "HMB_ID_VALUE %#x, fields give %#x" % (
        header.value("HMB_ID_VALUE"), value)

    # field macros and the release the header names
    for field, (high, low) in (("PREFIX", (prefix_high, prefix_low)),
                               ("MAJOR", (major_high, major_low)),
                               ("MINOR", (minor_high, minor_low))):
        mask = ((1 << (high - low + 1)) - 1) << low
        assert header.value("HMB_ID_%s_SHIFT" % field) == low, "HMB_ID_%s_SHIFT" % field
        assert header.value("HMB_ID_%s_MASK" % field) == mask, "HMB_ID_%s_MASK" % field
    assert (header.value("HMB_VERSION_MAJOR"), header.value("HMB_VERSION_MINOR")) == (major, minor), \
        "header release %d.%d, specification %d.%d" % (
            header.value("HMB_VERSION_MAJOR"), header.value("HMB_VERSION_MINOR"), major, minor)


def test_tap_idcode(spec, header):
    registers = register_map(spec)
    layout = id_layout(registers)
    high, low = layout["major"]
    major = registers["ID"]["reset"] >> low & ((1 << (high - low + 1)) - 1)
    instructions = tap_instructions(spec)
    idcode = idcode_layout(instructions, major)

    assert set(idcode) >= {"version", "part number", "manufacturer"}, "IDCODE fields %r" % idcode
    assert idcode["part number"][2] == 0x484D, "part number %#x" % idcode["part number"][2]
    assert idcode["composed"] & 1, "IDCODE bit 0 clear"
    assert idcode["captured"] == idcode["composed"], "IDCODE captures %#x, fields give %#x" % (
        idcode["captured"], idcode["composed"])
    assert header.value("HMB_TAP_IDCODE") == idcode["composed"], \
        "HMB_TAP_IDCODE %#x, fields give %#x" % (header.value("HMB_TAP_IDCODE"),
                                                 idcode["composed"])


def test_tap_instructions(spec, header):
    instructions = tap_instructions(spec)
    errors = []
    for name, instruction in instructions.items():
        macro = "HMB_TAP_IR_" + name
        if header.value(macro) != instruction["code"]:
            errors.append("%s %#x, table %#x" % (macro, header.value(macro), instruction["code"]))
    for macro in header.names(r"HMB_TAP_IR_\w+"):
        if macro not in ("HMB_TAP_IR_LEN", "HMB_TAP_IR_CAPTURE") and \
                macro[len("HMB_TAP_IR_"):] not in instructions:
            errors.append("%s names no instruction of the table" % macro)

    register = re.search(r"a (\d+)-bit\s+instruction\s+register\s+that\s+captures\s+``([01]+)``",
                         spec)
    assert register, "instruction register length and capture not found"
    width, capture = int(register.group(1)), register.group(2)
    assert len(capture) == width
    if header.value("HMB_TAP_IR_LEN") != width:
        errors.append("HMB_TAP_IR_LEN %d, spec %d" % (header.value("HMB_TAP_IR_LEN"), width))
    if header.value("HMB_TAP_IR_CAPTURE") != int(capture, 2):
        errors.append("HMB_TAP_IR_CAPTURE %#x, spec %s" % (header.value("HMB_TAP_IR_CAPTURE"),
                                                           capture))
    if header.value("HMB_TAP_REG_LEN") != instructions["REG_ACCESS"]["width"]:
        errors.append("HMB_TAP_REG_LEN %d, table %d" % (header.value("HMB_TAP_REG_LEN"),
                                                        instructions["REG_ACCESS"]["width"]))
    assert not errors, "\n".join(errors)


# =============================================================================
# Testbench constants
# =============================================================================
def test_testbench_constants(spec):
    import hmb_env
    import tap_env

    registers = register_map(spec)
    instructions = tap_instructions(spec)
    errors = []
    for name, offset in hmb_env.REG.items():
        if name not in registers or registers[name]["offset"] != offset:
            errors.append("hmb_env.REG[%s] %#x is not in the map" % (name, offset))
    if hmb_env.ID_VALUE != registers["ID"]["reset"]:
        errors.append("hmb_env.ID_VALUE %#x" % hmb_env.ID_VALUE)
    high, low = id_layout(registers)["major"]
    idcode = idcode_layout(instructions, registers["ID"]["reset"] >> low
                           & ((1 << (high - low + 1)) - 1))
    if tap_env.IDCODE != idcode["composed"]:
        errors.append("tap_env.IDCODE %#x" % tap_env.IDCODE)
    for name in ("IDCODE", "REG_ACCESS", "BYPASS"):
        if getattr(tap_env, "IR_" + name) != instructions[name]["code"]:
            errors.append("tap_env.IR_%s %#x" % (name, getattr(tap_env, "IR_" + name)))
    if tap_env.REG_DR_W != instructions["REG_ACCESS"]["width"]:
        errors.append("tap_env.REG_DR_W %d" % tap_env.REG_DR_W)
    assert not errors, "\n".join(errors)
