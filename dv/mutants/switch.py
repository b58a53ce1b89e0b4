# =============================================================================
# switch.py : writes mutants behind a runtime selector
# =============================================================================
"""Put the rows of the mutant table behind a runtime selector in a copy."""

import re

SELECTOR = "hmb_mutant"
PLUSARG = "HMB_MUTANT"

DECLARATION = re.compile(
    r"^\s*(localparam|parameter|typedef|logic|wire|reg|bit|int|integer|byte|shortint|"
    r"longint|var|genvar|input|output|inout|function|task|module|import)\b")
LVALUE = re.compile(r"^(\{.*\}|[A-Za-z_]\w*(\s*(\[[^\]]*\]|\.\s*\w+))*)$")
LABEL = re.compile(r"^(\s*[A-Za-z_]\w*\s*:(?!:)\s*)")
PAIRS = {"(": ")", "[": "]", "{": "}"}


def number(row):
    """The selector value of a row (M17 is 17)."""
    return int(re.sub(r"\D", "", row["id"]))


def code(line):
    return line.split("//")[0].rstrip()


def closing(text, start):
    """Index of the bracket that closes the one at start, or None."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] in PAIRS:
            depth += 1
        elif text[index] in PAIRS.values():
            depth -= 1
            if depth == 0:
                return index
    return None


def balance(text):
    return sum(1 if char in PAIRS else -1 if char in PAIRS.values() else 0 for char in text)


# =============================================================================
# Statements
# =============================================================================
OPERATOR_END = re.compile(r"(&&|\|\||[|&^+\-*?:=]|<=|>=|==|!=|<|>)$")
OPERATOR_START = re.compile(r"^(&&|\|\||[|&^+?]|==|!=|<=|>=)")


def statement(lines, index):
    """First and last line of the statement holding lines[index]. A statement
    runs on where a line ends in an operator or leaves a bracket open, and
    back where a line starts with one. It also runs on where the next line
    starts with an operator, since a row on the first line would otherwise
    see only part of its statement."""
    first = index
    while first > 0:
        above = code(lines[first - 1]).strip()
        here = code(lines[first]).strip()
        if OPERATOR_START.match(here) or (above and OPERATOR_END.search(above)
                                          and not above.endswith(":")):
            first -= 1
        else:
            break
    last = index
    depth = sum(balance(code(lines[number])) for number in range(first, index + 1))
    while last + 1 < len(lines):
        here = code(lines[last]).strip()
        below = code(lines[last + 1]).strip()
        if depth > 0 or (OPERATOR_END.search(here) and not here.endswith(":")) or \
                (not here.endswith(";") and OPERATOR_START.match(below)):
            last += 1
            depth += balance(code(lines[last]))
        else:
            break
    return first, last


def joined(lines, first, last):
    return " ".join(code(line).strip() for line in lines[first:last + 1])


def assignment(text):
    """(head, body, tail) of an assignment whose right side is body."""
    depth = 0
    for index, char in enumerate(text):
        if char in PAIRS:
            depth += 1
        elif char in PAIRS.values():
            depth -= 1
        elif depth == 0 and char == "=":
            before = text[index - 1] if index else ""
            after = text[index + 1] if index + 1 < len(text) else ""
            if after == "=" or before in "=!>":
                return None
            head = text[:index + 1]
            target = head[:-2] if before == "<" else head[:-1]
            target = LABEL.sub("", target, count=1).strip()
            target = re.sub(r"^assign\s+", "", target)
            if not LVALUE.match(target) or not text.endswith(";"):
                return None
            return head, text[index + 1:-1], ";"
    return None


def condition(text):
    """(head, body, tail) of an if whose condition is body, no named block."""
    found = re.match(r"^((?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?if\s*)\(", text)
    if not found:
        return None
    start = found.end() - 1
    end = closing(text, start)
    if end is None or not re.fullmatch(r"\s*(begin)?\s*", text[end + 1:]):
        return None
    return text[:start + 1], text[start + 1:end], text[end:]


def connection(text):
    """(head, body, tail) of a named port connection whose expression is body."""
    found = re.match(r"^(\.\w+\s*)\(", text)
    if not found:
        return None
    start = found.end() - 1
    end = closing(text, start)
    if end is None or not re.fullmatch(r"\s*,?\s*", text[end + 1:]):
        return None
    return text[:start + 1], text[start + 1:end], text[end:]


def in_parameter_list(lines, index):
    """The line stands inside a #( ... ) list."""
    depth = 0
    for number in range(index - 1, -1, -1):
        text = code(lines[number])
        for position in range(len(text) - 1, -1, -1):
            char = text[position]
            if char in PAIRS.values():
                depth += 1
            elif char in PAIRS:
                if depth == 0:
                    return text[:position].rstrip().endswith("#")
                depth -= 1
        if re.match(r"^\s*(module|endmodule)\b", text):
            return False
    return False


def constant_function(lines, index):
    """The line is in a function that a parameter or localparam calls."""
    name = None
    for number in range(index, -1, -1):
        text = code(lines[number])
        if re.match(r"^\s*endfunction\b", text) and number != index:
            return False
        found = re.match(r"^\s*function\b.*?(\w+)\s*\(", text)
        if found:
            name = found.group(1)
            break
        if re.match(r"^\s*(module|endmodule)\b", text):
            return False
    if name is None:
        return False
    call = re.compile(r"\b%s\s*\(" % re.escape(name))
    return any(re.match(r"^\s*(localparam|parameter)\b", code(line)) and call.search(code(line))
               for line in lines)


def header_end(lines, index):
    """Line that ends the header of the module holding lines[index], or None."""
    start = None
    for number in range(index, -1, -1):
        if re.match(r"^\s*module\b", code(lines[number])):
            start = number
            break
    if start is None:
        return None
    depth = 0
    seen = False
    for number in range(start, index):
        text = code(lines[number])
        for position, char in enumerate(text):
            if char in PAIRS:
                depth += 1
                seen = True
            elif char in PAIRS.values():
                depth -= 1
            elif char == ";" and depth == 0 and seen and text[:position].rstrip().endswith(")"):
                return number
    return None


# =============================================================================
# Rows
# =============================================================================
def split(text, lines, index):
    """(head, body, tail) of the part of a statement a row may change."""
    # An assignment pattern in a ternary needs a type the selector would hide
    if DECLARATION.match(text) or "'{" in text:
        return None
    found = condition(text) or assignment(text)
    if found:
        return None if constant_function(lines, index) else found
    found = connection(text)
    if found and not in_parameter_list(lines, index):
        return found
    return None


def same(left, right):
    return left.split() == right.split()


# Operators of draw.py whose new text keeps the width of the old text.
# negate_if narrows only an if condition, which is tested for nonzero.
SAME_WIDTH = {"eq_to_ne", "ne_to_eq", "and_to_or", "or_to_and", "lt_to_ge", "gt_to_le",
              "plus_to_minus", "minus_to_plus", "one_to_zero", "zero_to_one", "drop_invert",
              "bitand_to_bitor", "bitor_to_bitand", "xor_to_or", "negate_if"}
LOGICAL_LEFT = re.compile(r"(&&|\|\||!|=|<|>|\bif|^\s*\.\w+)$")
LOGICAL_RIGHT = re.compile(r"^(&&|\|\||\?|;|,|==|!=|<|>|begin\b|$)")


def keeps_width(old, new, operator):
    """Both texts of the row can share one ternary. They share its width, so
    a dropped ! is taken only where a logical operator, a compare or the
    whole expression holds its operand."""
    if operator in SAME_WIDTH:
        return True
    if operator != "drop_not":
        return False
    start = next((index for index, (left, right) in enumerate(zip(old, new)) if left != right),
                 len(new))
    if old[start:start + 1] != "!":
        return False
    left = old[:start].rstrip(" (")
    rest = old[start + 1:]
    if rest.startswith("("):
        end = closing(rest, 0)
        if end is None:
            return False
        rest = rest[end + 1:]
    else:
        operand = re.match(r"[\w.']+(\[[^\]]*\])*(\.\w+(\[[^\]]*\])*)*", rest)
        if not operand:
            return False
        rest = rest[operand.end():]
    return bool(LOGICAL_LEFT.search(left) and LOGICAL_RIGHT.match(rest.lstrip(" )")))


def drops_term(old, new, operator):
    """The new body is the old one without its last && or || operand. The
    old body is then a one-bit logical result, so the ternary takes the
    width that the new body has on its own."""
    if operator != "drop_term":
        return False
    old, new = " ".join(old.split()), " ".join(new.split())
    if not new or not old.startswith(new) or balance(new) != 0:
        return False
    if not re.match(r"^(&&|\|\|)\s*\S", old[len(new):].lstrip()):
        return False
    depth = 0
    for char in old:
        if char in PAIRS:
            depth += 1
        elif char in PAIRS.values():
            depth -= 1
        elif char == "?" and depth == 0:
            return False
    return True


def plan(lines, row, index):
    """(first, last, head, old body, new body, tail) of a row that can be
    switched, or a reason why it cannot."""
    first, last = statement(lines, index)
    old_text = joined(lines, first, last)
    changed = list(lines)
    changed[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    new_text = joined(changed, first, last)
    if same(old_text, new_text):
        return "no change"
    old = split(old_text, lines, index)
    new = split(new_text, changed, index)
    if old is None or new is None:
        return "not a runtime expression"
    if not same(old[0], new[0]) or not same(old[2], new[2]):
        return "change outside the expression"
    operator = row.get("operator", "")
    if not (keeps_width(lines[index], changed[index], operator)
            or drops_term(old[1], new[1], operator)):
        return "width of the expression changes"
    if header_end(lines, index) is None:
        return "no module header"
    return first, last, old[0], old[1], new[1], old[2]


def switch_file(lines, plans):
    """Rewrite the planned statements of one file, several rows of one
    statement as one chain. Line numbers are kept: a statement is written
    on its first line and its other lines are left empty."""
    result = list(lines)
    groups = {}
    for row, (first, last, head, old_body, new_body, tail) in plans:
        key = (first, last)
        if key in groups:
            if groups[key]["head"] != head or groups[key]["old"] != old_body:
                raise ValueError("rows %s overlap differently" % row["id"])
        else:
            groups[key] = dict(head=head, old=old_body, tail=tail, choices=[])
        groups[key]["choices"].append((number(row), new_body))

    for (first, last), group in groups.items():
        choices = "".join("(%s == %d) ? (%s) : " % (SELECTOR, value, body.strip())
                          for value, body in group["choices"])
        indent = lines[first][:len(lines[first]) - len(lines[first].lstrip())]
        head = group["head"].rstrip() + ("" if group["head"].endswith("(") else " ")
        result[first] = "%s%s%s(%s)%s" % (indent, head, choices, group["old"].strip(),
                                         group["tail"])
        for blank in range(first + 1, last + 1):
            result[blank] = ""

    # the selector of each module, on the line that ends its header
    for line in sorted({header_end(lines, first) for first, _ in groups}):
        result[line] = with_selector(result[line])
    return result, sorted(groups)


SELECTOR_DECLARATION = (" int unsigned %s; initial if (!$value$plusargs(\"%s=%%d\", %s)) "
                        "%s = 0;" % (SELECTOR, PLUSARG, SELECTOR, SELECTOR))


def with_selector(line):
    text = code(line)
    return text + SELECTOR_DECLARATION + line[len(text):]


def apply_text(lines, plain, spans, row, index):
    """The lines of a switched file with a row applied as text at index. The
    switched statements that share lines with the row's statement first get
    their unswitched text back, because there the row's line is empty or
    holds a whole statement in one."""
    first, last = statement(plain, index)
    result = list(lines)
    for start, end in spans:
        if start <= last and end >= first:
            result[start:end + 1] = plain[start:end + 1]
    if not same(plain[index], row["old"]):
        raise ValueError("%s: line %d does not hold the row's old text" % (row["id"], index + 1))
    text = plain[index]
    result[index] = text[:len(text) - len(text.lstrip())] + row["new"]
    # a module header line keeps the selector that the switch gave it
    if SELECTOR_DECLARATION in lines[index] and SELECTOR_DECLARATION not in result[index]:
        result[index] = with_selector(result[index])
    return result


def switch(copy, rows):
    """Apply every row of rows [(row, line number)] that can be switched to
    the files of copy. Returns id -> None for a switched row, or the reason
    it must be applied as text, and file -> the (first, last) line indices of
    each statement written again."""
    outcome = {}
    spans = {}
    by_file = {}
    for row, line in rows:
        by_file.setdefault(row["file"], []).append((row, line))
    for name, items in sorted(by_file.items()):
        path = copy / name
        lines = path.read_text().split("\n")
        plans = []
        for row, line in items:
            found = plan(lines, row, line - 1)
            if isinstance(found, str):
                outcome[row["id"]] = found
            else:
                plans.append((row, found))
                outcome[row["id"]] = None
        if plans:
            result, spans[name] = switch_file(lines, plans)
            path.write_text("\n".join(result))
    return outcome, spans


# =============================================================================
# Self-check
# =============================================================================
SAMPLE = """module sample (
  input  logic a, b, c, d,
  output logic y
);
  assign y = (a & b)
      | (c & ~d);
endmodule"""


def self_check():
    """Rows on both lines of a two-line statement share one chain, and a
    row applied as text lands on the unswitched statement."""
    plain = SAMPLE.split("\n")
    first = dict(id="M1", operator="bitand_to_bitor", old="assign y = (a & b)",
                 new="assign y = (a | b)")
    second = dict(id="M2", operator="bitor_to_bitand", old="| (c & ~d);", new="& (c & ~d);")
    plans = [(row, plan(plain, row, index)) for row, index in ((first, 4), (second, 5))]
    assert all(isinstance(found, tuple) and found[:2] == (4, 5) for _, found in plans), plans
    switched, spans = switch_file(plain, plans)
    assert switched[4].strip() == ("assign y = (hmb_mutant == 1) ? ((a | b) | (c & ~d)) : "
                                   "(hmb_mutant == 2) ? ((a & b) & (c & ~d)) : "
                                   "((a & b) | (c & ~d));"), switched[4]
    assert switched[5] == "" and SELECTOR_DECLARATION in switched[3]
    text = apply_text(switched, plain, spans, second, 5)
    assert text[3] == switched[3] and text[4:6] == [plain[4], "      & (c & ~d);"], text

    # a dropped && operand is switched, and refused under a top-level ?:
    lines = ["module sample (input logic a, b, c, output logic y);",
             "  assign y = a && !b;", "endmodule"]
    dropped = dict(id="M3", operator="drop_term", old="assign y = a && !b;", new="assign y = a;")
    assert plan(lines, dropped, 1) == (1, 1, "assign y =", " a && !b", " a", ";")
    lines[1] = "  assign y = c ? a : a && !b;"
    guarded = dict(dropped, old="assign y = c ? a : a && !b;", new="assign y = c ? a : a;")
    assert plan(lines, guarded, 1) == "width of the expression changes"
    print("switch.py self-check passed")


if __name__ == "__main__":
    self_check()
