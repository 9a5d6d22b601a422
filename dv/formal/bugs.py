#!/usr/bin/env python3
# ============================================================================
# bugs.py : run the formal proofs on copies with deliberate test bugs
# ============================================================================
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "formal" / "formal_bugs.tsv"
WORK = ROOT / "build" / "formal-bugs"
TIME_LIMIT = 900


def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, proof, path, expected, script = line.split("\t")
        rows.append((name, proof, path, expected, script))
    return rows


# Every task of the job's [tasks] section, default or not
def job_tasks(job):
    tasks = []
    section = None
    for line in job.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section != "[tasks]" or not line or line.startswith("#"):
            continue
        for name in line.split(":")[0].split():
            if name not in tasks:
                tasks.append(name)
    return tasks


def run_row(name, proof, path, expected, script):
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv/checkers", "dv/formal"):
        shutil.copytree(ROOT / folder, copy / folder)
    target = copy / path
    before = target.read_text()
    subprocess.run(["sed", "-i", script, str(target)], check=True)
    if target.read_text() == before:
        return "UNEXPECTED", "sed script changed nothing"

    # Every task must end in PASS for the proof to pass. Tasks that make
    # formal leaves out, such as bounded runs that give a trace from reset,
    # are run here too.
    job = f"dv/formal/{proof}.sby"
    tasks = job_tasks(copy / job)
    try:
        subprocess.run(["sby", "-f", "-j", "1", "--prefix", "run", job] + tasks,
                       cwd=copy, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                       timeout=TIME_LIMIT, check=False)
    except subprocess.TimeoutExpired:
        return "UNEXPECTED", f"no result within {TIME_LIMIT} s"
    statuses = sorted(copy.glob("run*/status"))
    if not statuses or len(statuses) < len(tasks):
        return "UNEXPECTED", "missing task status"
    results = [status.read_text().split()[0] for status in statuses]
    failed = [line for status in statuses for line in (status.parent / "logfile.txt").read_text().splitlines()
              if "failed assertion" in line]
    if all(result == "PASS" for result in results):
        outcome = "missed"
    elif any(result == "FAIL" for result in results):
        outcome = "caught"
    elif all(result in ("PASS", "UNKNOWN") for result in results):
        # Induction failed without a trace: make formal fails, but no
        # reachable fault is shown
        outcome = "unproved"
    else:
        return "UNEXPECTED", "no result: " + " ".join(results)
    where = failed[0].split("failed assertion", 1)[1].strip() if failed else ""
    tag = "OK" if outcome == expected else "UNEXPECTED"
    return tag, f"{outcome} {where}"


def main():
    status = 0
    names = sys.argv[1:]
    for row in read_rows():
        if names and row[0] not in names:
            continue
        tag, what = run_row(*row)
        print(f"{tag} {row[0]}: {what}", flush=True)
        if tag != "OK":
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
