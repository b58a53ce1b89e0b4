#!/usr/bin/env python3
# =============================================================================
# run.py : build and run the netlist test under Icarus
# =============================================================================

import argparse
import os
import pathlib
import re
import subprocess
import sys
import time
from xml.etree import ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[2]
GLS = ROOT / "dv" / "gls"
for folder in (GLS, ROOT / "dv" / "tests", ROOT / "dv" / "model"):
    sys.path.insert(0, str(folder))

from hmb_model import BUILDS, build_descriptors  # noqa: E402
from netlist import COMMENT, PARAMETERS  # noqa: E402

TOP = "hmb_gls_top"
TEST_MODULE = "gls_top"
FAULT_W = 67
# Macro models are looked up in these folders, in order, unless given
MODEL_FOLDERS = [ROOT / "rtl" / "common" / "macros", ROOT / "rtl" / "common", ROOT / "dv" / "tb",
                 GLS]
HARNESS = [
    ROOT / "dv" / "tb" / "hmb_efuse_model.sv",
    GLS / "hmb_gls_sram.sv",
    GLS / "hmb_gls_top.sv",
]


# =============================================================================
# Sources
# =============================================================================
def cell_models(flow_home):
    folder = pathlib.Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    files = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(path) for path in files if not path.exists()]
    if missing or len(files) < 2:
        raise SystemExit("ASAP7 cell models not found in %s" % folder)
    return files


def generic_models():
    """Yosys models of the internal gates and flops of a generic netlist."""
    try:
        share = subprocess.run(["yosys-config", "--datdir"], check=True, capture_output=True,
                               text=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError) as error:
        raise SystemExit("yosys-config failed: %s" % error)
    path = pathlib.Path(share) / "simcells.v"
    if not path.exists():
        raise SystemExit("Yosys cell models not found in %s" % share)
    return [path]


def defined_modules(paths):
    names = set()
    for path in paths:
        names.update(re.findall(r"^\s*module\s+(\\\S+|\w+)", path.read_text(errors="replace"),
                                re.M))
    return names


def macro_models(needed, given):
    """Model files for the types in needed: the given files first, then the
    first file in MODEL_FOLDERS that defines a type still missing."""
    chosen = list(given)
    defined = defined_modules(chosen)
    for name in sorted(needed):
        if name in defined:
            continue
        for folder in MODEL_FOLDERS:
            paths = [path for path in sorted(folder.glob("*.v")) + sorted(folder.glob("*.sv"))
                     if name in defined_modules([path])]
            if paths:
                clash = defined_modules(paths[:1]) & defined
                if clash:
                    raise SystemExit("%s defines %s again" % (paths[0], ", ".join(sorted(clash))))
                chosen.append(paths[0])
                defined |= defined_modules(paths[:1])
                break
    return chosen


def instantiated_types(netlist):
    """Cell and macro types instantiated in the netlist."""
    text = netlist.read_text()
    return set(re.findall(r"^\s*(\\\S+|[A-Za-z_]\w*)\s+%s(?:\\\S+|[A-Za-z_]\w*)\s*%s\(" % (
        PARAMETERS, COMMENT), text, re.M)) - {
        "module", "input", "output", "wire", "assign", "inout", "reg"}


def parameters(build):
    """Widths and descriptor columns of the harness, from the reference model."""
    descs = build_descriptors(build)
    table = BUILDS[build]

    def column(values, width):
        value = 0
        for index, item in enumerate(values):
            assert 0 <= item < (1 << width)
            value |= item << (index * width)
        return "%d'h%x" % (width * len(values), value)

    words = max(desc.words for desc in descs)
    return {
        "NUM_COLLARS": len(descs),
        "PORT_AW": max(1, (words - 1).bit_length()),
        "PORT_DW": max(desc.width for desc in descs),
        "FUSE_AW": max(1, (table["fuse_records"] - 1).bit_length()),
        "FUSE_RECORDS": table["fuse_records"],
        "FAULT_W": FAULT_W,
        "ROWS_TABLE": column([desc.rows for desc in descs], 16),
        "MUX_LOG2_TABLE": column([desc.mux_log2 for desc in descs], 4),
        "WIDTH_TABLE": column([desc.width for desc in descs], 8),
        "READ_LAT_TABLE": column([desc.read_lat for desc in descs], 2),
        "SPARE_ROWS_TABLE": column([desc.spare_rows for desc in descs], 3),
        "SPARE_COLS_TABLE": column([desc.spare_cols for desc in descs], 3),
    }


def plant_x(netlist, port, out, cells):
    """Copy of the netlist whose flop nearest to port[0] loads x; returns the
    copy and the flop's hierarchical name."""
    from netlist import Netlist, name_of

    parsed = Netlist(netlist, cells)
    found, _ = parsed.flops_behind(port, 0, limit=1)
    if not found or not found[0][1].startswith(("DFF", "SDF", "\\$_DFF", "\\$_SDFF")):
        raise SystemExit("no flop behind %s in %s" % (port, netlist))
    path = found[0][0]
    try:
        text = parsed.with_x(path)
    except ValueError as error:
        raise SystemExit(str(error))
    copy = out / ("%s_x.v" % port)
    out.mkdir(parents=True, exist_ok=True)
    copy.write_text(text)
    return copy, name_of(path)


# =============================================================================
# Run
# =============================================================================
def run_rtl(build):
    """The test on the RTL testbench top, a reference for the test itself."""
    import hmb_env

    name = "gls_rtl_%s" % build
    start = time.monotonic()
    hmb_env.sim_build(name, "hmb_tb_top", hmb_env.TOP_SOURCES, ["rtl/hmb_%s.f" % build])
    tests, failures = hmb_env.sim_run(name, "hmb_tb_top", TEST_MODULE, label="rtl",
                                      extra_env={"HMB_GLS_NETLIST": ""})
    log = hmb_env.sim_log(name, "rtl")
    for line in log.splitlines():
        if line.startswith("GLS ") or "AssertionError" in line:
            print("gls rtl: " + line.strip())
    print("gls rtl: %.0f s, log %s" % (time.monotonic() - start,
                                      hmb_env.build_dir(name) / "run_rtl" / "sim.log"))
    if tests == 0 or failures:
        print("gls rtl: FAIL")
        return 1
    print("gls rtl: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=pathlib.Path)
    parser.add_argument("--build", default="pnr")
    parser.add_argument("--out", default=ROOT / "build" / "gls", type=pathlib.Path)
    parser.add_argument("--models", nargs="*", default=[], type=pathlib.Path,
                        help="simulation models of the macros in the netlist")
    parser.add_argument("--plant-x", metavar="PORT",
                        help="tie the D input of the flop nearest to PORT[0] to x in a copy of "
                             "the netlist, and pass only when the X check names PORT and that flop")
    parser.add_argument("--rtl", action="store_true",
                        help="run the same test on the build's RTL under Verilator")
    parser.add_argument("--generic", action="store_true",
                        help="the netlist holds Yosys internal cells, simulated with simcells.v")
    args = parser.parse_args()
    if args.rtl:
        return run_rtl(args.build)

    if args.netlist is None:
        parser.error("--netlist is required without --rtl")
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home and not args.generic:
        raise SystemExit("FLOW_HOME must name the OpenROAD flow")
    netlist = args.netlist.resolve()
    if not netlist.exists():
        raise SystemExit("netlist %s not found" % netlist)
    cells = generic_models() if args.generic else cell_models(flow_home)
    planted = None
    if args.plant_x:
        netlist, planted = plant_x(netlist, args.plant_x, args.out.resolve(), cells)
        print("gls: %s loads x in %s" % (planted, netlist))

    # every instantiated type needs a model
    types = instantiated_types(netlist)
    models = macro_models(types - defined_modules(cells + HARNESS),
                          [path.resolve() for path in args.models])
    sources = cells + models + HARNESS + [netlist]
    undefined = sorted(types - defined_modules(sources))
    if undefined:
        raise SystemExit("no simulation model for %s" % ", ".join(undefined))
    macros = sorted(name for name in types if name.startswith("fake"))
    print("gls: netlist %s, macros: %s, models: %s" % (
        netlist, ", ".join(macros) or "none",
        ", ".join(str(path.relative_to(ROOT)) if ROOT in path.parents else str(path)
                  for path in models) or "none"))

    from cocotb_tools.runner import get_runner

    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    runner = get_runner("icarus")
    start = time.monotonic()
    runner.build(
        sources=[str(path) for path in sources],
        hdl_toplevel=TOP,
        parameters=parameters(args.build),
        timescale=("1ns", "1ps"),
        build_dir=str(out / "sim"),
        always=True,
        log_file=str(out / "build.log"),
    )
    built = time.monotonic()
    results = out / "results.xml"
    results.unlink(missing_ok=True)
    try:
        runner.test(
            hdl_toplevel=TOP,
            hdl_toplevel_lang="verilog",
            test_module=TEST_MODULE,
            build_dir=str(out / "sim"),
            test_dir=str(out),
            results_xml=str(results),
            extra_env={"HMB_GLS_NETLIST": str(netlist),
                       "HMB_GLS_CELLS": os.pathsep.join(str(path) for path in cells)},
            log_file=str(out / "sim.log"),
        )
    except (SystemExit, RuntimeError):
        pass
    done = time.monotonic()

    # a missing result, a skipped test or no test at all is a failure
    tests, failures = 0, 0
    if results.exists():
        for case in ElementTree.parse(results).iter("testcase"):
            tests += 1
            if case.find("failure") is not None or case.find("error") is not None or \
                    case.find("skipped") is not None:
                failures += 1
    log = (out / "sim.log").read_text(errors="replace") if (out / "sim.log").exists() else ""
    lines = log.splitlines()
    first = next((i for i, line in enumerate(lines) if "AssertionError: " in line), None)
    if first is not None:
        # the first failing check and the indented lines that continue it
        print("gls: " + lines[first].strip())
        for line in lines[first + 1:]:
            if not line.startswith(" " * 40) or "**" in line:
                break
            print("gls:   " + line.strip())
    for line in lines:
        if line.startswith("GLS "):
            print("gls: " + line.strip())
    print("gls: build %.0f s, simulation %.0f s, total %.0f s, log %s" % (
        built - start, done - built, done - start, out / "sim.log"))
    if planted:
        # the planted x must be caught by the X check and traced to its flop
        want = "unknown output: %s bit 0" % args.plant_x
        traced = re.search(r"^\s+%s \(\S+\) \S+=x, \d+ gates away" % re.escape(planted), log, re.M)
        caught = tests == 1 and failures == 1 and want in log
        if caught and traced:
            print("gls: planted x caught and traced to %s" % planted)
            return 0
        print("gls: planted x %s" % (
            "caught but NOT traced to %s" % planted if caught else "NOT caught"))
        return 1
    if tests == 0 or failures:
        print("gls: FAIL (%d of %d tests failed or did not run)" % (failures or 1, tests))
        return 1
    print("gls: PASS (%d of %d tests)" % (tests, tests))
    return 0


if __name__ == "__main__":
    sys.exit(main())
