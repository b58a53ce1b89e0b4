#!/usr/bin/env python3
# =============================================================================
# run.py : applies each mutant to a copy and runs its test
# =============================================================================
"""Run the mutants of dv/mutants/mutants.csv.

Each mutant is applied to its own copy of the repository under
build/mutants/<id>, and the row's test runs there under pytest with a
wall-clock limit. A failing test kills the mutant unless the copy does not
elaborate, which is a build error. A time-out is not a kill. The tests also
run once on an unmutated copy, and a test that fails there kills nothing.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants"


def ignore(folder, names):
    """Skip version control, caches and the top-level build folder."""
    skip = {name for name in names if name in (".git", "__pycache__") or name.endswith(".pyc")}
    if pathlib.Path(folder).resolve() == ROOT and "build" in names:
        skip.add("build")
    return skip


def load_rows():
    with TABLE.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def lint(copy):
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-f", "rtl/hmb_test.f", "-f", "rtl/hmb_sva.f",
               "dv/tb/hmb_tb_pkg.sv", "dv/tb/hmb_sram_model.sv", "dv/tb/hmb_efuse_model.sv",
               "dv/tb/hmb_tb_top.sv",
               "--top-module", "hmb_tb_top"]
    return subprocess.Popen(command, cwd=copy, stdout=subprocess.DEVNULL,
                            stderr=subprocess.DEVNULL)


def run_test(copy, test, timeout):
    """pytest of one test in a copy: returns (passed, output) or None on time-out."""
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", test],
                                cwd=copy, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return None
    return result.returncode == 0, result.stdout + result.stderr


def baseline(tests, timeout):
    """Run every test once, in one pytest session, on an unmutated copy."""
    copy = WORK / "baseline"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=ignore)
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-rA"] + sorted(tests),
                                cwd=copy, capture_output=True, text=True, timeout=timeout)
        output = result.stdout
    except subprocess.TimeoutExpired:
        output = ""
    (WORK / "baseline.log").write_text(output)
    verdicts = {test: ("PASSED " + test) in output for test in tests}
    for test in sorted(tests):
        print("baseline %-8s %s" % ("passes" if verdicts[test] else "FAILS", test), flush=True)
    return verdicts


def run_one(row, timeout, keep):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=ignore)
    start = time.time()
    checker = None
    try:
        if not apply(row, copy):
            return row, "line changed", 0.0

        # Elaboration check runs beside the test and is only consulted on a failure.
        checker = lint(copy)
        outcome = run_test(copy, row["test"], timeout)
        if outcome is None:
            return row, "time-out", time.time() - start
        passed, output = outcome
        (copy / "mutant.log").write_text(output)
        if passed:
            return row, "survived", time.time() - start
        if checker.wait() != 0:
            return row, "build error", time.time() - start
        if "no tests ran" in output or "ERROR collecting" in output:
            return row, "test error", time.time() - start
        return row, "killed", time.time() - start
    finally:
        if checker and checker.poll() is None:
            checker.kill()
            checker.wait()
        if not keep and copy.exists():
            log = copy / "mutant.log"
            if log.exists():
                shutil.copy(log, WORK / (row["id"] + ".log"))
            shutil.rmtree(copy, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="mutant ids in run order, all by default")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per mutant")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the unmutated runs (their results are then assumed)")
    args = parser.parse_args()

    rows = load_rows()
    if args.ids:
        rows = sorted((row for row in rows if row["id"] in args.ids),
                      key=lambda row: args.ids.index(row["id"]))
    WORK.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = None
        if not args.no_baseline:
            base = pool.submit(baseline, {row["test"] for row in rows}, args.timeout)
        futures = [pool.submit(run_one, row, args.timeout, args.keep) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            results.append((row, verdict))
            print("%-4s %-12s %5.0f s  %s:%s  %s" % (row["id"], verdict, seconds, row["file"],
                                                    row["line"], row["test"]), flush=True)
        verdicts = base.result() if base else {}

    # A test that fails unmutated kills nothing
    results = [(row, "baseline fails" if not verdicts.get(row["test"], True) else verdict)
               for row, verdict in results]
    results = [(row["id"], verdict) for row, verdict in results]

    killed = sum(1 for _, verdict in results if verdict == "killed")
    print("%d of %d mutants killed" % (killed, len(results)))
    with (WORK / "summary.csv").open("w") as handle:
        handle.write("id,verdict\n")
        for ident, verdict in sorted(results):
            handle.write("%s,%s\n" % (ident, verdict))
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
