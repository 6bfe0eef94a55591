#!/usr/bin/env python3
"""Prove mutant rows equivalent to the product RTL with the matching <id>.eqy job."""

import argparse
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from draw import code_part, read_table  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
PROOFS = Path(__file__).resolve().parent


def write_gate(row, build):
    """The mutated copy of the row's file, under build/<file>."""
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or code_part(lines[index]).strip() != row["old"]:
        raise SystemExit(f"{row['id']}: line {row['line']} of {row['file']} no longer holds the old text")
    original = lines[index]
    indent = original[:len(original) - len(original.lstrip())]
    comment = original.rstrip("\n")[len(code_part(original)):]
    lines[index] = indent + row["new"] + comment + "\n"
    target = build / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", type=Path, default=ROOT / "mutants" / "table.tsv")
    parser.add_argument("--row", help="take the fault of this row instead, to check that the job can fail")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    failed = 0
    for name in args.ids:
        job = PROOFS / f"{name}.eqy"
        if name not in rows or not job.is_file():
            print(f"{name}: no row or no {job.name}")
            failed += 1
            continue
        row = rows[args.row or name]
        build = ROOT / "build" / "mutants" / "proofs" / name
        write_gate(row, build)

        # The job reads the mutated file from build/mutants/proofs/<id>/ and runs from the root.
        done = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(build / "work"), str(job)],
                              cwd=ROOT, capture_output=True, text=True)
        proved = done.returncode == 0 and "DONE (PASS" in done.stdout
        print(f"{name}  {'proved' if proved else 'not proved'}  (eqy exit {done.returncode})")
        if not proved:
            print("\n".join(done.stdout.splitlines()[-6:]))
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
