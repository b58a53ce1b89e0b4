#!/usr/bin/env python3
# =============================================================================
# draw.py : draws the RTL lines and faults of the mutant table
# =============================================================================
"""Draw mutant lines once and write dv/mutants/mutants.csv.

Candidate lines are the logic lines of the units' RTL files (the file lists
rtl/<unit>/<unit>.f) that at least one operator below can change. They are
split into control and data lines, and `shuf` with a fixed random source
draws half of the mutants from each group. Each line's operator is chosen by
the same seed from the operators that apply to it, in the fixed order of
OPERATORS. Later draws only add rows: rows already in the table keep their id,
and a new row takes the next id after the highest in the table. A later draw
for units added since can be limited to their files with --only, and to the
lines changed since a commit with --since.
"""

import argparse
import csv
import fnmatch
import hashlib
import pathlib
import random
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
UNITS = ["collar", "tbus", "seq", "agen", "sched", "ra1", "ra2", "rrf", "rdist", "access",
         "fuse", "flog", "common"]
SEED = "haast-mbisr-mutants"

# The top level has no unit file list. Its files joined the candidates after
# the first draw, so they are taken only when --only names them, which keeps
# a draw without --only as it was.
TOP_FILES = ["rtl/top/hmb_ctrl.sv", "rtl/top/hmb_top.sv"]

# =============================================================================
# Operators
# =============================================================================
# (name, pattern, replacement); the first match on the line is replaced
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_ge", r"(?<=[\w\)\]] )<(?= [\w\(])", ">="),
    ("gt_to_le", r"(?<=[\w\)\]] )>(?= [\w\(])", "<="),
    ("plus_to_minus", r"(?<=[\w\)\]] )\+(?= [\w\(])", "-"),
    ("minus_to_plus", r"(?<=[\w\)\]] )-(?= [\w\(])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[\w\(])", ""),
    ("drop_invert", r"~(?=[\w\(])", ""),
    ("bitand_to_bitor", r"(?<=[\w\)\]] )&(?= [\w\(~])", "|"),
    ("bitor_to_bitand", r"(?<=[\w\)\]] )\|(?= [\w\(~])", "&"),
    ("xor_to_or", r"(?<=[\w\)\]] )\^(?= [\w\(~])", "|"),
    ("negate_if", r"\bif \((.*)\)(?= begin|$)", r"if (!(\1))"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|state|valid|_en\b|enable|busy|done|ready|req|ack|start|"
    r"stop|last|abort|take|grant|count|cnt|full|empty|round|pending|load|shift")

SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import|package|endpackage|module|endmodule|interface|"
    r"localparam|parameter|typedef|function|endfunction|input|output|inout|"
    r"assert|cover|assume|property|endproperty|\$|begin|end\b|default:|for \()")


def unit_files(only=()):
    files = []
    for unit in UNITS:
        listing = ROOT / "rtl" / unit / (unit + ".f")
        for line in listing.read_text().split():
            path = ROOT / line
            if path.suffix != ".sv" or path.name.endswith("_pkg.sv"):
                continue
            if only and not any(fnmatch.fnmatch(line, pattern) for pattern in only):
                continue
            files.append(path)
    for line in TOP_FILES if only else []:
        if any(fnmatch.fnmatch(line, pattern) for pattern in only):
            files.append(ROOT / line)
    return files


def changed_lines(path, since):
    """Line numbers of the present file that differ from the file at since."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", str(path.relative_to(ROOT))],
                            cwd=ROOT, capture_output=True, text=True, check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def operators_for(text):
    return [op for op in OPERATORS if re.search(op[1], text)]


def candidates(only=(), since=None):
    control, data = [], []
    for path in unit_files(only):
        in_comment = False
        changed = changed_lines(path, since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if "/*" in stripped:
                in_comment = True
            if in_comment:
                in_comment = "*/" not in stripped
                continue
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP.match(code) or "assert property" in code or \
                    "unused" in code:
                continue
            if not operators_for(code) or (changed is not None and number not in changed):
                continue
            row = "%s:%d" % (path.relative_to(ROOT), number)
            (control if CONTROL_WORDS.search(code) else data).append(row)
    return control, data


def seeded_bytes(seed):
    """A fixed byte stream for shuf --random-source."""
    out = bytearray()
    counter = 0
    while len(out) < 1 << 16:
        out += hashlib.sha256(("%s/%d" % (seed, counter)).encode()).digest()
        counter += 1
    return bytes(out)


def shuf(lines, count, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(seeded_bytes(seed))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name],
                                input="\n".join(lines) + "\n", capture_output=True,
                                text=True, check=True)
    return result.stdout.split()


# =============================================================================
# Catching tests
# =============================================================================
# A unit bench where the unit has one, since it builds in a fraction of the
# time of the top level
TOP = "dv/tests/test_top.py::test_top[%s]"
STORAGE = "dv/units/rrf/test_rrf.py::test_rrf_bench[fuse_addresses_beyond_memory]"
RRF_CMD = "dv/tests/test_commands.py::test_commands[rrf_cmd_beyond_memory]"
CATCHER = {
    "collar": "dv/units/collar/test_collar.py::test_collar_unit",
    "tbus": "dv/units/collar/test_tbus.py::test_tbus_unit",
    "seq": "dv/units/seq/test_seq.py::test_seq",
    "agen": "dv/units/seq/test_seq.py::test_seq",
    "sched": TOP % "slots_and_budget",
    "ra1": "dv/units/ra/test_ra.py::test_ra_bench",
    "ra2": "dv/units/ra/test_ra.py::test_ra_bench",
    "rrf": STORAGE,
    "rdist": STORAGE,
    "access": TOP % "smoke",
    "fuse": STORAGE,
    "flog": "dv/units/seq/test_seq.py::test_seq",
    "top": TOP % "smoke",
    "tap": "dv/tests/test_tap.py::test_tap[tap_registers]",
    # the RAM wrapper bench takes every tile class of both wrappers
    "hmb_ram_1rw.sv": "dv/units/ram/test_ram.py::test_ram[macros]",
    "hmb_ram_1r1w.sv": "dv/units/ram/test_ram.py::test_ram[macros]",
    "hmb_sync.sv": "dv/tests/test_tap.py::test_tap[tap_registers]",
}


BENCHES = ("collar", "tbus", "seq", "agen", "ra1", "ra2", "flog", "rrf", "rdist", "fuse")


def catcher(file, text):
    """The test expected to catch a mutant of this line."""
    unit = pathlib.Path(file).parts[1]
    if unit in BENCHES:
        return CATCHER[unit]
    if unit == "common":
        return CATCHER.get(pathlib.Path(file).name, TOP % "smoke")
    if pathlib.Path(file).name.startswith("hmb_tap"):
        return CATCHER["tap"]
    if re.search(r"abort|stop", text, re.IGNORECASE):
        return TOP % "abort_and_commands"
    if re.search(r"budget|weight", text, re.IGNORECASE):
        return TOP % "slots_and_budget"
    if re.search(r"OPC_LOAD|accept_load", text):
        return TOP % "fail_attribution"
    if re.search(r"RRF|rrf", text):
        return RRF_CMD if file.endswith(("hmb_csr.sv", "hmb_csr_rrf.sv")) else TOP % "end_to_end_repair"
    return CATCHER[unit]


def mutate(text, operator):
    name, pattern, replacement = operator
    return re.sub(pattern, replacement, text, count=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--only", nargs="*", default=[],
                        help="file patterns (rtl/fuse/*) the draw is limited to")
    parser.add_argument("--since", help="commit; only lines changed since it are drawn")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], " ".join(row["old"].split())) for row in rows}

    control, data = candidates(args.only, args.since)
    half = args.count // 2
    drawn = [(item, "control") for item in shuf(control, half, args.seed + "/control")]
    drawn += [(item, "data") for item in shuf(data, args.count - half, args.seed + "/data")]

    rng = random.Random(args.seed)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for item, group in drawn:
        file, line = item.rsplit(":", 1)
        text = (ROOT / file).read_text().splitlines()[int(line) - 1]
        if (file, line) in taken or (file, " ".join(text.split())) in taken_text:
            continue
        options = operators_for(text.split("//")[0])
        operator = options[rng.randrange(len(options))]
        rows.append(dict(id="M%02d" % next_id, file=file, line=line, group=group,
                         operator=operator[0], old=text.strip(),
                         new=mutate(text, operator).strip(), test=catcher(file, text)))
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line fault that is applied\n"
                     "# only to a copy of the repository to check that its test fails.\n")
        writer = csv.DictWriter(handle, fieldnames=["id", "file", "line", "group", "operator",
                                                    "old", "new", "test"])
        writer.writeheader()
        writer.writerows(rows)
    print("%d rows in %s (%d control and %d data candidates)" % (
        len(rows), TABLE.relative_to(ROOT), len(control), len(data)))


if __name__ == "__main__":
    main()
