#!/usr/bin/env python3
# ============================================================================
# prove.py : eqy proofs of the equivalent mutant rows
# ============================================================================
"""Apply a mutant row to a copy of rtl/ and prove it equivalent with eqy.

The copy is placed in build/mutants/eqy/<id>/rtl, where the gate section of
every dv/mutants/eqy/<id>_*.eqy reads it. eqy runs from the repository root
and a row passes only when every one of its files ends in PASS.

The files use eqy's sby strategy with smtbmc. The sat strategy is avoided
because it reported PASS for a register partition whose next-state logic
differs between the two versions, where smtbmc finds the counterexample.
"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))

from draw import read_table  # noqa: E402
from run import locate_line  # noqa: E402


def apply_row(row, work):
    rtl_copy = work / "rtl"
    if rtl_copy.exists():
        shutil.rmtree(rtl_copy)
    shutil.copytree(ROOT / "rtl", rtl_copy)
    target = rtl_copy / row["file"][len("rtl/"):]
    lines = target.read_text().splitlines(keepends=True)
    index, problem = locate_line(row, lines)
    if index is None:
        raise SystemExit(f"{row['id']}: {problem[0]}, {problem[1]}")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))


def prove(config, work, jobs=1):
    folder = work / config.stem
    if folder.exists():
        shutil.rmtree(folder)
    result = subprocess.run(
        ["eqy", "-j", str(jobs), "-d", str(folder.relative_to(ROOT)),
         str(config.relative_to(ROOT))],
        cwd=ROOT, capture_output=True, text=True)
    # eqy leaves one empty file named after its verdict in the work folder
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")
                if (folder / name).exists()]
    if result.returncode != 0 or verdicts != ["PASS"]:
        return verdicts[0] if verdicts and verdicts != ["PASS"] else "ERROR"
    return "PASS"


def main():
    parser = argparse.ArgumentParser(description="Prove equivalent mutant rows with eqy.")
    parser.add_argument("ids", nargs="*", help="rows to prove (default: every row proved by eqy)")
    parser.add_argument("--table", default=str(HERE.parent / "mutants.tsv"))
    parser.add_argument("-j", "--jobs", type=int, default=2, help="eqy jobs per proof")
    parser.add_argument("--build", choices=("small", "large"),
                        help="prove only the files of this build")
    args = parser.parse_args()

    rows = read_table(Path(args.table))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    else:
        rows = [row for row in rows if row["status"].startswith("equivalent: eqy")]
    if not rows:
        print("prove: no row selected")
        return 1

    failed = 0
    for row in rows:
        configs = sorted(HERE.glob(f"{row['id']}_{args.build or '*'}.eqy"))
        if not configs:
            print(f"{row['id']}: no .eqy file")
            failed += 1
            continue
        work = ROOT / "build" / "mutants" / "eqy" / row["id"]
        work.mkdir(parents=True, exist_ok=True)
        apply_row(row, work)
        for config in configs:
            verdict = prove(config, work, args.jobs)
            failed += verdict != "PASS"
            print(f"{row['id']}  {config.name:24} {verdict}", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
