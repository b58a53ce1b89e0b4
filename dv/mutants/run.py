#!/usr/bin/env python3
# =============================================================================
# run.py : applies each mutant to a copy and runs its test
# =============================================================================
"""Run the mutants of dv/mutants/mutants.csv.

The row tests first run on an unmutated copy of the checkout. Each mutant is
then applied to a copy of its own and its row's test runs there, starting from
copies of the unmutated models, so that only the C++ files the change reached
are compiled again. A failing test kills the mutant. A test that fails on the
unmutated copy kills nothing, and its rows are not run.
"""

import argparse
import concurrent.futures
import contextlib
import csv
import difflib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
BUILD = pathlib.Path(os.environ.get("HMB_BUILD", ROOT / "build")).resolve()
WORK = BUILD / "mutants"

# A model per mutant: Verilator still optimizes, the C++ compiler does not
VERILATOR_OPT = "-O1"
COMPILER_OPT = "-O0"

VERDICTS = ("killed", "survived", "build error", "time-out", "test error", "line gone",
            "baseline fails")


# =============================================================================
# Table
# =============================================================================
def load_rows():
    with TABLE.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def git(*args):
    result = subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def row_commit(row):
    """The oldest commit holding the row as it reads now, or None."""
    text = ",".join([row["id"], row["file"], row["line"]]) + ","
    found = git("log", "--format=%H", "--reverse", "-S", text, "--", str(TABLE.relative_to(ROOT)))
    return found.split()[0] if found and found.split() else None


def same(text, old):
    """Equal apart from spacing, which formatting changes with the neighbours."""
    return text.split() == old.split()


def locate(row):
    """Line number of the row's text in the present checkout and how it was
    found: at its line, followed from the row's commit, or by its text alone."""
    path = ROOT / row["file"]
    lines = path.read_text().split("\n") if path.exists() else []
    number = int(row["line"])
    if number <= len(lines) and same(lines[number - 1], row["old"]):
        return number, "at its line"

    commit = row_commit(row)
    then = git("show", "%s:%s" % (commit, row["file"])) if commit else None
    if then is not None:
        before = then.split("\n")
        if number <= len(before) and same(before[number - 1], row["old"]):
            matcher = difflib.SequenceMatcher(None, [" ".join(line.split()) for line in before],
                                              [" ".join(line.split()) for line in lines],
                                              autojunk=False)
            for tag, low, high, new_low, _ in matcher.get_opcodes():
                if tag == "equal" and low <= number - 1 < high:
                    return new_low + number - low, "moved"

    matches = [index + 1 for index, text in enumerate(lines) if same(text, row["old"])]
    if len(matches) == 1:
        return matches[0], "moved"
    return None, "gone"


def apply(copy, row, number):
    path = copy / row["file"]
    lines = path.read_text().split("\n")
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))


# =============================================================================
# Runs
# =============================================================================
def fresh_copy(name, source=ROOT):
    """A copy without version control, caches and the build folder."""
    def ignore(folder, names):
        skip = {name for name in names
                if name in (".git", "__pycache__") or name.endswith(".pyc")}
        if pathlib.Path(folder).resolve() == source.resolve() and "build" in names:
            skip.add("build")
        return skip

    copy = WORK / name
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(source, copy, ignore=ignore)
    return copy


def environment(copy, seed=None):
    env = dict(os.environ)
    env.update(HMB_BUILD=str(copy / "build"), HMB_VERILATOR_OPT=VERILATOR_OPT,
               HMB_COMPILER_OPT=COMPILER_OPT, PYTHONDONTWRITEBYTECODE="1")
    env.pop("HMB_MODEL_SEED", None)
    if seed:
        env["HMB_MODEL_SEED"] = str(seed)
    return env


RUNNING = set()


def stop(number, frame):
    """Take every test run down with this one, simulators included."""
    for process in list(RUNNING):
        with contextlib.suppress(ProcessLookupError):
            os.killpg(process.pid, signal.SIGKILL)
    sys.exit(128 + number)


def pytest(copy, tests, timeout, seed=None):
    """pytest in a copy: (exit status, output), status None on time-out. The
    whole process group goes on a time-out."""
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-p", "no:xdist",
               "-q", "-rA", *tests]
    process = subprocess.Popen(command, cwd=copy, env=environment(copy, seed),
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    RUNNING.add(process)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output
    finally:
        RUNNING.discard(process)
    return process.returncode, output


def failed_on_checks(output):
    """Every failure is a failed check, not a crash of the runner."""
    failures = [line for line in output.splitlines()
                if re.match(r"(FAILED|ERROR) \S+\.py\b", line)]
    return bool(failures) and all(" - AssertionError" in line for line in failures)


def build_failed(copy):
    return sorted((copy / "build" / "sim" / "models").glob("*/failed"))


def baseline(tests, timeout):
    """Every row test once on the unmutated copy; returns test -> passed."""
    copy = fresh_copy("baseline")
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(tests))) as pool:
        futures = {test: pool.submit(pytest, copy, [test], timeout) for test in sorted(tests)}
        for test, future in futures.items():
            status, output = future.result()
            verdicts[test] = status == 0 and ("PASSED " + test) in output
            (WORK / ("baseline-%s.log" % slug(test))).write_text(output)
            print("baseline %-7s %s" % ("passes" if verdicts[test] else "FAILS", test),
                  flush=True)
    return verdicts


def slug(test):
    return "".join(char if char.isalnum() else "_" for char in test.split("/")[-1])


def run_one(row, number, timeout, keep):
    start = time.time()
    # Copied from the unmutated copy, so that RTL edits made in the checkout
    # during the run reach neither
    copy = fresh_copy(row["id"], WORK / "baseline")
    try:
        apply(copy, row, number)
        status, output = pytest(copy, [row["test"]], timeout,
                                seed=WORK / "baseline" / "build" / "sim" / "models")
        (WORK / (row["id"] + ".log")).write_text(output)
        if status is None:
            verdict = "time-out"
        elif build_failed(copy):
            verdict = "build error"
        elif status == 0:
            verdict = "survived"
        elif status == 1 and failed_on_checks(output):
            verdict = "killed"
        else:
            verdict = "test error"
        return verdict, time.time() - start
    finally:
        if not keep:
            shutil.rmtree(copy, ignore_errors=True)


# =============================================================================
# Main
# =============================================================================
def main():
    global WORK
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="mutant ids in run order, all by default")
    parser.add_argument("-j", "--jobs", type=int, default=3, help="mutants at a time")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per test run")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--work", type=pathlib.Path, default=WORK,
                        help="folder of the copies, one per run at a time")
    args = parser.parse_args()
    WORK = args.work.resolve()

    rows = load_rows()
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            parser.error("no such rows: %s" % ", ".join(sorted(unknown)))
        rows = sorted((row for row in rows if row["id"] in args.ids),
                      key=lambda row: args.ids.index(row["id"]))
    WORK.mkdir(parents=True, exist_ok=True)
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    # Builds and simulators of every copy share one set of job slots
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env
    hmb_env.share_job_server()

    results = {}
    located = {}
    for row in rows:
        number, how = locate(row)
        if number is None:
            results[row["id"]] = ("line gone", 0.0)
        else:
            located[row["id"]] = number
            if how != "at its line":
                print("%-4s %s:%s moved to line %d" % (row["id"], row["file"], row["line"],
                                                      number), flush=True)

    runnable = [row for row in rows if row["id"] in located]
    passing = baseline({row["test"] for row in runnable}, args.timeout)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in runnable:
            if passing[row["test"]]:
                futures[row["id"]] = pool.submit(run_one, row, located[row["id"]],
                                                 args.timeout, args.keep)
            else:
                results[row["id"]] = ("baseline fails", 0.0)
        for row in runnable:
            if row["id"] in futures:
                results[row["id"]] = futures[row["id"]].result()
                verdict, seconds = results[row["id"]]
                print("%-4s %-12s %5.0f s  %s:%s  %s" % (
                    row["id"], verdict, seconds, row["file"], located[row["id"]], row["test"]),
                    flush=True)

    with (WORK / "summary.csv").open("w") as handle:
        handle.write("id,verdict,seconds,line\n")
        for row in rows:
            verdict, seconds = results[row["id"]]
            handle.write("%s,%s,%.0f,%s\n" % (row["id"], verdict, seconds,
                                              located.get(row["id"], "")))

    counts = {verdict: sum(1 for item in results.values() if item[0] == verdict)
              for verdict in VERDICTS}
    print(", ".join("%d %s" % (count, verdict) for verdict, count in counts.items() if count))
    run = [item for item in results.values() if item[0] != "baseline fails"]
    return 0 if run and all(item[0] == "killed" for item in run) else 1


if __name__ == "__main__":
    sys.exit(main())
