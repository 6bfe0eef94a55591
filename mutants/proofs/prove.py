#!/usr/bin/env python3
"""Prove mutant rows equivalent to the product RTL with the matching <id>.ini or <id>.eqy job."""

import argparse
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import code_part, read_table  # noqa: E402
import miter  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
PROOFS = Path(__file__).resolve().parent


def mutation(row):
    """A function that applies the row's fault to the text of its file."""
    def apply(text):
        lines = text.splitlines(keepends=True)
        index = int(row["line"]) - 1
        if index >= len(lines) or code_part(lines[index]).strip() != row["old"]:
            raise miter.JobError(f"{row['id']}: line {row['line']} of {row['file']} "
                                 "no longer holds the old text")
        original = lines[index]
        indent = original[:len(original) - len(original.lstrip())]
        comment = original.rstrip("\n")[len(code_part(original)):]
        lines[index] = indent + row["new"] + comment + "\n"
        return "".join(lines)
    return apply


def prove_eqy(name, job, row, build, jobs):
    target = build / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(mutation(row)((ROOT / row["file"]).read_text()))

    # The job reads the mutated file from build/mutants/proofs/<id>/ and runs from the root.
    done = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(build / "work"), str(job)],
                          cwd=ROOT, capture_output=True, text=True)
    proved = done.returncode == 0 and "DONE (PASS" in done.stdout
    return proved, f"eqy exit {done.returncode}\n" + "\n".join(done.stdout.splitlines()[-6:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", type=Path, default=ROOT / "mutants" / "table.tsv")
    parser.add_argument("--row",
                        help="take the fault of this row instead, to check that the job can fail")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    failed = 0
    for name in args.ids:
        ini, eqy = PROOFS / f"{name}.ini", PROOFS / f"{name}.eqy"
        if name not in rows or not (ini.is_file() or eqy.is_file()):
            print(f"{name}  not proved  (no row or no job)")
            failed += 1
            continue
        if args.row and args.row not in rows:
            print(f"{name}  not proved  (no row {args.row})")
            failed += 1
            continue
        row = rows[args.row or name]
        build = ROOT / "build" / "mutants" / "proofs" / name
        start = time.monotonic()
        try:
            if ini.is_file():
                proved, messages = True, []
                for section in miter.sections(ini):
                    part = section.name.split(".", 1)[1] if "." in section.name else ""
                    done, message = miter.run(name, section, row, mutation(row),
                                              build / part if part else build)
                    proved = proved and done
                    messages.append(f"[{section.name}] {'proved' if done else 'not proved'}, "
                                    + message)
                    if not done:
                        break
                message = "\n  ".join(messages)
            else:
                proved, message = prove_eqy(name, eqy, row, build, args.jobs)
        except miter.JobError as error:
            proved, message = False, str(error)
        seconds = time.monotonic() - start
        print(f"{name}  {'proved' if proved else 'not proved'}  ({seconds:.0f} s)  {message}")
        if not proved:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
