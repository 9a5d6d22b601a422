#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build and run the cocotb suites with Verilator
# ============================================================================
"""Build and run the cocotb suites in dv/tests.

Every dv/tests/test_*.py module describes its builds in SUITE or SUITES.
Each suite is built with Verilator into its own folder and run in its own
process, and the JUnit results of all suites are merged into one report.
"""

import argparse
import ast
import fnmatch
import importlib.util
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_DIR = ROOT / "dv" / "tests"
CHECKER_LIST = ROOT / "dv" / "checkers.f"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
DEFAULT_BUILD_ROOT = ROOT / "build" / "test"
CCACHE_DIR = ROOT / "build" / "ccache"

SUITE_KEYS = {
    "name", "toplevel", "sources", "filelists", "includes", "defines",
    "parameters", "checkers", "timeout_s", "units", "tests", "seed",
    "build_args", "plusargs", "opt",
}
DEFAULT_TIMEOUT_S = 600
MEMORY_PER_SUITE_GB = 2.0


# ----------------------------------------------------------------------------
# Discovery
# ----------------------------------------------------------------------------
def cocotb_tests(path):
    """Names of the functions in a module decorated with cocotb.test."""
    tree = ast.parse(path.read_text(), filename=str(path))
    names = []
    for node in tree.body:
        if not isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef)):
            continue
        for decorator in node.decorator_list:
            target = decorator.func if isinstance(decorator, ast.Call) else decorator
            text = ast.unparse(target)
            if text in ("cocotb.test", "test"):
                names.append(node.name)
                break
    return names


def load_module(path):
    sys.path.insert(0, str(TEST_DIR))
    try:
        spec = importlib.util.spec_from_file_location(path.stem, path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
    finally:
        sys.path.remove(str(TEST_DIR))
    return module


def discover():
    """All suites with their module and test names, and modules that fail to load."""
    suites = []
    broken = []
    seen = set()
    for path in sorted(TEST_DIR.glob("test_*.py")):
        try:
            module = load_module(path)
        except Exception as error:  # a broken test module fails the run
            broken.append((path.stem, f"{type(error).__name__}: {error}"))
            continue
        if hasattr(module, "SUITES"):
            entries = list(module.SUITES)
            for entry in entries:
                if "name" not in entry:
                    raise SystemExit(f"{path.name}: every SUITES entry needs a name")
        elif hasattr(module, "SUITE"):
            entries = [dict(module.SUITE)]
            entries[0].setdefault("name", path.stem[len("test_"):])
        else:
            raise SystemExit(f"{path.name}: defines neither SUITE nor SUITES")

        tests = cocotb_tests(path)
        for entry in entries:
            unknown = set(entry) - SUITE_KEYS
            if unknown:
                raise SystemExit(f"{path.name}: unknown suite keys {sorted(unknown)}")
            if "toplevel" not in entry:
                raise SystemExit(f"{path.name}: suite {entry['name']} has no toplevel")
            if entry["name"] in seen:
                raise SystemExit(f"suite name {entry['name']} is used twice")
            seen.add(entry["name"])
            suite = dict(entry)
            suite["module"] = path.stem
            wanted = entry.get("tests")
            suite["all_tests"] = [
                name for name in tests
                if wanted is None or any(fnmatch.fnmatchcase(name, w) for w in wanted)
            ]
            suites.append(suite)
    return suites, broken


def read_known_failures():
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if "::" not in fields[0] or len(fields) < 2:
            raise SystemExit(f"{KNOWN_FAILURES.name}:{number}: expected 'suite::test  reason'")
        known[fields[0]] = fields[1].strip()
    return known


# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
def remap(path, rtl_root):
    """Repository-relative path, with rtl/ replaced by rtl_root if given."""
    text = str(path)
    if rtl_root is not None and (text == "rtl" or text.startswith("rtl/")):
        return str(Path(rtl_root) / text[len("rtl/"):]) if text != "rtl" else str(rtl_root)
    return str(ROOT / text)


def parse_filelist(path, rtl_root, sources, includes, defines):
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.split("//", 1)[0].split("#", 1)[0].strip()
        if not text:
            continue
        for token in text.split():
            if token.startswith("+incdir+"):
                includes.extend(remap(item, rtl_root) for item in token[8:].split("+") if item)
            elif token.startswith("+define+"):
                for item in token[8:].split("+"):
                    if item:
                        name, _, value = item.partition("=")
                        defines[name] = value if value else 1
            elif token.startswith(("+", "-")):
                raise SystemExit(f"{path}:{number}: option {token} is not understood")
            else:
                sources.append(remap(token, rtl_root))


def checker_files():
    if not CHECKER_LIST.exists():
        raise SystemExit(f"{CHECKER_LIST} is missing")
    files = []
    for line in CHECKER_LIST.read_text().splitlines():
        text = line.split("//", 1)[0].split("#", 1)[0].strip()
        if text:
            files.append(str(ROOT / text))
    return files


def suite_seed(suite):
    return int(suite.get("seed", zlib.crc32(suite["name"].encode()) & 0x7FFFFFFF))


def build_spec(suite, tests, build_root, rtl_root, make_jobs):
    sources = []
    includes = []
    defines = {}
    for filelist in suite.get("filelists", []):
        parse_filelist(remap(filelist, rtl_root), rtl_root, sources, includes, defines)
    sources.extend(remap(source, rtl_root) for source in suite.get("sources", []))
    includes.extend(remap(include, rtl_root) for include in suite.get("includes", []))
    defines.update(suite.get("defines", {}))
    if suite.get("checkers", True):
        sources.extend(checker_files())
    # A checker named by a suite and by the common list is compiled once
    unique = {}
    for source in sources:
        unique.setdefault(str((ROOT / source).resolve()), source)
    sources = list(unique.values())
    seed = suite_seed(suite)
    return {
        "name": suite["name"],
        "module": suite["module"],
        "toplevel": suite["toplevel"],
        "sources": sources,
        "includes": includes,
        "defines": defines,
        "parameters": suite.get("parameters", {}),
        "tests": tests,
        "seed": seed,
        "opt": suite.get("opt", "-O1"),
        "build_args": list(suite.get("build_args", [])),
        "plusargs": list(suite.get("plusargs", [])),
        "build_dir": str(Path(build_root) / suite["name"]),
        "make_jobs": make_jobs,
    }


# ----------------------------------------------------------------------------
# Worker: one suite in its own process
# ----------------------------------------------------------------------------
def run_worker(spec_path):
    from cocotb_tools.runner import Verilator

    spec = json.loads(Path(spec_path).read_text())

    class SuiteVerilator(Verilator):
        # Suites build side by side, so each C++ build gets its share of cores
        def _build_command(self):
            commands = super()._build_command()
            for command in commands:
                if command and command[0] == "make" and "-j" in command:
                    command[command.index("-j") + 1] = str(spec["make_jobs"])
            return commands

    build_dir = Path(spec["build_dir"])
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    if results.exists():
        results.unlink()

    sys.path.insert(0, str(TEST_DIR))
    os.environ["HX_SUITE"] = spec["name"]
    os.environ["HX_PARAMETERS"] = json.dumps(spec["parameters"])
    os.environ["HX_DEFINES"] = json.dumps(spec["defines"])
    os.environ["HX_SEED"] = str(spec["seed"])

    # Every suite compiles the same Verilator runtime, so a compiler cache
    # saves most of the C++ build after the first suites
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(CCACHE_DIR))
        os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))

    runner = SuiteVerilator()
    runner.build(
        sources=spec["sources"],
        includes=spec["includes"],
        defines=spec["defines"],
        parameters=spec["parameters"],
        build_args=[
            "--assert",
            "-Wno-fatal",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-CFLAGS", spec["opt"],
        ] + spec["build_args"],
        hdl_toplevel=spec["toplevel"],
        build_dir=build_dir,
        always=True,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )
    runner.test(
        test_module=spec["module"],
        hdl_toplevel=spec["toplevel"],
        test_filter="^{}\\.({})$".format(
            re.escape(spec["module"]), "|".join(re.escape(test) for test in spec["tests"])),
        seed=spec["seed"],
        plusargs=[
            f"+verilator+seed+{spec['seed']}",
            "+verilator+rand+reset+2",
        ] + spec["plusargs"],
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(results),
        timescale=("1ns", "1ps"),
        log_file=build_dir / "sim.log",
    )


# ----------------------------------------------------------------------------
# Parent: schedule suites and merge results
# ----------------------------------------------------------------------------
def parse_results(path):
    """Map of test name to (status, message) from a cocotb results.xml."""
    outcome = {}
    root = ElementTree.parse(path).getroot()
    for case in root.iter("testcase"):
        name = case.get("name")
        if case.find("failure") is not None or case.find("error") is not None:
            node = case.find("failure")
            if node is None:
                node = case.find("error")
            message = (node.get("message") or "failed").strip().splitlines() or ["failed"]
            outcome[name] = ("fail", message[0])
        elif case.find("skipped") is not None:
            outcome[name] = ("skip", "")
        else:
            outcome[name] = ("pass", "")
    return outcome


def run_suite(spec, timeout_s):
    build_dir = Path(spec["build_dir"])
    build_dir.mkdir(parents=True, exist_ok=True)
    spec_path = build_dir / "suite.json"
    spec_path.write_text(json.dumps(spec, indent=2))
    log_path = build_dir / "run.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            [sys.executable, str(Path(__file__).resolve()), "--worker", str(spec_path)],
            cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout_s)
            problem = None if code == 0 else f"exit status {code}"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            problem = f"wall-clock time-out after {timeout_s} s"
    elapsed = time.monotonic() - start

    results = build_dir / "results.xml"
    kind = "test"
    if not results.exists():
        built = (build_dir / spec["toplevel"]).exists()
        reason = problem or "no results.xml"
        if problem and "time-out" in problem:
            kind = "timeout"
        elif not built:
            kind = "build"
            reason = f"build failed ({reason}), see {build_dir / 'build.log'}"
        else:
            kind = "crash"
            reason = f"no results ({reason}), see {log_path}"
        outcome = {}
    else:
        try:
            outcome = parse_results(results)
            reason = None
        except ElementTree.ParseError as error:
            outcome = {}
            kind = "crash"
            reason = f"results.xml unreadable: {error}"
    if problem and "time-out" in problem:
        kind = "timeout"
    if problem and reason is None:
        reason = f"{problem}, see {log_path}"

    # Every selected test must have a passing result of its own
    report = {}
    for test in spec["tests"]:
        if test in outcome:
            status, message = outcome[test]
            if status == "pass" and problem and "time-out" in problem:
                status, message = "fail", problem
            report[test] = (status, message)
        else:
            report[test] = ("fail", reason or "no result in results.xml")
    for test, result in outcome.items():
        if test not in report:
            report[test] = result
    if not report:
        report["<build>"] = ("fail", reason or "no test ran")
    elif problem and all(status != "fail" for status, _ in report.values()):
        report["<exit>"] = ("fail", f"{problem}, see {log_path}")
    return spec["name"], report, elapsed, kind


def default_jobs():
    cores = os.cpu_count() or 1
    try:
        with open("/proc/meminfo") as meminfo:
            for line in meminfo:
                if line.startswith("MemAvailable:"):
                    available_gb = int(line.split()[1]) / (1024 * 1024)
                    return max(1, min(cores, int(available_gb // MEMORY_PER_SUITE_GB)))
    except OSError:
        pass
    return cores


def main():
    parser = argparse.ArgumentParser(description="Build and run the cocotb suites.")
    parser.add_argument("--suite", action="append", default=[],
                        help="suite name or glob, repeatable")
    parser.add_argument("--test", action="append", default=[],
                        help="test name or glob, repeatable")
    parser.add_argument("-j", "--jobs", type=int, default=0,
                        help="suites run at once (default: cores, memory permitting)")
    parser.add_argument("--list", action="store_true", help="list suites and tests")
    parser.add_argument("--rtl-root", help="folder used in place of rtl/")
    parser.add_argument("--build-root", default=str(DEFAULT_BUILD_ROOT),
                        help="folder that holds one build folder per suite")
    parser.add_argument("--make-jobs", type=int, default=0,
                        help="C++ compile jobs per suite (default: cores shared by the suites)")
    parser.add_argument("--json", help="also write the results to this file")
    parser.add_argument("--worker", help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.worker:
        run_worker(args.worker)
        return 0

    suites, broken = discover()
    if args.suite:
        suites = [s for s in suites
                  if any(fnmatch.fnmatchcase(s["name"], pattern) for pattern in args.suite)]

    selected = []
    for suite in suites:
        tests = [t for t in suite["all_tests"]
                 if not args.test or any(fnmatch.fnmatchcase(t, p) for p in args.test)]
        if tests:
            selected.append((suite, tests))

    if args.list:
        for module, error in broken:
            print(f"{module}  (cannot be loaded: {error})")
        for suite, tests in selected:
            units = ", ".join(suite.get("units", []))
            print(f"{suite['name']}  ({suite['module']}, top {suite['toplevel']}, units: {units})")
            for test in tests:
                print(f"    {test}")
        return 0

    if not selected:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1

    known = read_known_failures()
    rtl_root = str(Path(args.rtl_root).resolve()) if args.rtl_root else None
    jobs = args.jobs if args.jobs > 0 else default_jobs()
    jobs = min(jobs, len(selected))
    make_jobs = args.make_jobs or max(1, (os.cpu_count() or 1) // jobs)

    specs = []
    for suite, tests in selected:
        spec = build_spec(suite, tests, Path(args.build_root).resolve(), rtl_root, make_jobs)
        specs.append((spec, int(suite.get("timeout_s", DEFAULT_TIMEOUT_S))))

    counts = {"pass": 0, "fail": 0, "skip": 0, "xfail": 0, "xpass": 0}
    records = []
    for module, error in broken:
        counts["fail"] += 1
        records.append({"suite": module, "test": "<import>", "status": "fail",
                        "message": error, "kind": "crash"})
        print(f"FAIL   {module}::<import>  ({error})", flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        # With a cold compiler cache, one suite goes first to fill it
        futures = [pool.submit(run_suite, *specs[0])]
        if shutil.which("ccache") and len(specs) > 1:
            futures[0].result()
        futures += [pool.submit(run_suite, spec, timeout) for spec, timeout in specs[1:]]
        for future in futures:
            name, report, elapsed, kind = future.result()
            for test, (status, message) in report.items():
                records.append({"suite": name, "test": test, "status": status,
                                "message": message, "kind": kind if status == "fail" else ""})
                key = f"{name}::{test}"
                if key in known:
                    if status == "fail":
                        status, message = "xfail", known[key]
                    elif status == "pass":
                        status, message = "xpass", "listed in known_failures.txt"
                counts[status] += 1
                line = f"{status.upper():5}  {key}"
                if message:
                    line += f"  ({message})"
                print(line, flush=True)
            print(f"       {name} took {elapsed:.0f} s", flush=True)

    if args.json:
        Path(args.json).write_text(json.dumps(records, indent=2))

    if counts["xfail"] or counts["xpass"]:
        print(f"known failures: {counts['xfail']} xfail, {counts['xpass']} xpass")
    closing = f"{counts['pass']} passed, {counts['fail']} failed"
    if counts["skip"]:
        closing += f", {counts['skip']} skipped"
    print(closing)

    ran = counts["pass"] + counts["fail"] + counts["xfail"] + counts["xpass"]
    if counts["fail"] or ran == 0:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
