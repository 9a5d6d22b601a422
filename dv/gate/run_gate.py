#!/usr/bin/env python3
# ============================================================================
# run_gate.py : top-level tests on the synthesized netlist
# ============================================================================
"""Build a synthesized netlist with Verilator, or with --rtl the RTL of a
file list, and run cocotb tests of dv/tests on that one model, each with the
seed and settings of the RTL suite named."""

import argparse
import json
import os
import re
import shutil
import sys
import xml.etree.ElementTree as ElementTree
import zlib
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TEST_DIR = ROOT / "dv" / "tests"
CELL_FILES = ("AO", "INVBUF", "OA", "SIMPLE")
SEQ_FILE = "SEQ"
SEQ_MODELS = ROOT / "dv" / "gate" / "asap7_seq_models.v"
HIER_BLOCK_INSTANCES = 4
CLOCK_NS = 2
RUNS = (
    ("test_top", "test_random_g1_n0", "top_small"),
    ("test_top_subarray", "test_commit_refusals", "subarray_small"),
    ("test_top_sk", "test_sk_tone_burst_4bit", "sk_small"),
    ("test_top_walsh", "test_walsh_weights", "walsh_small"),
    ("test_top_beam", "test_beam_random_4bit", "beam_small"),
)


def fail(text):
    print(f"run_gate: {text}", file=sys.stderr)
    sys.exit(1)


def top_ports(netlist, toplevel):
    """Port names of the top module, read from its header in the netlist."""
    with open(netlist, errors="replace") as text:
        for line in text:
            if re.match(rf"^module\s+{toplevel}\s*\(", line):
                header = line
                while ");" not in header:
                    header += next(text)
                names = header[header.index("(") + 1:header.index(");")]
                return [name.strip() for name in names.split(",") if name.strip()]
    fail(f"{netlist}: no module {toplevel}")


def rtl_ports(path, toplevel):
    """Port names of an ANSI module header in the RTL."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", Path(path).read_text(), flags=re.S)
    found = re.search(rf"^\s*module\s+{toplevel}\b(.*?)\);", text, flags=re.S | re.M)
    if not found:
        fail(f"{path}: no module {toplevel}")
    names = re.findall(r"^\s*(?:input|output|inout)\b.*?(\w+)\s*,?\s*$", found.group(1), flags=re.M)
    if not names:
        fail(f"{path}: no ports found in the header of {toplevel}")
    return names


def rtl_sources(filelist, toplevel):
    """Sources, include folders and defines of a file list, read as dv/run_tests.py reads them."""
    sys.path.insert(0, str(ROOT / "dv"))
    try:
        from run_tests import parse_filelist
    finally:
        sys.path.pop(0)
    sources, includes, defines = [], [], {}
    parse_filelist(filelist, None, sources, includes, defines)
    tops = [path for path in sources if re.search(rf"^\s*module\s+{toplevel}\b", Path(path).read_text(), re.M)]
    if len(tops) != 1:
        fail(f"{filelist}: expected one file with module {toplevel}, found {len(tops)}")
    return sources, includes, defines, tops[0]


def run_result(results):
    """Test count, failures and simulated nanoseconds from a cocotb results.xml."""
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = sum(1 for case in cases if case.find("failure") is not None or case.find("error") is not None)
    sim_ns = 0.0
    for case in cases:
        for item in case.iter("property"):
            if item.get("name") == "sim_time_duration":
                sim_ns += float(item.get("value"))
    wall_s = sum(float(case.get("time", 0)) for case in cases)
    return len(cases), failed, sim_ns, wall_s


def cell_file(folder, group):
    found = sorted(folder.glob(f"asap7sc7p5t_{group}_RVT_*.v"))
    if len(found) != 1:
        fail(f"{folder}: expected one {group} cell model file, found {len(found)}")
    return found[0]


def module_names(path):
    return set(re.findall(r"^\s*module\s+(\w+)", Path(path).read_text(errors="replace"), re.MULTILINE))


def prepare_netlist(source, target):
    """Copy of the netlist with plain module names; returns instance counts.

    Yosys names each parameterized module with an escaped identifier, which
    a Verilator control file cannot name, so these are renamed in the copy.
    """
    text = Path(source).read_text(errors="replace")
    defined = re.findall(r"^module\s+(\\\S+|\w+)\s*\(", text, re.MULTILINE)
    renamed = {}
    for index, name in enumerate(defined):
        if name.startswith("\\"):
            plain = re.sub(r"\W+", "_", name).strip("_")
            renamed[name] = f"gate_{index}_{plain[:60]}"
    for name, plain in renamed.items():
        text = text.replace(name + " ", plain + " ")
    Path(target).write_text(text)
    modules = [renamed.get(name, name) for name in defined]
    counts = Counter(re.findall(r"^\s+(\S+)\s+\S+\s*\($", text, re.MULTILINE))
    return modules, counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--netlist")
    source.add_argument("--rtl", metavar="FILELIST", help="RTL file list, built with no checker bound")
    parser.add_argument("--toplevel", default="hx_xeng")
    parser.add_argument("--run", nargs=3, action="append", metavar=("MODULE", "TEST", "SUITE"),
                        help="test module in dv/tests, test, and RTL suite whose seed the run takes; "
                        "repeatable, default: " + "; ".join(" ".join(run) for run in RUNS))
    parser.add_argument("--defines", default='{"HX_BUILD_SMALL": 1}', help="defines seen by the tests, JSON")
    parser.add_argument("--parameters", default="{}", help="parameters seen by the tests, JSON")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "gate"))
    parser.add_argument("--make-jobs", type=int, default=2)
    parser.add_argument("--opt", default="-O1")
    args = parser.parse_args()
    toplevel = args.toplevel
    runs = [tuple(run) for run in args.run] if args.run else list(RUNS)
    if not shutil.which("verilator"):
        fail("verilator not found on PATH")

    from cocotb_tools.runner import Verilator

    base = Path(args.build_dir).resolve() / ("rtl" if args.rtl else "netlist")
    build_dir = base / "model"
    build_dir.mkdir(parents=True, exist_ok=True)
    rules = build_dir / "public.vlt"

    if args.netlist:
        # Inputs and tools
        design = Path(args.netlist).resolve()
        if not design.is_file():
            fail(f"{design}: netlist missing")
        macros = sorted((ROOT / "syn" / "macros").glob("*.v"))
        if not macros:
            fail("syn/macros holds no macro models")
        folder = Path(args.flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
        cells = [cell_file(folder, group) for group in CELL_FILES]
        ports = top_ports(design, toplevel)

        # Netlist copy and a model for every sequential cell in it
        modules, counts = prepare_netlist(design, build_dir / "netlist.v")
        sequential = module_names(cell_file(folder, SEQ_FILE))
        unmodelled = sorted(name for name in counts if name in sequential and name not in module_names(SEQ_MODELS))
        if unmodelled:
            fail(f"{SEQ_MODELS.name} has no model of {', '.join(unmodelled)}")
        # Verilator writes the code of a module once per instance, so a module
        # used many times (the tile cell) is built once as a hierarchical block.
        blocks = [name for name in modules if name != toplevel and counts[name] >= HIER_BLOCK_INSTANCES]
        sources = [str(path) for path in cells + [SEQ_MODELS] + macros] + [str(build_dir / "netlist.v")]
        includes, defines = [], {}
        extra_args = ["--hierarchical"]
    else:
        # RTL as the test runner reads it, without checkers
        design = Path(args.rtl).resolve()
        if not design.is_file():
            fail(f"{design}: file list missing")
        sources, includes, defines, top_file = rtl_sources(design, toplevel)
        ports = rtl_ports(top_file, toplevel)
        blocks = []
        extra_args = []

    # Only the ports are public, because a public net stops Verilator from
    # folding it and the netlist holds about a million of them. The RTL
    # model follows the same rule, so a test that reads an internal signal
    # fails there before it reaches the netlist.
    rules.write_text("`verilator_config\n" + "".join(
        f'public_flat_rw -module "{toplevel}" -var "{port}"\n' for port in ports) + "".join(
        f'hier_block -module "{name}"\n' for name in blocks))

    class GateVerilator(Verilator):
        def _build_command(self):
            verilate, make = super()._build_command()
            verilate.remove("--public-flat-rw")
            index = make.index("-j")
            make[index + 1] = str(args.make_jobs)
            make += [f"OPT_FAST={args.opt}", "OPT_SLOW=-O0", "OPT_GLOBAL=-O2"]
            return [verilate, make]

    # Model
    runner = GateVerilator()
    try:
        runner.build(
            sources=sources + [str(rules)],
            includes=includes,
            defines=defines,
            build_args=extra_args + [
                "-Wno-fatal",
                "-Wno-lint",
                "-Wno-style",
                "-Wno-SPECIFYIGN",
                "--x-assign", "unique",
                "--x-initial", "unique",
            ],
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            always=True,
            timescale=("1ns", "1ps"),
            log_file=build_dir / "build.log",
        )
    except RuntimeError as error:
        fail(f"build failed ({error}), see {build_dir / 'build.log'}")

    # Tests
    # Each run takes the seed of its RTL suite, so both see the same stimulus
    sys.path.insert(0, str(TEST_DIR))
    problems = []
    for module, test, suite in runs:
        name = f"{module}.{test}"
        run_dir = base / f"run_{suite}_{test}"
        run_dir.mkdir(parents=True, exist_ok=True)
        seed = zlib.crc32(suite.encode()) & 0x7FFF_FFFF
        results = run_dir / "results.xml"
        if results.exists():
            results.unlink()
        try:
            runner.test(
                test_module=module,
                hdl_toplevel=toplevel,
                hdl_toplevel_lang="verilog",
                test_filter=f"^{re.escape(module)}\\.{re.escape(test)}$",
                seed=seed,
                plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
                extra_env={
                    "PYTHONUNBUFFERED": "1",
                    "HX_SUITE": f"gate_{suite}",
                    "HX_DEFINES": json.dumps(json.loads(args.defines)),
                    "HX_PARAMETERS": json.dumps(json.loads(args.parameters)),
                    "HX_SEED": str(seed),
                },
                build_dir=build_dir,
                test_dir=run_dir,
                results_xml=str(results),
                timescale=("1ns", "1ps"),
                log_file=run_dir / "sim.log",
            )
        except RuntimeError as error:
            problems.append(f"{name}: simulator stopped ({error}), see {run_dir / 'sim.log'}")
            continue

        if not results.is_file():
            problems.append(f"{name}: no results, see {run_dir / 'sim.log'}")
            continue
        count, failed, sim_ns, wall_s = run_result(results)
        if count != 1 or failed:
            problems.append(f"{name}: {count} run, {failed} failed, see {run_dir / 'sim.log'}")
            continue
        print(f"run_gate: {name} passed on {design}, seed {seed}, {sim_ns:,.0f} ns "
              f"({sim_ns // CLOCK_NS:,.0f} cycles) in {wall_s:.0f} s")

    # Result
    for text in problems:
        print(f"run_gate: {text}", file=sys.stderr)
    if problems:
        fail(f"{len(problems)} of {len(runs)} tests failed on {design}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
