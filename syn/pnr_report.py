#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout summary of the finished units
# =============================================================================

import argparse
import json
import math
import re
import sys
from collections import namedtuple
from pathlib import Path

UNITS = {
    "tbus": "test bus",
    "sched": "scheduler",
    "seq": "sequencer, generators",
    "ra1_0": "RA1 slice 0",
    "ra1_1": "RA1 slice 1",
    "ra2": "RA2",
    "rrf": "repair register file",
    "rdist": "distribution",
    "fuse": "fuse",
    "flog": "fail log",
    "access": "access",
}
UNITS.update({f"collar_{c}": f"collar {c}" for c in range(16)})

# Stage logs of a run to the end, in flow order
STAGES = [
    "1_1_yosys_canonicalize",
    "1_2_yosys",
    "1_synth",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io",
    "3_2_place_iop",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_1_fill",
    "6_1_merge",
    "6_report",
]

SIGNOFF_KEYS = [
    "timing_checks",
    "nets_routed",
    "nets_unrouted",
    "std_cells",
    "macros",
    "cell_area",
    "core_area",
    "setup_wns_WC",
    "setup_tns_WC",
    "hold_wns_WC",
    "hold_tns_WC",
    "setup_wns_BC",
    "setup_tns_BC",
    "hold_wns_BC",
    "hold_tns_BC",
]

ELAPSED = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. "
    r"CPU time: user (\d+(?:\.\d+)?) sys (\d+(?:\.\d+)?) \(\d+%\)\. "
    r"Peak memory: (\d+)KB\.$"
)
DRC_KEY = "detailedroute__route__drc_errors"
SLACK_LIMIT = 1.0e6
PORT_KEYS = ["port_setup_WC", "port_setup_BC"]


class ReportError(Exception):
    pass


# =============================================================================
# Readers
# =============================================================================
def read_signoff(path):
    """Route completeness, cells and per-corner slack from signoff.tcl."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    ended = False
    for number, raw in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        line = raw.strip()
        if ended:
            raise ReportError(f"{path}:{number}: text after the end marker")
        if line == "end":
            ended = True
            continue
        fields = line.split()
        if fields and fields[0] in PORT_KEYS and fields[0] not in values:
            values[fields[0]] = read_port_path(path, number, line, fields[1:])
            continue
        if len(fields) != 2 or fields[0] not in SIGNOFF_KEYS or fields[0] in values:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        values[fields[0]] = read_number(path, number, line, fields[1])
    if not ended:
        raise ReportError(f"{path}: no end marker")
    missing = [key for key in SIGNOFF_KEYS + PORT_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def read_number(path, number, line, text):
    """A finite figure. A slack beyond SLACK_LIMIT is the no-path value of the
    timer, which an unconstrained unit gives."""
    try:
        value = float(text)
    except ValueError as error:
        raise ReportError(f"{path}:{number}: unparsed value '{line}'") from error
    if not math.isfinite(value) or abs(value) > SLACK_LIMIT:
        raise ReportError(f"{path}:{number}: value out of range '{line}'")
    return value


def negative(value):
    """Below zero, counting a slack that rounds to -0.000."""
    return value < 0 or math.copysign(1.0, value) < 0


def read_port_path(path, number, line, fields):
    """Worst input-to-output path as (slack, from, to), or None without one."""
    if fields == ["none"]:
        return None
    if len(fields) != 3:
        raise ReportError(f"{path}:{number}: unparsed line '{line}'")
    return (read_number(path, number, line, fields[0]), fields[1], fields[2])


StageTime = namedtuple("StageTime", "seconds cpu_seconds peak_kb")


def read_stage_times(log_dir):
    """Wall time, CPU time and peak memory of each stage, in flow order."""
    times = {}
    for stage in STAGES:
        path = log_dir / f"{stage}.log"
        if not path.is_file():
            continue
        found = None
        for raw in path.read_text(encoding="utf-8", errors="replace").splitlines():
            match = ELAPSED.match(raw.strip())
            if match:
                found = match
        if found is None:
            raise ReportError(f"{path}: no elapsed time line")
        hours, minutes, secs, user, system, memory = found.groups()
        times[stage] = StageTime(
            int(hours or 0) * 3600 + int(minutes) * 60 + float(secs),
            float(user) + float(system),
            int(memory),
        )
    return times


def check_stage_times(log_dir, times):
    missing = [stage for stage in STAGES if stage not in times]
    if missing:
        raise ReportError(f"{log_dir}: no log of {', '.join(missing)}")


def read_drc(log_dir, report_dir):
    """Violation count left by the detailed router."""
    metrics = log_dir / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"{metrics}: missing")
    data = json.loads(metrics.read_text(encoding="utf-8"))
    if DRC_KEY not in data:
        raise ReportError(f"{metrics}: no {DRC_KEY}")
    count = int(data[DRC_KEY])

    # The router's own report lists each violation, so it must agree.
    report = report_dir / "5_route_drc.rpt"
    if report.is_file():
        listed = sum(
            1
            for line in report.read_text(encoding="utf-8").splitlines()
            if line.startswith("violation type:")
        )
        if listed != count:
            raise ReportError(f"{report}: {listed} violations listed, {count} in {metrics}")
    elif count != 0:
        raise ReportError(f"{report}: missing with {count} violations")
    return count


def unit_dirs(work, unit):
    nickname = f"hmb_pnr_{unit}"
    log_dir = work / "logs" / "asap7" / nickname / "base"
    report_dir = work / "reports" / "asap7" / nickname / "base"
    return nickname, log_dir, report_dir


def read_unit(work, unit, times):
    nickname, log_dir, report_dir = unit_dirs(work, unit)
    check_stage_times(log_dir, times)
    row = read_signoff(work / nickname / "signoff.txt")
    row["drc"] = read_drc(log_dir, report_dir)
    row["seconds"] = sum(stage.seconds for stage in times.values())
    row["peak_kb"] = max(stage.peak_kb for stage in times.values())
    slacks = [row[f"{check}_wns_{corner}"] for check in ("setup", "hold") for corner in ("WC", "BC")]
    slacks += [row[key][0] for key in PORT_KEYS if row[key] is not None]
    row["passed"] = (
        row["timing_checks"] == 0
        and row["nets_routed"] > 0
        and row["nets_unrouted"] == 0
        and row["drc"] == 0
        and not any(negative(slack) for slack in slacks)
    )
    return row


# =============================================================================
# Table
# =============================================================================
HEADER = [
    "Unit",
    "Nets routed",
    "Unrouted",
    "DRC",
    "Timing checks",
    "Setup WNS WC (ps)",
    "Setup TNS WC (ps)",
    "Hold WNS BC (ps)",
    "Hold TNS BC (ps)",
    "Setup WNS BC (ps)",
    "Hold WNS WC (ps)",
    "Port to port WC (ps)",
    "Port to port BC (ps)",
    "Util.",
    "Cell area (um2)",
    "Instances",
    "Macros",
    "Run time",
    "Peak memory",
    "Result",
]


def format_time(seconds):
    hours, rest = divmod(int(round(seconds)), 3600)
    return f"{hours}:{rest // 60:02d}:{rest % 60:02d}"


def format_port_path(worst):
    if worst is None:
        return "none"
    slack, start, end = worst
    return f"{slack:+,.1f}, {start} to {end}"


def format_row(unit, row):
    return [
        UNITS[unit],
        f"{int(row['nets_routed']):,}",
        f"{int(row['nets_unrouted']):,}",
        f"{row['drc']:,}",
        f"{int(row['timing_checks']):,}",
        f"{row['setup_wns_WC']:+,.1f}",
        f"{row['setup_tns_WC']:,.1f}",
        f"{row['hold_wns_BC']:+,.1f}",
        f"{row['hold_tns_BC']:,.1f}",
        f"{row['setup_wns_BC']:+,.1f}",
        f"{row['hold_wns_WC']:+,.1f}",
        format_port_path(row["port_setup_WC"]),
        format_port_path(row["port_setup_BC"]),
        f"{100.0 * row['cell_area'] / row['core_area']:.1f}%",
        f"{row['cell_area']:,.1f}",
        f"{int(row['std_cells']):,}",
        f"{int(row['macros'])}",
        format_time(row["seconds"]),
        f"{row['peak_kb'] / 1024 / 1024:.1f} GB",
        "pass" if row["passed"] else "FAIL",
    ]


def format_steps(units, times):
    """Wall time, CPU load and peak memory of every stage, one column per unit."""
    header = ["Step"] + [UNITS[unit] for unit in units]
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    for stage in STAGES + ["total"]:
        cells = [stage]
        for unit in units:
            if stage == "total":
                spent = list(times[unit].values())
                seconds = sum(item.seconds for item in spent)
                cpu = sum(item.cpu_seconds for item in spent)
                memory = max((item.peak_kb for item in spent), default=0)
            elif stage in times[unit]:
                seconds, cpu, memory = times[unit][stage]
            else:
                cells.append("missing")
                continue
            cores = cpu / seconds if seconds > 0 else 0.0
            cells.append(f"{format_time(seconds)}, {cores:.1f} cores, {memory / 1024 / 1024:.1f} GB")
        lines.append("| " + " | ".join(cells) + " |")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Layout summary of the finished units")
    parser.add_argument("--work", type=Path, required=True, help="flow work folder")
    parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    args = parser.parse_args()

    lines = ["| " + " | ".join(HEADER) + " |", "|" + "---|" * len(HEADER)]
    status = 0
    times = {}
    for unit in args.units:
        try:
            times[unit] = read_stage_times(unit_dirs(args.work, unit)[1])
            row = read_unit(args.work, unit, times[unit])
        except ReportError as error:
            print(f"pnr {unit}: {error}", file=sys.stderr)
            times.setdefault(unit, {})
            status = 1
            continue
        if not row["passed"]:
            status = 1
        lines.append("| " + " | ".join(format_row(unit, row)) + " |")

    # Step times
    lines.append("")
    lines.extend(format_steps(args.units, times))
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
