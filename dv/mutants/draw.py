#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and faults into the mutant table
# ============================================================================
"""Draw one-line RTL faults for the mutant table.

Candidate lines of each unit are shuffled with shuf, whose random source is
a stream derived from a fixed seed file, so the same inputs always give the
same draw. Half of the rows are control lines. The fault of a line is the
first operator of operators.txt that matches it. Rows already in the table
are kept, and a draw only adds rows for units below their share.

A draw with --changed-since takes only the lines that are changed or new
since the given commit. Its rows are listed in draws.txt under that commit,
and its share of a unit counts only those rows, so that it adds to the rows
of the plain draw and a second run adds nothing.
"""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
DEFAULT_UNITS = [
    "hx_ingest", "hx_ingest_sk", "hx_ftbuf", "hx_opnet", "hx_tile", "hx_tsched",
    "hx_lta", "hx_wgt", "hx_dump", "hx_readout", "hx_csr", "hx_tpg",
]
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
TABLE_HEADER = [
    "# Mutant table: deliberate test bugs, each applied to a copy of rtl/ by",
    "# dv/mutants/run.py and never to the shipped RTL. Rows are drawn by",
    "# dv/mutants/draw.py. The test column names the suite::test that must",
    "# fail with the fault in place. Status is active (with an optional note),",
    "# equivalent: <proof> or waived: <reason>.",
]

# Lines that declare rather than compute
SKIP_LINE = re.compile(
    r"^\s*(`|//|module\b|endmodule\b|parameter\b|localparam\b|input\b|output\b|inout\b|"
    r"genvar\b|function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b|"
    r"begin\b|end\b|else\s*(begin)?\s*$|default\s*:|case\b.*\)\s*$|endcase\b|"
    r"for\s*\(|integer\b|\)|\(\*)"
)
DECLARATION = re.compile(r"^\s*(wire|reg)\b(?!.*=)")
GENERATE_BRANCH = re.compile(r"\bif\s*\(.*\)\s*begin\s*:")
DECLARATION_INIT = re.compile(r"^\s*(wire|reg)\b[^=]*=")
RESET_IF = re.compile(r"\bif\s*\(\s*!?\s*rst(_n)?\s*\)")
BEGIN_END = re.compile(r"\b(begin|end)\b")
CONDITION = re.compile(r"\b(if|case|casez|while)\s*\(|\?")
CONTROL_NAME = re.compile(
    r"(valid|ready|_en\b|^en\b|enable|count|ptr|state|full|empty|busy|last|first|stall|"
    r"req|ack|grant|done|start|stop|flag|sel|_we\b|^we\b|pending|credit|hold|load|"
    r"issue|release|owner|drop|commit|clear|flush|lock|read|write|accept|free|push|pop|"
    r"bypass|take|advance|fire|turn|handover|wr_|rd_|_ok\b)", re.IGNORECASE)
NONBLOCKING_LHS = re.compile(r"^\s*[A-Za-z_][\w\.]*(\s*\[[^\]]*\])*\s*<=")
ASSIGN_LHS = re.compile(r"^\s*(assign\s+)?([A-Za-z_]\w*)")
HUNK = re.compile(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@")
DRAWS_HEADER = [
    "# " + "=" * 76,
    "# draws.txt : rows added by draws on changed lines",
    "# " + "=" * 76,
    "# base commit, unit and the ids of the rows drawn, separated by tabs",
]


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
def read_operators(path):
    operators = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        fields = [field for field in fields if field != ""]
        if len(fields) != 3:
            raise SystemExit(f"{path.name}: expected name, pattern and replacement: {line!r}")
        name, pattern, replacement = fields
        replacement = "" if replacement == "(none)" else replacement
        operators.append((name, re.compile(pattern), replacement))
    return operators


def code_part(text):
    return text.split("//", 1)[0]


def protected_spans(code):
    """Spans where no operator may apply: the non-blocking assignment arrow
    and the type and range of a declaration with an initial assignment."""
    spans = []
    match = NONBLOCKING_LHS.match(code)
    if match:
        spans.append((match.end() - 2, match.end()))
    match = DECLARATION_INIT.match(code)
    if match:
        spans.append((0, match.end()))
    return spans


def apply_operator(text, operators):
    """First operator that matches the code of a line, and the new line."""
    code = code_part(text)
    comment = text[len(code):]
    spans = protected_spans(code)
    for name, pattern, replacement in operators:
        for match in pattern.finditer(code):
            if any(match.start() < end and start < match.end() for start, end in spans):
                continue
            new_code = code[:match.start()] + match.expand(replacement) + code[match.end():]
            if new_code != code:
                return name, new_code + comment
    return None, None


# ----------------------------------------------------------------------------
# Candidates
# ----------------------------------------------------------------------------
def classify(text):
    code = code_part(text)
    if CONDITION.search(code):
        return "control"
    declared = DECLARATION_INIT.match(code)
    if declared:
        name = re.findall(r"(\w+)\s*=$", declared.group(0))
        name = name[0] if name else ""
    else:
        match = NONBLOCKING_LHS.match(code) or ASSIGN_LHS.match(code)
        name = ""
        if match:
            name = re.sub(r"^\s*(assign\s+)?", "", match.group(0)).split("[")[0].strip(" <=")
    if CONTROL_NAME.search(name):
        return "control"
    return "data"


def unit_files(unit, rtl_root):
    # A file that is a unit of its own (hx_ingest_sk) is not part of its prefix
    files = [rtl_root / f"{unit}.v"] + sorted(rtl_root.glob(f"{unit}_*.v"))
    files = [path for path in files if path.stem == unit or path.stem not in DEFAULT_UNITS]
    return [path for path in files if path.exists()]


def reset_lines(lines):
    """Numbers of the lines of reset branches, which are left out because a
    fault there only changes the value that the next cycle overwrites."""
    skipped = set()
    depth = None
    level = 0
    for number, text in enumerate(lines, 1):
        code = code_part(text)
        if depth is None and RESET_IF.search(code):
            skipped.add(number)
            if re.search(r"\bbegin\b", code):
                depth = level
            level += sum(1 if word == "begin" else -1 for word in BEGIN_END.findall(code))
            continue
        if depth is not None:
            skipped.add(number)
        level += sum(1 if word == "begin" else -1 for word in BEGIN_END.findall(code))
        if depth is not None and level <= depth:
            depth = None
    return skipped


def changed_lines(path, base):
    """Numbers of the lines of a file that are changed or new since base,
    taken from git diff against the working tree."""
    result = subprocess.run(
        ["git", "diff", "-U0", "--no-color", "--no-ext-diff", base, "--", path.name],
        cwd=path.parent, capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"git diff {base} -- {path.name} failed: {result.stderr.strip()}")
    numbers = set()
    for line in result.stdout.splitlines():
        match = HUNK.match(line)
        if match:
            start = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            numbers.update(range(start, start + count))
    return numbers


def candidates(unit, rtl_root, operators, base=None):
    found = {"control": [], "data": []}
    for path in unit_files(unit, rtl_root):
        lines = path.read_text().splitlines()
        in_reset = reset_lines(lines)
        changed = changed_lines(path, base) if base else None
        for number, text in enumerate(lines, 1):
            if number in in_reset:
                continue
            if changed is not None and number not in changed:
                continue
            if not code_part(text).strip() or SKIP_LINE.match(text) or DECLARATION.match(text):
                continue
            if GENERATE_BRANCH.search(text):
                continue
            name, new = apply_operator(text, operators)
            if name is None:
                continue
            relative = f"rtl/{path.relative_to(rtl_root)}"
            found[classify(text)].append(f"{relative}:{number}")
    return found


def random_stream(seed_file, salt, path, size=1 << 16):
    """Deterministic byte stream from the seed file and a salt, for shuf."""
    seed = seed_file.read_bytes() + salt.encode()
    with open(path, "wb") as stream:
        counter = 0
        while counter * 32 < size:
            stream.write(hashlib.sha256(seed + counter.to_bytes(8, "big")).digest())
            counter += 1


def shuffled(items, seed_file, salt, work):
    if not items:
        return []
    stream = work / "random_stream"
    random_stream(seed_file, salt, stream)
    text = "\n".join(sorted(items)) + "\n"
    result = subprocess.run(
        ["shuf", f"--random-source={stream}"], input=text,
        capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}: malformed row {line!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_notes(path):
    """Comment lines of the table other than its fixed header."""
    if not path.exists():
        return []
    return [line for line in path.read_text().splitlines()
            if line.startswith("#") and line not in TABLE_HEADER]


def write_table(path, rows, notes=()):
    lines = TABLE_HEADER + list(notes) + ["\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def read_draws(path):
    """{(base, unit): [row ids]} of the draws on changed lines."""
    draws = {}
    if not path.exists():
        return draws
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3:
            raise SystemExit(f"{path.name}: expected base, unit and rows: {line!r}")
        draws[(fields[0], fields[1])] = fields[2].split()
    return draws


def write_draws(path, draws):
    lines = list(DRAWS_HEADER)
    for (base, unit), ids in draws.items():
        lines.append(f"{base}\t{unit}\t{' '.join(ids)}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows.")
    parser.add_argument("--units", nargs="+", default=DEFAULT_UNITS)
    parser.add_argument("--per-unit", type=int, default=3)
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--seed-file", default=str(HERE / "seed.txt"))
    parser.add_argument("--operators", default=str(HERE / "operators.txt"))
    parser.add_argument("--rtl-root", default=str(ROOT / "rtl"))
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only on lines changed or new since this commit")
    parser.add_argument("--draws", default=str(HERE / "draws.txt"))
    args = parser.parse_args()

    rtl_root = Path(args.rtl_root).resolve()
    operators = read_operators(Path(args.operators))
    table = Path(args.table)
    rows = read_table(table)
    notes = read_notes(table)
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    seed_file = Path(args.seed_file)
    base = args.changed_since
    draws_file = Path(args.draws)
    draws = read_draws(draws_file)

    # A row whose line has moved still holds its text, so both are taken
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = 0
    missing = []
    for index, unit in enumerate(args.units):
        have = [row for row in rows if row["unit"] == unit]
        if base:
            listed = draws.setdefault((base, unit), [])
            have = [row for row in have if row["id"] in listed]
        if len(have) >= args.per_unit:
            continue
        if not unit_files(unit, rtl_root):
            missing.append(unit)
            continue

        # Alternate the odd row between control and data so half are control
        control_share = (args.per_unit + (index % 2 == 0)) // 2
        need = {
            "control": control_share - sum(row["kind"] == "control" for row in have),
            "data": args.per_unit - control_share - sum(row["kind"] == "data" for row in have),
        }
        found = candidates(unit, rtl_root, operators, base)
        for kind in ("control", "data"):
            salt = f"{unit}:{kind}:{base}" if base else f"{unit}:{kind}"
            order = shuffled(found[kind], seed_file, salt, work)
            for place in order:
                if need[kind] <= 0:
                    break
                file, line = place.rsplit(":", 1)
                if (file, line) in taken:
                    continue
                text = (rtl_root / file[len("rtl/"):]).read_text().splitlines()[int(line) - 1]
                if (file, text.strip()) in taken_text:
                    continue
                name, new = apply_operator(text, operators)
                rows.append({
                    "id": f"m{next_id:02d}", "unit": unit, "file": file, "line": line,
                    "kind": kind, "old": text.strip(), "new": new.strip(),
                    "test": "-", "status": "active",
                })
                print(f"m{next_id:02d}  {unit:12} {kind:7} {file}:{line}  ({name})")
                if base:
                    draws[(base, unit)].append(f"m{next_id:02d}")
                taken.add((file, line))
                taken_text.add((file, text.strip()))
                next_id += 1
                added += 1
                need[kind] -= 1
            if need[kind] > 0:
                print(f"{unit}: only {len(found[kind])} {kind} lines, {need[kind]} rows short")

    write_table(table, rows, notes)
    if base:
        write_draws(draws_file, {key: ids for key, ids in draws.items() if ids})
    print(f"{added} rows added, {len(rows)} in {table}")
    if missing:
        print(f"units without RTL, not drawn: {' '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
