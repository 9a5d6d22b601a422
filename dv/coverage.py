#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge and judge the coverage data of make test
# ============================================================================
"""Merge the per-suite coverage data of the last make test and report it.

Line and branch figures are taken from the points of rtl/*.v, per unit and
for each build, and every cover property of dv/checkers is listed with its
hit count. Any missing data file, unparsed line or unmet figure fails.
"""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
RTL_DIR = ROOT / "rtl"
CHECKER_DIR = ROOT / "dv" / "checkers"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
DEFAULT_OUT = ROOT / "build" / "coverage"
BUILDS = ("large", "small")
LIMIT = 90.0

UNITS = (
    "hx_csr", "hx_tpg", "hx_ingest", "hx_ftbuf", "hx_dump", "hx_wgt", "hx_tsched",
    "hx_opnet", "hx_tile", "hx_lta", "hx_readout", "hx_xeng",
)
COMMON = "common cells"

# Comments that each point type may carry, and those that mark a branch arm
LINE_COMMENTS = {"block", "if", "else", "elsif", "case"}
BRANCH_COMMENTS = {"if", "else", "cond_then", "cond_else"}
ARM_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
POINT = re.compile(r"^C '(.*)' (\d+)$")


# ----------------------------------------------------------------------------
# Data files of the last make test
# ----------------------------------------------------------------------------
def suite_builds(suite, build_root):
    """Builds whose figures a suite's data joins."""
    defines = run_tests.model_spec(suite, build_root, None, None)["defines"]
    if "HX_BUILD_SMALL" in defines:
        return ["small"]
    if "HX_BUILD_LARGE" in defines or suite["name"].endswith("_large"):
        return ["large"]
    return list(BUILDS)


def data_files(build_root, problems):
    """Coverage file of every suite per build, with each missing or stale one in problems."""
    suites, broken = run_tests.discover()
    for module, error in broken:
        problems.append(f"{module}: cannot be loaded ({error}), so its suites have no data")
    files = {build: [] for build in BUILDS}
    for suite in suites:
        run_dir = build_root / suite["name"]
        stamp_path = run_dir / run_tests.COVERAGE_STAMP
        data = run_dir / run_tests.COVERAGE_DATA
        if not stamp_path.exists():
            problems.append(f"{suite['name']}: no coverage run (no {stamp_path.relative_to(ROOT)})")
            continue
        stamp = json.loads(stamp_path.read_text())
        if stamp.get("sources") != run_tests.source_digest(suite["module"]):
            problems.append(f"{suite['name']}: data is from other RTL, checkers or tests than "
                            "the worktree now holds")
        if stamp.get("tests") != suite["all_tests"]:
            problems.append(f"{suite['name']}: data is from a run of part of the suite")
        if not data.exists() or data.stat().st_size == 0:
            problems.append(f"{suite['name']}: no {data.relative_to(ROOT)} (crash, time-out or kill)")
            continue
        for build in suite_builds(suite, build_root):
            files[build].append(data)
    return files


def merge(files, target):
    """One data file from many, by verilator_coverage."""
    target.parent.mkdir(parents=True, exist_ok=True)
    target.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(target)] + [str(f) for f in files],
                            capture_output=True, text=True)
    if result.returncode or not target.exists():
        raise SystemExit(f"coverage: verilator_coverage --write failed:\n{result.stdout}{result.stderr}")


def annotate(data, folder):
    subprocess.run(["verilator_coverage", "--annotate", str(folder), "--annotate-min", "1", str(data)],
                   capture_output=True, text=True, check=False)


# ----------------------------------------------------------------------------
# Points
# ----------------------------------------------------------------------------
def read_points(path, problems):
    """Points of a merged data file as dictionaries with their counts."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        problems.append(f"{path}: no coverage header")
    for number, text in enumerate(lines[1:], 2):
        match = POINT.match(text)
        if not match:
            problems.append(f"{path}:{number}: line cannot be parsed: {text[:80]!r}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t", "o", "page"} <= fields.keys():
            problems.append(f"{path}:{number}: point without file, line, type or comment")
            continue
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span(text):
    """Line numbers of a point's S field ("3", "4-5", "2,7")."""
    numbers = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def unit_of(name):
    stem = Path(name).stem
    for unit in sorted(UNITS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return COMMON


def classify(points, problems):
    """Lines and branches of rtl/*.v and the cover properties of dv/checkers."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for point in points:
        path = Path(point["f"])
        kind, comment = point["t"], point["o"]
        if kind == "user":
            if CHECKER_DIR in path.parents:
                name = comment if comment and comment != "cover" else f"(unnamed) line {point['l']}"
                # Verilator names a parameterized copy <module>__<suffix>
                module = point["page"].split("/", 1)[-1].split("__", 1)[0]
                covers[(path.name, module, name)] += point["count"]
            continue
        if path.parent != RTL_DIR or path.suffix != ".v":
            continue
        known = LINE_COMMENTS if kind == "line" else BRANCH_COMMENTS if kind == "branch" else set()
        if comment not in known:
            problems.append(f"{path.name}:{point['l']}: point of type {kind!r} and comment {comment!r} "
                            "has no line or branch meaning")
            continue
        for number in span(point.get("S", "")):
            lines[(path.name, number)] = max(lines[(path.name, number)], point["count"])
        if comment in ARM_COMMENTS:
            branches[(path.name, int(point["l"]), point.get("n", ""), comment)] += point["count"]
    return lines, branches, covers


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def function_end(text, start):
    """Line number of the endfunction that closes the function opened on line start."""
    for number in range(start, len(text) + 1):
        if text[number - 1].strip().startswith("endfunction"):
            return number
    return start


def read_exclusions(problems):
    """Exclusions as (build, file, first line, last line, arm) with their reasons.

    The arm is None for whole lines, which takes every branch arm on them too.
    """
    excluded = []
    if not EXCLUSIONS.exists():
        problems.append(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
        return excluded
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t") if field.strip()]
        where = f"{EXCLUSIONS.name}:{number}"
        if len(fields) != 5:
            problems.append(f"{where}: expected build, file, scope, line text and reason, separated by tabs")
            continue
        build, name, scope, source, reason = fields
        if build not in BUILDS + ("both",):
            problems.append(f"{where}: build {build!r} is not large, small or both")
            continue
        if scope not in {"line", "function"} | ARM_COMMENTS:
            problems.append(f"{where}: scope {scope!r} is not line, function or a branch arm")
            continue
        path = RTL_DIR / name
        if not path.exists():
            problems.append(f"{where}: {name} is not in rtl/")
            continue
        text = path.read_text().splitlines()
        found = [index for index, item in enumerate(text, 1) if item.strip() == source]
        if len(found) != 1:
            problems.append(f"{where}: the text is on {len(found)} lines of {name}, it must be on exactly one")
            continue
        first = last = found[0]
        if scope == "function":
            if not source.startswith("function"):
                problems.append(f"{where}: a function exclusion must name the function line")
                continue
            last = function_end(text, first)
        builds = BUILDS if build == "both" else (build,)
        arm = scope if scope in ARM_COMMENTS else None
        excluded.append((builds, name, first, last, arm, reason, where))
    return excluded


def apply_exclusions(build, excluded, lines, branches, problems):
    """Drops the excluded lines and arms of one build, and checks that each names a hole."""
    for builds, name, first, last, arm, _, where in excluded:
        if build not in builds:
            continue
        matched = False
        for number in range(first, last + 1):
            key = (name, number)
            if arm is None and key in lines:
                matched = True
                if lines.pop(key):
                    problems.append(f"{build} build: {where} excludes {name}:{number}, which is hit")
            for branch in [b for b in branches if b[:2] == key and (arm is None or b[3] == arm)]:
                matched = True
                if branches.pop(branch):
                    problems.append(f"{build} build: {where} excludes a {branch[3]} arm of "
                                    f"{name}:{number}, which is hit")
        if not matched:
            problems.append(f"{build} build: {where} names nothing with a point in this build")


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(lines, branches):
    """Per unit: lines hit and total, branches hit and total."""
    table = defaultdict(lambda: [0, 0, 0, 0])
    for (name, number), count in lines.items():
        row = table[unit_of(name)]
        row[1] += 1
        row[0] += count > 0
    for (name, number, _, _), count in branches.items():
        row = table[unit_of(name)]
        row[3] += 1
        row[2] += count > 0
    return table


def source_line(name, number, cache={}):
    if name not in cache:
        cache[name] = (RTL_DIR / name).read_text().splitlines()
    text = cache[name]
    return text[number - 1].strip() if 0 < number <= len(text) else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build-root", default=str(run_tests.DEFAULT_BUILD_ROOT),
                        help="folder of the suite runs of make test")
    parser.add_argument("--out", default=str(DEFAULT_OUT), help="folder for the merged data and report")
    args = parser.parse_args()
    build_root = Path(args.build_root).resolve()
    out = Path(args.out).resolve()

    problems = []
    files = data_files(build_root, problems)
    excluded = read_exclusions(problems)
    report = []
    failures = []
    cover_counts = defaultdict(dict)

    for build in BUILDS:
        if not files[build]:
            problems.append(f"{build} build: no coverage data at all")
            continue
        merged = out / f"{build}.dat"
        merge(files[build], merged)
        annotate(merged, out / f"{build}_annotated")
        lines, branches, covers = classify(read_points(merged, problems), problems)
        for key, count in covers.items():
            cover_counts[key][build] = count

        apply_exclusions(build, excluded, lines, branches, problems)
        table = figures(lines, branches)
        report.append(f"\n{build} build, {len(files[build])} data files")
        report.append(f"  {'Unit':14s} {'Lines':>17s} {'Branches':>17s}")
        totals = [0, 0, 0, 0]
        for unit in sorted(table, key=lambda u: (u == COMMON, u)):
            row = table[unit]
            totals = [a + b for a, b in zip(totals, row)]
            report.append(f"  {unit:14s} {row[0]:6d}/{row[1]:<6d}{percent(row[0], row[1]):5.1f}% "
                          f"{row[2]:6d}/{row[3]:<6d}{percent(row[2], row[3]):5.1f}%")
        line_figure = percent(totals[0], totals[1])
        branch_figure = percent(totals[2], totals[3])
        report.append(f"  {'block':14s} {totals[0]:6d}/{totals[1]:<6d}{line_figure:5.1f}% "
                      f"{totals[2]:6d}/{totals[3]:<6d}{branch_figure:5.1f}%")
        if totals[1] == 0 or totals[3] == 0:
            failures.append(f"{build} build: no line or branch points of rtl/*.v in the data")
        if line_figure < LIMIT:
            failures.append(f"{build} build: line coverage {line_figure:.1f}% is below {LIMIT:.0f}%")
        if branch_figure < LIMIT:
            failures.append(f"{build} build: branch coverage {branch_figure:.1f}% is below {LIMIT:.0f}%")

        # Holes, one line each with the arms missed on it
        holes = out / f"{build}_holes.txt"
        missed = defaultdict(list)
        for (name, number), count in lines.items():
            if not count:
                missed[(name, number)].append("line")
        for (name, number, _, comment), count in branches.items():
            if not count:
                missed[(name, number)].append(comment)
        with open(holes, "w") as handle:
            for name, number in sorted(missed):
                kinds = ",".join(sorted(set(missed[(name, number)])))
                handle.write(f"rtl/{name}:{number}\t{kinds}\t{source_line(name, number)}\n")
        report.append(f"  {len(missed)} lines with a hole, listed in {holes.relative_to(ROOT)}")

    report.append("\nCover points (hits per build)")
    report.append(f"  {'Cover point':44s} {'Checker':24s} {'Large':>10s} {'Small':>10s}")
    for (file_name, module, name) in sorted(cover_counts, key=lambda k: (k[1], k[2])):
        counts = cover_counts[(file_name, module, name)]
        cells = [str(counts[b]) if b in counts else "-" for b in BUILDS]
        report.append(f"  {name:44s} {module:24s} {cells[0]:>10s} {cells[1]:>10s}")
        if not sum(counts.values()):
            failures.append(f"cover point {module}.{name} was not hit")
    if not cover_counts:
        failures.append("no cover point in the data")

    text = "\n".join(report)
    print(text)
    out.mkdir(parents=True, exist_ok=True)
    (out / "report.txt").write_text(text + "\n")
    for problem in problems + failures:
        print(f"coverage: {problem}")
    if problems or failures:
        print(f"coverage: failed ({len(problems)} data problems, {len(failures)} unmet figures)")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
