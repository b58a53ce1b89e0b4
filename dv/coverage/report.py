# =============================================================================
# report.py : merges and reports the top-level test coverage
# =============================================================================

import argparse
import collections
import fnmatch
import importlib
import json
import pathlib
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import hmb_env  # noqa: E402
import known_issues  # noqa: E402
from cocotb_tools.check_results import get_results  # noqa: E402

TOP = "hmb_tb_top"
COVERAGE_ARGS = hmb_env.COVERAGE_ARGS
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
PLAN = ROOT / "doc" / "verification.rst"
OUTPUT = hmb_env.BUILD / "coverage"

# Top-level test modules, without the unit benches
MODULES = ["test_top", "test_fuse", "test_tap", "test_diag", "test_power_on",
           "test_microcode", "test_must_repair", "test_commands", "test_random",
           "test_stress", "test_sequencer", "test_chain_remap", "test_chain_timing"]


# =============================================================================
# Runs
# =============================================================================
def module_cases(name):
    """Cases of a top-level test module, over every build it uses."""
    module = importlib.import_module(name)
    if name == "test_fuse":
        return module.TESTS + ["fuse_power_on_load", "fuse_absent"]
    if name == "test_tap":
        return module.TESTS + ["tap_absent"]
    if name == "test_diag":
        return module.TESTS + module.ABSENT_TESTS
    if name == "test_power_on":
        return ["power_on_load_time"]
    return list(module.TESTS)


class Run:
    def __init__(self, model, folder):
        self.model = model
        self.folder = folder
        self.case = folder.name[4:]
        self.data = folder / "coverage.dat"


def top_models():
    """Model folder -> names of the testbench top models built with coverage."""
    models = collections.defaultdict(list)
    for record in sorted(hmb_env.model_root().parent.glob("*/model")):
        folder = pathlib.Path(record.read_text().strip())
        description = folder / "spec.json"
        if not description.exists():
            continue
        spec = json.loads(description.read_text())
        if spec["toplevel"] == TOP and all(item in spec["args"] for item in COVERAGE_ARGS):
            models[folder].append(record.parent.name)
    return models


def collect():
    """Runs of the top-level tests with coverage data, and the problems found.
    A run counts when its data is newer than its model."""
    problems = []
    runs = []
    models = top_models()
    for folder, names in sorted(models.items()):
        binary = folder / TOP
        for name in names:
            for run in sorted(hmb_env.build_dir(name).glob("run_*")):
                item = Run(folder, run)
                if not (run / "results.xml").exists():
                    problems.append("%s/%s: no result" % (name, run.name))
                elif not item.data.exists():
                    problems.append("%s/%s: no coverage data" % (name, run.name))
                elif item.data.stat().st_mtime < binary.stat().st_mtime:
                    print("skipped %s/%s, older than its model" % (name, run.name))
                    continue
                else:
                    tests, failures = get_results(run / "results.xml")
                    if (tests == 0 or failures) and not known_issues.reason(item.case):
                        problems.append("%s/%s: failed" % (name, run.name))
                    runs.append(item)
    found = {run.case for run in runs}
    for module in MODULES:
        for case in module_cases(module):
            if case not in found:
                problems.append("%s::%s: no run with coverage data" % (module, case))
    return models, runs, problems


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


def merge(folder, runs):
    folder.mkdir(parents=True, exist_ok=True)
    info = folder / "merged.info"
    (folder / "runs.txt").write_text("".join(
        "%s\n" % run.data.relative_to(hmb_env.BUILD) for run in runs))
    subprocess.run(["verilator_coverage", "--write", str(folder / "merged.dat")]
                   + [str(run.data) for run in runs], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(folder / "merged.dat")],
                   check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"),
                    "--annotate-min", "1", str(folder / "merged.dat")],
                   check=True, stdout=subprocess.DEVNULL)
    return info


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
    return files, dropped, arms


# Verilator names a coverage point's page after the module specialization
# that holds it (v_line/hmb_collar__pi3), so a page in one model is one
# elaborated version of a module.
POINT = re.compile(r"^C '(.*)' (\d+)$")


def points(path):
    """(fields, count) of every point of one coverage.dat."""
    for record in path.read_text().splitlines():
        if record.startswith("#"):
            continue
        found = POINT.match(record)
        if not found:
            sys.exit("unparsed record in %s: %s" % (path, record[:120]))
        fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if item)
        yield fields, int(found.group(2))


def point_lines(fields):
    """Source lines of a point: its own line and its S list of lines and
    ranges (86,150-151)."""
    lines = set()
    for item in (fields["l"] + "," + fields.get("S", fields["l"])).split(","):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return sorted(lines)


def version_arms(models, runs, keys):
    """Branch arms per (model, page), and over every model, keyed as in
    tally(): a kind of arm on a source line, over the lines of its point.
    verilator_coverage gives arms only to a line with more than one point,
    so only the arms of the merged report (keys) are counted."""
    skipped = exclusions()
    names = {folder: "+".join(sorted(items)) for folder, items in models.items()}
    versions = collections.defaultdict(dict)
    merged = {}
    for run in runs:
        model = names[run.model]
        for fields, count in points(run.data):
            source = hmb_env._local(fields["f"])
            # cover properties are lines without arms, as in the merged report
            if fields.get("t") not in ("line", "branch") or fields.get("o") == "block" or \
                    not source.startswith("rtl/"):
                continue
            page = fields["page"].split("/", 1)[-1]
            arms = versions[(model, page)]
            for number in point_lines(fields):
                if excluded(skipped, source, number):
                    continue
                key = (source, number, fields["o"])
                if key not in keys:
                    continue
                arms[key] = arms.get(key, False) or count > 0
                merged[key] = merged.get(key, False) or count > 0
    return versions, merged


def version_report(models, runs, files, keys):
    """Branch arms of every elaborated module version beside the merged
    figure of its source file."""
    versions, merged = version_arms(models, runs, keys)
    arm_hit = sum(counts[2] for counts in files.values())
    arm_all = sum(counts[3] for counts in files.values())
    if (sum(merged.values()), len(merged)) != (arm_hit, arm_all):
        print("branch arms per version add up to %d of %d, the merged report has %d of %d"
              % (sum(merged.values()), len(merged), arm_hit, arm_all))
        return False
    rows = collections.defaultdict(list)
    for (model, page), arms in versions.items():
        for source in sorted({key[0] for key in arms}):
            taken = [hit for key, hit in arms.items() if key[0] == source]
            rows[source].append((page, model, sum(taken), len(taken)))
    page_width = max([len("Module version")] + [len(row[0]) for items in rows.values()
                                                 for row in items])
    model_width = max([len("Model")] + [len(row[1]) for items in rows.values() for row in items])
    layout = "%%-34s %%-%ds %%-%ds %%5d/%%5d %%5.1f%%%%" % (page_width, model_width)
    lines = ["%-34s %-*s %-*s %15s" % ("File", page_width, "Module version", model_width,
                                       "Model", "Branch arms")]
    for source in sorted(rows):
        hit, count = files[source][2], files[source][3]
        lines.append(layout % (source, "merged", "", hit, count, percent(hit, count)))
        for page, model, hit, count in sorted(rows[source]):
            lines.append(layout % ("", page, model, hit, count, percent(hit, count)))
    (OUTPUT / "versions.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return True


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
    files, dropped, keys = tally(info)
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
    return files, set(keys), lines >= target and arms >= target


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
    """Cover point hits over the files that the runs exported."""
    wanted = {run.case for run in runs}
    files = [path for path in sorted(OUTPUT.glob("*.xml"))
             if path.stem.split("_", 1)[-1] in wanted]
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
    models, runs, problems = collect()
    for problem in problems:
        print("FAILED %s" % problem)
    if not runs:
        print("no top-level run with coverage data, so run make test first")
        return 1
    print("Runs: %d on %d models" % (len(runs), len(models)))
    for folder, names in sorted(models.items()):
        count = sum(1 for run in runs if run.model == folder)
        print("  %-24s %3d runs  %s" % ("+".join(sorted(names)), count, folder.name))
    info = merge(OUTPUT / "line", runs)
    files, keys, lines_met = line_report(info, target)
    versions_met = version_report(models, runs, files, keys)
    points_met = cover_report(runs)
    return 0 if lines_met and versions_met and points_met and not problems else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--target", type=int, default=90)
    options = parser.parse_args()
    return report(options.target)


if __name__ == "__main__":
    sys.exit(main())
