#!/usr/bin/env python3
# ============================================================================
# apply.py : copy rtl/ and apply one deliberate test bug
# ============================================================================
"""Copy rtl/ into a new folder and apply one patch of this folder to the copy.

The copy is then run with ``dv/run_tests.py --rtl-root <copy>``. The shipped
rtl/ is only read.
"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("patch", help="patch file, by path or by name in dv/findings/")
    parser.add_argument("copy", help="folder to create for the patched copy of rtl/")
    args = parser.parse_args()

    patch = Path(args.patch)
    if not patch.is_file():
        patch = HERE / args.patch
    if not patch.is_file():
        sys.exit(f"no patch {args.patch}")
    copy = Path(args.copy).resolve()
    if copy.exists():
        sys.exit(f"{copy} exists already")
    if copy == (ROOT / "rtl").resolve():
        sys.exit("the copy must not be rtl/ itself")

    shutil.copytree(ROOT / "rtl", copy)

    # Every hunk must apply exactly, so a stale patch stops here
    result = subprocess.run(["patch", "-p1", "--forward", "--fuzz=0", "--no-backup-if-mismatch",
                             "-d", str(copy), "-i", str(patch.resolve())],
                            capture_output=True, text=True, check=False)
    print(result.stdout, end="")
    if result.returncode != 0:
        print(result.stderr, end="", file=sys.stderr)
        shutil.rmtree(copy)
        sys.exit(f"{patch.name} does not apply to rtl/")
    print(f"{patch.name} applied to {copy}")


if __name__ == "__main__":
    main()
