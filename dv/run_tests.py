#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build and run the cocotb suites with Verilator
# ============================================================================
"""Build and run the cocotb suites in dv/tests.

Every dv/tests/test_*.py module describes its builds in SUITE or SUITES.
Suites that describe the same model (toplevel, sources, defines, parameters,
checkers and build options) share one Verilator build, and each suite then
runs in its own process and folder. The JUnit results of all suites are
merged into one report.
"""

import argparse
import ast
import fcntl
import fnmatch
import hashlib
import heapq
import importlib.util
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_DIR = ROOT / "dv" / "tests"
CHECKER_DIR = ROOT / "dv" / "checkers"
CHECKER_LIST = ROOT / "dv" / "checkers.f"
PUBLIC_RULES = ROOT / "dv" / "hx_public.vlt"
COVERAGE_RULES = ROOT / "dv" / "coverage.vlt"
# Toplevels whose tests reach them only through their ports and through the
# public checkers and monitors below them
PORTS_ONLY_TOPLEVELS = ("hx_xeng",)
ASSERT_CTL_HEADER = ROOT / "dv" / "hx_assert_ctl.h"
ASSERT_CTL_RELEASE = 5052000
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
DEFAULT_BUILD_ROOT = ROOT / "build" / "test"
RUNTIME_CACHE = ROOT / "build" / "verilator_runtime"
CCACHE_DIR = ROOT / "build" / "ccache"
RUNTIME_OBJECTS = ("verilated", "verilated_dpi", "verilated_vpi", "verilated_threads")
COVERAGE_RUNTIME_OBJECTS = ("verilated_cov", "verilated_covergroup")

SUITE_KEYS = {
    "name", "toplevel", "sources", "filelists", "includes", "defines",
    "parameters", "checkers", "timeout_s", "units", "tests", "seed",
    "build_args", "plusargs", "opt", "cost_s",
}
DEFAULT_TIMEOUT_S = 600
# Order of the work only: a suite without a measured cost_s counts as this
# share of its limit
DEFAULT_COST_SHARE = 0.05
BUILD_TIMEOUT_S = 2400
SLOW_PATH_OPT = "-O0"
RUNTIME_OPT = "-O2"
FAST_PATH_OPT = ((3600, "-O2"), (600, "-O1"), (0, "-O0"))
MEMORY_PER_JOB_GB = 1.5
COVERAGE_ARGS = ("--coverage-line", "--coverage-user")
COVERAGE_DATA = "coverage.dat"
COVERAGE_STAMP = "coverage.json"
KILL_GRACE_S = 10
ASSERT_CTL_CALL = re.compile(r"([\w>-]+)->assertCtlGet\((VerilatedAssertCtlQuery::\w+), (\d+), (\d+)\)")
ASSERTION_SOURCE = re.compile(r"\b(?:assert|assume|cover)\s+property\b|\b(?:assert|assume|cover)\s*(?:#0|final)?\s*\(")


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



def checker_modules():
    """Names of the modules declared under dv/checkers."""
    names = []
    for path in sorted(CHECKER_DIR.glob("*.sv")):
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        names += re.findall(r"^\s*module\s+(?:automatic\s+|static\s+)?(\w+)", text, flags=re.M)
    return names


def module_ports(name, sources):
    """Port names of module name, read from its ANSI header in the sources."""
    for source in sources:
        if Path(source).suffix not in (".v", ".sv"):
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", Path(source).read_text(), flags=re.S)
        header = re.search(r"\bmodule\s+" + re.escape(name) + r"\b(.*?)\);", text, flags=re.S)
        if header is None:
            continue
        ports = []
        for declaration in re.finditer(r"\b(?:input|output|inout)\b([^,;)]*)", header.group(1)):
            words = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", declaration.group(1)))
            words = [word for word in words if word not in ("wire", "reg", "logic", "signed")]
            if words:
                ports.append(words[-1])
        return ports
    return []


def public_rules(toplevel, sources):
    """Control file text: the toplevel and every checker module stay public.

    The patterns of dv/hx_public.vlt cover the checker names in use. A checker
    module that none of them matches gets a rule of its own here, so a test
    can always read its counters. A toplevel of PORTS_ONLY_TOPLEVELS keeps
    only its ports public.
    """
    text = PUBLIC_RULES.read_text()
    patterns = re.findall(r'^\s*public_flat_rw\s+-module\s+"([^"]+)"\s+-var\s+"\*"', text, flags=re.M)
    lines = [text.rstrip("\n"), "", "// Toplevel and unmatched checkers of this build"]
    if toplevel in PORTS_ONLY_TOPLEVELS:
        # Public signals of the toplevel keep Verilator from optimizing its
        # own logic, which cost about an eighth of a top-level suite.
        ports = module_ports(toplevel, sources)
        if not ports:
            raise SystemExit(f"no port list of {toplevel} found in the sources")
        lines += [f'public_flat_rw -module "{toplevel}" -var "{port}"' for port in ports]
    else:
        lines.append(f'public_flat_rw -module "{toplevel}" -var "*"')
    for name in checker_modules():
        if not any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns):
            lines.append(f'public_flat_rw -module "{name}" -var "*"')
    return "\n".join(lines) + "\n"


def source_digest(module, rtl_root=None):
    """Hash of the RTL, the checkers and the test sources of one suite's module.

    It stamps the suite's coverage data, so data of a test module or RTL that
    has since changed is never merged.
    """
    paths = [CHECKER_LIST]
    folders = [Path(rtl_root) if rtl_root else ROOT / "rtl"]
    folders += [ROOT / "dv" / name for name in ("checkers", "tb", "model")]
    for folder in folders:
        paths += sorted(path for path in folder.rglob("*")
                        if path.is_file() and "__pycache__" not in path.parts)
    paths += sorted(path for path in TEST_DIR.iterdir()
                    if path.is_file() and (not path.name.startswith("test_") or path.stem == module))
    digest = hashlib.sha1()
    for path in paths:
        digest.update(path.name.encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()[:12]


def suite_seed(suite):
    return int(suite.get("seed", zlib.crc32(suite["name"].encode()) & 0x7FFFFFFF))


def model_spec(suite, build_root, rtl_root, opt, coverage=False):
    """Everything that decides the Verilator model of a suite, and its folder."""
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
    build_args = list(suite.get("build_args", []))
    if coverage:
        sources.append(str(COVERAGE_RULES))
        build_args += list(COVERAGE_ARGS)
    # A checker named by a suite and by the common list is compiled once
    unique = {}
    for source in sources:
        unique.setdefault(str((ROOT / source).resolve()), source)
    model = {
        "toplevel": suite["toplevel"],
        "sources": list(unique.values()),
        "includes": includes,
        "defines": defines,
        "parameters": suite.get("parameters", {}),
        "opt": suite.get("opt", opt),
        "build_args": build_args,
    }
    key = hashlib.sha1(json.dumps(model, sort_keys=True).encode()).hexdigest()[:10]
    model["key"] = key
    model["build_dir"] = str(Path(build_root) / "models" / f"{suite['toplevel']}-{key}")
    return model


def model_opt(suites, build_root, rtl_root):
    """Per-cycle C++ optimization of each model, from the limits of all its suites.

    The limits stand in for the run time, which is not known before the run.
    Code that runs once (Verilator's slow path) is always built at -O0.
    """
    limits = {}
    for suite in suites:
        key = model_spec(suite, build_root, rtl_root, None)["key"]
        limits[key] = limits.get(key, 0) + int(suite.get("timeout_s", DEFAULT_TIMEOUT_S))
    chosen = {}
    for key, limit in limits.items():
        chosen[key] = next(opt for threshold, opt in FAST_PATH_OPT if limit >= threshold)
    return chosen


def suite_cost(suite):
    """CPU seconds used to order the work: the measured cost_s, else a share of the limit."""
    if "cost_s" in suite:
        return float(suite["cost_s"])
    return DEFAULT_COST_SHARE * int(suite.get("timeout_s", DEFAULT_TIMEOUT_S))


def run_spec(suite, tests, model, build_root, sources, coverage=None):
    return {
        "name": suite["name"],
        "module": suite["module"],
        "toplevel": suite["toplevel"],
        "defines": model["defines"],
        "parameters": model["parameters"],
        "tests": tests,
        "seed": suite_seed(suite),
        "plusargs": list(suite.get("plusargs", [])),
        "model_dir": model["build_dir"],
        "run_dir": str(Path(build_root) / suite["name"]),
        "timeout_s": int(suite.get("timeout_s", DEFAULT_TIMEOUT_S)),
        "cost_s": suite_cost(suite),
        "sources": sources,
        "coverage": coverage,
    }


# ----------------------------------------------------------------------------
# Workers: one model build or one suite run in its own process
# ----------------------------------------------------------------------------
def runtime_objects(build_dir):
    """Runtime objects of a model: the common ones, and the coverage ones when it has coverage."""
    classes = (Path(build_dir) / "Vtop_classes.mk").read_text()
    if re.search(r"^VM_COVERAGE = 1$", classes, flags=re.M):
        return RUNTIME_OBJECTS + COVERAGE_RUNTIME_OBJECTS
    return RUNTIME_OBJECTS


def runtime_folder(build_dir):
    """Cache folder of the Verilator runtime objects that suit this model's flags."""
    classes = (build_dir / "Vtop_classes.mk").read_text()
    makefile = (build_dir / "Vtop.mk").read_text()
    flags = re.search(r"^VM_USER_CFLAGS = \\\n(?:[ \t].*\n)*", makefile, flags=re.M)
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    text = "\n".join([version, os.environ.get("CXX", "c++"), RUNTIME_OPT, flags.group(0) if flags else ""]
                     + [line for line in classes.splitlines() if "Vtop" not in line]
                     + list(runtime_objects(build_dir)))
    return RUNTIME_CACHE / hashlib.sha1(text.encode()).hexdigest()[:12]


def runtime(action, build_dir, make=None):
    """Seed a fresh model folder with cached runtime objects, or store its own.

    Every model compiles the same runtime, which costs more than a small model
    itself. The first build that misses the cache compiles the runtime alone
    under a lock and stores it, and builds that start meanwhile wait for it
    instead of compiling copies of their own. The copies are touched after
    Vtop.mk, so make keeps them.
    """
    build_dir = Path(build_dir)
    cache = runtime_folder(build_dir)
    names = [name + suffix for name in runtime_objects(build_dir) for suffix in (".o", ".d")]
    if action == "seed":
        RUNTIME_CACHE.mkdir(parents=True, exist_ok=True)
        with open(cache.with_name(f"{cache.name}.lock"), "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            if make and not (cache.is_dir() and all((cache / name).exists() for name in names)):
                targets = [name + ".o" for name in runtime_objects(build_dir)]
                subprocess.run(json.loads(make) + targets, check=True)
                runtime("store", build_dir)
        if cache.is_dir() and all((cache / name).exists() for name in names):
            for name in names:
                shutil.copyfile(cache / name, build_dir / name)
                os.utime(build_dir / name)
        return
    if cache.is_dir() or not all((build_dir / name).exists() for name in names):
        return
    staging = cache.with_name(f"{cache.name}.{os.getpid()}")
    staging.mkdir(parents=True, exist_ok=True)
    for name in names:
        shutil.copyfile(build_dir / name, staging / name)
    try:
        staging.rename(cache)
    except OSError:
        shutil.rmtree(staging, ignore_errors=True)


def verilator_release():
    """VERILATOR_VERSION_INTEGER of the Verilator on PATH, or None."""
    try:
        root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                              text=True, check=True).stdout.strip()
        text = (Path(root) / "include" / "verilated_config.h").read_text()
    except (OSError, subprocess.CalledProcessError):
        return None
    match = re.search(r"#define\s+VERILATOR_VERSION_INTEGER\s+(\d+)", text)
    return int(match.group(1)) if match else None


def inline_assert_ctl(spec_path):
    """Route the model's assertion-control queries through dv/hx_assert_ctl.h.

    Every assertion of a Verilator 5.052 model calls the out-of-line
    VerilatedContext::assertCtlGet twice per evaluation. The header answers
    the same from the same live state, inline. A call of a form the pattern
    does not take, or a model with assertions and no call at all, stops the
    build, so a Verilator that writes these calls differently is noticed.
    """
    release = verilator_release()
    if release != ASSERT_CTL_RELEASE:
        print(f"Verilator release {release}: dv/{ASSERT_CTL_HEADER.name} follows {ASSERT_CTL_RELEASE}, "
              f"so the assertion-control queries are left as Verilator wrote them")
        return
    spec = json.loads(Path(spec_path).read_text())
    build_dir = Path(spec["build_dir"])
    asserting = []
    for source in spec["sources"]:
        if Path(source).suffix in (".v", ".sv", ".svh", ".vh"):
            text = re.sub(r"//[^\n]*|/\*.*?\*/", "", Path(source).read_text(), flags=re.S)
            if ASSERTION_SOURCE.search(text):
                asserting.append(Path(source).name)

    shutil.copyfile(ASSERT_CTL_HEADER, build_dir / ASSERT_CTL_HEADER.name)
    include = f'#include "{ASSERT_CTL_HEADER.name}"\n'
    sites = 0
    for path in sorted(build_dir.glob("Vtop*.cpp")):
        text = path.read_text()

        # Verilator leaves the files of an unchanged model as they are
        if "assertCtlGet" not in text:
            sites += text.count("HxAssertCtl::get<")
            continue
        # Only the lines that hold a call go through the pattern. Its
        # receiver group would otherwise be retried at every character of
        # every identifier, which took 7 s on the large model.
        lines = text.splitlines(keepends=True)
        count = 0
        for index, line in enumerate(lines):
            if "assertCtlGet" in line:
                lines[index], found = ASSERT_CTL_CALL.subn(r"HxAssertCtl::get<\2, \3, \4>(\1)", line)
                count += found
        text = "".join(lines)
        if "assertCtlGet" in text:
            line = next(line for line in text.splitlines() if "assertCtlGet" in line)
            raise SystemExit(f"{path.name}: assertCtlGet in a form the runner cannot inline: {line.strip()}")

        # After the precompiled header, which must come first
        lines = text.splitlines(keepends=True)
        place = next(index for index, line in enumerate(lines) if line.startswith("#include"))
        while place < len(lines) and lines[place].startswith("#include"):
            place += 1
        path.write_text("".join(lines[:place] + [include] + lines[place:]))
        sites += count

    if asserting and not sites:
        raise SystemExit(f"no assertCtlGet call in the Verilator output, though {', '.join(asserting[:3])} "
                         f"hold assertions; see how this Verilator tests assertion control and update "
                         f"{ASSERT_CTL_HEADER.name} and run_tests.py")
    print(f"{sites} assertion-control queries inline")


def build_worker(spec_path):
    from cocotb_tools.runner import Verilator

    spec = json.loads(Path(spec_path).read_text())
    build_dir = Path(spec["build_dir"])
    rules = build_dir / "public.vlt"

    # Compiler cache shared by the test and mutant builds
    os.environ.setdefault("CCACHE_DIR", str(CCACHE_DIR))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    rules.write_text(public_rules(spec["toplevel"], spec["sources"]))

    class ModelVerilator(Verilator):
        # The control file replaces --public-flat-rw, which would keep every
        # signal and stop most of Verilator's optimization. Make takes its
        # jobs from the runner's jobserver, so the -j of the stock command goes.
        def _build_command(self):
            verilate, make = super()._build_command()
            verilate.remove("--public-flat-rw")
            index = make.index("-j")
            del make[index:index + 2]
            make += [f"OPT_FAST={spec['opt']}", f"OPT_SLOW={SLOW_PATH_OPT}", f"OPT_GLOBAL={RUNTIME_OPT}"]
            if shutil.which("ccache"):
                make.append("OBJCACHE=ccache")
            helper = [sys.executable, str(Path(__file__).resolve()), "--runtime"]
            inline = [sys.executable, str(Path(__file__).resolve()), "--inline-assert-ctl", spec_path]
            return [verilate, inline, helper + ["seed", str(build_dir), json.dumps(make)], make,
                    helper + ["store", str(build_dir)]]

    runner = ModelVerilator()
    runner.build(
        sources=spec["sources"] + [str(rules)],
        includes=spec["includes"],
        defines=spec["defines"],
        parameters=spec["parameters"],
        build_args=[
            "--assert",
            "-Wno-fatal",
            "--x-assign", "unique",
            "--x-initial", "unique",
        ] + spec["build_args"],
        hdl_toplevel=spec["toplevel"],
        build_dir=build_dir,
        always=True,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )


def run_worker(spec_path):
    from cocotb_tools.runner import Verilator

    spec = json.loads(Path(spec_path).read_text())
    run_dir = Path(spec["run_dir"])
    results = run_dir / "results.xml"
    if results.exists():
        results.unlink()

    sys.path.insert(0, str(TEST_DIR))
    os.environ["HX_SUITE"] = spec["name"]
    os.environ["HX_PARAMETERS"] = json.dumps(spec["parameters"])
    os.environ["HX_DEFINES"] = json.dumps(spec["defines"])
    os.environ["HX_SEED"] = str(spec["seed"])
    plusargs = [f"+verilator+seed+{spec['seed']}", "+verilator+rand+reset+2"]
    if spec["coverage"]:
        plusargs.append(f"+verilator+coverage+file+{run_dir / COVERAGE_DATA}")

    # The log must be complete up to a kill at the wall-clock limit, because
    # the runner reads each test's start and result from it.
    Verilator().test(
        test_module=spec["module"],
        hdl_toplevel=spec["toplevel"],
        hdl_toplevel_lang="verilog",
        test_filter="^{}\\.({})$".format(
            re.escape(spec["module"]), "|".join(re.escape(test) for test in spec["tests"])),
        seed=spec["seed"],
        plusargs=plusargs + spec["plusargs"],
        extra_env={"PYTHONUNBUFFERED": "1"},
        build_dir=spec["model_dir"],
        test_dir=run_dir,
        results_xml=str(results),
        timescale=("1ns", "1ps"),
        log_file=run_dir / "sim.log",
    )


# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
ANSI = re.compile(r"\x1b\[[0-9;]*m")
LOG_START = re.compile(r"cocotb\.regression\s+running\s+(\S+)\s+\(\d+/\d+\)")
LOG_RESULT = re.compile(r"cocotb\.regression\s+(\S+)\s+(passed|failed|skipped|xfailed)\b(.*)")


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


def test_times(path):
    """Wall seconds of each test from a cocotb results.xml, where it is readable."""
    try:
        root = ElementTree.parse(path).getroot()
    except (OSError, ElementTree.ParseError):
        return {}
    times = {}
    for case in root.iter("testcase"):
        try:
            times[case.get("name")] = float(case.get("time"))
        except (TypeError, ValueError):
            pass
    return times


def parse_log(path, module):
    """Results logged so far and the test still running, from a cocotb sim log."""
    outcome = {}
    running = None
    if not path.exists():
        return outcome, running
    prefix = module + "."
    with open(path, errors="replace") as log:
        for line in log:
            line = ANSI.sub("", line)
            start = LOG_START.search(line)
            if start:
                running = start.group(1).removeprefix(prefix)
                continue
            result = LOG_RESULT.search(line)
            if result and result.group(1).startswith(prefix):
                name = result.group(1)[len(prefix):]
                status = {"passed": "pass", "xfailed": "pass", "skipped": "skip"}.get(result.group(2), "fail")
                outcome[name] = (status, result.group(3).lstrip(": ").strip() if status == "fail" else "")
                if name == running:
                    running = None
    return outcome, running


def run_process(command, log_path, timeout_s, env=None):
    """Run one worker in its own session: problem, timed out, wall and CPU seconds."""
    start = time.monotonic()
    problem = None
    timed_out = False
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        # wait4 gives the CPU time of the worker and everything it waited for
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > timeout_s and not timed_out:
                timed_out = True
                problem = f"killed at its {timeout_s} s wall-clock limit"
                os.killpg(process.pid, signal.SIGTERM)
                killed_at = time.monotonic()
            if timed_out and time.monotonic() - killed_at > KILL_GRACE_S:
                os.killpg(process.pid, signal.SIGKILL)
            time.sleep(0.5)
        process.returncode = os.waitstatus_to_exitcode(status)
    if not timed_out and process.returncode:
        problem = f"exit status {process.returncode}"
    return problem, timed_out, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def build_model(model, jobserver):
    build_dir = Path(model["build_dir"])
    build_dir.mkdir(parents=True, exist_ok=True)
    spec_path = build_dir / "model.json"
    spec_path.write_text(json.dumps(model, indent=2))
    command = [sys.executable, str(Path(__file__).resolve()), "--build-worker", str(spec_path)]
    problem, _, elapsed, cpu = run_process(command, build_dir / "run.log", BUILD_TIMEOUT_S,
                                           jobserver.environment())
    if problem is None and not (build_dir / model["toplevel"]).exists():
        problem = "no model binary"
    if problem:
        problem = f"build failed ({problem}), see {build_dir / 'build.log'}"
    return problem, elapsed, cpu


def run_suite(spec):
    """One suite's test process: {test: (status, message)}, wall and CPU seconds, kind."""
    run_dir = Path(spec["run_dir"])
    run_dir.mkdir(parents=True, exist_ok=True)
    spec_path = run_dir / "suite.json"
    spec_path.write_text(json.dumps(spec, indent=2))

    # Data of an earlier run never survives, so a suite that ends without
    # writing its own leaves none behind
    for name in (COVERAGE_DATA, COVERAGE_STAMP):
        (run_dir / name).unlink(missing_ok=True)
    if spec["coverage"]:
        (run_dir / COVERAGE_STAMP).write_text(json.dumps(spec["coverage"], indent=2))
    log_path = run_dir / "run.log"
    command = [sys.executable, str(Path(__file__).resolve()), "--worker", str(spec_path)]
    problem, timed_out, elapsed, cpu = run_process(command, log_path, spec["timeout_s"])

    results = run_dir / "results.xml"
    if timed_out:
        return timeout_report(spec, problem), elapsed, cpu, "timeout"

    kind = "test"
    reason = None
    outcome = {}
    if not results.exists():
        kind = "crash"
        reason = f"no results ({problem or 'no results.xml'}), see {log_path}"
    else:
        try:
            outcome = parse_results(results)
        except ElementTree.ParseError as error:
            kind = "crash"
            reason = f"results.xml unreadable: {error}"
    if problem and reason is None:
        reason = f"{problem}, see {log_path}"

    # Every selected test must have a result of its own
    report = {}
    for test in spec["tests"]:
        report[test] = outcome.get(test, ("fail", reason or "no result in results.xml"))
    for test, result in outcome.items():
        report.setdefault(test, result)
    if problem and all(status != "fail" for status, _ in report.values()):
        report["<exit>"] = ("fail", f"{problem}, see {log_path}")
    return report, elapsed, cpu, kind


def timeout_report(spec, problem):
    """Tests that finished before the kill keep their own result."""
    logged, running = parse_log(Path(spec["run_dir"]) / "sim.log", spec["module"])
    report = {}
    for test in spec["tests"]:
        if test in logged:
            status, message = logged[test]
            if status == "fail":
                message = f"{message or 'failed'}, before the suite time-out"
            report[test] = (status, message)
        elif test == running:
            report[test] = ("timeout", f"running when the suite was {problem}")
        else:
            report[test] = ("notrun", f"not started, the suite was {problem} during {running or 'start-up'}")
    return report


# ----------------------------------------------------------------------------
# Scheduling
# ----------------------------------------------------------------------------
class Jobserver:
    """GNU make jobserver shared by every model build of the run."""

    def __init__(self, folder, tokens):
        self.path = None
        self.tokens = tokens
        if tokens < 1:
            return
        folder.mkdir(parents=True, exist_ok=True)
        self.path = folder / "jobserver.fifo"
        self.path.unlink(missing_ok=True)
        os.mkfifo(self.path)
        # Held open read-write, so the tokens survive between builds
        self.handle = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.handle, b"+" * tokens)

    def environment(self):
        env = dict(os.environ)
        if self.path is None:
            env["MAKEFLAGS"] = "-j1"
        else:
            env["MAKEFLAGS"] = f"-j{self.tokens + 1} --jobserver-auth=fifo:{self.path}"
        return env

    def close(self):
        if self.path is not None:
            os.close(self.handle)
            self.path.unlink(missing_ok=True)


def available_cores():
    try:
        cores = len(os.sched_getaffinity(0))
    except AttributeError:
        cores = os.cpu_count() or 1
    try:
        quota, period = Path("/sys/fs/cgroup/cpu.max").read_text().split()
        if quota != "max":
            cores = min(cores, max(1, int(int(quota) / int(period))))
    except (OSError, ValueError):
        pass
    return cores


def available_memory_gb():
    available = None
    try:
        with open("/proc/meminfo") as meminfo:
            for line in meminfo:
                if line.startswith("MemAvailable:"):
                    available = int(line.split()[1]) / (1024 * 1024)
    except OSError:
        pass
    try:
        limit = Path("/sys/fs/cgroup/memory.max").read_text().strip()
        used = int(Path("/sys/fs/cgroup/memory.current").read_text())
        if limit != "max":
            free = (int(limit) - used) / (1 << 30)
            available = free if available is None else min(available, free)
    except (OSError, ValueError):
        pass
    return available


def default_jobs(cores):
    memory = available_memory_gb()
    if memory is None:
        return cores
    return max(1, min(cores, int(memory // MEMORY_PER_JOB_GB)))


class Scheduler:
    """Builds and suite runs on a fixed number of workers, longest first.

    A suite becomes ready when its model is built. Every ready build goes
    before every ready suite, builds in order of the summed cost of the suites
    that wait for them, and suites in order of their own cost (suite_cost).
    The large top-level model and the longest suites then start first, and
    the short suites fill the cores at the end.
    """

    def __init__(self, workers, models, runs, jobserver, on_result):
        self.workers = workers
        self.jobserver = jobserver
        self.on_result = on_result
        self.condition = threading.Condition()
        self.ready = []
        self.pending = 0
        self.count = 0
        self.waiting = {}
        for spec in runs:
            self.waiting.setdefault(spec["model_dir"], []).append(spec)
        for model in models:
            suites = self.waiting.get(model["build_dir"], [])
            self._push((1, sum(spec["cost_s"] for spec in suites)), ("build", model))
        self.pending = len(models) + len(runs)

    def _push(self, priority, task):
        """Queue a task; priority is (class, cost), and the larger goes first."""
        self.count += 1
        kind, cost = priority
        heapq.heappush(self.ready, (-kind, -cost, self.count, task))

    def run(self):
        threads = [threading.Thread(target=self._work, daemon=True) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()

    def _work(self):
        while True:
            with self.condition:
                while not self.ready and self.pending:
                    self.condition.wait()
                if not self.pending:
                    self.condition.notify_all()
                    return
                _, _, _, (kind, item) = heapq.heappop(self.ready)
            if kind == "build":
                problem, elapsed, cpu = build_model(item, self.jobserver)
                suites = self.waiting.get(item["build_dir"], [])
                self.on_result("build", item, (problem, elapsed, cpu, suites))
                with self.condition:
                    self.pending -= 1
                    for spec in suites:
                        if problem:
                            report = {test: ("fail", problem) for test in spec["tests"]}
                            self.on_result("run", spec, (report, 0.0, 0.0, "build"))
                            self.pending -= 1
                        else:
                            self._push((0, spec["cost_s"]), ("run", spec))
                    self.condition.notify_all()
            else:
                self.on_result("run", item, run_suite(item))
                with self.condition:
                    self.pending -= 1
                    self.condition.notify_all()


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Build and run the cocotb suites.")
    parser.add_argument("--suite", action="append", default=[],
                        help="suite name or glob, repeatable")
    parser.add_argument("--test", action="append", default=[],
                        help="test name or glob, repeatable")
    parser.add_argument("-j", "--jobs", type=int, default=0,
                        help="builds and suites run at once (default: cores, memory permitting)")
    parser.add_argument("--list", action="store_true", help="list suites and tests")
    parser.add_argument("--rtl-root", help="folder used in place of rtl/")
    parser.add_argument("--build-root", default=str(DEFAULT_BUILD_ROOT),
                        help="folder that holds the models and one run folder per suite")
    parser.add_argument("--make-jobs", type=int, default=0,
                        help="C++ compile jobs shared by all builds (default: cores)")
    parser.add_argument("--opt", help="C++ optimization of the per-cycle code of every model "
                        "(default: from the limits of its suites)")
    parser.add_argument("--json", help="also write the results to this file")
    parser.add_argument("--coverage", action="store_true",
                        help="build every model with line and user coverage and keep each "
                        "suite's coverage data")
    parser.add_argument("--worker", help=argparse.SUPPRESS)
    parser.add_argument("--build-worker", help=argparse.SUPPRESS)
    parser.add_argument("--runtime", nargs="+", help=argparse.SUPPRESS)
    parser.add_argument("--inline-assert-ctl", help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.runtime:
        runtime(*args.runtime)
        return 0
    if args.inline_assert_ctl:
        inline_assert_ctl(args.inline_assert_ctl)
        return 0
    if args.worker:
        run_worker(args.worker)
        return 0
    if args.build_worker:
        build_worker(args.build_worker)
        return 0

    # A report of an earlier run never stands for this one
    if args.json:
        Path(args.json).unlink(missing_ok=True)

    suites, broken = discover()
    every_suite = suites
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
    build_root = Path(args.build_root).resolve()
    cores = available_cores()
    jobs = args.jobs if args.jobs > 0 else default_jobs(cores)

    opts = model_opt(every_suite, build_root, rtl_root)
    models = {}
    runs = []
    for suite, tests in selected:
        opt = args.opt or opts[model_spec(suite, build_root, rtl_root, None)["key"]]
        model = model_spec(suite, build_root, rtl_root, opt, args.coverage)
        models.setdefault(model["build_dir"], model)
        sources = source_digest(suite["module"], rtl_root)
        stamp = None
        if args.coverage:
            stamp = {"suite": suite["name"], "tests": tests, "model": model["key"],
                     "sources": sources}
        runs.append(run_spec(suite, tests, model, build_root, sources, stamp))
    jobs = min(jobs, len(runs) + len(models))
    print(f"{len(runs)} suites on {len(models)} models, {jobs} at once on {cores} cores", flush=True)

    counts = {"pass": 0, "fail": 0, "skip": 0, "xfail": 0, "xpass": 0, "timeout": 0, "notrun": 0}
    passed_before_timeout = 0
    records = []
    timings = []
    lock = threading.Lock()

    for module, error in broken:
        counts["fail"] += 1
        records.append({"suite": module, "test": "<import>", "status": "fail",
                        "message": error, "kind": "crash"})
        print(f"FAIL     {module}::<import>  ({error})", flush=True)

    def on_result(kind, item, result):
        nonlocal passed_before_timeout
        with lock:
            if kind == "build":
                problem, elapsed, cpu, suites = result
                names = ", ".join(spec["name"] for spec in suites)
                state = f"failed ({problem})" if problem else "built"
                print(f"         model {Path(item['build_dir']).name} {state} in {elapsed:.0f} s "
                      f"({cpu:.0f} s CPU) for {names}", flush=True)
                timings.append(("model " + Path(item["build_dir"]).name, elapsed, BUILD_TIMEOUT_S))
                return
            report, elapsed, cpu, kind_of = result
            name = item["name"]
            times = test_times(Path(item["run_dir"]) / "results.xml") if kind_of == "test" else {}
            for test, (status, message) in report.items():
                records.append({"suite": name, "test": test, "status": status, "message": message,
                                "kind": kind_of if status not in ("pass", "skip") else "",
                                "run": kind_of, "seed": item["seed"], "sources": item["sources"],
                                "rtl_root": rtl_root, "time_s": times.get(test)})
                key = f"{name}::{test}"
                if key in known:
                    if status == "fail":
                        status, message = "xfail", known[key]
                    elif status == "pass":
                        status, message = "xpass", "listed in known_failures.txt"
                counts[status] += 1
                if status == "pass" and kind_of == "timeout":
                    passed_before_timeout += 1
                line = f"{status.upper():8} {key}"
                if message:
                    line += f"  ({message})"
                print(line, flush=True)
            if kind_of != "build":
                share = elapsed / item["timeout_s"]
                note = "  NEAR LIMIT" if share > 0.5 else ""
                print(f"         {name} took {elapsed:.0f} s of its {item['timeout_s']} s limit "
                      f"({cpu:.0f} s CPU){note}", flush=True)
                timings.append((name, elapsed, item["timeout_s"]))

    tokens = (args.make_jobs or cores) - 1
    jobserver = Jobserver(build_root, tokens)
    start = time.monotonic()
    try:
        Scheduler(jobs, list(models.values()), runs, jobserver, on_result).run()
    finally:
        jobserver.close()
    total = time.monotonic() - start

    if args.json:
        Path(args.json).write_text(json.dumps(records, indent=2))

    near = [(name, elapsed, limit) for name, elapsed, limit in timings if elapsed > limit / 2]
    for name, elapsed, limit in near:
        print(f"warning: {name} took {elapsed:.0f} s, more than half of its {limit} s limit")
    if counts["xfail"] or counts["xpass"]:
        print(f"known failures: {counts['xfail']} xfail, {counts['xpass']} xpass")
    closing = f"{counts['pass']} passed, {counts['fail']} failed"
    if counts["timeout"] or counts["notrun"] or passed_before_timeout:
        closing += (f", {counts['timeout']} timed out, {counts['notrun']} not run "
                    f"({passed_before_timeout} of the passes were in suites that timed out)")
    if counts["skip"]:
        closing += f", {counts['skip']} skipped"
    print(f"{closing} in {total:.0f} s")

    ran = counts["pass"] + counts["fail"] + counts["xfail"] + counts["xpass"] + counts["timeout"]
    if counts["fail"] or counts["timeout"] or counts["notrun"] or ran == 0:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
