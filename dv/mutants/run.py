#!/usr/bin/env python3
# =============================================================================
# run.py : applies each mutant to a copy and runs its test
# =============================================================================
"""Run the mutants of dv/mutants/mutants.csv.

The row tests first run on an unmutated copy of the checkout. Once a test has
passed there, each mutant of its rows is applied to a copy of its own and the
test runs there, starting from copies of the unmutated models, so that only
the C++ files the change reached are compiled again. A failing test kills the
mutant. A test that fails on the unmutated copy kills nothing, and its rows are
not run. A survivor with an eqy script is then proved against the unmutated
copy.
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
import tempfile
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
BUILD = pathlib.Path(os.environ.get("HMB_BUILD", ROOT / "build")).resolve()
WORK = BUILD / "mutants"

# A model per mutant. Verilator -O0 converts in a third of the time, but it
# keeps a class per module, and a changed module header then recompiles every
# file through the precompiled header. The C++ compiler keeps -O1, because a
# mutant that hangs runs its test up to the watchdog.
VERILATOR_OPT = "-O1"
COMPILER_OPT = "-O1"

# Objects are cached by content across copies and runs, so the baseline
# models of a second run and every unchanged file are cache hits
CCACHE_DIR = BUILD / "ccache"
CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"

VERDICTS = ("killed", "equivalent", "survived", "build error", "time-out", "test error",
            "line gone", "baseline fails")

# Equivalence proofs of survivors, one eqy script per row (M17.eqy)
PROOFS = ROOT / "dv" / "mutants"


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
    # A wide terminal keeps the exception name whole in pytest's summary lines
    env.update(HMB_BUILD=str(copy / "build"), HMB_VERILATOR_OPT=VERILATOR_OPT,
               HMB_COMPILER_OPT=COMPILER_OPT, PYTHONDONTWRITEBYTECODE="1", COLUMNS="400")
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_BASEDIR=str(WORK), CCACHE_NOHASHDIR="1",
                   CCACHE_SLOPPINESS=CCACHE_SLOPPINESS, CCACHE_MAXSIZE="10G")
        env.setdefault("CCACHE_DIR", str(CCACHE_DIR))
    env.pop("HMB_MODEL_SEED", None)
    if seed:
        env["HMB_MODEL_SEED"] = str(seed)
    return env


RUNNING = set()
STOPPING = threading.Event()


def stop(number, frame):
    """Take every test run down with this one, simulators included. Worker
    threads see STOPPING and start nothing more."""
    STOPPING.set()
    for process in list(RUNNING):
        with contextlib.suppress(ProcessLookupError):
            os.killpg(process.pid, signal.SIGKILL)
    os._exit(128 + number)


def pytest(copy, tests, timeout, seed=None):
    """pytest in a copy: (exit status, output), status None on time-out. The
    whole process group goes on a time-out."""
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-p", "no:xdist",
               "-q", "-rA", *tests]
    if STOPPING.is_set():
        return None, "stopped\n"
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
    """Every row test once on the unmutated copy; yields (test, passed) in the
    order the tests finish."""
    copy = fresh_copy("baseline")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(tests))) as pool:
        futures = {pool.submit(pytest, copy, [test], timeout): test for test in sorted(tests)}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            status, output = future.result()
            passed = status == 0 and ("PASSED " + test) in output
            (WORK / ("baseline-%s.log" % slug(test))).write_text(output)
            print("baseline %-7s %s" % ("passes" if passed else "FAILS", test), flush=True)
            yield test, passed


def slug(test):
    return "".join(char if char.isalnum() else "_" for char in test.split("/")[-1])


def prove(row, gold, gate, timeout):
    """Run the row's eqy script with gold/ and gate/ naming the unmutated and
    the mutated copy. None without a script, else whether eqy proved every
    partition."""
    script = PROOFS / (row["id"] + ".eqy")
    if not script.exists():
        return None
    folder = WORK / (row["id"] + "-eqy")
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    (folder / "gold").symlink_to(gold)
    (folder / "gate").symlink_to(gate)
    # A script that reads reduced/ proves the unit on the reduced packages
    if "reduced/" in script.read_text():
        sys.path.insert(0, str(PROOFS))
        import reduce
        reduce.reduce(gold, folder)
    env = dict(os.environ)
    env.setdefault("TMPDIR", tempfile.gettempdir())
    command = ["eqy", "-f", "-j", os.environ.get("HMB_JOBS", "1"), str(script)]
    if STOPPING.is_set():
        return False
    if not shutil.which("eqy"):
        (WORK / (row["id"] + "-eqy.log")).write_text("eqy not found\n")
        print("%-4s proof not run, eqy not found" % row["id"], flush=True)
        return False
    process = subprocess.Popen(command, cwd=folder, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    RUNNING.add(process)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        output += "\ntime-out after %d s\n" % timeout
    finally:
        RUNNING.discard(process)
    (WORK / (row["id"] + "-eqy.log")).write_text(output)
    return process.returncode == 0 and "DONE (PASS" in output


def run_one(row, number, timeout, proof_timeout, keep):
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
            if prove(row, WORK / "baseline", copy, proof_timeout):
                verdict = "equivalent"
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
    parser.add_argument("--baseline-timeout", type=int, default=3600,
                        help="seconds per unmutated test run, whose model builds wait on "
                        "each other")
    parser.add_argument("--proof-timeout", type=int, default=3600,
                        help="seconds per eqy proof (the RA2 proof of M18 takes over 2,000)")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--work", type=pathlib.Path, default=WORK,
                        help="folder of the copies, one per run at a time")
    parser.add_argument("--prove", action="store_true",
                        help="only the equivalence proofs of the rows, no tests")
    parser.add_argument("--test", help="run the rows against this test instead of their own")
    args = parser.parse_args()
    WORK = args.work.resolve()

    rows = load_rows()
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            parser.error("no such rows: %s" % ", ".join(sorted(unknown)))
        rows = sorted((row for row in rows if row["id"] in args.ids),
                      key=lambda row: args.ids.index(row["id"]))
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    WORK.mkdir(parents=True, exist_ok=True)
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    if args.prove:
        return prove_only(rows, args.proof_timeout)

    # Builds and simulators of every copy share one set of job slots
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import hmb_env
    hmb_env.share_job_server()
    if not shutil.which("ccache"):
        print("ccache not found, so every copy compiles its changed files again", flush=True)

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
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # A row is queued as soon as its own test has a baseline, so that the
        # unit-bench rows run while the top-level model is still being built.
        # Rows of one test keep their run order.
        futures = {}
        for test, passed in baseline({row["test"] for row in runnable},
                                     args.baseline_timeout):
            for row in (row for row in runnable if row["test"] == test):
                if passed:
                    futures[row["id"]] = pool.submit(run_one, row, located[row["id"]],
                                                     args.timeout, args.proof_timeout,
                                                     args.keep)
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
    # A row that could not run (a baseline that failed or timed out) fails
    # the run as a survivor does.
    return 0 if results and all(item[0] in ("killed", "equivalent")
                                for item in results.values()) else 1


def prove_only(rows, timeout):
    """The eqy proof of each row against the checkout; 0 when all hold."""
    proved = []
    for row in rows:
        number, _ = locate(row)
        if number is None:
            print("%-4s line gone" % row["id"], flush=True)
            proved.append(False)
            continue
        start = time.time()
        copy = fresh_copy(row["id"])
        try:
            apply(copy, row, number)
            result = prove(row, ROOT, copy, timeout)
        finally:
            shutil.rmtree(copy, ignore_errors=True)
        verdict = {None: "no proof", True: "equivalent", False: "not proven"}[result]
        print("%-4s %-12s %5.0f s  %s:%d" % (row["id"], verdict, time.time() - start,
                                            row["file"], number), flush=True)
        proved.append(bool(result))
    return 0 if proved and all(proved) else 1


if __name__ == "__main__":
    sys.exit(main())
