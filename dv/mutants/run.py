#!/usr/bin/env python3
# ============================================================================
# run.py : run the mutant rows of the enabled units
# ============================================================================
"""Apply each mutant of an enabled unit to its own copy of rtl/ and run the
test named in its row against that copy.

A row is killed when its test fails, including by an assertion or by the
testbench's cycle watchdog. A build error, a crash without results or a
wall-clock time-out is not a kill. The run fails when a row survives that is
neither proved equivalent nor waived, when any row cannot be judged, or when
more than two rows are waived. Every row must name the line that holds its
old text, and the run stops before any build when one does not.
"""

import argparse
import json
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

from draw import read_table  # noqa: E402

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import (available_cores, default_jobs, discover, source_digest,  # noqa: E402
                       suite_seed)

MAX_WAIVED = 2

# A mutant copy runs one short test, so its model is built without C++
# optimization. Assertions stay on, because --assert is part of every build.
MUTANT_OPT = "-O0"


def read_enabled(path):
    units = []
    if path.exists():
        for line in path.read_text().splitlines():
            text = line.split("#", 1)[0].strip()
            if text:
                units.append(text)
    return units


def run_tests(suite, names, rtl_root, build_root, report, make_jobs):
    """Outcome of each named test of one suite: {name: (outcome, message)}."""
    command = [
        sys.executable, str(ROOT / "dv" / "run_tests.py"),
        "--suite", suite, "-j", "1", f"--opt={MUTANT_OPT}",
        "--make-jobs", str(make_jobs),
        "--build-root", str(build_root), "--json", str(report),
    ]
    for name in names:
        command += ["--test", name]
    if rtl_root is not None:
        command += ["--rtl-root", str(rtl_root)]
    log = build_root.parent / "run_tests.log"
    build_root.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as output:
        subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT)
    if not report.exists():
        return {name: ("error", f"no report from run_tests.py, see {log}") for name in names}
    records = json.loads(report.read_text())
    outcome = {}
    for name in names:
        found = [r for r in records if r["suite"] == suite and r["test"] == name]
        if not found:
            outcome[name] = ("error", f"{suite}::{name} did not run, see {log}")
        elif found[0]["status"] == "pass":
            outcome[name] = ("pass", "")
        elif found[0]["kind"] == "test":
            outcome[name] = ("fail", found[0]["message"])
        else:
            outcome[name] = ("error", f"{found[0]['kind']}: {found[0]['message']}")
    return outcome


def reusable(report, suites):
    """Tests of the baseline that passed in the make test report, with their run times.

    A result counts only when it is a pass in a suite that ran to its end, on
    the repository's rtl/ and with the suite's seed and the digest of the
    RTL, checkers, testbench, model and test module as they are now. Every
    other named test, one missing from the report included, runs in the
    baseline.
    """
    if report is None or not report.exists():
        return {}
    try:
        records = json.loads(report.read_text())
    except (OSError, ValueError):
        return {}
    known, _ = discover()
    specs = {suite["name"]: suite for suite in known}
    digests = {}
    passed = {}
    for record in records:
        suite = specs.get(record.get("suite"))
        if suite is None or record.get("test") not in suites.get(suite["name"], ()):
            continue
        if suite["module"] not in digests:
            digests[suite["module"]] = source_digest(suite["module"])
        if (record.get("status") == "pass" and record.get("run") == "test"
                and record.get("rtl_root") is None
                and record.get("seed") == suite_seed(suite)
                and record.get("sources") == digests[suite["module"]]):
            passed[(suite["name"], record["test"])] = float(record.get("time_s") or 0.0)
    return passed


def row_order(rows, cost):
    """Rows by the cost of their suite, longest first, one row of each suite in turn.

    The first row of a suite builds its whole model, and the later rows of
    that suite take the unchanged objects from ccache, so two rows of one
    suite should not start together.
    """
    by_suite = {}
    for row in sorted(rows, key=lambda row: -cost[row["test"].split("::", 1)[0]]):
        by_suite.setdefault(row["test"].split("::", 1)[0], []).append(row)
    order = []
    while by_suite:
        for suite in list(by_suite):
            order.append(by_suite[suite].pop(0))
            if not by_suite[suite]:
                del by_suite[suite]
    return order


def locate_line(row, lines):
    """Index of the row's line, or None and the result and reason.

    The old text must be on the row's own line. Where it has moved, the lines
    that now hold it are reported so that the row can be brought up to date,
    and the row is not applied, because a stale row may name another statement."""
    try:
        index = int(row["line"]) - 1
    except ValueError:
        return None, ("bad line", f"{row['id']} names line {row['line']!r} of {row['file']}")
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index, None
    matches = [number + 1 for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, ("line gone", f"{row['file']} no longer holds the old text")
    found = ", ".join(str(number) for number in matches)
    return None, ("line moved", f"{row['file']}:{row['line']} does not hold the old text, "
                                f"which is on line {found}")


def check_line(row):
    """Reason why the row cannot be applied to rtl/, or None."""
    path = ROOT / row["file"]
    if not row["file"].startswith("rtl/") or not path.is_file():
        return f"{row['id']}: {row['file']} is missing"
    index, problem = locate_line(row, path.read_text().splitlines())
    if index is None:
        return f"{row['id']}: {problem[0]}, {problem[1]}"
    return None


def run_row(row, work, make_jobs):
    """Result and reason of one row.

    Any exception of the row itself (a full disk while copying rtl/, say) is
    the row's result "not judged" with the exception's text, so the table is
    still printed and the run still fails. A killed row's copy of rtl/ and its
    model are removed once judged, keeping its log and report, so that the
    table does not hold a whole model per row on the disk at its end; the
    other rows keep theirs to be looked into.
    """
    try:
        result, message = apply_row(row, work, make_jobs)
    except Exception as error:  # noqa: BLE001 (reported as the row's result)
        return "not judged", f"{type(error).__name__}: {error}"
    if result == "killed":
        folder = work / row["id"]
        shutil.rmtree(folder / "rtl", ignore_errors=True)
        shutil.rmtree(folder / "test", ignore_errors=True)
    return result, message


def apply_row(row, work, make_jobs):
    folder = work / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    rtl_copy = folder / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)

    target = rtl_copy / row["file"][len("rtl/"):]
    if not target.exists():
        return "line gone", f"{row['file']} is missing"
    lines = target.read_text().splitlines(keepends=True)
    index, problem = locate_line(row, lines)
    if index is None:
        return problem
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    suite, name = row["test"].split("::", 1)
    outcome, message = run_tests(suite, [name], rtl_copy, folder / "test",
                                 folder / "report.json", make_jobs)[name]
    if outcome == "fail":
        return "killed", message
    if outcome == "pass":
        return "survived", ""
    return "not judged", message


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--enabled", default=str(HERE / "enabled.txt"))
    parser.add_argument("--units", nargs="+", help="units to run instead of enabled.txt")
    parser.add_argument("--rows", nargs="+", metavar="ID",
                        help="run only these rows of the selected units")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=0)
    parser.add_argument("--make-jobs", type=int, default=0,
                        help="compile jobs per build (default: cores over jobs)")
    parser.add_argument("--reuse", default=str(ROOT / "build" / "test" / "results.json"),
                        help="make test report whose passes stand for the baseline")
    parser.add_argument("--no-reuse", action="store_true",
                        help="run every baseline test, whatever make test reported")
    args = parser.parse_args()

    units = args.units or read_enabled(Path(args.enabled))
    if not units:
        print(f"mutants: no unit is enabled in {Path(args.enabled).name}, so no mutant was run")
        return 0

    table = Path(args.table)
    if not table.exists():
        print(f"mutants: {table} is missing while units are enabled: {' '.join(units)}")
        return 1
    rows = [row for row in read_table(table) if row["unit"] in units]
    problems = []
    for unit in units:
        if not any(row["unit"] == unit for row in rows):
            problems.append(f"{unit} is enabled but has no row")
    if args.rows:
        unknown = sorted(set(args.rows) - {row["id"] for row in rows})
        if unknown:
            problems.append(f"rows not in the selected units: {' '.join(unknown)}")
        rows = [row for row in rows if row["id"] in args.rows]
    for row in rows:
        if "::" not in row["test"]:
            problems.append(f"{row['id']} names no suite::test")
    waived = [row for row in read_table(table) if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    for row in waived:
        if not row["status"].partition(":")[2].strip():
            problems.append(f"{row['id']} is waived without a reason")
    for row in rows:
        problem = check_line(row)
        if problem:
            problems.append(problem)
    if problems:
        for problem in problems:
            print(f"mutants: {problem}")
        return 1

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    cores = available_cores()
    jobs = args.jobs or default_jobs(cores)
    make_jobs = args.make_jobs or max(1, cores // jobs)

    # Baseline: every named test must pass on the unchanged RTL, in make test
    # of the same sources or in a run of its own here
    suites = {}
    for row in rows:
        suite, name = row["test"].split("::", 1)
        suites.setdefault(suite, set()).add(name)
    tests = sum(len(names) for names in suites.values())
    passed = {} if args.no_reuse else reusable(Path(args.reuse), suites)
    missing = {}
    for suite, names in suites.items():
        left = sorted(name for name in names if (suite, name) not in passed)
        if left:
            missing[suite] = left
    cost = {suite: 0.0 for suite in suites}
    for (suite, _), seconds in passed.items():
        cost[suite] += seconds
    print(f"mutants: baseline of {tests} tests in {len(suites)} suites on the unchanged RTL, "
          f"{len(passed)} passed in {Path(args.reuse).name} of make test, "
          f"{tests - len(passed)} to run, {jobs} at once on {cores} cores")

    def baseline_suite(suite):
        start = time.monotonic()
        folder = work / f"baseline_{suite}"
        outcome = run_tests(suite, missing[suite], None, folder / "test",
                            folder / "report.json", make_jobs)
        cost[suite] += time.monotonic() - start
        return outcome

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baseline = list(pool.map(baseline_suite, sorted(missing)))
    failed = 0
    for suite, outcome in zip(sorted(missing), baseline):
        for name, (result, message) in sorted(outcome.items()):
            if result != "pass":
                print(f"mutants: baseline {suite}::{name} does not pass ({result}: {message})")
                failed += 1
    if failed:
        return 1

    # Rows of the slowest baseline suites first, so the last rows to run are short
    print(f"mutants: {len(rows)} rows of {' '.join(units)}")
    order = row_order(rows, cost)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        finished = dict(zip((row["id"] for row in order),
                            pool.map(lambda row: run_row(row, work, make_jobs), order)))
    results = [finished[row["id"]] for row in rows]

    bad = 0
    counts = {}
    for row, (result, message) in zip(rows, results):
        accepted = result == "killed" or (
            result == "survived" and row["status"].startswith(("equivalent", "waived")))
        bad += not accepted
        counts[result] = counts.get(result, 0) + 1
        line = f"{row['id']:5} {row['unit']:12} {row['kind']:7} {result:10} {row['test']}"
        if result == "survived" and accepted:
            line += f"  ({row['status']})"
        elif message:
            line += f"  ({message})"
        print(line)

    summary = ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
    print(f"mutants: {summary}; {bad} not accepted")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
