#!/usr/bin/env python3
# =============================================================================
# run.py : runs the mutant table against its tests
# =============================================================================
"""Run the mutants of dv/mutants/mutants.csv against their tests."""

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
WAIVERS = ROOT / "dv" / "mutants" / "waivers.csv"
BUILD = pathlib.Path(os.environ.get("HMB_BUILD", ROOT / "build")).resolve()
WORK = BUILD / "mutants"

sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import switch  # noqa: E402

# Verilator -O0 converts in a third of the time, but it keeps a class per
# module, and a changed module header then recompiles every file of a
# textual copy through the precompiled header. The C++ compiler keeps -O1,
# because a mutant that hangs runs its test up to the watchdog.
VERILATOR_OPT = "-O1"
COMPILER_OPT = "-O1"

# Objects are cached by content across copies and runs, so the models of a
# second run and every unchanged file of a textual copy are cache hits
CCACHE_DIR = BUILD / "ccache"
CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"

# Verdicts and the count each one goes to
COUNTS = {
    "killed":         "killed",
    "equivalent":     "proved equivalent (eqy)",
    "waived":         "survived and waived",
    "survived":       "survived and open",
    "build error":    "no verdict",
    "time-out":       "no verdict",
    "test error":     "no verdict",
    "baseline fails": "no verdict",
    "line gone":      "no verdict",
}
PASSING = ("killed", "equivalent", "waived")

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
    if not same(text, row["old"]):
        raise ValueError("%s: line %d does not hold the row's old text" % (row["id"], number))
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))


def load_waivers():
    with WAIVERS.open() as handle:
        return {row["id"] for row in csv.DictReader(line for line in handle
                                                    if not line.startswith("#"))}


# =============================================================================
# Copies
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


def switched_copy(rows, located):
    """The copy with every switchable row behind its selector; returns the
    copy, id -> reason for the rows left to textual copies, and the switched
    statements of each file."""
    copy = fresh_copy("switched")
    outcome, spans = switch.switch(copy, [(row, located[row["id"]]) for row in rows])
    with (WORK / "switched.csv").open("w") as handle:
        handle.write("id,selector,form\n")
        for row in rows:
            reason = outcome[row["id"]]
            handle.write("%s,%d,%s\n" % (row["id"], switch.number(row),
                                         "switch" if reason is None else "text: " + reason))
    return copy, {key: reason for key, reason in outcome.items() if reason is not None}, spans


# =============================================================================
# Runs
# =============================================================================
def environment(copy, seed=None, selector=None):
    env = dict(os.environ)
    # A wide terminal keeps the exception name whole in pytest's summary lines
    env.update(HMB_BUILD=str(copy / "build"), HMB_VERILATOR_OPT=VERILATOR_OPT,
               HMB_COMPILER_OPT=COMPILER_OPT, PYTHONDONTWRITEBYTECODE="1", COLUMNS="400")
    env.setdefault("HMB_COVERAGE", "0")
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_BASEDIR=str(WORK), CCACHE_NOHASHDIR="1",
                   CCACHE_SLOPPINESS=CCACHE_SLOPPINESS, CCACHE_MAXSIZE="10G")
        env.setdefault("CCACHE_DIR", str(CCACHE_DIR))
    for name in ("HMB_MODEL_SEED", "HMB_PLUSARGS", "HMB_RUN_TAG"):
        env.pop(name, None)
    if seed:
        env["HMB_MODEL_SEED"] = str(seed)
    # Rows of one test share its model and differ in their run folders
    if selector:
        env.update(HMB_PLUSARGS="+%s=%d" % (switch.PLUSARG, selector),
                   HMB_RUN_TAG="_mutant%d" % selector)
    return env


def row_environment(copy, seed=None, selector=None):
    """The environment of a row's test. A unit bench that runs many cocotb
    tests in one simulator stops at the first that fails, as pytest -x stops
    at the first failing item, because one failure already kills the row."""
    env = environment(copy, seed, selector)
    env["COCOTB_MAX_FAILURES"] = "1"
    return env


RUNNING = set()
STOPPING = threading.Event()
TESTS_DONE = threading.Event()


def stop(number, frame):
    """Take every test run down with this one, simulators included. Worker
    threads see STOPPING and start nothing more."""
    STOPPING.set()
    for process in list(RUNNING):
        with contextlib.suppress(ProcessLookupError):
            os.killpg(process.pid, signal.SIGKILL)
    os._exit(128 + number)


def pytest(copy, tests, timeout, env, first_failure=False):
    """pytest in a copy: (exit status, output), status None on time-out. The
    whole process group goes on a time-out."""
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-p", "no:xdist",
               "-q", "-rA", *(["-x"] if first_failure else []), *tests]
    if STOPPING.is_set():
        return None, "stopped\n"
    process = subprocess.Popen(command, cwd=copy, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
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


def slug(test):
    return "".join(char if char.isalnum() else "_" for char in test.split("/")[-1])


def baseline(copy, tests, timeout):
    """Every row test once on the switched copy with selector 0; yields
    (test, passed) in the order the tests finish."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(tests))) as pool:
        futures = {pool.submit(pytest, copy, [test], timeout, environment(copy)): test
                   for test in sorted(tests)}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            status, output = future.result()
            passed = status == 0 and ("PASSED " + test) in output
            (WORK / ("baseline-%s.log" % slug(test))).write_text(output)
            print("baseline %-7s %s" % ("passes" if passed else "FAILS", test), flush=True)
            yield test, passed


def prove(row, gold, gate, timeout, jobs=None):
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
        import reduce
        reduce.reduce(gold, folder)
    env = dict(os.environ)
    env.setdefault("TMPDIR", tempfile.gettempdir())
    command = ["eqy", "-f", "-j", str(jobs or os.environ.get("HMB_JOBS", "1")), str(script)]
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


def text_copy(row, number, source, name, spans=None):
    """A copy of source with the row applied as text. In a switched source
    the row goes on the unswitched text of its statement."""
    copy = fresh_copy(name, source)
    if spans and row["file"] in spans:
        path = copy / row["file"]
        plain = (WORK / "plain" / row["file"]).read_text().split("\n")
        lines = switch.apply_text(path.read_text().split("\n"), plain, spans[row["file"]],
                                  row, number - 1)
        path.write_text("\n".join(lines))
    else:
        apply(copy, row, number)
    return copy


def run_one(row, number, switched, textual, args, provers, spans=None):
    """Verdict and seconds of one row's test, from its selector in the
    switched copy or from a textual copy of its own. A survivor with an eqy
    script also gets its proof, queued apart so that it holds no test slot."""
    start = time.time()
    copy = switched
    env = row_environment(copy, selector=switch.number(row))
    try:
        if textual:
            copy = text_copy(row, number, switched, row["id"], spans)
            env = row_environment(copy, seed=switched / "build" / "sim" / "models")
        status, output = pytest(copy, [row["test"]], args.timeout, env, first_failure=True)
        (WORK / (row["id"] + ".log")).write_text(output)

        proof = None
        if status is None:
            verdict = "time-out"
        elif textual and build_failed(copy):
            verdict = "build error"
        elif status == 0:
            verdict = "survived"
            if args.proofs and (PROOFS / (row["id"] + ".eqy")).exists():
                proof = provers.submit(proved, row, number, args.proof_timeout)
        elif status == 1 and failed_on_checks(output):
            verdict = "killed"
        else:
            verdict = "test error"
        return verdict, time.time() - start, proof
    finally:
        if textual and not args.keep:
            shutil.rmtree(copy, ignore_errors=True)


def proved(row, number, timeout):
    """Whether the row's eqy proof holds against the unmutated copy, and its
    seconds."""
    import hmb_env

    # One job slot and one eqy process per proof, so that the proofs and the
    # simulations together stay within the slots. A proof waits for the row
    # tests to end, because a test that waits for a slot runs into its
    # wall-clock limit.
    TESTS_DONE.wait()
    gate = text_copy(row, number, WORK / "plain", row["id"] + "-gate")
    try:
        with hmb_env.JOB_SERVER.slot():
            start = time.time()
            holds = prove(row, WORK / "plain", gate, timeout, jobs=1)
            return bool(holds), time.time() - start
    finally:
        shutil.rmtree(gate, ignore_errors=True)


def report(row, line, verdict, seconds):
    print("%-4s %-40s %-14s %5.0f s  %s" % (row["id"], "%s:%s" % (row["file"], line), verdict,
                                          seconds, row["test"]), flush=True)


# =============================================================================
# Main
# =============================================================================
def main():
    global WORK
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="mutant ids in run order, all by default")
    parser.add_argument("-j", "--jobs", type=int, default=3, help="rows at a time")
    parser.add_argument("--proof-jobs", type=int, help="eqy proofs at a time, as --jobs "
                        "by default")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per row test run")
    parser.add_argument("--baseline-timeout", type=int, default=3600,
                        help="seconds per baseline test run, whose model builds wait on "
                        "each other")
    parser.add_argument("--proof-timeout", type=int, default=3600,
                        help="seconds per eqy proof")
    parser.add_argument("--keep", action="store_true", help="keep the textual copies")
    parser.add_argument("--work", type=pathlib.Path, default=WORK,
                        help="folder of the copies")
    parser.add_argument("--text", action="store_true",
                        help="apply every row as text in a copy of its own, no selector")
    parser.add_argument("--no-proofs", dest="proofs", action="store_false",
                        help="leave survivors with an eqy script unproved")
    parser.add_argument("--prove", action="store_true",
                        help="only the equivalence proofs of the rows, no tests")
    parser.add_argument("--kills", action="store_true",
                        help="only the rows with a kill on record, leaving out the rows proved "
                        "equivalent and the waived rows")
    parser.add_argument("--test", help="run the rows against this test instead of their own")
    parser.add_argument("--where", action="store_true",
                        help="only print the present line of each row and how it was found")
    args = parser.parse_args()
    WORK = args.work.resolve()
    args.proof_jobs = args.proof_jobs or args.jobs

    rows = load_rows()
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            parser.error("no such rows: %s" % ", ".join(sorted(unknown)))
        rows = sorted((row for row in rows if row["id"] in args.ids),
                      key=lambda row: args.ids.index(row["id"]))
    if args.kills:
        rows = kill_rows(rows)
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    numbers = {}
    for row in rows:
        numbers.setdefault(switch.number(row), []).append(row["id"])
    clashes = [ids for ids in numbers.values() if len(ids) > 1]
    if clashes or 0 in numbers:
        parser.error("rows without a selector of their own: %s" % ", ".join(
            sum(clashes, []) + numbers.get(0, [])))
    if args.where:
        return where(rows)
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
        print("ccache not found, so every textual copy compiles its changed files again",
              flush=True)

    # Line tracking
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
    waived = load_waivers()

    # Switched and plain copies
    fresh_copy("plain")
    spans = {}
    if args.text:
        switched = fresh_copy("switched")
        textual = {row["id"]: "every row as text" for row in runnable}
    else:
        switched, textual, spans = switched_copy(runnable, located)
    for row in runnable:
        if row["id"] in textual:
            print("%-4s as text, %s" % (row["id"], textual[row["id"]]), flush=True)

    # Baseline, then the rows of each test once it has passed. Rows with a
    # proof go first, so that their proofs start early.
    def final(row, verdict, seconds, proof_result=None):
        if proof_result is not None:
            holds, proof_seconds = proof_result
            verdict, seconds = "equivalent" if holds else "survived", seconds + proof_seconds
        if verdict == "survived" and row["id"] in waived:
            verdict = "waived"
        return verdict, seconds

    def announce(row, future):
        if future.exception():
            return
        verdict, seconds, proof = future.result()
        if proof is None:
            report(row, located[row["id"]], *final(row, verdict, seconds))
        else:
            proof.add_done_callback(
                lambda done: done.exception() or report(
                    row, located[row["id"]], *final(row, verdict, seconds, done.result())))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.proof_jobs) as provers:
        futures = {}
        for test, passed in baseline(switched, {row["test"] for row in runnable},
                                     args.baseline_timeout):
            group = [row for row in runnable if row["test"] == test]
            group.sort(key=lambda row: not (PROOFS / (row["id"] + ".eqy")).exists())
            for row in group:
                if passed:
                    futures[row["id"]] = pool.submit(run_one, row, located[row["id"]], switched,
                                                     row["id"] in textual, args, provers, spans)
                    futures[row["id"]].add_done_callback(lambda done, row=row: announce(row, done))
                else:
                    results[row["id"]] = ("baseline fails", 0.0)
        concurrent.futures.wait(futures.values())
        TESTS_DONE.set()
        for row in runnable:
            if row["id"] in futures:
                verdict, seconds, proof = futures[row["id"]].result()
                results[row["id"]] = final(row, verdict, seconds,
                                           proof.result() if proof else None)

    # Table and counts
    print("\n%-4s %-40s %-14s %7s  %s" % ("id", "line", "verdict", "time", "test"))
    for row in rows:
        report(row, located.get(row["id"], row["line"]), *results[row["id"]])
    with (WORK / "summary.csv").open("w") as handle:
        handle.write("id,verdict,seconds,line,form\n")
        for row in rows:
            verdict, seconds = results[row["id"]]
            form = "text" if row["id"] in textual else "switch"
            handle.write("%s,%s,%.0f,%s,%s\n" % (row["id"], verdict, seconds,
                                                 located.get(row["id"], ""), form))
    counts = {}
    for verdict, _ in results.values():
        counts[COUNTS[verdict]] = counts.get(COUNTS[verdict], 0) + 1
    print()
    for name in dict.fromkeys(COUNTS.values()):
        print("%-26s %3d" % (name, counts.get(name, 0)))
    print("%-26s %3d" % ("rows", len(results)))
    # A row without a verdict fails the run as an open survivor does
    return 0 if results and all(item[0] in PASSING for item in results.values()) else 1


def kill_rows(rows):
    """The rows with a kill on record. A row with an eqy script is proved by
    make mutants-proofs and a waived row survives, so neither runs here."""
    waived = load_waivers()
    kept = []
    for row in rows:
        if (PROOFS / (row["id"] + ".eqy")).exists():
            print("%-4s not run, proved equivalent by make mutants-proofs" % row["id"], flush=True)
        elif row["id"] in waived:
            print("%-4s not run, waived" % row["id"], flush=True)
        else:
            kept.append(row)
    return kept


def where(rows):
    """Each row's present line and how it was found; 0 when no line is gone."""
    gone = 0
    for row in rows:
        number, how = locate(row)
        gone += number is None
        print("%-4s %-40s %-12s %s" % (row["id"], "%s:%s" % (row["file"], row["line"]),
                                       how, number or ""), flush=True)
    return 1 if gone else 0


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
