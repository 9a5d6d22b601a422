#!/usr/bin/env python3
# ============================================================================
# run_gate.py : top-level test on the synthesized netlist
# ============================================================================
"""Build a synthesized netlist with Verilator and run one cocotb test of
dv/tests on it, with the seed and settings of the RTL suite named."""

import argparse
import json
import os
import re
import shutil
import sys
import zlib
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TEST_DIR = ROOT / "dv" / "tests"
CELL_FILES = ("AO", "INVBUF", "OA", "SIMPLE")
SEQ_FILE = "SEQ"
SEQ_MODELS = ROOT / "dv" / "gate" / "asap7_seq_models.v"
HIER_BLOCK_INSTANCES = 4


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
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--toplevel", default="hx_xeng")
    parser.add_argument("--module", default="test_top", help="test module in dv/tests")
    parser.add_argument("--test", default="test_random_g1_n0")
    parser.add_argument("--suite", default="top_small", help="RTL suite whose seed the run takes")
    parser.add_argument("--defines", default='{"HX_BUILD_SMALL": 1}', help="defines seen by the test, JSON")
    parser.add_argument("--parameters", default="{}", help="parameters seen by the test, JSON")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "gate"))
    parser.add_argument("--make-jobs", type=int, default=2)
    parser.add_argument("--opt", default="-O1")
    args = parser.parse_args()
    toplevel = args.toplevel

    # Inputs and tools
    netlist = Path(args.netlist).resolve()
    if not netlist.is_file():
        fail(f"{netlist}: netlist missing")
    if not shutil.which("verilator"):
        fail("verilator not found on PATH")
    macros = sorted((ROOT / "syn" / "macros").glob("*.v"))
    if not macros:
        fail("syn/macros holds no macro models")
    folder = Path(args.flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = [cell_file(folder, group) for group in CELL_FILES]
    ports = top_ports(netlist, toplevel)

    from cocotb_tools.runner import Verilator, get_results

    build_dir = Path(args.build_dir).resolve() / f"model_{args.suite}"
    run_dir = Path(args.build_dir).resolve() / f"run_{args.suite}"
    build_dir.mkdir(parents=True, exist_ok=True)
    run_dir.mkdir(parents=True, exist_ok=True)

    # Netlist copy and a model for every sequential cell in it
    modules, counts = prepare_netlist(netlist, build_dir / "netlist.v")
    sequential = module_names(cell_file(folder, SEQ_FILE))
    unmodelled = sorted(name for name in counts if name in sequential and name not in module_names(SEQ_MODELS))
    if unmodelled:
        fail(f"{SEQ_MODELS.name} has no model of {', '.join(unmodelled)}")
    # Verilator writes the code of a module once per instance, so a module
    # used many times (the tile cell) is built once as a hierarchical block.
    blocks = [name for name in modules if name != toplevel and counts[name] >= HIER_BLOCK_INSTANCES]

    # Only the ports are public, because a public net stops Verilator from
    # folding it and the netlist holds about a million of them.
    rules = build_dir / "public.vlt"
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
    runner.build(
        sources=[str(path) for path in cells + [SEQ_MODELS] + macros]
        + [str(build_dir / "netlist.v"), str(rules)],
        build_args=[
            "--hierarchical",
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

    # Test
    # The seed is that of the RTL suite, so both runs see the same stimulus
    seed = zlib.crc32(args.suite.encode()) & 0x7FFF_FFFF
    results = run_dir / "results.xml"
    if results.exists():
        results.unlink()
    sys.path.insert(0, str(TEST_DIR))
    runner.test(
        test_module=args.module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_filter=f"^{re.escape(args.module)}\\.{re.escape(args.test)}$",
        seed=seed,
        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
        extra_env={
            "PYTHONUNBUFFERED": "1",
            "HX_SUITE": f"gate_{args.suite}",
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

    # Result
    if not results.is_file():
        fail(f"{results}: no results, see {run_dir / 'sim.log'}")
    count, failed = get_results(results)
    if count != 1 or failed:
        fail(f"{args.module}.{args.test} on {netlist}: {count} run, {failed} failed, see {run_dir / 'sim.log'}")
    print(f"run_gate: {args.module}.{args.test} passed on {netlist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
