#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout summary of the finished units
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

UNITS = {
    "collar": "collars",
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
    r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*"
    r"Peak memory: (\d+)KB\.$"
)
DRC_KEY = "detailedroute__route__drc_errors"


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
        if len(fields) != 2 or fields[0] not in SIGNOFF_KEYS or fields[0] in values:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        try:
            values[fields[0]] = float(fields[1])
        except ValueError as error:
            raise ReportError(f"{path}:{number}: unparsed value '{line}'") from error
    if not ended:
        raise ReportError(f"{path}: no end marker")
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def read_stage_times(log_dir):
    """Summed wall time in seconds and peak memory in KB over every stage."""
    seconds = 0.0
    peak = 0
    for stage in STAGES:
        path = log_dir / f"{stage}.log"
        if not path.is_file():
            raise ReportError(f"{path}: missing")
        found = None
        for raw in path.read_text(encoding="utf-8", errors="replace").splitlines():
            match = ELAPSED.match(raw.strip())
            if match:
                found = match
        if found is None:
            raise ReportError(f"{path}: no elapsed time line")
        hours, minutes, secs, memory = found.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(memory))
    return seconds, peak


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


def read_unit(work, unit):
    nickname = f"hmb_pnr_{unit}"
    log_dir = work / "logs" / "asap7" / nickname / "base"
    report_dir = work / "reports" / "asap7" / nickname / "base"
    row = read_signoff(work / nickname / "signoff.txt")
    row["drc"] = read_drc(log_dir, report_dir)
    row["seconds"], row["peak_kb"] = read_stage_times(log_dir)
    row["passed"] = (
        row["nets_unrouted"] == 0
        and row["drc"] == 0
        and min(row[f"{check}_wns_{corner}"] for check in ("setup", "hold") for corner in ("WC", "BC"))
        >= 0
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
    "Setup WNS WC (ps)",
    "Setup TNS WC (ps)",
    "Hold WNS BC (ps)",
    "Hold TNS BC (ps)",
    "Setup WNS BC (ps)",
    "Hold WNS WC (ps)",
    "Util.",
    "Cell area (um2)",
    "Instances",
    "Macros",
    "Run time",
    "Peak memory",
    "Result",
]


def format_row(unit, row):
    hours, rest = divmod(int(round(row["seconds"])), 3600)
    return [
        UNITS[unit],
        f"{int(row['nets_routed']):,}",
        f"{int(row['nets_unrouted']):,}",
        f"{row['drc']:,}",
        f"{row['setup_wns_WC']:+,.1f}",
        f"{row['setup_tns_WC']:,.1f}",
        f"{row['hold_wns_BC']:+,.1f}",
        f"{row['hold_tns_BC']:,.1f}",
        f"{row['setup_wns_BC']:+,.1f}",
        f"{row['hold_wns_WC']:+,.1f}",
        f"{100.0 * row['cell_area'] / row['core_area']:.1f}%",
        f"{row['cell_area']:,.1f}",
        f"{int(row['std_cells']):,}",
        f"{int(row['macros'])}",
        f"{hours}:{rest // 60:02d}:{rest % 60:02d}",
        f"{row['peak_kb'] / 1024 / 1024:.1f} GB",
        "pass" if row["passed"] else "FAIL",
    ]


def main():
    parser = argparse.ArgumentParser(description="Layout summary of the finished units")
    parser.add_argument("--work", type=Path, required=True, help="flow work folder")
    parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    args = parser.parse_args()

    lines = ["| " + " | ".join(HEADER) + " |", "|" + "---|" * len(HEADER)]
    status = 0
    for unit in args.units:
        try:
            row = read_unit(args.work, unit)
        except ReportError as error:
            print(f"pnr {unit}: {error}", file=sys.stderr)
            status = 1
            continue
        if not row["passed"]:
            status = 1
        lines.append("| " + " | ".join(format_row(unit, row)) + " |")
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
