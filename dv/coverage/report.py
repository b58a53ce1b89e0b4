# =============================================================================
# report.py : coverage build, run, merge and report
# =============================================================================

import argparse
import collections
import concurrent.futures
import fnmatch
import importlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import hmb_env  # noqa: E402

TOP = "hmb_tb_top"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
PLAN = ROOT / "doc" / "verification.rst"
OUTPUT = hmb_env.BUILD / "coverage"
LISTED = OUTPUT / "runs.txt"

# Top-level test modules, without the unit benches
MODULES = ["test_top", "test_fuse", "test_tap", "test_diag", "test_power_on",
           "test_microcode", "test_must_repair", "test_commands", "test_random",
           "test_stress"]

# The option-off build runs a few short tests only, so it is compiled
# without C++ optimization like the regression's own option-off models.
OPTIONS = ("FAIL_LOG_EN", "FUSE_EN", "TAP_EN")


# =============================================================================
# Runs
# =============================================================================
class Build:
    def __init__(self, file_lists, parameters):
        self.file_lists = list(file_lists)
        self.parameters = dict(parameters)
        self.cases = []
        spec, folder = hmb_env._model(TOP, module_sources(), self.file_lists,
                                      self.parameters, hmb_env.SIM_ARGS + COVERAGE_ARGS,
                                      False, ("1ns", "1ps"), hmb_env.COMPILER_OPT)
        self.key = folder.name.rsplit("-", 1)[-1]
        self.name = "coverage_" + self.key


def module_sources():
    import test_top

    return test_top.SOURCES


def module_runs(name):
    """(file lists, parameters, cases) of every build a test module uses."""
    module = importlib.import_module(name)
    checkers = ["rtl/hmb_sva.f"]
    test = (["rtl/hmb_test.f"] + checkers, {})
    load = (["rtl/hmb_load.f"] + checkers, {"WITH_SRAM": 0})
    off = (["rtl/hmb_test.f"] + checkers, {"FAIL_LOG_EN": 0, "FUSE_EN": 0, "TAP_EN": 0})
    if name == "test_fuse":
        return [test + (module.TESTS,), load + (["fuse_power_on_load"],),
                off + (["fuse_absent"],)]
    if name == "test_tap":
        return [test + (module.TESTS,), off + (["tap_absent"],)]
    if name == "test_diag":
        return [(module.FILE_LISTS, module.parameters(1), module.TESTS),
                (module.FILE_LISTS, module.parameters(0), module.ABSENT_TESTS)]
    if name == "test_power_on":
        return [load + (["power_on_load_time"],)]
    return [(module.FILE_LISTS, getattr(module, "PARAMETERS", {}), module.TESTS)]


def plan(selection):
    """Builds with their (module, case) runs. A selection entry is a module,
    module::case, a case of any module, or all."""
    builds = {}
    known = []
    for name in MODULES:
        for file_lists, parameters, cases in module_runs(name):
            build = Build(file_lists, parameters)
            build = builds.setdefault(build.key, build)
            for case in cases:
                known.append((build, name, case))
    chosen = []
    for entry in selection:
        found = [item for item in known
                 if entry in ("all", item[1], item[2], "%s::%s" % item[1:])]
        if not found:
            sys.exit("unknown test: %s" % entry)
        chosen += [item for item in found if item not in chosen]
    for build, module, case in chosen:
        build.cases.append((module, case))
    # the build with the most runs first, so that they start early
    return sorted((build for build in builds.values() if build.cases),
                  key=lambda build: -len(build.cases))


def run_one(build, module, case, seed):
    label = "%s.%s" % (module, case)
    folder = hmb_env.build_dir(build.name) / ("run_" + label)
    (folder / "coverage.dat").unlink(missing_ok=True)
    start = time.time()
    result = hmb_env.sim_run(build.name, TOP, module, case, seed, label=label)
    return folder, result, time.time() - start


def run(selection):
    builds = plan(selection)
    hmb_env.share_job_server()
    shutil.rmtree(OUTPUT / "points", ignore_errors=True)

    # The simulators take their environment from this process, and the
    # runner lets it override extra_env. The cover point files then go to a
    # folder of their own, away from a regression running beside this one.
    os.environ["HMB_BUILD"] = str(OUTPUT / "points")
    seed = int(os.environ.get("HMB_SEED", "1"))
    failed = []
    runs = []
    futures = {}
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, hmb_env.JOBS))

    # One model is compiled at a time, and the runs of a finished model
    # go ahead while the next one builds.
    for build in builds:
        print("build %s: %s %s, %d tests" % (build.name, " ".join(build.file_lists),
              build.parameters or "default parameters", len(build.cases)), flush=True)
        start = time.time()
        saved = hmb_env.COMPILER_OPT
        options_off = not any(build.parameters.get(name, 1) for name in OPTIONS)
        if options_off and "HMB_COMPILER_OPT" not in os.environ:
            hmb_env.COMPILER_OPT = "-O0"
        try:
            hmb_env.sim_build(build.name, TOP, module_sources(), build.file_lists,
                              build.parameters, args=hmb_env.SIM_ARGS + COVERAGE_ARGS)
        except hmb_env.BuildError as error:
            print(error, flush=True)
            failed += ["%s::%s (build)" % item for item in build.cases]
            continue
        finally:
            hmb_env.COMPILER_OPT = saved
        print("build %s done after %d s" % (build.name, time.time() - start), flush=True)
        for module, case in build.cases:
            futures[pool.submit(run_one, build, module, case, seed)] = "%s::%s" % (module, case)

    for future in concurrent.futures.as_completed(futures):
        label = futures[future]
        folder, (total, fails), seconds = future.result()
        verdict = "passed" if total == 1 and not fails else "FAILED"
        print("%-48s %s after %d s" % (label, verdict, seconds), flush=True)
        if verdict == "FAILED":
            failed.append(label)
        runs.append(folder)
    pool.shutdown()

    OUTPUT.mkdir(parents=True, exist_ok=True)
    LISTED.write_text("".join("%s\n" % path.relative_to(hmb_env.BUILD) for path in sorted(runs)))
    for label in sorted(failed):
        print("FAILED %s" % label)
    return 1 if failed else 0


# =============================================================================
# Line and branch coverage
# =============================================================================
def exclusions():
    """(pattern, first, last) ranges from the exclusion file, each with a reason.
    A range given with the text of its first line follows that line when the
    file moves, to the nearest line holding the text."""
    ranges = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        found = re.fullmatch(r'([^\s:]+)(?::(\d+)(?:-(\d+))?)?(?:\s+"([^"]+)")?\s+(\S.*)', text)
        if not found:
            sys.exit("%s:%d: expected 'file[:first[-last]] [\"text\"] reason'" % (EXCLUSIONS, number))
        first = int(found.group(2) or 0)
        last = int(found.group(3) or found.group(2) or 1 << 30)
        anchor = found.group(4)
        if anchor:
            source = (ROOT / found.group(1)).read_text().splitlines()
            places = [index + 1 for index, item in enumerate(source) if anchor in item]
            if not places:
                sys.exit("%s:%d: %r not found in %s" % (EXCLUSIONS, number, anchor,
                                                        found.group(1)))
            place = min(places, key=lambda index: abs(index - first))
            if place != first:
                print("exclusion %s:%d-%d moved to line %d" % (found.group(1), first, last, place))
            first, last = place, last + place - first
        ranges.append((found.group(1), first, last))
    return ranges


def excluded(ranges, source, number):
    return any(fnmatch.fnmatch(source, pattern) and first <= number <= last
               for pattern, first, last in ranges)


def merge(folder):
    if not LISTED.exists():
        sys.exit("no coverage run recorded (%s)" % LISTED)
    runs = [hmb_env.BUILD / line for line in LISTED.read_text().split()]
    data = [path / "coverage.dat" for path in runs]
    missing = [str(path) for path in data if not path.exists()]
    if missing:
        sys.exit("no coverage data: %s" % " ".join(missing))
    folder.mkdir(parents=True, exist_ok=True)
    info = folder / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(folder / "merged.dat")]
                   + [str(path) for path in data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(folder / "merged.dat")],
                   check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"),
                    "--annotate-min", "1", str(folder / "merged.dat")],
                   check=True, stdout=subprocess.DEVNULL)
    return info, [path.name[4:] for path in runs]


def tally(info):
    """Per-file [lines hit, lines, arms hit, arms] and the excluded line count.
    Lines come from the DA records, branch arms from the BRDA records that
    are not plain blocks (if, else-if, else, case item, ternary arm)."""
    # Every module specialization and build writes its own BRDA records, so
    # one arm of a collar appears once per collar type and build. An arm is
    # therefore a kind on a line, taken when any of its records is, as a
    # line counts when it ran in any instance.
    skipped = exclusions()
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    arms = {}
    dropped = 0
    source = None
    for record in info.read_text().splitlines():
        if record.startswith("SF:"):
            source = hmb_env._local(record[3:])
            continue
        if record.split(":", 1)[0] not in ("TN", "DA", "BRDA", "BRF", "BRH", "end_of_record"):
            sys.exit("unparsed record in %s: %s" % (info, record))
        if not record.startswith(("DA:", "BRDA:")) or not source.startswith("rtl/"):
            continue
        fields = record.split(":", 1)[1].split(",")
        number = int(fields[0])
        if excluded(skipped, source, number):
            dropped += record.startswith("DA:")
            continue
        if record.startswith("DA:"):
            files[source][0] += int(fields[1]) > 0
            files[source][1] += 1
        elif fields[2] != "block":
            key = (source, number, fields[2])
            arms[key] = arms.get(key, False) or fields[3] not in ("0", "-")
    for (source, _, _), taken in arms.items():
        files[source][2] += taken
        files[source][3] += 1
    if not files:
        sys.exit("no RTL line in %s" % info)
    return files, dropped


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def table(title, rows):
    lines = ["%-34s %15s %15s" % (title, "Lines", "Branch arms")]
    for name, (line_hit, line_all, arm_hit, arm_all) in rows:
        lines.append("%-34s %5d/%5d %5.1f%% %5d/%5d %5.1f%%" % (
            name, line_hit, line_all, percent(line_hit, line_all),
            arm_hit, arm_all, percent(arm_hit, arm_all)))
    return lines


def line_report(info, target):
    files, dropped = tally(info)
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for source, counts in files.items():
        for index in range(4):
            units[source.split("/")[1]][index] += counts[index]
    total = [sum(counts[index] for counts in files.values()) for index in range(4)]
    text = table("File", sorted(files.items()))
    text += [""] + table("Unit", sorted(units.items()) + [("total", total)])
    (OUTPUT / "files.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    lines, arms = percent(total[0], total[1]), percent(total[2], total[3])
    print("line coverage %.1f%%, branch coverage %.1f%%, target %d%% for both, "
          "%d lines excluded" % (lines, arms, target, dropped))
    return lines >= target and arms >= target


# =============================================================================
# Cover points
# =============================================================================
def planned_points():
    """Cover point names of the test plan's cover point section."""
    text = PLAN.read_text()
    section = re.search(r"\n\d+\. Cover Points\n=+\n(.*?)\n\d+\. ", text, re.S)
    if not section:
        sys.exit("no cover point section in %s" % PLAN)
    return sorted(set(re.findall(r"``(\w+(?:\.\w+)+)``", section.group(1))))


def cover_report(runs):
    folder = OUTPUT / "points" / "coverage"
    files = sorted(folder.glob("*.xml")) if folder.exists() else []
    wanted = {run.split(".", 1)[1] for run in runs}
    files = [path for path in files if path.stem.split("_", 1)[1] in wanted]
    print("cover point files: %d from %d runs" % (len(files), len(runs)))
    hits = collections.Counter()
    points = {}
    for path in files:
        for element in ElementTree.parse(path).iter():
            if "at_least" in element.attrib:
                points[element.get("abs_name")] = [item.get("abs_name") for item in element]
                for item in element:
                    hits[item.get("abs_name")] += int(item.get("hits"))
    print("%-36s %7s %5s %5s %8s" % ("Cover point", "Samples", "Hit", "Bins", "Percent"))
    for name in sorted(points):
        bins = points[name]
        covered = sum(hits[item] > 0 for item in bins)
        samples = sum(hits[item] for item in bins)
        print("%-36s %7d %5d %5d %7.1f%%" % (name, samples, covered, len(bins),
                                             percent(covered, len(bins))))
    ok = True
    for name in planned_points():
        if name not in points:
            print("cover point %s of the test plan is not defined" % name)
            ok = False
        elif not any(hits[item] for item in points[name]):
            print("cover point %s of the test plan is never sampled" % name)
            ok = False
    return ok


# =============================================================================
# Main
# =============================================================================
def report(target):
    info, runs = merge(OUTPUT / "line")
    print("Runs: %s" % " ".join(runs))
    lines_met = line_report(info, target)
    points_met = cover_report(runs)
    return 0 if lines_met and points_met else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["run", "report", "all"])
    parser.add_argument("tests", nargs="*", default=["all"])
    parser.add_argument("--target", type=int, default=90)
    options = parser.parse_args()
    status = 0
    if options.step in ("run", "all"):
        status = run(options.tests or ["all"])
    if options.step in ("report", "all"):
        status = report(options.target) or status
    return status


if __name__ == "__main__":
    sys.exit(main())
