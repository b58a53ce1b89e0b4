#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and timing summary of one build
# =============================================================================

import argparse
import json
import re
import sys

FLOP = re.compile(r"^(ASYNC_)?DFF")
LATCH = re.compile(r"^D[HL]Lx")
MACRO = re.compile(r"^fake")

UNITS = [
    ("collars", "collars"),
    ("tbus", "test bus"),
    ("sched", "scheduler"),
    ("seq", "sequencer, generators"),
    ("ra1", "RA1 slice"),
    ("ra2", "RA2"),
    ("rrf", "repair register file"),
    ("rdist", "distribution"),
    ("access", "access"),
    ("fuse", "fuse"),
    ("flog", "fail log"),
]
LABELS = dict(UNITS)


class ReportError(Exception):
    pass


# =============================================================================
# Run time
# =============================================================================
def read_time(path):
    """Wall time in seconds and peak memory in GB from /usr/bin/time -v."""
    result = {}
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.strip()
            match = re.match(r"^Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([0-9:.]+)$", line)
            if match:
                seconds = 0.0
                for part in match.group(1).split(":"):
                    seconds = seconds * 60 + float(part)
                result["wall"] = seconds
                continue
            match = re.match(r"^Maximum resident set size \(kbytes\): (\d+)$", line)
            if match:
                result["peak"] = int(match.group(1)) / 1024 / 1024
                continue
            match = re.match(r"^Exit status: (\d+)$", line)
            if match:
                result["status"] = int(match.group(1))
    for key in ("wall", "peak", "status"):
        if key not in result:
            raise ReportError(f"{path}: no {key} figure")
    if result["status"] != 0:
        raise ReportError(f"{path}: step exited with {result['status']}")
    return result


# =============================================================================
# Timing
# =============================================================================
def read_timing(path):
    patterns = {
        "corner": re.compile(r"^corner (\S+)$"),
        "wns": re.compile(r"^wns (-?[0-9.]+)$"),
        "tns": re.compile(r"^tns (-?[0-9.]+)$"),
        "failing": re.compile(r"^failing (\d+)$"),
        "path": re.compile(r"^path (-?[0-9.]+) (\d+) (\S+) (\S+)$"),
        "unit": re.compile(r"^unit (\S+) (-?[0-9.]+) (\d+) (\S+) (\S+)$"),
        "no_path": re.compile(r"^unit (\S+) none$"),
        "end": re.compile(r"^end$"),
    }
    result = {"paths": [], "units": {}}
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            for key, pattern in patterns.items():
                match = pattern.match(line)
                if not match:
                    continue
                if key == "path":
                    slack, depth, start, end = match.groups()
                    result["paths"].append((float(slack), int(depth), start, end))
                elif key == "unit":
                    unit, slack, depth, start, end = match.groups()
                    result["units"][timing_unit(unit)] = (float(slack), int(depth), start, end)
                elif key == "no_path":
                    result["units"][timing_unit(match.group(1))] = None
                elif key == "end":
                    result["end"] = True
                else:
                    result[key] = match.group(1)
                break
            else:
                raise ReportError(f"{path}: unparsed line: {line}")
    for key in ("corner", "wns", "tns", "failing", "end"):
        if key not in result:
            raise ReportError(f"{path}: no {key} section")
    if not result["paths"]:
        raise ReportError(f"{path}: no timing path")
    if not result["units"]:
        raise ReportError(f"{path}: no unit path")
    if result["corner"] != "WC":
        raise ReportError(f"{path}: timed at corner {result['corner']}, not WC")
    return result


# =============================================================================
# Unit statistics
# =============================================================================
STAT_LINES = [
    ("skip", re.compile(r"^Found gzip magic in file `\S+', decompressing using zlib\.$")),
    ("skip", re.compile(r"^\d+\. Printing statistics\.$")),
    ("section", re.compile(r"^=== (.+) ===$")),
    ("block", re.compile(r"^ *\+-+(Local )?Count(, excluding| including) submodules\.$")),
    ("skip", re.compile(r"^ *\| +\+-(Local )?Area(, excluding| including) submodules\.$")),
    ("skip", re.compile(r"^ *\| +\|$")),
    ("row", re.compile(r"^ *(\d+|-) +(\S+) (  )?(\S.*)$")),
    ("area", re.compile(r"^ *Chip area for (top )?module '\\?(\S+)': ([0-9.]+)$")),
    # a module without cells, such as a layout wrapper, has no share
    ("skip", re.compile(r"^ *of which used for sequential elements: [0-9.]+ \(([0-9.]+|-?nan)%\)$")),
]


def read_stat(path):
    """Design totals of one layout unit from the flow's synth_stat.txt."""
    blocks = []
    section = None
    area = None
    module_area = {}
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.rstrip()
            if not line:
                continue
            for kind, pattern in STAT_LINES:
                match = pattern.match(line)
                if match:
                    break
            else:
                raise ReportError(f"{path}: unparsed line: {line}")
            if kind == "section":
                section = match.group(1)
            elif kind == "block":
                if section is None:
                    raise ReportError(f"{path}: statistics before the first module")
                blocks.append((section, []))
            elif kind == "row":
                if not blocks or blocks[-1][0] != section:
                    raise ReportError(f"{path}: count outside a table: {line}")
                count, _, item, name = match.groups()
                blocks[-1][1].append((count, bool(item), name))
            elif kind == "area" and match.group(1) and section == "design hierarchy":
                area = float(match.group(3))
            elif kind == "area" and not match.group(1):
                module_area[section] = float(match.group(3))

    # The totals table is the one of the design hierarchy that counts cells.
    # A unit synthesized flat has one module and no hierarchy section, so its
    # module table is the totals.
    def counts_cells(rows):
        return "cells" in (row[2] for row in rows if not row[1])

    tables = [rows for name, rows in blocks if name == "design hierarchy" and counts_cells(rows)]
    modules = [name for name, rows in blocks if name != "design hierarchy" and counts_cells(rows)]
    if not tables and len(modules) == 1 and not any(name == "design hierarchy" for name, _ in blocks):
        tables = [rows for name, rows in blocks if name == modules[0] and counts_cells(rows)]
        area = module_area.get(modules[0])
    if len(tables) != 1:
        raise ReportError(f"{path}: no design hierarchy totals")
    if area is None:
        raise ReportError(f"{path}: no top module area")

    totals = {"cells": None, "flops": 0, "latches": 0, "macros": 0, "area": area}
    summed = 0
    group = None
    for count, item, name in tables[0]:
        if not item:
            group = name
            if name == "cells":
                totals["cells"] = int(count)
            continue
        if group != "cells":
            continue
        number = int(count)
        summed += number
        if FLOP.match(name):
            totals["flops"] += number
        elif LATCH.match(name):
            totals["latches"] += number
        elif MACRO.match(name):
            totals["macros"] += number
    if summed != totals["cells"]:
        raise ReportError(f"{path}: cell types sum to {summed}, not {totals['cells']}")
    return totals


# =============================================================================
# Synthesis logs
# =============================================================================
def check_logs(read_log, synth_log):
    """The marker removal ran, and flattening resolved no driver conflict."""
    with open(read_log, encoding="utf-8") as handle:
        removed = re.findall(r"^hmb: (\d+) undriven markers removed$", handle.read(), re.M)
    if len(removed) != 1:
        raise ReportError(f"{read_log}: no marker removal line")
    with open(read_log, encoding="utf-8") as handle:
        merge = re.findall(r"^hmb: (\d+) collars in (\d+) variants, (\d+) merged$", handle.read(), re.M)
    if len(merge) != 1:
        raise ReportError(f"{read_log}: no collar merge line")
    # the read step ends with an opt_clean that would resolve a conflict too
    for log in (read_log, synth_log):
        with open(log, encoding="utf-8") as handle:
            conflicts = handle.read().count("Driver-driver conflict")
        if conflicts:
            raise ReportError(f"{log}: {conflicts} driver conflicts")
    return int(removed[0]), tuple(int(value) for value in merge[0][:2])


# =============================================================================
# Units
# =============================================================================
def timing_unit(key):
    """Unit label of a key such as ra1_3 or top."""
    if key == "top":
        return "top level"
    match = re.match(r"^ra1_(\d+)$", key)
    if match:
        return f"RA1 slice {match.group(1)}"
    if key in LABELS:
        return LABELS[key]
    raise ReportError(f"unit key {key} is unknown")


def unit_of(module):
    """Unit label of a module kept by syn/canonicalize.tcl."""
    if module == "hmb_top":
        return "top level"
    if re.match(r"^hmb_unit_collar_\d+$", module):
        return LABELS["collars"]
    if module in ("hmb_unit_apb", "hmb_unit_csr", "hmb_unit_tap"):
        return LABELS["access"]
    if not module.startswith("hmb_unit_"):
        raise ReportError(f"module {module} belongs to no unit")
    return timing_unit(module.removeprefix("hmb_unit_"))


def read_units(path):
    """Design totals, and cells, flops and area per unit over every instance."""
    # stat prints the liberty decompression notes ahead of the JSON text
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    if "{" not in lines:
        raise ReportError(f"{path}: no statistics")
    start = lines.index("{")
    for line in lines[:start]:
        if not re.match(r"^Found gzip magic in file `\S+', decompressing using zlib\.$", line):
            raise ReportError(f"{path}: unparsed line: {line}")
    stat = json.loads("\n".join(lines[start:]))
    modules = {name.lstrip("\\"): entry for name, entry in stat.get("modules", {}).items()}
    design = stat.get("design")
    if not modules or not design:
        raise ReportError(f"{path}: no module or design statistics")
    if "hmb_top" not in modules:
        raise ReportError(f"{path}: no hmb_top module")
    for name, entry in modules.items():
        if "area" not in entry:
            raise ReportError(f"{path}: no area for {name}")

    # instances of each module, from the top down
    count = {name: 0 for name in modules}
    count["hmb_top"] = 1
    order = ["hmb_top"]
    for name in order:
        for kind, number in modules[name]["num_cells_by_type"].items():
            if kind in modules:
                if count[kind] == 0:
                    order.append(kind)
                count[kind] += count[name] * number
    unused = [name for name in modules if count[name] == 0]
    if unused:
        raise ReportError(f"{path}: modules without an instance: {unused}")

    units = {}
    for name, entry in modules.items():
        own_cells = 0
        own_flops = 0
        child_area = 0.0
        for kind, number in entry["num_cells_by_type"].items():
            if kind in modules:
                child_area += number * modules[kind]["area"]
                continue
            own_cells += number
            if FLOP.match(kind):
                own_flops += number
        # rounding of the hierarchical areas leaves residues on glue modules
        own_area = entry["area"] - child_area
        own_area = own_area if abs(own_area) >= 0.05 else 0.0
        unit = units.setdefault(unit_of(name), [0, 0, 0.0])
        unit[0] += count[name] * own_cells
        unit[1] += count[name] * own_flops
        unit[2] += count[name] * own_area

    totals = {"cells": 0, "flops": 0, "latches": 0, "macros": 0, "area": float(design["area"])}
    for kind, number in design["num_cells_by_type"].items():
        if kind in modules:
            continue
        totals["cells"] += number
        if FLOP.match(kind):
            totals["flops"] += number
        elif LATCH.match(kind):
            totals["latches"] += number
        elif MACRO.match(kind):
            totals["macros"] += number
    if totals["cells"] != design["num_cells"]:
        raise ReportError(f"{path}: cell types sum to {totals['cells']}, not {design['num_cells']}")
    summed = [sum(unit[index] for unit in units.values()) for index in range(3)]
    if summed[0] != totals["cells"] or summed[1] != totals["flops"]:
        raise ReportError(f"{path}: units sum to {summed[0]} cells and {summed[1]} flops, "
                          f"not {totals['cells']} and {totals['flops']}")
    return totals, units


def unit_order(name):
    labels = [label for _, label in UNITS]
    if name.startswith("RA1 slice "):
        return (labels.index("RA1 slice"), int(name.rsplit(" ", 1)[1]))
    if name in labels:
        return (labels.index(name), 0)
    return (len(labels), 0)


# =============================================================================
# Summary
# =============================================================================
def print_totals(stat):
    print(f"  cells        {stat['cells']:>10}")
    print(f"  flops        {stat['flops']:>10}")
    print(f"  latches      {stat['latches']:>10}")
    print(f"  macros       {stat['macros']:>10}")


def print_timing(timing, paths):
    print(f"  WNS (ps)     {float(timing['wns']):>10.1f}   slow corner, before placement")
    print(f"  TNS (ps)     {float(timing['tns']):>10.1f}")
    print(f"  failing      {timing['failing']:>10}   endpoints")
    print()
    print(f"  {'slack':>8} {'depth':>5}  startpoint -> endpoint")
    for slack, depth, start, end in timing["paths"][:paths]:
        print(f"  {slack:>8.1f} {depth:>5}  {start} -> {end}")
    print()


def print_unit_paths(timing):
    print(f"  {'unit':<24} {'slack':>8} {'depth':>5}  worst register-to-register path")
    for name in sorted(timing["units"], key=unit_order):
        if timing["units"][name] is None:
            print(f"  {name:<24} {'none':>8}")
            continue
        slack, depth, start, end = timing["units"][name]
        print(f"  {name:<24} {slack:>8.1f} {depth:>5}  {start} -> {end}")
    print()


def build_summary(args):
    try:
        run = read_time(args.time)
        timing = read_timing(args.timing)
        stat, units = read_units(args.units)
        markers, (collars, variants) = check_logs(args.read_log, args.synth_log)
    except (OSError, ValueError, KeyError, ReportError) as error:
        print(f"synth {args.build}: {error}", file=sys.stderr)
        return 1

    print(f"Build {args.build}")
    print_totals(stat)
    print(f"  markers      {markers:>10}   undriven markers removed after reading")
    print(f"  collars      {collars:>10}   in {variants} variants, each mapped once")
    print(f"  run time (s) {run['wall']:>10.0f}   synthesis, wall clock")
    print(f"  memory (GB)  {run['peak']:>10.2f}   synthesis, peak resident")
    print(f"  area (um2)   {stat['area']:>10.1f}")
    print_timing(timing, args.paths)
    print(f"  {'unit':<24} {'cells':>9} {'flops':>9} {'area (um2)':>11}")
    total = [0, 0, 0.0]
    for name in sorted(units, key=unit_order):
        cells, flops, area = units[name]
        total = [total[0] + cells, total[1] + flops, total[2] + area]
        print(f"  {name:<24} {cells:>9} {flops:>9} {area:>11.1f}")
    print(f"  {'sum':<24} {total[0]:>9} {total[1]:>9} {total[2]:>11.1f}")
    print()
    print_unit_paths(timing)
    return 0


def unit_summary(args):
    try:
        run = read_time(args.time)
        timing_run = read_time(args.timing_time)
        timing = read_timing(args.timing)
        stat = read_stat(args.stat)
    except (OSError, ValueError, KeyError, ReportError) as error:
        print(f"synth-unit {args.unit} {args.build}: {error}", file=sys.stderr)
        return 1

    print(f"Unit {args.unit}, build {args.build}")
    print_totals(stat)
    print(f"  run time (s) {run['wall']:>10.0f}   synthesis, wall clock")
    print(f"  memory (GB)  {run['peak']:>10.2f}   synthesis, peak resident")
    print(f"  run time (s) {timing_run['wall']:>10.0f}   timing, wall clock")
    print(f"  memory (GB)  {timing_run['peak']:>10.2f}   timing, peak resident")
    print(f"  area (um2)   {stat['area']:>10.1f}")
    print_timing(timing, args.paths)
    print_unit_paths(timing)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--time", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--paths", type=int, default=10)

    # whole build
    parser.add_argument("--units")
    parser.add_argument("--read-log")
    parser.add_argument("--synth-log")

    # one layout unit
    parser.add_argument("--unit")
    parser.add_argument("--stat")
    parser.add_argument("--timing-time")
    args = parser.parse_args()

    needed = ("stat", "timing_time") if args.unit else ("units", "read_log", "synth_log")
    missing = ["--" + name.replace("_", "-") for name in needed if getattr(args, name) is None]
    if missing:
        parser.error("missing " + ", ".join(missing))
    return unit_summary(args) if args.unit else build_summary(args)


if __name__ == "__main__":
    sys.exit(main())
