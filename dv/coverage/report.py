# =============================================================================
# report.py : coverage build, run, merge and report
# =============================================================================

import argparse
import collections
import fnmatch
import os
import pathlib
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import hmb_env  # noqa: E402

NAME = "top_coverage"
TOP = "hmb_tb_top"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"


# =============================================================================
# Build and run
# =============================================================================
def run(tests):
    import test_top

    names = test_top.TESTS if tests == ["all"] else tests
    unknown = sorted(set(names) - set(test_top.TESTS))
    if unknown:
        sys.exit("unknown tests: %s" % " ".join(unknown))
    hmb_env.share_job_server()
    hmb_env.sim_build(NAME, TOP, test_top.SOURCES, test_top.FILE_LISTS,
                      args=hmb_env.SIM_ARGS + COVERAGE_ARGS)
    for name in names:
        (hmb_env.build_dir(NAME) / ("run_" + name) / "coverage.dat").unlink(missing_ok=True)
    seed = int(os.environ.get("HMB_SEED", "1"))
    results = hmb_env.sim_run_many(NAME, TOP, "test_top", names, seed)
    failed = [name for name, (total, fails) in results.items() if total != 1 or fails]
    (hmb_env.build_dir(NAME) / "tests.txt").write_text("\n".join(names) + "\n")
    for name in failed:
        print("FAILED %s" % name)
    return 1 if failed else 0


# =============================================================================
# Line coverage
# =============================================================================
def exclusions():
    """(pattern, first, last) ranges from the exclusion file, each with a reason."""
    ranges = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        found = re.fullmatch(r"([^\s:]+)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)", text)
        if not found:
            sys.exit("%s:%d: expected 'file[:first[-last]] reason'" % (EXCLUSIONS, number))
        first = int(found.group(2) or 0)
        last = int(found.group(3) or found.group(2) or 1 << 30)
        ranges.append((found.group(1), first, last))
    return ranges


def excluded(ranges, source, number):
    return any(fnmatch.fnmatch(source, pattern) and first <= number <= last
               for pattern, first, last in ranges)


def merge(folder):
    listed = hmb_env.build_dir(NAME) / "tests.txt"
    if not listed.exists():
        sys.exit("no coverage run recorded (%s)" % listed)
    expected = listed.read_text().split()
    runs = [hmb_env.build_dir(NAME) / ("run_" + name) / "coverage.dat" for name in expected]
    missing = [path for path in runs if not path.exists()]
    if missing:
        sys.exit("no coverage data: %s" % " ".join(str(path) for path in missing))
    folder.mkdir(parents=True, exist_ok=True)
    info = folder / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(folder / "merged.dat")]
                   + [str(path) for path in runs], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(folder / "merged.dat")],
                   check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"),
                    "--annotate-min", "1", str(folder / "merged.dat")],
                   check=True, stdout=subprocess.DEVNULL)
    return info, expected


def line_report(info, target):
    """Lines from the DA records, branch arms from the BRDA records that are
    not plain blocks (if, else-if, else, case item, ternary arm)."""
    skipped = exclusions()
    lines = collections.defaultdict(lambda: [0, 0])
    arms = collections.defaultdict(lambda: [0, 0])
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
        unit = source.split("/")[1]
        if record.startswith("DA:"):
            lines[unit][0] += int(fields[1]) > 0
            lines[unit][1] += 1
        elif fields[2] != "block":
            arms[unit][0] += fields[3] not in ("0", "-")
            arms[unit][1] += 1
    if not lines:
        sys.exit("no RTL line in %s" % info)
    print("%-8s %15s %15s" % ("Unit", "Lines", "Branch arms"))
    for unit in sorted(lines) + ["total"]:
        if unit == "total":
            line_hit, line_all = (sum(value[index] for value in lines.values()) for index in (0, 1))
            arm_hit, arm_all = (sum(value[index] for value in arms.values()) for index in (0, 1))
        else:
            line_hit, line_all = lines[unit]
            arm_hit, arm_all = arms[unit]
        print("%-8s %5d/%5d %5.1f%% %5d/%5d %5.1f%%" % (
            unit, line_hit, line_all, 100.0 * line_hit / line_all,
            arm_hit, arm_all, 100.0 * arm_hit / max(1, arm_all)))
    percent = 100.0 * line_hit / line_all
    print("line coverage %.1f%% against a target of %d%%, %d lines excluded"
          % (percent, target, dropped))
    return percent >= target


# =============================================================================
# Cover points
# =============================================================================
def cover_report(tests):
    folder = hmb_env.BUILD / "coverage"
    files = [folder / ("top_%s.xml" % name) for name in tests]
    found = [path for path in files if path.exists()]
    print("cover point files: %d of %d tests (tests that export none: %s)"
          % (len(found), len(files),
             " ".join(path.stem[4:] for path in files if not path.exists()) or "none"))
    if not found:
        return False
    hits = collections.Counter()
    points = {}
    for path in found:
        for element in ElementTree.parse(path).iter():
            if "at_least" in element.attrib:
                points[element.get("abs_name")] = element
                for item in element:
                    hits[item.get("abs_name")] += int(item.get("hits"))
    print("%-32s %5s %5s %8s" % ("Cover point", "Hit", "Bins", "Percent"))
    for name in sorted(points):
        bins = list(points[name])
        covered = sum(hits[item.get("abs_name")] > 0 for item in bins)
        print("%-32s %5d %5d %7.1f%%" % (name, covered, len(bins), 100.0 * covered / len(bins)))
    return True


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["run", "report"])
    parser.add_argument("tests", nargs="*", default=["all"])
    parser.add_argument("--target", type=int, default=90)
    options = parser.parse_args()
    if options.step == "run":
        return run(options.tests or ["all"])
    info, tests = merge(hmb_env.BUILD / "coverage" / "line")
    print("Tests: %s" % " ".join(tests))
    lines_met = line_report(info, options.target)
    points_found = cover_report(tests)
    if not points_found:
        print("no cover point file found")
    return 0 if lines_met and points_found else 1


if __name__ == "__main__":
    sys.exit(main())
